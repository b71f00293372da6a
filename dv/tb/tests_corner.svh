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

  // Switch starts with the refresh debt at DEBT_LIMIT. The register file takes a write two to
  // four cycles after the pclk edge that first samples PENABLE high, the access edge, and passes a
  // switch request on in that cycle or the next, so the sequencer takes it in the window from one
  // to six cycles after that edge, one cycle wider on each side for the count of the pclk edge.
  // The device model's count of the debt trails or leads the controller's by the phase of the
  // controller's interval timer, at most 16 cycles. In the first interval after a REF_INTERVAL
  // write, which restarts both counts, the controller's tick comes no more than 7 cycles after
  // the device's, by the same path. The debt is known to be at the limit over the window only
  // when the device's count has stood at the limit since that margin before the window, with no
  // refresh command between.
  localparam int DL_WINDOW_FIRST = 1;
  localparam int DL_WINDOW_LAST = 6;
  localparam int DL_PHASE = 16;
  localparam int DL_RESTART_PHASE = 7;

  longint dl_req_edge = -1;
  bit dl_req_real = 0;
  longint dl_restart = -1;
  longint dl_access = -1;
  longint apb_access_at = -1;
  longint dl_at_limit_since[NC];
  bit dl_window_end = 0;
  bit dl_at_limit[NC];
  int dl_hits[NC];

  initial
    for (int c = 0; c < NC; c++) begin
      dl_at_limit_since[c] = -1;
      dl_at_limit[c] = 0;
      dl_hits[c] = 0;
    end

  // Note the access edge of every transfer, and of software switch requests and REF_INTERVAL
  // writes in particular. The device model restarts its interval SNOOP_TAKE_CYCLES after it.
  always @(posedge pclk)
    if (!rst_n || psel !== 1'b1 || penable !== 1'b1) dl_access = -1;
    else if (dl_access < 0) begin
      dl_access = cycle;
      apb_access_at = cycle;
      if (pwrite && paddr == CHN_REG_SWITCH && pwdata[8]) begin
        dl_req_edge = cycle;
        dl_req_real = (int'(pwdata[1:0]) != watch_rate(0)) && sw_phase == SW_IDLE && cycle > sw_last_swap + 8;
      end
      if (pwrite && paddr == CHN_REG_REF_INTERVAL) dl_restart = cycle + SNOOP_TAKE_CYCLES;
    end

  always @(posedge clk) begin
    automatic int limit = int'(snoop_ref_limits[3:0]);
    dl_window_end = 0;
    for (int c = 0; c < NC; c++) begin
      dl_at_limit[c] = 0;
      if (!rst_n || !init_done_seen || !snoop_ref_ctrl[0] || dev_debt(c) < limit) dl_at_limit_since[c] = -1;
      else if (dl_at_limit_since[c] < 0) dl_at_limit_since[c] = cycle;
      for (int ph = 0; ph < 2; ph++)
        if (dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_REFAB || dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_REFPB)
          dl_at_limit_since[c] = -1;
    end
    if (rst_n && dl_req_edge >= 0 && cycle == dl_req_edge + DL_WINDOW_LAST) begin
      dl_window_end = dl_req_real;
      for (int c = 0; c < NC; c++) begin
        automatic int margin = (dl_restart >= 0 && dl_at_limit_since[c] >= dl_restart &&
                                dl_at_limit_since[c] <= dl_restart + longint'(snoop_ref_interval[15:0]) + 2) ?
                               DL_RESTART_PHASE : DL_PHASE;
        dl_at_limit[c] = dl_req_real && dl_at_limit_since[c] >= 0 &&
                         dl_at_limit_since[c] <= dl_req_edge + DL_WINDOW_FIRST - margin;
        if (dl_at_limit[c]) dl_hits[c]++;
        if ($test$plusargs("REFRESH_TRACE"))
          $display("[%0t] switch start window: ch%0d device debt at the limit since cycle %0d, access edge %0d%s",
                   $time, c, dl_at_limit_since[c], dl_req_edge, dl_at_limit[c] ? ", at the limit" : "");
      end
    end
  end

`ifndef CHN_GATE_LEVEL
  for (genvar c = 0; c < NC; c++) begin : g_debt_cov
    chn_plan_debt_cov u_plan_cov (
        .clk(clk),
        .rst_n(rst_n),
        .window_end(dl_window_end),
        .at_limit(dl_at_limit[c])
    );
  end
`endif

  // Switches started with the refresh debt at DEBT_LIMIT under traffic that keeps refresh
  // postponed to the limit. Each trial rewrites REF_INTERVAL, which restarts the debt and the
  // interval in the controller and in the device model, reads the device model's first tick of
  // the new interval, and starts the switch request on the first pclk edge whose access edge
  // lies at least the phase margin and one cycle more after that tick. The new interval is one
  // more than a multiple of the pclk period of four cycles, so that edge lies exactly that far
  // after the tick, before the urgent refresh that the tick calls for. The latency from a pclk
  // edge to the access edge is measured on the write before. An urgent refresh that finds its
  // banks closed can still issue inside the window, so the trials go on past the planned count
  // until a switch has started at the limit, up to a bound that fails the test.
  localparam int DL_AIM = DL_RESTART_PHASE - DL_WINDOW_FIRST + 1;
  localparam int DL_TRIALS_MAX_FACTOR = 3;

  // Cycles from now to the device model's next interval end on a channel
  function automatic int dev_next_tick(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.guard_next_tick();
    return g_ch[NC-1].u_phy.u_device.guard_next_tick();
  endfunction

  task automatic test_switch_debt_limit();
    bit per_bank = 0;
    int arg;
    int limit = 1;
    int interval;
    int trials;
    int targets[3] = '{CHN_RATE_3200, CHN_RATE_1600, CHN_RATE_6400};
    int write_pct = 70;
    int credit = 2;
    int reached = 0;
    int armed_mandatory = 0;
    int trials_max;
    int ran = 0;
    longint apb_latency;
    if ($value$plusargs("PER_BANK=%d", arg)) per_bank = (arg != 0);
    if ($value$plusargs("DEBT_LIMIT=%d", arg)) limit = arg;
    interval = per_bank ? 100 : 200;
    trials = per_bank ? 12 : 9;
    if ($value$plusargs("REF_INTERVAL=%d", arg)) interval = arg;
    if ($value$plusargs("WRITE_PCT=%d", arg)) write_pct = arg;
    if ($value$plusargs("TRIALS=%d", arg)) trials = arg;
    if ($value$plusargs("CREDIT=%d", arg)) credit = arg;
    trials_max = DL_TRIALS_MAX_FACTOR * trials;
    $display("[%0t] switch_debt_limit: %s refresh, DEBT_LIMIT %0d, CREDIT %0d, REF_INTERVAL %0d and %0d cycles, MR4 off, %0d switches, up to %0d until one starts at the limit",
             $time, per_bank ? "per-bank" : "all-bank", limit, credit, interval + 1, interval + 5, trials, trials_max);

    // The programming rule W < REF_INTERVAL at every rate the test runs
    chn_dv_pkg::ensure_sets();
    for (int r = 0; r < 3; r++) begin
      int w = urgent_ref_bound(r, per_bank);
      $display("switch_debt_limit: rate code %0d, urgent refresh bound W %0d cycles", r, w);
      if (w >= interval + 1)
        report_error($sformatf("switch_debt_limit: REF_INTERVAL %0d breaks the rule W < P at rate code %0d (W %0d)",
                               interval + 1, r, w));
    end

    program_profiles();
    program_map();
    program_settings(per_bank, 0, 0, 0);
    u_apb.wr(CHN_REG_REF_INTERVAL, 32'(interval));
    u_apb.wr(CHN_REG_REF_LIMITS, 32'(limit | (credit << 8)));
    start_init();
    wait_init_done();
    set_traffic_knobs(0, 100, 32);

    corner_feed_on = 1;
    fork
      corner_feed(write_pct, 8);
    join_none
    wait_cycles(300);
    for (int i = 0; i < trials_max && (i < trials || reached == 0); i++) begin
      int target = targets[i % 3];
      int p_new = interval + 1 + 4 * (i % 2);
      int hits_before[NC];
      int armed_before[NC];
      int switches_before;
      longint tick;
      longint t_call;
      for (int c = 0; c < NC; c++) begin
        hits_before[c] = dl_hits[c];
        armed_before[c] = cover_debt_limit_hits(c);
      end

      // Measure the latency from a pclk edge to the access edge
      @(posedge pclk);
      t_call = cycle;
      u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
      apb_latency = apb_access_at - t_call;
      switches_before = switches.size();

      // Restart the interval and read the device model's first tick of it. The count read here
      // already holds the cycle in progress, which the device model has yet to count.
      u_apb.wr(CHN_REG_REF_INTERVAL, 32'(p_new));
      tick = cycle + longint'(dev_next_tick(0)) - 1;

      // Start the request so that its access edge follows the tick by DL_AIM cycles
      do @(posedge pclk); while (cycle + apb_latency < tick + DL_AIM);
      t_call = cycle;
      request_switch(target);
      $display("[%0t] switch_debt_limit: trial %0d, REF_INTERVAL %0d taken at cycle %0d, first device tick at cycle %0d, request to rate code %0d with its access edge at cycle %0d, %0d cycles after the tick (%0d planned)",
               $time, i, p_new, dl_restart, tick, target, dl_req_edge, dl_req_edge - tick, t_call + apb_latency - tick);
      wait_switch_idle(20000, "switch_debt_limit");
      check_blackout_counter($sformatf("switch_debt_limit: trial %0d", i), switches_before);
      for (int c = 0; c < NC; c++) begin
        int hits = dl_hits[c] - hits_before[c];
        int armed = cover_debt_limit_hits(c) - armed_before[c];
        $display("[%0t] switch_debt_limit: trial %0d, channel %0d %s, device debt max %0d",
                 $time, i, c, hits > 0 ? "started the switch with its debt at the limit" : "missed the limit at the start",
                 dev_debt_max(c));
        if (hits > 0) reached++;
        armed_mandatory += armed;
      end
      ran++;
      wait_cycles(300);
    end
    corner_feed_on = 0;
    wait_idle(200000, "traffic after the switches");

    // Read back every line the traffic may have written
    for (int p = 0; p < NP; p++)
      for (int row = 0; row < 4; row++)
        for (int b = 0; b < 16; b++)
          post(make_txn(0, p, 8'(b % 4), region_base(p) + (36'(row) << 17) + (36'(b) << 10), 8'd31, 3'd5,
                        BURST_INCR));
    wait_idle(400000, "read-back of the written lines");

    for (int c = 0; c < NC; c++)
      $display("MEASURED switch_debt_limit_debt_max ch%0d %0d limit %0d", c, dev_debt_max(c), limit);
    $display("switch_debt_limit: %0d channel switches of %0d started with the debt at its limit, %0d armed after the preparation with refresh mandatory",
             reached, NC * ran, armed_mandatory);
    if (reached == 0)
      report_error($sformatf("switch_debt_limit: no switch of %0d started with the refresh debt at its limit, so the case was not reached",
                             ran));
    for (int c = 0; c < NC; c++)
      if (dev_overruns(c) > 0)
        report_error($sformatf("switch_debt_limit: the device counted the debt past DEBT_LIMIT %0d times on channel %0d",
                               dev_overruns(c), c));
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
