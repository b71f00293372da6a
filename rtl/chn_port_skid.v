// Two-entry register slice

module chn_port_skid #(
    parameter integer WIDTH = 8
) (
    clk,
    rst_n,
    enable,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    accepted
);

  input wire clk;
  input wire rst_n;
  input wire enable;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output wire accepted;

  reg ready_q;
  reg accepted_q;
  reg out_valid_q;
  reg skid_valid_q;
  reg [WIDTH-1:0] out_data_q;
  reg [WIDTH-1:0] skid_data_q;

  wire in_fire = in_valid & ready_q;
  wire out_free = ~out_valid_q | out_ready;
  wire skid_next = ~out_free & (skid_valid_q | in_fire);

  assign in_ready  = ready_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;
  assign accepted  = accepted_q;

  // Track both entries. Ready is a register of its own, so that it leaves the slice with no
  // logic behind it, and it stays low until enable has been seen. Accepted marks the cycle after
  // each handshake.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      accepted_q <= 1'b0;
      out_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      ready_q <= enable & ~skid_next;
      accepted_q <= in_fire;
      if (out_free) begin
        out_valid_q <= skid_valid_q | in_fire;
      end
      skid_valid_q <= skid_next;
    end
  end

  // Move the data
  always @(posedge clk) begin
    if (out_free) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (in_fire && !out_free) begin
      skid_data_q <= in_data;
    end
  end

endmodule
