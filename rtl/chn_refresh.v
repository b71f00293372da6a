// Refresh manager

module chn_refresh #(
    parameter integer NUM_BANKS = 16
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
    iss_cd,
    tm_bank_open,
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
    ref_req_valid,
    ref_req_cd,
    ref_req_ready,
    ref_wait,
    ref_block_act,
    ref_block_col,
    ref_due,
    ref_clear,
    ref_debt,
    ref_level,
    ref_bank,
    ref_busy,
    ref_urgent,
    ref_near,
    ref_sr_block,
    mr4_wake,
    mr4_flight,
    mr4_alarm,
    ref_refab_issued,
    ref_refpb_issued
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
  input wire [2*CHN_CD_W-1:0] iss_cd;
  input wire [NUM_BANKS-1:0] tm_bank_open;
  input wire [2*NUM_BANKS-1:0] tm_pre_ok;
  input wire [2*NUM_BANKS-1:0] tm_refpb_ok;
  input wire [2*NUM_BANKS-1:0] tm_rfm_ok;
  // Only the PREA and REFAB readiness is used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2*CHN_NUM_CMDS-1:0] tm_cmd_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] tm_phase_mask;
  input wire tm_ref_ok;
  input wire mrr_valid;
  input wire [CHN_TAG_W-1:0] mrr_tag;
  // Only the refresh-rate field of MR4 is used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CHN_OP_W-1:0] mrr_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire upd_want;
  output wire ref_req_valid;
  output wire [CHN_CD_W-1:0] ref_req_cd;
  input wire ref_req_ready;
  output wire ref_wait;
  output wire [NUM_BANKS-1:0] ref_block_act;
  output reg [NUM_BANKS-1:0] ref_block_col;
  output wire ref_due;
  output wire ref_clear;
  output wire [CHN_CR_DEBT_W-1:0] ref_debt;
  output signed [CHN_REF_LEVEL_W-1:0] ref_level;
  output wire [CHN_BANK_W-1:0] ref_bank;
  output wire ref_busy;
  output wire ref_urgent;
  output wire ref_near;
  output wire ref_sr_block;
  output wire mr4_wake;
  output wire mr4_flight;
  output wire mr4_alarm;
  output wire ref_refab_issued;
  output wire ref_refpb_issued;

  localparam integer NB = NUM_BANKS;
  localparam integer BI_W = (NB > 1) ? $clog2(NB) : 1;
  localparam integer DEBT_W = CHN_REF_LEVEL_W;
  localparam integer PERIOD_W = CHN_CR_INTERVAL_W + 2;
  localparam integer RAA_SUM_W = CHN_CR_RAA_W + 2;
  localparam integer LAST = NB - 1;
  localparam [BI_W-1:0] LAST_BANK = LAST[BI_W-1:0];

  // Job kinds
  localparam [1:0] JOB_NONE = 2'd0;
  localparam [1:0] JOB_REF = 2'd1;
  localparam [1:0] JOB_RFM = 2'd2;
  localparam [1:0] JOB_MR4 = 2'd3;

  // MR4 refresh-rate codes
  localparam [2:0] MR4_NOMINAL = 3'b011;

  // Configuration fields
  wire cfg_enable = cfg_ref[CHN_CR_ENABLE];
  wire cfg_per_bank = cfg_ref[CHN_CR_PER_BANK];
  wire cfg_mr4_en = cfg_ref[CHN_CR_MR4_EN];
  wire cfg_rfm_en = cfg_ref[CHN_CR_RFM_EN];
  wire [CHN_CR_INTERVAL_W-1:0] cfg_interval = cfg_ref[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W];
  wire [CHN_CR_DEBT_W-1:0] cfg_limit = cfg_ref[CHN_CR_DEBT_LIMIT+:CHN_CR_DEBT_W];
  wire [CHN_CR_DEBT_W-1:0] cfg_credit = cfg_ref[CHN_CR_CREDIT+:CHN_CR_DEBT_W];
  wire [CHN_CR_MR4_INTERVAL_W-1:0] cfg_mr4_interval =
      cfg_ref[CHN_CR_MR4_INTERVAL+:CHN_CR_MR4_INTERVAL_W];
  wire [CHN_CR_RAA_W-1:0] cfg_raa_imt = cfg_ref[CHN_CR_RAA_IMT+:CHN_CR_RAA_W];
  wire [CHN_CR_RAA_W-1:0] cfg_raa_mmt = cfg_ref[CHN_CR_RAA_MMT+:CHN_CR_RAA_W];
  wire [CHN_CR_RAA_W-1:0] cfg_dec_ref = cfg_ref[CHN_CR_RAA_DEC_REF+:CHN_CR_RAA_W];
  wire [CHN_CR_RAA_W-1:0] cfg_dec_rfm = cfg_ref[CHN_CR_RAA_DEC_RFM+:CHN_CR_RAA_W];

  // Signed debt bounds
  wire signed [DEBT_W-1:0] limit_s = $signed({{(DEBT_W - CHN_CR_DEBT_W) {1'b0}}, cfg_limit});
  wire signed [DEBT_W-1:0] credit_s = -$signed({{(DEBT_W - CHN_CR_DEBT_W) {1'b0}}, cfg_credit});
  localparam signed [DEBT_W-1:0] DEBT_MAX = 7'sd63;
  localparam signed [DEBT_W-1:0] DEBT_MIN = -7'sd48;

  // Restart the count when the unit of the debt changes
  reg per_bank_q;
  reg [CHN_CR_INTERVAL_W-1:0] interval_q;
  wire cfg_change = (cfg_per_bank != per_bank_q) | (cfg_interval != interval_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      per_bank_q <= 1'b0;
      interval_q <= {CHN_CR_INTERVAL_W{1'b0}};
    end else begin
      per_bank_q <= cfg_per_bank;
      interval_q <= cfg_interval;
    end
  end

  // Device state views
  wire st_active = (pstate == CHN_PST_ACTIVE);
  wire st_pd = (pstate == CHN_PST_PD);
  wire st_self = (pstate == CHN_PST_SR) | (pstate == CHN_PST_SRPD) | (pstate == CHN_PST_DS);

  // Decode both issue phases
  wire [NB-1:0] act_hit;
  wire [NB-1:0] refpb_hit;
  wire [NB-1:0] rfm_hit;
  wire refab_seen;
  wire [1:0] refpb_count;

  genvar ph;
  genvar b;
  wire [NB-1:0] act_ph[0:1];
  wire [NB-1:0] refpb_ph[0:1];
  wire [NB-1:0] rfm_ph[0:1];
  wire [1:0] refab_ph;
  wire [1:0] refpb_any_ph;
  wire [1:0] sre_ph;
  generate
    for (ph = 0; ph < 2; ph = ph + 1) begin : g_phase
      wire valid = iss_cd[ph*CHN_CD_W+CHN_CD_V];
      wire [CHN_CMD_W-1:0] cmd = iss_cd[ph*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W];
      wire [CHN_BANK_W-1:0] bank = iss_cd[ph*CHN_CD_W+CHN_CD_BANK+:CHN_BANK_W];
      for (b = 0; b < NB; b = b + 1) begin : g_bank
        wire hit = valid & (bank[BI_W-1:0] == b[BI_W-1:0]);
        assign act_ph[ph][b]   = hit & (cmd == CHN_CMD_ACT);
        assign refpb_ph[ph][b] = hit & (cmd == CHN_CMD_REFPB);
        assign rfm_ph[ph][b]   = hit & (cmd == CHN_CMD_RFMPB);
      end
      assign refab_ph[ph] = valid & (cmd == CHN_CMD_REFAB);
      assign refpb_any_ph[ph] = valid & (cmd == CHN_CMD_REFPB);
      assign sre_ph[ph] = valid & (cmd == CHN_CMD_SRE);
    end
  endgenerate

  assign act_hit = act_ph[0] | act_ph[1];
  assign refpb_hit = refpb_ph[0] | refpb_ph[1];
  assign rfm_hit = rfm_ph[0] | rfm_ph[1];
  assign refab_seen = |refab_ph;
  assign refpb_count = {1'b0, refpb_any_ph[0]} + {1'b0, refpb_any_ph[1]};
  assign ref_refab_issued = refab_seen;
  assign ref_refpb_issued = |refpb_any_ph;

  // Scale the interval by the MR4 rate, nominal while MR4 reads are off
  reg [2:0] mr4_code_q;
  reg [PERIOD_W-1:0] period_q;
  wire [PERIOD_W-1:0] interval_ext = {2'b00, cfg_interval};
  reg [PERIOD_W-1:0] period_d;
  wire [2:0] code_now = cfg_mr4_en ? mr4_code_q : MR4_NOMINAL;

  always @(*) begin
    case (code_now)
      3'b000, 3'b001: period_d = interval_ext << 2;
      3'b010: period_d = interval_ext << 1;
      3'b011: period_d = interval_ext;
      3'b100: period_d = interval_ext >> 1;
      default: period_d = interval_ext >> 2;
    endcase
  end

  // Count the refresh interval. The count holds the whole cycles that have passed in it, less
  // one. An MR4 read that asks for a faster rate halves the cycles that have passed up to the end
  // of the cycle in which its code applies, once per doubling, so that the part of the interval
  // that has passed is kept. The old interval still ends in that cycle.
  reg [PERIOD_W-1:0] tick_count_q;
  wire tick_run = cfg_enable & init_done & (period_q != {PERIOD_W{1'b0}});
  wire rate_up;
  wire [2:0] rate_step;
  reg rate_up_q;
  reg [2:0] rate_step_q;
  wire [PERIOD_W-1:0] tick_count_inc = tick_count_q + 1'b1;
  // The interval compare is registered from the next count, because the tick reaches the power
  // manager's command in its issue cycle
  reg tick_end_q;
  reg [PERIOD_W-1:0] tick_count_d;
  wire tick_end_d;
  wire tick = tick_run & ~cfg_change & tick_end_q;

  always @(*) begin
    if (!tick_run || tick || cfg_change) begin
      tick_count_d = {PERIOD_W{1'b0}};
    end else if (rate_up_q) begin
      tick_count_d = tick_count_inc >> rate_step_q;
    end else begin
      tick_count_d = tick_count_inc;
    end
  end

  assign tick_end_d = (tick_count_d >= period_d - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q <= {PERIOD_W{1'b0}};
      tick_count_q <= {PERIOD_W{1'b0}};
      tick_end_q <= 1'b0;
      rate_up_q <= 1'b0;
      rate_step_q <= 3'd0;
    end else begin
      period_q <= period_d;
      tick_count_q <= tick_count_d;
      tick_end_q <= tick_end_d;
      rate_up_q <= rate_up;
      rate_step_q <= rate_step;
    end
  end

  // Freeze the debt from self-refresh entry until a refresh can issue after the exit. The device
  // refreshes itself in self-refresh, and a tick during tXSR would make refresh urgent while no
  // command can issue.
  reg  self_hold_q;
  wire freeze = st_self | self_hold_q;
  wire tick_add = tick & ~freeze;

  // Drop a tick in the cycle that SRE issues too, because the sequencer decided the entry on the
  // debt before it. The status outputs leave this term out, because they decide SRE.
  wire sre_issue = |sre_ph;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      self_hold_q <= 1'b0;
    end else if (st_self) begin
      self_hold_q <= 1'b1;
    end else if (tm_ref_ok) begin
      self_hold_q <= 1'b0;
    end
  end

  // Track the refresh debt
  reg signed  [DEBT_W-1:0] debt_q;
  reg signed  [DEBT_W-1:0] debt_d;
  reg signed  [DEBT_W-1:0] pay;
  wire signed [DEBT_W-1:0] nb_s = NB[DEBT_W-1:0];

  // A REFAB refreshes every bank, so with PER_BANK set it pays a whole round
  always @(*) begin
    pay = $signed({{(DEBT_W - 2) {1'b0}}, refpb_count});
    if (refab_seen) begin
      pay = pay + (cfg_per_bank ? nb_s : 7'sd1);
    end
    debt_d = debt_q - pay;
    // Nothing postponed is paid back by the freeze. Saturate, because a wrap to a large credit
    // would stop refresh.
    if (tick_add && !sre_issue && (debt_d < DEBT_MAX)) begin
      debt_d = debt_d + 7'sd1;
    end
    if (!cfg_enable || !init_done || cfg_change) begin
      debt_d = 7'sd0;
    end else if (debt_d < DEBT_MIN) begin
      debt_d = DEBT_MIN;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_q <= 7'sd0;
    end else begin
      debt_q <= debt_d;
    end
  end

  // Per-bank refresh falls back to REFAB, which pays a whole round, while the MR4 code asks for
  // a faster rate or once the debt has passed the urgent threshold. A faster rate makes the REFAB
  // urgent two intervals below the limit, so that it has three of the fastest intervals to issue.
  // Below the faster codes, with MR4 reads on, a REFPB turns urgent three below the limit. A read
  // can raise the rate to the fastest at any moment, and the REFAB that then replaces the REFPB,
  // which may wait out tRFCpb of a REFPB just issued, has only the intervals after the read.
  function [1:0] rate_shift;
    input [2:0] code;
    begin
      case (code)
        3'b100: rate_shift = 2'd1;
        3'b101, 3'b110, 3'b111: rate_shift = 2'd2;
        default: rate_shift = 2'd0;
      endcase
    end
  endfunction

  // Give the urgent threshold and the fallback for a debt and an MR4 code
  function [DEBT_W:0] urgency;
    input per_bank;
    input mr4_en;
    input signed [DEBT_W-1:0] limit;
    input signed [DEBT_W-1:0] debt;
    input [2:0] code;
    reg faster;
    reg signed [DEBT_W-1:0] threshold;
    begin
      faster = (rate_shift(code) != 2'd0);
      threshold = limit;
      if (per_bank && faster) begin
        threshold = limit - 7'sd2;
      end else if (per_bank && mr4_en) begin
        threshold = limit - 7'sd3;
      end
      urgency = {per_bank & (faster | (debt > threshold)), threshold};
    end
  endfunction

  wire [DEBT_W:0] urgency_q = urgency(cfg_per_bank, cfg_mr4_en, limit_s, debt_q, code_now);
  wire signed [DEBT_W-1:0] urgent_s = $signed(urgency_q[DEBT_W-1:0]);
  wire fallback = urgency_q[DEBT_W];
  wire mandatory = cfg_enable & init_done & (debt_q >= urgent_s);
  wire debt_pos = debt_q > 7'sd0;
  wire near_limit = debt_q >= urgent_s - 7'sd1;

  // Refresh is near from 2^s ticks before it turns urgent, s being the MR4 rate shift, so a
  // nominal interval ahead at every rate. Near refresh wakes power-down and holds off update
  // windows, which then end before it turns urgent.
  wire [2:0] lead = 3'd1 << rate_shift(code_now);
  wire signed [DEBT_W-1:0] lead_s = $signed({{(DEBT_W - 3) {1'b0}}, lead});
  wire wake_debt = debt_pos & (debt_q >= urgent_s - lead_s);

  // A REFAB with PER_BANK set that is not urgent waits, with its banks closed, until it pulls in
  // no more than CREDIT. It never waits past DEBT_LIMIT, which matters only where DEBT_LIMIT +
  // CREDIT is below a round. An urgent one issues at once, because its threshold can lie below
  // that debt.
  wire signed [DEBT_W-1:0] round_floor = nb_s + credit_s;
  wire signed [DEBT_W-1:0] refab_floor = (round_floor < limit_s) ? round_floor : limit_s;
  wire refab_low = debt_q < refab_floor;

  // A tick that makes refresh urgent is due in its own cycle, so that no self-refresh entry can
  // start in the cycle the refresh turns urgent
  wire tick_due = cfg_enable & tick_add & near_limit;

  // Read MR4 periodically
  reg [CHN_CR_MR4_INTERVAL_W-1:0] mr4_count_q;
  reg mr4_due_q;
  reg mr4_flight_q;
  // Count the MR4 reads in flight. With a short MR4_INTERVAL at a long read latency the next
  // MRR can issue before the data of the last one has returned.
  localparam integer MR4_PEND_W = 4;
  reg [MR4_PEND_W-1:0] mr4_pend_q;
  localparam [CHN_CR_MR4_INTERVAL_W:0] MR4_LEAD = 2;
  wire mr4_run = cfg_mr4_en & init_done & (cfg_mr4_interval != {CHN_CR_MR4_INTERVAL_W{1'b0}});
  // Set the read due one cycle early, so that its request comes MR4_INTERVAL after the last MRR
  wire mr4_expire = mr4_run & ~mr4_due_q &
      (({1'b0, mr4_count_q} + MR4_LEAD) >= {1'b0, cfg_mr4_interval});
  wire mr4_data_in = mrr_valid & (mrr_tag == CHN_MRR_DST_REFRESH);

  // Rank the MR4 codes by refresh rate
  function [2:0] rate_rank;
    input [2:0] code;
    begin
      case (code)
        3'b000, 3'b001: rate_rank = 3'd0;
        3'b010: rate_rank = 3'd1;
        3'b011: rate_rank = 3'd2;
        3'b100: rate_rank = 3'd3;
        default: rate_rank = 3'd4;
      endcase
    end
  endfunction

  assign rate_up   = cfg_mr4_en & mr4_data_in & (rate_rank(mrr_data[2:0]) > rate_rank(mr4_code_q));
  assign rate_step = rate_rank(mrr_data[2:0]) - rate_rank(mr4_code_q);

  // RAA counters, updated from a registered copy of the issued commands
  reg [CHN_CR_RAA_W-1:0] raa_q[0:NB-1];
  reg [NB-1:0] rfm_need_q;
  reg [NB-1:0] raa_block_q;
  wire [NB-1:0] raa_block;
  reg [NB-1:0] raa_edge_q;
  reg [NB-1:0] act_q;
  reg [NB-1:0] refpb_q;
  reg [NB-1:0] rfm_q;
  reg refab_q;

  // An RFMPB in flight has relieved its bank already
  wire [NB-1:0] rfm_live = rfm_need_q & ~rfm_q;

  // From the start of a switch to the swap, send RFM only to a bank with requests left in the
  // active copy. The bank is closed for its RFMPB, so those requests need an ACT that waits for
  // tRFMpb, and the RFMPB is over before the last data. An RFMPB to a bank with nothing left could
  // otherwise still run at the last data and hold SRE inside the blackout.
  wire [NB-1:0] rfm_bank_ok = ~{NB{sw_own_power}} | active_banks;
  wire [NB-1:0] rfm_cand = rfm_live & rfm_bank_ok;

  // Job state
  reg [1:0] job_q;
  reg [BI_W-1:0] job_bank_q;
  reg job_all_q;
  reg [BI_W-1:0] rr_bank_q;
  reg armed_self_q;

  wire job_issue = ref_req_valid & ref_req_ready;

  // A job's command reaches the issue register a cycle after its handshake, and the debt, bank
  // pointer and bank state follow it from there, so no new job starts in that cycle
  reg job_issue_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_issue_q <= 1'b0;
    end else begin
      job_issue_q <= job_issue;
    end
  end

  // Advance the per-bank pointer past the bank just refreshed
  wire [BI_W-1:0] rr_bank_d = ~refpb_hit[rr_bank_q] ? rr_bank_q :
      (rr_bank_q == LAST_BANK) ? {BI_W{1'b0}} : rr_bank_q + 1'b1;
  wire job_done;

  // Pick the lowest bank that needs RFM
  reg [BI_W-1:0] rfm_pick;
  integer k;
  always @(*) begin
    rfm_pick = {BI_W{1'b0}};
    for (k = NB - 1; k >= 0; k = k - 1) begin
      if (rfm_cand[k]) begin
        rfm_pick = k[BI_W-1:0];
      end
    end
  end

  // Choose the next job
  wire can_start = init_done & st_active & ~armed_self_q;
  // No ACT issues from the end of a drain to the swap, so an RFM waits for the swap there rather
  // than hold SRE for tRFMpb inside the blackout
  wire want_rfm = cfg_rfm_en & (|rfm_cand) & ~(sw_armed & active_empty);
  wire want_mr4 = cfg_mr4_en & mr4_due_q;
  // During a drain, refresh is pulled in only while the active copy still holds requests. While
  // a switch prepares, the sequencer pays the debt and this manager pulls nothing in, because
  // the sequencer's REFAB waits for its timing and a REFPB after every tick would keep it waiting.
  wire drain_busy = sw_armed & ~active_empty;
  wire want_armed = cfg_enable & drain_busy & debt_pos;
  wire want_pull = cfg_enable & init_done & ~sw_armed & ~sw_own_power & q_empty &
      (debt_q > credit_s);
  // Pay one refresh ahead of an update window that waits for a debt within a tick of urgent
  wire want_upd = cfg_enable & init_done & ~sw_armed & upd_want & wake_debt;
  wire job_cancel;

  // A due MR4 read takes the place of a refresh that is not urgent and of an RFM, whose spacing
  // to the previous refresh would otherwise hold the read past its bound
  wire mr4_preempt = want_mr4 & ~mandatory & ~job_issue & ((job_q == JOB_REF) | (job_q == JOB_RFM));

  // During a drain, refresh owed goes ahead of an RFM whose bank is below MMT. With a low IMT an
  // RFM is wanted after nearly every ACT, and the debt would otherwise be left to the self-refresh
  // entry of the switch, inside the blackout. An RFM to a bank at MMT keeps its place, because an
  // ACT waits for it.
  wire rfm_urgent = |(rfm_cand & raa_block);
  wire rfm_first = want_rfm & (~want_armed | rfm_urgent);
  wire drain_preempt = want_armed & ~mandatory & ~job_issue & ~job_issue_q & (job_q == JOB_RFM) &
      ~raa_block[job_bank_q];

  reg [1:0] job_d;
  reg [BI_W-1:0] job_bank_d;
  reg job_all_d;

  always @(*) begin
    job_d = job_q;
    job_bank_d = job_bank_q;
    job_all_d = job_all_q;
    if (!can_start || job_done || job_cancel) begin
      job_d = JOB_NONE;
    end else if ((job_q == JOB_NONE) && !job_issue_q) begin
      if (mandatory) begin
        job_d = JOB_REF;
        job_bank_d = rr_bank_q;
        job_all_d = ~cfg_per_bank | fallback;
      end else if (want_mr4) begin
        job_d = JOB_MR4;
      end else if (rfm_first) begin
        job_d = JOB_RFM;
        job_bank_d = rfm_pick;
        job_all_d = 1'b0;
      end else if (want_armed || want_pull || want_upd) begin
        job_d = JOB_REF;
        job_bank_d = rr_bank_q;
        job_all_d = ~cfg_per_bank;
      end
    end else if ((job_q == JOB_REF) && mandatory && fallback) begin
      // Turn a per-bank job that becomes urgent under the fallback into a REFAB, and never back,
      // so that a change of the MR4 code cannot keep restarting it
      job_all_d = 1'b1;
    end else if (mr4_preempt) begin
      job_d = JOB_MR4;
    end else if (drain_preempt) begin
      job_d = JOB_REF;
      job_bank_d = rr_bank_q;
      job_all_d = ~cfg_per_bank;
    end
  end

  // Form the request
  wire job_bank_open = tm_bank_open[job_bank_q];
  wire any_open = |tm_bank_open;
  reg [CHN_CMD_W-1:0] req_cmd;
  reg [CHN_CD_W-1:0] req_cd;

  always @(*) begin
    case (job_q)
      JOB_REF:
      if (job_all_q) begin
        req_cmd = any_open ? CHN_CMD_PREA : CHN_CMD_REFAB;
      end else begin
        req_cmd = job_bank_open ? CHN_CMD_PRE : CHN_CMD_REFPB;
      end
      JOB_RFM: req_cmd = job_bank_open ? CHN_CMD_PRE : CHN_CMD_RFMPB;
      JOB_MR4: req_cmd = CHN_CMD_MRR;
      default: req_cmd = CHN_CMD_NOP;
    endcase
    req_cd = {CHN_CD_W{1'b0}};
    req_cd[CHN_CD_V] = 1'b1;
    req_cd[CHN_CD_CMD+:CHN_CMD_W] = req_cmd;
    req_cd[CHN_CD_BANK+:CHN_BANK_W] = {{(CHN_BANK_W - BI_W) {1'b0}}, job_bank_q};
    if (job_q == JOB_MR4) begin
      req_cd[CHN_CD_BANK+:CHN_BANK_W] = {CHN_BANK_W{1'b0}};
      req_cd[CHN_CD_BL16] = 1'b1;
      req_cd[CHN_CD_MA+:CHN_MA_W] = CHN_MR_REFRESH;
      req_cd[CHN_CD_TAG+:CHN_TAG_W] = CHN_MRR_DST_REFRESH;
    end
  end

  assign job_done = job_issue & (req_cmd != CHN_CMD_PRE) & (req_cmd != CHN_CMD_PREA);

  // Count an MR4 read from its MRR to its data
  wire mr4_sent = job_done & (job_q == JOB_MR4);
  reg [MR4_PEND_W-1:0] mr4_pend_d;
  always @(*) begin
    mr4_pend_d = mr4_pend_q;
    if (mr4_sent && !mr4_data_in) begin
      mr4_pend_d = mr4_pend_q + 1'b1;
    end else if (!mr4_sent && mr4_data_in && (mr4_pend_q != {MR4_PEND_W{1'b0}})) begin
      mr4_pend_d = mr4_pend_q - 1'b1;
    end
  end

  // Drop a refresh job that is not urgent once no more can be paid, once the debt is paid while
  // a switch prepares or, while armed, once the active copy has emptied, an RFM job once its
  // bank was relieved, once the bank has no request left during a switch or, while armed, once
  // the active copy has emptied, and any other job when refresh turns mandatory so that the debt
  // cannot pass its limit
  wire drain_stop = ((job_q == JOB_RFM) | ((job_q == JOB_REF) & ~mandatory)) & sw_armed &
      active_empty;
  // A job taken before the sequencer paid the debt off would go below zero. An urgent job stays,
  // because its threshold can be zero.
  wire prep_stop = (job_q == JOB_REF) & sw_own_power & ~sw_armed & ~debt_pos & ~mandatory;
  // Drop a refresh job in the cycle in which ENABLE clears or the unit of the debt changes, so
  // that no command of it is picked after the write
  wire ref_off = (job_q == JOB_REF) & (~cfg_enable | cfg_change);
  wire credit_stop = (job_q == JOB_REF) & ~mandatory & (debt_q <= credit_s);
  // A change of the refresh unit also drops an RFM job and keeps a new job from starting on the
  // old debt. A waiting MR4 read stays, because it does not depend on the refresh settings and a
  // restart would lose its wait for the column hold.
  wire unit_stop = cfg_change & (job_q != JOB_MR4);
  assign job_cancel = unit_stop | ref_off | credit_stop |
      drain_stop | prep_stop | ((job_q == JOB_RFM) & ~rfm_cand[job_bank_q]) |
      ((job_q != JOB_REF) & (job_q != JOB_NONE) & mandatory);

  wire refab_wait = (job_q == JOB_REF) & job_all_q & cfg_per_bank & ~any_open & refab_low &
      ~mandatory;

  // Present no RFMPB in the cycle in which a refresh has already relieved its bank or, during a
  // switch, the bank's last request has left
  wire rfm_stale = (job_q == JOB_RFM) & ~rfm_cand[job_bank_q];

  assign ref_req_valid = (job_q != JOB_NONE) & can_start & ~drain_stop & ~prep_stop & ~refab_wait &
      ~rfm_stale & ~ref_off;
  assign ref_req_cd = req_cd;

  // Find whether the timing engine allows the request on a phase of this cycle, by the lookup
  // of the global pick without its spill slot. Each command is looked up from the job registers
  // beside the open-bank select, which keeps the path to the scheduler's clock gate short.
  wire [NB-1:0] pre_ok0 = tm_pre_ok[0+:NB];
  wire [NB-1:0] pre_ok1 = tm_pre_ok[NB+:NB];
  wire [NB-1:0] refpb_ok0 = tm_refpb_ok[0+:NB];
  wire [NB-1:0] refpb_ok1 = tm_refpb_ok[NB+:NB];
  wire [NB-1:0] rfm_ok0 = tm_rfm_ok[0+:NB];
  wire [NB-1:0] rfm_ok1 = tm_rfm_ok[NB+:NB];
  wire [CHN_NUM_CMDS-1:0] cmd_ok0 = tm_cmd_ok[0+:CHN_NUM_CMDS];
  wire [CHN_NUM_CMDS-1:0] cmd_ok1 = tm_cmd_ok[CHN_NUM_CMDS+:CHN_NUM_CMDS];
  wire [1:0] bank_pre_ok = {pre_ok1[job_bank_q], pre_ok0[job_bank_q]};
  wire [1:0] bank_refpb_ok = {refpb_ok1[job_bank_q], refpb_ok0[job_bank_q]};
  wire [1:0] bank_rfm_ok = {rfm_ok1[job_bank_q], rfm_ok0[job_bank_q]};
  wire [1:0] prea_ok = {cmd_ok1[CHN_CMD_PREA], cmd_ok0[CHN_CMD_PREA]};
  wire [1:0] refab_ok = {cmd_ok1[CHN_CMD_REFAB], cmd_ok0[CHN_CMD_REFAB]};
  reg [1:0] req_ok;

  always @(*) begin
    if (job_q == JOB_RFM) begin
      req_ok = job_bank_open ? bank_pre_ok : bank_rfm_ok;
    end else if (job_all_q) begin
      req_ok = any_open ? prea_ok : refab_ok;
    end else begin
      req_ok = job_bank_open ? bank_pre_ok : bank_refpb_ok;
    end
  end

  // Let the scheduler's clock stop while a refresh or RFM command waits for its timing. An MR4
  // read never waits here, because the pick's column hold for it counts on that clock.
  wire req_timed = (job_q == JOB_REF) | (job_q == JOB_RFM);
  assign ref_wait = ref_req_valid & req_timed & ~(|(req_ok & tm_phase_mask));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= JOB_NONE;
      job_bank_q <= {BI_W{1'b0}};
      job_all_q <= 1'b0;
      rr_bank_q <= {BI_W{1'b0}};
      armed_self_q <= 1'b0;
      mr4_code_q <= MR4_NOMINAL;
      mr4_count_q <= {CHN_CR_MR4_INTERVAL_W{1'b0}};
      mr4_due_q <= 1'b0;
      mr4_flight_q <= 1'b0;
      mr4_pend_q <= {MR4_PEND_W{1'b0}};
    end else begin
      job_q <= job_d;
      job_bank_q <= job_bank_d;
      job_all_q <= job_all_d;

      rr_bank_q <= rr_bank_d;

      // Stay off the bus from self-refresh entry to the swap
      if (!sw_armed) begin
        armed_self_q <= 1'b0;
      end else if (st_self) begin
        armed_self_q <= 1'b1;
      end

      // Run the MR4 timer
      if (!mr4_run) begin
        mr4_count_q <= {CHN_CR_MR4_INTERVAL_W{1'b0}};
        mr4_due_q   <= 1'b0;
      end else if (mr4_expire) begin
        mr4_count_q <= {CHN_CR_MR4_INTERVAL_W{1'b0}};
        mr4_due_q   <= 1'b1;
      end else if (!mr4_due_q) begin
        mr4_count_q <= mr4_count_q + 1'b1;
      end
      if (job_done && job_q == JOB_MR4) begin
        mr4_due_q <= 1'b0;
      end
      if (mr4_data_in) begin
        mr4_code_q <= mrr_data[2:0];
      end

      // Hold the flight flag from the MRR to the cycle the code of the last read applies
      if (!init_done) begin
        mr4_pend_q   <= {MR4_PEND_W{1'b0}};
        mr4_flight_q <= 1'b0;
      end else begin
        mr4_pend_q   <= mr4_pend_d;
        mr4_flight_q <= (mr4_pend_d != {MR4_PEND_W{1'b0}});
      end
    end
  end

  // Register the issued commands for the RAA counters, which keeps the pick off their paths
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q   <= {NB{1'b0}};
      refpb_q <= {NB{1'b0}};
      rfm_q   <= {NB{1'b0}};
      refab_q <= 1'b0;
    end else begin
      act_q   <= act_hit;
      refpb_q <= refpb_hit;
      rfm_q   <= rfm_hit;
      refab_q <= refab_seen;
    end
  end

  // Update the RAA counters
  wire raa_imt_on = cfg_rfm_en & (cfg_raa_imt != {CHN_CR_RAA_W{1'b0}});
  wire raa_mmt_on = cfg_rfm_en & (cfg_raa_mmt != {CHN_CR_RAA_W{1'b0}});
  wire [CHN_CR_RAA_W-1:0] raa_mmt_less = cfg_raa_mmt - 1'b1;

  generate
    for (b = 0; b < NB; b = b + 1) begin : g_raa
      wire [RAA_SUM_W-1:0] dec_sum =
          ((refab_q | refpb_q[b]) ? {2'b00, cfg_dec_ref} : {RAA_SUM_W{1'b0}}) +
          (rfm_q[b] ? {2'b00, cfg_dec_rfm} : {RAA_SUM_W{1'b0}});
      wire [RAA_SUM_W-1:0] inc_sum = {2'b00, raa_q[b]} + {{(RAA_SUM_W - 1) {1'b0}}, act_q[b]};
      wire [RAA_SUM_W-1:0] raa_sub = (inc_sum > dec_sum) ? inc_sum - dec_sum : {RAA_SUM_W{1'b0}};
      wire raa_sat = |raa_sub[RAA_SUM_W-1:CHN_CR_RAA_W];
      wire [CHN_CR_RAA_W-1:0] raa_d = raa_sat ? {CHN_CR_RAA_W{1'b1}} : raa_sub[CHN_CR_RAA_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          raa_q[b] <= {CHN_CR_RAA_W{1'b0}};
          rfm_need_q[b] <= 1'b0;
          raa_block_q[b] <= 1'b0;
          raa_edge_q[b] <= 1'b0;
        end else begin
          raa_q[b] <= init_done ? raa_d : {CHN_CR_RAA_W{1'b0}};
          rfm_need_q[b] <= raa_imt_on & (raa_d >= cfg_raa_imt);
          raa_block_q[b] <= raa_mmt_on & (raa_d >= cfg_raa_mmt);
          raa_edge_q[b] <= raa_mmt_on & (raa_d >= raa_mmt_less);
        end
      end
    end
  endgenerate

  // Count the ACT of the previous cycle, which the counter has not taken yet
  assign raa_block = raa_block_q | (act_q & raa_edge_q);

  // Block ACTs to banks being refreshed or at the RAA maximum
  // An RFM bank is held closed only once precharged, so its ACTs go on up to the RAA maximum.
  reg [NB-1:0] job_banks;
  integer j;
  always @(*) begin
    job_banks = {NB{1'b0}};
    if (job_q == JOB_REF) begin
      for (j = 0; j < NB; j = j + 1) begin
        job_banks[j] = job_all_q | (job_bank_q == j[BI_W-1:0]);
      end
    end else if (job_q == JOB_RFM) begin
      for (j = 0; j < NB; j = j + 1) begin
        job_banks[j] = (job_bank_q == j[BI_W-1:0]) & ~tm_bank_open[j];
      end
    end
  end

  reg [NB-1:0] mand_banks;
  integer m;
  always @(*) begin
    mand_banks = {NB{1'b0}};
    if (mandatory) begin
      for (m = 0; m < NB; m = m + 1) begin
        mand_banks[m] = ~cfg_per_bank | fallback | (rr_bank_q == m[BI_W-1:0]);
      end
    end
  end

  // The column block covers the ACT block's banks a cycle early, in the cycle of the tick
  assign ref_block_act = job_banks | mand_banks | raa_block | ref_block_col;

  // Stop column commands to the banks of an urgent refresh, so that its PRE or PREA is not
  // pushed out by page hits. Registered from the next debt and MR4 code, so it matches
  // mand_banks.
  wire [2:0] code_d = ~cfg_mr4_en ? MR4_NOMINAL : mr4_data_in ? mrr_data[2:0] : mr4_code_q;
  wire [DEBT_W:0] urgency_d = urgency(cfg_per_bank, cfg_mr4_en, limit_s, debt_d, code_d);
  wire signed [DEBT_W-1:0] urgent_d_s = $signed(urgency_d[DEBT_W-1:0]);
  wire mandatory_d = cfg_enable & init_done & (debt_d >= urgent_d_s);
  wire fallback_d = urgency_d[DEBT_W];

  // Block the banks of a refresh that the tick of the next cycle makes urgent as well. A command
  // picked in the tick cycle issues in the cycle after it, so a block taken from the debt after
  // the tick comes a cycle late. The compares against the threshold less one run beside the
  // others to keep the debt path short. A pay or a tick that is suppressed only blocks a cycle
  // longer.
  wire signed [DEBT_W-1:0] urgent_less_d = urgent_d_s - 7'sd1;
  wire tick_mandatory_d = cfg_enable & init_done & tick_end_d & (debt_d >= urgent_less_d);
  wire tick_fallback_d = cfg_per_bank & tick_end_d & (debt_d >= urgent_d_s);
  wire block_next = mandatory_d | tick_mandatory_d;
  wire block_all_next = ~cfg_per_bank | fallback_d | tick_fallback_d;
  integer n;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_block_col <= {NB{1'b0}};
    end else begin
      for (n = 0; n < NB; n = n + 1) begin
        ref_block_col[n] <= block_next & (block_all_next | (rr_bank_d == n[BI_W-1:0]));
      end
    end
  end

  // Status
  wire need_wake = mandatory | tick_due | (cfg_enable & wake_debt) | want_mr4 | want_rfm;
  // A job left over from the cycle of a power-down entry is dropped and wakes nothing
  assign ref_due = init_done & ((st_active & (job_q != JOB_NONE)) | ((st_active | st_pd) & need_wake));
  assign ref_clear = ~mandatory;
  // Urgent refresh stops a walk into self-refresh, which a refresh pulled in does not
  assign ref_urgent = init_done & (st_active | st_pd) & (mandatory | tick_due);
  // Refuse a new update window while refresh is near or urgent
  assign ref_near = init_done & cfg_enable & (st_active | st_pd) & (wake_debt | mandatory);
  // Refuse self-refresh entry while anything is owed, also by a tick in the same cycle, so that
  // the debt at the exit is at most zero
  assign ref_sr_block = init_done & cfg_enable & (debt_pos | (tick_add & ~debt_q[DEBT_W-1]));
  // A due MR4 read wakes the device from every parked state, which cannot absorb it
  assign mr4_wake = init_done & want_mr4;
  // An MR4 read is in flight until its code applies, so no power-down or update window can span
  // a change of the refresh rate
  assign mr4_flight = mr4_flight_q;
  assign ref_debt = ~debt_pos ? {CHN_CR_DEBT_W{1'b0}} :
      (debt_q > 7'sd15) ? {CHN_CR_DEBT_W{1'b1}} : debt_q[CHN_CR_DEBT_W-1:0];
  assign ref_level = debt_q;
  assign ref_bank = {{(CHN_BANK_W - BI_W) {1'b0}}, rr_bank_q};
  // A waiting RFM does not hold back the sequencer's pull-in, which goes first at the slot
  assign ref_busy = ref_req_valid & (job_q != JOB_RFM);
  assign mr4_alarm = cfg_mr4_en & ((mr4_code_q == 3'b000) | (mr4_code_q == 3'b111));

endmodule
