// Clock gate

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

`ifdef CHN_ASAP7_CELLS
  // Integrated clock-gating cell of the library
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  reg en_latch;

  // Latch the enable while the clock is low
  always @(clk or en or test_en) begin
    if (!clk) begin
      en_latch = en | test_en;
    end
  end

  assign gclk = clk & en_latch;
`endif

endmodule
