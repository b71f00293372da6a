// Timing engine per-bank and per-bank-group counters

module chn_timing_banks #(
    parameter integer NUM_BANKS = 16,
    parameter integer BANK_STEP = 1,
    parameter integer NV = 38,
    parameter integer W = 17
) (
    clk,
    rst_n,
    step,
    step_next,
    rate_mask,
    rate_mask_next,
    rppb_len,
    val0,
    val1,
    le0,
    le1,
    prea_wins,
    hit_rd,
    hit_wr,
    hit_mrr,
    cmd_v,
    cmd_code,
    cmd_bank,
    cmd_row,
    cmd_ap,
    rdbg_rdy,
    wrbg_rdy,
    tm_bank_open,
    tm_bank_row,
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
    rdbg_blk,
    wrbg_blk,
    act_blk,
    prech_blk,
    busy_blk,
    rcd_blk,
    pre_blk
);

  // Counters leave unused the readiness form that the block does not read
  /* verilator lint_off PINCONNECTEMPTY */

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NB = NUM_BANKS;
  localparam integer NBG = (NB - 1) * BANK_STEP / 4 + 1;
  localparam integer NBS = 10;

  input wire clk;
  input wire rst_n;
  input wire [1:0] step;
  input wire [1:0] step_next;
  input wire [1:0] rate_mask;
  input wire [1:0] rate_mask_next;
  input wire [3:0] rppb_len;
  // Channel-wide parameters are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NV*W-1:0] val0;
  input wire [NV*W-1:0] val1;
  input wire [2*NV-1:0] le0;
  input wire [2*NV-1:0] le1;
  /* verilator lint_on UNUSEDSIGNAL */
  // PREA against an internal precharge, by phase of each: {PREA phase, precharge phase}
  input wire [3:0] prea_wins;
  input wire [1:0] hit_rd;
  input wire [1:0] hit_wr;
  input wire [1:0] hit_mrr;
  input wire [1:0] cmd_v;
  input wire [2*CHN_CMD_W-1:0] cmd_code;
  input wire [2*CHN_BANK_W-1:0] cmd_bank;
  input wire [2*CHN_ROW_W-1:0] cmd_row;
  input wire [1:0] cmd_ap;
  output wire [2*NBG-1:0] rdbg_rdy;
  output wire [2*NBG-1:0] wrbg_rdy;
  output wire [NB-1:0] tm_bank_open;
  output wire [NB*CHN_ROW_W-1:0] tm_bank_row;
  output wire [NB-1:0] bank_closing;
  output wire [NB-1:0] open_next;
  output wire [NB-1:0] idle_next;
  output wire [NB-1:0] closing_next;
  output wire [NB-1:0] idle_ahead;
  output wire [NB-1:0] closing_ahead;
  output wire [2*NB-1:0] act_rdy;
  output wire [2*NB-1:0] prech_rdy;
  output wire [2*NB-1:0] busy_rdy;
  output wire [2*NB-1:0] rcd_rdy;
  output wire [2*NB-1:0] pre_rdy;
  output wire [2*NBG-1:0] rdbg_blk;
  output wire [2*NBG-1:0] wrbg_blk;
  output wire [2*NB-1:0] act_blk;
  output wire [2*NB-1:0] prech_blk;
  output wire [2*NB-1:0] busy_blk;
  output wire [2*NB-1:0] rcd_blk;
  output wire [2*NB-1:0] pre_blk;

  genvar g;
  genvar b;

  // Space column commands per bank group
  generate
    for (g = 0; g < NBG; g = g + 1) begin : g_bg
      wire [1:0] same;
      assign same[0] = (cmd_bank[CHN_BA_W+:CHN_BG_W] == g[CHN_BG_W-1:0]);
      assign same[1] = (cmd_bank[CHN_BANK_W+CHN_BA_W+:CHN_BG_W] == g[CHN_BG_W-1:0]);

      chn_timing_cnt #(
          .NSRC(4),
          .W(W)
      ) u_rdbg (
          .clk(clk),
          .rst_n(rst_n),
          .step(step),
          .step_next(step_next),
          .src_val0({
            val0[CHN_TP_TWTRS*W+:W],
            val0[CHN_TP_TWTRL*W+:W],
            val0[CHN_TP_TCCDS*W+:W],
            val0[CHN_TP_TCCDL*W+:W]
          }),
          .src_val1({
            val1[CHN_TP_TWTRS*W+:W],
            val1[CHN_TP_TWTRL*W+:W],
            val1[CHN_TP_TCCDS*W+:W],
            val1[CHN_TP_TCCDL*W+:W]
          }),
          .src_le0({
            le0[2*CHN_TP_TWTRS+:2],
            le0[2*CHN_TP_TWTRL+:2],
            le0[2*CHN_TP_TCCDS+:2],
            le0[2*CHN_TP_TCCDL+:2]
          }),
          .src_le1({
            le1[2*CHN_TP_TWTRS+:2],
            le1[2*CHN_TP_TWTRL+:2],
            le1[2*CHN_TP_TCCDS+:2],
            le1[2*CHN_TP_TCCDL+:2]
          }),
          .src_hit0({
            hit_wr[0] & ~same[0], hit_wr[0] & same[0], hit_rd[0] & ~same[0], hit_rd[0] & same[0]
          }),
          .src_hit1({
            hit_wr[1] & ~same[1], hit_wr[1] & same[1], hit_rd[1] & ~same[1], hit_rd[1] & same[1]
          }),
          .rdy_next(),
          .rdy_ahead(rdbg_rdy[2*g+:2]),
          .hold_blk(rdbg_blk[2*g+:2])
      );

      chn_timing_cnt #(
          .NSRC(3),
          .W(W)
      ) u_wrbg (
          .clk(clk),
          .rst_n(rst_n),
          .step(step),
          .step_next(step_next),
          .src_val0({val0[CHN_TP_TRTW*W+:W], val0[CHN_TP_TCCDS*W+:W], val0[CHN_TP_TCCDL*W+:W]}),
          .src_val1({val1[CHN_TP_TRTW*W+:W], val1[CHN_TP_TCCDS*W+:W], val1[CHN_TP_TCCDL*W+:W]}),
          .src_le0({le0[2*CHN_TP_TRTW+:2], le0[2*CHN_TP_TCCDS+:2], le0[2*CHN_TP_TCCDL+:2]}),
          .src_le1({le1[2*CHN_TP_TRTW+:2], le1[2*CHN_TP_TCCDS+:2], le1[2*CHN_TP_TCCDL+:2]}),
          .src_hit0({hit_rd[0] | hit_mrr[0], hit_wr[0] & ~same[0], hit_wr[0] & same[0]}),
          .src_hit1({hit_rd[1] | hit_mrr[1], hit_wr[1] & ~same[1], hit_wr[1] & same[1]}),
          .rdy_next(),
          .rdy_ahead(wrbg_rdy[2*g+:2]),
          .hold_blk(wrbg_blk[2*g+:2])
      );
    end
  endgenerate

  // Per-bank state and counters
  wire [NBS*W-1:0] bank_val0 = {
    val0[CHN_TP_TWRPRE*W+:W],
    val0[CHN_TP_TRTP*W+:W],
    val0[CHN_TP_TRAS*W+:W],
    val0[CHN_TP_TRCD*W+:W],
    val0[CHN_TP_TRFMPB*W+:W],
    val0[CHN_TP_TRFCPB*W+:W],
    val0[CHN_TP_TRPAB*W+:W],
    val0[CHN_TP_TRPPB*W+:W],
    val0[CHN_TP_TPBR2ACT*W+:W],
    val0[CHN_TP_TRC*W+:W]
  };
  wire [NBS*W-1:0] bank_val1 = {
    val1[CHN_TP_TWRPRE*W+:W],
    val1[CHN_TP_TRTP*W+:W],
    val1[CHN_TP_TRAS*W+:W],
    val1[CHN_TP_TRCD*W+:W],
    val1[CHN_TP_TRFMPB*W+:W],
    val1[CHN_TP_TRFCPB*W+:W],
    val1[CHN_TP_TRPAB*W+:W],
    val1[CHN_TP_TRPPB*W+:W],
    val1[CHN_TP_TPBR2ACT*W+:W],
    val1[CHN_TP_TRC*W+:W]
  };
  wire [2*NBS-1:0] bank_le0 = {
    le0[2*CHN_TP_TWRPRE+:2],
    le0[2*CHN_TP_TRTP+:2],
    le0[2*CHN_TP_TRAS+:2],
    le0[2*CHN_TP_TRCD+:2],
    le0[2*CHN_TP_TRFMPB+:2],
    le0[2*CHN_TP_TRFCPB+:2],
    le0[2*CHN_TP_TRPAB+:2],
    le0[2*CHN_TP_TRPPB+:2],
    le0[2*CHN_TP_TPBR2ACT+:2],
    le0[2*CHN_TP_TRC+:2]
  };
  wire [2*NBS-1:0] bank_le1 = {
    le1[2*CHN_TP_TWRPRE+:2],
    le1[2*CHN_TP_TRTP+:2],
    le1[2*CHN_TP_TRAS+:2],
    le1[2*CHN_TP_TRCD+:2],
    le1[2*CHN_TP_TRFMPB+:2],
    le1[2*CHN_TP_TRFCPB+:2],
    le1[2*CHN_TP_TRPAB+:2],
    le1[2*CHN_TP_TRPPB+:2],
    le1[2*CHN_TP_TPBR2ACT+:2],
    le1[2*CHN_TP_TRC+:2]
  };

  generate
    for (b = 0; b < NB; b = b + 1) begin : g_bank
      wire [1:0] a_rdy;
      wire [1:0] pc_rdy;
      wire [1:0] bz_rdy;
      wire [1:0] rc_rdy;
      wire [1:0] pr_rdy;
      wire [1:0] a_blk;
      wire [1:0] pc_blk;
      wire [1:0] bz_blk;
      wire [1:0] rc_blk;
      wire [1:0] pr_blk;

      chn_timing_bank #(
          .BANK_ID(b * BANK_STEP),
          .W(W)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .step(step),
          .step_next(step_next),
          .rate_mask(rate_mask),
          .rate_mask_next(rate_mask_next),
          .rppb_len(rppb_len),
          .cmd_v(cmd_v),
          .cmd_code(cmd_code),
          .cmd_bank(cmd_bank),
          .cmd_row(cmd_row),
          .cmd_ap(cmd_ap),
          .val0(bank_val0),
          .val1(bank_val1),
          .le0(bank_le0),
          .le1(bank_le1),
          .prea_wins(prea_wins),
          .bank_open(tm_bank_open[b]),
          .bank_row(tm_bank_row[b*CHN_ROW_W+:CHN_ROW_W]),
          .bank_closing(bank_closing[b]),
          .open_next(open_next[b]),
          .idle_next(idle_next[b]),
          .closing_next(closing_next[b]),
          .idle_ahead(idle_ahead[b]),
          .closing_ahead(closing_ahead[b]),
          .act_rdy(a_rdy),
          .prech_rdy(pc_rdy),
          .busy_rdy(bz_rdy),
          .rcd_rdy(rc_rdy),
          .pre_rdy(pr_rdy),
          .act_blk(a_blk),
          .prech_blk(pc_blk),
          .busy_blk(bz_blk),
          .rcd_blk(rc_blk),
          .pre_blk(pr_blk)
      );

      assign act_rdy[b] = a_rdy[0];
      assign act_rdy[NB+b] = a_rdy[1];
      assign prech_rdy[b] = pc_rdy[0];
      assign prech_rdy[NB+b] = pc_rdy[1];
      assign busy_rdy[b] = bz_rdy[0];
      assign busy_rdy[NB+b] = bz_rdy[1];
      assign rcd_rdy[b] = rc_rdy[0];
      assign rcd_rdy[NB+b] = rc_rdy[1];
      assign pre_rdy[b] = pr_rdy[0];
      assign pre_rdy[NB+b] = pr_rdy[1];
      assign act_blk[b] = a_blk[0];
      assign act_blk[NB+b] = a_blk[1];
      assign prech_blk[b] = pc_blk[0];
      assign prech_blk[NB+b] = pc_blk[1];
      assign busy_blk[b] = bz_blk[0];
      assign busy_blk[NB+b] = bz_blk[1];
      assign rcd_blk[b] = rc_blk[0];
      assign rcd_blk[NB+b] = rc_blk[1];
      assign pre_blk[b] = pr_blk[0];
      assign pre_blk[NB+b] = pr_blk[1];
    end
  endgenerate

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
