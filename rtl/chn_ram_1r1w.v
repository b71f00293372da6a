// One-read one-write RAM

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
  localparam integer FLOP_LIMIT = 4096;
  localparam integer MIN_MACRO_DEPTH = 32;

  // Arrays shallower than the smallest macro stay in flops, as at the proof sizes
  localparam integer USE_MACRO = (WIDTH * DEPTH > FLOP_LIMIT && DEPTH >= MIN_MACRO_DEPTH) ? 1 : 0;

  // Macro shape by depth. Deeper arrays take rows of 64x64 macros, because the supply rails of
  // the 128x64 macro end one track from its pins and the router cannot reach them all.
  localparam integer MACRO_DEPTH = (DEPTH <= 32) ? 32 : 64;
  localparam integer MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer PAD_W = COLS * MACRO_WIDTH;

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;

  generate
    if (USE_MACRO == 0) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      // Write port
      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      // Registered read port
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_q;
    end else begin : g_macro
      wire [PAD_W-1:0] wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
      wire [ROWS*PAD_W-1:0] rd_rows;
      genvar r;
      genvar k;

      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_wr = wr_en & ((ROWS == 1) || (wr_addr[ADDR_W-1:ADDR_W-ROW_W] == r));
        wire row_rd = rd_en & ((ROWS == 1) || (rd_addr[ADDR_W-1:ADDR_W-ROW_W] == r));

        for (k = 0; k < COLS; k = k + 1) begin : g_col
          if (MACRO_DEPTH == 32) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .wclk(clk),
                .ren_in(row_rd),
                .wen_in(row_wr),
                .raddr_in(rd_addr[MACRO_ADDR_W-1:0]),
                .waddr_in(wr_addr[MACRO_ADDR_W-1:0]),
                .wdata_in(wr_data_pad[k*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in({MACRO_WIDTH{1'b1}}),
                .rdata_out(rd_rows[r*PAD_W+k*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .wclk(clk),
                .ren_in(row_rd),
                .wen_in(row_wr),
                .raddr_in(rd_addr[MACRO_ADDR_W-1:0]),
                .waddr_in(wr_addr[MACRO_ADDR_W-1:0]),
                .wdata_in(wr_data_pad[k*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in({MACRO_WIDTH{1'b1}}),
                .rdata_out(rd_rows[r*PAD_W+k*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      if (ROWS == 1) begin : g_one_row
        // Pad bits of the last macro column are never read
        wire unused_pad_bits = &{1'b0, rd_rows};

        assign rd_data = rd_rows[WIDTH-1:0];
      end else begin : g_rows
        reg [ROW_W-1:0] rd_row_q;

        // Remember which depth slice was read
        always @(posedge clk) begin
          if (rd_en) begin
            rd_row_q <= rd_addr[ADDR_W-1:ADDR_W-ROW_W];
          end
        end

        // Pad bits of the last macro column are never read
        wire unused_pad_bits = &{1'b0, rd_rows};

        assign rd_data = rd_rows[rd_row_q*PAD_W+:WIDTH];
      end
    end
  endgenerate

endmodule
