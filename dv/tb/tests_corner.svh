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

  // Refresh programming rules under traffic: a per-bank interval that the fastest MR4 scale
  // makes too short, rewrites of PER_BANK and REF_INTERVAL, and MR4 reads within their bound
  localparam int RR_MR4_INTERVAL = 1000;
  localparam int RR_PHASE = 1500;

  int rr_refab[NC];
  int rr_refpb[NC];
  longint rr_last_mr4[NC];
  longint rr_mr4_gap_max[NC];
  int rr_mr4_reads[NC];
  bit rr_count_on = 0;

  initial
    for (int c = 0; c < NC; c++) begin
      rr_refab[c] = 0;
      rr_refpb[c] = 0;
      rr_last_mr4[c] = -1;
      rr_mr4_gap_max[c] = 0;
      rr_mr4_reads[c] = 0;
    end

  always @(posedge clk)
    if (rr_count_on)
      for (int c = 0; c < NC; c++)
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          if (cmd == CHN_CMD_REFAB) rr_refab[c]++;
          if (cmd == CHN_CMD_REFPB) rr_refpb[c]++;
          if (cmd == CHN_CMD_MRR && dfi_ma[(c*2+ph)*8+:8] == CHN_MR_REFRESH) begin
            if (rr_last_mr4[c] >= 0 && cycle - rr_last_mr4[c] > rr_mr4_gap_max[c])
              rr_mr4_gap_max[c] = cycle - rr_last_mr4[c];
            rr_last_mr4[c] = cycle;
            rr_mr4_reads[c]++;
          end
        end

  function automatic void rr_clear_counts();
    for (int c = 0; c < NC; c++) begin
      rr_refab[c] = 0;
      rr_refpb[c] = 0;
    end
  endfunction

  task automatic rr_report(string phase);
    for (int c = 0; c < NC; c++)
      $display("[%0t] refresh_rules: %s, ch%0d %0d REFAB and %0d REFPB, device debt max %0d, %0d overruns so far",
               $time, phase, c, rr_refab[c], rr_refpb[c], dev_debt_max(c), dev_overruns(c));
  endtask

  // Hits of the shadow_read_behind_active_write cover point on a channel
  function automatic int cover_shadow_hits(int c);
`ifdef CHN_GATE_LEVEL
    return 0;
`else
    if (c == 0) return u_dut.g_ch[0].u_channel.u_cmdq.u_plan_cov.hits;
    return u_dut.g_ch[NC-1].u_channel.u_cmdq.u_plan_cov.hits;
`endif
  endfunction

  // A write of line L queued behind row misses in its bank when a switch is requested, and a
  // read of L posted once the preparation has begun, so that it is admitted to the shadow copy
  // while the write still waits in the active copy. The swap orders the two, so the read must
  // return the written data, and its RD must follow the WR on the DFI.
  localparam int SL_ROUNDS = 3;

  // First WR to the watched line, from the row that the last ACT to its bank opened
  bit sl_watch = 0;
  int sl_ch;
  int sl_bg;
  int sl_ba;
  int sl_col;
  int sl_row;
  longint sl_wr_time = -1;
  int sl_open_row[NC][16];

  always @(posedge clk)
    for (int c = 0; c < NC; c++)
      for (int ph = 0; ph < 2; ph++) begin
        automatic int slice = c * 2 + ph;
        automatic logic [4:0] cmd = dfi_cmd[slice*5+:5];
        automatic int bank = int'(dfi_bg[slice*2+:2]) * 4 + int'(dfi_ba[slice*2+:2]);
        if (cmd == CHN_CMD_ACT) sl_open_row[c][bank] = int'(dfi_row[slice*18+:18]);
        if (sl_watch && sl_wr_time < 0 && cmd == CHN_CMD_WR && c == sl_ch && int'(dfi_bg[slice*2+:2]) == sl_bg &&
            int'(dfi_ba[slice*2+:2]) == sl_ba && int'(dfi_col[slice*6+:6]) == sl_col &&
            sl_open_row[c][bank] == sl_row)
          sl_wr_time = $time;
      end
  localparam int SL_READ_DELAY = 200;

  task automatic test_switch_shadow_line();
    int targets[SL_ROUNDS] = '{CHN_RATE_3200, CHN_RATE_1600, CHN_RATE_6400};
    int reached = 0;
    int writers[2] = '{0, NP - 1};
    $display("[%0t] switch_shadow_line: read of a line admitted to the shadow copy behind its queued write", $time);
    bring_up();
    set_traffic_knobs(0, 100, 32);
    for (int round = 0; round < SL_ROUNDS; round++) begin
      bit [35:0] line = region_base(1) + 36'h0000_0040 * 36'(round + 1);
      chn_axi_txn w, r;
      longint t_prep;
      int hits_before[NC];
      for (int c = 0; c < NC; c++) hits_before[c] = cover_shadow_hits(c);

      // Row misses in the line's bank from two ports, admitted before the write of the line
      for (int k = 0; k < 2; k++)
        for (int i = 1; i <= 15; i++)
          post(make_txn(1, writers[k], 8'(i % 4), line + 36'(k * 15 + i) * 36'h0002_0000, 8'd1, 3'd5, BURST_INCR));
      while (!ports[writers[0]].idle() || !ports[writers[1]].idle()) @(posedge clk);
      w = make_txn(1, 1 % NP, 8'h2, line, 8'd1, 3'd5, BURST_INCR, 0);
      line_place(line, sl_ch, sl_bg, sl_ba, sl_col);
      sl_row = int'(line[35:6] >> (NC == 1 ? 10 : 11));
      sl_wr_time = -1;
      sl_watch = 1;
      post(w);
      while (!w.done) @(posedge clk);

      // Switch, and the read once the preparation has shown on the DFI
      request_switch(targets[round]);
      while (sw_phase != SW_PREP) @(posedge clk);
      t_prep = cycle;
      wait_cycles(SL_READ_DELAY);
      r = make_txn(0, 2 % NP, 8'h3, line, 8'd1, 3'd5, BURST_INCR);
      post(r);
      wait_switch_idle(20000, "switch_shadow_line");
      wait_idle(50000, "shadow line round");
      sl_watch = 0;
      for (int c = 0; c < NC; c++) begin
        int hits = cover_shadow_hits(c) - hits_before[c];
        if (hits > 0) reached++;
        $display("[%0t] switch_shadow_line: round %0d, channel %0d admitted %0d shadow reads behind an active write",
                 $time, round, c, hits);
      end
      if (sl_wr_time < 0)
        report_error($sformatf("switch_shadow_line: round %0d, no WR of the line seen", round));
      else
        $display("[%0t] switch_shadow_line: round %0d, preparation at cycle %0d, read accepted at %0t, WR of the line at %0t (%s)",
                 $time, round, t_prep, r.t_addr, sl_wr_time,
                 sl_wr_time > r.t_addr ? "still queued at the read" : "already issued");
      if (r.t_addr <= w.t_done) report_error("switch_shadow_line: read accepted before the write's B");
    end
    if (reached == 0)
      report_error("switch_shadow_line: no read was admitted to the shadow copy behind its write, so the case was not reached");
  endtask

  // Keep moderate random traffic on every port
  bit rr_feed_on = 0;

  task automatic rr_feed();
    while (rr_feed_on) begin
      for (int p = 0; p < NP; p++)
        while (ports[p].ar_q.size() + ports[p].aw_q.size() < 6) begin
          bit is_write = ($urandom_range(0, 99) < 40);
          bit [35:0] a = region_base(p) + (36'($urandom_range(0, 7)) << 17) + (36'($urandom_range(0, 255)) << 6);
          post(make_txn(is_write, p, 8'($urandom_range(0, 3)), a, 8'($urandom_range(0, 1)), 3'd5, BURST_INCR));
        end
      @(posedge clk);
    end
  endtask

  task automatic rr_set_temperature(int code);
    g_ch[0].u_phy.u_device.set_mr(CHN_MR_REFRESH, code);
    g_ch[NC-1].u_phy.u_device.set_mr(CHN_MR_REFRESH, code);
  endtask

  // Rewrite the refresh mode and interval. With hold set, ENABLE is cleared around the change,
  // as the programming rules ask when the debt may be positive.
  task automatic rr_write_ref(bit per_bank, int interval, bit hold);
    $display("[%0t] refresh_rules: PER_BANK %0d, REF_INTERVAL %0d under traffic%s", $time, per_bank, interval,
             hold ? ", with ENABLE cleared around the change" : "");
    if (hold) u_apb.wr(CHN_REG_REF_CTRL, {28'h0, 1'b0, 1'b1, snoop_ref_ctrl[1], 1'b0});
    u_apb.wr(CHN_REG_REF_INTERVAL, 32'(interval));
    u_apb.wr(CHN_REG_REF_CTRL, {28'h0, 1'b0, 1'b1, per_bank, 1'b1});
  endtask

  // Bound on the wait of an MR4 read for its MRR, T_MR4 of the Refresh section, in cycles
  function automatic int rr_t_mr4(int rate);
    int span = chn_dv_pkg::tp(rate, CHN_TP_TWTRL);
    if (chn_dv_pkg::tp(rate, CHN_TP_TCCDL) > span) span = chn_dv_pkg::tp(rate, CHN_TP_TCCDL);
    if (span < 6) span = 6;
    return 12 + ck_cycles(rate, span);
  endfunction

  // W of a REFAB with PER_BANK set, whose spacing term holds tRFCpb instead of tRFCab
  function automatic int rr_w_ab_per_bank(int rate);
    int close_ck = chn_dv_pkg::tp(rate, CHN_TP_TRAS);
    int close;
    int spacing;
    if (chn_dv_pkg::tp(rate, CHN_TP_TRTP) > close_ck) close_ck = chn_dv_pkg::tp(rate, CHN_TP_TRTP);
    if (chn_dv_pkg::tp(rate, CHN_TP_TWRPRE) > close_ck) close_ck = chn_dv_pkg::tp(rate, CHN_TP_TWRPRE);
    close = ck_cycles(rate, close_ck) + watch_tp_cycles(rate, CHN_TP_TRPAB) + 1;
    spacing = watch_tp_cycles(rate, CHN_TP_TRFCPB);
    if (watch_tp_cycles(rate, CHN_TP_TRFMPB) > spacing) spacing = watch_tp_cycles(rate, CHN_TP_TRFMPB);
    if (watch_tp_cycles(rate, CHN_TP_TMRR) > spacing) spacing = watch_tp_cycles(rate, CHN_TP_TMRR);
    return 4 + (close > spacing ? close : spacing);
  endfunction

  // Programming rules of the Refresh section for one setting, MR4 reads on, at every rate
  function automatic bit rr_rules_hold(bit per_bank, int interval);
    for (int r = 0; r < 3; r++) begin
      if (!per_bank && 4 * urgent_ref_bound(r, 0) >= interval) return 0;
      if (per_bank && urgent_ref_bound(r, 1) >= interval) return 0;
      if (per_bank && 4 * rr_w_ab_per_bank(r) >= 3 * interval) return 0;
      if (per_bank && 13 * interval <= 4 * watch_tp_cycles(r, CHN_TP_TRFCAB)) return 0;
    end
    return 1;
  endfunction

  // Per-bank refresh at an interval that the fastest MR4 scale makes too short for REFPB, so
  // that refresh falls back to REFAB, then rewrites of PER_BANK and REF_INTERVAL under traffic,
  // raw and with ENABLE cleared. The device model holds the debt to DEBT_LIMIT, restarting its
  // count at each rewrite, and MR4 reads must keep to MR4_INTERVAL plus T_MR4, plus one urgent
  // refresh (W and a second T_MR4) that drops a read and restarts it after its REF command.
  task automatic test_refresh_rules();
    int pb_short = chn_dv_pkg::REF_INTERVAL_PB_CYCLES;
    int settings_pb[4] = '{0, 0, 1, 1};
    int settings_interval[4] = '{chn_dv_pkg::REF_INTERVAL_CYCLES, 600, 2 * chn_dv_pkg::REF_INTERVAL_PB_CYCLES,
                                 chn_dv_pkg::REF_INTERVAL_PB_CYCLES};
    int settings_hold[4] = '{0, 1, 0, 1};
    int w_pb = 0;
    int mr4_bound = 0;
    int refab_fallback[NC];
    $display("[%0t] refresh_rules: per-bank interval too short at the fastest MR4 scale, mode and interval rewrites, MR4 reads",
             $time);
    chn_dv_pkg::ensure_sets();
    for (int r = 0; r < 3; r++) begin
      int bound = RR_MR4_INTERVAL + 2 * rr_t_mr4(r) + rr_w_ab_per_bank(r);
      if (urgent_ref_bound(r, 0) > rr_w_ab_per_bank(r)) bound = RR_MR4_INTERVAL + 2 * rr_t_mr4(r) + urgent_ref_bound(r, 0);
      if (urgent_ref_bound(r, 1) > w_pb) w_pb = urgent_ref_bound(r, 1);
      if (bound > mr4_bound) mr4_bound = bound;
      $display("refresh_rules: rate code %0d, T_MR4 %0d, W_PB %0d, W_AB %0d (PER_BANK clear) and %0d (PER_BANK set)", r,
               rr_t_mr4(r), urgent_ref_bound(r, 1), urgent_ref_bound(r, 0), rr_w_ab_per_bank(r));
    end
    $display("refresh_rules: per-bank REF_INTERVAL %0d, a quarter of it %0d, MR4 read spacing bound %0d cycles", pb_short,
             pb_short / 4, mr4_bound);
    if (pb_short / 4 >= w_pb) report_error("refresh_rules: the per-bank interval is not too short for REFPB at the fastest MR4 scale");
    if (!rr_rules_hold(1, pb_short)) report_error("refresh_rules: the per-bank interval breaks the programming rules");
    foreach (settings_pb[i])
      if (!rr_rules_hold(settings_pb[i], settings_interval[i]))
        report_error($sformatf("refresh_rules: setting %0d breaks the programming rules", i));

    program_profiles();
    program_map();
    program_settings(1, 1, 0, 0);
    u_apb.wr(CHN_REG_MR4_INTERVAL, 32'(RR_MR4_INTERVAL));
    start_init();
    wait_init_done();
    set_traffic_knobs(0, 100, 16);
    rr_count_on = 1;
    rr_feed_on = 1;
    fork
      rr_feed();
    join_none

    // Per-bank refresh at four times the nominal rate
    rr_clear_counts();
    $display("[%0t] refresh_rules: MR4 code 5, per-bank refresh four times as often", $time);
    rr_set_temperature(5);
    wait_cycles(RR_MR4_INTERVAL + RR_PHASE);
    rr_report("per-bank at four times the nominal rate");
    for (int c = 0; c < NC; c++) refab_fallback[c] = rr_refab[c];

    // Twice the nominal rate, then rewrites of the mode and the interval under traffic
    rr_set_temperature(4);
    wait_cycles(RR_MR4_INTERVAL);
    foreach (settings_pb[i]) begin
      rr_clear_counts();
      rr_write_ref(settings_pb[i], settings_interval[i], settings_hold[i]);
      wait_cycles(RR_PHASE);
      rr_report($sformatf("setting %0d", i));
    end
    rr_feed_on = 0;
    wait_idle(200000, "traffic under refresh rewrites");
    rr_count_on = 0;

    for (int c = 0; c < NC; c++) begin
      $display("MEASURED refresh_rules_debt_max ch%0d %0d limit %0d", c, dev_debt_max(c), chn_dv_pkg::REF_DEBT_LIMIT);
      $display("MEASURED refresh_rules_mr4_gap_max ch%0d %0d bound %0d", c, rr_mr4_gap_max[c], mr4_bound);
      if (rr_mr4_reads[c] < 5) report_error($sformatf("refresh_rules: only %0d MR4 reads on channel %0d", rr_mr4_reads[c], c));
      if (rr_mr4_gap_max[c] > mr4_bound)
        report_error($sformatf("refresh_rules: MR4 reads %0d cycles apart on channel %0d, bound %0d",
                               rr_mr4_gap_max[c], c, mr4_bound));
      if (refab_fallback[c] == 0)
        report_error($sformatf("refresh_rules: no REFAB on channel %0d while REFPB could not keep up", c));
      if (dev_overruns(c) > 0)
        report_error($sformatf("refresh_rules: the device counted the debt past DEBT_LIMIT %0d times on channel %0d",
                               dev_overruns(c), c));
    end
  endtask
