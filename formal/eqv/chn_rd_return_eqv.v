// Read return path for equivalence proofs

module chn_rd_return_eqv #(
    parameter integer RRB_LINES = 4
) (
    clk,
    rst_n,
    pos,
    rate_mask,
    rd_hit,
    mrr_hit,
    rd_bl16,
    rd_half,
    mrr_tag_in,
    rd_lat,
    dfi_rddata_en,
    dfi_rddata,
    dfi_rddata_valid,
    alloc_en,
    alloc_port,
    alloc_slot,
    alloc_mask,
    avail,
    ret_valid,
    ret_ready,
    ret_port,
    ret_slot,
    ret_data,
    empty,
    overflow,
    mrr_valid,
    mrr_tag,
    mrr_data,
    rd_idle,
    rd_error
);

  `include "chn_defs.vh"

  localparam integer LINE_W = (RRB_LINES > 1) ? $clog2(RRB_LINES) : 1;
  localparam integer POS_W = 8;

  input wire clk;
  input wire rst_n;
  input wire [POS_W-1:0] pos;
  input wire [1:0] rate_mask;
  input wire [1:0] rd_hit;
  input wire [1:0] mrr_hit;
  input wire [1:0] rd_bl16;
  input wire [1:0] rd_half;
  input wire [2*CHN_TAG_W-1:0] mrr_tag_in;
  input wire [CHN_TP_W-1:0] rd_lat;
  output wire [CHN_PHASES-1:0] dfi_rddata_en;
  input wire [CHN_PHASES*CHN_PH_DATA_W-1:0] dfi_rddata;
  input wire [CHN_PHASES-1:0] dfi_rddata_valid;
  input wire alloc_en;
  input wire [CHN_PORT_W-1:0] alloc_port;
  input wire [CHN_ROB_SLOT_W-1:0] alloc_slot;
  input wire [3:0] alloc_mask;
  output wire avail;
  output wire ret_valid;
  input wire ret_ready;
  output wire [CHN_PORT_W-1:0] ret_port;
  output wire [CHN_ROB_SLOT_W-1:0] ret_slot;
  output wire [CHN_LINE_W-1:0] ret_data;
  output wire empty;
  output wire overflow;
  output wire mrr_valid;
  output wire [CHN_TAG_W-1:0] mrr_tag;
  output wire [CHN_OP_W-1:0] mrr_data;
  output wire rd_idle;
  output wire rd_error;

  // Beats pass from the read path to the return buffer as in the PHY interface, where
  // nothing else reads them. The allocation inputs are left free, which covers every
  // allocation the PHY interface makes.
  wire [LINE_W-1:0] rd_line;
  wire [1:0] beat_v;
  wire [2*LINE_W-1:0] beat_line;
  wire [3:0] beat_part;
  wire [2*CHN_PH_DATA_W-1:0] beat_data;

  chn_rrb #(
      .LINES(RRB_LINES)
  ) u_rrb (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_en(alloc_en),
      .alloc_port(alloc_port),
      .alloc_slot(alloc_slot),
      .alloc_mask(alloc_mask),
      .alloc_line(rd_line),
      .avail(avail),
      .beat_v(beat_v),
      .beat_line(beat_line),
      .beat_part(beat_part),
      .beat_data(beat_data),
      .ret_valid(ret_valid),
      .ret_ready(ret_ready),
      .ret_port(ret_port),
      .ret_slot(ret_slot),
      .ret_data(ret_data),
      .empty(empty),
      .overflow(overflow)
  );

  chn_phy_rd #(
      .LINE_W(LINE_W),
      .POS_W (POS_W)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .pos(pos),
      .rate_mask(rate_mask),
      .rd_hit(rd_hit),
      .mrr_hit(mrr_hit),
      .rd_bl16(rd_bl16),
      .rd_half(rd_half),
      .rd_line(rd_line),
      .mrr_tag_in(mrr_tag_in),
      .rd_lat(rd_lat),
      .dfi_rddata_en(dfi_rddata_en),
      .dfi_rddata(dfi_rddata),
      .dfi_rddata_valid(dfi_rddata_valid),
      .beat_v(beat_v),
      .beat_line(beat_line),
      .beat_part(beat_part),
      .beat_data(beat_data),
      .mrr_valid(mrr_valid),
      .mrr_tag(mrr_tag),
      .mrr_data(mrr_data),
      .rd_idle(rd_idle),
      .rd_error(rd_error)
  );

endmodule
