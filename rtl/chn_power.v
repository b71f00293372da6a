// Power manager

module chn_power #(
    parameter integer NUM_BANKS = 16
) (
    clk,
    rst_n,
    cfg_pwr,
    cfg_phy,
    init_done,
    sw_armed,
    sw_own_power,
    q_empty,
    q_count,
    q_latcrit_pending,
    ref_due,
    ref_wait,
    ref_urgent,
    ref_near,
    ref_busy,
    ref_level,
    ref_sr_block,
    mr4_wake,
    mr4_flight,
    osc_due,
    upd_hold,
    upd_wake,
    iss_cd,
    tm_cmd_ok,
    tm_bank_open,
    tm_bus_idle,
    pwr_cd,
    pwr_hold,
    pwr_awake,
    sched_clk_en,
    shadow_clk_en,
    pstate,
    dfi_lp_req,
    dfi_lp_wakeup,
    dfi_lp_ack,
    lp_timeout
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire [CHN_CW_W-1:0] cfg_pwr;
  // Only the handshake timeout is used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CHN_CY_W-1:0] cfg_phy;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire init_done;
  input wire sw_armed;
  input wire sw_own_power;
  input wire q_empty;
  input wire [7:0] q_count;
  input wire q_latcrit_pending;
  input wire ref_due;
  input wire ref_wait;
  input wire ref_urgent;
  input wire ref_near;
  input wire ref_busy;
  input wire [CHN_REF_LEVEL_W-1:0] ref_level;
  input wire ref_sr_block;
  input wire mr4_wake;
  input wire mr4_flight;
  input wire osc_due;
  input wire upd_hold;
  input wire upd_wake;
  input wire [2*CHN_CD_W-1:0] iss_cd;
  input wire [2*CHN_NUM_CMDS-1:0] tm_cmd_ok;
  input wire [NUM_BANKS-1:0] tm_bank_open;
  input wire tm_bus_idle;
  output wire [CHN_CD_W-1:0] pwr_cd;
  output wire pwr_hold;
  output wire pwr_awake;
  output wire sched_clk_en;
  output wire shadow_clk_en;
  output wire [CHN_PST_W-1:0] pstate;
  output wire dfi_lp_req;
  output wire [CHN_LP_WAKE_W-1:0] dfi_lp_wakeup;
  input wire dfi_lp_ack;
  output wire lp_timeout;

  localparam integer LP_TIMER_W = 16;

  // Configuration fields
  wire cfg_pd_en = cfg_pwr[CHN_CW_PD_EN];
  wire cfg_sr_en = cfg_pwr[CHN_CW_SR_EN];
  wire cfg_srpd_en = cfg_pwr[CHN_CW_SRPD_EN];
  wire cfg_ds_en = cfg_pwr[CHN_CW_DS_EN];
  wire cfg_cg_en = cfg_pwr[CHN_CW_CG_EN];
  wire [CHN_CW_IDLE_W-1:0] cfg_pd_idle = {
    {(CHN_CW_IDLE_W - CHN_CW_PD_IDLE_W) {1'b0}}, cfg_pwr[CHN_CW_PD_IDLE+:CHN_CW_PD_IDLE_W]
  };
  wire [CHN_CW_IDLE_W-1:0] cfg_sr_idle = cfg_pwr[CHN_CW_SR_IDLE+:CHN_CW_IDLE_W];
  wire [CHN_CW_IDLE_W-1:0] cfg_srpd_idle = cfg_pwr[CHN_CW_SRPD_IDLE+:CHN_CW_IDLE_W];
  wire [CHN_CW_IDLE_W-1:0] cfg_ds_idle = cfg_pwr[CHN_CW_DS_IDLE+:CHN_CW_IDLE_W];
  wire [CHN_CW_WAKE_AGE_W-1:0] cfg_wake_age = cfg_pwr[CHN_CW_WAKE_AGE+:CHN_CW_WAKE_AGE_W];
  wire [CHN_CW_WAKE_COUNT_W-1:0] cfg_wake_count = cfg_pwr[CHN_CW_WAKE_COUNT+:CHN_CW_WAKE_COUNT_W];
  wire [LP_TIMER_W-1:0] cfg_hs_timeout = cfg_phy[CHN_CY_HS_TIMEOUT+:LP_TIMER_W];

  // Power state from the issued commands
  reg [CHN_PST_W-1:0] pstate_q;
  reg [CHN_PST_W-1:0] pstate_d;
  integer ph;

  always @(*) begin
    pstate_d = pstate_q;
    for (ph = 0; ph < 2; ph = ph + 1) begin
      if (iss_cd[ph*CHN_CD_W+CHN_CD_V]) begin
        case (iss_cd[ph*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W])
          CHN_CMD_PDE: pstate_d = (pstate_d == CHN_PST_SR) ? CHN_PST_SRPD : CHN_PST_PD;
          CHN_CMD_PDX: pstate_d = (pstate_d == CHN_PST_SRPD) ? CHN_PST_SR : CHN_PST_ACTIVE;
          CHN_CMD_SRE: pstate_d = CHN_PST_SR;
          CHN_CMD_SRX: pstate_d = CHN_PST_ACTIVE;
          CHN_CMD_DSE: pstate_d = CHN_PST_DS;
          CHN_CMD_DSX: pstate_d = CHN_PST_SR;
          default: pstate_d = pstate_d;
        endcase
      end
    end
    if (!init_done) begin
      pstate_d = CHN_PST_RESET;
    end else if (pstate_q == CHN_PST_RESET) begin
      pstate_d = CHN_PST_ACTIVE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pstate_q <= CHN_PST_RESET;
    end else begin
      pstate_q <= pstate_d;
    end
  end

  wire st_active = (pstate_q == CHN_PST_ACTIVE);
  wire st_parked = init_done & ~st_active & (pstate_q != CHN_PST_RESET);

  // Hand the power state to the sequencer once the switch is armed
  wire passive = ~init_done | sw_armed;

  // Count the age of the oldest queued request here, because stage 1, which also reports it,
  // is gated while the channel is parked. Nothing issues while parked, so the oldest request is
  // the one that ended the empty queue.
  reg [CHN_CW_WAKE_AGE_W-1:0] wait_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_age_q <= {CHN_CW_WAKE_AGE_W{1'b0}};
    end else if (q_empty) begin
      wait_age_q <= {CHN_CW_WAKE_AGE_W{1'b0}};
    end else if (wait_age_q != {CHN_CW_WAKE_AGE_W{1'b1}}) begin
      wait_age_q <= wait_age_q + 1'b1;
    end
  end

  // Keep the device parked until the queued work is worth a wake
  wire hold_release = q_latcrit_pending |
      (wait_age_q >= cfg_wake_age) |
      (q_count >= {4'd0, cfg_wake_count});
  wire traffic_wake = ~q_empty & (st_active | hold_release);

  // Goal of the idle walk, kept across the PDX that leads from power-down to self-refresh
  reg [CHN_PST_W-1:0] goal_q;
  reg [CHN_PST_W-1:0] goal_d;
  wire goal_self = (goal_q == CHN_PST_SR) | (goal_q == CHN_PST_SRPD) | (goal_q == CHN_PST_DS);

  // Find an oscillator run between its OSCSTART and the MRR of MR36 in the issued commands
  reg osc_start_seen;
  reg osc_end_seen;
  integer oph;

  always @(*) begin
    osc_start_seen = 1'b0;
    osc_end_seen   = 1'b0;
    for (oph = 0; oph < 2; oph = oph + 1) begin
      if (iss_cd[oph*CHN_CD_W+CHN_CD_V]) begin
        if (iss_cd[oph*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_OSCSTART) begin
          osc_start_seen = 1'b1;
        end
        if ((iss_cd[oph*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_MRR) &&
            (iss_cd[oph*CHN_CD_W+CHN_CD_TAG+:CHN_TAG_W] == CHN_MRR_DST_OSC) &&
            (iss_cd[oph*CHN_CD_W+CHN_CD_MA+:CHN_MA_W] == CHN_MR_OSC_MSB)) begin
          osc_end_seen = 1'b1;
        end
      end
    end
  end

  reg osc_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      osc_open_q <= 1'b0;
    end else if (!init_done) begin
      osc_open_q <= 1'b0;
    end else if (osc_start_seen) begin
      osc_open_q <= 1'b1;
    end else if (osc_end_seen) begin
      osc_open_q <= 1'b0;
    end
  end

  // A refresh job presented at a debt of zero or less is a pull-in, which wakes nothing and
  // restarts no idle timer, because the idle channel pulls one in at every refresh interval.
  // It is dropped at the entry and waits for the next wake.
  wire debt_pos = ~ref_level[CHN_REF_LEVEL_W-1] & (|ref_level[CHN_REF_LEVEL_W-2:0]);
  wire ref_pull = ref_busy & ~debt_pos & ~ref_near & ~ref_urgent;

  // Once a walk into self-refresh has started, only an urgent refresh or an MR4 read stops it.
  // The refresh owed after power-down is paid before SRE instead, and an oscillator run waits
  // for the next wake, because the device refreshes itself there.
  wire ref_wake = ref_due & ~ref_pull & (~goal_self | ref_urgent);

  // An open oscillator run keeps the device out of power-down until its last read has issued
  wire osc_wake = (osc_due | osc_open_q) & ~goal_self;
  wire maint_wake = ref_wake | mr4_wake | osc_wake;
  wire wake = sw_own_power | maint_wake | upd_wake | traffic_wake;
  wire idle_run = init_done & q_empty & ~maint_wake & ~upd_wake & ~sw_own_power & ~sw_armed;

  // Count idle cycles since the entry of the current state
  reg [CHN_CW_IDLE_W-1:0] idle_q;
  wire settled = (pstate_q == goal_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= {CHN_CW_IDLE_W{1'b0}};
    end else if (!idle_run || !settled || (pstate_d != pstate_q)) begin
      idle_q <= {CHN_CW_IDLE_W{1'b0}};
    end else if (idle_q != {CHN_CW_IDLE_W{1'b1}}) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  // Next deeper state and the idle time that leads to it
  reg [CHN_PST_W-1:0] deeper;
  reg [CHN_CW_IDLE_W-1:0] deeper_idle;
  always @(*) begin
    deeper = pstate_q;
    deeper_idle = {CHN_CW_IDLE_W{1'b0}};
    case (pstate_q)
      CHN_PST_ACTIVE:
      if (cfg_pd_en) begin
        deeper = CHN_PST_PD;
        deeper_idle = cfg_pd_idle;
      end else if (cfg_sr_en) begin
        deeper = CHN_PST_SR;
        deeper_idle = cfg_sr_idle;
      end
      CHN_PST_PD:
      if (cfg_sr_en) begin
        deeper = CHN_PST_SR;
        deeper_idle = cfg_sr_idle;
      end
      CHN_PST_SR:
      if (cfg_srpd_en) begin
        deeper = CHN_PST_SRPD;
        deeper_idle = cfg_srpd_idle;
      end else if (cfg_ds_en) begin
        deeper = CHN_PST_DS;
        deeper_idle = cfg_ds_idle;
      end
      CHN_PST_SRPD:
      if (cfg_ds_en) begin
        deeper = CHN_PST_DS;
        deeper_idle = cfg_ds_idle;
      end
      default: deeper = pstate_q;
    endcase
  end

  // Step the goal down once the state has been idle long enough, and back up on a wake
  always @(*) begin
    goal_d = goal_q;
    if (!init_done || pstate_q == CHN_PST_RESET) begin
      goal_d = CHN_PST_ACTIVE;
    end else if (wake) begin
      goal_d = CHN_PST_ACTIVE;
    end else if (!idle_run) begin
      goal_d = pstate_q;
    end else if (settled && (deeper != pstate_q) && (idle_q >= deeper_idle)) begin
      goal_d = deeper;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      goal_q <= CHN_PST_ACTIVE;
    end else begin
      goal_q <= goal_d;
    end
  end

  wire [CHN_PST_W-1:0] target = goal_q;

  // Next command on the way to the target
  reg [CHN_CMD_W-1:0] step_cmd;
  wire any_open = |tm_bank_open;
  always @(*) begin
    step_cmd = CHN_CMD_NOP;
    if (target != pstate_q) begin
      case (pstate_q)
        // Release the scheduler on the walk into self-refresh until the refresh manager has paid
        // what is owed, so that the debt at the exit is at most zero
        CHN_PST_ACTIVE:
        if (target == CHN_PST_PD) begin
          step_cmd = CHN_CMD_PDE;
        end else if (!ref_sr_block) begin
          step_cmd = any_open ? CHN_CMD_PREA : CHN_CMD_SRE;
        end
        CHN_PST_PD: step_cmd = CHN_CMD_PDX;
        CHN_PST_SR:
        if (target == CHN_PST_SRPD) begin
          step_cmd = CHN_CMD_PDE;
        end else if (target == CHN_PST_DS) begin
          step_cmd = CHN_CMD_DSE;
        end else begin
          step_cmd = CHN_CMD_SRX;
        end
        CHN_PST_SRPD: step_cmd = CHN_CMD_PDX;
        CHN_PST_DS: step_cmd = CHN_CMD_DSX;
        default: step_cmd = CHN_CMD_NOP;
      endcase
    end
  end

  wire step_entry = (step_cmd == CHN_CMD_PDE) | (step_cmd == CHN_CMD_SRE) |
      (step_cmd == CHN_CMD_DSE) | (step_cmd == CHN_CMD_PREA);

  // Keep power-down off while an MR4 read is in flight, so that its code never changes the
  // refresh rate inside a power-down
  wire pde_active = st_active & (step_cmd == CHN_CMD_PDE);
  wire want_hold = ~passive & (st_parked | (step_cmd != CHN_CMD_NOP));

  // DFI low-power handshake
  reg lp_req_q;
  reg lp_refused_q;
  reg lp_timeout_q;
  reg [LP_TIMER_W-1:0] lp_timer_q;
  reg [CHN_PST_W-1:0] lp_state_q;
  wire lp_waiting = (lp_req_q & ~dfi_lp_ack) | (~lp_req_q & dfi_lp_ack);
  wire lp_timer_on = (cfg_hs_timeout != {LP_TIMER_W{1'b0}});

  // A zero timeout reports nothing, and the handshake then goes on without its answer at once
  wire lp_expired = lp_waiting & (~lp_timer_on | (lp_timer_q >= cfg_hs_timeout));
  wire lp_stable = st_parked & ~passive & (target == pstate_q);
  wire lp_raise = lp_stable & ~lp_req_q & ~dfi_lp_ack & ~lp_refused_q;
  wire lp_clear = ~lp_req_q & (~dfi_lp_ack | lp_expired);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_req_q <= 1'b0;
      lp_refused_q <= 1'b0;
      lp_timeout_q <= 1'b0;
      lp_timer_q <= {LP_TIMER_W{1'b0}};
      lp_state_q <= CHN_PST_ACTIVE;
    end else begin
      if (lp_raise) begin
        lp_req_q   <= 1'b1;
        lp_state_q <= pstate_q;
      end else if (lp_req_q && (!lp_stable || lp_expired)) begin
        lp_req_q <= 1'b0;
      end

      // Give up on a PHY that does not answer until the state changes
      if (lp_req_q && lp_expired) begin
        lp_refused_q <= 1'b1;
      end else if (pstate_q != lp_state_q || !st_parked) begin
        lp_refused_q <= 1'b0;
      end

      // Report a missing answer until the next request
      if (lp_expired && lp_timer_on) begin
        lp_timeout_q <= 1'b1;
      end else if (lp_raise) begin
        lp_timeout_q <= 1'b0;
      end

      if (!lp_waiting || lp_raise) begin
        lp_timer_q <= {LP_TIMER_W{1'b0}};
      end else if (!lp_expired) begin
        lp_timer_q <= lp_timer_q + 1'b1;
      end
    end
  end

  // Issue power commands while the scheduler is held. An entry waits in the cycle a wake
  // appears, before the goal has turned back.
  reg hold_q;
  wire step_ok = tm_cmd_ok[{1'b0, step_cmd}] & ~upd_hold & lp_clear & ~(pde_active & mr4_flight) &
      (~step_entry | (q_empty & tm_bus_idle & ~sw_own_power & ~maint_wake & ~upd_wake));
  wire iss_empty = ~iss_cd[CHN_CD_V] & ~iss_cd[CHN_CD_W+CHN_CD_V];
  wire issue = hold_q & ~passive & (step_cmd != CHN_CMD_NOP) & step_ok & iss_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= want_hold;
    end
  end

  // Register the command, decided in a cycle whose issue register is empty and whose pick the
  // hold cancels, because readiness is for the next cycle
  reg [CHN_CD_W-1:0] cd;
  reg entry_q;
  reg sre_q;
  reg pde_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd <= {CHN_CD_W{1'b0}};
      entry_q <= 1'b0;
      sre_q <= 1'b0;
      pde_q <= 1'b0;
    end else begin
      cd <= {CHN_CD_W{1'b0}};
      cd[CHN_CD_V] <= issue;
      cd[CHN_CD_CMD+:CHN_CMD_W] <= issue ? step_cmd : CHN_CMD_NOP;
      entry_q <= issue & (step_cmd != CHN_CMD_PREA) & step_entry;
      sre_q <= issue & (step_cmd == CHN_CMD_SRE);
      pde_q <= issue & pde_active;
    end
  end

  // Drop an entry in the cycle it would issue when a wake or a refresh tick appears in it, as
  // in the cycle of the decision
  wire entry_drop = (entry_q & (maint_wake | ~q_empty | sw_own_power | upd_wake)) |
      (sre_q & ref_sr_block) | (pde_q & mr4_flight);

  assign pwr_cd = {cd[CHN_CD_W-1:1], cd[CHN_CD_V] & ~entry_drop};
  assign pwr_hold = hold_q & ~passive;
  assign pstate = pstate_q;
  assign dfi_lp_req = lp_req_q;
  assign dfi_lp_wakeup = {{(CHN_LP_WAKE_W - CHN_PST_W) {1'b0}}, lp_state_q};
  assign lp_timeout = lp_timeout_q;

  // Keep an update window closed until the device is up and its exit time has passed, which
  // the timing engine shows as a CASWS ready again after the last power command
  reg exit_wait_q;
  wire [CHN_NUM_CMDS-1:0] cmd_ok_ph1 = tm_cmd_ok[CHN_NUM_CMDS+:CHN_NUM_CMDS];
  wire exit_paid = tm_cmd_ok[{1'b0, CHN_CMD_CASWS}] | cmd_ok_ph1[CHN_CMD_CASWS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_wait_q <= 1'b1;
    end else if (!st_active || cd[CHN_CD_V]) begin
      exit_wait_q <= 1'b1;
    end else if (exit_paid) begin
      exit_wait_q <= 1'b0;
    end
  end

  assign pwr_awake = passive |
      (st_active & (goal_q == CHN_PST_ACTIVE) & ~cd[CHN_CD_V] & ~exit_wait_q);

  // Clock enables. Due refresh work keeps the scheduler clock on except while its request
  // waits for its timing, because the pick cannot fire it then.
  assign sched_clk_en = ~cfg_cg_en | ~init_done | sw_own_power | sw_armed |
      (~st_parked & (~q_empty | (ref_due & ~ref_wait) | osc_due));
  assign shadow_clk_en = ~cfg_cg_en | sw_armed;

endmodule
