// Timing engine bank state

module chn_timing_bank #(
    parameter integer BANK_ID = 0,
    parameter integer W = 17
) (
    clk,
    rst_n,
    step,
    step_next,
    rate_mask,
    rate_mask_next,
    rppb_len,
    cmd_v,
    cmd_code,
    cmd_bank,
    cmd_row,
    cmd_ap,
    val0,
    val1,
    le0,
    le1,
    prea_wins,
    bank_open,
    bank_row,
    bank_closing,
    open_next,
    idle_next,
    closing_next,
    idle_ahead,
    closing_ahead,
    act_rdy,
    prech_rdy,
    busy_rdy,
    rcd_rdy,
    pre_rdy,
    act_blk,
    prech_blk,
    busy_blk,
    rcd_blk,
    pre_blk
);

  // Counters leave unused the readiness form that the block does not read
  /* verilator lint_off PINCONNECTEMPTY */

  `include "chn_defs.vh"

  // Parameter slots of val0/val1
  localparam integer S_RC = 0;
  localparam integer S_PBR2ACT = 1;
  localparam integer S_RPPB = 2;
  localparam integer S_RPAB = 3;
  localparam integer S_RFCPB = 4;
  localparam integer S_RFMPB = 5;
  localparam integer S_RCD = 6;
  localparam integer S_RAS = 7;
  localparam integer S_RTP = 8;
  localparam integer S_WRPRE = 9;
  localparam integer NS = 10;

  input wire clk;
  input wire rst_n;
  input wire [1:0] step;
  input wire [1:0] step_next;
  input wire [1:0] rate_mask;
  input wire [1:0] rate_mask_next;
  input wire [3:0] rppb_len;
  input wire [1:0] cmd_v;
  input wire [2*CHN_CMD_W-1:0] cmd_code;
  input wire [2*CHN_BANK_W-1:0] cmd_bank;
  input wire [2*CHN_ROW_W-1:0] cmd_row;
  input wire [1:0] cmd_ap;
  input wire [NS*W-1:0] val0;
  input wire [NS*W-1:0] val1;
  input wire [2*NS-1:0] le0;
  input wire [2*NS-1:0] le1;
  input wire [3:0] prea_wins;
  output reg bank_open;
  output reg [CHN_ROW_W-1:0] bank_row;
  output reg bank_closing;
  output wire open_next;
  output wire idle_next;
  output wire closing_next;
  output wire idle_ahead;
  output wire closing_ahead;
  output wire [1:0] act_rdy;
  output wire [1:0] prech_rdy;
  output wire [1:0] busy_rdy;
  output wire [1:0] rcd_rdy;
  output wire [1:0] pre_rdy;
  output wire [1:0] act_blk;
  output wire [1:0] prech_blk;
  output wire [1:0] busy_blk;
  output wire [1:0] rcd_blk;
  output wire [1:0] pre_blk;

  wire [1:0] mine;
  wire [1:0] act;
  wire [1:0] pre;
  wire [1:0] prea;
  wire [1:0] refpb;
  wire [1:0] refpb_other;
  wire [1:0] rfm;
  wire [1:0] rd;
  wire [1:0] wr;
  wire [1:0] col_ap;
  wire [1:0] apev;
  reg  [1:0] pre_rdy_q;
  wire [1:0] pre_now;
  genvar q;

  // Decode both phases for this bank
  generate
    for (q = 0; q < 2; q = q + 1) begin : g_dec
      wire [CHN_CMD_W-1:0] code = cmd_code[q*CHN_CMD_W+:CHN_CMD_W];
      assign mine[q] = (cmd_bank[q*CHN_BANK_W+:CHN_BANK_W] == BANK_ID[CHN_BANK_W-1:0]);
      assign act[q] = cmd_v[q] & (code == CHN_CMD_ACT) & mine[q];
      assign pre[q] = cmd_v[q] & (code == CHN_CMD_PRE) & mine[q];
      assign prea[q] = cmd_v[q] & (code == CHN_CMD_PREA);
      assign refpb[q] = cmd_v[q] & (code == CHN_CMD_REFPB) & mine[q];
      assign refpb_other[q] = cmd_v[q] & (code == CHN_CMD_REFPB) & ~mine[q];
      assign rfm[q] = cmd_v[q] & (code == CHN_CMD_RFMPB) & mine[q];
      assign rd[q] = cmd_v[q] & (code == CHN_CMD_RD) & mine[q];
      assign wr[q] = cmd_v[q] & (code == CHN_CMD_WR) & mine[q];
      assign col_ap[q] = (rd[q] | wr[q]) & cmd_ap[q];
    end
  endgenerate

  // Fire the internal precharge of an auto-precharge at the first legal CK
  assign apev[0] = bank_closing & pre_rdy_q[0] & rate_mask[0];
  assign apev[1] = bank_closing & ~apev[0] & pre_rdy_q[1] & rate_mask[1];

  // An internal precharge and a PREA in one cycle keep only the later deadline
  wire prea_first = prea_wins[{prea[1], apev[1]}];
  wire [1:0] prech_pb = pre | (apev & {2{~(|prea & prea_first)}});
  wire [1:0] prech_ab = prea & {2{~(|apev & ~prea_first)}};

  // Track the open row
  assign open_next = (bank_open & ~(|pre | |prea | |col_ap)) | |act;
  assign closing_next = (bank_closing & ~|apev) | (|col_ap & bank_open);
  assign idle_next = ~open_next & ~closing_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_open <= 1'b0;
      bank_closing <= 1'b0;
      bank_row <= {CHN_ROW_W{1'b0}};
      pre_rdy_q <= 2'b11;
    end else begin
      bank_open <= open_next;
      bank_closing <= closing_next;
      pre_rdy_q <= pre_now;
      if (act[1]) begin
        bank_row <= cmd_row[CHN_ROW_W+:CHN_ROW_W];
      end else if (act[0]) begin
        bank_row <= cmd_row[0+:CHN_ROW_W];
      end
    end
  end

  // An auto-precharge that fires in the next cycle, which the tables of the cycle after it
  // must see; a command of the next cycle to this bank is blocked beside the tables
  wire [1:0] prech_cnt;
  wire [1:0] apev_next;
  assign apev_next[0] = closing_next & pre_now[0] & rate_mask_next[0];
  assign apev_next[1] = closing_next & ~apev_next[0] & pre_now[1] & rate_mask_next[1];
  assign idle_ahead = idle_next | (|apev_next);
  assign closing_ahead = closing_next & ~|apev_next;
  assign prech_rdy[0] = prech_cnt[0] & ~(apev_next[0] & ~rppb_len[0]) &
      ~(apev_next[1] & ~rppb_len[2]);
  assign prech_rdy[1] = prech_cnt[1] & ~(apev_next[0] & ~rppb_len[1]) &
      ~(apev_next[1] & ~rppb_len[3]);

  // ACT to ACT of this bank, refresh of another bank to ACT
  chn_timing_cnt #(
      .NSRC(2),
      .W(W)
  ) u_act (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .src_val0({val0[S_PBR2ACT*W+:W], val0[S_RC*W+:W]}),
      .src_val1({val1[S_PBR2ACT*W+:W], val1[S_RC*W+:W]}),
      .src_le0({le0[2*S_PBR2ACT+:2], le0[2*S_RC+:2]}),
      .src_le1({le1[2*S_PBR2ACT+:2], le1[2*S_RC+:2]}),
      .src_hit0({refpb_other[0], act[0]}),
      .src_hit1({refpb_other[1], act[1]}),
      .rdy_next(),
      .rdy_ahead(act_rdy),
      .hold_blk(act_blk)
  );

  // Precharge to ACT or refresh
  chn_timing_cnt #(
      .NSRC(2),
      .W(W)
  ) u_prech (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .src_val0({val0[S_RPAB*W+:W], val0[S_RPPB*W+:W]}),
      .src_val1({val1[S_RPAB*W+:W], val1[S_RPPB*W+:W]}),
      .src_le0({le0[2*S_RPAB+:2], le0[2*S_RPPB+:2]}),
      .src_le1({le1[2*S_RPAB+:2], le1[2*S_RPPB+:2]}),
      .src_hit0({prech_ab[0], prech_pb[0]}),
      .src_hit1({prech_ab[1], prech_pb[1]}),
      .rdy_next(),
      .rdy_ahead(prech_cnt),
      .hold_blk(prech_blk)
  );

  // Per-bank refresh and RFM busy time
  chn_timing_cnt #(
      .NSRC(2),
      .W(W)
  ) u_busy (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .src_val0({val0[S_RFMPB*W+:W], val0[S_RFCPB*W+:W]}),
      .src_val1({val1[S_RFMPB*W+:W], val1[S_RFCPB*W+:W]}),
      .src_le0({le0[2*S_RFMPB+:2], le0[2*S_RFCPB+:2]}),
      .src_le1({le1[2*S_RFMPB+:2], le1[2*S_RFCPB+:2]}),
      .src_hit0({rfm[0], refpb[0]}),
      .src_hit1({rfm[1], refpb[1]}),
      .rdy_next(),
      .rdy_ahead(busy_rdy),
      .hold_blk(busy_blk)
  );

  // ACT to column command
  chn_timing_cnt #(
      .NSRC(1),
      .W(W)
  ) u_rcd (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .src_val0(val0[S_RCD*W+:W]),
      .src_val1(val1[S_RCD*W+:W]),
      .src_le0(le0[2*S_RCD+:2]),
      .src_le1(le1[2*S_RCD+:2]),
      .src_hit0(act[0]),
      .src_hit1(act[1]),
      .rdy_next(),
      .rdy_ahead(rcd_rdy),
      .hold_blk(rcd_blk)
  );

  // ACT, RD and WR to precharge
  chn_timing_cnt #(
      .NSRC(3),
      .W(W)
  ) u_pre (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .src_val0({val0[S_WRPRE*W+:W], val0[S_RTP*W+:W], val0[S_RAS*W+:W]}),
      .src_val1({val1[S_WRPRE*W+:W], val1[S_RTP*W+:W], val1[S_RAS*W+:W]}),
      .src_le0({le0[2*S_WRPRE+:2], le0[2*S_RTP+:2], le0[2*S_RAS+:2]}),
      .src_le1({le1[2*S_WRPRE+:2], le1[2*S_RTP+:2], le1[2*S_RAS+:2]}),
      .src_hit0({wr[0], rd[0], act[0]}),
      .src_hit1({wr[1], rd[1], act[1]}),
      .rdy_next(pre_now),
      .rdy_ahead(pre_rdy),
      .hold_blk(pre_blk)
  );

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
