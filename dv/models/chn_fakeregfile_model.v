// Simulation model of an ASAP7 1R1W register-file macro

module chn_fakeregfile_model #(
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 64,
    parameter integer ADDR_W = 6
) (
    input wire rclk,
    input wire wclk,
    input wire ren_in,
    input wire wen_in,
    input wire [ADDR_W-1:0] raddr_in,
    input wire [ADDR_W-1:0] waddr_in,
    input wire [WIDTH-1:0] wdata_in,
    input wire [WIDTH-1:0] wmask_in,
    output reg [WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Masked write
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Synchronous read, old data on a same-address collision
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
