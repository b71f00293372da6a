  // Self-refresh thresholds and exits at the edges of the refresh rules

  // REFPB of the sequencer that the device model matched to a REFPB on the DFI, per channel
  function automatic int dev_seq_entry(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.guard_seq_entry_count;
    return g_ch[NC-1].u_phy.u_device.guard_seq_entry_count;
  endfunction

  // Per-bank refresh with a self-refresh threshold below minus CREDIT. REF_INTERVAL 84 with MR4
  // reads on gives a room of 7 quarter intervals, so DEBT_LIMIT 1 puts the threshold at -6, and
  // CREDIT 4 holds the idle channel's pull-in at -4. A switch requested at rest finds the debt
  // at -4 or -3, where the preparation may issue no REFAB and the empty active copy starts no
  // pull-in of the drain, so the sequencer must issue the REFPB of self-refresh entry, one for
  // each interval by which the debt lies above the threshold, and they take the debt past
  // minus CREDIT.
  localparam int SP_INTERVAL = 84;
  localparam int SP_LIMIT = 1;
  localparam int SP_CREDIT = 4;
  localparam int SP_MR4_INTERVAL = 1000;

  // Refresh commands of each channel from arming to its SRE, and the device model's debt then
  bit sp_on = 0;
  bit sp_armed = 0;
  bit sp_armed_q = 0;
  int sp_refpb[NC];
  int sp_refab[NC];
  int sp_seq_at_arm[NC];
  int sp_debt_arm[NC];
  int sp_debt_sre[NC];
  bit sp_sre_seen[NC];

  always @(posedge clk)
    if (sp_on) begin
      if (probe_armed === 1'b1 && !sp_armed_q) begin
        sp_armed = 1;
        for (int c = 0; c < NC; c++) begin
          sp_refpb[c] = 0;
          sp_refab[c] = 0;
          sp_sre_seen[c] = 0;
          sp_seq_at_arm[c] = dev_seq_entry(c);
          sp_debt_arm[c] = dev_debt(c);
        end
      end
      sp_armed_q = (probe_armed === 1'b1);
      if (sp_armed)
        for (int c = 0; c < NC; c++)
          for (int ph = 0; ph < 2; ph++) begin
            automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
            if (!sp_sre_seen[c]) begin
              if (cmd == CHN_CMD_REFPB) sp_refpb[c]++;
              if (cmd == CHN_CMD_REFAB) sp_refab[c]++;
              if (cmd == CHN_CMD_SRE) begin
                sp_sre_seen[c] = 1;
                sp_debt_sre[c] = dev_debt(c);
              end
            end
          end
    end

  task automatic test_switch_refpb_threshold();
    int targets[6] = '{CHN_RATE_3200, CHN_RATE_1600, CHN_RATE_6400, CHN_RATE_1600, CHN_RATE_3200, CHN_RATE_6400};
    int reached = 0;
    $display("[%0t] switch_refpb_threshold: per-bank refresh every %0d cycles, MR4 on, DEBT_LIMIT %0d, CREDIT %0d, switches at rest",
             $time, SP_INTERVAL, SP_LIMIT, SP_CREDIT);

    // The setting keeps every programming rule, and each threshold lies below minus CREDIT by
    // more than the model's margin of one
    chn_dv_pkg::ensure_sets();
    if (!rr_rules_hold(1, SP_INTERVAL)) report_error("switch_refpb_threshold: REF_INTERVAL breaks the programming rules");
    for (int r = 0; r < 3; r++) begin
      int threshold = SP_LIMIT - switch_room(r, SP_INTERVAL, 1);
      $display("switch_refpb_threshold: target rate code %0d, self-refresh room %0d intervals, threshold %0d",
               r, switch_room(r, SP_INTERVAL, 1), threshold);
      if (threshold >= -SP_CREDIT - 1)
        report_error($sformatf("switch_refpb_threshold: threshold %0d at rate code %0d is not below minus CREDIT minus one",
                               threshold, r));
    end

    program_profiles();
    program_map();
    program_settings(1, 1, 0, 0);
    u_apb.wr(CHN_REG_REF_INTERVAL, 32'(SP_INTERVAL));
    u_apb.wr(CHN_REG_REF_LIMITS, 32'(SP_LIMIT | (SP_CREDIT << 8)));
    u_apb.wr(CHN_REG_MR4_INTERVAL, 32'(SP_MR4_INTERVAL));
    start_init();
    wait_init_done();
    set_traffic_knobs(0, 100, 32);
    rd_set_temperature(3);
    rd_count_on = 1;
    sp_on = 1;

    foreach (targets[i]) begin
      int threshold = SP_LIMIT - switch_room(targets[i], SP_INTERVAL, 1);
      int owed0;
      longint t0;
      int switches_before = switches.size();

      // Some traffic, then the idle channels pull refresh in to CREDIT
      rd_burst(4, 40, 4);
      wait_idle(40000, "traffic before the switch");
      t0 = cycle;
      while ((dev_debt(0) != -SP_CREDIT || dev_debt(NC - 1) != -SP_CREDIT) && cycle - t0 < 4000) @(posedge clk);

      // Request just after the pull-in that follows a tick, so that at most one more interval
      // ends before self-refresh entry
      owed0 = dev_owed(0);
      while (dev_owed(0) == owed0 && cycle - t0 < 4000) @(posedge clk);
      while ((dev_debt(0) != -SP_CREDIT || dev_debt(NC - 1) != -SP_CREDIT) && cycle - t0 < 4000) @(posedge clk);
      if (cycle - t0 >= 4000) begin
        report_error($sformatf("switch_refpb_threshold: switch %0d, the idle channels did not pull refresh in to CREDIT (debt %0d and %0d)",
                               i, dev_debt(0), dev_debt(NC - 1)));
        continue;
      end
      sp_armed = 0;
      request_switch(targets[i]);
      wait_switch_idle(20000, "switch_refpb_threshold");
      check_blackout_counter($sformatf("switch_refpb_threshold: switch %0d", i), switches_before);

      for (int c = 0; c < NC; c++) begin
        int seq = dev_seq_entry(c) - sp_seq_at_arm[c];
        int least = -SP_CREDIT - threshold;
        $display("[%0t] switch_refpb_threshold: switch %0d to rate code %0d, ch%0d debt %0d at arming, %0d REFPB and %0d REFAB before SRE, %0d of them the sequencer's, debt %0d at SRE, threshold %0d",
                 $time, i, targets[i], c, sp_debt_arm[c], sp_refpb[c], sp_refab[c], seq, sp_debt_sre[c], threshold);
        if (!sp_armed || !sp_sre_seen[c]) begin
          report_error($sformatf("switch_refpb_threshold: switch %0d, no arming or no SRE seen on channel %0d", i, c));
          continue;
        end
        if (sp_refab[c] > 0)
          report_error($sformatf("switch_refpb_threshold: switch %0d, a REFAB on channel %0d before SRE, so the case was not reached",
                                 i, c));
        if (seq < least)
          report_error($sformatf("switch_refpb_threshold: switch %0d, %0d REFPB of the sequencer on channel %0d before SRE, at least %0d needed from minus CREDIT to the threshold",
                                 i, seq, c, least));
        else reached++;

        // The REFPB stop at the threshold, which the model's count can lead or trail by one
        if (sp_debt_sre[c] < threshold - 1 || sp_debt_sre[c] > threshold + 1)
          report_error($sformatf("switch_refpb_threshold: switch %0d, device debt %0d at SRE on channel %0d, threshold %0d",
                                 i, sp_debt_sre[c], c, threshold));
      end
      wait_cycles(200);
    end
    sp_on = 0;
    rd_count_on = 0;
    rd_check_counts("switch_refpb_threshold", SP_LIMIT, SP_CREDIT);
    $display("switch_refpb_threshold: %0d channel switches of %0d reached the sequencer's REFPB below minus CREDIT",
             reached, NC * $size(targets));
    if (reached == 0)
      report_error("switch_refpb_threshold: no sequencer REFPB before self-refresh entry, so the case was not reached");
  endtask
