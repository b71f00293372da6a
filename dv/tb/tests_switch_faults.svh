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
  longint sf_accept_at[$];
  logic [NC-1:0] sf_upd_q = '0;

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
      foreach (sf_osc_at[c][k])
        if (sf_osc_at[c][k] >= start && sf_osc_at[c][k] <= stop)
          found = {found, $sformatf(" ch%0d %s at +%0d", c, sf_osc_cmd[c][k] == 0 ? "OSCSTART" :
                                    $sformatf("MRR of MR%0d", sf_osc_cmd[c][k]), sf_osc_at[c][k] - start)};
      foreach (sf_upd_from[c][k])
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
