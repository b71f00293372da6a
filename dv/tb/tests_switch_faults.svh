  // Switch and refresh faults seen at the ports

  // Maintenance of the controller on the DFI per channel: OSCSTART and the MRRs of MR35 and MR36
  // by cycle, controller update windows from the rise of dfi_ctrlupd_req to its fall, and the
  // AR and AW handshakes of every port
  bit sf_on = 0;
  longint sf_osc_at[NC][$];
  int sf_osc_cmd[NC][$];
  longint sf_upd_from[NC][$];
  longint sf_upd_to[NC][$];
  longint sf_sre_at[NC][$];
  int sf_sre_debt[NC][$];
  longint sf_sre_tick_gap[NC][$];
  longint sf_accept_at[$];
  logic [NC-1:0] sf_upd_q = '0;

  // Cycles from SRE on the DFI to the reading of the frozen debt
  localparam int SF_SRE_SETTLE = 4;

  // Results over the run
  int sf_judged = 0;
  int sf_reading_checked = 0;
  longint sf_reading_spare_min = -1;
  int sf_maint_found = 0;

  function automatic void sf_clear();
    for (int c = 0; c < NC; c++) begin
      sf_osc_at[c].delete();
      sf_osc_cmd[c].delete();
      sf_upd_from[c].delete();
      sf_upd_to[c].delete();
      sf_sre_at[c].delete();
      sf_sre_debt[c].delete();
      sf_sre_tick_gap[c].delete();
    end
    sf_accept_at.delete();
  endfunction

  always @(posedge clk) begin
    if (sf_on && rst_n && init_done_seen) begin
      for (int c = 0; c < NC; c++) begin
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          automatic logic [7:0] ma = dfi_ma[(c*2+ph)*8+:8];
          if (cmd == CHN_CMD_OSCSTART || (cmd == CHN_CMD_MRR && (ma == CHN_MR_OSC_LSB || ma == CHN_MR_OSC_MSB))) begin
            sf_osc_at[c].push_back(cycle);
            sf_osc_cmd[c].push_back(cmd == CHN_CMD_OSCSTART ? 0 : int'(ma));
          end
          if (cmd == CHN_CMD_SRE) sf_sre_at[c].push_back(cycle);
        end

        // Take the device model's debt a few cycles into self-refresh, where it is frozen, and
        // the distance from the last interval end before the entry
        if (sf_sre_debt[c].size() < sf_sre_at[c].size() && cycle >= sf_sre_at[c][sf_sre_debt[c].size()] + SF_SRE_SETTLE) begin
          automatic longint at = sf_sre_at[c][sf_sre_debt[c].size()];
          sf_sre_debt[c].push_back(dev_debt(c));
          sf_sre_tick_gap[c].push_back((sw_tick_last[c] >= 0 && sw_tick_last[c] <= at) ? at - sw_tick_last[c] : -1);
        end
        if (dfi_ctrlupd_req[c] === 1'b1 && !sf_upd_q[c]) begin
          sf_upd_from[c].push_back(cycle);
          sf_upd_to[c].push_back(-1);
        end
        if (dfi_ctrlupd_req[c] !== 1'b1 && sf_upd_q[c] && sf_upd_to[c].size() > 0) sf_upd_to[c][$] = cycle - 1;
      end
      for (int p = 0; p < NP; p++)
        if ((s_axi_arvalid[p] && s_axi_arready[p]) || (s_axi_awvalid[p] && s_axi_awready[p]))
          sf_accept_at.push_back(cycle);
    end
    sf_upd_q <= dfi_ctrlupd_req;
  end

  // A request accepted this long before the swap and after arming surely waits in the shadow
  // copy at the swap, whatever the latency of its port
  localparam int SF_SHADOW_MARGIN = 32;

  function automatic int sf_shadow_requests(watch_switch_t s);
    int n = 0;
    foreach (sf_accept_at[i])
      if (sf_accept_at[i] >= s.t_arm && sf_accept_at[i] <= s.t_swap - SF_SHADOW_MARGIN) n++;
    return n;
  endfunction

  // Judge the last switch that the watch closed. No oscillator command and no controller update
  // window may fall from the start of the blackout to the first queue command at the new rate,
  // or to the swap where the shadow copy held no request. Where it held one, the reading from
  // the last data enable to the first queue command is held to the watch's limit for the
  // switch, as the Frequency switch section asks, however far after the swap that command comes.
  function automatic void sf_judge(string who);
    watch_switch_t s = switches[$];
    longint start = s.t_swap - s.blackout;
    int shadow = sf_shadow_requests(s);
    longint stop = (shadow > 0 && s.t_first >= 0) ? s.t_first : s.t_swap;
    string found = "";
    sf_judged++;
    if (shadow > 0 && s.t_first < 0)
      report_error($sformatf("%s: switch %0d -> %0d: %0d requests waited in the shadow copy, but no queue command came within %0d cycles of the swap",
                             who, s.from_rate, s.to_rate, shadow, SW_FIRST_WAIT));
    for (int c = 0; c < NC; c++) begin
      for (int k = 0; k < sf_osc_at[c].size(); k++)
        if (sf_osc_at[c][k] >= start && sf_osc_at[c][k] <= stop)
          found = {found, $sformatf(" ch%0d %s at +%0d", c, sf_osc_cmd[c][k] == 0 ? "OSCSTART" :
                                    $sformatf("MRR of MR%0d", sf_osc_cmd[c][k]), sf_osc_at[c][k] - start)};
      for (int k = 0; k < sf_upd_from[c].size(); k++)
        if (sf_upd_from[c][k] <= stop && (sf_upd_to[c][k] < 0 || sf_upd_to[c][k] >= start))
          found = {found, $sformatf(" ch%0d controller update from +%0d to %s", c, sf_upd_from[c][k] - start,
                                    sf_upd_to[c][k] < 0 ? "open" : $sformatf("+%0d", sf_upd_to[c][k] - start))};
    end
    $display("[%0t] %s: switch %0d -> %0d, blackout from cycle %0d, swap +%0d, first queue command %s, %0d requests in the shadow copy, DFI reading %0d, limit %0d%s",
             $time, who, s.from_rate, s.to_rate, start, s.t_swap - start,
             s.t_first >= 0 ? $sformatf("+%0d", s.t_first - start) : "none", shadow, s.dfi_reading, s.limit,
             found == "" ? "" : {", maintenance:", found});
    if (found != "") begin
      sf_maint_found++;
      report_error($sformatf("%s: switch %0d -> %0d has controller maintenance from the start of the blackout to the first queue command at the new rate:%s",
                             who, s.from_rate, s.to_rate, found));
    end

    // The DFI reading stands for the blackout only where the blackout starts at the end of the
    // data, as the watch's own reading does
    if (shadow > 0 && s.t_first >= 0 && s.last_data >= s.t_arm - 1 && s.last_data >= s.last_ref) begin
      sf_reading_checked++;
      if (sf_reading_checked == 1 || s.limit - s.dfi_reading < sf_reading_spare_min)
        sf_reading_spare_min = s.limit - s.dfi_reading;
      if (s.dfi_reading > s.limit)
        report_error($sformatf("%s: switch %0d -> %0d: DFI reading %0d cycles from the last data enable to the first queue command, over the limit of %0d (64 + tXSR %0d + relock %0d%s), first queue command %0d cycles after the swap",
                               who, s.from_rate, s.to_rate, s.dfi_reading, s.limit,
                               watch_tp_cycles(s.to_rate, CHN_TP_TXSR), s.relock,
                               s.allow > 0 ? $sformatf(" + %0d of refresh", s.allow) : "", s.t_first - s.t_swap));
    end
  endfunction

  function automatic void sf_summary(string who, int need_readings);
    $display("MEASURED %s %0d switches judged, %0d with maintenance inside, %0d DFI readings held to the limit, least spare %0d cycles",
             who, sf_judged, sf_maint_found, sf_reading_checked, sf_reading_spare_min);
    if (sf_reading_checked < need_readings)
      report_error($sformatf("%s: only %0d switches had requests waiting in the shadow copy behind data at the old rate, %0d needed",
                             who, sf_reading_checked, need_readings));
  endfunction

  // Request a switch, wait for it within a bound and judge it
  task automatic sf_switch(string who, int target, int limit = 20000);
    int count_before = switches.size();
    request_switch(target);
    wait_switch_idle(limit, who);
    check_blackout_counter($sformatf("%s: switch to rate %0d", who, target), count_before);
    if (switches.size() > count_before) sf_judge(who);
  endtask

  // One-line writes on port 0 at random gaps, or reads and writes on every port
  bit sf_feed_on = 0;

  task automatic sf_feed(int gap_min, int gap_max, bit all_ports, int write_pct);
    while (sf_feed_on) begin
      automatic int p = all_ports ? $urandom_range(0, NP - 1) : 0;
      automatic bit is_write = ($urandom_range(0, 99) < write_pct);
      automatic bit [35:0] a = region_base(p) + (36'($urandom_range(0, 1023)) << 6);
      post(make_txn(is_write, p, 8'($urandom_range(0, 3)), a, 8'd1, 3'd5, BURST_INCR));
      wait_cycles($urandom_range(gap_min, gap_max));
    end
  endtask

  // Oscillator runs due throughout: PHY_OSC_INTERVAL 300 with the README's run time of 256
  // cycles, the PHY relocking in 142 cycles (+PHY_RELOCK_MIN and +PHY_RELOCK_MAX), a switch at
  // rest to 1600 MT/s, then switches between 1600 and 3200 MT/s while port 0 writes single lines,
  // so that requests wait in the shadow copy at each swap
  localparam int OB_OSC_INTERVAL = 300;

  task automatic test_switch_osc_blackout();
    string who = "switch_osc_blackout";
    int targets[3] = '{CHN_RATE_3200, CHN_RATE_1600, CHN_RATE_3200};
    $display("[%0t] %s: PHY_OSC_INTERVAL %0d, switch to 1600 MT/s at rest, then switches under single-line writes on port 0",
             $time, who, OB_OSC_INTERVAL);
    bring_up();
    u_apb.wr(CHN_REG_PHY_OSC_INTERVAL, 32'(OB_OSC_INTERVAL));
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    set_traffic_knobs(0, 100, 16);
    sf_clear();
    sf_on = 1;
    wait_cycles(500);
    sf_switch(who, CHN_RATE_1600);
    foreach (targets[i]) begin
      sf_feed_on = 1;
      fork
        sf_feed(8, 24, 0, 100);
      join_none
      wait_cycles(200 + $urandom_range(0, 200));
      sf_switch(who, targets[i]);
      sf_feed_on = 0;
      wait_idle(40000, "writes across the switch");
    end
    sf_on = 0;
    sf_summary(who, 2);
  endtask

  // Controller updates every 200 to 400 cycles, acknowledged 12 to 24 cycles after the request
  // (+PHY_CTRLUPD_ACK_MIN and +PHY_CTRLUPD_ACK_MAX), the PHY relocking in 110 to 160 cycles, and
  // switches between 1600 and 3200 MT/s under light traffic on every port
  localparam int CB_SWITCHES = 6;

  task automatic test_switch_ctrlupd_blackout();
    string who = "switch_ctrlupd_blackout";
    $display("[%0t] %s: PHY_CTRLUPD 200 to 400 cycles, %0d switches under light traffic", $time, who, CB_SWITCHES);
    bring_up();
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    set_traffic_knobs(0, 100, 16);
    sf_clear();
    sf_on = 1;
    sf_feed_on = 1;
    fork
      sf_feed(10, 40, 1, 50);
    join_none
    for (int i = 0; i < CB_SWITCHES; i++) begin
      automatic int period = $urandom_range(200, 400);
      u_apb.wr(CHN_REG_PHY_CTRLUPD, 32'(period));
      wait_cycles(300 + $urandom_range(0, 300));
      $display("[%0t] %s: PHY_CTRLUPD %0d for switch %0d", $time, who, period, i);
      sf_switch(who, i % 2 == 0 ? CHN_RATE_1600 : CHN_RATE_3200);
    end
    sf_feed_on = 0;
    wait_idle(40000, "traffic across the switches");
    sf_on = 0;
    sf_summary(who, CB_SWITCHES / 2);
  endtask

  // Phase of every DFI command and data enable against the rate in force at the PHY, which
  // changes when the PHY relocks, not at the swap. At 3200 MT/s only phase 0 is used, and at
  // 1600 MT/s phase 0 of the cycles of the parity of the first command after the rate changed.
  bit sf_phase_on = 0;
  int sf_phase_rate[NC];
  int sf_parity[NC];
  int sf_phase_faults = 0;
  int sf_exit_cmds = 0;

  initial
    for (int c = 0; c < NC; c++) begin
      sf_phase_rate[c] = -1;
      sf_parity[c] = -1;
    end

  always @(posedge clk) begin
    if (sf_phase_on && rst_n && init_done_seen) begin
      for (int c = 0; c < NC; c++) begin
        automatic int r = watch_rate(c);
        if (r != sf_phase_rate[c]) begin
          sf_phase_rate[c] = r;
          sf_parity[c] = -1;
        end
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          automatic bit enable = dfi_rddata_en[c*2+ph] === 1'b1 || dfi_wrdata_en[c*2+ph] === 1'b1;
          automatic string what = (cmd != CHN_CMD_NOP) ? chn_dv_pkg::cmd_name(cmd) : "data enable";
          automatic string fault = "";
          if (cmd == CHN_CMD_NOP && !enable) continue;
          if (cmd == CHN_CMD_SRX || cmd == CHN_CMD_ZQLATCH) sf_exit_cmds++;
          if (r != CHN_RATE_6400 && ph == 1) fault = "on phase 1";
          else if (r == CHN_RATE_1600) begin
            if (sf_parity[c] < 0) sf_parity[c] = int'(cycle % 2);
            else if (int'(cycle % 2) != sf_parity[c]) fault = "on a cycle without a CK edge";
          end
          if (fault != "") begin
            sf_phase_faults++;
            report_error($sformatf("phase: ch%0d %s %s at %s MT/s in cycle %0d", c, what, fault,
                                   r == CHN_RATE_3200 ? "3200" : "1600", cycle));
          end
        end
      end
    end
  end

  // Rewrite one timing parameter of a profile and the device model's copy of it
  task automatic sf_set_tp(int profile, int index, int value);
    u_apb.wr(prof_reg(profile, CHN_REG_PROF_CTRL), 32'h0);
    u_apb.wr(prof_reg(profile, CHN_REG_PROF_TP + 16'(4 * index)), 32'(value));
    u_apb.wr(prof_reg(profile, CHN_REG_PROF_CTRL), 32'h1);
    chn_dv_pkg::tset[profile][index] = value;
  endtask

  // Profile 0 with a tFC of 293 CK, then with a tXSR of 301 CK, both longer in time than those of
  // the other profiles, so that the sequencer's SRX and ZQLATCH after a switch from 6400 MT/s
  // fall due on a half cycle. The PHY relocks in 20 cycles (+PHY_RELOCK_MIN and +PHY_RELOCK_MAX),
  // so tFC sets the SRX.
  localparam int OP_TFC = 293;
  localparam int OP_TXSR = 301;

  task automatic test_switch_odd_tfc_phase();
    string who = "switch_odd_tfc_phase";
    int tfc_default;
    chn_dv_pkg::ensure_sets();
    tfc_default = chn_dv_pkg::tset[CHN_RATE_6400][CHN_TP_TFC];
    chn_dv_pkg::tset[CHN_RATE_6400][CHN_TP_TFC] = OP_TFC;
    $display("[%0t] %s: profile 0 tFC %0d CK, switches from 6400 to 3200 and to 1600 MT/s, then the same with tXSR %0d CK",
             $time, who, OP_TFC, OP_TXSR);
    bring_up();
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    set_traffic_knobs(0, 100, 16);
    sf_phase_on = 1;
    random_traffic(8, 50, 0, 0, 8192, 0, 3);
    wait_idle(40000, "traffic before the switches");
    sf_switch(who, CHN_RATE_3200);
    sf_switch(who, CHN_RATE_6400);
    sf_switch(who, CHN_RATE_1600);

    // Odd tXSR in place of the odd tFC, written while profile 0 is not in use
    sf_set_tp(CHN_RATE_6400, CHN_TP_TFC, tfc_default);
    sf_set_tp(CHN_RATE_6400, CHN_TP_TXSR, OP_TXSR);
    sf_switch(who, CHN_RATE_6400);
    sf_switch(who, CHN_RATE_3200);
    random_traffic(8, 50, 0, 0, 8192, 0, 3);
    wait_idle(40000, "traffic at 3200 MT/s");
    sf_switch(who, CHN_RATE_6400);
    sf_switch(who, CHN_RATE_1600);
    random_traffic(8, 50, 0, 0, 8192, 0, 3);
    wait_idle(40000, "traffic at 1600 MT/s");
    sf_phase_on = 0;
    $display("MEASURED %s %0d switches, %0d SRX and ZQLATCH commands checked, %0d commands or enables on a wrong phase",
             who, sf_judged, sf_exit_cmds, sf_phase_faults);
    if (sf_exit_cmds < 2 * NC * 4) report_error($sformatf("%s: only %0d SRX and ZQLATCH commands seen", who, sf_exit_cmds));
  endtask

  // Byte address of a line by channel, bank, row and column under the map that bring_up programs
  function automatic bit [35:0] sf_line_addr(int ch, int bank, int row, int col);
    bit [35:0] line;
    int bg = bank >> 2;
    int ba = bank & 3;
    if (NC == 1) line = (36'(row) << 10) | (36'(col) << 4) | 36'(ba << 2) | 36'(bg);
    else line = (36'(row) << 11) | (36'(col) << 5) | 36'(ba << 3) | 36'(ch << 2) | 36'(bg);
    return line << 6;
  endfunction

  // Twelve hot rows spread over both channels and three banks of each, so that every bank holds
  // rows that conflict. Every port keeps bursts of one or two lines open on them.
  localparam int RP_HOT_ROWS = 12;
  bit sf_hot_on = 0;

  function automatic bit [35:0] sf_hot_addr(int k, int col);
    return sf_line_addr(k % NC, ((k / NC) % 3) * 5, 64 + k, col);
  endfunction

  task automatic sf_hot_feed(int depth);
    while (sf_hot_on) begin
      for (int p = 0; p < NP; p++)
        while (ports[p].ar_q.size() + ports[p].aw_q.size() < depth) begin
          automatic bit is_write = $urandom_range(0, 1);
          automatic bit [35:0] a = sf_hot_addr($urandom_range(0, RP_HOT_ROWS - 1), $urandom_range(0, 62));
          post(make_txn(is_write, p, 8'($urandom_range(0, 3)), a, 8'($urandom_range(0, 1) * 2 + 1), 3'd5,
                        BURST_INCR));
        end
      @(posedge clk);
    end
  endtask

  // Sequencer state and the active copies in one chosen cycle
  longint sf_probe_cycle = -1;
  bit sf_probe_armed;
  bit sf_probe_busy[NC];

  always @(posedge clk)
    if (cycle == sf_probe_cycle) begin
      sf_probe_armed = (probe_armed === 1'b1);
      for (int c = 0; c < NC; c++) sf_probe_busy[c] = !ms_active_empty(c);
    end

  // All-bank refresh without MR4 reads, RFM with IMT 2 to 4, MMT 4 to 8 above it, REF_DEC 1 and
  // RFM_DEC equal to IMT, so that an RFM is owed after nearly every ACT of a drain. Each trial
  // rewrites REF_INTERVAL to 500 to 900 cycles, which restarts the debt at zero, and requests a
  // switch 0 to 150 cycles before the first interval ends, so that the debt rises above zero
  // while the switch's drain still has requests and RFM commands to issue.
  localparam int RP_TRIALS = 6;

  task automatic test_switch_rfm_preempt();
    string who = "switch_rfm_preempt";
    int imt = $urandom_range(2, 4);
    int mmt = imt + $urandom_range(4, 8);
    int reached = 0;
    $display("[%0t] %s: all-bank refresh, RFM with IMT %0d and MMT %0d, switches requested just before the first interval ends",
             $time, who, imt, mmt);
    bring_up(0, 0, 1, 0);
    u_apb.wr(CHN_REG_RFM_RAA, 32'(imt | (mmt << 8) | (1 << 16) | (imt << 24)));
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    if (!watch_switch_rules_kept(watch_rate(0)))
      report_error($sformatf("%s: the refresh settings break the switch rules of the Refresh section", who));
    set_traffic_knobs(0, 100, 8);
    sf_hot_on = 1;
    fork
      sf_hot_feed(8);
    join_none
    wait_cycles(1000);

    for (int i = 0; i < RP_TRIALS; i++) begin
      automatic int interval = $urandom_range(500, 900);
      automatic int lead = $urandom_range(0, 150);
      automatic longint tick;
      automatic int count_before = switches.size();
      automatic int target = fm_targets[i % 6];
      u_apb.wr(CHN_REG_REF_INTERVAL, 32'(interval));
      tick = cycle + dev_next_tick(0);
      sf_probe_cycle = tick;

      // The request reaches the sequencer about two pclk periods after the call
      while (cycle + MS_CALL_TO_ACCESS < tick - lead) @(posedge clk);
      $display("[%0t] %s: trial %0d, REF_INTERVAL %0d, first interval ends in cycle %0d, switch to rate %0d requested %0d cycles before it",
               $time, who, i, interval, tick, target, tick - cycle);
      request_switch(target);
      wait_switch_idle(20000, who);
      check_blackout_counter($sformatf("%s: trial %0d", who, i), count_before);
      if (switches.size() > count_before) begin
        automatic watch_switch_t s = switches[$];
        automatic string busy = "";
        automatic bit hit = sf_probe_armed;
        for (int c = 0; c < NC; c++) begin
          busy = {busy, $sformatf(" ch%0d %s", c, sf_probe_busy[c] ? "held requests" : "empty")};
          hit &= sf_probe_busy[c] || NC > 1;
        end
        if (sf_probe_armed && !sf_probe_busy[0] && (NC == 1 || !sf_probe_busy[NC-1])) hit = 0;
        if (hit) reached++;
        $display("MEASURED %s trial %0d %0d->%0d: interval end at arming +%0d, switch %s then, active copies%s, drain %0d cycles, blackout %0d limit %0d, RFM commands so far %0d",
                 who, i, s.from_rate, s.to_rate, tick - s.t_arm, sf_probe_armed ? "armed" : "not armed", busy,
                 s.last_data - s.t_arm, s.blackout, s.limit, rfm_count[0]);
      end
      wait_cycles($urandom_range(200, 400));
    end
    sf_hot_on = 0;
    wait_idle(100000, "hot-row traffic");
    $display("MEASURED %s %0d of %0d trials had the first interval end with the switch armed and requests in an active copy",
             who, reached, RP_TRIALS);
    if (reached == 0)
      report_error($sformatf("%s: no interval ended while a switch drained, so the case was not reached", who));
    for (int c = 0; c < NC; c++)
      if (rfm_count[c] == 0) report_error($sformatf("%s: no RFM command on channel %0d", who, c));
  endtask

  // Per-bank refresh with MR4 code 100, so that intervals are 47 cycles against a tRFCpb of 56,
  // REF_INTERVAL 95 or 94, DEBT_LIMIT 3 and CREDIT 13. These keep every rule of the Refresh
  // section but the switch rule that DEBT_LIMIT be at least the room minus 1 (room 7, threshold
  // -4). At code 100 the urgent threshold of 1 is not above 2, so X and U of W count in full, and
  // power-down and update windows stay off. Before an aimed switch both debts restart at zero
  // with a write of the other REF_INTERVAL, and the idle channels pull refresh in with REFPB.
  // The switch is requested on a REFPB of channel 0 timed so that channel 0 arms at a debt of
  // -3, above the threshold and below -2, where step 4 pays with REFPB, and every channel arms
  // at -3 or below, so that the preparation pays no REFAB. Requests posted after arming wait in
  // the shadow copy. Every switch must complete within a bound, serve them, and keep its
  // refresh before self-refresh entry within the Frequency switch section's count and time.
  localparam int SI_INTERVAL = 95;
  localparam int SI_LIMIT = 3;
  localparam int SI_CREDIT = 13;
  localparam int SI_MR4_INTERVAL = 500;
  localparam int SI_SWITCH_WAIT = 3000;
  localparam int SI_TRIES = 8;
  localparam int SI_ARM_DEBT = -3;
  localparam int SI_ARM_LOW = -5;
  localparam int SI_PULL_WAIT = 3000;

  // A try ends once channel 0 has been pulled in this far past the aim
  localparam int SI_PASSED = SI_ARM_DEBT - 4;

  // A switch at rest goes out with every channel at this debt or below, so that the intervals of
  // its preparation leave the debt below -2 and the preparation pays no REFAB
  localparam int SI_REST_DEBT = -7;

  // Cycles from the end of a REF_INTERVAL write to a settled debt in the device model, cycles
  // after it in which no REF command may show on the DFI, and restarts made at most in a try
  localparam int SI_RESTART_SETTLE = 8;
  localparam int SI_RESTART_AFTER = 2;
  localparam int SI_RESTARTS = 16;

  // Intervals at code 100 are half of REF_INTERVAL
  localparam int SI_TICK = SI_INTERVAL / 2;

  // An interval end this close to the expected arming cycle makes the debt there uncertain,
  // because the request reaches the sequencer 2 to 4 cycles after its pclk edge. An end before
  // arming needs more, because after a REF_INTERVAL write the controller's interval ends trail
  // the device model's by up to 7 cycles.
  localparam int SI_MARGIN = 6;
  localparam int SI_MARGIN_BEFORE = 10;

  // REF_INTERVAL in force, and the cycles from the request to arming for each pair of rates, as
  // measured
  int si_interval = SI_INTERVAL;
  int si_length[3][3];
  int si_reached = 0;
  int si_step4_switches = 0;

  initial
    for (int f = 0; f < 3; f++)
      for (int t = 0; t < 3; t++) si_length[f][t] = -1;

  // Debt of a channel at arming for a request now that arms length cycles later, from the
  // device model's interval timer. The preparation pulls nothing in and pays only from a debt
  // of -2 or more, so every interval that ends before arming adds one. Also gives the distance
  // from the arming cycle to the nearest interval end at or before it and after it.
  function automatic int si_debt_at_arm(int c, int length, output int gap_before, output int gap_after);
    int next = dev_next_tick(c);
    int ticks = 0;
    gap_before = SI_TICK;
    gap_after = SI_TICK;
    if (next < 0) return dev_debt(c);
    for (int t = next; t <= length + SI_TICK; t += SI_TICK) begin
      if (t <= length) begin
        ticks++;
        if (length - t < gap_before) gap_before = length - t;
      end else if (t - length < gap_after) gap_after = t - length;
    end
    return dev_debt(c) + ticks;
  endfunction

  // Wait for the idle pull-in to issue a REFPB on channel 0. The request goes out in the cycle in
  // which the device model shows the debt one lower, because the next REFPB of the pull-in is at
  // least tpbR2pbR (36 cycles) away, later than the sequencer takes the request, and so the debt
  // at arming follows from the intervals alone. With a length to aim at, only a REFPB after which
  // channel 0 comes to SI_ARM_DEBT at arming, with no interval end near arming, and every other
  // channel to SI_ARM_DEBT or below, will do. Without one, every channel must be at SI_REST_DEBT
  // or below.
  task automatic si_wait_pull_in(int length, output bit hit, output int expected);
    longint t0 = cycle;
    int previous = dev_debt(0);
    hit = 0;
    expected = 0;
    while (!hit && cycle - t0 < SI_PULL_WAIT) begin
      @(posedge clk);
      if (dev_debt(0) == previous - 1 && all_idle(NP)) begin
        int gap_before;
        int gap_after;
        if (length < 0) begin
          hit = 1;
          for (int c = 0; c < NC; c++)
            if (dev_debt(c) > SI_REST_DEBT) hit = 0;
        end else begin
          expected = si_debt_at_arm(0, length, gap_before, gap_after);
          hit = expected == SI_ARM_DEBT && gap_before > SI_MARGIN_BEFORE && gap_after > SI_MARGIN;
          for (int c = 1; c < NC; c++)
            if (si_debt_at_arm(c, length + SI_MARGIN, gap_before, gap_after) > SI_ARM_DEBT) hit = 0;
        end
      end
      previous = dev_debt(0);
      if (length >= 0 && dev_debt(0) < SI_PASSED) break;
    end
  endtask

  // Count of the debt kept apart from the device model's over each try of an aim, from the REF
  // commands on the DFI and an interval every SI_TICK cycles from the model's next interval end
  // at the start. The model takes a REF command one cycle after the DFI shows it, so only a
  // difference that lasts longer than SI_COUNT_LAG cycles fails.
  localparam int SI_COUNT_LAG = 2;
  bit si_count_on = 0;
  int si_count[NC];
  longint si_count_tick[NC];
  int si_count_refs[NC];
  int si_count_off[NC];
  longint si_count_cycles = 0;

  // Latest cycles with a REF command on the DFI of any channel
  longint si_ref_at[$];

  always @(posedge clk)
    for (int c = 0; c < NC; c++)
      for (int ph = 0; ph < 2; ph++)
        if (dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_REFPB || dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_REFAB) begin
          si_ref_at.push_back(cycle);
          if (si_ref_at.size() > 16) void'(si_ref_at.pop_front());
        end

  function automatic void si_count_start();
    for (int c = 0; c < NC; c++) begin
      si_count[c] = dev_debt(c);
      si_count_tick[c] = cycle + longint'(dev_next_tick(c));
      si_count_refs[c] = rd_refpb[c] + 16 * rd_refab[c];
      si_count_off[c] = 0;
    end
    si_count_on = 1;
  endfunction

  always @(posedge clk) begin
    if (si_count_on) begin
      si_count_cycles++;
      for (int c = 0; c < NC; c++) begin
        automatic int refs = rd_refpb[c] + 16 * rd_refab[c];
        if (cycle >= si_count_tick[c]) begin
          si_count[c]++;
          si_count_tick[c] += SI_TICK;
        end
        si_count[c] -= refs - si_count_refs[c];
        si_count_refs[c] = refs;
        si_count_off[c] = (dev_debt(c) != si_count[c]) ? si_count_off[c] + 1 : 0;
        if (si_count_off[c] == SI_COUNT_LAG + 1)
          report_error($sformatf("switch_refpb_short_interval: ch%0d device model debt %0d for %0d cycles against %0d from the REF commands on the DFI and the intervals",
                                 c, dev_debt(c), si_count_off[c], si_count[c]));
      end
    end
  end

  // Restart both counts of the debt at zero while idle, because an interval that ends just
  // before an earlier SRE can leave the device model's count one above the controller's, then
  // wait for the REFPB of the idle pull-in that leads to the aim. A try ends where the pull-in
  // passes the aim, or where an urgent REFAB at a debt of 1 takes the debt below it.
  task automatic si_aim(string who, int i, int length, output bit hit, output int expected);
    int tries = 0;
    int restarts;
    bit clear;
    longint t0;
    hit = 0;
    expected = 0;
    while (!hit && tries < SI_TRIES) begin
      tries++;
      wait_idle(40000, "traffic before an aimed switch");

      // Wait for the pull-in to reach minus CREDIT, where the REFPB of every channel follow the
      // same interval ends
      t0 = cycle;
      while (cycle - t0 < 2 * SI_PULL_WAIT) begin
        automatic bit low = 1;
        for (int c = 0; c < NC; c++)
          if (dev_debt(c) > -SI_CREDIT) low = 0;
        if (low) break;
        @(posedge clk);
      end

      // Restart with one write of the other REF_INTERVAL as soon as every channel has shown a REF
      // command on the DFI, so that the next REFPB of the pull-in, tpbR2pbR later, comes after
      // the APB transfer. The register file can take the write some cycles before the transfer
      // ends, where the device model restarts, so a REF command on the DFI during the transfer
      // can count after the restart in the controller and before it in the model. The restart is
      // then made again, a random number of cycles later.
      restarts = 0;
      do begin
        longint trigger;
        longint write_end;
        int seen[NC];
        restarts++;
        wait_cycles($urandom_range(0, SI_TICK - 1));
        for (int c = 0; c < NC; c++) seen[c] = rd_refpb[c] + rd_refab[c];
        t0 = cycle;
        while (cycle - t0 < 4 * SI_TICK) begin
          automatic bit every = 1;
          for (int c = 0; c < NC; c++)
            if (rd_refpb[c] + rd_refab[c] == seen[c]) every = 0;
          if (every) break;
          @(posedge clk);
        end
        trigger = si_ref_at.size() > 0 ? si_ref_at[$] : cycle;
        si_interval = (si_interval == SI_INTERVAL) ? SI_INTERVAL - 1 : SI_INTERVAL;
        u_apb.wr(CHN_REG_REF_INTERVAL, 32'(si_interval));
        write_end = cycle;
        wait_cycles(SI_RESTART_SETTLE);
        clear = 1;
        foreach (si_ref_at[k])
          if (si_ref_at[k] > trigger && si_ref_at[k] <= write_end + SI_RESTART_AFTER) clear = 0;
      end while (!clear && restarts < SI_RESTARTS);
      if (!clear) begin
        $display("[%0t] %s: switch %0d, try %0d ends with a REF command during each of %0d restarts of the debt", $time, who, i,
                 tries, restarts);
        continue;
      end
      $display("[%0t] %s: switch %0d, try %0d, debt restarted at %0d and %0d (%0d writes), waiting for the pull-in REFPB that leads to %0d at arming %0d cycles after the request",
               $time, who, i, tries, dev_debt(0), dev_debt(NC - 1), restarts, SI_ARM_DEBT, length);
      si_count_start();
      si_wait_pull_in(length, hit, expected);
      si_count_on = 0;
      if (!hit)
        $display("[%0t] %s: switch %0d, try %0d ends at debt %0d and %0d without the aim", $time, who, i, tries,
                 dev_debt(0), dev_debt(NC - 1));
    end
  endtask

  // The first switch of each pair of rates goes out at rest and measures the cycles from the
  // request to arming, which the aimed switch of that pair then counts intervals over, because
  // the preparation's mode-register writes run at the old rate. An aimed switch that finds no
  // aim in its tries goes out at rest instead, so that the sequence of rates holds.
  localparam int SI_SWITCHES = 8;

  task automatic test_switch_refpb_short_interval();
    string who = "switch_refpb_short_interval";
    int targets[SI_SWITCHES] = '{CHN_RATE_3200, CHN_RATE_6400, CHN_RATE_3200, CHN_RATE_6400, CHN_RATE_3200,
                                 CHN_RATE_1600, CHN_RATE_3200, CHN_RATE_1600};
    bit aimed[SI_SWITCHES] = '{0, 0, 1, 1, 1, 0, 0, 1};
    int aims = 0;
    int aims_found = 0;
    $display("[%0t] %s: per-bank refresh, MR4 code 100, REF_INTERVAL %0d, DEBT_LIMIT %0d, CREDIT %0d, switches during the idle pull-in",
             $time, who, SI_INTERVAL, SI_LIMIT, SI_CREDIT);
    program_profiles();
    program_map();
    program_settings(1, 1, 0, 0);
    si_interval = SI_INTERVAL;
    u_apb.wr(CHN_REG_REF_INTERVAL, 32'(si_interval));
    u_apb.wr(CHN_REG_REF_LIMITS, 32'(SI_LIMIT | (SI_CREDIT << 8)));
    u_apb.wr(CHN_REG_MR4_INTERVAL, 32'(SI_MR4_INTERVAL));
    start_init();
    wait_init_done();
    rd_set_temperature(4);
    begin
      longint t0 = cycle;
      while ((watch_code(0, 0) != 4 || watch_code(NC - 1, 0) != 4) && cycle - t0 < 4 * SI_MR4_INTERVAL) @(posedge clk);
      if (watch_code(0, 0) != 4 || watch_code(NC - 1, 0) != 4)
        report_error($sformatf("%s: MR4 code 100 not in force", who));
    end
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    set_traffic_knobs(0, 100, 16);
    sf_clear();
    sf_on = 1;
    rd_count_on = 1;

    for (int i = 0; i < SI_SWITCHES; i++) begin
      automatic int count_before = switches.size();
      automatic int from = watch_rate(0);
      automatic int length = si_length[from][targets[i]];
      automatic longint t0;
      automatic longint asked;
      automatic chn_axi_txn shadow[$];
      automatic bit aim_on = 0;
      automatic bit rest_on = 0;
      automatic int expected = 0;
      automatic string debts = "";

      // The sequence of targets never repeats the rate in force, which would complete at once
      if (targets[i] == from) begin
        report_error($sformatf("%s: switch %0d to rate %0d, which is already in force", who, i, targets[i]));
        break;
      end

      // Request on a REFPB of the pull-in, aimed or at rest
      if (aimed[i]) begin
        aims++;
        if (length < 0)
          report_error($sformatf("%s: switch %0d, no switch from rate %0d to %0d measured before it", who, i, from,
                                 targets[i]));
        else si_aim(who, i, length, aim_on, expected);
        if (aim_on) aims_found++;
        else $display("[%0t] %s: switch %0d, no REFPB of the idle pull-in led to a debt of %0d at arming in %0d tries, so it goes out at rest",
                      $time, who, i, SI_ARM_DEBT, SI_TRIES);
      end
      if (!aim_on) begin
        wait_idle(40000, "traffic before a switch at rest");
        si_wait_pull_in(-1, rest_on, expected);
        if (!rest_on)
          $display("[%0t] %s: switch %0d, no REFPB of the idle pull-in with every channel at a debt of %0d or below in %0d cycles",
                   $time, who, i, SI_REST_DEBT, SI_PULL_WAIT);
      end
      $display("[%0t] %s: switch %0d to rate %0d %s at debt %0d and %0d%s", $time, who, i, targets[i],
               aim_on ? "aimed" : "at rest", dev_debt(0), dev_debt(NC - 1),
               aim_on ? $sformatf(", %0d expected on channel 0 at arming", expected) : "");
      asked = cycle;
      request_switch(targets[i]);

      // Requests that enter the shadow copy
      while (probe_armed !== 1'b1 && cycle - asked < SI_SWITCH_WAIT) @(posedge clk);
      if (probe_armed !== 1'b1) begin
        report_error($sformatf("%s: switch %0d to rate %0d not armed %0d cycles after the request", who, i, targets[i],
                               SI_SWITCH_WAIT));
        finish_test();
      end

      // Only a preparation that paid no REFAB gives the length of its pair of rates
      if (aim_on || rest_on) si_length[from][targets[i]] = int'(cycle - asked);
      @(posedge clk);
      for (int c = 0; c < NC; c++) debts = {debts, $sformatf(" %0d", sw_arm_debt[c])};
      $display("[%0t] %s: switch %0d armed %0d cycles after the request%s, debt at arming%s", $time, who, i, cycle - 1 - asked,
               length >= 0 ? $sformatf(" (%0d expected)", length) : "", debts);
      if (aim_on) begin
        if (sw_arm_debt[0] >= SI_ARM_LOW && sw_arm_debt[0] <= SI_ARM_DEBT) si_reached++;
        else
          $display("[%0t] %s: switch %0d to rate %0d armed at a debt of %0d on channel 0, not %0d to %0d, so its aim missed",
                   $time, who, i, targets[i], sw_arm_debt[0], SI_ARM_LOW, SI_ARM_DEBT);
      end
      for (int p = 0; p < NP; p++) begin
        shadow.push_back(make_txn(0, p, 8'd1, region_base(p) + 36'h40 * p, 8'd1, 3'd5, BURST_INCR));
        post(shadow[$]);
      end

      // Bound the wait, because a switch that loops on REFPB never ends
      t0 = cycle;
      while (cycle - t0 < SI_SWITCH_WAIT && !(sw_phase == SW_IDLE && switches.size() > count_before)) @(posedge clk);
      if (switches.size() <= count_before) begin
        report_error($sformatf("%s: switch %0d to rate %0d not complete %0d cycles after arming (watch phase %0d), %0d refresh commands on channel 0 since the request, device debt %0d",
                               who, i, targets[i], SI_SWITCH_WAIT, sw_phase, sw_ref_at[0].size(), dev_debt(0)));
        foreach (shadow[k])
          if (!shadow[k].done) report_error($sformatf("%s: read on port %0d in the shadow copy not served", who, k));
        finish_test();
      end
      wait_switch_idle(2000, who);
      check_blackout_counter($sformatf("%s: switch %0d", who, i), count_before);
      wait_idle(20000, "reads in the shadow copy");

      // Check that the reads waited in the shadow copy and were served
      if (sf_shadow_requests(switches[$]) < NP)
        report_error($sformatf("%s: switch %0d, only %0d of the %0d reads posted after arming were taken into the shadow copy",
                               who, i, sf_shadow_requests(switches[$]), NP));
      foreach (shadow[k])
        if (!shadow[k].done) report_error($sformatf("%s: switch %0d, read on port %0d in the shadow copy not served", who, i, k));
      sf_judge_step4(who, i, aim_on);
    end
    sf_on = 0;
    rd_count_on = 0;
    $display("MEASURED %s device model debt compared with the DFI over %0d cycles of aims", who, si_count_cycles);
    if (aims > 0 && si_count_cycles == 0)
      report_error($sformatf("%s: the device model's debt was never compared with the DFI", who));
    $display("MEASURED %s %0d of %0d aimed switches found their aim, %0d armed at a debt of %0d to %0d on channel 0, %0d with REFPB of step 4 inside the blackout",
             who, aims_found, aims, si_reached, SI_ARM_LOW, SI_ARM_DEBT, si_step4_switches);
    if (si_reached == 0)
      report_error($sformatf("%s: none of the %0d aimed switches armed at a debt of %0d to %0d on channel 0, so the case was not reached",
                             who, aims, SI_ARM_LOW, SI_ARM_DEBT));
    if (si_step4_switches == 0)
      report_error($sformatf("%s: no aimed switch had REFPB before self-refresh entry inside the blackout", who));
    rd_check_counts(who, SI_LIMIT, SI_CREDIT);
  endtask

  // Refresh commands of step 4 of the last switch, from the start of its blackout to each
  // channel's SRE, against the Frequency switch section: with PER_BANK set at most one REFAB and
  // max(0, room - DEBT_LIMIT - 3) + K + E REFPB, where K, the intervals that end on the channel
  // meanwhile, is at most one more than the wait for SRE over P, and E is below K. A channel that
  // entered self-refresh before the blackout started, where the other channel's data ended
  // later, waited for no refresh inside it, so its SRE is looked for from arming on. The debt at
  // that SRE must be at most the self-refresh threshold, DEBT_LIMIT minus the room.
  function automatic void sf_judge_step4(string who, int i, bit aimed);
    watch_switch_t s = switches[$];
    longint start = s.t_swap - s.blackout;
    int room = watch_room(s.to_rate);
    int limit = int'(snoop_ref_limits[3:0]);
    int period = watch_ref_period();
    bit step4 = 0;
    for (int c = 0; c < NC; c++) begin
      automatic int refab = 0;
      automatic int refpb = 0;
      automatic longint sre = -1;
      automatic int sre_index = -1;
      automatic longint wait_sre;
      automatic int intervals;
      automatic int most;
      for (int k = 0; k < sf_sre_at[c].size(); k++)
        if (sf_sre_at[c][k] >= s.t_arm && sre < 0) begin
          sre = sf_sre_at[c][k];
          sre_index = k;
        end
      for (int k = 0; k < sw_ref_at[c].size(); k++)
        if (sw_ref_at[c][k] > start && (sre < 0 || sw_ref_at[c][k] < sre)) begin
          if (sw_ref_ab[c][k]) refab++;
          else refpb++;
        end
      wait_sre = (sre > start) ? sre - start : 0;
      intervals = 1 + int'(wait_sre / period);
      most = ((room - limit - 3 > 0) ? room - limit - 3 : 0) + intervals + (intervals - 1);
      if (c == 0 && refpb > 0) step4 = 1;
      $display("MEASURED %s switch %0d %0d->%0d ch%0d: %0d REFAB and %0d REFPB from the blackout start to SRE %s, at most 1 and %0d; blackout %0d limit %0d (refresh allowance %0d)",
               who, i, s.from_rate, s.to_rate, c, refab, refpb,
               sre < 0 ? "(none)" : (sre > start ? $sformatf("at +%0d", sre - start) : $sformatf("%0d cycles before it", start - sre)),
               most, s.blackout, s.limit, s.allow);
      if (sre < 0) report_error($sformatf("%s: switch %0d, no SRE on channel %0d after arming", who, i, c));

      // Check the debt at SRE against the self-refresh threshold of step 4. The controller's
      // count can trail the model's by one just after an interval end.
      if (sre >= 0 && sre_index < sf_sre_debt[c].size()) begin
        automatic int threshold = limit - ((room > 15) ? 15 : room);
        automatic longint gap = sf_sre_tick_gap[c][sre_index];
        automatic int allowed = threshold + ((gap >= 0 && gap <= SW_TICK_PHASE) ? 1 : 0);
        $display("MEASURED %s switch %0d ch%0d: debt %0d at SRE, self-refresh threshold %0d (%0d allowed, last interval end %s)",
                 who, i, c, sf_sre_debt[c][sre_index], threshold, allowed,
                 gap < 0 ? "not seen" : $sformatf("%0d cycles before", gap));
        if (sf_sre_debt[c][sre_index] > allowed)
          report_error($sformatf("%s: switch %0d, SRE on channel %0d at a debt of %0d, above the self-refresh threshold %0d of step 4 (DEBT_LIMIT %0d, room %0d), with %0d REFPB and %0d REFAB after the blackout start",
                                 who, i, c, sf_sre_debt[c][sre_index], threshold, limit, room, refpb, refab));
      end else if (sre >= 0)
        report_error($sformatf("%s: switch %0d, no debt taken at the SRE of channel %0d", who, i, c));
      if (refab > 1 || refpb > most)
        report_error($sformatf("%s: switch %0d, %0d REFAB and %0d REFPB on channel %0d before SRE inside the blackout, at most 1 and %0d",
                               who, i, refab, refpb, c, most));
    end
    if (aimed && step4) si_step4_switches++;
  endfunction

  // MR4 code 101 aimed at the read whose data comes just after an urgent tick. The device model
  // reports code 011, except for one MR4 read at a time: the one whose data, by the latency
  // learned from the reads before on the same phase, comes 1 to MA_AIM_SPAN - 1 cycles after the
  // interval end that takes the debt to the level at which refresh turns urgent. Saturating
  // traffic postpones every refresh to that level, so it is learned as the highest debt that an
  // interval end leaves in the first MA_LEARN cycles, long enough for the debt to climb there
  // from minus CREDIT. Later reads report 011 again.
  // Everything is sampled on the falling edge, between the device model's steps, in the device
  // model's cycles.
  localparam int MA_AIM_SPAN = 7;
  localparam int MA_HIT_SPAN = 8;
  localparam int MA_FAST_CODE = 5;
  localparam int MA_TRIALS = 4;
  localparam int MA_TRIAL_CYCLES = 2500;
  localparam int MA_LEARN = 3000;

  // A new code applies from the third cycle after its data
  localparam int MA_APPLY = 3;

  // The device model counts a REF command when it shows on the DFI, one cycle after the
  // controller issues it, so a debt one above the limit for one cycle is that lag
  localparam int MA_DFI_LAG = 1;

  bit ma_on = 0;
  int ma_limit = 8;
  int ma_urgent = -1;
  bit ma_learning = 0;
  int ma_latency[NC][2];
  int ma_mrr_phase[NC];
  longint ma_mrr_now[NC];
  bit ma_aimed[NC];
  longint ma_aim_tick[NC];
  longint ma_code_at_q[NC];
  longint ma_tick_q[NC];
  int ma_tick_debt[NC];
  int ma_over_run[NC];
  int ma_debt_max[NC];
  int ma_over_events = 0;
  int ma_over_longest = 0;
  int ma_aims = 0;
  int ma_hits = 0;
  int ma_reads = 0;

  initial
    for (int c = 0; c < NC; c++) begin
      ma_latency[c][0] = -1;
      ma_latency[c][1] = -1;
      ma_mrr_now[c] = -1;
      ma_aimed[c] = 0;
      ma_code_at_q[c] = -1;
      ma_tick_q[c] = -1;
      ma_tick_debt[c] = 0;
      ma_over_run[c] = 0;
      ma_debt_max[c] = 0;
    end

  // Device model of a channel by number
  function automatic longint ma_now(int c);
    if (c == 0) return longint'(g_ch[0].u_phy.cycle) - 1;
    return longint'(g_ch[NC-1].u_phy.cycle) - 1;
  endfunction

  function automatic longint ma_code_at(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.guard_code_at;
    return g_ch[NC-1].u_phy.u_device.guard_code_at;
  endfunction

  function automatic void ma_set_code(int c, int code);
    if (c == 0) begin
      if (g_ch[0].u_phy.u_device.mr4_value[2:0] != 3'(code)) g_ch[0].u_phy.u_device.set_mr(CHN_MR_REFRESH, code);
    end else begin
      if (g_ch[NC-1].u_phy.u_device.mr4_value[2:0] != 3'(code)) g_ch[NC-1].u_phy.u_device.set_mr(CHN_MR_REFRESH, code);
    end
  endfunction

  always @(negedge clk) begin
    if (ma_on && rst_n && init_done_seen) begin
      for (int c = 0; c < NC; c++) begin
        automatic longint now = ma_now(c);
        automatic int debt = watch_debt(c);
        automatic longint code_at = ma_code_at(c);
        automatic longint tick = dev_tick_at(c);
        automatic bit mrr = 0;
        automatic int mrr_phase = 0;

        // Debt against DEBT_LIMIT
        if (debt > ma_debt_max[c]) ma_debt_max[c] = debt;
        ma_over_run[c] = (debt > ma_limit) ? ma_over_run[c] + 1 : 0;
        if (ma_over_run[c] > ma_over_longest) ma_over_longest = ma_over_run[c];
        if (ma_over_run[c] == MA_DFI_LAG + 1) begin
          ma_over_events++;
          report_error($sformatf("mr4_faster_debt: ch%0d refresh debt %0d above DEBT_LIMIT %0d for more than %0d cycle, from device cycle %0d",
                                 c, debt, ma_limit, MA_DFI_LAG, now - MA_DFI_LAG));
        end

        // Interval ends and the debt they leave
        if (tick != ma_tick_q[c]) begin
          ma_tick_q[c] = tick;
          ma_tick_debt[c] = debt;
          if (ma_learning && debt > ma_urgent) ma_urgent = debt;
        end

        // Data of an MR4 read: the device model takes the new code three cycles after it
        if (code_at != ma_code_at_q[c] && code_at >= 0 && code_at <= now + 4 && ma_mrr_now[c] >= 0) begin
          automatic longint data = code_at - MA_APPLY;
          ma_reads++;
          if (ma_latency[c][ma_mrr_phase[c]] < 0) begin
            ma_latency[c][ma_mrr_phase[c]] = int'(data - ma_mrr_now[c]);
            $display("[%0t] mr4_faster_debt: ch%0d MR4 data %0d cycles after its MRR on phase %0d", $time, c,
                     ma_latency[c][ma_mrr_phase[c]], ma_mrr_phase[c]);
          end
          if (ma_aimed[c]) begin
            automatic bit hit = data >= ma_tick_q[c] && data - ma_tick_q[c] <= MA_HIT_SPAN && ma_tick_debt[c] == ma_urgent;
            if (hit) ma_hits++;
            $display("[%0t] mr4_faster_debt: ch%0d code %0d returned in device cycle %0d, %0d cycles after the interval end that left the debt at %0d%s",
                     $time, c, MA_FAST_CODE, data, data - ma_tick_q[c], ma_tick_debt[c], hit ? ", aimed case reached" : "");
            ma_aimed[c] = 0;
          end
          ma_mrr_now[c] = -1;
        end
        ma_code_at_q[c] = code_at;

        // An MR4 read on the DFI now is taken by the device model in the next cycle
        for (int ph = 0; ph < 2; ph++)
          if (dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_MRR && dfi_ma[(c*2+ph)*8+:8] == CHN_MR_REFRESH) begin
            mrr = 1;
            mrr_phase = ph;
          end
        if (mrr) begin
          automatic bit aim = 0;
          automatic longint next_tick = now + longint'(dev_next_tick(c));
          ma_mrr_now[c] = now + 1;
          ma_mrr_phase[c] = mrr_phase;
          if (ma_latency[c][mrr_phase] >= 0 && !ma_learning && ma_urgent > 0 && !ma_aimed[c] && watch_code(c, 0) == 3 &&
              watch_code(c, 1) == 3 && debt == ma_urgent - 1) begin
            automatic longint data = now + 1 + longint'(ma_latency[c][mrr_phase]);
            aim = data > next_tick && data - next_tick < MA_AIM_SPAN;
          end
          if (aim) begin
            ma_aims++;
            ma_aimed[c] = 1;
            ma_aim_tick[c] = next_tick;
          end
          ma_set_code(c, aim ? MA_FAST_CODE : 3);
        end else if (!ma_aimed[c]) begin
          ma_set_code(c, 3);
        end
      end
    end
  end


  // Per-bank refresh with the README's settings and MR4 reads every 60 to 120 cycles, chosen
  // again in each trial, under saturating one-line traffic from every port, with the PHY model
  // returning read data a fixed number of cycles after the enable (+PHY_RD_DELAY)
  task automatic test_mr4_faster_debt();
    string who = "mr4_faster_debt";
    $display("[%0t] %s: per-bank refresh, MR4 reads every 60 to 120 cycles, code 101 aimed after urgent interval ends, %0d trials",
             $time, who, MA_TRIALS);
    bring_up(1, 1, 0, 0);
    ma_limit = int'(snoop_ref_limits[3:0]);
    set_traffic_knobs(0, 100, 16);
    rd_count_on = 1;
    corner_feed_on = 1;
    fork
      corner_feed(40, 8);
    join_none
    ma_on = 1;
    ma_learning = 1;
    wait_cycles(MA_LEARN);
    ma_learning = 0;
    $display("[%0t] %s: refresh postponed to a debt of %0d under the traffic, DEBT_LIMIT %0d", $time, who, ma_urgent,
             ma_limit);
    for (int i = 0; i < MA_TRIALS; i++) begin
      automatic int interval = $urandom_range(60, 120);
      u_apb.wr(CHN_REG_MR4_INTERVAL, 32'(interval));
      $display("[%0t] %s: trial %0d, MR4_INTERVAL %0d, %0d aimed reads and %0d cases reached so far", $time, who, i,
               interval, ma_aims, ma_hits);
      wait_cycles(MA_TRIAL_CYCLES);
    end
    ma_on = 0;
    for (int c = 0; c < NC; c++) ma_set_code(c, 3);
    corner_feed_on = 0;
    wait_idle(200000, "traffic after the trials");
    rd_count_on = 0;
    for (int c = 0; c < NC; c++)
      $display("MEASURED %s ch%0d debt max %0d, DEBT_LIMIT %0d", who, c, ma_debt_max[c], ma_limit);
    $display("MEASURED %s %0d MR4 reads, %0d aimed at an urgent interval end, %0d with their data 0 to %0d cycles after it, %0d times above DEBT_LIMIT, for up to %0d cycles",
             who, ma_reads, ma_aims, ma_hits, MA_HIT_SPAN, ma_over_events, ma_over_longest);
    if (ma_hits == 0)
      report_error($sformatf("%s: no code-101 read had its data within %0d cycles after an urgent interval end, so the case was not reached",
                             who, MA_HIT_SPAN));
    rd_check_counts(who, ma_limit, int'(snoop_ref_limits[11:8]));
  endtask
