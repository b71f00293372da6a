// Clock gate stand-in, open while its enable is held high

module chn_clock_gate (
    clk,
    en,
    test_en,
    gclk
);

  input wire clk;
  input wire en;
  input wire test_en;
  output wire gclk;

  // The proof holds every enable high, which makes the gate transparent
  always @(posedge clk) begin
    a_gate_open : assert (en | test_en);
  end

  assign gclk = clk;

endmodule
