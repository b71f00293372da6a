// Timing engine channel-wide counters

module chn_timing_glob #(
    parameter integer NV = 38,
    parameter integer W = 17,
    parameter integer WL_ANY = 21,
    parameter integer TP_RDSPAN = 36,
    parameter integer TP_WRSPAN = 37
) (
    clk,
    rst_n,
    step,
    step_next,
    val0,
    val1,
    le0,
    le1,
    xdsm_val0,
    xdsm_val1,
    xdsm_le0,
    xdsm_le1,
    cmd_flat,
    hit_act,
    hit_rd,
    hit_wr,
    hit_mrr,
    hit_mrw,
    hit_any,
    hit_fc,
    swap,
    swap_cmdpd,
    any_rdy,
    mrd_rdy,
    mrw_rdy,
    zq_rdy,
    cke_rdy,
    sr_rdy,
    fc_rdy,
    cmdpd_rdy,
    rrd_rdy,
    pbr_rdy,
    wck_rdy,
    span_rdy,
    faw_rdy,
    faw_rdy2,
    span_now,
    any_blk,
    mrd_blk,
    rrd_blk,
    pbr_blk,
    wck_now,
    wck_blk,
    span_blk
);

  // Counters leave unused the readiness form that the block does not read
  /* verilator lint_off PINCONNECTEMPTY */

  `include "chn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [1:0] step;
  input wire [1:0] step_next;
  // Latencies, spans of other units and per-bank parameters are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NV*W-1:0] val0;
  input wire [NV*W-1:0] val1;
  input wire [2*NV-1:0] le0;
  input wire [2*NV-1:0] le1;
  input wire [2*CHN_NUM_CMDS-1:0] cmd_flat;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [WL_ANY-1:0] xdsm_val0;
  input wire [WL_ANY-1:0] xdsm_val1;
  input wire [1:0] xdsm_le0;
  input wire [1:0] xdsm_le1;
  input wire [1:0] hit_act;
  input wire [1:0] hit_rd;
  input wire [1:0] hit_wr;
  input wire [1:0] hit_mrr;
  input wire [1:0] hit_mrw;
  input wire [1:0] hit_any;
  input wire [1:0] hit_fc;
  input wire swap;
  input wire [W-1:0] swap_cmdpd;
  output wire [1:0] any_rdy;
  output wire [1:0] mrd_rdy;
  output wire [1:0] mrw_rdy;
  output wire [1:0] zq_rdy;
  output wire [1:0] cke_rdy;
  output wire [1:0] sr_rdy;
  output wire [1:0] fc_rdy;
  output wire [1:0] cmdpd_rdy;
  output wire [1:0] rrd_rdy;
  output wire [1:0] pbr_rdy;
  output wire [1:0] wck_rdy;
  output wire [1:0] span_rdy;
  output wire [1:0] faw_rdy;
  output wire [1:0] faw_rdy2;
  output wire [1:0] span_now;
  output wire [1:0] any_blk;
  output wire [1:0] mrd_blk;
  output wire [1:0] rrd_blk;
  output wire [1:0] pbr_blk;
  output wire [1:0] wck_now;
  output wire [1:0] wck_blk;
  output wire [1:0] span_blk;

  wire [CHN_NUM_CMDS-1:0] cmd0 = cmd_flat[0+:CHN_NUM_CMDS];
  wire [CHN_NUM_CMDS-1:0] cmd1 = cmd_flat[CHN_NUM_CMDS+:CHN_NUM_CMDS];

  // Four-activate window
  reg [1:0] faw_ptr;
  wire [1:0] faw_ptr_next;
  wire [7:0] faw_slot_rdy;
  genvar g;

  // Space every command after REFAB, MRR, ZQ latch and exits
  chn_timing_cnt #(
      .NSRC(6),
      .W(WL_ANY)
  ) u_any (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .src_val0({
        xdsm_val0,
        4'd0,
        val0[CHN_TP_TXSR*W+:W],
        4'd0,
        val0[CHN_TP_TXP*W+:W],
        4'd0,
        val0[CHN_TP_TZQLAT*W+:W],
        4'd0,
        val0[CHN_TP_TMRR*W+:W],
        4'd0,
        val0[CHN_TP_TRFCAB*W+:W]
      }),
      .src_val1({
        xdsm_val1,
        4'd0,
        val1[CHN_TP_TXSR*W+:W],
        4'd0,
        val1[CHN_TP_TXP*W+:W],
        4'd0,
        val1[CHN_TP_TZQLAT*W+:W],
        4'd0,
        val1[CHN_TP_TMRR*W+:W],
        4'd0,
        val1[CHN_TP_TRFCAB*W+:W]
      }),
      .src_le0({
        xdsm_le0,
        le0[2*CHN_TP_TXSR+:2],
        le0[2*CHN_TP_TXP+:2],
        le0[2*CHN_TP_TZQLAT+:2],
        le0[2*CHN_TP_TMRR+:2],
        le0[2*CHN_TP_TRFCAB+:2]
      }),
      .src_le1({
        xdsm_le1,
        le1[2*CHN_TP_TXSR+:2],
        le1[2*CHN_TP_TXP+:2],
        le1[2*CHN_TP_TZQLAT+:2],
        le1[2*CHN_TP_TMRR+:2],
        le1[2*CHN_TP_TRFCAB+:2]
      }),
      .src_hit0({
        cmd0[CHN_CMD_DSX],
        cmd0[CHN_CMD_SRX],
        cmd0[CHN_CMD_PDX],
        cmd0[CHN_CMD_ZQLATCH],
        cmd0[CHN_CMD_MRR],
        cmd0[CHN_CMD_REFAB]
      }),
      .src_hit1({
        cmd1[CHN_CMD_DSX],
        cmd1[CHN_CMD_SRX],
        cmd1[CHN_CMD_PDX],
        cmd1[CHN_CMD_ZQLATCH],
        cmd1[CHN_CMD_MRR],
        cmd1[CHN_CMD_REFAB]
      }),
      .rdy_next(),
      .rdy_ahead(any_rdy),
      .hold_blk(any_blk)
  );

  // Single-source counters
  chn_timing_cnt #(
      .NSRC(1),
      .W(W)
  ) u_mrd (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .src_val0(val0[CHN_TP_TMRD*W+:W]),
      .src_val1(val1[CHN_TP_TMRD*W+:W]),
      .src_le0(le0[2*CHN_TP_TMRD+:2]),
      .src_le1(le1[2*CHN_TP_TMRD+:2]),
      .src_hit0(hit_mrw[0]),
      .src_hit1(hit_mrw[1]),
      .rdy_next(),
      .rdy_ahead(mrd_rdy),
      .hold_blk(mrd_blk)
  );

  chn_timing_cnt #(
      .NSRC(1),
      .W(W)
  ) u_mrw (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .src_val0(val0[CHN_TP_TMRW*W+:W]),
      .src_val1(val1[CHN_TP_TMRW*W+:W]),
      .src_le0(le0[2*CHN_TP_TMRW+:2]),
      .src_le1(le1[2*CHN_TP_TMRW+:2]),
      .src_hit0(hit_mrw[0]),
      .src_hit1(hit_mrw[1]),
      .rdy_next(),
      .rdy_ahead(mrw_rdy),
      .hold_blk()
  );

  chn_timing_cnt #(
      .NSRC(1),
      .W(W)
  ) u_zq (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .src_val0(val0[CHN_TP_TZQCAL*W+:W]),
      .src_val1(val1[CHN_TP_TZQCAL*W+:W]),
      .src_le0(le0[2*CHN_TP_TZQCAL+:2]),
      .src_le1(le1[2*CHN_TP_TZQCAL+:2]),
      .src_hit0(cmd0[CHN_CMD_ZQSTART]),
      .src_hit1(cmd1[CHN_CMD_ZQSTART]),
      .rdy_next(),
      .rdy_ahead(zq_rdy),
      .hold_blk()
  );

  chn_timing_cnt #(
      .NSRC(1),
      .W(W)
  ) u_cke (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .src_val0(val0[CHN_TP_TCKE*W+:W]),
      .src_val1(val1[CHN_TP_TCKE*W+:W]),
      .src_le0(le0[2*CHN_TP_TCKE+:2]),
      .src_le1(le1[2*CHN_TP_TCKE+:2]),
      .src_hit0(cmd0[CHN_CMD_PDE]),
      .src_hit1(cmd1[CHN_CMD_PDE]),
      .rdy_next(),
      .rdy_ahead(cke_rdy),
      .hold_blk()
  );

  chn_timing_cnt #(
      .NSRC(1),
      .W(W)
  ) u_sr (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .src_val0(val0[CHN_TP_TSR*W+:W]),
      .src_val1(val1[CHN_TP_TSR*W+:W]),
      .src_le0(le0[2*CHN_TP_TSR+:2]),
      .src_le1(le1[2*CHN_TP_TSR+:2]),
      .src_hit0(cmd0[CHN_CMD_SRE]),
      .src_hit1(cmd1[CHN_CMD_SRE]),
      .rdy_next(),
      .rdy_ahead(sr_rdy),
      .hold_blk()
  );

  chn_timing_cnt #(
      .NSRC(1),
      .W(W)
  ) u_fc (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .src_val0(val0[CHN_TP_TFC*W+:W]),
      .src_val1(val1[CHN_TP_TFC*W+:W]),
      .src_le0(le0[2*CHN_TP_TFC+:2]),
      .src_le1(le1[2*CHN_TP_TFC+:2]),
      .src_hit0(hit_fc[0]),
      .src_hit1(hit_fc[1]),
      .rdy_next(),
      .rdy_ahead(fc_rdy),
      .hold_blk()
  );

  // The SRX and ZQLATCH of a switch are timed with the old set at the old rate, although the
  // device already runs at the new one, so the swap restarts tCMDPD with the new set
  wire [1:0] swap_cmdpd_le0 = {1'b0, swap_cmdpd == {W{1'b0}}};
  wire [1:0] swap_cmdpd_le1 = {1'b0, swap_cmdpd <= {{(W - 1) {1'b0}}, 1'b1}};

  chn_timing_cnt #(
      .NSRC(2),
      .W(W)
  ) u_cmdpd (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .src_val0({swap_cmdpd, val0[CHN_TP_TCMDPD*W+:W]}),
      .src_val1({swap_cmdpd, val1[CHN_TP_TCMDPD*W+:W]}),
      .src_le0({swap_cmdpd_le0, le0[2*CHN_TP_TCMDPD+:2]}),
      .src_le1({swap_cmdpd_le1, le1[2*CHN_TP_TCMDPD+:2]}),
      .src_hit0({swap, hit_any[0] & ~hit_any[1]}),
      .src_hit1({1'b0, hit_any[1]}),
      .rdy_next(),
      .rdy_ahead(cmdpd_rdy),
      .hold_blk()
  );

  chn_timing_cnt #(
      .NSRC(1),
      .W(W)
  ) u_rrd (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .src_val0(val0[CHN_TP_TRRD*W+:W]),
      .src_val1(val1[CHN_TP_TRRD*W+:W]),
      .src_le0(le0[2*CHN_TP_TRRD+:2]),
      .src_le1(le1[2*CHN_TP_TRRD+:2]),
      .src_hit0(hit_act[0]),
      .src_hit1(hit_act[1]),
      .rdy_next(),
      .rdy_ahead(rrd_rdy),
      .hold_blk(rrd_blk)
  );

  chn_timing_cnt #(
      .NSRC(1),
      .W(W)
  ) u_pbr (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .src_val0(val0[CHN_TP_TPBR2PBR*W+:W]),
      .src_val1(val1[CHN_TP_TPBR2PBR*W+:W]),
      .src_le0(le0[2*CHN_TP_TPBR2PBR+:2]),
      .src_le1(le1[2*CHN_TP_TPBR2PBR+:2]),
      .src_hit0(cmd0[CHN_CMD_REFPB]),
      .src_hit1(cmd1[CHN_CMD_REFPB]),
      .rdy_next(),
      .rdy_ahead(pbr_rdy),
      .hold_blk(pbr_blk)
  );

  chn_timing_cnt #(
      .NSRC(1),
      .W(W)
  ) u_wck (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .src_val0(val0[CHN_TP_TWCKENL*W+:W]),
      .src_val1(val1[CHN_TP_TWCKENL*W+:W]),
      .src_le0(le0[2*CHN_TP_TWCKENL+:2]),
      .src_le1(le1[2*CHN_TP_TWCKENL+:2]),
      .src_hit0(cmd0[CHN_CMD_CASWS]),
      .src_hit1(cmd1[CHN_CMD_CASWS]),
      .rdy_next(wck_now),
      .rdy_ahead(wck_rdy),
      .hold_blk(wck_blk)
  );

  // Track data in flight at the device or the DFI
  chn_timing_cnt #(
      .NSRC(2),
      .W(W)
  ) u_span (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .src_val0({val0[TP_WRSPAN*W+:W], val0[TP_RDSPAN*W+:W]}),
      .src_val1({val1[TP_WRSPAN*W+:W], val1[TP_RDSPAN*W+:W]}),
      .src_le0({le0[2*TP_WRSPAN+:2], le0[2*TP_RDSPAN+:2]}),
      .src_le1({le1[2*TP_WRSPAN+:2], le1[2*TP_RDSPAN+:2]}),
      .src_hit0({hit_wr[0], hit_rd[0] | hit_mrr[0]}),
      .src_hit1({hit_wr[1], hit_rd[1] | hit_mrr[1]}),
      .rdy_next(span_now),
      .rdy_ahead(span_rdy),
      .hold_blk(span_blk)
  );

  // Four-activate window, one counter per remembered ACT
  assign faw_ptr_next = faw_ptr + {1'b0, |hit_act};

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_faw
      wire mine = (faw_ptr == g[1:0]);
      chn_timing_cnt #(
          .NSRC(1),
          .W(W)
      ) u_faw (
          .clk(clk),
          .rst_n(rst_n),
          .step(step),
          .step_next(step_next),
          .src_val0(val0[CHN_TP_TFAW*W+:W]),
          .src_val1(val1[CHN_TP_TFAW*W+:W]),
          .src_le0(le0[2*CHN_TP_TFAW+:2]),
          .src_le1(le1[2*CHN_TP_TFAW+:2]),
          .src_hit0(hit_act[0] & ~hit_act[1] & mine),
          .src_hit1(hit_act[1] & mine),
          .rdy_next(),
          .rdy_ahead(faw_slot_rdy[2*g+:2]),
          .hold_blk()
      );
    end
  endgenerate

  assign faw_rdy = faw_slot_rdy[2*faw_ptr_next+:2];

  // Window of the ACT after next, for an ACT held in the issue register
  wire [1:0] faw_ptr_after = faw_ptr_next + 2'd1;
  assign faw_rdy2 = faw_slot_rdy[2*faw_ptr_after+:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      faw_ptr <= 2'd0;
    end else begin
      faw_ptr <= faw_ptr_next;
    end
  end

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
