  // Rate governor by day and by night

  localparam int GV_WINDOW = 2000;
  localparam int GV_QUIET = 2;
  localparam int GV_LOW = 40;
  localparam int GV_HIGH = 160;
  localparam int GV_QUEUE_HIGH = 127;
  localparam int GV_FLOOR = CHN_RATE_1600;
  localparam int GV_CEILING = CHN_RATE_6400;
  // Cycles from a window end to the preparation's MRW of MR16: power-state exits and the wait for
  // a gap in the traffic
  localparam int GV_LATENCY = 600;
  localparam int GV_TXDSM_16CK = 64;

  bit gv_on = 0;
  longint gv_base = 0;
  longint gv_prefix[$];
  longint gv_dsx_last = -1000000;
  longint gv_quiet_since = -1;
  longint gv_swap_seen = -1;
  longint gv_high_since = -1;
  bit gv_live_flag = 0;
  int gv_checked = 0;
  int gv_seen = 0;
  int gv_wrong = 0;

  // Slots a window offers at a rate, all channels
  function automatic longint gv_offered(int rate);
    if (rate == CHN_RATE_6400) return 2 * NC * GV_WINDOW;
    if (rate == CHN_RATE_3200) return NC * GV_WINDOW;
    return NC * GV_WINDOW / 2;
  endfunction

  // Busy slots of the window that ends before cycle e (absolute), -1 if not recorded
  function automatic longint gv_window(longint e);
    longint i = e - gv_base;
    if (i - GV_WINDOW < 0 || i >= gv_prefix.size()) return -1;
    return gv_prefix[i] - gv_prefix[i-GV_WINDOW];
  endfunction

  always @(posedge clk) begin
    if (gv_on) begin
      automatic longint busy = 0;
      automatic int rate0 = watch_rate(0);
      automatic longint w;
      for (int c = 0; c < NC; c++) begin
        busy += popcount2(dfi_rddata_en[c*2+:2]) + popcount2(dfi_wrdata_en[c*2+:2]);
        for (int ph = 0; ph < 2; ph++) if (dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_DSX) gv_dsx_last = cycle;
      end
      if (gv_prefix.size() == 0) begin
        gv_base = cycle;
        gv_prefix.push_back(0);
      end
      gv_prefix.push_back(gv_prefix[$] + busy);

      // Runs of windows since the last swap that are clearly quiet or clearly busy
      if (sw_last_swap != gv_swap_seen) begin
        gv_swap_seen = sw_last_swap;
        gv_quiet_since = -1;
        gv_high_since = -1;
        gv_live_flag = 0;
      end
      w = gv_window(cycle + 1);
      if (sw_phase != SW_IDLE || w < 0 || cycle + 1 - GV_WINDOW < sw_last_swap) begin
        gv_quiet_since = -1;
        gv_high_since = -1;
      end else begin
        automatic longint low_thr = gv_offered(rate0) * GV_LOW / 256;
        automatic longint high_thr = gv_offered(rate0) * GV_HIGH / 256;
        if (10 * w < 9 * low_thr) begin
          if (gv_quiet_since < 0) gv_quiet_since = cycle;
        end else begin
          gv_quiet_since = -1;
        end
        if (10 * w > 11 * high_thr) begin
          if (gv_high_since < 0) gv_high_since = cycle;
        end else begin
          gv_high_since = -1;
        end
        if (!gv_live_flag && rate0 < GV_FLOOR && gv_quiet_since >= 0 &&
            cycle - gv_quiet_since > (GV_QUIET + 1) * GV_WINDOW + GV_LATENCY) begin
          gv_live_flag = 1;
          gv_wrong++;
          report_error($sformatf("governor: every window for %0d cycles was below %0d of %0d slots at rate %0d, no step down",
                                 cycle - gv_quiet_since + GV_WINDOW, low_thr, gv_offered(rate0), rate0));
        end
        if (!gv_live_flag && rate0 > GV_CEILING && gv_high_since >= 0 &&
            cycle - gv_high_since > GV_WINDOW + GV_LATENCY) begin
          gv_live_flag = 1;
          gv_wrong++;
          report_error($sformatf("governor: every window for %0d cycles passed the high threshold of %0d slots at rate %0d, no step up",
                                 cycle - gv_high_since + GV_WINDOW, high_thr, rate0));
        end
      end
    end
  end

  // Judge a governor switch against the windows before its preparation
  function automatic void gv_judge(watch_switch_t s, longint prev_swap);
    longint lat = GV_LATENCY;
    longint low_thr = gv_offered(s.from_rate) * GV_LOW / 256;
    longint high_thr = gv_offered(s.from_rate) * GV_HIGH / 256;
    bit ok = 0;
    longint best = -1;
    if (s.t_prep - gv_dsx_last < 2 * GV_TXDSM_16CK * 16 * 2 + GV_LATENCY) lat += 2 * GV_TXDSM_16CK * 16 * 2;
    gv_seen++;
    if (s.to_rate == s.from_rate + 1) begin
      // Step down: QUIET windows in a row, each below LOW, all after the previous swap
      if (s.from_rate >= GV_FLOOR) report_error($sformatf("governor stepped down from rate %0d, its floor is %0d", s.from_rate, GV_FLOOR));
      for (longint e = s.t_prep - lat; e <= s.t_prep && !ok; e++) begin
        bit quiet = (e - GV_QUIET * GV_WINDOW >= prev_swap - 16);
        longint worst = 0;
        for (int k = 0; k < GV_QUIET && quiet; k++) begin
          longint v = gv_window(e - k * GV_WINDOW);
          if (v < 0 || 100 * v >= 105 * low_thr + 200) quiet = 0;
          if (v > worst) worst = v;
        end
        if (quiet) begin
          ok = 1;
          best = worst;
        end
      end
      $display("[%0t] governor: step down %0d -> %0d prepared at cycle %0d, %s (threshold %0d of %0d slots)", $time,
               s.from_rate, s.to_rate, s.t_prep, ok ? $sformatf("%0d quiet windows found, largest %0d", GV_QUIET, best) :
               "no run of quiet windows before it", low_thr, gv_offered(s.from_rate));
    end else if (s.to_rate == s.from_rate - 1) begin
      // Step up: a window above HIGH just before the decision
      if (s.from_rate <= GV_CEILING) report_error($sformatf("governor stepped up from rate %0d, its ceiling is %0d", s.from_rate, GV_CEILING));
      for (longint e = s.t_prep - lat; e <= s.t_prep; e++) begin
        longint v = gv_window(e);
        if (v > best) best = v;
      end
      ok = (100 * best + 200 > 95 * high_thr);
      $display("[%0t] governor: step up %0d -> %0d prepared at cycle %0d, busiest window before it %0d of %0d slots (threshold %0d)",
               $time, s.from_rate, s.to_rate, s.t_prep, best, gv_offered(s.from_rate), high_thr);
    end else begin
      report_error($sformatf("governor: switch from rate %0d to %0d is not one step", s.from_rate, s.to_rate));
    end
    gv_checked++;
    if (!ok) begin
      gv_wrong++;
      report_error($sformatf("governor: switch %0d -> %0d at cycle %0d does not follow from the measured windows",
                             s.from_rate, s.to_rate, s.t_prep));
    end
  endfunction

  // Judge each new governor switch as the watch records it
  int gv_judged = 0;
  always @(posedge clk) begin
    while (gv_on && gv_judged < switches.size()) begin
      automatic longint prev = (gv_judged > 0) ? switches[gv_judged-1].t_swap : gv_base;
      if (!switches[gv_judged].by_software) gv_judge(switches[gv_judged], prev);
      gv_judged++;
    end
  end

  // Load generators: reads and writes of whole lines, heavy or at a set line interval
  bit gv_heavy = 0;
  int gv_light_interval = 0;
  int gv_lines_posted = 0;

  task automatic gv_traffic_loop(ref bit run);
    int next_line[NP];
    for (int p = 0; p < NP; p++) next_line[p] = 0;
    while (run) begin
      @(posedge clk);
      if (gv_heavy) begin
        for (int p = 0; p < (NP > 3 ? 3 : NP); p++) begin
          while (ports[p].ar_q.size() + ports[p].aw_q.size() < 6) begin
            bit wr = ($urandom_range(0, 3) == 0);
            bit [35:0] a = region_base(p) + (36'($urandom_range(0, 4095)) << 6);
            post(make_txn(wr, p, 8'($urandom_range(0, 3)), a, 8'd7, 3'd5, BURST_INCR));
            gv_lines_posted += 4;
          end
        end
      end else if (gv_light_interval > 0 && $urandom_range(1, gv_light_interval) == 1) begin
        int p = $urandom_range(0, NP - 1);
        bit wr = ($urandom_range(0, 2) == 0);
        bit [35:0] a = region_base(p) + (36'($urandom_range(0, 4095)) << 6);
        post(make_txn(wr, p, 8'($urandom_range(0, 3)), a, 8'd1, 3'd5, BURST_INCR));
        gv_lines_posted++;
      end
    end
  endtask

  // Wait until the watch records the given number of switches, with a bound
  task automatic gv_wait_switches(int count, int limit, string what);
    longint t0 = cycle;
    while (switches.size() < count && cycle - t0 < limit) @(posedge clk);
    if (switches.size() < count)
      report_error($sformatf("governor: %s not seen within %0d cycles (%0d switches so far, rate %0d)", what, limit,
                             switches.size(), watch_rate(0)));
    else
      $display("[%0t] governor: %s seen, rate now %0d", $time, what, watch_rate(0));
  endtask

  task automatic test_governor();
    bit run = 1;
    bit [31:0] status;
    longint pd0, sr0, ds0;
    int limit_down = (GV_QUIET + 2) * GV_WINDOW + 4000;
    int limit_up = 2 * GV_WINDOW + 4000;
    $display("[%0t] governor: day and night with the rate governor, %0d-cycle windows, %0d quiet windows, LOW %0d, HIGH %0d",
             $time, GV_WINDOW, GV_QUIET, GV_LOW, GV_HIGH);
    // A short deep-sleep exit keeps the run short; the device model checks the same value
    chn_dv_pkg::ensure_sets();
    for (int r = 0; r < CHN_NUM_PROFILES; r++) chn_dv_pkg::tset[r][CHN_TP_TXDSM] = short_txdsm(r);
    // All-bank refresh, so that an idle channel can reach self-refresh
    bring_up(0, 1, 0, 0);

    // Program the governor and power settings once
    u_apb.wr(CHN_REG_PWR_PD_IDLE, 32'd8);
    u_apb.wr(CHN_REG_PWR_SR_IDLE, 32'd600);
    u_apb.wr(CHN_REG_PWR_SRPD_IDLE, 32'd300);
    u_apb.wr(CHN_REG_PWR_DS_IDLE, 32'd400);
    u_apb.wr(CHN_REG_PWR_WAKE, 32'(64 | (4 << 16)));
    u_apb.wr(CHN_REG_PWR_CTRL, 32'h1F);
    u_apb.wr(CHN_REG_GOV_WINDOW, 32'(GV_WINDOW));
    u_apb.wr(CHN_REG_GOV_THRESH, 32'(GV_LOW | (GV_HIGH << 8) | (GV_QUEUE_HIGH << 16)));
    u_apb.wr(CHN_REG_GOV_CTRL, 32'(1 | (GV_FLOOR << 1) | (GV_CEILING << 3) | (GV_QUIET << 5)));
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    set_traffic_knobs(0, 100, 16);
    sw_watch_ready = 1;
    gv_on = 1;
    pd0 = pde_count;
    sr0 = sre_count;
    ds0 = dse_count;
    $display("[%0t] governor: settings written, no APB write from here to the end of the night", $time);

    fork
      gv_traffic_loop(run);
      begin
        // Day: heavy load at 6400 for three windows, no step
        gv_heavy = 1;
        wait_cycles(3 * GV_WINDOW / 2);
        if (switches.size() != 0) report_error("governor: switched under heavy load at 6400");
        $display("[%0t] governor: day at 6400, %0d lines posted, no switch", $time, gv_lines_posted);

        // Night: about 5% of the peak, one line per 20 cycles per two channels
        gv_heavy = 0;
        gv_light_interval = 40 / NC;
        $display("[%0t] governor: night, one line per %0d cycles", $time, gv_light_interval);
        gv_wait_switches(1, limit_down, "step down to 3200");
        gv_wait_switches(2, limit_down + 2 * GV_WINDOW, "step down to 1600");
        wait_cycles(2 * GV_WINDOW);
        if (pde_count == pd0) report_error("governor: no power-down entry at night");
        $display("[%0t] governor: %0d power-down entries at night", $time, pde_count - pd0);

        // Deep night: no load, the idle timers park the DRAM down to deep sleep
        gv_light_interval = 0;
        wait_idle(50000, "night traffic");
        wait_cycles(3000);
        if (sre_count == sr0) report_error("governor: no self-refresh entry with the channels idle");
        if (dse_count == ds0) report_error("governor: no deep-sleep entry with the channels idle");
        $display("[%0t] governor: idle, %0d self-refresh and %0d deep-sleep entries", $time, sre_count - sr0,
                 dse_count - ds0);

        // Morning: heavy load wakes the DRAM from deep sleep and the governor steps back up
        gv_heavy = 1;
        gv_wait_switches(3, limit_up + 4 * GV_TXDSM_16CK * 16, "step up to 3200");
        gv_wait_switches(4, limit_up + 2 * GV_WINDOW, "step up to 6400");
        wait_cycles(2 * GV_WINDOW);
        if (switches.size() != 4) report_error($sformatf("governor: %0d switches by the end of the day, expected 4", switches.size()));
        if (count_switches(1) != 0) report_error("governor: a switch was attributed to software");
        $display("[%0t] governor: back at rate %0d after the night, %0d switches", $time, watch_rate(0), switches.size());

        // Software requests while a governor switch runs: held, and the latest target is taken
        gv_heavy = 0;
        gv_light_interval = 40 / NC;
        while (sw_phase == SW_IDLE && switches.size() == 4) @(posedge clk);
        if (sw_phase != SW_IDLE && sw_phase < SW_LATCHED) begin
          $display("[%0t] governor: its step down runs, software requests 6400 and then 1600", $time);
          request_switch(CHN_RATE_6400);
          request_switch(CHN_RATE_1600);
          u_apb.rd(CHN_REG_STATUS, status);
          if (sw_phase != SW_IDLE && sw_phase < SW_LATCHED &&
              (!status[10] || status[9:8] != 2'(CHN_RATE_1600)))
            report_error($sformatf("governor: STATUS 0x%08h during the governor switch, expected PENDING with target %0d",
                                   status, CHN_RATE_1600));
          gv_wait_switches(6, 4 * GV_WINDOW, "held software switch");
          if (switches.size() >= 6 && (switches[4].by_software || !switches[5].by_software ||
                                       switches[5].to_rate != CHN_RATE_1600))
            report_error("governor: the held software request was not taken after the governor switch");
        end else begin
          report_error("governor: the step down was not seen in time to place software requests inside it");
        end

        // Day again from 1600, then a software switch to 6400 while the governor wants a step up
        gv_heavy = 1;
        gv_light_interval = 0;
        wait_cycles(GV_WINDOW / 2);
        request_switch(CHN_RATE_6400);
        wait_switch_idle(8 * GV_WINDOW, "software switch to 6400");
        wait_cycles(2 * GV_WINDOW);
        gv_heavy = 0;
        run = 0;
      end
    join
    wait_idle(200000, "end of the day");
    wait_cycles(200);
    gv_on = 0;
    $display("[%0t] governor: %0d governor switches judged, %0d software switches, %0d wrong or missing decisions, %0d lines",
             $time, gv_checked, count_switches(1), gv_wrong, gv_lines_posted);
    if (gv_checked < 4) report_error($sformatf("governor: only %0d governor switches judged", gv_checked));
    if (sw_budget_misses == 0) $display("governor: every blackout within its budget");
  endtask
