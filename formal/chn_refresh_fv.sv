// Refresh debt bound proof

module chn_refresh_fv #(
    parameter integer NUM_BANKS = 2,
    parameter integer GRANT_MAX = 4,
    parameter integer WAKE_MAX = 4,
    parameter integer SWAP_MAX = 16,
    parameter integer PERIOD_MIN = 24,
    parameter integer MARGIN = 1,
    parameter integer LIMIT_MIN = 1,
    parameter integer LIMIT_MAX = 15,
    parameter integer TICK_BOUND = 1,
    parameter integer PB_MR4 = 0
) (
    clk,
    rst_n,
    cfg_ref,
    init_done,
    sw_armed,
    sw_own_power,
    pstate,
    q_empty,
    active_empty,
    active_banks,
    env_cd,
    tm_pre_ok,
    tm_refpb_ok,
    tm_rfm_ok,
    tm_cmd_ok,
    tm_phase_mask,
    tm_ref_ok,
    mrr_valid,
    mrr_tag,
    mrr_data,
    upd_want,
    ref_req_ready
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire [CHN_CR_W-1:0] cfg_ref;
  input wire init_done;
  input wire sw_armed;
  input wire sw_own_power;
  input wire [CHN_PST_W-1:0] pstate;
  input wire q_empty;
  input wire active_empty;
  input wire [NUM_BANKS-1:0] active_banks;
  input wire [2*CHN_CD_W-1:0] env_cd;
  input wire [2*NUM_BANKS-1:0] tm_pre_ok;
  input wire [2*NUM_BANKS-1:0] tm_refpb_ok;
  input wire [2*NUM_BANKS-1:0] tm_rfm_ok;
  input wire [2*CHN_NUM_CMDS-1:0] tm_cmd_ok;
  input wire [1:0] tm_phase_mask;
  input wire tm_ref_ok;
  input wire mrr_valid;
  input wire [CHN_TAG_W-1:0] mrr_tag;
  input wire [CHN_OP_W-1:0] mrr_data;
  input wire upd_want;
  input wire ref_req_ready;

  localparam integer NB = NUM_BANKS;
  localparam integer BI_W = (NB > 1) ? $clog2(NB) : 1;

  wire ref_req_valid;
  wire [CHN_CD_W-1:0] ref_req_cd;
  wire [NB-1:0] ref_block_act;
  wire [NB-1:0] ref_block_col;
  wire ref_due;
  wire ref_clear;
  wire [CHN_CR_DEBT_W-1:0] ref_debt;
  wire ref_urgent;
  wire ref_near;
  wire ref_busy;
  wire mr4_wake;
  wire mr4_flight;
  wire mr4_alarm;
  wire ref_refab_issued;
  wire ref_refpb_issued;
  reg [NB-1:0] bank_open_q;
  wire [2*CHN_CD_W-1:0] iss_cd;

  chn_refresh #(
      .NUM_BANKS(NB)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_ref         (cfg_ref),
      .init_done       (init_done),
      .sw_armed        (sw_armed),
      .sw_own_power    (sw_own_power),
      .pstate          (pstate),
      .q_empty         (q_empty),
      .active_empty    (active_empty),
      .active_banks    (active_banks),
      .iss_cd          (iss_cd),
      .tm_bank_open    (bank_open_q),
      .tm_pre_ok       (tm_pre_ok),
      .tm_refpb_ok     (tm_refpb_ok),
      .tm_rfm_ok       (tm_rfm_ok),
      .tm_cmd_ok       (tm_cmd_ok),
      .tm_phase_mask   (tm_phase_mask),
      .tm_ref_ok       (tm_ref_ok),
      .mrr_valid       (mrr_valid),
      .mrr_tag         (mrr_tag),
      .mrr_data        (mrr_data),
      .upd_want        (upd_want),
      .ref_req_valid   (ref_req_valid),
      .ref_req_cd      (ref_req_cd),
      .ref_req_ready   (ref_req_ready),
      .ref_wait        (),
      .ref_block_act   (ref_block_act),
      .ref_block_col   (ref_block_col),
      .ref_due         (ref_due),
      .ref_clear       (ref_clear),
      .ref_debt        (ref_debt),
      .ref_level       (),
      .ref_urgent      (ref_urgent),
      .ref_near        (ref_near),
      .ref_sr_block    (),
      .mr4_wake        (mr4_wake),
      .mr4_flight      (mr4_flight),
      .mr4_alarm       (mr4_alarm),
      .ref_refab_issued(ref_refab_issued),
      .ref_refpb_issued(ref_refpb_issued),
      .ref_busy        (ref_busy)
  );

  // Start in reset
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  always @(*) if (init_q) assume (!rst_n);

  // Settings
  wire cfg_enable = cfg_ref[CHN_CR_ENABLE];
  wire [CHN_CR_INTERVAL_W-1:0] cfg_interval = cfg_ref[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W];
  wire [CHN_CR_DEBT_W-1:0] cfg_limit = cfg_ref[CHN_CR_DEBT_LIMIT+:CHN_CR_DEBT_W];
  wire signed [6:0] debt = dut.debt_q;
  wire signed [7:0] switch_thr = $signed({4'b0000, cfg_limit}) - MARGIN;

  // Hold the settings after reset, with the shortest MR4-scaled interval above the bound
  reg [CHN_CR_W-1:0] cfg_q;
  always @(posedge clk) cfg_q <= cfg_ref;
  always @(*) begin
    if (!init_q) assume (cfg_ref == cfg_q);
    assume ((cfg_interval >> 2) >= PERIOD_MIN);
    assume (cfg_limit >= LIMIT_MIN);
    assume (cfg_limit <= LIMIT_MAX);
  end

  // Per-bank refresh with MR4 reads at a DEBT_LIMIT of at least 3, with no switch, where the
  // grant bound can come near the fastest interval
  generate
    if (PB_MR4 != 0) begin : g_pb_mr4
      always @(*) begin
        assume (cfg_ref[CHN_CR_PER_BANK] && cfg_ref[CHN_CR_MR4_EN]);
        assume (cfg_limit >= 4'd3);
        assume (!sw_armed && !sw_own_power);
      end
    end
  endgenerate

  // Initialization completes once
  reg init_done_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done_q <= 1'b0;
    else init_done_q <= init_done;
  end
  always @(*) if (!rst_n || init_done_q) assume (init_done == init_done_q || init_done);

  // Grant the request on phase 0, other traffic on the remaining phases
  wire grant = ref_req_valid & ref_req_ready;
  assign iss_cd[CHN_CD_W-1:0] = grant ? ref_req_cd : env_cd[CHN_CD_W-1:0];
  assign iss_cd[2*CHN_CD_W-1:CHN_CD_W] = env_cd[2*CHN_CD_W-1:CHN_CD_W];

  // Power state and switch history
  reg [2:0] pst_q;
  reg armed_q;
  reg armed_exit_q;
  reg ref_due_q;
  reg ref_urgent_q;
  reg ref_pull_q;
  reg mr4_flight_q;

  // Other traffic never refreshes and never activates a blocked or open bank
  genvar ph;
  generate
    for (ph = 0; ph < 2; ph = ph + 1) begin : g_env
      wire valid = env_cd[ph*CHN_CD_W+CHN_CD_V];
      wire [CHN_CMD_W-1:0] cmd = env_cd[ph*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W];
      wire [CHN_BANK_W-1:0] bank = env_cd[ph*CHN_CD_W+CHN_CD_BANK+:CHN_BANK_W];
      always @(*) begin
        if (valid) begin
          assume (cmd != CHN_CMD_REFAB && cmd != CHN_CMD_REFPB && cmd != CHN_CMD_RFMPB);
          assume (bank < NB);
          if (cmd == CHN_CMD_ACT) begin
            assume (!ref_block_act[bank[BI_W-1:0]]);
            assume (!bank_open_q[bank[BI_W-1:0]]);
            // A bank opens only in the active state, and never from self-refresh entry to the
            // swap, because the active copy is empty and the shadow copy waits
            assume (pstate == CHN_PST_ACTIVE);
            assume (!sw_armed || (pst_q == CHN_PST_ACTIVE && !armed_exit_q));
          end
        end
        if (ph == 0 && grant) assume (!valid);
      end
    end
  endgenerate

  // Track which banks are open
  integer b;
  integer p;
  reg [NB-1:0] bank_open_d;
  always @(*) begin
    bank_open_d = bank_open_q;
    for (p = 0; p < 2; p = p + 1) begin
      if (iss_cd[p*CHN_CD_W+CHN_CD_V]) begin
        for (b = 0; b < NB; b = b + 1) begin
          if (iss_cd[p*CHN_CD_W+CHN_CD_BANK+:BI_W] == b) begin
            if (iss_cd[p*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_ACT) bank_open_d[b] = 1'b1;
            if (iss_cd[p*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_PRE) bank_open_d[b] = 1'b0;
          end
        end
        if (iss_cd[p*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_PREA) bank_open_d = {NB{1'b0}};
      end
    end
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bank_open_q <= {NB{1'b0}};
    else bank_open_q <= bank_open_d;
  end

  // Device power state: legal steps only, self-refresh entered with banks closed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_due_q <= 1'b0;
      ref_urgent_q <= 1'b0;
      ref_pull_q <= 1'b0;
      mr4_flight_q <= 1'b0;
      pst_q <= CHN_PST_ACTIVE;
      armed_q <= 1'b0;
      armed_exit_q <= 1'b0;
    end else begin
      ref_due_q <= ref_due;
      ref_urgent_q <= ref_urgent;
      ref_pull_q <= ref_busy & (debt <= 0) & ~ref_near & ~ref_urgent;
      mr4_flight_q <= mr4_flight;
      pst_q <= pstate;
      armed_q <= sw_armed;
      if (!sw_armed) armed_exit_q <= 1'b0;
      else if (pst_q != CHN_PST_ACTIVE && pstate == CHN_PST_ACTIVE) armed_exit_q <= 1'b1;
    end
  end

  // No MR4 data returns in power-down, because no PDE issues while an MR4 read is in flight
  always @(*) if (rst_n && pstate == CHN_PST_PD) assume (!(mrr_valid && mrr_tag == CHN_MRR_DST_REFRESH));

  wire self_state = (pstate == CHN_PST_SR) | (pstate == CHN_PST_SRPD) | (pstate == CHN_PST_DS);
  always @(*) begin
    if (!rst_n)
      assume (pstate == CHN_PST_ACTIVE);
      else begin
        case (pst_q)
          CHN_PST_ACTIVE: begin
            assume (pstate == CHN_PST_ACTIVE || pstate == CHN_PST_PD || pstate == CHN_PST_SR);
            if (pstate == CHN_PST_SR) assume (bank_open_q == {NB{1'b0}});
            // The sequencer enters self-refresh only at or below the limit less its room, from
            // the signed debt, because the threshold lies below zero where the limit is smaller
            if (pstate == CHN_PST_SR && sw_armed) assume (debt <= switch_thr);
            // The power manager enters power-down only with nothing due but a pull-in, never
            // with an MR4 read in flight, and self-refresh with no urgent refresh, because a
            // walk into self-refresh goes on past a pull-in
            if (pstate == CHN_PST_PD) assume ((!ref_due_q || ref_pull_q) && !mr4_flight_q && !sw_armed);
            if (pstate == CHN_PST_SR && !sw_armed) assume (!ref_urgent_q);
          end
          CHN_PST_PD: assume (pstate == CHN_PST_PD || pstate == CHN_PST_ACTIVE);
          CHN_PST_SR:
          assume (pstate == CHN_PST_SR || pstate == CHN_PST_ACTIVE || pstate == CHN_PST_SRPD ||
                pstate == CHN_PST_DS);
          CHN_PST_SRPD: assume (pstate == CHN_PST_SRPD || pstate == CHN_PST_SR);
          CHN_PST_DS: assume (pstate == CHN_PST_DS || pstate == CHN_PST_SR);
          default: assume (1'b0);
        endcase
        // The switch arms and swaps with the device active, and self-refresh once per switch
        if (sw_armed != armed_q) assume (pst_q == CHN_PST_ACTIVE);
        if (armed_exit_q) assume (pstate == CHN_PST_ACTIVE);
      end
  end

  // Fairness: grant within GRANT_MAX, wake from power-down within WAKE_MAX, swap within
  // SWAP_MAX of the self-refresh exit
  reg [7:0] wait_grant_q;
  reg [7:0] wait_wake_q;
  reg [7:0] wait_swap_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_grant_q <= 8'd0;
      wait_wake_q  <= 8'd0;
      wait_swap_q  <= 8'd0;
    end else begin
      wait_grant_q <= (ref_req_valid && !ref_req_ready) ? wait_grant_q + 8'd1 : 8'd0;
      wait_wake_q  <= (pstate == CHN_PST_PD && ref_due) ? wait_wake_q + 8'd1 : 8'd0;
      wait_swap_q  <= (armed_exit_q && sw_armed) ? wait_swap_q + 8'd1 : 8'd0;
    end
  end
  always @(*) begin
    assume (wait_grant_q < GRANT_MAX);
    assume (wait_wake_q < WAKE_MAX);
    assume (wait_swap_q < SWAP_MAX);
  end

  // Tick spacing. The debt proofs replace the interval counter by a free value and assume
  // these two bounds on the ticks (TICK_BOUND 1), which the tick proofs show on the real counter
  // (TICK_BOUND 2). The first counts cycles since the last tick. The second weighs each cycle by
  // the MR4 rate, in sixteenths of the shortest period, because a faster rate keeps the part of
  // the interval that has passed and a slower one stretches the rest.
  localparam integer PROGRESS_MIN = 16 * (PERIOD_MIN - 1);
  localparam integer PROGRESS_MAX = 16 * PERIOD_MIN;
  wire [2:0] code_now = dut.code_now;
  wire [2:0] rank = (code_now <= 3'd1) ? 3'd0 : (code_now >= 3'd5) ? 3'd4 : code_now - 3'd1;
  wire [4:0] weight = 5'd1 << rank;
  reg  [2:0] rank_q;
  reg  [7:0] since_tick_q;
  reg  [9:0] progress_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_q <= 3'd2;
      since_tick_q <= PERIOD_MIN;
      progress_q <= 10'd0;
    end else begin
      rank_q <= rank;
      if (dut.tick) since_tick_q <= 8'd1;
      else if (since_tick_q < PERIOD_MIN) since_tick_q <= since_tick_q + 8'd1;
      if (dut.tick) progress_q <= 10'd0;
      else if (progress_q < PROGRESS_MAX) progress_q <= progress_q + {5'd0, weight};
    end
  end

  generate
    if (TICK_BOUND == 2) begin : g_tick_lemma
      // Relate the counter to both bounds: its count weighed by the rate of this cycle and of
      // the one before, and its period to the rate of the cycle before. In the cycle in which a
      // faster code applies the count is still kept at the rate of the cycle before.
      wire [17:0] count = dut.tick_count_q;
      wire [17:0] period = dut.period_q;
      wire [17:0] period_then = {cfg_interval, 2'b00} >> rank_q;
      wire [ 2:0] count_rank = dut.rate_up_q ? rank_q : rank;
      wire [22:0] count_now = {5'd0, count} << count_rank;
      wire [22:0] count_then = {5'd0, count} << rank_q;
      always @(posedge clk) begin
        if (rst_n) begin
          a_tick_spacing : assert (!dut.tick || since_tick_q >= PERIOD_MIN);
          a_tick_progress : assert (!dut.tick || progress_q >= PROGRESS_MIN);
          a_count_since : assert (since_tick_q >= PERIOD_MIN || count < since_tick_q);
          a_count_now : assert (progress_q >= PROGRESS_MAX || count_now <= progress_q);
          a_count_then : assert (progress_q >= PROGRESS_MAX || count_then <= progress_q);
          a_period : assert (period == 18'd0 || period == period_then);
          a_tick_end : assert (dut.tick_end_q == (count >= period - 18'd1));
          a_rate_step :
          assert (!dut.rate_up_q || (rank > rank_q && dut.rate_step_q == rank - rank_q));
        end
      end
    end else if (TICK_BOUND == 1) begin : g_tick_bound
      always @(*) begin
        if (rst_n && dut.tick) begin
          assume (since_tick_q >= PERIOD_MIN);
          assume (progress_q >= PROGRESS_MIN);
        end
      end
    end
  endgenerate

  // Debt never passes its limit
  always @(posedge clk) begin
    if (rst_n && TICK_BOUND != 2) begin
      a_debt_limit : assert (debt <= $signed({3'b000, cfg_limit}));
      a_debt_status : assert (ref_debt <= cfg_limit);
    end
  end

  // Reach the limit, a switch across self-refresh at the threshold, and a late swap
  always @(posedge clk) begin
    if (rst_n) begin
      c_at_limit : cover (cfg_enable && debt == $signed({3'b000, cfg_limit}) && cfg_limit > 2);
      c_switch_exit :
      cover (armed_exit_q && cfg_limit > MARGIN + 1 && debt > switch_thr);
    end
  end

endmodule
