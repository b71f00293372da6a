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
    ch_ref_level,
    ch_ref_bank,
    ch_ref_busy,
    ch_pstate,
    ch_data_busy,
    ch_phy_idle,
    ch_refab_issued,
    ch_refpb_issued,
    ch_ref_late,
    ch_seq_timing_ok,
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
  `include "chn_switch_states.vh"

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
  input wire [NUM_CH*CHN_REF_LEVEL_W-1:0] ch_ref_level;
  input wire [NUM_CH*CHN_BANK_W-1:0] ch_ref_bank;
  input wire [NUM_CH-1:0] ch_ref_busy;
  input wire [NUM_CH*CHN_PST_W-1:0] ch_pstate;
  input wire [NUM_CH-1:0] ch_data_busy;
  input wire [NUM_CH-1:0] ch_phy_idle;
  input wire [NUM_CH-1:0] ch_refab_issued;
  input wire [NUM_CH-1:0] ch_refpb_issued;
  input wire [NUM_CH-1:0] ch_ref_late;
  input wire [NUM_CH-1:0] ch_seq_timing_ok;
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
  localparam integer LEVEL_W = CHN_SW_LEVEL_W;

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
  wire cfg_mr4_en = cfg_ref[CHN_CR_MR4_EN];
  wire [CHN_CR_DEBT_W-1:0] cfg_credit = cfg_ref[CHN_CR_CREDIT+:CHN_CR_DEBT_W];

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
  reg init_zq_q;
  reg reset_n_q;
  reg init_start_q;
  reg [CHN_RATE_W-1:0] freq_q;
  reg [WAIT_W-1:0] wait_q;
  reg [CHN_TP_IDX_W-1:0] tp_idx_q;
  reg [CHN_MR_IDX_W-1:0] mr_idx_q;
  reg [16:0] mr_entry_q;
  reg parity_q;

  // Timing-set write stage
  reg tset_en_q;
  reg [CHN_TP_IDX_W-1:0] tset_idx_q;
  reg [CHN_TP_W-1:0] tset_data_q;

  // Refresh margin for the switch
  reg [CYC_W-1:0] margin_rem_q;
  reg [MARGIN_W-1:0] margin_q;
  reg [CYC_W-1:0] margin_basis_q;
  reg signed [LEVEL_W-1:0] sre_thr_q;
  reg signed [LEVEL_W-1:0] pay_thr_q;
  reg [CHN_CR_DEBT_W-1:0] thr_limit_q;
  reg thr_per_bank_q;
  reg [CHN_CR_INTERVAL_W-1:0] thr_interval_q;
  reg thr_mr4_en_q;
  reg thr_ready_q;

  // Switch requests
  reg req_pend_q;
  reg [CHN_RATE_W-1:0] req_target_q;

  // Switch status
  reg armed_q;
  reg own_q;
  reg done_q;
  reg [15:0] blackout_q;

  // Channel step status
  wire all_active;
  wire step_done;
  wire pay_done;
  wire drain_done;
  wire [15:0] bo_count;

  // Post-relock commands go only on cycles that carry a command at 1600. They are picked in the
  // cycle before, because they issue from the issue register, and the swap follows the issue
  // cycles so that the new rate's command cycles keep their parity.
  wire slot_ok = (target_q != CHN_RATE_1600) | ~parity_q;
  wire slot_pick_ok = (target_q != CHN_RATE_1600) | parity_q;

  // Data slots of the old rate span two cycles at 1600
  wire old_slot_pairs = (rate_q == CHN_RATE_1600);

  // Command of the current step for the steps that every channel takes alike
  reg [NC*CHN_CMD_W-1:0] step_cmd;
  reg [NC-1:0] step_need;
  integer i;

  always @(*) begin
    step_cmd  = {NC * CHN_CMD_W{1'b0}};
    step_need = {NC{1'b0}};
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
  end

  // Mode-register address and value of the current step
  reg [CHN_MA_W-1:0] step_ma;
  reg [CHN_OP_W-1:0] step_op;

  always @(*) begin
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
      (slot_pick_ok && ((state_q != ST_SRX) || fc_done));

  // DFI handshake progress
  wire [NC-1:0] hs_done;
  wire hs_wait = (state_q == ST_INIT_DFI) || (state_q == ST_FREQ);

  // Exit and refresh times of the loaded and active sets
  wire [CYC_W-1:0] zqcal_wait;
  wire [CYC_W-1:0] fc_wait;
  wire [CYC_W-1:0] xsr_wait;
  wire [CYC_W-1:0] zqlat_wait;
  wire [CYC_W-1:0] exit_window;
  wire [CYC_W-1:0] rfcab_cycles;
  wire [CYC_W-1:0] rfcpb_cycles;
  wire rfcab_late;
  wire rfcpb_late;

  chn_switch_times #(
      .NUM_CH(NC)
  ) u_times (
      .clk(clk),
      .rst_n(rst_n),
      .load_en(state_q == ST_LOAD),
      .load_idx(tp_idx_q),
      .load_data(prof_tp_data),
      .swap(sw_swap),
      .rate(rate_q),
      .target(target_q),
      .zqcal_wait(zqcal_wait),
      .fc_wait(fc_wait),
      .xsr_wait(xsr_wait),
      .zqlat_wait(zqlat_wait),
      .exit_window(exit_window),
      .rfcab_cycles(rfcab_cycles),
      .rfcpb_cycles(rfcpb_cycles),
      .rfcab_late(rfcab_late),
      .rfcpb_late(rfcpb_late),
      .hs_limit(cfg_phy[CHN_CY_HS_TIMEOUT+:16]),
      .hs_wait(hs_wait),
      .hs_start(init_start_q),
      .dfi_init_complete(dfi_init_complete),
      .hs_done(hs_done),
      .hs_timeout(hs_timeout)
  );

  // Margin arithmetic
  wire [CYC_W-1:0] interval_min = cfg_mr4_en ? ({2'b00, cfg_interval} >> 2) : {2'b00, cfg_interval};
  wire signed [LEVEL_W-1:0] limit_level = $signed({{(LEVEL_W - CHN_CR_DEBT_W) {1'b0}}, cfg_limit});
  wire signed [LEVEL_W-1:0] margin_level = $signed({{(LEVEL_W - MARGIN_W) {1'b0}}, margin_q});
  wire signed [LEVEL_W-1:0] sre_level = limit_level - margin_level;
  wire signed [LEVEL_W-1:0] pay_level = sre_level - 2;

  // With PER_BANK set the preparation and the drain pay a whole round with a REFAB from minus 2,
  // so that the drain starts about 16 intervals clear of the threshold. Two intervals of margin
  // do not cover a drain at a fast MR4 rate, where REFPBs cannot keep up with the intervals.
  localparam signed [LEVEL_W-1:0] ROUND_PAY = -3;
  wire signed [LEVEL_W-1:0] pay_base = cfg_per_bank ? ROUND_PAY : {LEVEL_W{1'b0}};
  wire margin_full = (margin_q == {MARGIN_W{1'b1}});
  wire margin_end = (margin_rem_q == {CYC_W{1'b0}}) | margin_full;

  // Count the refresh ticks that can fall from self-refresh exit to the first refresh after the
  // swap, at the shortest interval that MR4_EN allows, rounded up and at least one. Count again
  // whenever a write changes that interval before the swap, so that the room follows it.
  wire room_used = own_q && !init_mode_q && (state_q != ST_WAKE) && (state_q != ST_LOAD);
  wire margin_stale = (margin_basis_q != interval_min);
  wire margin_start = room_used && ((margin_q == {MARGIN_W{1'b0}}) || margin_stale);
  wire margin_ready = (margin_q != {MARGIN_W{1'b0}}) && margin_end && !margin_stale;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      margin_rem_q <= {CYC_W{1'b0}};
      margin_q <= {MARGIN_W{1'b0}};
      margin_basis_q <= {CYC_W{1'b0}};
    end else if (state_q == ST_LOAD) begin
      margin_rem_q <= {CYC_W{1'b0}};
      margin_q <= {MARGIN_W{1'b0}};
    end else if (margin_start) begin
      margin_rem_q <= exit_window;
      margin_q <= {{(MARGIN_W - 1) {1'b0}}, 1'b1};
      margin_basis_q <= interval_min;
      if (interval_min == {CYC_W{1'b0}}) begin
        margin_q <= {MARGIN_W{1'b1}};
      end
    end else if (!margin_end) begin
      if (margin_rem_q > interval_min) begin
        margin_rem_q <= margin_rem_q - interval_min;
        margin_q <= margin_q + 1'b1;
      end else begin
        margin_rem_q <= {CYC_W{1'b0}};
      end
    end
  end

  // Register the floors every cycle from the room and the live DEBT_LIMIT and PER_BANK, with the
  // settings they were taken at. The preparation and the drain stop while a count runs and in the
  // cycle of a write that changes those settings, when the registered floors are stale. The
  // settings are compared bit for bit, so that no arithmetic lies ahead of the command request.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sre_thr_q <= {LEVEL_W{1'b0}};
      pay_thr_q <= {LEVEL_W{1'b0}};
      thr_limit_q <= {CHN_CR_DEBT_W{1'b0}};
      thr_per_bank_q <= 1'b0;
      thr_interval_q <= {CHN_CR_INTERVAL_W{1'b0}};
      thr_mr4_en_q <= 1'b0;
      thr_ready_q <= 1'b0;
    end else begin
      sre_thr_q <= sre_level;
      pay_thr_q <= (pay_level < pay_base) ? pay_level : pay_base;
      thr_limit_q <= cfg_limit;
      thr_per_bank_q <= cfg_per_bank;
      thr_interval_q <= cfg_interval;
      thr_mr4_en_q <= cfg_mr4_en;
      thr_ready_q <= margin_ready;
    end
  end

  wire floors_ok = thr_ready_q && (thr_limit_q == cfg_limit) &&
      (thr_per_bank_q == cfg_per_bank) && (thr_interval_q == cfg_interval) &&
      (thr_mr4_en_q == cfg_mr4_en);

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
      init_zq_q <= 1'b0;
      reset_n_q <= 1'b0;
      init_start_q <= 1'b0;
      freq_q <= CHN_RATE_6400;
      wait_q <= {WAIT_W{1'b0}};
      tp_idx_q <= {CHN_TP_IDX_W{1'b0}};
      mr_idx_q <= {CHN_MR_IDX_W{1'b0}};
      mr_entry_q <= 17'd0;
      tset_en_q <= 1'b0;
      tset_idx_q <= {CHN_TP_IDX_W{1'b0}};
      tset_data_q <= {CHN_TP_W{1'b0}};
      req_pend_q <= 1'b0;
      req_target_q <= CHN_RATE_6400;
      armed_q <= 1'b0;
      own_q <= 1'b0;
      done_q <= 1'b0;
      blackout_q <= 16'd0;
    end else begin
      done_q <= 1'b0;
      tset_en_q <= 1'b0;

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
          tset_en_q <= 1'b1;
          tset_idx_q <= tp_idx_q;
          tset_data_q <= prof_tp_data;
          tp_idx_q <= tp_idx_q + 1'b1;
          if (tp_idx_q == TP_LAST) begin
            if (init_mode_q) begin
              state_q <= ST_INIT_SWAP;
            end else begin
              state_q <= ST_MARGIN;
            end
          end
        end

        // Swap only after the last parameter write has landed
        ST_INIT_SWAP: begin
          if (!tset_en_q) begin
            rate_q <= target_q;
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
            wait_q  <= {{(WAIT_W - CYC_W) {1'b0}}, zqcal_wait};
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
            init_zq_q <= 1'b1;
            init_mode_q <= 1'b0;
            fsp_q <= 1'b0;
            state_q <= ST_IDLE;
          end
        end

        // Take the latest request, at once if it names the current rate
        ST_IDLE: begin
          if (req_pend_q && !(req_in && req_in_ok) && init_done_q) begin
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
          if (all_active && committed[target_q]) begin
            state_q <= ST_LOAD;
          end
        end

        // Wait for the room
        ST_MARGIN: begin
          if (margin_ready) begin
            state_q <= ST_MR16;
          end
        end

        // Pay the refresh debt off before admission moves, and arm only once the last refresh
        // has ended, so that its tRFC does not fall inside the blackout
        ST_PAY: begin
          if (pay_done) begin
            state_q <= ST_ARM;
          end
        end

        ST_ARM: begin
          armed_q <= 1'b1;
          state_q <= ST_DRAIN;
        end

        ST_DRAIN: begin
          if (drain_done) begin
            freq_q  <= target_q;
            state_q <= ST_FSP;
          end
        end

        ST_FSP: begin
          if (step_done) begin
            wait_q  <= {{(WAIT_W - CYC_W) {1'b0}}, fc_wait};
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
            wait_q  <= {{(WAIT_W - CYC_W) {1'b0}}, xsr_wait};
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
            wait_q  <= {{(WAIT_W - CYC_W) {1'b0}}, zqlat_wait};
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
          fsp_q <= ~fsp_q;
          armed_q <= 1'b0;
          own_q <= 1'b0;
          done_q <= 1'b1;
          blackout_q <= bo_count + {15'd0, bo_count != 16'hFFFF};
          state_q <= ST_IDLE;
        end

        default: state_q <= ST_OFF;
      endcase
    end
  end

  // Per-channel commands, preparation refreshes and blackout meter
  chn_switch_chan #(
      .NUM_CH(NC)
  ) u_chan (
      .clk(clk),
      .rst_n(rst_n),
      .state(state_q),
      .prep_mode(~init_mode_q),
      .step_gate(step_gate),
      .uniform_cmd(step_cmd),
      .uniform_need(step_need),
      .step_ma(step_ma),
      .step_op(step_op),
      .ref_enable(cfg_ref_enable),
      .per_bank(cfg_per_bank),
      .credit(cfg_credit),
      .floors_ok(floors_ok),
      .sre_thr(sre_thr_q),
      .pay_thr(pay_thr_q),
      .rfcab_cycles(rfcab_cycles),
      .rfcpb_cycles(rfcpb_cycles),
      .rfcab_late(rfcab_late),
      .rfcpb_late(rfcpb_late),
      .seq_cmd_valid(seq_cmd_valid),
      .seq_cmd_cd(seq_cmd_cd),
      .seq_cmd_ready(seq_cmd_ready),
      .ch_active_empty(ch_active_empty),
      .ch_banks_closed(ch_banks_closed),
      .ch_banks_open(ch_banks_open),
      .ch_ref_clear(ch_ref_clear),
      .ch_ref_level(ch_ref_level),
      .ch_ref_bank(ch_ref_bank),
      .ch_ref_busy(ch_ref_busy),
      .ch_pstate(ch_pstate),
      .ch_data_busy(ch_data_busy),
      .slot_pairs(old_slot_pairs),
      .ch_refab_issued(ch_refab_issued),
      .ch_refpb_issued(ch_refpb_issued),
      .ch_ref_late(ch_ref_late),
      .ch_seq_timing_ok(ch_seq_timing_ok),
      .all_active(all_active),
      .step_done(step_done),
      .pay_done(pay_done),
      .drain_done(drain_done),
      .seq_hold(seq_hold),
      .bo_count(bo_count)
  );

  // Alternate command cycles at 1600
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
    end else begin
      parity_q <= ~parity_q;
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
  // Initialization is done once its ZQLATCH has issued from the issue register, a cycle after
  // the sequencer's request was taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else if (init_zq_q) begin
      init_done_q <= 1'b1;
    end
  end

  assign init_done = init_done_q;
  assign sw_busy = own_q;
  assign sw_armed = armed_q;
  assign sw_swap = (state_q == ST_SWAP) || ((state_q == ST_INIT_SWAP) && !tset_en_q);
  assign sw_own_power = own_q;
  assign cur_rate = rate_q;
  assign sw_done = done_q;
  assign sw_blackout = blackout_q;
  // An initialization waiting for its profiles shows as a held request to the boot rate
  wire init_hold = (state_q == ST_INIT_HOLD) || (state_q == ST_INIT_FSP1) ||
      ((state_q == ST_INIT_WAIT) && !committed[boot_prof_q]);
  assign sw_pending = req_pend_q | init_hold;
  assign sw_pending_target = init_hold ? boot_prof_q : req_target_q;
  assign dfi_reset_n = {NC{reset_n_q}};
  assign dfi_init_start = {NC{init_start_q}};
  assign dfi_frequency = {NC{freq_q}};

endmodule
