// Write-data RAM stand-in with free read data

module chn_ram_1r1w #(
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 32
) (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;

  // Data never reaches the queue state, so any value may be read
  (* anyseq *) wire [WIDTH-1:0] free_data;
  assign rd_data = free_data;

endmodule
