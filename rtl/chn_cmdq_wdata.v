// Write-data rows

module chn_cmdq_wdata #(
    parameter integer WQ_DEPTH = 32
) (
    clk,
    rst_n,
    active_sel,
    adm_copy,
    adm_wr_en,
    adm_wr_slot,
    adm_wr_line,
    iss_wr_en,
    iss_wr_slot,
    wd_rd_en,
    wd_rd_row,
    wd_rd_data,
    wd_rd_be,
    wd_release,
    wd_release_row,
    wd_held
);

  `include "chn_defs.vh"

  localparam integer WD_ROWS = 2 * WQ_DEPTH;
  localparam integer WD_ROW_W = $clog2(WD_ROWS);
  localparam integer WQ_IDX_W = $clog2(WQ_DEPTH);
  localparam integer WD_W = CHN_LINE_W + CHN_LINE_BE_W;

  input wire clk;
  input wire rst_n;
  input wire active_sel;

  // Admitted write lines
  input wire adm_copy;
  input wire adm_wr_en;
  input wire [WQ_IDX_W-1:0] adm_wr_slot;
  input wire [WD_W-1:0] adm_wr_line;

  // Issued writes
  input wire iss_wr_en;
  input wire [WQ_IDX_W-1:0] iss_wr_slot;

  // PHY interface reads and row releases
  input wire wd_rd_en;
  input wire [WD_ROW_W-1:0] wd_rd_row;
  output wire [CHN_LINE_W-1:0] wd_rd_data;
  output wire [CHN_LINE_BE_W-1:0] wd_rd_be;
  input wire wd_release;
  input wire [WD_ROW_W-1:0] wd_release_row;
  output wire [WD_ROWS-1:0] wd_held;

  // Write-data rows held until the PHY interface has read them
  reg  [ WD_ROWS-1:0] wd_held_q;
  wire [WD_ROW_W-1:0] wd_issue_row = {active_sel, iss_wr_slot};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_held_q <= {WD_ROWS{1'b0}};
    end else begin
      if (wd_release) begin
        wd_held_q[wd_release_row] <= 1'b0;
      end
      if (iss_wr_en) begin
        wd_held_q[wd_issue_row] <= 1'b1;
      end
    end
  end

  assign wd_held = wd_held_q;

  // Write data and enables, one row per write slot of both copies
  wire [WD_W-1:0] wd_rd_line;

  // Write the line one cycle after admission, which keeps the free-slot search and the port
  // arbitration off the RAM inputs. A write issues no earlier than four cycles after its
  // admission and its row was released before it was allocated, so nothing reads the row
  // in between.
  reg wd_wr_en_q;
  reg [WD_ROW_W-1:0] wd_wr_row_q;
  reg [WD_W-1:0] wd_wr_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_wr_en_q <= 1'b0;
    end else begin
      wd_wr_en_q <= adm_wr_en;
    end
  end

  always @(posedge clk) begin
    if (adm_wr_en) begin
      wd_wr_row_q  <= {adm_copy, adm_wr_slot};
      wd_wr_line_q <= adm_wr_line;
    end
  end

  chn_ram_1r1w #(
      .WIDTH(WD_W),
      .DEPTH(WD_ROWS)
  ) u_ram (
      .clk(clk),
      .wr_en(wd_wr_en_q),
      .wr_addr(wd_wr_row_q),
      .wr_data(wd_wr_line_q),
      .rd_en(wd_rd_en),
      .rd_addr(wd_rd_row),
      .rd_data(wd_rd_line)
  );

  assign wd_rd_data = wd_rd_line[CHN_LINE_W-1:0];
  assign wd_rd_be   = wd_rd_line[CHN_LINE_W+:CHN_LINE_BE_W];

endmodule
