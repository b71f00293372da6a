// Timing engine

module chn_timing #(
    parameter integer NUM_BANKS = 16,
    parameter integer BANK_STEP = 1
) (
    clk,
    rst_n,
    cur_rate,
    tset_wr_en,
    tset_wr_idx,
    tset_wr_data,
    sw_swap,
    cfg_pwr,
    iss_cd,
    tm_act_ok,
    tm_rd_ok,
    tm_wr_ok,
    tm_pre_ok,
    tm_refpb_ok,
    tm_rfm_ok,
    tm_cmd_ok,
    tm_bank_open,
    tm_bank_row,
    tm_phase_mask,
    tm_wck_on,
    tm_wck_synced,
    tm_bus_idle,
    tm_data_slots,
    tm_rd_lat,
    tm_wr_lat,
    banks_closed
);

  // Counters leave unused the readiness form that the block does not read
  /* verilator lint_off PINCONNECTEMPTY */

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NB = NUM_BANKS;
  // Bank b answers to bank address b * BANK_STEP
  localparam integer NBG = (NB - 1) * BANK_STEP / 4 + 1;
  localparam integer W = CHN_TP_W + 1;
  localparam integer WL_ANY = CHN_TP_W + 5;
  localparam integer TP_RDSPAN = CHN_TP_NUM;
  localparam integer TP_WRSPAN = CHN_TP_NUM + 1;
  localparam integer NV = CHN_TP_NUM + 2;

  input wire clk;
  input wire rst_n;
  input wire [CHN_RATE_W-1:0] cur_rate;
  input wire tset_wr_en;
  input wire [CHN_TP_IDX_W-1:0] tset_wr_idx;
  input wire [CHN_TP_W-1:0] tset_wr_data;
  input wire sw_swap;
  // Only the WCK idle time of the power bus is used here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CHN_CW_W-1:0] cfg_pwr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [2*CHN_CD_W-1:0] iss_cd;
  output wire [2*NB-1:0] tm_act_ok;
  output wire [2*NB-1:0] tm_rd_ok;
  output wire [2*NB-1:0] tm_wr_ok;
  output wire [2*NB-1:0] tm_pre_ok;
  output wire [2*NB-1:0] tm_refpb_ok;
  output wire [2*NB-1:0] tm_rfm_ok;
  output wire [2*CHN_NUM_CMDS-1:0] tm_cmd_ok;
  output wire [NB-1:0] tm_bank_open;
  output wire [NB*CHN_ROW_W-1:0] tm_bank_row;
  output wire [1:0] tm_phase_mask;
  output reg tm_wck_on;
  output wire tm_wck_synced;
  output wire tm_bus_idle;
  output wire [1:0] tm_data_slots;
  output wire [CHN_TP_W-1:0] tm_rd_lat;
  output wire [CHN_TP_W-1:0] tm_wr_lat;
  output wire banks_closed;

  // Timing sets
  reg [CHN_TP_W-1:0] tset0[0:CHN_TP_NUM-1];
  reg [CHN_TP_W-1:0] tset1[0:CHN_TP_NUM-1];
  reg active_set;
  wire [CHN_TP_W-1:0] tp[0:NV-1];

  // Rate stepping; the CK phase follows the rate itself, as in the PHY interface
  reg rate_6400_q;
  reg rate_1600_q;
  reg two_ck_q;
  wire rate_6400;
  wire rate_1600;
  reg odd_q;
  wire odd_next;
  wire cmd_cycle;
  wire [1:0] step;
  wire [1:0] rate_mask;
  reg spill_q;
  wire spill_next;

  // Adjusted parameter values; latencies and tXDSM are used in other forms
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NV*W-1:0] val0;
  wire [NV*W-1:0] val1;
  wire [2*NV-1:0] le0;
  wire [2*NV-1:0] le1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WL_ANY-1:0] xdsm_val0;
  wire [WL_ANY-1:0] xdsm_val1;
  wire [1:0] xdsm_le0;
  wire [1:0] xdsm_le1;

  // Decoded commands per phase
  wire [1:0] cmd_v;
  wire [2*CHN_CMD_W-1:0] cmd_code;
  wire [2*CHN_BANK_W-1:0] cmd_bank;
  wire [2*CHN_ROW_W-1:0] cmd_row;
  wire [1:0] cmd_ap;
  wire [1:0] cmd_bl16;
  wire [2*CHN_MA_W-1:0] cmd_ma;
  reg [CHN_NUM_CMDS-1:0] is_cmd[0:1];
  wire [1:0] hit_act;
  wire [1:0] hit_rd;
  wire [1:0] hit_wr;
  wire [1:0] hit_mrr;
  wire [1:0] hit_mrw;
  wire [1:0] hit_any;

  // Power state
  reg [CHN_PST_W-1:0] pst_q;
  reg [CHN_PST_W-1:0] pst_next;

  // Counter readiness of the next cycle, bit 0 phase 0 and bit 1 phase 1
  wire [1:0] any_rdy;
  wire [1:0] mrd_rdy;
  wire [1:0] mrw_rdy;
  wire [1:0] zq_rdy;
  wire [1:0] cke_rdy;
  wire [1:0] sr_rdy;
  wire [1:0] fc_rdy;
  wire [1:0] cmdpd_rdy;
  wire [1:0] rrd_rdy;
  wire [1:0] pbr_rdy;
  wire [1:0] wck_rdy;
  wire [1:0] span_rdy;
  wire [1:0] faw_rdy;
  wire [1:0] bus_rd_rdy;
  wire [1:0] bus_wr_rdy;
  wire [1:0] bus_mrr_rdy;
  wire bus_empty_next;
  wire bus_lost;
  wire [1:0] bus_slots;
  wire [2*NBG-1:0] rdbg_rdy;
  wire [2*NBG-1:0] wrbg_rdy;
  wire [1:0] faw_rdy2;
  // Only phase 0 of the present span readiness is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] span_now;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] any_blk;
  wire [1:0] mrd_blk;
  wire [1:0] rrd_blk;
  wire [1:0] pbr_blk;
  wire [2*NBG-1:0] rdbg_blk;
  wire [2*NBG-1:0] wrbg_blk;
  wire [1:0] dev_rd_blk;
  wire [1:0] dev_wr_blk;
  wire [1:0] dfi_rd_blk;
  wire [1:0] dfi_wr_blk;

  // Bank state
  // Auto-precharge pending, kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NB-1:0] bank_closing;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NB-1:0] open_next;
  // Idle state is read by the tables in its look-ahead form
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NB-1:0] idle_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NB-1:0] closing_next;
  wire [NB-1:0] idle_ahead;
  wire [NB-1:0] closing_ahead;
  wire [2*NB-1:0] act_rdy;
  wire [2*NB-1:0] prech_rdy;
  wire [2*NB-1:0] busy_rdy;
  wire [2*NB-1:0] rcd_rdy;
  wire [2*NB-1:0] pre_rdy;
  wire [2*NB-1:0] act_blk;
  wire [2*NB-1:0] prech_blk;
  wire [2*NB-1:0] busy_blk;
  wire [2*NB-1:0] rcd_blk;
  wire [2*NB-1:0] pre_blk;

  // WCK
  reg wck_on_q;
  wire wck_on_next;
  reg wck_synced_q;
  reg wck_ahead_q;
  // Phase 1 forms are not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] wck_now;
  wire [1:0] wck_blk;
  wire [1:0] span_blk;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CHN_CW_WCK_IDLE_W-1:0] wck_idle_q;
  reg [CHN_CW_WCK_IDLE_W-1:0] wck_idle_d;
  reg wck_idle_done_q;
  wire wck_stop;


  integer i;
  genvar g;

  // Write the free set, swap on request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_set <= 1'b0;
      for (i = 0; i < CHN_TP_NUM; i = i + 1) begin
        tset0[i] <= {CHN_TP_W{1'b0}};
        tset1[i] <= {CHN_TP_W{1'b0}};
      end
    end else begin
      if (tset_wr_en && (tset_wr_idx < CHN_TP_NUM[CHN_TP_IDX_W-1:0])) begin
        if (active_set) begin
          tset0[tset_wr_idx] <= tset_wr_data;
        end else begin
          tset1[tset_wr_idx] <= tset_wr_data;
        end
      end
      if (sw_swap) begin
        active_set <= ~active_set;
      end
    end
  end

  generate
    for (g = 0; g < CHN_TP_NUM; g = g + 1) begin : g_tp
      assign tp[g] = active_set ? tset1[g] : tset0[g];
    end
  endgenerate

  // Data spans from a column command to the end of its DFI and device transfers
  function automatic [CHN_TP_W-1:0] span;
    input [CHN_TP_W-1:0] a;
    input [CHN_TP_W-1:0] c;
    reg [CHN_TP_W:0] sum;
    begin
      sum  = ((a > c) ? {1'b0, a} : {1'b0, c}) + {{(CHN_TP_W - 2) {1'b0}}, 3'd6};
      span = sum[CHN_TP_W] ? {CHN_TP_W{1'b1}} : sum[CHN_TP_W-1:0];
    end
  endfunction

  assign tp[TP_RDSPAN] = span(tp[CHN_TP_RL], tp[CHN_TP_PHYRDEN]);
  assign tp[TP_WRSPAN] = span(tp[CHN_TP_WL], tp[CHN_TP_PHYWRDATA]);
  assign tm_rd_lat = tp[CHN_TP_PHYRDEN];
  assign tm_wr_lat = tp[CHN_TP_PHYWRDATA];

  // Decode the rate one cycle late. The rate changes only at the swap, and the readiness
  // tables block every command in that cycle and the next, which were computed for the old rate.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_6400_q <= 1'b1;
      rate_1600_q <= 1'b0;
    end else begin
      rate_6400_q <= (cur_rate == CHN_RATE_6400);
      rate_1600_q <= (cur_rate == CHN_RATE_1600);
    end
  end

  // Count one CK in the cycle after a swap from 6400, which already runs at the new rate, so
  // that a counter still running at the swap does not expire one CK early
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      two_ck_q <= 1'b1;
    end else begin
      two_ck_q <= (cur_rate == CHN_RATE_6400) & ~sw_swap;
    end
  end

  // Controller-cycle to CK stepping
  assign rate_6400 = rate_6400_q;
  assign rate_1600 = rate_1600_q;
  assign cmd_cycle = ~rate_1600 | ~odd_q;
  assign odd_next = rate_1600 & ~odd_q;
  assign step = two_ck_q ? 2'd2 : (cmd_cycle ? 2'd1 : 2'd0);
  assign rate_mask = {rate_6400, cmd_cycle};

  // CK of the next cycle, for the tables of the cycle after it, which the pick of the next
  // cycle reads. At 1600 the cycle after next carries a CK edge when the next one does not.
  wire odd_reg_next = (cur_rate == CHN_RATE_1600) & ~odd_q;
  // The swap cycle's tables are never used, so the swap does not enter the next step here
  wire two_ck_next = (cur_rate == CHN_RATE_6400);
  wire [1:0] step_next = two_ck_next ? 2'd2 : (odd_reg_next ? 2'd0 : 2'd1);
  wire [1:0] rate_mask_next = {cur_rate == CHN_RATE_6400, ~odd_reg_next};

  // tRPpb of an auto-precharge in the next cycle, bit 2p+q for its phase p and phase q of the
  // cycle after
  wire rppb_high_zero = (tp[CHN_TP_TRPPB][CHN_TP_W-1:2] == {(CHN_TP_W - 2) {1'b0}});
  wire [3:0] rppb_low = {2'b00, tp[CHN_TP_TRPPB][1:0]};
  wire [3:0] rppb_len;
  assign rppb_len[0] = rppb_high_zero & (rppb_low <= {2'b00, step_next});
  assign rppb_len[1] = rppb_high_zero & (rppb_low <= {2'b00, step_next} + 4'd1);
  assign rppb_len[2] = rppb_high_zero & (rppb_low + 4'd1 <= {2'b00, step_next});
  assign rppb_len[3] = rppb_high_zero & (rppb_low <= {2'b00, step_next});

  wire [1:0] base_mask_ahead = {rate_6400, ~(rate_1600 & ~odd_next)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      odd_q <= 1'b0;
    end else begin
      odd_q <= (cur_rate == CHN_RATE_1600) & ~odd_q;
    end
  end

  // Remaining CK from the start of the next cycle, per phase of issue. A step is at most 2 CK,
  // so the ready flags test the low bits alone and stay off the carry chains.
  // The parameter-against-step flags are registered from the next cycle's step, because the
  // block of the held command reads them in front of the pick. The timing set changes only at
  // a swap, whose next cycle carries no command.
  wire [2:0] step_lo = {1'b0, step_next};
  wire [2:0] step_hi = {1'b0, step_next} + 3'd1;
  wire [2*NV-1:0] le0_d;
  wire [2*NV-1:0] le1_d;
  reg [2*NV-1:0] le0_q;
  reg [2*NV-1:0] le1_q;
  reg [1:0] xdsm_le0_q;

  generate
    for (g = 0; g < NV; g = g + 1) begin : g_adj
      wire [W-1:0] sum0 = {1'b0, tp[g]};
      wire [W-1:0] sum1 = {1'b0, tp[g]} + 1'b1;
      wire [W-1:0] step_w = {{(W - 2) {1'b0}}, step};
      wire high_zero = (tp[g][CHN_TP_W-1:2] == {(CHN_TP_W - 2) {1'b0}});
      wire [2:0] low = {1'b0, tp[g][1:0]};
      assign val0[g*W+:W]  = (sum0 > step_w) ? (sum0 - step_w) : {W{1'b0}};
      assign val1[g*W+:W]  = (sum1 > step_w) ? (sum1 - step_w) : {W{1'b0}};
      assign le0_d[2*g+:2] = {high_zero & (low < step_lo), high_zero & (low <= step_lo)};
      assign le1_d[2*g+:2] = {high_zero & (low <= step_lo), high_zero & (low <= step_hi)};
    end
  endgenerate

  // Decide whether a PREA keeps a later tRPab than an internal precharge's tRPpb, by phase of
  // each. Both remaining times are the parameter less the step, floored at zero, so the raw
  // parameters compare instead, and a tRPpb that the step uses up loses to any tRPab.
  wire [W-1:0] rpab0 = {1'b0, tp[CHN_TP_TRPAB]};
  wire [W-1:0] rpab1 = {1'b0, tp[CHN_TP_TRPAB]} + 1'b1;
  wire [W-1:0] rppb0 = {1'b0, tp[CHN_TP_TRPPB]};
  wire [W-1:0] rppb1 = {1'b0, tp[CHN_TP_TRPPB]} + 1'b1;
  wire [1:0] rppb_le = le0[2*CHN_TP_TRPPB+:2];
  wire [3:0] prea_wins = {
    (rpab1 >= rppb1) | rppb_le[1],
    (rpab1 >= rppb0) | rppb_le[0],
    (rpab0 >= rppb1) | rppb_le[1],
    (rpab0 >= rppb0) | rppb_le[0]
  };

  // Deep-sleep exit counts in units of 16 CK
  wire [WL_ANY-1:0] xdsm_sum0 = {1'b0, tp[CHN_TP_TXDSM], 4'b0000};
  wire [WL_ANY-1:0] xdsm_sum1 = {1'b0, tp[CHN_TP_TXDSM], 4'b0001};
  wire [WL_ANY-1:0] step_any = {{(WL_ANY - 2) {1'b0}}, step};
  wire xdsm_zero = (tp[CHN_TP_TXDSM] == {CHN_TP_W{1'b0}});
  assign xdsm_val0 = (xdsm_sum0 > step_any) ? (xdsm_sum0 - step_any) : {WL_ANY{1'b0}};
  assign xdsm_val1 = (xdsm_sum1 > step_any) ? (xdsm_sum1 - step_any) : {WL_ANY{1'b0}};
  assign xdsm_le1  = {xdsm_zero, xdsm_zero};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      le0_q <= {2 * NV{1'b0}};
      le1_q <= {2 * NV{1'b0}};
      xdsm_le0_q <= 2'b00;
    end else begin
      le0_q <= le0_d;
      le1_q <= le1_d;
      xdsm_le0_q <= {xdsm_zero & (step_next != 2'd0), xdsm_zero};
    end
  end

  assign le0 = le0_q;
  assign le1 = le1_q;
  assign xdsm_le0 = xdsm_le0_q;

  // Decode the issued commands
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_dec
      wire [CHN_CD_W-1:0] cd = iss_cd[g*CHN_CD_W+:CHN_CD_W];
      assign cmd_v[g] = cd[CHN_CD_V];
      assign cmd_code[g*CHN_CMD_W+:CHN_CMD_W] = cd[CHN_CD_CMD+:CHN_CMD_W];
      assign cmd_bank[g*CHN_BANK_W+:CHN_BANK_W] = cd[CHN_CD_BANK+:CHN_BANK_W];
      assign cmd_row[g*CHN_ROW_W+:CHN_ROW_W] = cd[CHN_CD_ROW+:CHN_ROW_W];
      assign cmd_ap[g] = cd[CHN_CD_AP];
      assign cmd_bl16[g] = cd[CHN_CD_BL16];
      assign cmd_ma[g*CHN_MA_W+:CHN_MA_W] = cd[CHN_CD_MA+:CHN_MA_W];
      always @(*) begin
        for (i = 0; i < CHN_NUM_CMDS; i = i + 1) begin
          is_cmd[g][i] = cd[CHN_CD_V] & (cd[CHN_CD_CMD+:CHN_CMD_W] == i[CHN_CMD_W-1:0]);
        end
      end
      assign hit_act[g] = is_cmd[g][CHN_CMD_ACT];
      assign hit_rd[g]  = is_cmd[g][CHN_CMD_RD];
      assign hit_wr[g]  = is_cmd[g][CHN_CMD_WR];
      assign hit_mrr[g] = is_cmd[g][CHN_CMD_MRR];
      assign hit_mrw[g] = is_cmd[g][CHN_CMD_MRW] | is_cmd[g][CHN_CMD_OSCSTART];
      assign hit_any[g] = cd[CHN_CD_V] & (cd[CHN_CD_CMD+:CHN_CMD_W] != CHN_CMD_NOP);
    end
  endgenerate

  // Phase 1 of the next command cycle is lost to the second half of an ACT
  assign spill_next = (rate_6400 ? hit_act[1] : hit_act[0]) | (spill_q & ~cmd_cycle);

  // An ACT's second half reaches the cycle after next only across a cycle without a CK edge
  wire [1:0] mask_ahead = {base_mask_ahead[1], base_mask_ahead[0] & ~(spill_next & odd_next)};

  // The command held in the issue register, for the block it puts on the next cycle
  wire [1:0] bank_class;
  wire [NB-1:0] hold_bank;
  assign bank_class[0] = hit_act[0] | hit_rd[0] | hit_wr[0] | is_cmd[0][CHN_CMD_PRE] |
      is_cmd[0][CHN_CMD_REFPB] | is_cmd[0][CHN_CMD_RFMPB];
  assign bank_class[1] = hit_act[1] | hit_rd[1] | hit_wr[1] | is_cmd[1][CHN_CMD_PRE] |
      is_cmd[1][CHN_CMD_REFPB] | is_cmd[1][CHN_CMD_RFMPB];
  wire hold_v = |hit_any;
  wire hold_all = |(hit_any & ~bank_class);
  wire hold_act = |hit_act;
  wire hold_spill = rate_6400 ? hit_act[1] : hit_act[0];

  generate
    for (g = 0; g < NB; g = g + 1) begin : g_hold
      localparam integer BANK_ADDR = g * BANK_STEP;
      assign hold_bank[g] =
          (bank_class[0] & (cmd_bank[0+:CHN_BANK_W] == BANK_ADDR[CHN_BANK_W-1:0])) |
          (bank_class[1] & (cmd_bank[CHN_BANK_W+:CHN_BANK_W] == BANK_ADDR[CHN_BANK_W-1:0]));
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_q <= 1'b0;
    end else begin
      spill_q <= spill_next;
    end
  end

  // Power state follows the issued commands, phase 0 first
  function automatic [CHN_PST_W-1:0] pst_step;
    input [CHN_PST_W-1:0] state;
    input [CHN_NUM_CMDS-1:0] cmd;
    begin
      pst_step = state;
      case (state)
        CHN_PST_ACTIVE: begin
          if (cmd[CHN_CMD_PDE]) pst_step = CHN_PST_PD;
          else if (cmd[CHN_CMD_SRE]) pst_step = CHN_PST_SR;
        end
        CHN_PST_PD: begin
          if (cmd[CHN_CMD_PDX]) pst_step = CHN_PST_ACTIVE;
        end
        CHN_PST_SR: begin
          if (cmd[CHN_CMD_SRX]) pst_step = CHN_PST_ACTIVE;
          else if (cmd[CHN_CMD_PDE]) pst_step = CHN_PST_SRPD;
          else if (cmd[CHN_CMD_DSE]) pst_step = CHN_PST_DS;
        end
        CHN_PST_SRPD: begin
          if (cmd[CHN_CMD_PDX]) pst_step = CHN_PST_SR;
        end
        CHN_PST_DS: begin
          if (cmd[CHN_CMD_DSX]) pst_step = CHN_PST_SR;
        end
        default: pst_step = state;
      endcase
    end
  endfunction

  always @(*) begin
    pst_next = pst_step(pst_step(pst_q, is_cmd[0]), is_cmd[1]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pst_q <= CHN_PST_ACTIVE;
    end else begin
      pst_q <= pst_next;
    end
  end

  // Set-point change in self-refresh
  wire [1:0] hit_fc;
  assign hit_fc[0] = is_cmd[0][CHN_CMD_MRW] & (pst_q == CHN_PST_SR) &
      (cmd_ma[0+:CHN_MA_W] == CHN_MR_FSP);
  assign hit_fc[1] = is_cmd[1][CHN_CMD_MRW] & (pst_q == CHN_PST_SR) &
      (cmd_ma[CHN_MA_W+:CHN_MA_W] == CHN_MR_FSP);

  // Channel-wide counters
  chn_timing_glob #(
      .NV(NV),
      .W(W),
      .WL_ANY(WL_ANY),
      .TP_RDSPAN(TP_RDSPAN),
      .TP_WRSPAN(TP_WRSPAN)
  ) u_glob (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .val0(val0),
      .val1(val1),
      .le0(le0),
      .le1(le1),
      .xdsm_val0(xdsm_val0),
      .xdsm_val1(xdsm_val1),
      .xdsm_le0(xdsm_le0),
      .xdsm_le1(xdsm_le1),
      .cmd_flat({is_cmd[1], is_cmd[0]}),
      .hit_act(hit_act),
      .hit_rd(hit_rd),
      .hit_wr(hit_wr),
      .hit_mrr(hit_mrr),
      .hit_mrw(hit_mrw),
      .hit_any(hit_any),
      .hit_fc(hit_fc),
      .swap(sw_swap),
      .swap_cmdpd({1'b0, active_set ? tset0[CHN_TP_TCMDPD] : tset1[CHN_TP_TCMDPD]}),
      .any_rdy(any_rdy),
      .mrd_rdy(mrd_rdy),
      .mrw_rdy(mrw_rdy),
      .zq_rdy(zq_rdy),
      .cke_rdy(cke_rdy),
      .sr_rdy(sr_rdy),
      .fc_rdy(fc_rdy),
      .cmdpd_rdy(cmdpd_rdy),
      .rrd_rdy(rrd_rdy),
      .pbr_rdy(pbr_rdy),
      .wck_rdy(wck_rdy),
      .span_rdy(span_rdy),
      .faw_rdy(faw_rdy),
      .faw_rdy2(faw_rdy2),
      .span_now(span_now),
      .any_blk(any_blk),
      .mrd_blk(mrd_blk),
      .rrd_blk(rrd_blk),
      .pbr_blk(pbr_blk),
      .wck_now(wck_now),
      .wck_blk(wck_blk),
      .span_blk(span_blk)
  );

  // Data-bus slot maps at the device and at the DFI
  wire [1:0] dev_rd_rdy;
  wire [1:0] dev_wr_rdy;
  wire [1:0] dev_mrr_rdy;
  wire [1:0] dfi_rd_rdy;
  wire [1:0] dfi_wr_rdy;
  wire [1:0] dfi_mrr_rdy;
  wire dev_lost;
  wire dfi_lost;
  // Only the readiness of the DFI map is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire dfi_empty_next;
  wire [1:0] dfi_slots;
  /* verilator lint_on UNUSEDSIGNAL */

  chn_timing_bus u_bus (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .rl(tp[CHN_TP_RL]),
      .wl(tp[CHN_TP_WL]),
      .hit_rd(hit_rd),
      .hit_wr(hit_wr),
      .hit_mrr(hit_mrr),
      .hit_bl16(cmd_bl16),
      .rd_rdy(dev_rd_rdy),
      .wr_rdy(dev_wr_rdy),
      .mrr_rdy(dev_mrr_rdy),
      .empty_next(bus_empty_next),
      .slots(bus_slots),
      .lost(dev_lost),
      .rd_blk(dev_rd_blk),
      .wr_blk(dev_wr_blk),
      .mrr_blk()
  );

  chn_timing_bus u_dfi_bus (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .rl(tp[CHN_TP_PHYRDEN]),
      .wl(tp[CHN_TP_PHYWRDATA]),
      .hit_rd(hit_rd),
      .hit_wr(hit_wr),
      .hit_mrr(hit_mrr),
      .hit_bl16(cmd_bl16),
      .rd_rdy(dfi_rd_rdy),
      .wr_rdy(dfi_wr_rdy),
      .mrr_rdy(dfi_mrr_rdy),
      .empty_next(dfi_empty_next),
      .slots(dfi_slots),
      .lost(dfi_lost),
      .rd_blk(dfi_rd_blk),
      .wr_blk(dfi_wr_blk),
      .mrr_blk()
  );

  assign bus_rd_rdy = dev_rd_rdy & dfi_rd_rdy;
  assign bus_wr_rdy = dev_wr_rdy & dfi_wr_rdy;
  assign bus_mrr_rdy = dev_mrr_rdy & dfi_mrr_rdy;
  assign bus_lost = dev_lost | dfi_lost;

  // Block column commands until a burst missing from the map has passed
  reg  bus_lost_q;
  wire bus_lost_next = bus_lost | (bus_lost_q & ~span_now[0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_lost_q <= 1'b0;
    end else begin
      bus_lost_q <= bus_lost_next;
    end
  end

  // Per-bank and per-bank-group counters
  chn_timing_banks #(
      .NUM_BANKS(NB),
      .BANK_STEP(BANK_STEP),
      .NV(NV),
      .W(W)
  ) u_banks (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .step_next(step_next),
      .rate_mask(rate_mask),
      .rate_mask_next(rate_mask_next),
      .rppb_len(rppb_len),
      .val0(val0),
      .val1(val1),
      .le0(le0),
      .le1(le1),
      .prea_wins(prea_wins),
      .hit_rd(hit_rd),
      .hit_wr(hit_wr),
      .hit_mrr(hit_mrr),
      .cmd_v(cmd_v),
      .cmd_code(cmd_code),
      .cmd_bank(cmd_bank),
      .cmd_row(cmd_row),
      .cmd_ap(cmd_ap),
      .rdbg_rdy(rdbg_rdy),
      .wrbg_rdy(wrbg_rdy),
      .tm_bank_open(tm_bank_open),
      .tm_bank_row(tm_bank_row),
      .bank_closing(bank_closing),
      .open_next(open_next),
      .idle_next(idle_next),
      .closing_next(closing_next),
      .idle_ahead(idle_ahead),
      .closing_ahead(closing_ahead),
      .act_rdy(act_rdy),
      .prech_rdy(prech_rdy),
      .busy_rdy(busy_rdy),
      .rcd_rdy(rcd_rdy),
      .pre_rdy(pre_rdy),
      .rdbg_blk(rdbg_blk),
      .wrbg_blk(wrbg_blk),
      .act_blk(act_blk),
      .prech_blk(prech_blk),
      .busy_blk(busy_blk),
      .rcd_blk(rcd_blk),
      .pre_blk(pre_blk)
  );

  // WCK runs from CAS-WS until the idle time passes without data
  assign wck_stop = wck_on_q & wck_synced_q & bus_empty_next & ~bus_lost_next & ~|hit_rd & ~|hit_wr &
      wck_idle_done_q;
  assign wck_on_next = ~(|(is_cmd[0][CHN_CMD_PDE] | is_cmd[0][CHN_CMD_SRE] | is_cmd[0][CHN_CMD_DSE]) |
                         |(is_cmd[1][CHN_CMD_PDE] | is_cmd[1][CHN_CMD_SRE] | is_cmd[1][CHN_CMD_DSE])) &
      ((is_cmd[0][CHN_CMD_CASWS] | is_cmd[1][CHN_CMD_CASWS]) | (wck_on_q & ~wck_stop));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wck_on_q <= 1'b0;
      wck_idle_q <= {CHN_CW_WCK_IDLE_W{1'b0}};
      wck_idle_done_q <= 1'b0;
      tm_wck_on <= 1'b0;
      wck_synced_q <= 1'b0;
      wck_ahead_q <= 1'b0;
    end else begin
      wck_on_q <= wck_on_next;
      tm_wck_on <= wck_on_next;
      wck_synced_q <= wck_on_next & wck_now[0];
      wck_ahead_q <= wck_rdy[0];
      wck_idle_q <= wck_idle_d;
      wck_idle_done_q <= (wck_idle_d >= cfg_pwr[CHN_CW_WCK_IDLE+:CHN_CW_WCK_IDLE_W]);
    end
  end

  // Idle count of the next cycle, whose compare with the idle time is registered because the
  // stop reads it in front of the pick
  always @(*) begin
    wck_idle_d = wck_idle_q;
    if (!wck_synced_q || !bus_empty_next || bus_lost_next || (|hit_rd) || (|hit_wr) ||
        is_cmd[0][CHN_CMD_CASWS] || is_cmd[1][CHN_CMD_CASWS]) begin
      wck_idle_d = {CHN_CW_WCK_IDLE_W{1'b0}};
    end else if (wck_idle_q != {CHN_CW_WCK_IDLE_W{1'b1}}) begin
      wck_idle_d = wck_idle_q + 1'b1;
    end
  end

  // WCK is synced for the pick when it runs in the next cycle and tWCKENL ends by then
  assign tm_wck_synced = wck_ahead_q & wck_on_next & ~wck_blk[0];

  // Readiness tables of the next cycle
  chn_timing_ready #(
      .NUM_BANKS(NB),
      .BANK_STEP(BANK_STEP),
      .NUM_BANK_GROUPS(NBG)
  ) u_ready (
      .clk(clk),
      .rst_n(rst_n),
      .cur_rate(cur_rate),
      .rate_6400(rate_6400),
      .odd_next(odd_next),
      .mask_next(mask_ahead),
      .pst_next(pst_next),
      .any_rdy(any_rdy),
      .mrd_rdy(mrd_rdy),
      .mrw_rdy(mrw_rdy),
      .zq_rdy(zq_rdy),
      .cke_rdy(cke_rdy),
      .sr_rdy(sr_rdy),
      .fc_rdy(fc_rdy),
      .cmdpd_rdy(cmdpd_rdy),
      .rrd_rdy(rrd_rdy),
      .pbr_rdy(pbr_rdy),
      .faw_rdy(faw_rdy),
      .span_rdy(span_rdy),
      .wck_rdy(wck_rdy),
      .wck_on_next(wck_on_next),
      .bus_lost_next(bus_lost_next),
      .span_now(span_now[0]),
      .lost_blk(bus_lost | (bus_lost_q & span_blk[0])),
      .bus_rd_rdy(bus_rd_rdy),
      .bus_wr_rdy(bus_wr_rdy),
      .bus_mrr_rdy(bus_mrr_rdy),
      .bus_slots(bus_slots),
      .rdbg_rdy(rdbg_rdy),
      .wrbg_rdy(wrbg_rdy),
      .bank_open_next(open_next),
      .bank_idle_next(idle_ahead),
      .bank_closing_next(closing_ahead),
      .bank_state_closing(closing_next),
      .bank_act_rdy(act_rdy),
      .bank_prech_rdy(prech_rdy),
      .bank_busy_rdy(busy_rdy),
      .bank_rcd_rdy(rcd_rdy),
      .bank_pre_rdy(pre_rdy),
      .faw_rdy2(faw_rdy2),
      .any_blk(any_blk),
      .mrd_blk(mrd_blk),
      .rrd_blk(rrd_blk),
      .pbr_blk(pbr_blk),
      .bus_rd_blk(dev_rd_blk | dfi_rd_blk),
      .bus_wr_blk(dev_wr_blk | dfi_wr_blk),
      .rdbg_blk(rdbg_blk),
      .wrbg_blk(wrbg_blk),
      .bank_act_blk(act_blk),
      .bank_prech_blk(prech_blk),
      .bank_busy_blk(busy_blk),
      .bank_rcd_blk(rcd_blk),
      .bank_pre_blk(pre_blk),
      .hold_v(hold_v),
      .hold_all(hold_all),
      .hold_act(hold_act),
      .hold_spill(hold_spill),
      .hold_bank(hold_bank),
      .swap(sw_swap),
      .tm_act_ok(tm_act_ok),
      .tm_rd_ok(tm_rd_ok),
      .tm_wr_ok(tm_wr_ok),
      .tm_pre_ok(tm_pre_ok),
      .tm_refpb_ok(tm_refpb_ok),
      .tm_rfm_ok(tm_rfm_ok),
      .tm_cmd_ok(tm_cmd_ok),
      .tm_phase_mask(tm_phase_mask),
      .tm_bus_idle(tm_bus_idle),
      .tm_data_slots(tm_data_slots),
      .banks_closed(banks_closed)
  );

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
