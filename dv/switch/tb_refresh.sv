// Refresh manager unit testbench

`timescale 1ns / 1ps

module tb_refresh;

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NB = 16;
  localparam integer INTERVAL = 200;
  localparam integer LIMIT = 6;
  localparam integer CREDIT = 3;
  localparam integer MR4_INTERVAL = 3000;
  localparam integer RAA_IMT = 8;
  localparam integer RAA_MMT = 12;
  localparam integer DEC_REF = 2;
  localparam integer DEC_RFM = 6;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.25 clk = ~clk;

  reg [CHN_CR_W-1:0] cfg_ref = '0;
  reg init_done = 1'b0;
  reg sw_armed = 1'b0;
  reg sw_prep = 1'b0;
  reg [CHN_PST_W-1:0] pstate = CHN_PST_RESET;
  reg q_empty = 1'b1;
  reg active_empty = 1'b1;
  wire [NB-1:0] active_banks = {NB{~active_empty}};
  reg [2*CHN_CD_W-1:0] iss_cd;
  reg [NB-1:0] tm_bank_open = '0;
  reg tm_ref_ok = 1'b1;
  reg mrr_valid = 1'b0;
  reg [CHN_TAG_W-1:0] mrr_tag = '0;
  reg [CHN_OP_W-1:0] mrr_data = '0;
  wire ref_req_valid;
  wire [CHN_CD_W-1:0] ref_req_cd;
  wire ref_req_ready;
  wire ref_wait;
  wire [2*NB-1:0] tm_pre_ok;
  wire [2*NB-1:0] tm_refpb_ok;
  wire [2*NB-1:0] tm_rfm_ok;
  wire [2*CHN_NUM_CMDS-1:0] tm_cmd_ok;
  reg [1:0] tm_phase_mask = 2'b11;
  wire [NB-1:0] ref_block_act;
  wire [NB-1:0] ref_block_col;
  wire ref_due;
  wire ref_clear;
  wire [CHN_CR_DEBT_W-1:0] ref_debt;
  wire signed [CHN_REF_LEVEL_W-1:0] ref_level;
  wire ref_urgent;
  wire ref_near;
  wire ref_sr_block;
  reg upd_want = 1'b0;
  wire mr4_wake;
  wire mr4_flight;
  wire mr4_alarm;
  wire ref_refab_issued;
  wire ref_refpb_issued;

  chn_refresh #(
      .NUM_BANKS(NB)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ref(cfg_ref),
      .init_done(init_done),
      .sw_armed(sw_armed),
      .sw_own_power(sw_armed | sw_prep),
      .pstate(pstate),
      .q_empty(q_empty),
      .active_empty(active_empty),
      .active_banks(active_banks),
      .iss_cd(iss_cd),
      .tm_bank_open(tm_bank_open),
      .tm_pre_ok(tm_pre_ok),
      .tm_refpb_ok(tm_refpb_ok),
      .tm_rfm_ok(tm_rfm_ok),
      .tm_cmd_ok(tm_cmd_ok),
      .tm_phase_mask(tm_phase_mask),
      .tm_ref_ok(tm_ref_ok),
      .mrr_valid(mrr_valid),
      .mrr_tag(mrr_tag),
      .mrr_data(mrr_data),
      .upd_want(upd_want),
      .ref_req_valid(ref_req_valid),
      .ref_req_cd(ref_req_cd),
      .ref_req_ready(ref_req_ready),
      .ref_wait(ref_wait),
      .ref_block_act(ref_block_act),
      .ref_block_col(ref_block_col),
      .ref_due(ref_due),
      .ref_clear(ref_clear),
      .ref_debt(ref_debt),
      .ref_level(ref_level),
      .ref_bank(),
      .ref_busy(),
      .ref_urgent(ref_urgent),
      .ref_near(ref_near),
      .ref_sr_block(ref_sr_block),
      .mr4_wake(mr4_wake),
      .mr4_flight(mr4_flight),
      .mr4_alarm(mr4_alarm),
      .ref_refab_issued(ref_refab_issued),
      .ref_refpb_issued(ref_refpb_issued)
  );

  integer errors = 0;
  integer cyc = 0;

  task automatic fail(input string msg);
    errors = errors + 1;
    $display("ERROR @%0d: %s", cyc, msg);
  endtask

  wire [CHN_CMD_W-1:0] req_cmd = ref_req_cd[CHN_CD_CMD+:CHN_CMD_W];
  wire [CHN_BANK_W-1:0] req_bank = ref_req_cd[CHN_CD_BANK+:CHN_BANK_W];

  // Stage-2 stand-in: accepts maintenance requests at random unless stalled
  reg accept_rand = 1'b0;
  integer stall = 0;
  integer stall_refpb = 0;
  integer stall_refab = 0;
  // Cycles that a REFAB waits after a REFPB, as for tRFCpb
  integer refab_gap = 0;
  integer refab_gap_left = 0;
  always @(posedge clk) begin
    if (ref_req_valid && ref_req_ready && ref_req_cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_REFPB)
      refab_gap_left <= refab_gap;
    else if (refab_gap_left > 0) refab_gap_left <= refab_gap_left - 1;
  end
  assign ref_req_ready = ref_req_valid & accept_rand &
      !(stall && (req_cmd == CHN_CMD_RFMPB || req_cmd == CHN_CMD_PRE)) &
      !(stall_refpb && req_cmd == CHN_CMD_REFPB) &
      !((stall_refab || refab_gap_left > 0) && req_cmd == CHN_CMD_REFAB);

  // Timing readiness of the stand-in, every bank alike, on the phases of a random mask. A phase
  // outside the mask carries random readiness, which the refresh manager must ignore.
  wire pre_ready = (stall == 0);
  wire refpb_ready = (stall_refpb == 0);
  wire refab_ready = !(stall_refab || refab_gap_left > 0);
  reg [1:0] phase_junk = 2'b00;
  function automatic [1:0] on_phases(input bit ready);
    return (tm_phase_mask & {2{ready}}) | (~tm_phase_mask & phase_junk);
  endfunction
  wire [1:0] pre_phases = on_phases(pre_ready);
  wire [1:0] refpb_phases = on_phases(refpb_ready);
  wire [1:0] refab_phases = on_phases(refab_ready);
  assign tm_pre_ok   = {{NB{pre_phases[1]}}, {NB{pre_phases[0]}}};
  assign tm_rfm_ok   = tm_pre_ok;
  assign tm_refpb_ok = {{NB{refpb_phases[1]}}, {NB{refpb_phases[0]}}};
  genvar k;
  generate
    for (k = 0; k < 2 * CHN_NUM_CMDS; k = k + 1) begin : g_cmd_ok
      if (k % CHN_NUM_CMDS == CHN_CMD_REFAB) begin : g_refab
        assign tm_cmd_ok[k] = refab_phases[k/CHN_NUM_CMDS];
      end else begin : g_other
        assign tm_cmd_ok[k] = 1'b1;
      end
    end
  endgenerate

  always @(posedge clk) begin
    case ($urandom % 3)
      0: tm_phase_mask <= 2'b01;
      1: tm_phase_mask <= 2'b10;
      default: tm_phase_mask <= 2'b11;
    endcase
    phase_junk <= 2'($urandom);
  end

  // A request waits exactly when it is a timed command that the stand-in's readiness refuses
  function automatic bit spec_wait();
    if (!ref_req_valid) return 1'b0;
    case (req_cmd)
      CHN_CMD_PRE, CHN_CMD_RFMPB: return !pre_ready;
      CHN_CMD_REFPB: return !refpb_ready;
      CHN_CMD_REFAB: return !refab_ready;
      default: return 1'b0;
    endcase
  endfunction

  integer wait_cycles_seen = 0;
  always @(negedge clk) begin
    if (rst_n && ref_wait !== spec_wait())
      fail($sformatf("ref_wait %b for command %0d, expected %b", ref_wait, req_cmd, spec_wait()));
    if (rst_n && ref_wait) wait_cycles_seen++;
  end

  // Traffic stand-in
  integer traffic = 0;
  integer hammer_bank = -1;
  integer mr4_code = 3;
  integer mr4_reply = -1;
  // Reply times of the MR4 reads in flight, and the cycles from an MRR to its data
  integer reply_at[$];
  integer mr4_delay = 6;
  // MR4 reads issued and not yet answered, the cycles the flight flag was wrong, and the cycles
  // with more than one read in flight
  integer mr4_out = 0;
  integer flight_bad = 0;
  integer flight_overlap = 0;
  integer mr4_reads = 0;
  integer last_mr4 = 0;
  integer mr4_gap_bad = 0;

  // MR4 code in force, taken from the returned data in the cycle after it
  integer chk_code = 3;

  // Urgent threshold and urgent command of the Refresh section's table
  function automatic integer spec_urgent();
    integer lim;
    lim = int'(cfg_ref[CHN_CR_DEBT_LIMIT+:CHN_CR_DEBT_W]);
    if (!cfg_ref[CHN_CR_PER_BANK] || !cfg_ref[CHN_CR_MR4_EN]) return lim;
    return (chk_code >= 4) ? lim - 2 : lim - 3;
  endfunction

  function automatic bit spec_refab_urgent(input integer debt);
    if (debt < spec_urgent()) return 1'b0;
    if (!cfg_ref[CHN_CR_PER_BANK]) return 1'b1;
    return (cfg_ref[CHN_CR_MR4_EN] && chk_code >= 4) || debt > spec_urgent();
  endfunction

  // Cycles from the first cycle that shows an urgent debt to the REF command, checked while
  // w_check is set against W_BENCH, the bound of this stand-in issue path
  localparam integer W_BENCH = 20;
  reg w_check = 1'b0;
  integer urgent_from = -1;
  integer w_seen = 0;
  integer w_refs = 0;

  // Counters of the issued maintenance commands
  integer n_ref = 0;
  integer n_refpb = 0;
  integer n_rfm = 0;
  integer n_pre = 0;
  integer next_pb = 0;
  integer raa[NB];
  integer rfm_bank_hits[NB];
  integer blocked_act = 0;
  integer busy_run = 0;
  integer block_seen = 0;
  integer raa_max = 0;

  // Peak of the debt, and the debt when a REFAB issued with PER_BANK set
  integer debt_peak = -100;
  integer refab_pb_debt = -100;
  integer refab_pb_count = 0;
  wire signed [CHN_REF_LEVEL_W-1:0] debt_now = ref_level;


  // Own count of the debt: one per interval of the programmed rate, less the issued refresh
  // commands, restarted by a new unit or interval. An interval adds nothing from self-refresh
  // entry until a refresh can follow the exit.
  integer model_debt = 0;
  logic model_hold = 1'b0;
  integer model_count = 0;
  integer model_code = 3;
  // Code whose interval ends in this cycle, and the halving a faster code asks for at the end of
  // the cycle in which it applies
  integer model_period_code = 3;
  integer model_halve = 0;
  logic model_per_bank = 1'b0;
  integer model_interval = 0;
  integer level_off_run = 0;
  integer level_checked = 0;
  integer model_ticks = 0;

  function automatic integer rate_rank(input integer code);
    case (code)
      0, 1: return 0;
      2: return 1;
      3: return 2;
      4: return 3;
      default: return 4;
    endcase
  endfunction

  function automatic integer scaled_period(input integer interval, input integer code);
    case (code)
      0, 1: return interval * 4;
      2: return interval * 2;
      3: return interval;
      4: return interval / 2;
      default: return interval / 4;
    endcase
  endfunction

  // Compare the signed level with the own count, and the status, which shows it clamped to 0 to
  // 15. The two counts may differ by one for two cycles, the phase of a tick or a rate change.
  integer n_level_below = 0;
  // Ticks that made refresh urgent, and how many of them found the urgent banks unblocked
  integer n_tick_urgent = 0;
  integer n_tick_open = 0;
  // Cycles in which the manager's interval ended and the own count's did not, or the reverse
  integer n_tick_phase = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      model_debt  = 0;
      model_count = 0;
      model_hold  = 1'b0;
    end else begin
      integer shown;
      integer interval;
      integer code_used;
      integer period;
      integer paid;
      integer mrr_code;
      logic   on;
      logic   changed;
      logic   tick;
      logic   faster;
      logic   self;
      logic   held;

      shown = (ref_level < 0) ? 0 : (ref_level > 15) ? 15 : int'(ref_level);
      if (ref_level < 0) n_level_below++;
      if (int'(ref_debt) != shown)
        fail($sformatf("signed level %0d but reported debt %0d", ref_level, ref_debt));
      if (int'(ref_level) != model_debt) begin
        level_off_run++;
        if (level_off_run > 2 || int'(ref_level) - model_debt > 1 ||
            model_debt - int'(ref_level) > 1)
          fail($sformatf(
               "signed level %0d, own count of ticks and refreshes %0d", ref_level, model_debt));
      end else begin
        level_off_run = 0;
      end
      level_checked++;
      if (on && cfg_ref[CHN_CR_ENABLE] && ref_level > 0 && !ref_sr_block)
        fail("self-refresh entry allowed with debt owed");
      if (ref_sr_block && ref_level < 0) fail("self-refresh entry refused below zero");

      // Step the own count with this cycle's settings, tick and commands
      interval = int'(cfg_ref[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W]);
      on = cfg_ref[CHN_CR_ENABLE] && init_done;
      changed = (cfg_ref[CHN_CR_PER_BANK] != model_per_bank) || (interval != model_interval);
      model_per_bank = cfg_ref[CHN_CR_PER_BANK];
      model_interval = interval;
      code_used = cfg_ref[CHN_CR_MR4_EN] ? model_code : 3;
      period = scaled_period(interval, model_period_code);
      mrr_code = int'(mrr_data[2:0]);
      faster = mrr_valid && mrr_tag == CHN_MRR_DST_REFRESH && cfg_ref[CHN_CR_MR4_EN] &&
          rate_rank(mrr_code) > rate_rank(model_code);
      paid = 0;
      for (int p = 0; p < 2; p++) begin
        if (iss_cd[p*CHN_CD_W+CHN_CD_V]) begin
          if (iss_cd[p*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_REFPB) paid += 1;
          if (iss_cd[p*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_REFAB)
            paid += model_per_bank ? NB : 1;
        end
      end
      tick = 1'b0;
      self = (pstate == CHN_PST_SR) || (pstate == CHN_PST_SRPD) || (pstate == CHN_PST_DS);
      held = self || model_hold;
      for (int p = 0; p < 2; p++) begin
        if (iss_cd[p*CHN_CD_W+CHN_CD_V] && iss_cd[p*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_SRE)
          held = 1'b1;
      end
      if (self) model_hold = 1'b1;
      else if (tm_ref_ok) model_hold = 1'b0;
      if (!on || changed || period == 0) begin
        model_count = 0;
      end else if (model_count + 1 >= period) begin
        tick = 1'b1;
        model_count = 0;
      end else begin
        model_count++;
        model_count = model_count >> model_halve;
      end
      model_halve = faster ? rate_rank(mrr_code) - rate_rank(model_code) : 0;
      model_period_code = code_used;
      if (on && !changed && (tick && !held) != (u_dut.tick_add && !u_dut.sre_issue)) begin
        n_tick_phase++;
        fail($sformatf("interval end %0d, own count's %0d, count %0d of %0d, code %0d",
                       u_dut.tick_add, tick && !held, model_count, period, code_used));
      end
      if (tick && !held) begin
        integer lim;
        integer urgent_at;
        integer debt_before;
        logic all_banks;
        logic [NB-1:0] need;
        debt_before = model_debt - paid;
        lim = int'(cfg_ref[CHN_CR_DEBT_LIMIT+:CHN_CR_DEBT_W]);
        urgent_at = lim;
        if (cfg_ref[CHN_CR_PER_BANK] && cfg_ref[CHN_CR_MR4_EN])
          urgent_at = (code_used >= 4) ? lim - 2 : lim - 3;

        // A command picked in the tick cycle issues in the next, so the tick that makes refresh
        // urgent finds the banks of the refresh blocked already
        if (on && !changed && model_debt < urgent_at && debt_before + 1 >= urgent_at &&
            !(mrr_valid && mrr_tag == CHN_MRR_DST_REFRESH)) begin
          all_banks = !cfg_ref[CHN_CR_PER_BANK] || (cfg_ref[CHN_CR_MR4_EN] && code_used >= 4) ||
              debt_before + 1 > urgent_at;
          need = all_banks ? '1 : (NB'(1) << next_pb);
          n_tick_urgent++;
          if ((ref_block_col & need) != need || (ref_block_act & need) != need) begin
            n_tick_open++;
            fail($sformatf("tick to debt %0d: column block %h, ACT block %h, urgent banks %h",
                           debt_before + 1, ref_block_col, ref_block_act, need));
          end
        end
        model_debt++;
        model_ticks++;
      end
      model_debt -= paid;
      if (!on || changed) model_debt = 0;
      if (mrr_valid && mrr_tag == CHN_MRR_DST_REFRESH) model_code = mrr_code;
    end
  end

  // Check the issued REFAB and REFPB flags against the command on either phase
  integer n_flag_refab = 0;
  integer n_flag_refpb = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      logic refab_expected;
      logic refpb_expected;
      refab_expected = 1'b0;
      refpb_expected = 1'b0;
      for (int p = 0; p < 2; p++) begin
        if (iss_cd[p*CHN_CD_W+CHN_CD_V]) begin
          if (iss_cd[p*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_REFAB) refab_expected = 1'b1;
          if (iss_cd[p*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_REFPB) refpb_expected = 1'b1;
        end
      end
      if (ref_refab_issued !== refab_expected || ref_refpb_issued !== refpb_expected) begin
        fail("issued REFAB or REFPB flag differs from the command path");
      end
      n_flag_refab += ref_refab_issued;
      n_flag_refpb += ref_refpb_issued;
    end
  end

  // Issue path: the accepted request on phase 0, a traffic command on phase 1, in the same cycle
  reg cand_valid = 1'b0;
  reg cand_act = 1'b0;
  reg [3:0] cand_bank = 4'd0;
  wire ref_fire = ref_req_valid & ref_req_ready;
  wire row_busy = ref_fire & (req_cmd != CHN_CMD_MRR);
  wire cand_ok = cand_valid & traffic[0] & (pstate == CHN_PST_ACTIVE) & ~row_busy &
      (cand_act ? (~tm_bank_open[cand_bank] & ~ref_block_act[cand_bank]) : tm_bank_open[cand_bank]);
  reg sre_inject = 1'b0;
  always @(*) begin
    iss_cd = '0;
    if (ref_fire) iss_cd[0+:CHN_CD_W] = ref_req_cd;
    if (cand_ok) begin
      iss_cd[CHN_CD_W+CHN_CD_V] = 1'b1;
      iss_cd[CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] = cand_act ? CHN_CMD_ACT : CHN_CMD_PRE;
      iss_cd[CHN_CD_W+CHN_CD_BANK+:CHN_BANK_W] = cand_bank;
    end else if (sre_inject) begin
      iss_cd[CHN_CD_W+CHN_CD_V] = 1'b1;
      iss_cd[CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] = CHN_CMD_SRE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cyc <= 0;
    end else begin
      reg [NB-1:0] open_next;
      integer b;
      cyc <= cyc + 1;
      accept_rand <= ($urandom % 2) == 0;
      busy_run = q_empty ? 0 : busy_run + 1;
      if (debt_now > debt_peak) debt_peak = debt_now;

      // A REFAB with PER_BANK set pays a whole round, less a tick in the same cycle
      if (refab_pb_debt > -100) begin
        if (debt_now != refab_pb_debt - NB && debt_now != refab_pb_debt - NB + 1) begin
          fail($sformatf("per-bank REFAB took the debt from %0d to %0d", refab_pb_debt, debt_now));
        end
        refab_pb_debt = -100;
      end
      if (hammer_bank >= 0 && ref_block_act[hammer_bank]) block_seen = 1;
      if (hammer_bank >= 0 && raa[hammer_bank] > raa_max) raa_max = raa[hammer_bank];
      open_next = tm_bank_open;

      // Apply the accepted request
      if (ref_fire) begin
        case (req_cmd)
          CHN_CMD_REFAB: begin
            if (tm_bank_open != '0) fail("REFAB issued with banks open");
            if (busy_run > 10 && !sw_armed && debt_now < spec_urgent()) begin
              fail($sformatf("REFAB while traffic pending below the limit (debt %0d)", ref_debt));
            end
            if (sw_armed && active_empty && ref_debt < LIMIT) begin
              fail($sformatf("optional REFAB after the active copy emptied (debt %0d)", ref_debt));
            end
            n_ref++;
            if (cfg_ref[CHN_CR_PER_BANK]) begin
              integer round_floor;
              integer lim;
              lim = int'(cfg_ref[CHN_CR_DEBT_LIMIT+:CHN_CR_DEBT_W]);
              round_floor = NB - int'(cfg_ref[CHN_CR_CREDIT+:CHN_CR_DEBT_W]);
              if (round_floor > lim) round_floor = lim;
              if (debt_now < round_floor && !spec_refab_urgent(debt_now))
                fail($sformatf("per-bank REFAB at debt %0d, not urgent, pulls in past CREDIT",
                               debt_now));
              refab_pb_debt = debt_now;
              refab_pb_count++;
            end
            for (int k = 0; k < NB; k++) raa[k] = (raa[k] > DEC_REF) ? raa[k] - DEC_REF : 0;
          end
          CHN_CMD_REFPB: begin
            if (tm_bank_open[req_bank]) fail("REFPB to an open bank");
            if (req_bank != 4'(next_pb))
              fail($sformatf("REFPB to bank %0d, expected %0d", req_bank, next_pb));
            next_pb = (next_pb + 1) % NB;
            n_refpb++;
            raa[req_bank] = (raa[req_bank] > DEC_REF) ? raa[req_bank] - DEC_REF : 0;
          end
          CHN_CMD_RFMPB: begin
            if (tm_bank_open[req_bank]) fail("RFMPB to an open bank");
            if (raa[req_bank] < RAA_IMT)
              fail($sformatf("RFMPB to bank %0d with RAA %0d", req_bank, raa[req_bank]));
            n_rfm++;
            rfm_bank_hits[req_bank]++;
            raa[req_bank] = (raa[req_bank] > DEC_RFM) ? raa[req_bank] - DEC_RFM : 0;
          end
          CHN_CMD_PRE: begin
            if (!tm_bank_open[req_bank]) fail("PRE to a closed bank");
            open_next[req_bank] = 1'b0;
            n_pre++;
          end
          CHN_CMD_PREA: begin
            open_next = '0;
            n_pre++;
          end
          CHN_CMD_MRR: begin
            if (ref_req_cd[CHN_CD_MA+:CHN_MA_W] != CHN_MR_REFRESH)
              fail("MRR of a register other than MR4");
            if (ref_req_cd[CHN_CD_TAG+:CHN_TAG_W] != CHN_MRR_DST_REFRESH)
              fail("MRR without the refresh tag");
            mr4_reads++;
            if (last_mr4 != 0 && cyc - last_mr4 < MR4_INTERVAL) mr4_gap_bad++;
            last_mr4  = cyc;
            reply_at.push_back(cyc + mr4_delay);
          end
          default: fail($sformatf("unexpected refresh command %0d", req_cmd));
        endcase
      end

      // Time the urgent refresh from the first cycle that shows its debt to its REF command
      if (ref_fire && (req_cmd == CHN_CMD_REFAB || req_cmd == CHN_CMD_REFPB)) begin
        if (w_check && urgent_from >= 0) begin
          if (cyc - urgent_from > w_seen) w_seen = cyc - urgent_from;
          w_refs++;
          if (cyc - urgent_from > W_BENCH)
            fail($sformatf("urgent refresh at debt %0d issued %0d cycles after it turned urgent",
                           debt_now, cyc - urgent_from));
        end
        urgent_from = -1;
      end else if (cfg_ref[CHN_CR_ENABLE] && init_done && debt_now >= spec_urgent()) begin
        if (urgent_from < 0) urgent_from = cyc;
      end else begin
        urgent_from = -1;
      end
      if (mrr_valid && mrr_tag == CHN_MRR_DST_REFRESH) chk_code = int'(mrr_data[2:0]);

      // Apply the traffic command
      if (cand_ok) begin
        if (cand_act) begin
          open_next[cand_bank] = 1'b1;
          raa[cand_bank] = raa[cand_bank] + 1;
        end else begin
          open_next[cand_bank] = 1'b0;
        end
      end else if (cand_valid && cand_act && ref_block_act[cand_bank]) begin
        blocked_act++;
      end
      tm_bank_open <= open_next;

      // Pick the next traffic candidate
      b = (hammer_bank >= 0) ? hammer_bank : int'($urandom % NB);
      cand_valid <= ($urandom % 3) == 0;
      cand_bank  <= 4'(b);
      cand_act   <= !open_next[b] || ($urandom % 2) == 0;

      // MR4 reply
      mrr_valid  <= 1'b0;
      // Hold the flight flag to the reads issued and not answered before this cycle
      if (mr4_flight !== (mr4_out > 0)) begin
        flight_bad++;
        if (flight_bad <= 5)
          fail($sformatf("MR4 flight flag %0d with %0d reads in flight", mr4_flight, mr4_out));
      end
      if (mr4_out > 1) flight_overlap++;
      if (ref_fire && req_cmd == CHN_CMD_MRR) mr4_out++;
      if (mrr_valid && mrr_tag == CHN_MRR_DST_REFRESH && mr4_out > 0) mr4_out--;

      if (mr4_reply > 0) mr4_reply--;
      if (mr4_reply == 0 || (reply_at.size() > 0 && reply_at[0] <= cyc)) begin
        if (mr4_reply == 0) mr4_reply = -1;
        else void'(reply_at.pop_front());
        mrr_valid <= 1'b1;
        mrr_tag   <= CHN_MRR_DST_REFRESH;
        mrr_data  <= 8'(mr4_code) | 8'hA8;
      end

      // Requests only with the device up
      if (ref_req_valid && pstate != CHN_PST_ACTIVE) fail("request while the device is not active");
    end
  end

  // Count refreshes over a window
  task automatic window(input integer cycles, output integer refs);
    integer start;
    start = n_ref + n_refpb;
    repeat (cycles) @(posedge clk);
    refs = n_ref + n_refpb - start;
  endtask

  task automatic expect_range(input string what, input integer got, input integer lo,
                              input integer hi);
    if (got < lo || got > hi) fail($sformatf("%s: %0d, expected %0d..%0d", what, got, lo, hi));
    else $display("[%0d] %s: %0d (expected %0d..%0d)", cyc, what, got, lo, hi);
  endtask

  integer refs;
  integer start_debt;
  integer reads_before;
  integer exit_wait;
  integer jump_debt;
  integer ref_cmds_off;

  initial begin
    for (int k = 0; k < NB; k++) begin
      raa[k] = 0;
      rfm_bank_hits[k] = 0;
    end
    cfg_ref[CHN_CR_ENABLE] = 1'b1;
    cfg_ref[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W] = 16'(INTERVAL);
    cfg_ref[CHN_CR_DEBT_LIMIT+:CHN_CR_DEBT_W] = 4'(LIMIT);
    cfg_ref[CHN_CR_CREDIT+:CHN_CR_DEBT_W] = 4'(CREDIT);
    cfg_ref[CHN_CR_MR4_INTERVAL+:CHN_CR_MR4_INTERVAL_W] = 24'(MR4_INTERVAL);
    cfg_ref[CHN_CR_RAA_IMT+:CHN_CR_RAA_W] = 8'(RAA_IMT);
    cfg_ref[CHN_CR_RAA_MMT+:CHN_CR_RAA_W] = 8'(RAA_MMT);
    cfg_ref[CHN_CR_RAA_DEC_REF+:CHN_CR_RAA_W] = 8'(DEC_REF);
    cfg_ref[CHN_CR_RAA_DEC_RFM+:CHN_CR_RAA_W] = 8'(DEC_RFM);

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (500) @(posedge clk);
    if (ref_req_valid || ref_debt != 0) fail("refresh activity before init_done");

    // Traffic keeps refresh postponed to the limit, then one per interval
    @(negedge clk);
    q_empty = 1'b0;
    traffic = 1;
    init_done = 1'b1;
    pstate = CHN_PST_ACTIVE;
    $display("[%0d] all-bank: traffic pending", cyc);
    window(LIMIT * INTERVAL - 20, refs);
    expect_range("refreshes while postponing", refs, 0, 0);
    window(20 * INTERVAL, refs);
    expect_range("refreshes in 20 intervals at the limit", refs, 19, 21);
    if (ref_debt < LIMIT - 1) fail("debt left the limit under traffic");

    // Idle pulls refresh in to the credit
    @(negedge clk);
    q_empty = 1'b1;
    traffic = 0;
    start_debt = ref_debt;
    window(100, refs);
    expect_range("pull-in after traffic stops", refs, start_debt + CREDIT, start_debt + CREDIT + 1);
    window(20 * INTERVAL, refs);
    expect_range("refreshes in 20 idle intervals", refs, 19, 21);
    if (ref_debt != 0) fail("debt not paid while idle");

    // MR4 reads and a faster refresh rate
    @(negedge clk);
    cfg_ref[CHN_CR_MR4_EN] = 1'b1;
    mr4_code = 5;
    q_empty = 1'b0;
    traffic = 1;
    $display("[%0d] MR4: code x1/4 returned", cyc);
    repeat (MR4_INTERVAL + 100) @(posedge clk);
    if (mr4_reads < 1) fail("MR4 never read");
    window(40 * INTERVAL, refs);
    expect_range("refreshes in 40 intervals at x1/4", refs, 155, 165);
    @(negedge clk);
    mr4_code = 1;
    repeat (MR4_INTERVAL + 100) @(posedge clk);
    window(40 * INTERVAL, refs);
    expect_range("refreshes in 40 intervals at x4", refs, 9, 11);
    if (mr4_alarm) fail("MR4 alarm with a code in range");
    @(negedge clk);
    mr4_code = 7;
    repeat (2 * MR4_INTERVAL + 100) @(posedge clk);
    if (!mr4_alarm) fail("MR4 alarm not raised for code 111");
    else $display("[%0d] MR4 alarm raised for code 111", cyc);
    @(negedge clk);
    mr4_code = 3;
    repeat (2 * MR4_INTERVAL + 100) @(posedge clk);
    if (mr4_alarm) fail("MR4 alarm not cleared");
    if (mr4_gap_bad != 0) fail("MR4 read sooner than its interval");
    $display("[%0d] MR4 reads: %0d", cyc, mr4_reads);
    @(negedge clk);
    cfg_ref[CHN_CR_MR4_EN] = 1'b0;

    // Self-refresh freezes the debt, neither growing it nor paying it back
    @(negedge clk);
    traffic = 0;
    q_empty = 1'b0;
    repeat (10) @(posedge clk);
    @(negedge clk);
    pstate = CHN_PST_SR;
    start_debt = debt_now;
    window(3 * INTERVAL + 10, refs);
    expect_range("refreshes issued in self-refresh", refs, 0, 0);
    if (debt_now != start_debt) begin
      fail($sformatf("debt %0d changed in self-refresh (was %0d)", debt_now, start_debt));
    end
    window(20 * INTERVAL, refs);
    if (debt_now != start_debt || ref_due) fail("self-refresh: debt changed or refresh due");
    else $display("[%0d] self-refresh: debt held at %0d for 23 intervals", cyc, start_debt);

    // A due MR4 read asks to wake self-refresh and issues once the device is active
    @(negedge clk);
    cfg_ref[CHN_CR_MR4_EN] = 1'b1;
    for (int i = 0; i < MR4_INTERVAL + 10 && !mr4_wake; i++) @(posedge clk);
    if (!mr4_wake) fail("self-refresh: no wake for a due MR4 read");
    else $display("[%0d] self-refresh: a due MR4 read asks for a wake", cyc);
    reads_before = mr4_reads;
    @(negedge clk);
    pstate = CHN_PST_ACTIVE;
    repeat (50) @(posedge clk);
    if (mr4_reads == reads_before) fail("self-refresh: no MR4 read after the wake");
    if (mr4_wake) fail("self-refresh: MR4 wake left after the read");
    @(negedge clk);
    cfg_ref[CHN_CR_MR4_EN] = 1'b0;

    // An interval adds nothing after a self-refresh exit until a refresh can issue, and the
    // timer keeps its phase
    @(negedge clk);
    q_empty = 1'b1;
    repeat (3 * INTERVAL) @(posedge clk);
    @(negedge clk);
    q_empty = 1'b0;
    pstate = CHN_PST_SR;
    tm_ref_ok = 1'b0;
    repeat (INTERVAL + 7) @(posedge clk);
    @(negedge clk);
    pstate = CHN_PST_ACTIVE;
    start_debt = debt_now;
    repeat (3 * INTERVAL / 2) @(posedge clk);
    @(negedge clk);
    if (debt_now != start_debt) begin
      fail($sformatf(
           "exit: debt %0d moved from %0d before a refresh could issue", debt_now, start_debt));
    end
    tm_ref_ok = 1'b1;
    exit_wait = 0;
    while (debt_now == start_debt && exit_wait < 2 * INTERVAL) begin
      @(posedge clk);
      exit_wait++;
      @(negedge clk);
    end
    if (debt_now != start_debt + 1 || exit_wait > INTERVAL + 1) begin
      fail($sformatf(
           "exit: debt %0d after %0d cycles, expected %0d within %0d",
           debt_now,
           exit_wait,
           start_debt + 1,
           INTERVAL + 1
           ));
    end else begin
      $display("[%0d] exit: first tick %0d cycles after a refresh could issue", cyc, exit_wait);
    end

    // A tick in the cycle that SRE issues adds nothing
    @(negedge clk);
    start_debt = debt_now;
    sre_inject = 1'b1;
    repeat (2 * INTERVAL) @(posedge clk);
    @(negedge clk);
    sre_inject = 1'b0;
    if (debt_now != start_debt) begin
      fail($sformatf("SRE cycles: debt %0d moved from %0d", debt_now, start_debt));
    end else begin
      $display("[%0d] SRE cycles: debt held at %0d over two intervals", cyc, start_debt);
    end

    // Power-down raises ref_due as the debt nears the limit
    @(negedge clk);
    pstate = CHN_PST_PD;
    for (int i = 0; i < 20 * INTERVAL && !ref_due; i++) @(posedge clk);
    if (!ref_due) fail("power-down: ref_due never raised");
    else if (ref_debt < LIMIT - 1) fail($sformatf("power-down: ref_due at debt %0d", ref_debt));
    else $display("[%0d] power-down: ref_due at debt %0d", cyc, ref_debt);
    @(negedge clk);
    pstate  = CHN_PST_ACTIVE;
    q_empty = 1'b1;
    repeat (200) @(posedge clk);

    // Armed: refresh between drain traffic, nothing after self-refresh until the swap
    @(negedge clk);
    q_empty = 1'b0;
    traffic = 1;
    sw_armed = 1'b1;
    active_empty = 1'b0;
    window(10 * INTERVAL, refs);
    expect_range("armed: refreshes in 10 intervals with traffic", refs, 6, 8);
    if (ref_debt > 1) fail("armed: debt postponed during the drain");

    // Active copy empty, shadow copy busy: only a mandatory refresh may start
    @(negedge clk);
    active_empty = 1'b1;
    start_debt   = ref_debt;
    window(3 * INTERVAL, refs);
    expect_range("armed, active copy empty: refreshes in 3 intervals", refs, 0, 0);
    if (ref_debt < start_debt + 2) fail($sformatf("armed, active copy empty: debt %0d", ref_debt));
    window(4 * INTERVAL, refs);
    expect_range("armed, active copy empty: mandatory refreshes in 4 intervals", refs, 1, 3);
    @(negedge clk);
    active_empty = 1'b0;
    window(3 * INTERVAL, refs);
    if (ref_debt > 1) fail("armed: debt not paid once the active copy held requests again");
    @(negedge clk);
    active_empty = 1'b1;
    traffic = 0;
    pstate = CHN_PST_SR;
    repeat (20) @(posedge clk);
    @(negedge clk);
    pstate = CHN_PST_ACTIVE;
    window(3 * INTERVAL, refs);
    expect_range("armed: refreshes between exit and swap", refs, 0, 0);
    @(negedge clk);
    sw_armed = 1'b0;
    q_empty  = 1'b1;
    window(200, refs);
    if (refs == 0) fail("no refresh after the swap");

    // Per-bank refresh walks the banks in order
    @(negedge clk);
    cfg_ref[CHN_CR_PER_BANK] = 1'b1;
    cfg_ref[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W] = 16'(INTERVAL / 4);
    q_empty = 1'b0;
    traffic = 1;
    $display("[%0d] per-bank: traffic pending", cyc);
    repeat ((LIMIT + CREDIT + 1) * INTERVAL / 4) @(posedge clk);
    window(40 * INTERVAL / 4, refs);
    expect_range("per-bank refreshes in 40 intervals", refs, 39, 41);
    if (n_ref != 0 && n_refpb == 0) fail("per-bank mode issued no REFPB");

    // An update window that waits on a refresh a tick from urgent gets one paid under traffic
    if (!ref_near) fail($sformatf("update: refresh not near at debt %0d under traffic", ref_level));
    @(negedge clk);
    upd_want = 1'b1;
    for (int i = 0; i < 4 * INTERVAL && ref_near; i++) @(posedge clk);
    if (ref_near) fail("update: refresh still near with an update waiting");
    else $display("[%0d] update: refresh paid down to debt %0d under traffic", cyc, ref_level);
    @(negedge clk);
    upd_want = 1'b0;

    // A faster MR4 rate turns the urgent per-bank refresh into a REFAB, two intervals below the
    // limit at twice and at four times the rate. REFPB is held back here, so that every refresh
    // under traffic is such a REFAB.
    @(negedge clk);
    cfg_ref[CHN_CR_MR4_EN] = 1'b1;
    mr4_code = 4;
    while (model_code != 4) @(posedge clk);
    @(negedge clk);
    stall_refpb = 1;
    debt_peak = -100;
    refab_pb_count = 0;
    w_check = 1'b1;
    w_seen = 0;
    w_refs = 0;
    $display("[%0d] fallback: MR4 code x2 read, REFPB held back", cyc);
    repeat (2 * NB * (INTERVAL / 8)) @(posedge clk);
    expect_range("fallback REFAB at x2 in 32 intervals", refab_pb_count, 1, 3);
    if (debt_peak > LIMIT) fail($sformatf("fallback at x2: debt peaked at %0d", debt_peak));
    else $display("[%0d] fallback at x2: debt peaked at %0d, limit %0d", cyc, debt_peak, LIMIT);
    @(negedge clk);
    mr4_code = 5;
    while (model_code != 5) @(posedge clk);
    @(negedge clk);
    debt_peak = -100;
    refab_pb_count = 0;
    repeat (2 * NB * (INTERVAL / 16)) @(posedge clk);
    expect_range("fallback REFAB at x4 in 32 intervals", refab_pb_count, 1, 3);
    if (debt_peak > LIMIT) fail($sformatf("fallback at x4: debt peaked at %0d", debt_peak));
    else $display("[%0d] fallback at x4: debt peaked at %0d, limit %0d", cyc, debt_peak, LIMIT);
    if (n_ref == 0 || refab_pb_debt != -100) fail("fallback: REFAB not paid as a round");
    if (w_refs == 0) fail("fallback: no urgent REFAB timed");
    else
      $display("[%0d] fallback: %0d urgent REFAB within %0d cycles of turning urgent, bound %0d",
               cyc, w_refs, w_seen, W_BENCH);
    @(negedge clk);
    w_check = 1'b0;
    stall_refpb = 0;
    mr4_code = 3;
    while (model_code != 3) @(posedge clk);
    @(negedge clk);
    cfg_ref[CHN_CR_MR4_EN] = 1'b0;

    // A faster MR4 code that applies just after an urgent REFPB leaves the REFAB that takes its
    // place enough time, also when that REFAB waits more than two of the fastest intervals after
    // the REFPB. The code is returned here without an MRR, to place it, so the checker's rule that
    // a code applies only at the end of an MR4 read is off meanwhile.
    $assertoff(0, u_dut.u_refresh_chk.a_mr4_code_flight);
    @(negedge clk);
    cfg_ref[CHN_CR_MR4_EN] = 1'b1;
    refab_gap = 2 * int'(cfg_ref[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W] >> 2) + 6;
    for (int offset = 0; offset < 4; offset++) begin
      do @(negedge clk); while (!(ref_fire && req_cmd == CHN_CMD_REFPB));
      jump_debt = debt_now;
      mr4_code  = 5;
      mr4_reply = offset;
      debt_peak = -100;
      while (model_code != 5) @(posedge clk);
      repeat (2 * INTERVAL) @(posedge clk);
      if (debt_peak > LIMIT) begin
        fail($sformatf(
             "MR4 jump %0d cycles after a REFPB at debt %0d: debt peaked at %0d",
             offset,
             jump_debt,
             debt_peak
             ));
      end else begin
        $display("[%0d] MR4 jump %0d cycles after a REFPB at debt %0d: debt peaked at %0d", cyc,
                 offset, jump_debt, debt_peak);
      end
      @(negedge clk);
      mr4_code  = 3;
      mr4_reply = 0;
      while (model_code != 3) @(posedge clk);
      repeat (INTERVAL) @(posedge clk);
    end
    @(negedge clk);
    refab_gap = 0;
    $asserton(0, u_dut.u_refresh_chk.a_mr4_code_flight);

    // With a short MR4_INTERVAL and a long read latency several MR4 reads are in flight, and the
    // flight flag stays up until the code of the last one applies
    @(negedge clk);
    cfg_ref[CHN_CR_MR4_INTERVAL+:CHN_CR_MR4_INTERVAL_W] = 24'd12;
    mr4_delay = 40;
    flight_overlap = 0;
    reads_before = mr4_reads;
    repeat (400) @(posedge clk);
    @(negedge clk);
    cfg_ref[CHN_CR_MR4_INTERVAL+:CHN_CR_MR4_INTERVAL_W] = 24'(MR4_INTERVAL);
    while (reply_at.size() > 0) @(posedge clk);
    repeat (2) @(posedge clk);
    mr4_delay = 6;
    if (flight_overlap == 0) fail("MR4 flight: no overlapping reads");
    else
      $display("[%0d] MR4 flight: %0d reads, more than one in flight in %0d cycles, flag wrong in %0d",
               cyc, mr4_reads - reads_before, flight_overlap, flight_bad);

    // At DEBT_LIMIT 3 with MR4 reads on the nominal code makes refresh urgent at a debt of zero.
    // Its REFPB issues within the bound in a switch's preparation, which pays the debt only down
    // to zero, and with a CREDIT of zero, where pull-in stops at zero.
    @(negedge clk);
    cfg_ref[CHN_CR_DEBT_LIMIT+:CHN_CR_DEBT_W] = 4'd3;
    while (debt_now > 0 || refab_gap_left > 0) @(posedge clk);
    while (debt_now < 0) @(posedge clk);
    @(negedge clk);
    sw_prep = 1'b1;
    debt_peak = -100;
    w_check = 1'b1;
    w_seen = 0;
    w_refs = 0;
    $display("[%0d] threshold zero: switch preparation, DEBT_LIMIT 3, MR4 code %0d", cyc, chk_code);
    window(8 * INTERVAL / 4, refs);
    expect_range("threshold zero in preparation: refreshes in 8 intervals", refs, 7, 9);
    if (w_refs < 6) fail($sformatf("threshold zero in preparation: %0d urgent REFPB timed", w_refs));
    else
      $display("[%0d] threshold zero in preparation: %0d urgent REFPB within %0d cycles", cyc,
               w_refs, w_seen);
    @(negedge clk);
    sw_prep = 1'b0;
    cfg_ref[CHN_CR_CREDIT+:CHN_CR_DEBT_W] = 4'd0;
    w_seen = 0;
    w_refs = 0;
    $display("[%0d] threshold zero: CREDIT 0", cyc);
    window(8 * INTERVAL / 4, refs);
    expect_range("threshold zero at CREDIT 0: refreshes in 8 intervals", refs, 7, 9);
    if (w_refs < 6) fail($sformatf("threshold zero at CREDIT 0: %0d urgent REFPB timed", w_refs));
    else
      $display("[%0d] threshold zero at CREDIT 0: %0d urgent REFPB within %0d cycles", cyc, w_refs,
               w_seen);
    if (debt_peak > 3) fail($sformatf("threshold zero: debt peaked at %0d", debt_peak));
    @(negedge clk);
    w_check = 1'b0;
    cfg_ref[CHN_CR_DEBT_LIMIT+:CHN_CR_DEBT_W] = 4'(LIMIT);
    cfg_ref[CHN_CR_CREDIT+:CHN_CR_DEBT_W] = 4'(CREDIT);
    cfg_ref[CHN_CR_MR4_EN] = 1'b0;

    // Clearing ENABLE drops a refresh whose PREA has issued, and none of its commands follows
    @(negedge clk);
    cfg_ref[CHN_CR_PER_BANK] = 1'b0;
    stall_refab = 1;
    do @(negedge clk); while (!(ref_fire && req_cmd == CHN_CMD_PREA));
    repeat (5) @(negedge clk);
    if (!ref_req_valid || req_cmd != CHN_CMD_REFAB) fail("enable: no REFAB waiting after its PREA");
    cfg_ref[CHN_CR_ENABLE] = 1'b0;
    stall_refab = 0;
    ref_cmds_off = 0;
    repeat (3 * INTERVAL) begin
      if (ref_fire && req_cmd != CHN_CMD_MRR && req_cmd != CHN_CMD_RFMPB) ref_cmds_off++;
      @(negedge clk);
    end
    if (ref_cmds_off != 0)
      fail($sformatf("enable: %0d refresh commands after ENABLE cleared", ref_cmds_off));
    else $display("[%0d] enable: the waiting REFAB was dropped with ENABLE", cyc);
    cfg_ref[CHN_CR_ENABLE]   = 1'b1;
    cfg_ref[CHN_CR_PER_BANK] = 1'b1;

    // A new refresh unit or interval restarts the debt at zero and drops the running job
    while (ref_debt < LIMIT - 1) @(posedge clk);
    @(negedge clk);
    cfg_ref[CHN_CR_PER_BANK] = 1'b0;
    cfg_ref[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W] = 16'(INTERVAL);
    @(negedge clk);
    if (debt_now != 0 || u_dut.job_q != 2'd0)
      fail($sformatf("unit change: debt %0d, job %0d", debt_now, u_dut.job_q));
    else $display("[%0d] unit change: debt restarted at zero", cyc);
    window(LIMIT * INTERVAL - 20, refs);
    expect_range("all-bank refreshes after the unit change", refs, 0, 0);
    @(negedge clk);
    cfg_ref[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W] = 16'(INTERVAL / 2);
    @(negedge clk);
    if (debt_now != 0) fail($sformatf("interval change: debt %0d", debt_now));
    else $display("[%0d] interval change: debt restarted at zero", cyc);
    @(negedge clk);
    cfg_ref[CHN_CR_PER_BANK] = 1'b1;
    cfg_ref[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W] = 16'(INTERVAL / 4);

    // RAA counters raise RFM and block ACTs at the maximum
    @(negedge clk);
    cfg_ref[CHN_CR_RFM_EN] = 1'b1;
    hammer_bank = 5;
    repeat (3000) @(posedge clk);
    if (rfm_bank_hits[5] == 0) fail("RFM not raised for the hammered bank");
    else $display("[%0d] RFM: %0d RFMPB to bank 5", cyc, rfm_bank_hits[5]);
    @(negedge clk);
    cfg_ref[CHN_CR_PER_BANK] = 1'b0;
    cfg_ref[CHN_CR_RAA_IMT+:CHN_CR_RAA_W] = 8'd0;
    stall = 1;
    block_seen = 0;
    raa_max = 0;
    repeat (2000) @(posedge clk);
    if (!block_seen) fail("ACT to bank 5 not blocked at the RAA maximum");
    if (raa_max > RAA_MMT || raa_max < RAA_MMT - 1) begin
      fail($sformatf("RAA of bank 5 peaked at %0d against the maximum %0d", raa_max, RAA_MMT));
    end else
      $display(
          "[%0d] RAA: bank 5 held at most %0d without RFM, %0d ACTs held back",
          cyc,
          raa_max,
          blocked_act
      );
    @(negedge clk);
    stall = 0;
    hammer_bank = -1;
    traffic = 0;
    q_empty = 1'b1;
    repeat (400) @(posedge clk);

    if (n_flag_refab != n_ref || n_flag_refpb != n_refpb) begin
      fail($sformatf("issued flags counted %0d REFAB, %0d REFPB", n_flag_refab, n_flag_refpb));
    end else begin
      $display("[%0d] issued flags: %0d REFAB and %0d REFPB", cyc, n_flag_refab, n_flag_refpb);
    end
    if (level_checked == 0 || model_ticks == 0) fail("the signed level was never checked");
    else
      $display(
          "[%0d] signed level matched the own count over %0d cycles and %0d ticks",
          cyc,
          level_checked,
          model_ticks
      );
    if (n_level_below == 0) fail("the signed level never went below zero");
    else $display("[%0d] signed level below zero in %0d cycles", cyc, n_level_below);
    if (n_tick_urgent == 0) fail("no tick made refresh urgent");
    else
      $display("[%0d] urgent ticks: %0d, banks left unblocked in the tick cycle at %0d",
               cyc, n_tick_urgent, n_tick_open);
    $display("[%0d] interval ends off the own count in %0d cycles", cyc, n_tick_phase);
    if (wait_cycles_seen == 0) fail("no refresh request waited for its timing");
    else
      $display(
          "[%0d] refresh requests waited for their timing in %0d cycles", cyc, wait_cycles_seen
      );

    if (errors == 0) begin
      $display("PASS tb_refresh");
    end else begin
      $display("FAIL tb_refresh: %0d errors", errors);
      $fatal(1, "tb_refresh failed");
    end
    $finish;
  end

  initial begin
    repeat (300000) @(posedge clk);
    $display("FAIL tb_refresh: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
