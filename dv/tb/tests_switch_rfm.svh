  // Switches whose drains end among RFMPB commands

  // RFM at every ACT and ACTs blocked at a count of 3, so that nearly every bank that a drain
  // opens is owed an RFMPB while the last requests still wait
  localparam int RP_IMT = 1;
  localparam int RP_MMT = 3;
  localparam int RP_DEC_REF = 4;
  localparam int RP_DEC_RFM = 1;
  localparam int RP_SWITCHES = 18;
  localparam int RP_SWITCH_WAIT = 40000;

  // RFMPB commands on the DFI since the last switch, per channel
  longint rp_rfm_at[NC][$];
  int rp_rfm_ph[NC][$];

  // Rolling activation counts of the Refresh section, taken from the DFI. The rule sees an ACT
  // one cycle after it and a REFAB, REFPB or RFMPB two cycles after it.
  bit rp_on = 0;
  int rp_raa[NC][16];
  int rp_act_last[NC][16];
  int rp_dec_last[NC][16];
  int rp_act_checked = 0;
  int rp_act_blocked_max = 0;

  always @(posedge clk) begin
    if (rp_on) begin
      for (int c = 0; c < NC; c++) begin
        automatic int act_now[16];
        automatic int dec_now[16];
        for (int b = 0; b < 16; b++) begin
          act_now[b] = 0;
          dec_now[b] = 0;
        end
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          automatic int bank = int'({dfi_bg[(c*2+ph)*2+:2], dfi_ba[(c*2+ph)*2+:2]});
          if ($isunknown(cmd) || cmd == CHN_CMD_NOP) continue;

          // Check each ACT against the count that the rule sees
          if (cmd == CHN_CMD_ACT) begin
            automatic int seen = rp_raa[c][bank] + rp_act_last[c][bank];
            rp_act_checked++;
            if (seen > rp_act_blocked_max) rp_act_blocked_max = seen;
            if (seen >= RP_MMT)
              report_error($sformatf("switch_rfm_drain_probe: ACT to channel %0d bank %0d with its count at %0d, MMT %0d",
                                     c, bank, seen, RP_MMT));
            act_now[bank]++;
          end
          if (cmd == CHN_CMD_REFAB) for (int b = 0; b < 16; b++) dec_now[b] += RP_DEC_REF;
          if (cmd == CHN_CMD_REFPB) dec_now[bank] += RP_DEC_REF;
          if (cmd == CHN_CMD_RFMPB) begin
            dec_now[bank] += RP_DEC_RFM;
            rp_rfm_at[c].push_back(cycle);
            rp_rfm_ph[c].push_back(ph);
          end
        end

        // Move the previous cycle's commands into the count
        for (int b = 0; b < 16; b++) begin
          automatic int sum = rp_raa[c][b] + rp_act_last[c][b] - rp_dec_last[c][b];
          rp_raa[c][b] = (sum > 0) ? sum : 0;
          rp_act_last[c][b] = act_now[b];
          rp_dec_last[c][b] = dec_now[b];
        end
      end
    end
  end

  // Results over the run
  int rp_drain_switches = 0;
  int rp_drain_rfms = 0;
  longint rp_gap_min = -1;

  // Judge the RFMPB commands of the last switch against its blackout: none may still run at its
  // start, and those after arming and before the last data are counted with their distance to it
  task automatic rp_measure(string who);
    watch_switch_t s = switches[$];
    longint start = s.t_swap - s.blackout;
    int in_drain = 0;
    longint gap_min = -1;
    for (int c = 0; c < NC; c++) begin
      for (int k = 0; k < rp_rfm_at[c].size(); k++) begin
        automatic longint t = rp_rfm_at[c][k];
        automatic longint rfm_end = ck_last_cycle(t, rp_rfm_ph[c][k], s.from_rate,
                                                  chn_dv_pkg::tp(s.from_rate, CHN_TP_TRFMPB) - 1);
        if (t > start) continue;
        if (rfm_end >= start)
          report_error($sformatf("%s: switch %0d -> %0d has an RFMPB on channel %0d at cycle %0d that runs to cycle %0d, past the blackout start at %0d",
                                 who, s.from_rate, s.to_rate, c, t, rfm_end, start));
        if (s.t_arm >= 0 && t >= s.t_arm && t <= s.last_data) begin
          in_drain++;
          if (gap_min < 0 || s.last_data - t < gap_min) gap_min = s.last_data - t;
        end
      end
      rp_rfm_at[c].delete();
      rp_rfm_ph[c].delete();
    end
    if (in_drain > 0) begin
      rp_drain_switches++;
      rp_drain_rfms += in_drain;
      if (rp_gap_min < 0 || gap_min < rp_gap_min) rp_gap_min = gap_min;
    end
    $display("MEASURED %s %0d->%0d blackout %0d limit %0d (budget %0d, relock %0d) drain %0d cycles, %0d RFMPB in the drain, the last %0d cycles before the last data",
             who, s.from_rate, s.to_rate, s.blackout, s.limit, s.budget, s.relock,
             (s.last_data >= s.t_arm) ? s.last_data - s.t_arm : 0, in_drain, gap_min);
  endtask

  task automatic test_switch_rfm_drain_probe();
    string who = "switch_rfm_drain_probe";
    int first;
    $display("[%0t] %s: RFM at IMT %0d and MMT %0d, switches at every pair of rates under random reads and writes",
             $time, who, RP_IMT, RP_MMT);
    program_profiles();
    program_map();
    program_settings(1, 1, 1, 0);
    u_apb.wr(CHN_REG_RFM_RAA, 32'(RP_IMT | (RP_MMT << 8) | (RP_DEC_REF << 16) | (RP_DEC_RFM << 24)));
    start_init();
    wait_init_done();
    for (int c = 0; c < NC; c++)
      for (int b = 0; b < 16; b++) begin
        rp_raa[c][b] = 0;
        rp_act_last[c][b] = 0;
        rp_dec_last[c][b] = 0;
      end
    rp_on = 1;

    // Start the traffic
    set_traffic_knobs(0, 100, 3);
    rd_count_on = 1;
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    corner_feed_on = 1;
    fork
      corner_feed(50, 3);
    join_none

    // Switch at every pair of rates, three times
    first = switches.size();
    for (int i = 0; i < RP_SWITCHES; i++) begin
      automatic int count_before = switches.size();
      automatic int target = fm_targets[i % 6];
      wait_cycles(300 + $urandom_range(0, 400));
      request_switch(target);
      wait_switch_idle(RP_SWITCH_WAIT, who);
      check_blackout_counter($sformatf("%s: switch to rate %0d", who, target), count_before);
      if (switches.size() > count_before) rp_measure(who);
    end
    corner_feed_on = 0;
    wait_idle(200000, "traffic after the switches");
    rd_count_on = 0;
    rp_on = 0;

    // Goals
    $display("MEASURED %s %0d of %0d switches had an RFMPB between arming and the last data (%0d in all), the closest %0d cycles before it; %0d ACTs checked, highest count seen at an ACT %0d",
             who, rp_drain_switches, switches.size() - first, rp_drain_rfms, rp_gap_min, rp_act_checked,
             rp_act_blocked_max);
    if (switches.size() - first < RP_SWITCHES)
      report_error($sformatf("%s: only %0d of %0d switches seen", who, switches.size() - first, RP_SWITCHES));
    if (rp_drain_switches == 0) report_error($sformatf("%s: no RFMPB issued between arming and the last data", who));
    if (rp_act_checked == 0) report_error($sformatf("%s: no ACT seen", who));
    rd_check_counts(who, chn_dv_pkg::REF_DEBT_LIMIT, chn_dv_pkg::REF_CREDIT);
  endtask
