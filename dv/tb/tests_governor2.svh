  // Governor requests that meet a software request, a deep-sleep exit or a full queue

  // Switch request to a target without the watch's software attribution
  task automatic g2_software_request(int target, output longint t_call);
    t_call = cycle;
    sw_targets.push_back(target);
    u_apb.wr(CHN_REG_SWITCH, 32'(target) | 32'h100);
  endtask

  task automatic g2_wait_switches(int count, int limit, string what);
    longint t0 = cycle;
    while (switches.size() < count && cycle - t0 < limit) @(posedge clk);
    if (switches.size() < count) begin
      report_error($sformatf("%s: switch %0d not seen within %0d cycles (rate %0d)", what, count, limit,
                             watch_rate(0)));
      finish_test();
    end
  endtask

  // Governor step-down time after a swap. The specification does not give the window phase, so
  // the testbench learns it from switches at rest: either windows restart at the swap (a fixed
  // delay from the swap) or they run freely (a fixed cycle modulo the window).
  int g2_window;
  longint g2_delay[$];
  longint g2_phase[$];
  bit g2_free_running;

  // Smallest value and how many values lie within a tolerance of it. A refresh can delay a
  // preparation, never advance it, so the smallest delay is the governor's own.
  function automatic longint g2_min(longint values[$]);
    longint lo = values[0];
    foreach (values[i]) if (values[i] < lo) lo = values[i];
    return lo;
  endfunction

  function automatic int g2_near(longint values[$], longint lo, int tolerance);
    int count = 0;
    foreach (values[i]) if (values[i] - lo <= tolerance) count++;
    return count;
  endfunction

  longint g2_base_delay;
  longint g2_base_phase;

  function automatic longint g2_predict(longint t_swap);
    longint t;
    if (!g2_free_running) return t_swap + g2_base_delay;
    t = t_swap + g2_base_delay - g2_window;
    while ((t % g2_window) != g2_base_phase) t++;
    while (t < t_swap + g2_base_delay - g2_window / 2) t += g2_window;
    return t;
  endfunction

  task automatic g2_learn_phase(int trials, int high_rate, int low_rate, int tolerance, string what);
    longint t_call;
    g2_delay.delete();
    g2_phase.delete();
    // The first step down of the governor follows no swap, so it only sets the starting rate
    if (watch_rate(0) == high_rate) g2_wait_switches(switches.size() + 1, 20 * g2_window + 5000,
                                                     $sformatf("%s: first governor step down", what));
    for (int k = 0; k < trials; k++) begin
      int n = switches.size();
      g2_software_request(high_rate, t_call);
      g2_wait_switches(n + 1, 20000, $sformatf("%s: software switch to %0d", what, high_rate));
      g2_wait_switches(n + 2, 20 * g2_window + 5000, $sformatf("%s: governor step down", what));
      if (switches[n+1].to_rate != low_rate)
        report_error($sformatf("%s: governor went to rate %0d, expected %0d", what, switches[n+1].to_rate, low_rate));
      g2_delay.push_back(switches[n+1].t_prep - switches[n].t_swap);
      g2_phase.push_back(switches[n+1].t_prep % g2_window);
      $display("[%0t] %s: calibration %0d, step down prepared %0d cycles after the swap, at %0d modulo the window",
               $time, what, k, g2_delay[$], g2_phase[$]);
    end
    g2_base_delay = g2_min(g2_delay);
    g2_base_phase = g2_min(g2_phase);
    if (g2_near(g2_delay, g2_base_delay, tolerance) >= trials - 1) g2_free_running = 0;
    else if (g2_near(g2_phase, g2_base_phase, tolerance) >= trials - 1) g2_free_running = 1;
    else begin
      report_error($sformatf("%s: governor step-down times follow neither the swap nor a fixed window phase", what));
      finish_test();
    end
    $display("[%0t] %s: governor windows %s, step down %0d cycles after the swap", $time, what,
             g2_free_running ? "run freely" : "restart at the swap", g2_base_delay);
  endtask

  // A software request and a governor request around the same cycle
  task automatic test_governor_race();
    localparam int W = 301;
    longint t_call;
    longint lat_sw[$];
    int outcome[$];
    longint offset[$];
    int first_b = 1000;
    int last_a = -1000;
    $display("[%0t] governor_race: software requests swept across the governor's step-down request", $time);
    // All-bank refresh and no MR4 reads keep the channels quiet between switches
    bring_up(0, 0, 0, 0);
    g2_window = W;
    u_apb.wr(CHN_REG_GOV_WINDOW, 32'(W));
    u_apb.wr(CHN_REG_GOV_THRESH, 32'(40 | (200 << 8) | (127 << 16)));
    u_apb.wr(CHN_REG_GOV_CTRL, 32'(1 | (CHN_RATE_3200 << 1) | (CHN_RATE_6400 << 3) | (1 << 5)));
    sw_watch_ready = 1;

    // Learn the governor's timing and the software path at rest
    g2_learn_phase(4, CHN_RATE_6400, CHN_RATE_3200, 4, "governor_race");
    for (int k = 0; k < 2; k++) begin
      int n = switches.size();
      g2_software_request(k == 0 ? CHN_RATE_1600 : CHN_RATE_6400, t_call);
      g2_wait_switches(n + 1, 20000, "governor_race: software switch");
      lat_sw.push_back(switches[n].t_prep - t_call);
      if (k == 1) g2_wait_switches(n + 2, 20 * W + 5000, "governor_race: governor step down");
    end
    $display("[%0t] governor_race: software request to preparation %0d and %0d cycles", $time, lat_sw[0], lat_sw[1]);

    // Sweep: software to 1600 while the governor steps 6400 to 3200
    for (int o = -12; o <= 12; o++) begin
      int n = switches.size();
      longint t_gov;
      longint t_aim;
      int kind;
      g2_software_request(CHN_RATE_6400, t_call);
      g2_wait_switches(n + 1, 20000, "governor_race: back to 6400");
      n = switches.size();
      if (switches[n-1].to_rate != CHN_RATE_6400) begin
        report_error($sformatf("governor_race: rate %0d before trial %0d, expected 6400", switches[n-1].to_rate, o));
        wait_switch_idle(20000, "governor_race: back to 6400");
        continue;
      end
      t_gov = g2_predict(switches[n-1].t_swap);
      t_aim = t_gov - lat_sw[1] + o;
      if (cycle >= t_aim) begin
        report_error($sformatf("governor_race: trial %0d starts too late (cycle %0d, aim %0d)", o, cycle, t_aim));
        continue;
      end
      while (cycle < t_aim) @(posedge clk);
      g2_software_request(CHN_RATE_1600, t_call);
      g2_wait_switches(n + 1, 20000, "governor_race: first switch of a trial");
      wait_switch_idle(20000, "governor_race: trial");
      wait_cycles(2 * W);
      wait_switch_idle(20000, "governor_race: trial");
      // Software first: one switch to 1600. Governor first: 3200, then the held 1600.
      if (switches.size() == n + 1 && switches[n].to_rate == CHN_RATE_1600) kind = 0;
      else if (switches.size() == n + 2 && switches[n].to_rate == CHN_RATE_3200 &&
               switches[n+1].to_rate == CHN_RATE_1600) kind = 1;
      else begin
        kind = 2;
        report_error($sformatf("governor_race: offset %0d gave %0d switches, first to %0d, last to %0d; the software target 1600 must be taken last",
                               o, switches.size() - n, switches[n].to_rate, switches[$].to_rate));
      end
      outcome.push_back(kind);
      offset.push_back(o);
      if (kind == 0 && o > last_a) last_a = o;
      if (kind == 1 && o < first_b) first_b = o;
      $display("[%0t] governor_race: offset %0d, software request at cycle %0d, governor expected at %0d, %s", $time, o,
               t_call, t_gov, kind == 0 ? "software first" : kind == 1 ? "governor first, software held" : "wrong");
    end
    if (first_b == 1000 || last_a == -1000)
      report_error($sformatf("governor_race: the sweep did not bracket the governor's request (last software-first offset %0d, first governor-first offset %0d)",
                             last_a, first_b));
    else if (last_a - first_b >= 4)
      report_error($sformatf("governor_race: outcomes not ordered by request time (software first up to offset %0d, governor first from %0d)",
                             last_a, first_b));
    $display("[%0t] governor_race: software first up to offset %0d, governor first from offset %0d", $time, last_a, first_b);
  endtask

  // A governor step-down request that arrives while a channel leaves deep sleep
  task automatic test_governor_ds_exit();
    localparam int W = 700;
    longint t_call;
    longint t_gov;
    longint t_dsx = -1;
    longint t_dsx_end;
    int n;
    int dse0;
    $display("[%0t] governor_ds_exit: a governor request during a deep-sleep exit", $time);
    chn_dv_pkg::ensure_sets();
    for (int r = 0; r < CHN_NUM_PROFILES; r++) chn_dv_pkg::tset[r][CHN_TP_TXDSM] = short_txdsm(r);
    bring_up(0, 1, 0, 0);
    g2_window = W;
    u_apb.wr(CHN_REG_GOV_WINDOW, 32'(W));
    u_apb.wr(CHN_REG_GOV_THRESH, 32'(40 | (200 << 8) | (127 << 16)));
    u_apb.wr(CHN_REG_GOV_CTRL, 32'(1 | (CHN_RATE_3200 << 1) | (CHN_RATE_6400 << 3) | (6 << 5)));
    sw_watch_ready = 1;
    set_traffic_knobs(0, 100, 8);

    // Governor timing with the power states off
    g2_learn_phase(3, CHN_RATE_6400, CHN_RATE_3200, 150, "governor_ds_exit");

    // Power states on; deep sleep comes long before the sixth quiet window ends
    u_apb.wr(CHN_REG_PWR_PD_IDLE, 32'd8);
    u_apb.wr(CHN_REG_PWR_SR_IDLE, 32'd200);
    u_apb.wr(CHN_REG_PWR_SRPD_IDLE, 32'd100);
    u_apb.wr(CHN_REG_PWR_DS_IDLE, 32'd200);
    u_apb.wr(CHN_REG_PWR_WAKE, 32'(0 | (1 << 16)));
    u_apb.wr(CHN_REG_PWR_CTRL, 32'h1F);
    n = switches.size();
    g2_software_request(CHN_RATE_6400, t_call);
    g2_wait_switches(n + 1, 20000, "governor_ds_exit: software switch to 6400");
    t_gov = g2_predict(switches[n].t_swap);
    dse0 = g_ch_dse(0);
    t_dsx_end = t_gov + 1;
    $display("[%0t] governor_ds_exit: swap at cycle %0d, governor step down expected to prepare at %0d", $time,
             switches[n].t_swap, t_gov);

    // Wake the channels with one read per channel about 400 cycles before the expected request
    while (cycle < t_gov - 400 && switches.size() == n + 1) @(posedge clk);
    if (g_ch_dse(0) == dse0) report_error("governor_ds_exit: channel 0 not in deep sleep before the wake");
    if (switches.size() != n + 1) report_error("governor_ds_exit: governor switched before the wake");
    for (int c = 0; c < NC; c++) post(make_txn(0, c, 8'h2, region_base(0) + 36'(c * 4 * 64), 8'd1, 3'd5, BURST_INCR));
    while (t_dsx < 0 && cycle < t_gov) begin
      @(posedge clk);
      for (int ph = 0; ph < 2; ph++) if (dfi_cmd[ph*5+:5] == CHN_CMD_DSX) t_dsx = cycle;
    end
    if (t_dsx < 0) report_error("governor_ds_exit: no DSX on channel 0 before the expected governor request");
    else begin
      t_dsx_end = t_dsx + watch_tp_cycles(CHN_RATE_6400, CHN_TP_TXDSM);
      $display("[%0t] governor_ds_exit: DSX at cycle %0d, exit time ends at %0d, governor request expected at %0d", $time,
               t_dsx, t_dsx_end, t_gov);
      if (t_gov >= t_dsx_end) report_error("governor_ds_exit: the expected governor request falls after the exit");
    end
    g2_wait_switches(n + 2, 20 * W + 20000, "governor_ds_exit: governor step down");
    wait_switch_idle(20000, "governor_ds_exit: step down");
    if (switches[n+1].to_rate != CHN_RATE_3200)
      report_error($sformatf("governor_ds_exit: switch went to rate %0d, expected 3200", switches[n+1].to_rate));
    if (switches[n+1].t_prep < t_dsx_end)
      report_error($sformatf("governor_ds_exit: preparation at cycle %0d inside the deep-sleep exit that ends at %0d",
                             switches[n+1].t_prep, t_dsx_end));
    if (switches[n+1].t_prep > t_dsx_end + W)
      report_error($sformatf("governor_ds_exit: preparation at cycle %0d, more than a window after the exit, so the request made during the exit was lost",
                             switches[n+1].t_prep));
    $display("[%0t] governor_ds_exit: step down prepared at cycle %0d, %0d cycles after the exit time", $time,
             switches[n+1].t_prep, switches[n+1].t_prep - t_dsx_end);
    wait_idle(50000, "governor_ds_exit: wake reads");
    random_traffic(10, 40, 0, 0, 8192, 0, 3);
    wait_idle(100000, "governor_ds_exit: traffic after the switch");
  endtask

  // Occupancy of channel 0's active copy from the ports. Every read of the test is one line to
  // channel 0 with its port number in the column, so each RD on the DFI names its port. A port's
  // lines in the copy are its accepted reads minus its issued RDs, at most its cap, and the copy
  // holds at most its depth. Reads still in the port's pipeline count too, so this is an upper
  // bound that is exact while the copy is full.
  longint g2_accepted[NP];
  longint g2_issued[NP];
  longint g2_occ_sum[$];
  longint g2_busy_sum[$];
  longint g2_occ_base = -1;
  bit g2_occ_on = 0;

  function automatic longint g2_window_sum(longint sums[$], longint e);
    longint i = e - g2_occ_base;
    if (i - g2_window < 0 || i >= sums.size()) return -1;
    return sums[i] - sums[i-g2_window];
  endfunction

  always @(posedge clk) begin
    if (g2_occ_on) begin
      automatic longint occupancy = 0;
      automatic longint busy = 0;
      for (int p = 0; p < NP; p++) if (s_axi_arvalid[p] && s_axi_arready[p]) g2_accepted[p]++;
      for (int c = 0; c < NC; c++) busy += popcount2(dfi_rddata_en[c*2+:2]) + popcount2(dfi_wrdata_en[c*2+:2]);
      for (int ph = 0; ph < 2; ph++)
        if (dfi_cmd[ph*5+:5] == CHN_CMD_RD && int'(dfi_col[ph*6+:6]) < NP) g2_issued[int'(dfi_col[ph*6+:6])]++;
      for (int p = 0; p < NP; p++) begin
        automatic longint waiting = g2_accepted[p] - g2_issued[p];
        occupancy += (waiting > CAP_RESET) ? CAP_RESET : waiting;
      end
      if (occupancy > RQ_DEPTH) occupancy = RQ_DEPTH;
      if (g2_occ_sum.size() == 0) begin
        g2_occ_base = cycle;
        g2_occ_sum.push_back(0);
        g2_busy_sum.push_back(0);
      end
      g2_occ_sum.push_back(g2_occ_sum[$] + occupancy);
      g2_busy_sum.push_back(g2_busy_sum[$] + busy);
    end
  end

  // Keep every port loaded with one-line reads to bank 0 of channel 0, each to its own row
  bit g2_load = 0;
  task automatic g2_bank_loop();
    while (g2_load) begin
      @(posedge clk);
      for (int p = 0; p < NP; p++)
        while (ports[p].ar_q.size() < 4) begin
          bit [35:0] a = region_base(p) + (36'(p) << 11) + (36'($urandom_range(1, 255)) << 17);
          post(make_txn(0, p, 8'($urandom_range(0, 3)), a, 8'd1, 3'd5, BURST_INCR));
        end
    end
  endtask

  // The governor steps up on queue occupancy alone
  task automatic test_governor_queue();
    localparam int W = 500;
    localparam int HIGH = 200;
    int queue_high = RQ_DEPTH / 2;
    int n;
    longint best_occ = -1;
    longint busy_at_best = -1;
    longint t_prep;
    $display("[%0t] governor_queue: reads to one bank fill a queue at a low data rate", $time);
    bring_up(1, 1, 0, 0);
    // Map with line bits 0 to 4 selecting channel, bank group and bank, the column from bit 5
    // and the row from bit 11
    u_apb.wr(CHN_REG_MAP_CH_MASK, NC == 1 ? 32'h0 : 32'h4);
    u_apb.wr(CHN_REG_MAP_BG0_MASK, 32'h1);
    u_apb.wr(CHN_REG_MAP_BG1_MASK, 32'h2);
    u_apb.wr(CHN_REG_MAP_BA0_MASK, 32'h8);
    u_apb.wr(CHN_REG_MAP_BA1_MASK, 32'h10);
    u_apb.wr(CHN_REG_MAP_POS, 32'h0B05);
    for (int p = 0; p < NP; p++) begin
      g2_accepted[p] = 0;
      g2_issued[p] = 0;
    end
    g2_window = W;
    set_traffic_knobs(0, 100, 16);
    sw_watch_ready = 1;
    request_switch(CHN_RATE_1600);
    wait_switch_idle(20000, "governor_queue: switch to 1600");
    u_apb.wr(CHN_REG_GOV_WINDOW, 32'(W));
    u_apb.wr(CHN_REG_GOV_THRESH, 32'(0 | (HIGH << 8) | (127 << 16)));
    u_apb.wr(CHN_REG_GOV_CTRL, 32'(1 | (CHN_RATE_1600 << 1) | (CHN_RATE_6400 << 3) | (1 << 5)));
    g2_occ_on = 1;
    g2_load = 1;
    n = switches.size();
    fork
      g2_bank_loop();
      begin
        // A full queue with QUEUE_HIGH at its largest value must not step up
        wait_cycles(6 * W);
        if (switches.size() != n) report_error("governor_queue: a step up with QUEUE_HIGH above the queue depth");
        for (longint e = cycle - 3 * W; e <= cycle; e += W)
          $display("[%0t] governor_queue: window to cycle %0d, fullest copy %0d entries on average, %0d busy slots of %0d",
                   $time, e, g2_window_sum(g2_occ_sum, e) / W, g2_window_sum(g2_busy_sum, e), NC * W / 2);
        u_apb.wr(CHN_REG_GOV_THRESH, 32'(0 | (HIGH << 8) | (queue_high << 16)));
        $display("[%0t] governor_queue: QUEUE_HIGH now %0d", $time, queue_high);
        g2_wait_switches(n + 1, 4 * W + 4000, "governor_queue: step up on occupancy");
        g2_load = 0;
      end
    join
    t_prep = switches[n].t_prep;
    if (switches[n].from_rate != CHN_RATE_1600 || switches[n].to_rate != CHN_RATE_3200)
      report_error($sformatf("governor_queue: switch %0d -> %0d, expected 1600 -> 3200", switches[n].from_rate,
                             switches[n].to_rate));
    // A window before the preparation must hold more than QUEUE_HIGH on average, with few busy slots
    for (longint e = t_prep - 1000; e <= t_prep; e++) begin
      longint occ = g2_window_sum(g2_occ_sum, e);
      if (occ > best_occ) begin
        best_occ = occ;
        busy_at_best = g2_window_sum(g2_busy_sum, e);
      end
    end
    $display("[%0t] governor_queue: step up prepared at cycle %0d, fullest window before it %0d entries on average (QUEUE_HIGH %0d), %0d busy slots (HIGH %0d of %0d)",
             $time, t_prep, best_occ / W, queue_high, busy_at_best, (NC * W / 2) * HIGH / 256, NC * W / 2);
    if (best_occ <= longint'(queue_high) * W)
      report_error("governor_queue: no window before the step up held more than QUEUE_HIGH entries on average");
    if (busy_at_best * 256 > longint'(HIGH) * (NC * W / 2))
      report_error("governor_queue: the window also passed HIGH, so occupancy alone is not shown");
    g2_occ_on = 0;
    wait_idle(200000, "governor_queue: reads");
    wait_switch_idle(40000, "governor_queue: last switch");
  endtask
