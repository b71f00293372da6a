  // DFI watch shared by the governor, counter and mixed tests

  // Rate of a channel from its PHY model
  function automatic int watch_rate(int c);
    if (c == 0) return g_ch[0].u_phy.rate();
    return g_ch[NC-1].u_phy.rate();
  endfunction

  // Controller cycles of a count of CK at a rate, rounded up
  function automatic int watch_ck_cycles(int rate, int ck_count);
    if (rate == CHN_RATE_6400) return (ck_count + 1) / 2;
    if (rate == CHN_RATE_3200) return ck_count;
    return 2 * ck_count;
  endfunction

  function automatic int watch_tp_cycles(int rate, int idx);
    return watch_ck_cycles(rate, chn_dv_pkg::tp(rate, idx));
  endfunction

  // A deep-sleep exit of 2 us at every rate, in units of 16 CK, keeps runs short. It is a time,
  // so a wait that spans a rate change means the same at both rates.
  function automatic int short_txdsm(int rate);
    return (chn_dv_pkg::ck(64'd2_000_000, rate) + 15) / 16;
  endfunction

  // Column commands per rate, direction and burst length
  longint bl_count[3][2][2];
  longint mrr_mr4_count = 0;
  longint refab_count = 0;
  longint refpb_count = 0;
  longint pde_count = 0;
  longint sre_count = 0;
  longint dse_count = 0;

  initial begin
    for (int r = 0; r < 3; r++)
      for (int w = 0; w < 2; w++)
        for (int b = 0; b < 2; b++) bl_count[r][w][b] = 0;
  end

  always @(posedge clk) begin
    if (rst_n && init_done_seen) begin
      for (int c = 0; c < NC; c++) begin
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          automatic int r = watch_rate(c);
          if ((cmd == CHN_CMD_RD || cmd == CHN_CMD_WR) && r < 3)
            bl_count[r][cmd == CHN_CMD_WR][dfi_bl16[c*2+ph] === 1'b1]++;
          if (cmd == CHN_CMD_MRR && dfi_ma[(c*2+ph)*8+:8] == CHN_MR_REFRESH) mrr_mr4_count++;
          if (cmd == CHN_CMD_REFAB) refab_count++;
          if (cmd == CHN_CMD_REFPB) refpb_count++;
          if (cmd == CHN_CMD_PDE) pde_count++;
          if (cmd == CHN_CMD_SRE) sre_count++;
          if (cmd == CHN_CMD_DSE) dse_count++;
        end
      end
    end
  end

  // Report the burst-length mix and fail on a rate or length that was never used
  function automatic void check_bl_mix(string who, int need_rates = 3);
    string names[3] = '{"6400", "3200", "1600"};
    for (int r = 0; r < need_rates; r++) begin
      $display("  %s: at %s MT/s RD BL32 %0d BL16 %0d, WR BL32 %0d BL16 %0d", who, names[r],
               bl_count[r][0][0], bl_count[r][0][1], bl_count[r][1][0], bl_count[r][1][1]);
      for (int w = 0; w < 2; w++)
        for (int b = 0; b < 2; b++)
          if (bl_count[r][w][b] == 0)
            report_error($sformatf("%s: no %s %s command at %s MT/s", who, w ? "WR" : "RD",
                                   b ? "BL16" : "BL32", names[r]));
    end
  endfunction

  // Switch records. The watch follows each switch on the DFI from the MRW of MR16 that starts its
  // preparation to the first queue command after its swap. Arming, the swap and the value that
  // CNT_BLACKOUT_MAX takes come from the sequencer's bound checker, which is the probe that the
  // specification's section on checkers in the simulator describes. Everything else is measured
  // on the DFI and in the device model.
  typedef struct {
    longint t_prep;
    longint t_arm;
    longint t_sre;
    longint t_sre_last;
    longint t_fsp_op;
    longint t_init;
    longint t_relock;
    longint t_srx;
    longint t_zq;
    longint t_swap;
    longint t_first;
    longint t_enable;
    longint last_data;
    longint last_ref;
    int from_rate;
    int to_rate;
    bit by_software;
    longint relock;
    longint blackout;
    longint blackout_alt;
    longint counter;
    longint dfi_reading;
    longint budget;
    longint bound;
    longint limit;
    longint step4;
    longint allow;
  } watch_switch_t;

  localparam int SW_IDLE = 0;
  localparam int SW_PREP = 1;
  localparam int SW_HANDSHAKE = 2;
  localparam int SW_RELOCKED = 3;
  localparam int SW_LATCHED = 4;
  localparam int SW_SWAPPED = 5;

  // Cycles after the swap in which the first queue command is looked for, and in which it shows
  // that the shadow copy held work at the swap
  localparam int SW_FIRST_WAIT = 32;
  localparam int SW_DFI_WAIT = 8;

  // Phase of the controller's refresh interval timer against the device model's
  localparam int SW_TICK_PHASE = 16;

  // The sequencer's commands reach the DFI one cycle after it issues them, so its arming and swap
  // are moved by that cycle into the cycles of the DFI
  localparam int PROBE_LEAD = 1;

  // Sequencer probe
`ifndef CHN_GATE_LEVEL
  localparam bit PROBE_ON = 1'b1;
  wire probe_armed = u_dut.u_switch.u_switch_chk.sw_armed;
  wire probe_swap = u_dut.u_switch.u_switch_chk.sw_swap;
  wire probe_done = u_dut.u_switch.u_switch_chk.sw_done;
  wire [15:0] probe_blackout = u_dut.u_switch.u_switch_chk.sw_blackout;
  wire probe_own = u_dut.u_switch.u_switch_chk.sw_own_power;
  wire probe_req_software = u_dut.u_switch.u_switch_chk.req_software;
  wire probe_req_governor = u_dut.u_switch.u_switch_chk.req_governor;
`else
  localparam bit PROBE_ON = 1'b0;
  wire probe_armed = 1'b0;
  wire probe_swap = 1'b0;
  wire probe_done = 1'b0;
  wire [15:0] probe_blackout = '0;
  wire probe_own = 1'b0;
  wire probe_req_software = 1'b0;
  wire probe_req_governor = 1'b0;
`endif

  watch_switch_t switches[$];
  watch_switch_t sw_cur;
  int sw_phase = SW_IDLE;
  int sw_request_target = -1;
  int sw_targets[$];
  bit sw_watch_ready = 0;
  bit sw_trace = 0;
  longint sw_last_swap = 0;
  longint sw_data_end = -1;
  longint sw_enable_last = -1;
  bit sw_init_q = 0;
  bit sw_armed_q = 0;
  // Source of the latest request and of the one the sequencer took last
  bit sw_last_by_software = 0;
  bit sw_next_by_software = 0;
  bit sw_own_q = 0;
  logic [NC-1:0] sw_complete_q = '0;
  logic [NC-1:0] sw_relocked = '0;

  // Arming and what the device model held then, per channel
  longint sw_arm_at = -1;
  int sw_arm_debt[NC];
  int sw_arm_urgent_lo[NC];
  int sw_arm_urgent_hi[NC];
  bit sw_arm_ref_on = 0;
  longint sw_tick_last[NC];
  longint sw_arm_tick_before[NC];
  longint sw_arm_tick_after[NC];
  int sw_owed_q[NC];
  longint sw_arm_ref_at[NC];
  int sw_arm_ref_ph[NC];
  bit sw_arm_ref_ab[NC];

  // Refresh commands of each channel from the preparation up to its self-refresh entry, and
  // whether each is a REFAB
  longint sw_ref_at[NC][$];
  bit sw_ref_ab[NC][$];
  bit sw_sre_seen[NC];

  // Results over the run
  int sw_budget_misses = 0;
  int sw_bound_breaks = 0;
  int sw_counter_mismatches = 0;
  int sw_mission_checked = 0;
  int sw_bound_checked = 0;
  longint sw_mission_spare_min = -1;
  longint sw_bound_spare_min = -1;
  int sw_dfi_checked = 0;
  longint sw_dfi_spare_min = -1;
  int sw_allowed = 0;
  longint sw_blackout_max = 0;
  longint sw_cnt_max = 0;

  // The fast-relock tests hold every switch to the mission's budget, whatever its relock
  bit sw_mission_strict = 0;

  initial begin
    if ($test$plusargs("WATCH_TRACE")) sw_trace = 1;
    for (int c = 0; c < NC; c++) begin
      sw_tick_last[c] = -1;
      sw_owed_q[c] = 0;
      sw_arm_ref_at[c] = -1;
    end
  end

  function automatic longint max_of(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint min_of(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  // Last controller cycle of the CK that lies offset CK after the CK of a slot at a cycle and
  // phase. At 1600 MT/s a CK spans the cycle of its slot and the next one.
  function automatic longint ck_last_cycle(longint at, int ph, int rate, int offset);
    if (rate == CHN_RATE_6400) return (2 * at + longint'(ph) + longint'(offset)) / 2;
    if (rate == CHN_RATE_3200) return at + longint'(offset);
    return at + 2 * longint'(offset) + 1;
  endfunction

  // Refresh state of a channel's device model
  function automatic int watch_owed(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.guard_owed;
    return g_ch[NC-1].u_phy.u_device.guard_owed;
  endfunction

  function automatic int watch_debt(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.guard_debt();
    return g_ch[NC-1].u_phy.u_device.guard_debt();
  endfunction

  function automatic int watch_code(int c, bit next);
    if (c == 0) return next ? g_ch[0].u_phy.u_device.guard_next_code : g_ch[0].u_phy.u_device.guard_code;
    return next ? g_ch[NC-1].u_phy.u_device.guard_next_code : g_ch[NC-1].u_phy.u_device.guard_code;
  endfunction

  // Debt at which refresh is urgent under an MR4 code, by the table of the Refresh section
  function automatic int watch_urgent_debt(int code);
    int limit = int'(snoop_ref_limits[3:0]);
    if (!snoop_ref_ctrl[1] || !snoop_ref_ctrl[2]) return limit;
    if ((code & 7) >= 4) return limit - 2;
    return limit - 3;
  endfunction

  // Bound for any relock, which is the mission's budget from a relock of tFC of the new set on
  function automatic longint watch_bound(int to_rate, longint relock);
    return 64 + watch_tp_cycles(to_rate, CHN_TP_TXSR) + max_of(relock, watch_relock_floor(to_rate));
  endfunction

  function automatic longint watch_relock_floor(int to_rate);
    return watch_tp_cycles(to_rate, CHN_TP_TFC);
  endfunction

  // Time that refresh commands of step 4 add to the wait for self-refresh entry, by the
  // Frequency switch section: the REFAB and REFPB commands of a channel after the start of the
  // blackout and before its SRE, each followed by its spacing under the old timing set, and the
  // larger sum of the two channels
  function automatic longint watch_step4(longint start, int rate);
    longint most = 0;
    for (int c = 0; c < NC; c++) begin
      longint sum = 0;
      for (int k = 0; k < sw_ref_at[c].size(); k++) begin
        if (sw_ref_at[c][k] <= start) continue;
        if (sw_ref_ab[c][k]) sum += watch_tp_cycles(rate, CHN_TP_TRFCAB);
        else if (k + 1 < sw_ref_at[c].size() && !sw_ref_ab[c][k+1])
          // A REFPB that pays an interval ended in the wait for SRE can come up to tRFCpb later
          sum += max_of(watch_tp_cycles(rate, CHN_TP_TPBR2PBR),
                        min_of(sw_ref_at[c][k+1] - sw_ref_at[c][k], watch_tp_cycles(rate, CHN_TP_TRFCPB)));
        else sum += watch_tp_cycles(rate, CHN_TP_TRFCPB);
      end
      most = max_of(most, sum);
    end
    return most;
  endfunction

  // tXSR and tZQLAT of each profile as written on the APB
  int snoop_txsr[CHN_NUM_PROFILES];
  int snoop_tzqlat[CHN_NUM_PROFILES];

  always @(posedge pclk) begin
    if (!rst_n) begin
      for (int n = 0; n < CHN_NUM_PROFILES; n++) begin
        snoop_txsr[n] = 0;
        snoop_tzqlat[n] = 0;
      end
    end else if (psel && penable && pready && pwrite && !pslverr) begin
      for (int n = 0; n < CHN_NUM_PROFILES; n++) begin
        if (paddr == prof_reg(n, CHN_REG_PROF_TP + 16'(4 * CHN_TP_TXSR))) snoop_txsr[n] = int'(pwdata[15:0]);
        if (paddr == prof_reg(n, CHN_REG_PROF_TP + 16'(4 * CHN_TP_TZQLAT))) snoop_tzqlat[n] = int'(pwdata[15:0]);
      end
    end
  end

  // Self-refresh room of a switch to a rate, from the programmed profile and refresh registers
  // as step 4 of the Frequency switch section defines it, without the sequencer's cap of 15, so
  // that a setting past the cap shows as a broken rule. A period of zero holds no interval, and
  // the room is then taken as the whole span, which is above 15.
  // Refresh interval in cycles at the fastest MR4 rate, where MR4_EN shortens it to a quarter
  function automatic int watch_ref_period();
    int interval = int'(snoop_ref_interval[15:0]);
    return snoop_ref_ctrl[2] ? interval / 4 : interval;
  endfunction

  function automatic int watch_room(int rate);
    int period = watch_ref_period();
    int span = watch_ck_cycles(rate, snoop_txsr[rate]) + watch_ck_cycles(rate, snoop_tzqlat[rate]) + 16;
    int room;
    if (period <= 0) return span;
    room = (span + period - 1) / period;
    return (room < 1) ? 1 : room;
  endfunction

  // Whether the refresh settings keep the switch rules of the Refresh section, under which no
  // refresh of step 4 may fall inside the blackout: a room of at most 15, and DEBT_LIMIT +
  // CREDIT of at least the room plus 2 with PER_BANK clear, or DEBT_LIMIT of at least the room
  // minus 1 with PER_BANK set. The rules cover every profile, so both rates other than the
  // active one must keep them.
  bit sw_arm_rules_kept = 1'b1;

  function automatic bit watch_switch_rules_kept(int rate);
    int limit = int'(snoop_ref_limits[3:0]);
    int credit = int'(snoop_ref_limits[11:8]);
    bit kept = 1'b1;
    if (!snoop_ref_ctrl[0]) return 1'b1;
    for (int r = 0; r < CHN_NUM_PROFILES; r++) begin
      int room;
      if (r == rate) continue;
      room = watch_room(r);
      if (room > 15) kept = 1'b0;
      if (snoop_ref_ctrl[1] && limit < room - 1) kept = 1'b0;
      if (!snoop_ref_ctrl[1] && limit + credit < room + 2) kept = 1'b0;
    end
    return kept;
  endfunction

  // Lowest self-refresh threshold over the other two rates with the sequencer's cap, which the
  // device model must hold too
  function automatic int watch_capped_threshold(int rate);
    int limit = int'(snoop_ref_limits[3:0]);
    int lowest = limit;
    for (int r = 0; r < CHN_NUM_PROFILES; r++) begin
      int room;
      if (r == rate) continue;
      room = watch_room(r);
      if (room > 15) room = 15;
      if (limit - room < lowest) lowest = limit - room;
    end
    return lowest;
  endfunction

  // Note arming and the refresh debt of each channel then
  function automatic void watch_arm();
    automatic int rate0 = watch_rate(0);
    sw_arm_at = cycle + PROBE_LEAD;
    sw_arm_rules_kept = watch_switch_rules_kept(rate0);
    sw_arm_ref_on = snoop_ref_ctrl[0];
    if (!sw_arm_rules_kept) begin
      string rooms = "";
      for (int r = 0; r < CHN_NUM_PROFILES; r++)
        if (r != rate0) rooms = {rooms, $sformatf(" %0d to rate %0d", watch_room(r), r)};
      $display("[%0t] watch: armed with settings that break the switch rules (room%s, DEBT_LIMIT %0d, CREDIT %0d, PER_BANK %0d)",
               $time, rooms, snoop_ref_limits[3:0], snoop_ref_limits[11:8], snoop_ref_ctrl[1]);
    end

    // Check the room against the device model's, which takes the test's timing sets
    if (snoop_ref_ctrl[0])
      for (int c = 0; c < NC; c++) begin
        automatic int model = (c == 0) ? g_ch[0].u_phy.u_device.sr_threshold() : g_ch[NC-1].u_phy.u_device.sr_threshold();
        if (model != watch_capped_threshold(rate0))
          report_error($sformatf("watch: the programmed registers give channel %0d a self-refresh threshold of %0d at arming, the device model %0d",
                                 c, watch_capped_threshold(rate0), model));
      end

    for (int c = 0; c < NC; c++) begin
      automatic int u_cur = watch_urgent_debt(watch_code(c, 0));
      automatic int u_next = watch_urgent_debt(watch_code(c, 1));
      sw_arm_debt[c] = watch_debt(c);
      sw_arm_urgent_lo[c] = (u_cur < u_next) ? u_cur : u_next;
      sw_arm_urgent_hi[c] = (u_cur < u_next) ? u_next : u_cur;
      sw_arm_tick_before[c] = sw_tick_last[c];
      sw_arm_tick_after[c] = -1;
      sw_arm_ref_at[c] = -1;
    end
    if (sw_trace)
      $display("[%0t] watch: armed at cycle %0d, device debt %0d, urgent at %0d", $time, cycle, sw_arm_debt[0],
               sw_arm_urgent_lo[0]);
  endfunction

  // Blackout of the current switch at its swap. A refresh is taken as mandatory at arming when
  // the device model's debt is at its urgent level. The controller's count can lead or trail the
  // model's by one across an interval end within SW_TICK_PHASE cycles of arming, so both
  // readings are kept in that case and either may match the counter.
  function automatic void watch_blackout(inout watch_switch_t s);
    longint start_sure;
    longint start_maybe;
    longint last_ref = -1;
    longint ref_end;
    int tfc_ck;
    start_sure = max_of(sw_data_end, s.t_arm - 1);
    start_maybe = start_sure;
    for (int c = 0; c < NC; c++) begin
      automatic int debt_lo = sw_arm_debt[c];
      automatic int debt_hi = sw_arm_debt[c];
      automatic bit sure;
      automatic bit maybe;
      if (sw_arm_tick_before[c] >= 0 && s.t_arm - sw_arm_tick_before[c] <= SW_TICK_PHASE) debt_lo--;
      if (sw_arm_tick_after[c] >= 0 && sw_arm_tick_after[c] - s.t_arm <= SW_TICK_PHASE) debt_hi++;
      sure = sw_arm_ref_on && debt_lo >= sw_arm_urgent_hi[c];
      maybe = sw_arm_ref_on && debt_hi >= sw_arm_urgent_lo[c];
      if (!maybe) continue;
      if (sw_arm_ref_at[c] < 0) begin
        if (sure)
          report_error($sformatf("blackout: switch %0d -> %0d armed with refresh mandatory on channel %0d (device debt %0d), but no refresh issued before the swap",
                                 s.from_rate, s.to_rate, c, sw_arm_debt[c]));
        continue;
      end
      tfc_ck = chn_dv_pkg::tp(s.from_rate, sw_arm_ref_ab[c] ? CHN_TP_TRFCAB : CHN_TP_TRFCPB);
      ref_end = ck_last_cycle(sw_arm_ref_at[c], sw_arm_ref_ph[c], s.from_rate, tfc_ck - 1);
      last_ref = max_of(last_ref, ref_end);
      if (sure) start_sure = max_of(start_sure, ref_end);
      start_maybe = max_of(start_maybe, ref_end);
      $display("[%0t] watch: channel %0d armed with device debt %0d (urgent at %0d to %0d), refresh at cycle %0d ends in cycle %0d, %s mandatory",
               $time, c, sw_arm_debt[c], sw_arm_urgent_lo[c], sw_arm_urgent_hi[c], sw_arm_ref_at[c], ref_end,
               sure ? "surely" : "possibly");
    end
    s.last_data = sw_data_end;
    s.last_ref = last_ref;
    s.t_enable = sw_enable_last;
    s.blackout = s.t_swap - start_sure;
    s.blackout_alt = (start_maybe != start_sure) ? s.t_swap - start_maybe : -1;
    s.step4 = watch_step4(start_sure, s.from_rate);
  endfunction

  // Hold a figure of a switch to the bound for any relock, and to the mission's budget where the
  // relock is at least tFC or the test asks for it
  function automatic void watch_limits(watch_switch_t s, longint figure, string what);
    longint relock_floor = watch_relock_floor(s.to_rate);
    if (figure > s.bound + s.allow) begin
      sw_bound_breaks++;
      sw_budget_misses++;
      report_error($sformatf("blackout BOUND BROKEN: switch %0d -> %0d: %s %0d cycles over the specification's bound of %0d for a relock of %0d%s",
                             s.from_rate, s.to_rate, what, figure, s.bound + s.allow, s.relock,
                             s.allow > 0 ? $sformatf(", with %0d cycles of refresh before self-refresh entry", s.allow) : ""));
    end
    if ((s.relock >= relock_floor || sw_mission_strict) && figure > s.budget + s.allow) begin
      sw_budget_misses++;
      report_error($sformatf("blackout MISSION MISS: switch %0d -> %0d: %s %0d cycles over the mission's budget of %0d (relock %0d, %s tFC %0d)%s",
                             s.from_rate, s.to_rate, what, figure, s.budget + s.allow, s.relock,
                             s.relock >= relock_floor ? "at least" : "below", relock_floor,
                             s.allow > 0 ? $sformatf(", with %0d cycles of refresh before self-refresh entry", s.allow) : ""));
    end
  endfunction

  // Check one closed switch against the counter, the mission's budget and the bound
  function automatic void watch_judge(inout watch_switch_t s);
    longint txsr = watch_tp_cycles(s.to_rate, CHN_TP_TXSR);
    longint relock_floor = watch_relock_floor(s.to_rate);
    longint figure = s.blackout;
    string tag;
    s.relock = s.t_relock - s.t_init;
    s.budget = 64 + txsr + s.relock;
    s.bound = watch_bound(s.to_rate, s.relock);
    // Refresh of step 4 adds its time only where the settings break the switch rules
    s.allow = sw_arm_rules_kept ? 0 : s.step4;
    if (s.step4 > 0 && sw_arm_rules_kept)
      $display("[%0t] watch: switch %0d -> %0d has %0d cycles of refresh before self-refresh entry inside the blackout with the switch rules kept, so it is held to the plain limit",
               $time, s.from_rate, s.to_rate, s.step4);
    s.limit = ((s.relock >= relock_floor || sw_mission_strict) ? s.budget : s.bound) + s.allow;
    if (s.allow > 0) sw_allowed++;
    s.dfi_reading = (s.t_first >= 0 && s.t_enable >= 0) ? s.t_first - s.t_enable : -1;

    // Counter against the watch
    if (s.counter < 0) begin
      sw_counter_mismatches++;
      report_error($sformatf("blackout: switch %0d -> %0d: the sequencer reported no blackout after its swap",
                             s.from_rate, s.to_rate));
    end else if (s.counter == s.blackout) begin
      figure = s.blackout;
    end else if (s.blackout_alt >= 0 && s.counter == s.blackout_alt) begin
      figure = s.blackout_alt;
    end else begin
      sw_counter_mismatches++;
      figure = (s.blackout_alt > s.blackout) ? s.blackout_alt : s.blackout;
      report_error($sformatf("blackout: switch %0d -> %0d: CNT_BLACKOUT_MAX takes %0d, the watch measures %0d%s",
                             s.from_rate, s.to_rate, s.counter, s.blackout,
                             s.blackout_alt >= 0 ? $sformatf(" or %0d", s.blackout_alt) : ""));
    end
    s.blackout = figure;
    if (figure > sw_blackout_max) sw_blackout_max = figure;
    if (figure > sw_cnt_max) sw_cnt_max = figure;

    tag = (s.relock >= relock_floor || sw_mission_strict) ? "mission's budget" : "bound for a relock below tFC";
    if (s.allow > 0)
      tag = {tag, $sformatf(" plus %0d cycles of refresh before self-refresh entry", s.allow)};
    $display("[%0t] watch: %s switch %0d -> %0d, prepared at cycle %0d, armed +%0d, SRE +%0d and +%0d, FSP-OP MRW +%0d, handshake +%0d, relock %0d cycles, SRX +%0d, ZQLATCH +%0d, swap +%0d, first queue command %s",
             $time, s.by_software ? "software" : "governor", s.from_rate, s.to_rate, s.t_prep, s.t_arm - s.t_prep,
             s.t_sre - s.t_prep, s.t_sre_last - s.t_prep, s.t_fsp_op - s.t_prep, s.t_init - s.t_prep, s.relock,
             s.t_srx - s.t_prep, s.t_zq - s.t_prep, s.t_swap - s.t_prep,
             s.t_first >= 0 ? $sformatf("+%0d", s.t_first - s.t_prep) : "none");
    $display("  blackout %0d cycles, counter %0d, budget %0d (64 + tXSR %0d + relock %0d), bound %0d, held to the %s (%0d, spare %0d); last data in cycle +%0d (enable +%0d), arming +%0d, mandatory refresh end %s, DFI reading %0d",
             figure, s.counter, s.budget, txsr, s.relock, s.bound, tag, s.limit, s.limit - figure,
             s.last_data - s.t_prep, s.t_enable - s.t_prep, s.t_arm - s.t_prep,
             s.last_ref >= 0 ? $sformatf("+%0d", s.last_ref - s.t_prep) : "none", s.dfi_reading);

    if (s.relock >= relock_floor || sw_mission_strict) begin
      sw_mission_checked++;
      if (sw_mission_checked == 1 || s.limit - figure < sw_mission_spare_min) sw_mission_spare_min = s.limit - figure;
    end else begin
      sw_bound_checked++;
      if (sw_bound_checked == 1 || s.limit - figure < sw_bound_spare_min) sw_bound_spare_min = s.limit - figure;
    end
    watch_limits(s, figure, "blackout");

    // The reading from the DFI alone is held to the same limits where the blackout starts at the
    // end of the data and the first queue command follows the swap closely enough to show that
    // the shadow copy held work then
    if (s.t_first >= 0 && s.t_first - s.t_swap <= SW_DFI_WAIT && s.last_data >= s.t_arm - 1 &&
        s.last_data >= s.last_ref) begin
      sw_dfi_checked++;
      if (sw_dfi_checked == 1 || s.limit - s.dfi_reading < sw_dfi_spare_min) sw_dfi_spare_min = s.limit - s.dfi_reading;
      watch_limits(s, s.dfi_reading, "DFI reading");
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sw_phase = SW_IDLE;
      sw_arm_at = -1;
      sw_data_end = -1;
    end else if (init_done_seen) begin
      automatic int rate0 = watch_rate(0);
      automatic bit mr16 = 0;
      automatic bit sre = 0;
      automatic bit zq = 0;
      automatic bit queue_cmd = 0;

      // Old-rate data on the device bus, and refresh commands after arming
      for (int c = 0; c < NC; c++) begin
        automatic int r = watch_rate(c);
        automatic int owed = watch_owed(c);
        if (owed != sw_owed_q[c]) begin
          sw_tick_last[c] = cycle;
          if (sw_arm_at >= 0 && sw_arm_tick_after[c] < 0) sw_arm_tick_after[c] = cycle;
        end
        sw_owed_q[c] = owed;
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          if (dfi_rddata_en[c*2+ph] === 1'b1) begin
            sw_data_end = max_of(sw_data_end, ck_last_cycle(cycle, ph, r, chn_dv_pkg::tp(r, CHN_TP_RL) -
                                                            chn_dv_pkg::tp(r, CHN_TP_PHYRDEN)));
            sw_enable_last = cycle;
          end
          if (dfi_wrdata_en[c*2+ph] === 1'b1) begin
            sw_data_end = max_of(sw_data_end, ck_last_cycle(cycle, ph, r, chn_dv_pkg::tp(r, CHN_TP_WL) -
                                                            chn_dv_pkg::tp(r, CHN_TP_PHYWRDATA)));
            sw_enable_last = cycle;
          end
          if ((cmd == CHN_CMD_REFAB || cmd == CHN_CMD_REFPB) && sw_phase == SW_PREP && !sw_sre_seen[c]) begin
            sw_ref_at[c].push_back(cycle);
            sw_ref_ab[c].push_back(cmd == CHN_CMD_REFAB);
          end
          if (cmd == CHN_CMD_SRE && sw_phase == SW_PREP) sw_sre_seen[c] = 1;
          if ((cmd == CHN_CMD_REFAB || cmd == CHN_CMD_REFPB) && sw_arm_at >= 0 && sw_arm_ref_at[c] < 0) begin
            sw_arm_ref_at[c] = cycle;
            sw_arm_ref_ph[c] = ph;
            sw_arm_ref_ab[c] = (cmd == CHN_CMD_REFAB);
          end
          if (c == 0 && cmd == CHN_CMD_MRW && dfi_ma[ph*8+:8] == CHN_MR_FSP) mr16 = 1;
          if (cmd == CHN_CMD_SRE) sre = 1;
          if (c == 0 && cmd == CHN_CMD_MRW && dfi_ma[ph*8+:8] == CHN_MR_FSP && sw_phase == SW_PREP &&
              sw_cur.t_sre >= 0)
            sw_cur.t_fsp_op = cycle;
          if (c == 0 && cmd == CHN_CMD_SRX && sw_phase == SW_RELOCKED) sw_cur.t_srx = cycle;
          if (c == 0 && cmd == CHN_CMD_ZQLATCH) zq = 1;
          if (cmd inside {CHN_CMD_ACT, CHN_CMD_RD, CHN_CMD_WR, CHN_CMD_PRE}) queue_cmd = 1;
        end
      end

      // Arming from the probe
      if (probe_armed === 1'b1 && !sw_armed_q) watch_arm();
      sw_armed_q = (probe_armed === 1'b1);

      // Note who asked last, and take that as the source of a switch when the sequencer takes it
      if (probe_req_software === 1'b1) sw_last_by_software = 1'b1;
      else if (probe_req_governor === 1'b1) sw_last_by_software = 1'b0;
      if (probe_own === 1'b1 && !sw_own_q) sw_next_by_software = sw_last_by_software;
      sw_own_q = (probe_own === 1'b1);

      case (sw_phase)
        SW_IDLE:
          if (mr16) begin
            sw_cur = '{default: -1};
            sw_cur.t_prep = cycle;
            sw_cur.from_rate = rate0;
            for (int c = 0; c < NC; c++) begin
              sw_ref_at[c].delete();
              sw_ref_ab[c].delete();
              sw_sre_seen[c] = 0;
            end
            sw_cur.by_software = PROBE_ON ? sw_next_by_software : (sw_request_target >= 0);
            sw_phase = SW_PREP;
            if (!PROBE_ON) report_error("blackout: a switch started, but a netlist has no sequencer probe to measure it");
            if (sw_watch_ready) sw_watch_start();
          end
        SW_PREP: begin
          if (sre && sw_cur.t_sre < 0) sw_cur.t_sre = cycle;
          if (sre) sw_cur.t_sre_last = cycle;
          if (dfi_init_start[0] === 1'b1 && !sw_init_q) begin
            if (sw_cur.t_sre < 0) sw_cur.t_sre = cycle;
            sw_cur.t_init = cycle;
            sw_relocked = '0;
            sw_cur.to_rate = int'(dfi_frequency[1:0]);
            sw_phase = SW_HANDSHAKE;
          end
        end
        // The channels relock on their own, and the switch waits for the slower one
        SW_HANDSHAKE: begin
          for (int c = 0; c < NC; c++)
            if (dfi_init_complete[c] === 1'b1 && !sw_complete_q[c] && !sw_relocked[c]) begin
              sw_relocked[c] = 1'b1;
              sw_cur.t_relock = cycle;
            end
          if (&sw_relocked) sw_phase = SW_RELOCKED;
        end
        SW_RELOCKED:
          if (zq) begin
            sw_cur.t_zq = cycle;
            sw_phase = SW_LATCHED;
          end
        SW_SWAPPED: begin
          if (probe_done === 1'b1 && sw_cur.counter < 0) sw_cur.counter = longint'(probe_blackout);
          if (queue_cmd && sw_cur.t_first < 0) sw_cur.t_first = cycle;
          if (sw_cur.t_first >= 0 || cycle > sw_cur.t_swap + SW_FIRST_WAIT) begin
            watch_judge(sw_cur);

            // A software switch goes to a requested target, and the latest one ends the requests
            if (sw_cur.by_software) begin
              automatic int hit[$] = sw_targets.find_last_index(x) with (x == sw_cur.to_rate);
              if (hit.size() == 0)
                report_error($sformatf("software switch went to rate %0d, which was not requested", sw_cur.to_rate));
              else if (hit[0] == sw_targets.size() - 1) begin
                sw_targets.delete();
                sw_request_target = -1;
              end else begin
                for (int k = 0; k <= hit[0]; k++) void'(sw_targets.pop_front());
              end
            end
            switches.push_back(sw_cur);
            sw_last_swap = sw_cur.t_swap;
            sw_arm_at = -1;
            sw_watch = 0;
            sw_phase = SW_IDLE;
          end
        end
        default: ;
      endcase

      // Swap from the probe, which closes the blackout
      if (probe_swap === 1'b1 && sw_phase != SW_IDLE && sw_phase != SW_SWAPPED) begin
        sw_cur.t_swap = cycle + PROBE_LEAD;
        sw_cur.t_arm = sw_arm_at;
        sw_cur.counter = -1;
        if (sw_phase != SW_LATCHED)
          report_error($sformatf("blackout: swap at cycle %0d before the DFI showed the handshake, SRX and ZQLATCH (watch phase %0d)",
                                 cycle, sw_phase));
        if (sw_arm_at < 0 || sw_arm_at < sw_cur.t_prep)
          report_error($sformatf("blackout: swap at cycle %0d without arming since the preparation at cycle %0d",
                                 cycle, sw_cur.t_prep));
        watch_blackout(sw_cur);
        if (probe_done === 1'b1) sw_cur.counter = longint'(probe_blackout);
        if (sw_trace)
          $display("[%0t] watch: swap at cycle %0d, sequencer blackout %0d, done %b", $time, sw_cur.t_swap, probe_blackout,
                   probe_done);
        sw_phase = SW_SWAPPED;
      end
    end
    sw_init_q = (dfi_init_start[0] === 1'b1);
    for (int c = 0; c < NC; c++) sw_complete_q[c] = (dfi_init_complete[c] === 1'b1);
  end

  // Counter clears as written on the APB, so that the watch knows what CNT_BLACKOUT_MAX holds
  always @(posedge pclk)
    if (rst_n && psel && penable && pready && pwrite && !pslverr && paddr == CHN_REG_CNT_CTRL && pwdata[0])
      sw_cnt_max = 0;

  // CNT_BLACKOUT_MAX against the longest blackout that the watch measured since the last clear,
  // once the watch has closed the switch that the caller waits for
  task automatic check_blackout_counter(string who, int switches_before);
    bit [31:0] v;
    longint t0 = cycle;
    while ((sw_phase != SW_IDLE || switches.size() <= switches_before) && cycle - t0 < 20000) @(posedge clk);
    if (switches.size() <= switches_before) begin
      report_error($sformatf("%s: the watch saw no switch", who));
      return;
    end
    u_apb.rd(CHN_REG_CNT_BLACKOUT_MAX, v);
    $display("[%0t] %s: CNT_BLACKOUT_MAX %0d cycles, watch %0d since the last clear, last switch %0d against %0d",
             $time, who, v, sw_cnt_max, switches[$].blackout, switches[$].limit);
    if (longint'(v) != sw_cnt_max)
      report_error($sformatf("%s: CNT_BLACKOUT_MAX %0d, the watch measured at most %0d since the last clear", who, v,
                             sw_cnt_max));
  endtask

  // Summary of every switch of the test
  function automatic void watch_summary();
    if (switches.size() == 0) return;
    $display("watch: %0d switches, longest blackout %0d cycles, %0d figures over their limit (%0d over the bound), %0d counter mismatches",
             switches.size(), sw_blackout_max, sw_budget_misses, sw_bound_breaks, sw_counter_mismatches);
    if (sw_mission_checked > 0)
      $display("watch: %0d switches held to the mission's budget, least spare %0d cycles", sw_mission_checked,
               sw_mission_spare_min);
    if (sw_bound_checked > 0)
      $display("watch: %0d switches with a relock below tFC held to the bound, least spare %0d cycles",
               sw_bound_checked, sw_bound_spare_min);
    if (sw_dfi_checked > 0)
      $display("watch: %0d readings from the DFI alone held to the same limits, least spare %0d cycles",
               sw_dfi_checked, sw_dfi_spare_min);
    if (sw_allowed > 0)
      $display("watch: %0d switches with refresh before self-refresh entry inside the blackout, held to their limit plus its time",
               sw_allowed);
  endfunction

  function automatic int count_switches(bit by_software);
    int n = 0;
    foreach (switches[i]) if (switches[i].by_software == by_software) n++;
    return n;
  endfunction

  // Software switch request; the watch attributes the next switch to it
  task automatic request_switch(int target);
    $display("[%0t] software: switch request to rate code %0d", $time, target);
    sw_request_target = target;
    sw_targets.push_back(target);
    u_apb.wr(CHN_REG_SWITCH, 32'(target) | 32'h100);
  endtask

  // Wait until no switch runs, by the DFI watch and STATUS
  task automatic wait_switch_idle(int limit, string what);
    bit [31:0] status;
    longint t0 = cycle;
    forever begin
      u_apb.rd(CHN_REG_STATUS, status);
      if (!status[CHN_ST_SWITCH_BUSY] && !status[10] && sw_phase == SW_IDLE) break;
      if (cycle - t0 > limit) begin
        report_error($sformatf("%s: switch still busy after %0d cycles (STATUS 0x%08h, watch phase %0d)",
                               what, limit, status, sw_phase));
        return;
      end
    end
  endtask

  // Lines of a burst and their channels under the map that the test programmed
  function automatic int watch_channel(bit [35:0] addr, bit [31:0] ch_mask);
    bit [29:0] line = addr[35:6];
    if (NC == 1) return 0;
    return ^(line & ch_mask[29:0]);
  endfunction

  // Switches at every pair of rates with the PHY relocking well below tFC, held to the mission's
  // budget. The test runs with a short relock range, so the mission's budget is missed by design
  // and each switch must still keep the bound for any relock.
  task automatic test_switch_fast_relock();
    int targets[6] = '{CHN_RATE_3200, CHN_RATE_1600, CHN_RATE_6400, CHN_RATE_1600, CHN_RATE_3200, CHN_RATE_6400};
    bit seen[3][3];
    int first = switches.size();
    $display("[%0t] switch_fast_relock: 6400 -> 3200 -> 1600 -> 6400 -> 1600 -> 3200 -> 6400, relock below tFC",
             $time);
    sw_mission_strict = 1;
    bring_up();
    set_traffic_knobs(2, 90, 16);
    for (int p = 0; p < NP; p++) fill_region(p, region_base(p), 2048);
    wait_idle(200000, "fill");
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);

    // Every other switch starts at rest, so that its blackout starts at arming
    foreach (targets[i]) begin
      int count_before = switches.size();
      if (i % 2 == 0) begin
        random_traffic(12, 40, 0, 0, 2048, 0, 3);
        wait_cycles(150);
      end else begin
        wait_idle(200000, "traffic before a switch at rest");
        wait_cycles(200);
      end
      request_switch(targets[i]);
      wait_switch_idle(40000, "switch_fast_relock");
      check_blackout_counter($sformatf("switch_fast_relock: switch %0d", i), count_before);
      wait_idle(200000, "traffic across the switch");
    end

    // Every ordered pair of rates must have run
    for (int f = 0; f < 3; f++) for (int t = 0; t < 3; t++) seen[f][t] = 0;
    for (int k = first; k < switches.size(); k++) begin
      seen[switches[k].from_rate][switches[k].to_rate] = 1;
      $display("MEASURED switch_fast_relock %0d->%0d blackout %0d counter %0d relock %0d budget %0d bound %0d",
               switches[k].from_rate, switches[k].to_rate, switches[k].blackout, switches[k].counter,
               switches[k].relock, switches[k].budget, switches[k].bound);
      if (switches[k].relock >= watch_relock_floor(switches[k].to_rate))
        report_error($sformatf("switch_fast_relock: relock of %0d cycles is not below tFC", switches[k].relock));
    end
    for (int f = 0; f < 3; f++)
      for (int t = 0; t < 3; t++)
        if (f != t && !seen[f][t]) report_error($sformatf("switch_fast_relock: no switch from rate %0d to %0d", f, t));
  endtask
