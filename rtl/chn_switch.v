// Frequency switch and initialization sequencer

module chn_switch #(
    parameter integer NUM_CH = 2
) (
    clk,
    rst_n,
    cfg_init,
    cfg_ref,
    cfg_phy,
    ctl_init_start,
    ctl_sw_req,
    ctl_sw_target,
    gov_req,
    gov_target,
    prof_sel,
    prof_tp_idx,
    prof_tp_data,
    prof_mr_idx,
    prof_mr_data,
    prof_committed,
    prof_loading,
    tset_wr_en,
    tset_wr_idx,
    tset_wr_data,
    seq_cmd_valid,
    seq_cmd_cd,
    seq_cmd_ready,
    ch_active_empty,
    ch_banks_closed,
    ch_banks_open,
    ch_ref_clear,
    ch_ref_debt,
    ch_pstate,
    ch_data_busy,
    ch_phy_idle,
    ch_refab_issued,
    ch_refpb_issued,
    ch_mrr_valid,
    ch_mrr_data,
    init_done,
    sw_busy,
    sw_armed,
    sw_swap,
    sw_own_power,
    seq_hold,
    cur_rate,
    sw_done,
    sw_blackout,
    hs_timeout,
    sw_pending,
    sw_pending_target,
    dfi_reset_n,
    dfi_init_start,
    dfi_init_complete,
    dfi_frequency
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire [CHN_CI_W-1:0] cfg_init;
  // Only the refresh interval, limit and handshake timeout are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CHN_CR_W-1:0] cfg_ref;
  input wire [CHN_CY_W-1:0] cfg_phy;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ctl_init_start;
  input wire ctl_sw_req;
  input wire [CHN_RATE_W-1:0] ctl_sw_target;
  input wire gov_req;
  input wire [CHN_RATE_W-1:0] gov_target;
  output wire [1:0] prof_sel;
  output wire [CHN_TP_IDX_W-1:0] prof_tp_idx;
  input wire [CHN_TP_W-1:0] prof_tp_data;
  output wire [CHN_MR_IDX_W-1:0] prof_mr_idx;
  input wire [16:0] prof_mr_data;
  input wire [CHN_NUM_PROFILES-1:0] prof_committed;
  output wire prof_loading;
  output wire tset_wr_en;
  output wire [CHN_TP_IDX_W-1:0] tset_wr_idx;
  output wire [CHN_TP_W-1:0] tset_wr_data;
  output wire [NUM_CH-1:0] seq_cmd_valid;
  output wire [NUM_CH*CHN_CD_W-1:0] seq_cmd_cd;
  input wire [NUM_CH-1:0] seq_cmd_ready;
  input wire [NUM_CH-1:0] ch_active_empty;
  input wire [NUM_CH-1:0] ch_banks_closed;
  input wire [NUM_CH-1:0] ch_banks_open;
  input wire [NUM_CH-1:0] ch_ref_clear;
  input wire [NUM_CH*CHN_CR_DEBT_W-1:0] ch_ref_debt;
  input wire [NUM_CH*CHN_PST_W-1:0] ch_pstate;
  input wire [NUM_CH-1:0] ch_data_busy;
  input wire [NUM_CH-1:0] ch_phy_idle;
  input wire [NUM_CH-1:0] ch_refab_issued;
  input wire [NUM_CH-1:0] ch_refpb_issued;
  // MRR views are not needed by this sequence
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NUM_CH-1:0] ch_mrr_valid;
  input wire [NUM_CH*CHN_OP_W-1:0] ch_mrr_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire init_done;
  output wire sw_busy;
  output wire sw_armed;
  output wire sw_swap;
  output wire sw_own_power;
  output wire [NUM_CH-1:0] seq_hold;
  output wire [CHN_RATE_W-1:0] cur_rate;
  output wire sw_done;
  output wire [15:0] sw_blackout;
  output wire hs_timeout;
  output wire sw_pending;
  output wire [CHN_RATE_W-1:0] sw_pending_target;
  output wire [NUM_CH-1:0] dfi_reset_n;
  output wire [NUM_CH-1:0] dfi_init_start;
  input wire [NUM_CH-1:0] dfi_init_complete;
  output wire [NUM_CH*CHN_RATE_W-1:0] dfi_frequency;

  localparam integer NC = NUM_CH;
  localparam integer WAIT_W = 20;
  localparam integer CYC_W = CHN_TP_W + 2;
  localparam integer MARGIN_W = CHN_CR_DEBT_W;

  // Sequencer states
  localparam integer ST_W = 5;
  localparam [ST_W-1:0] ST_OFF = 5'd0;
  localparam [ST_W-1:0] ST_INIT_DFI = 5'd1;
  localparam [ST_W-1:0] ST_INIT_RESET = 5'd2;
  localparam [ST_W-1:0] ST_INIT_WAIT = 5'd3;
  localparam [ST_W-1:0] ST_LOAD = 5'd4;
  localparam [ST_W-1:0] ST_INIT_SWAP = 5'd5;
  localparam [ST_W-1:0] ST_MR16 = 5'd6;
  localparam [ST_W-1:0] ST_MR_FETCH = 5'd7;
  localparam [ST_W-1:0] ST_MR_WRITE = 5'd8;
  localparam [ST_W-1:0] ST_ZQSTART = 5'd9;
  localparam [ST_W-1:0] ST_ZQCAL = 5'd10;
  localparam [ST_W-1:0] ST_INIT_ZQLATCH = 5'd11;
  localparam [ST_W-1:0] ST_IDLE = 5'd12;
  localparam [ST_W-1:0] ST_WAKE = 5'd13;
  localparam [ST_W-1:0] ST_MARGIN = 5'd14;
  localparam [ST_W-1:0] ST_PAY = 5'd15;
  localparam [ST_W-1:0] ST_ARM = 5'd16;
  localparam [ST_W-1:0] ST_DRAIN = 5'd17;
  localparam [ST_W-1:0] ST_FSP = 5'd18;
  localparam [ST_W-1:0] ST_FREQ = 5'd19;
  localparam [ST_W-1:0] ST_SRX = 5'd20;
  localparam [ST_W-1:0] ST_XSR = 5'd21;
  localparam [ST_W-1:0] ST_ZQLATCH = 5'd22;
  localparam [ST_W-1:0] ST_ZQLAT = 5'd23;
  localparam [ST_W-1:0] ST_SWAP = 5'd24;
  localparam [ST_W-1:0] ST_INIT_HOLD = 5'd25;
  localparam [ST_W-1:0] ST_INIT_FSP1 = 5'd26;

  localparam integer TP_LAST_NUM = CHN_TP_NUM - 1;
  localparam [CHN_TP_IDX_W-1:0] TP_LAST = TP_LAST_NUM[CHN_TP_IDX_W-1:0];

  // Configuration fields
  wire [WAIT_W-1:0] cfg_treset = cfg_init[CHN_CI_TRESET+:WAIT_W];
  wire [WAIT_W-1:0] cfg_twait = cfg_init[CHN_CI_TWAIT+:WAIT_W];
  wire [1:0] cfg_boot_prof = cfg_init[CHN_CI_BOOT_PROF+:2];
  wire [1:0] cfg_fsp1_prof = cfg_init[CHN_CI_FSP1_PROF+:2];
  wire [CHN_CR_INTERVAL_W-1:0] cfg_interval = cfg_ref[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W];
  wire [CHN_CR_DEBT_W-1:0] cfg_limit = cfg_ref[CHN_CR_DEBT_LIMIT+:CHN_CR_DEBT_W];
  wire cfg_ref_enable = cfg_ref[CHN_CR_ENABLE];
  wire cfg_per_bank = cfg_ref[CHN_CR_PER_BANK];
  wire [15:0] cfg_hs_timeout = cfg_phy[CHN_CY_HS_TIMEOUT+:16];

  // Convert a CK count of a rate into controller cycles
  function automatic [CYC_W-1:0] ck_to_cycles;
    input [CHN_TP_W-1:0] ck;
    input [CHN_RATE_W-1:0] rate;
    begin
      case (rate)
        CHN_RATE_6400: ck_to_cycles = ({2'b00, ck} + 1'b1) >> 1;
        CHN_RATE_3200: ck_to_cycles = {2'b00, ck};
        default: ck_to_cycles = {1'b0, ck, 1'b0};
      endcase
    end
  endfunction

  // Cycles to load into the wait counter so that the next command issues exactly a CK count after
  // the one just issued. The slack is the pipeline from the load to that command, and one cycle
  // more is kept at 6400, where the command just issued may sit on phase 1.
  function automatic [CYC_W-1:0] wait_load;
    input [CHN_TP_W-1:0] ck;
    input [CHN_RATE_W-1:0] rate;
    input phase_margin;
    input [1:0] slack;
    reg [CYC_W-1:0] full;
    begin
      full = ck_to_cycles(ck, rate) + {{(CYC_W - 1) {1'b0}}, phase_margin};
      wait_load = (full > {{(CYC_W - 2) {1'b0}}, slack}) ? full - {{(CYC_W - 2) {1'b0}}, slack} :
          {CYC_W{1'b0}};
    end
  endfunction

  reg [ST_W-1:0] state_q;
  reg init_mode_q;
  reg mr_pass_q;
  reg [1:0] prof_q;
  reg [1:0] boot_prof_q;
  reg [1:0] fsp1_prof_q;
  reg [CHN_RATE_W-1:0] rate_q;
  reg [CHN_RATE_W-1:0] target_q;
  reg fsp_q;
  reg init_done_q;
  reg reset_n_q;
  reg init_start_q;
  reg [CHN_RATE_W-1:0] freq_q;
  reg [WAIT_W-1:0] wait_q;
  reg [CHN_TP_IDX_W-1:0] tp_idx_q;
  reg [CHN_MR_IDX_W-1:0] mr_idx_q;
  reg [16:0] mr_entry_q;
  reg [NC-1:0] cmd_done_q;
  reg [NC-1:0] settle_q;
  reg [NC-1:0] sre_q;
  reg [NC-1:0] hs_low_q;
  reg [15:0] hs_timer_q;
  reg hs_timeout_q;
  reg parity_q;

  // Captured timing parameters of the profile being loaded
  reg [CHN_TP_W-1:0] tp_xsr_q;
  reg [CHN_TP_W-1:0] tp_zqlat_q;
  reg [CHN_TP_W-1:0] tp_fc_q;
  reg [CHN_TP_W-1:0] tp_zqcal_q;

  // Refresh times of the profile being loaded and of the active set
  reg [CHN_TP_W-1:0] tp_rfcab_q;
  reg [CHN_TP_W-1:0] tp_rfcpb_q;
  reg [CHN_TP_W-1:0] act_rfcab_q;
  reg [CHN_TP_W-1:0] act_rfcpb_q;

  // Timing-set write stage
  reg tset_en_q;
  reg [CHN_TP_IDX_W-1:0] tset_idx_q;
  reg [CHN_TP_W-1:0] tset_data_q;

  // Refresh margin for the switch
  reg [CYC_W-1:0] margin_rem_q;
  reg [MARGIN_W-1:0] margin_q;
  reg [CHN_CR_DEBT_W-1:0] debt_thr_q;

  // Refresh still running, per channel
  reg [NC*CYC_W-1:0] pay_rfc_q;
  wire [NC-1:0] pay_rfc_run;

  // Switch requests
  reg req_pend_q;
  reg [CHN_RATE_W-1:0] req_target_q;

  // Blackout meter
  reg armed_q;
  reg own_q;
  reg bo_run_q;
  reg [15:0] bo_count_q;
  reg [NC-1:0] bo_mand_q;
  reg [NC*CYC_W-1:0] bo_rfc_q;
  reg done_q;
  reg [15:0] blackout_q;

  // Per-channel views
  wire [NC-1:0] ch_active;
  wire [NC-1:0] ch_sr;
  wire [NC-1:0] ch_debt_zero;
  wire [NC-1:0] ch_debt_ok;
  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_view
      wire [CHN_PST_W-1:0] pst = ch_pstate[c*CHN_PST_W+:CHN_PST_W];
      wire [CHN_CR_DEBT_W-1:0] debt = ch_ref_debt[c*CHN_CR_DEBT_W+:CHN_CR_DEBT_W];
      assign ch_active[c] = (pst == CHN_PST_ACTIVE);
      assign ch_sr[c] = (pst == CHN_PST_SR);
      assign ch_debt_zero[c] = (debt == {CHN_CR_DEBT_W{1'b0}});
      assign ch_debt_ok[c] = (debt <= debt_thr_q);
    end
  endgenerate

  // Post-relock commands go only on cycles that carry a command at 1600
  wire slot_ok = (target_q != CHN_RATE_1600) | ~parity_q;

  // Command of the current step, per channel
  reg [NC*CHN_CMD_W-1:0] step_cmd;
  reg [NC-1:0] step_need;
  reg [CHN_MA_W-1:0] step_ma;
  reg [CHN_OP_W-1:0] step_op;
  integer i;

  always @(*) begin
    step_cmd  = {NC * CHN_CMD_W{1'b0}};
    step_need = {NC{1'b0}};
    step_ma   = {CHN_MA_W{1'b0}};
    step_op   = {CHN_OP_W{1'b0}};
    for (i = 0; i < NC; i = i + 1) begin
      case (state_q)
        ST_MR16: begin
          step_cmd[i*CHN_CMD_W+:CHN_CMD_W] = CHN_CMD_MRW;
          step_need[i] = 1'b1;
        end
        ST_MR_WRITE: begin
          step_cmd[i*CHN_CMD_W+:CHN_CMD_W] = CHN_CMD_MRW;
          step_need[i] = mr_entry_q[16];
        end
        ST_ZQSTART: begin
          step_cmd[i*CHN_CMD_W+:CHN_CMD_W] = CHN_CMD_ZQSTART;
          step_need[i] = 1'b1;
        end
        ST_INIT_ZQLATCH, ST_ZQLATCH: begin
          step_cmd[i*CHN_CMD_W+:CHN_CMD_W] = CHN_CMD_ZQLATCH;
          step_need[i] = 1'b1;
        end
        // Stand aside for an urgent refresh, which page hits to other banks could keep behind a
        // PREA of the sequencer
        ST_PAY: begin
          step_cmd[i*CHN_CMD_W+:CHN_CMD_W] = ch_banks_closed[i] ? CHN_CMD_REFAB : CHN_CMD_PREA;
          step_need[i] = ~ch_debt_zero[i] & ch_ref_clear[i];
        end
        // Banks still closing by auto-precharge need no PREA, whose tCMDPD would delay SRE
        ST_DRAIN: begin
          if (ch_banks_open[i]) begin
            step_cmd[i*CHN_CMD_W+:CHN_CMD_W] = CHN_CMD_PREA;
          end else if (!ch_debt_ok[i]) begin
            step_cmd[i*CHN_CMD_W+:CHN_CMD_W] = CHN_CMD_REFAB;
          end else begin
            step_cmd[i*CHN_CMD_W+:CHN_CMD_W] = CHN_CMD_SRE;
          end
          step_need[i] = ~ch_sr[i] & ~sre_q[i] & ch_active_empty[i] & ch_ref_clear[i];
          if (step_cmd[i*CHN_CMD_W+:CHN_CMD_W] == CHN_CMD_SRE) begin
            step_need[i] = step_need[i] & ~ch_data_busy[i];
          end
        end
        ST_FSP: begin
          step_cmd[i*CHN_CMD_W+:CHN_CMD_W] = CHN_CMD_MRW;
          step_need[i] = 1'b1;
        end
        ST_SRX: begin
          step_cmd[i*CHN_CMD_W+:CHN_CMD_W] = CHN_CMD_SRX;
          step_need[i] = 1'b1;
        end
        default: begin
          step_cmd[i*CHN_CMD_W+:CHN_CMD_W] = CHN_CMD_NOP;
          step_need[i] = 1'b0;
        end
      endcase
    end

    // Mode-register address and value
    case (state_q)
      ST_MR16: begin
        step_ma = CHN_MR_FSP;
        if (init_mode_q) begin
          step_op = {6'd0, 1'b0, mr_pass_q};
        end else begin
          step_op = {4'd0, 1'b0, fsp_q, 1'b0, ~fsp_q};
        end
      end
      ST_MR_WRITE: begin
        step_ma = mr_entry_q[15:8];
        step_op = mr_entry_q[7:0];
      end
      ST_FSP: begin
        step_ma = CHN_MR_FSP;
        step_op = {4'd0, 1'b0, ~fsp_q, 1'b0, fsp_q};
      end
      default: begin
        step_ma = {CHN_MA_W{1'b0}};
        step_op = {CHN_OP_W{1'b0}};
      end
    endcase
  end

  // Present the step on every channel that still owes it. SRX also waits for tFC, which runs
  // from the FSP-OP write through the handshake.
  wire fc_done = (wait_q == {WAIT_W{1'b0}});
  wire step_gate = ((state_q != ST_SRX) && (state_q != ST_ZQLATCH)) ||
      (slot_ok && ((state_q != ST_SRX) || fc_done));
  wire multi_issue = (state_q == ST_PAY) || (state_q == ST_DRAIN);
  wire [NC-1:0] cmd_valid = step_need & ~cmd_done_q & ~settle_q & {NC{step_gate}};
  wire [NC-1:0] cmd_fire = cmd_valid & seq_cmd_ready;
  wire step_done = &(cmd_done_q | cmd_fire | ~step_need);

  // Self-refresh entries of the drain, tracked here so that the FSP-OP write need not wait for
  // the channel status
  reg [NC-1:0] sre_fire;
  integer k;
  always @(*) begin
    for (k = 0; k < NC; k = k + 1) begin
      sre_fire[k] = cmd_fire[k] & (state_q == ST_DRAIN) &
          (step_cmd[k*CHN_CMD_W+:CHN_CMD_W] == CHN_CMD_SRE);
    end
  end
  wire drain_done = &(ch_sr | sre_q | sre_fire);
  // A command issued at 6400 may sit on phase 1, so a wait that starts there keeps one cycle
  // more. The FSP-OP write goes out at the old rate, SRX and ZQLATCH at the target rate.
  wire fast_margin = (rate_q == CHN_RATE_6400);
  wire target_margin = (target_q == CHN_RATE_6400);

  reg [NC*CHN_CD_W-1:0] cmd_cd;
  always @(*) begin
    cmd_cd = {NC * CHN_CD_W{1'b0}};
    for (i = 0; i < NC; i = i + 1) begin
      cmd_cd[i*CHN_CD_W+CHN_CD_V] = cmd_valid[i];
      cmd_cd[i*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] = step_cmd[i*CHN_CMD_W+:CHN_CMD_W];
      cmd_cd[i*CHN_CD_W+CHN_CD_MA+:CHN_MA_W] = step_ma;
      cmd_cd[i*CHN_CD_W+CHN_CD_OP+:CHN_OP_W] = step_op;
      cmd_cd[i*CHN_CD_W+CHN_CD_TAG+:CHN_TAG_W] = CHN_MRR_DST_SEQ;
    end
  end

  // DFI handshake progress
  wire [NC-1:0] hs_done = hs_low_q & dfi_init_complete;
  wire hs_wait = (state_q == ST_INIT_DFI) || (state_q == ST_FREQ);

  // Margin arithmetic
  wire [CYC_W-1:0] interval_min = {2'b00, cfg_interval} >> 2;
  wire [CYC_W-1:0] exit_window = ck_to_cycles(
      tp_xsr_q, target_q
  ) + ck_to_cycles(
      tp_zqlat_q, target_q
  );
  wire margin_full = (margin_q == {MARGIN_W{1'b1}});
  wire margin_end = (margin_rem_q == {CYC_W{1'b0}}) | margin_full;

  // Pending request, latest target wins
  wire req_in = ctl_sw_req | gov_req;
  wire [CHN_RATE_W-1:0] req_in_target = ctl_sw_req ? ctl_sw_target : gov_target;
  wire req_in_ok = (req_in_target != 2'd3);
  wire req_noop = (req_target_q == rate_q);
  wire [3:0] committed = {1'b0, prof_committed};
  wire req_ready = committed[req_target_q];

  // Sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_OFF;
      init_mode_q <= 1'b1;
      mr_pass_q <= 1'b0;
      prof_q <= 2'd0;
      boot_prof_q <= 2'd0;
      fsp1_prof_q <= 2'd1;
      rate_q <= CHN_RATE_6400;
      target_q <= CHN_RATE_6400;
      fsp_q <= 1'b0;
      init_done_q <= 1'b0;
      reset_n_q <= 1'b0;
      init_start_q <= 1'b0;
      freq_q <= CHN_RATE_6400;
      wait_q <= {WAIT_W{1'b0}};
      tp_idx_q <= {CHN_TP_IDX_W{1'b0}};
      mr_idx_q <= {CHN_MR_IDX_W{1'b0}};
      mr_entry_q <= 17'd0;
      cmd_done_q <= {NC{1'b0}};
      settle_q <= {NC{1'b0}};
      sre_q <= {NC{1'b0}};
      hs_low_q <= {NC{1'b0}};
      tp_xsr_q <= {CHN_TP_W{1'b0}};
      tp_zqlat_q <= {CHN_TP_W{1'b0}};
      tp_fc_q <= {CHN_TP_W{1'b0}};
      tp_zqcal_q <= {CHN_TP_W{1'b0}};
      tp_rfcab_q <= {CHN_TP_W{1'b0}};
      tp_rfcpb_q <= {CHN_TP_W{1'b0}};
      act_rfcab_q <= {CHN_TP_W{1'b0}};
      act_rfcpb_q <= {CHN_TP_W{1'b0}};
      tset_en_q <= 1'b0;
      tset_idx_q <= {CHN_TP_IDX_W{1'b0}};
      tset_data_q <= {CHN_TP_W{1'b0}};
      margin_rem_q <= {CYC_W{1'b0}};
      margin_q <= {MARGIN_W{1'b0}};
      debt_thr_q <= {CHN_CR_DEBT_W{1'b0}};
      req_pend_q <= 1'b0;
      req_target_q <= CHN_RATE_6400;
      armed_q <= 1'b0;
      own_q <= 1'b0;
      done_q <= 1'b0;
      blackout_q <= 16'd0;
    end else begin
      done_q <= 1'b0;
      tset_en_q <= 1'b0;

      // Collect step completions
      if (step_done) begin
        cmd_done_q <= {NC{1'b0}};
      end else begin
        cmd_done_q <= cmd_done_q | (cmd_fire & ~{NC{multi_issue}});
      end

      // Let channel status catch up after each issue
      settle_q <= cmd_fire & {NC{multi_issue}} & ~sre_fire;
      if (state_q != ST_DRAIN) begin
        sre_q <= {NC{1'b0}};
      end else begin
        sre_q <= sre_q | sre_fire;
      end

      // Record handshake progress
      if (!hs_wait || !init_start_q) begin
        hs_low_q <= {NC{1'b0}};
      end else begin
        hs_low_q <= hs_low_q | ~dfi_init_complete;
      end

      // Count down waits
      if (wait_q != {WAIT_W{1'b0}}) begin
        wait_q <= wait_q - 1'b1;
      end

      // Capture requests
      if (req_in && req_in_ok) begin
        req_pend_q   <= 1'b1;
        req_target_q <= req_in_target;
      end

      case (state_q)
        ST_OFF: begin
          if (ctl_init_start) begin
            boot_prof_q <= cfg_boot_prof;
            fsp1_prof_q <= cfg_fsp1_prof;
            init_mode_q <= 1'b1;
            state_q <= ST_INIT_HOLD;
          end
        end

        // Wait for software to commit both profiles of the initialization
        ST_INIT_HOLD: begin
          if (committed[boot_prof_q] && committed[fsp1_prof_q]) begin
            freq_q  <= boot_prof_q;
            state_q <= ST_INIT_DFI;
          end
        end

        // The init handshake takes the complete level directly
        ST_INIT_DFI: begin
          init_start_q <= 1'b1;
          if (init_start_q && (&dfi_init_complete)) begin
            init_start_q <= 1'b0;
            wait_q <= cfg_treset;
            state_q <= ST_INIT_RESET;
          end
        end

        ST_INIT_RESET: begin
          if (wait_q == {WAIT_W{1'b0}}) begin
            reset_n_q <= 1'b1;
            wait_q <= cfg_twait;
            state_q <= ST_INIT_WAIT;
          end
        end

        // A profile uncommitted since the hold is waited for again before it is copied
        ST_INIT_WAIT: begin
          if (wait_q == {WAIT_W{1'b0}} && committed[boot_prof_q]) begin
            prof_q   <= boot_prof_q;
            target_q <= boot_prof_q;
            tp_idx_q <= {CHN_TP_IDX_W{1'b0}};
            state_q  <= ST_LOAD;
          end
        end

        // Copy one timing parameter per cycle into the free set
        ST_LOAD: begin
          tset_en_q   <= 1'b1;
          tset_idx_q  <= tp_idx_q;
          tset_data_q <= prof_tp_data;
          case (tp_idx_q)
            CHN_TP_TXSR[CHN_TP_IDX_W-1:0]: tp_xsr_q <= prof_tp_data;
            CHN_TP_TZQLAT[CHN_TP_IDX_W-1:0]: tp_zqlat_q <= prof_tp_data;
            CHN_TP_TFC[CHN_TP_IDX_W-1:0]: tp_fc_q <= prof_tp_data;
            CHN_TP_TZQCAL[CHN_TP_IDX_W-1:0]: tp_zqcal_q <= prof_tp_data;
            CHN_TP_TRFCAB[CHN_TP_IDX_W-1:0]: tp_rfcab_q <= prof_tp_data;
            CHN_TP_TRFCPB[CHN_TP_IDX_W-1:0]: tp_rfcpb_q <= prof_tp_data;
            default: ;
          endcase
          tp_idx_q <= tp_idx_q + 1'b1;
          if (tp_idx_q == TP_LAST) begin
            if (init_mode_q) begin
              state_q <= ST_INIT_SWAP;
            end else begin
              margin_rem_q <= {CYC_W{1'b0}};
              margin_q <= {MARGIN_W{1'b0}};
              state_q <= ST_MARGIN;
            end
          end
        end

        // Swap only after the last parameter write has landed
        ST_INIT_SWAP: begin
          if (!tset_en_q) begin
            rate_q <= target_q;
            act_rfcab_q <= tp_rfcab_q;
            act_rfcpb_q <= tp_rfcpb_q;
            mr_pass_q <= 1'b0;
            state_q <= ST_MR16;
          end
        end

        // Select the set point that the list writes
        ST_MR16: begin
          if (step_done) begin
            mr_idx_q <= {CHN_MR_IDX_W{1'b0}};
            state_q  <= ST_MR_FETCH;
          end
        end

        ST_MR_FETCH: begin
          mr_entry_q <= prof_mr_data;
          if (prof_mr_data[16] && (prof_mr_data[15:8] != CHN_MR_FSP)) begin
            state_q <= ST_MR_WRITE;
          end else if (mr_idx_q == {CHN_MR_IDX_W{1'b1}}) begin
            state_q <= ST_MR_WRITE;
            mr_entry_q <= 17'd0;
          end else begin
            mr_idx_q <= mr_idx_q + 1'b1;
          end
        end

        // An invalid entry reaching this state closes the list
        ST_MR_WRITE: begin
          if (step_done || !mr_entry_q[16]) begin
            if (mr_idx_q != {CHN_MR_IDX_W{1'b1}}) begin
              mr_idx_q <= mr_idx_q + 1'b1;
              state_q  <= ST_MR_FETCH;
            end else if (init_mode_q && !mr_pass_q) begin
              mr_pass_q <= 1'b1;
              prof_q <= fsp1_prof_q;
              state_q <= ST_INIT_FSP1;
            end else if (init_mode_q) begin
              state_q <= ST_ZQSTART;
            end else begin
              state_q <= ST_PAY;
            end
          end
        end

        ST_INIT_FSP1: begin
          if (committed[fsp1_prof_q]) begin
            state_q <= ST_MR16;
          end
        end

        ST_ZQSTART: begin
          if (step_done) begin
            wait_q  <= {{(WAIT_W - CYC_W) {1'b0}}, ck_to_cycles(tp_zqcal_q, rate_q)};
            state_q <= ST_ZQCAL;
          end
        end

        ST_ZQCAL: begin
          if (wait_q == {WAIT_W{1'b0}}) begin
            state_q <= ST_INIT_ZQLATCH;
          end
        end

        ST_INIT_ZQLATCH: begin
          if (step_done) begin
            init_done_q <= 1'b1;
            init_mode_q <= 1'b0;
            fsp_q <= 1'b0;
            state_q <= ST_IDLE;
          end
        end

        // Take the latest request, at once if it names the current rate
        ST_IDLE: begin
          if (req_pend_q && !(req_in && req_in_ok)) begin
            if (req_noop) begin
              req_pend_q <= 1'b0;
              done_q <= 1'b1;
              blackout_q <= 16'd0;
            end else if (req_ready) begin
              req_pend_q <= 1'b0;
              target_q <= req_target_q;
              prof_q <= req_target_q;
              own_q <= 1'b1;
              state_q <= ST_WAKE;
            end
          end
        end

        // Wait for the power managers to wake parked channels
        ST_WAKE: begin
          tp_idx_q <= {CHN_TP_IDX_W{1'b0}};
          if ((&ch_active) && committed[target_q]) begin
            state_q <= ST_LOAD;
          end
        end

        // Count the refresh ticks that can fall from self-refresh exit to the swap (tXSR plus
        // tZQLAT) at the fastest MR4 rate, rounded up and at least one
        ST_MARGIN: begin
          if (margin_q == {MARGIN_W{1'b0}} && margin_rem_q == {CYC_W{1'b0}}) begin
            margin_rem_q <= exit_window;
            margin_q <= {{(MARGIN_W - 1) {1'b0}}, 1'b1};
            if (interval_min == {CYC_W{1'b0}}) begin
              margin_q <= {MARGIN_W{1'b1}};
            end
          end else if (margin_end) begin
            debt_thr_q <= (cfg_limit > margin_q) ? cfg_limit - margin_q : {CHN_CR_DEBT_W{1'b0}};
            if (!cfg_ref_enable) begin
              debt_thr_q <= {CHN_CR_DEBT_W{1'b1}};
            end
            state_q <= ST_MR16;
          end else if (margin_rem_q > interval_min) begin
            margin_rem_q <= margin_rem_q - interval_min;
            margin_q <= margin_q + 1'b1;
          end else begin
            margin_rem_q <= {CYC_W{1'b0}};
          end
        end

        // Pay the refresh debt off before admission moves, and arm only once the last refresh
        // has ended, so that its tRFC does not fall inside the blackout
        ST_PAY: begin
          if ((&ch_debt_zero) && !(|settle_q) && !(|pay_rfc_run)) begin
            state_q <= ST_ARM;
          end
        end

        ST_ARM: begin
          armed_q <= 1'b1;
          state_q <= ST_DRAIN;
        end

        ST_DRAIN: begin
          if (drain_done && !(|settle_q)) begin
            freq_q  <= target_q;
            state_q <= ST_FSP;
          end
        end

        ST_FSP: begin
          if (step_done) begin
            wait_q  <= {{(WAIT_W - CYC_W) {1'b0}}, wait_load(tp_fc_q, target_q, fast_margin, 2'd1)};
            state_q <= ST_FREQ;
          end
        end

        // Start the handshake only once the PHY holds no read, MRR or write data, because the
        // bus clean at the device still leaves read data on its way back through the PHY. End it
        // once the PHY has relocked, while tFC may still run until SRX.
        ST_FREQ: begin
          if (&ch_phy_idle) begin
            init_start_q <= 1'b1;
          end
          if (init_start_q && (&hs_done)) begin
            init_start_q <= 1'b0;
            state_q <= ST_SRX;
          end
        end

        ST_SRX: begin
          if (step_done) begin
            wait_q <= {
              {(WAIT_W - CYC_W) {1'b0}}, wait_load(tp_xsr_q, target_q, target_margin, 2'd2)
            };
            state_q <= ST_XSR;
          end
        end

        ST_XSR: begin
          if (wait_q == {WAIT_W{1'b0}}) begin
            state_q <= ST_ZQLATCH;
          end
        end

        ST_ZQLATCH: begin
          if (step_done) begin
            wait_q <= {
              {(WAIT_W - CYC_W) {1'b0}}, wait_load(tp_zqlat_q, target_q, target_margin, 2'd3)
            };
            state_q <= ST_ZQLAT;
          end
        end

        // At 1600 the timing engine counts command cycles from the one after the swap
        ST_ZQLAT: begin
          if (wait_q == {WAIT_W{1'b0}} && slot_ok) begin
            state_q <= ST_SWAP;
          end
        end

        ST_SWAP: begin
          rate_q <= target_q;
          act_rfcab_q <= tp_rfcab_q;
          act_rfcpb_q <= tp_rfcpb_q;
          fsp_q <= ~fsp_q;
          armed_q <= 1'b0;
          own_q <= 1'b0;
          done_q <= 1'b1;
          blackout_q <= bo_count_q + {15'd0, bo_count_q != 16'hFFFF};
          state_q <= ST_IDLE;
        end

        default: state_q <= ST_OFF;
      endcase
    end
  end

  // Refresh time of the active set
  wire [CYC_W-1:0] rfc_cycles = ck_to_cycles(cfg_per_bank ? act_rfcpb_q : act_rfcab_q, rate_q);

  // Time each refresh from its REFAB or REFPB on the channel's command path, whether the
  // sequencer or the refresh manager issued it, so that the preparation ends with the last one
  wire [CYC_W-1:0] rfcab_cycles = ck_to_cycles(act_rfcab_q, rate_q);
  wire [CYC_W-1:0] rfcpb_cycles = ck_to_cycles(act_rfcpb_q, rate_q);
  integer u;

  genvar g;
  generate
    for (g = 0; g < NC; g = g + 1) begin : g_pay
      assign pay_rfc_run[g] = (pay_rfc_q[g*CYC_W+:CYC_W] != {CYC_W{1'b0}});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pay_rfc_q <= {NC * CYC_W{1'b0}};
    end else begin
      for (u = 0; u < NC; u = u + 1) begin
        if (ch_refab_issued[u] && (pay_rfc_q[u*CYC_W+:CYC_W] < rfcab_cycles)) begin
          pay_rfc_q[u*CYC_W+:CYC_W] <= rfcab_cycles;
        end else if (ch_refpb_issued[u] && (pay_rfc_q[u*CYC_W+:CYC_W] < rfcpb_cycles)) begin
          pay_rfc_q[u*CYC_W+:CYC_W] <= rfcpb_cycles;
        end else if (pay_rfc_run[u]) begin
          pay_rfc_q[u*CYC_W+:CYC_W] <= pay_rfc_q[u*CYC_W+:CYC_W] - 1'b1;
        end
      end
    end
  end

  // Hold the scheduler's column commands and ACTs on a channel whose PREA or REFAB of the
  // preparation has waited eight cycles, until that REFAB has issued. Page hits would otherwise
  // keep the PREA back until the queue runs dry, and the debt would be paid after the last data.
  localparam integer HOLD_WAIT_W = 3;
  localparam [HOLD_WAIT_W-1:0] HOLD_WAIT = 7;
  reg [NC*HOLD_WAIT_W-1:0] hold_wait_q;
  reg [NC-1:0] hold_q;
  reg [NC-1:0] pay_owed;
  reg [NC-1:0] pay_ref_fire;
  integer h;

  always @(*) begin
    for (h = 0; h < NC; h = h + 1) begin
      pay_owed[h] = (state_q == ST_PAY) & step_need[h];
      pay_ref_fire[h] = cmd_fire[h] & (step_cmd[h*CHN_CMD_W+:CHN_CMD_W] == CHN_CMD_REFAB);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_wait_q <= {NC * HOLD_WAIT_W{1'b0}};
      hold_q <= {NC{1'b0}};
    end else begin
      for (h = 0; h < NC; h = h + 1) begin
        if (!pay_owed[h] || pay_ref_fire[h]) begin
          hold_wait_q[h*HOLD_WAIT_W+:HOLD_WAIT_W] <= {HOLD_WAIT_W{1'b0}};
          hold_q[h] <= 1'b0;
        end else if (cmd_valid[h] && !cmd_fire[h]) begin
          if (hold_wait_q[h*HOLD_WAIT_W+:HOLD_WAIT_W] == HOLD_WAIT) begin
            hold_q[h] <= 1'b1;
          end else begin
            hold_wait_q[h*HOLD_WAIT_W+:HOLD_WAIT_W] <=
                hold_wait_q[h*HOLD_WAIT_W+:HOLD_WAIT_W] + 1'b1;
          end
        end
      end
    end
  end

  // Measure the blackout from the last old-rate transfer, or from the end of a refresh that was
  // mandatory at arming, to the swap. The refresh ends tRFC of the active set after its command,
  // which is the cycle the channel stops reporting it mandatory.
  reg [NC-1:0] bo_rfc_run;
  integer r;
  integer t;
  always @(*) begin
    for (r = 0; r < NC; r = r + 1) begin
      bo_rfc_run[r] = (bo_rfc_q[r*CYC_W+:CYC_W] != {CYC_W{1'b0}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bo_run_q   <= 1'b0;
      bo_count_q <= 16'd0;
      bo_mand_q  <= {NC{1'b0}};
      bo_rfc_q   <= {NC * CYC_W{1'b0}};
    end else begin
      // Time the refresh that was mandatory at arming
      for (t = 0; t < NC; t = t + 1) begin
        if (bo_run_q && bo_mand_q[t] && ch_ref_clear[t]) begin
          bo_rfc_q[t*CYC_W+:CYC_W] <= rfc_cycles;
        end else if (bo_rfc_run[t]) begin
          bo_rfc_q[t*CYC_W+:CYC_W] <= bo_rfc_q[t*CYC_W+:CYC_W] - 1'b1;
        end
      end
      if (state_q == ST_ARM) begin
        bo_run_q   <= 1'b1;
        bo_count_q <= 16'd0;
        bo_mand_q  <= ~ch_ref_clear;
      end else if (state_q == ST_SWAP) begin
        bo_run_q <= 1'b0;
      end else if (bo_run_q) begin
        bo_mand_q <= bo_mand_q & ~ch_ref_clear;
        if ((|ch_data_busy) || (|bo_mand_q) || (|bo_rfc_run)) begin
          bo_count_q <= 16'd0;
        end else if (bo_count_q != 16'hFFFF) begin
          bo_count_q <= bo_count_q + 1'b1;
        end
      end
    end
  end

  // Flag a PHY handshake that does not answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hs_timer_q <= 16'd0;
      hs_timeout_q <= 1'b0;
      parity_q <= 1'b0;
    end else begin
      parity_q <= ~parity_q;
      if (!hs_wait) begin
        hs_timer_q   <= 16'd0;
        hs_timeout_q <= 1'b0;
      end else if (hs_timer_q != 16'hFFFF) begin
        hs_timer_q <= hs_timer_q + 1'b1;
      end
      if (hs_wait && cfg_hs_timeout != 16'd0 && hs_timer_q >= cfg_hs_timeout) begin
        hs_timeout_q <= 1'b1;
      end
    end
  end

  // Outputs
  assign prof_sel = prof_q;
  assign prof_tp_idx = tp_idx_q;
  assign prof_mr_idx = mr_idx_q;
  assign prof_loading = (state_q == ST_LOAD) || (state_q == ST_INIT_SWAP) || (state_q == ST_MR16) ||
      (state_q == ST_MR_FETCH) || (state_q == ST_MR_WRITE) || (state_q == ST_MARGIN);
  assign tset_wr_en = tset_en_q;
  assign tset_wr_idx = tset_idx_q;
  assign tset_wr_data = tset_data_q;
  assign seq_cmd_valid = cmd_valid;
  assign seq_cmd_cd = cmd_cd;
  assign init_done = init_done_q;
  assign sw_busy = own_q;
  assign sw_armed = armed_q;
  assign sw_swap = (state_q == ST_SWAP) || ((state_q == ST_INIT_SWAP) && !tset_en_q);
  assign sw_own_power = own_q;
  assign seq_hold = hold_q;
  assign cur_rate = rate_q;
  assign sw_done = done_q;
  assign sw_blackout = blackout_q;
  assign hs_timeout = hs_timeout_q;
  // An initialization waiting for its profiles shows as a held request to the boot rate
  wire init_hold = (state_q == ST_INIT_HOLD) || (state_q == ST_INIT_FSP1) ||
      ((state_q == ST_INIT_WAIT) && !committed[boot_prof_q]);
  assign sw_pending = req_pend_q | init_hold;
  assign sw_pending_target = init_hold ? boot_prof_q : req_target_q;
  assign dfi_reset_n = {NC{reset_n_q}};
  assign dfi_init_start = {NC{init_start_q}};
  assign dfi_frequency = {NC{freq_q}};

endmodule
