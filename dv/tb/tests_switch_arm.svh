  // Refresh mandatory at the arming of a switch

  // Refresh manager's view of a mandatory refresh, from its plan cover checker
  function automatic bit arm_mandatory_flag(int c);
`ifdef CHN_GATE_LEVEL
    return 0;
`else
    if (c == 0) return u_dut.g_ch[0].u_channel.u_refresh.u_plan_cov.mandatory === 1'b1;
    return u_dut.g_ch[NC-1].u_channel.u_refresh.u_plan_cov.mandatory === 1'b1;
`endif
  endfunction

  // Note the flag of each channel in the cycle of arming
  bit am_flag_at_arm[NC];
  bit am_armed_q = 0;

  always @(posedge clk) begin
    if (probe_armed === 1'b1 && !am_armed_q)
      for (int c = 0; c < NC; c++) am_flag_at_arm[c] = arm_mandatory_flag(c);
    if ($test$plusargs("ARM_TRACE") && sw_phase == SW_PREP)
      $display("[%0t] arm trace: cycle %0d, armed %b, device debt %0d, mandatory %b", $time, cycle, probe_armed,
               dev_debt(0), arm_mandatory_flag(0));
    am_armed_q = (probe_armed === 1'b1);
  end

  // Switches at rest with all-bank refresh, DEBT_LIMIT 1 and CREDIT 0, so that the preparation
  // can only pull the debt down to zero and one interval end makes refresh mandatory. Each trial
  // rewrites REF_INTERVAL and requests the switch a fixed number of pclk edges later, so that the
  // first interval of the new setting ends a chosen number of cycles before or after arming. The
  // cycles from the restart to arming are learned first for each direction, with no interval end
  // near. The device model's count can trail the controller's by a cycle or two, so a trial
  // counts as armed with refresh mandatory when the refresh manager says so in the cycle of
  // arming and the device model's debt was at its urgent level then. CNT_BLACKOUT_MAX must then
  // count from the end of the first refresh from arming on. With entry set, the interval ends
  // from one cycle before to four after arming instead, around the self-refresh entry, and at
  // least one must end within two cycles before SRE shows on the DFI.
  localparam int AM_WAIT_EDGES = 40;
  localparam int AM_SRE_NEAR = 2;

  task automatic test_switch_arm_mandatory(bit entry);
    int sweep_lo = entry ? -1 : -6;
    int sweep_hi = entry ? 4 : -2;
    string name = entry ? "switch_sre_tick" : "switch_arm_mandatory";
    int near_sre = 0;
    int leads[2];
    int targets[2] = '{CHN_RATE_3200, CHN_RATE_6400};
    int reached = 0;
    int matched = 0;
    $display("[%0t] %s: all-bank refresh, DEBT_LIMIT 1, CREDIT 0, MR4 off, switches at rest, interval end %0d to %0d cycles from arming",
             $time, name, sweep_lo, sweep_hi);

    program_profiles();
    program_map();
    program_settings(0, 0, 0, 0);
    u_apb.wr(CHN_REG_REF_LIMITS, 32'h1);
    start_init();
    wait_init_done();
    wait_cycles(300);

    // Learn the cycles from the restart to arming in each direction, with the next interval end far
    foreach (targets[d]) begin
      int count_before = switches.size();
      u_apb.wr(CHN_REG_REF_INTERVAL, 32'd1000);
      repeat (AM_WAIT_EDGES) @(posedge pclk);
      request_switch(targets[d]);
      wait_switch_idle(20000, name);
      check_blackout_counter({name, ": calibration"}, count_before);
      if (switches.size() <= count_before) return;
      leads[d] = int'(switches[$].t_arm - dl_restart);
      $display("[%0t] %s: from rate code %0d, arming %0d cycles after the restart", $time, name,
               switches[$].from_rate, leads[d]);
      wait_cycles(300);
    end

    // The programming rule W < REF_INTERVAL for every interval of the sweep
    for (int r = 0; r < 3; r++) begin
      int w = urgent_ref_bound(r, 0);
      foreach (leads[d])
        if (w >= leads[d] + sweep_lo)
          report_error($sformatf("%s: REF_INTERVAL %0d breaks the rule W < P at rate code %0d (W %0d)", name,
                                 leads[d] + sweep_lo, r, w));
    end

    // Move the interval end across arming one cycle at a time, in both directions
    for (int offset = sweep_lo; offset <= sweep_hi; offset++)
      foreach (targets[d]) begin
        int count_before = switches.size();
        longint tick;
        watch_switch_t s;
        bit flagged = 1;
        u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
        u_apb.wr(CHN_REG_REF_INTERVAL, 32'(leads[d] + offset));
        tick = cycle + longint'(dev_next_tick(0));
        repeat (AM_WAIT_EDGES) @(posedge pclk);
        request_switch(targets[d]);
        wait_switch_idle(20000, name);
        check_blackout_counter($sformatf("%s: interval end %0d cycles after the planned arming", name, offset),
                               count_before);
        if (switches.size() <= count_before) return;
        s = switches[$];
        for (int c = 0; c < NC; c++) flagged &= am_flag_at_arm[c];
        $display("[%0t] %s: rate code %0d -> %0d, interval end at cycle %0d, %0d cycles from arming and %0d from SRE, device debt %0d at arming, refresh manager %s, first refresh ends in cycle %0d, blackout %0d, counter %0d",
                 $time, name, s.from_rate, s.to_rate, tick, tick - s.t_arm, tick - s.t_sre, sw_arm_debt[0],
                 flagged ? "mandatory" : "not mandatory", s.last_ref, s.blackout, s.counter);

        // Count from the end of the mandatory refresh
        if (s.t_sre - tick >= 0 && s.t_sre - tick <= AM_SRE_NEAR) near_sre++;
        if (flagged && sw_arm_debt[0] >= 1) begin
          reached++;
          if (s.last_ref < 0)
            report_error($sformatf("%s: rate code %0d -> %0d armed with refresh mandatory, but no refresh issued before the swap",
                                   name, s.from_rate, s.to_rate));
          else begin
            longint expected = s.t_swap - max_of(s.last_ref, max_of(s.last_data, s.t_arm - 1));
            if (s.counter == expected) matched++;
            else
              report_error($sformatf("%s: rate code %0d -> %0d armed with refresh mandatory: CNT_BLACKOUT_MAX takes %0d, %0d from the end of that refresh in cycle %0d",
                                     name, s.from_rate, s.to_rate, s.counter, expected, s.last_ref));
          end
        end
        wait_cycles(300);
      end

    $display("%s: %0d switches armed with refresh mandatory, %0d of them counted from the end of their refresh, %0d with an interval end within %0d cycles before SRE",
             name, reached, matched, near_sre, AM_SRE_NEAR);
    if (!entry && reached == 0)
      report_error($sformatf("%s: no switch was armed with refresh mandatory, so the case was not reached", name));
    if (entry && near_sre == 0)
      report_error($sformatf("%s: no interval ended within %0d cycles before SRE, so the case was not reached", name,
                             AM_SRE_NEAR));
    for (int c = 0; c < NC; c++)
      if (dev_overruns(c) > 0)
        report_error($sformatf("%s: the device counted the debt past DEBT_LIMIT %0d times on channel %0d", name,
                               dev_overruns(c), c));
  endtask
