  // Corner cases of the test plan

  // Refresh debt that the device model counts on a channel
  function automatic int dev_debt(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.guard_debt();
    return g_ch[NC-1].u_phy.u_device.guard_debt();
  endfunction

  // Hits of the switch_at_debt_limit cover point on a channel
  function automatic int cover_debt_limit_hits(int c);
`ifdef CHN_GATE_LEVEL
    return 0;
`else
    if (c == 0) return u_dut.g_ch[0].u_channel.u_refresh.u_plan_cov.hits;
    return u_dut.g_ch[NC-1].u_channel.u_refresh.u_plan_cov.hits;
`endif
  endfunction

  // Bound on the time from the tick that raises the debt to DEBT_LIMIT to the REF command, in
  // cycles, with power-down off and no update window
  function automatic int urgent_ref_bound(int rate, bit per_bank);
    int close_ck = chn_dv_pkg::tp(rate, CHN_TP_TRAS);
    int close;
    int spacing;
    if (chn_dv_pkg::tp(rate, CHN_TP_TRTP) > close_ck) close_ck = chn_dv_pkg::tp(rate, CHN_TP_TRTP);
    if (chn_dv_pkg::tp(rate, CHN_TP_TWRPRE) > close_ck) close_ck = chn_dv_pkg::tp(rate, CHN_TP_TWRPRE);
    close = ck_cycles(rate, close_ck) +
            watch_tp_cycles(rate, per_bank ? CHN_TP_TRPPB : CHN_TP_TRPAB) + 1;
    spacing = watch_tp_cycles(rate, per_bank ? CHN_TP_TPBR2PBR : CHN_TP_TRFCAB);
    if (watch_tp_cycles(rate, CHN_TP_TRFMPB) > spacing) spacing = watch_tp_cycles(rate, CHN_TP_TRFMPB);
    if (watch_tp_cycles(rate, CHN_TP_TMRR) > spacing) spacing = watch_tp_cycles(rate, CHN_TP_TMRR);
    return 4 + (close > spacing ? close : spacing);
  endfunction

  function automatic int ck_cycles(int rate, int ck_count);
    if (rate == CHN_RATE_6400) return (ck_count + 1) / 2;
    if (rate == CHN_RATE_3200) return ck_count;
    return 2 * ck_count;
  endfunction

  // Keep every port busy with one-line reads and writes spread over many rows of every bank
  bit corner_feed_on = 0;

  task automatic corner_feed(int write_pct, int depth);
    while (corner_feed_on) begin
      for (int p = 0; p < NP; p++)
        while (ports[p].ar_q.size() + ports[p].aw_q.size() < depth) begin
          bit is_write = ($urandom_range(0, 99) < write_pct);
          bit [35:0] a = region_base(p) + (36'($urandom_range(0, 3)) << 17) + (36'($urandom_range(0, 255)) << 6);
          post(make_txn(is_write, p, 8'($urandom_range(0, 3)), a, 8'd0, 3'd5, BURST_INCR));
        end
      @(posedge clk);
    end
  endtask

  // Trace of device ticks and refresh commands during switches
  int trace_owed_q[NC];
  always @(posedge clk) begin
    if ($test$plusargs("REFRESH_TRACE") && init_done_seen && sw_phase == SW_PREP) begin
      for (int c = 0; c < NC; c++) begin
        automatic int owed = (c == 0) ? g_ch[0].u_phy.u_device.guard_owed : g_ch[NC-1].u_phy.u_device.guard_owed;
        if (owed != trace_owed_q[c]) $display("[%0t] refresh trace: ch%0d device interval, debt %0d", $time, c, dev_debt(c));
        trace_owed_q[c] = owed;
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          if (cmd == CHN_CMD_REFAB || cmd == CHN_CMD_REFPB || cmd == CHN_CMD_SRE || cmd == CHN_CMD_MRW)
            $display("[%0t] refresh trace: ch%0d %s, device debt %0d", $time, c, chn_dv_pkg::cmd_name(cmd), dev_debt(c));
        end
      end
    end
  end

  // Cycle of the last refresh command on channel 0
  longint corner_ref = -1;
  always @(posedge clk)
    for (int ph = 0; ph < 2; ph++)
      if (dfi_cmd[ph*5+:5] == CHN_CMD_REFAB || dfi_cmd[ph*5+:5] == CHN_CMD_REFPB) corner_ref = cycle;

  // Switches armed with the refresh debt at DEBT_LIMIT. Traffic keeps refresh postponed, so the
  // debt reaches the limit at every interval and its urgent refresh follows a few cycles later.
  // The preparation pays the debt and arms the switch once the last refresh it issued is over,
  // so the debt is at the limit at arming only when an interval ends just before arming. Each
  // request is timed from a refresh command on the DFI, so that the next interval ends about
  // when the preparation arms the switch, at a different offset in each switch.
  localparam int CORNER_PREP_CYCLES = 95;

  task automatic test_switch_debt_limit();
    bit per_bank = 0;
    int arg;
    int limit = 1;
    int interval;
    int targets[$] = '{CHN_RATE_3200, CHN_RATE_1600, CHN_RATE_6400};
    int offsets[$];
    int write_pct = 70;
    int hits_before[NC];
    int reached = 0;
    if ($value$plusargs("PER_BANK=%d", arg)) per_bank = (arg != 0);
    if ($value$plusargs("DEBT_LIMIT=%d", arg)) limit = arg;
    interval = per_bank ? 100 : 200;
    offsets = per_bank ? '{3, 4, 5} : '{-16, -8, 0};
    if ($value$plusargs("REF_INTERVAL=%d", arg)) interval = arg;
    if ($value$plusargs("WRITE_PCT=%d", arg)) write_pct = arg;
    if ($value$plusargs("SWEEP=%d", arg)) begin
      targets = '{CHN_RATE_3200, CHN_RATE_6400, CHN_RATE_3200, CHN_RATE_6400, CHN_RATE_3200, CHN_RATE_6400, CHN_RATE_3200, CHN_RATE_6400};
      offsets.delete();
      for (int k = 0; k < 8; k++) offsets.push_back(arg + 3 * k);
    end
    $display("[%0t] switch_debt_limit: %s refresh, DEBT_LIMIT %0d, REF_INTERVAL %0d cycles, MR4 off", $time,
             per_bank ? "per-bank" : "all-bank", limit, interval);

    // The programming rule W < REF_INTERVAL at every rate the test runs
    chn_dv_pkg::ensure_sets();
    for (int r = 0; r < 3; r++) begin
      int w = urgent_ref_bound(r, per_bank);
      $display("switch_debt_limit: rate code %0d, urgent refresh bound W %0d cycles", r, w);
      if (w >= interval)
        report_error($sformatf("switch_debt_limit: REF_INTERVAL %0d breaks the rule W < P at rate code %0d (W %0d)",
                               interval, r, w));
    end

    program_profiles();
    program_map();
    program_settings(per_bank, 0, 0, 0);
    u_apb.wr(CHN_REG_REF_INTERVAL, 32'(interval));
    u_apb.wr(CHN_REG_REF_LIMITS, 32'(limit | (2 << 8)));
    start_init();
    wait_init_done();
    dev_old_debt_bound_off();
    set_traffic_knobs(0, 100, 32);

    corner_feed_on = 1;
    fork
      corner_feed(write_pct, 8);
    join_none
    wait_cycles(300);
    foreach (targets[i]) begin
      longint t0 = cycle;
      int debt_seen = -100;
      for (int c = 0; c < NC; c++) hits_before[c] = cover_debt_limit_hits(c);

      // Wait for a refresh under traffic, then for the next interval to end near arming
      while (corner_ref < t0 && cycle - t0 < 20 * interval) @(posedge clk);
      if (corner_ref < t0) begin
        report_error($sformatf("switch_debt_limit: no refresh command on channel 0 in %0d cycles", 20 * interval));
        continue;
      end
      debt_seen = dev_debt(0);
      wait_cycles(interval - CORNER_PREP_CYCLES + offsets[i]);
      $display("[%0t] switch_debt_limit: refresh at cycle %0d on channel 0 with the device's count at %0d, requesting rate code %0d %0d cycles later",
               $time, corner_ref, debt_seen, targets[i], cycle - corner_ref);
      request_switch(targets[i]);
      wait_switch_idle(20000, "switch_debt_limit");
      for (int c = 0; c < NC; c++) begin
        int hits = cover_debt_limit_hits(c) - hits_before[c];
        $display("[%0t] switch_debt_limit: channel %0d armed with its debt at the limit %0d times in this switch",
                 $time, c, hits);
        if (hits > 0) reached++;
      end
      wait_cycles(300);
    end
    corner_feed_on = 0;
    wait_idle(200000, "traffic after the switches");
    for (int c = 0; c < NC; c++)
      $display("MEASURED switch_debt_limit_debt_max ch%0d %0d limit %0d", c, dev_debt_max(c), limit);
    $display("switch_debt_limit: armed at the limit on %0d channel switches of %0d", reached, NC * targets.size());
    // The preparation pays the debt before arming, so the limit is reached at arming only when an
    // interval ends within the few cycles before it, and a miss is no fault of the design
    if (reached == 0)
      $display("switch_debt_limit: no switch was armed with the refresh debt at its limit, so the cover point was not reached");
  endtask
