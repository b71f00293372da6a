  // Switches at the fastest MR4 refresh rate with the README's refresh settings

  // Codes 101 to 111 all give four times the nominal rate, and 101 raises no alarm
  localparam int FM_CODE = 5;
  localparam int FM_MR4_INTERVAL = 1000;
  localparam int FM_CODE_WAIT = 3000;
  localparam int FM_SWITCH_WAIT = 40000;

  // Every ordered pair of the three rates from the boot rate of 6400 MT/s
  int fm_targets[6] = '{CHN_RATE_3200, CHN_RATE_1600, CHN_RATE_6400, CHN_RATE_1600, CHN_RATE_3200, CHN_RATE_6400};

  // Figures of one switch beyond what the watch keeps
  typedef struct {
    longint drain;
    longint drain_intervals;
    int step4_refs;
    int running_refs;
    longint running_rest;
    longint last_ref_gap;
    bit code_ok;
    bit mission;
  } fm_switch_t;

  fm_switch_t fm_results[$];

  function automatic bit fm_code_in_force();
    for (int c = 0; c < NC; c++) if (watch_code(c, 0) != FM_CODE || watch_code(c, 1) != FM_CODE) return 0;
    return 1;
  endfunction

  task automatic fm_wait_code(string who);
    longint t0 = cycle;
    while (!fm_code_in_force() && cycle - t0 < FM_CODE_WAIT) @(posedge clk);
    if (!fm_code_in_force())
      report_error($sformatf("%s: MR4 code %0d not in force %0d cycles after it was set (device codes %0d and %0d)",
                             who, FM_CODE, FM_CODE_WAIT, watch_code(0, 0), watch_code(NC - 1, 0)));
  endtask

  // Refresh commands of the last switch around the start of its blackout: those after it, before
  // the SRE, and those before it whose tRFC of the old set still ran at the start
  function automatic fm_switch_t fm_measure(bit code_ok);
    fm_switch_t f;
    watch_switch_t s = switches[$];
    longint start = s.t_swap - s.blackout;
    f.drain = (s.last_data >= s.t_arm) ? s.last_data - s.t_arm : 0;
    f.drain_intervals = f.drain / watch_ref_period();
    f.step4_refs = 0;
    f.running_refs = 0;
    f.running_rest = 0;
    f.last_ref_gap = -1;
    f.code_ok = code_ok;
    f.mission = (s.relock >= watch_relock_floor(s.to_rate)) && s.allow == 0 && s.limit == s.budget;
    for (int c = 0; c < NC; c++)
      for (int k = 0; k < sw_ref_at[c].size(); k++) begin
        longint rest;
        if (sw_ref_at[c][k] > start) begin
          f.step4_refs++;
          continue;
        end
        if (f.last_ref_gap < 0 || start - sw_ref_at[c][k] < f.last_ref_gap) f.last_ref_gap = start - sw_ref_at[c][k];
        rest = sw_ref_at[c][k] + watch_tp_cycles(s.from_rate, sw_ref_ab[c][k] ? CHN_TP_TRFCAB : CHN_TP_TRFCPB) - start;
        if (rest > 0) begin
          f.running_refs++;
          if (rest > f.running_rest) f.running_rest = rest;
        end
      end
    return f;
  endfunction

  // Request one switch and wait for the watch to close it
  task automatic fm_switch(string who, int target);
    int count_before = switches.size();
    bit code_ok = fm_code_in_force();
    fm_switch_t f;
    if (!code_ok)
      report_error($sformatf("%s: switch to rate %0d requested with device MR4 codes %0d and %0d, not %0d", who,
                             target, watch_code(0, 0), watch_code(NC - 1, 0), FM_CODE));
    request_switch(target);
    wait_switch_idle(FM_SWITCH_WAIT, who);
    check_blackout_counter($sformatf("%s: switch to rate %0d", who, target), count_before);
    if (switches.size() <= count_before) return;
    f = fm_measure(code_ok);
    fm_results.push_back(f);
    $display("MEASURED %s %0d->%0d blackout %0d limit %0d (budget %0d, relock %0d, tFC %0d) drain %0d cycles = %0d intervals of %0d, refresh after the blackout start %0d, running at it %0d (rest %0d cycles), last refresh %0d cycles before it, debt ch0 %0d",
             who, switches[$].from_rate, switches[$].to_rate, switches[$].blackout, switches[$].limit,
             switches[$].budget, switches[$].relock, watch_relock_floor(switches[$].to_rate), f.drain,
             f.drain_intervals, watch_ref_period(), f.step4_refs, f.running_refs, f.running_rest, f.last_ref_gap, dev_debt(0));
  endtask

  // Goals and closing checks shared by both tests
  task automatic fm_close(string who, int first, int first_result, bit refresh_out);
    bit seen[3][3];
    for (int f = 0; f < 3; f++) for (int t = 0; t < 3; t++) seen[f][t] = 0;
    for (int k = first; k < switches.size(); k++) seen[switches[k].from_rate][switches[k].to_rate] = 1;
    for (int f = 0; f < 3; f++)
      for (int t = 0; t < 3; t++)
        if (f != t && !seen[f][t]) report_error($sformatf("%s: no switch from rate %0d to %0d", who, f, t));
    for (int k = first_result; k < fm_results.size(); k++) begin
      automatic watch_switch_t s = switches[first + k - first_result];
      if (!fm_results[k].mission)
        report_error($sformatf("%s: switch %0d -> %0d not held to the mission's budget (relock %0d, tFC %0d, allowance %0d)",
                               who, s.from_rate, s.to_rate, s.relock, watch_relock_floor(s.to_rate), s.allow));
      if (fm_results[k].drain == 0)
        report_error($sformatf("%s: switch %0d -> %0d armed with no request to drain", who, s.from_rate, s.to_rate));
      if (refresh_out && fm_results[k].step4_refs > 0)
        report_error($sformatf("%s: switch %0d -> %0d has %0d refresh commands inside the blackout with the switch rules kept",
                               who, s.from_rate, s.to_rate, fm_results[k].step4_refs));
    end
    rd_check_counts(who, chn_dv_pkg::REF_DEBT_LIMIT, chn_dv_pkg::REF_CREDIT);
  endtask

  // Bring-up with the README's refresh settings, MR4 reads every FM_MR4_INTERVAL cycles, and the
  // device's MR4 code at the fastest rate once initialization is done
  task automatic fm_bring_up(string who, bit per_bank);
    bit rules_kept;
    program_profiles();
    program_map();
    program_settings(per_bank, 1, 0, 0);
    u_apb.wr(CHN_REG_MR4_INTERVAL, 32'(FM_MR4_INTERVAL));
    dev_readback_check(1);
    // The strict check takes no account of the sequencer's REFAB, which may pass CREDIT with PER_BANK set
    dev_credit_check(!per_bank);
    start_init();
    wait_init_done();
    rd_set_temperature(FM_CODE);
    fm_wait_code(who);
    // Judge every profile as a switch target, from each active rate in turn
    rules_kept = 1'b1;
    for (int r = 0; r < CHN_NUM_PROFILES; r++) rules_kept &= watch_switch_rules_kept(r);
    if (!rules_kept)
      report_error($sformatf("%s: the README's refresh settings break the switch rules of the Refresh section", who));
    $display("[%0t] %s: MR4 code %0d in force, refresh interval %0d cycles, self-refresh threshold %0d",
             $time, who, FM_CODE, watch_ref_period(), g_ch[0].u_phy.u_device.sr_threshold());
  endtask

  // Short drains under steady traffic on every bank: three bursts open per port
  task automatic test_switch_fast_mr4();
    bit per_bank = 1;
    int arg;
    int first;
    int first_result = fm_results.size();
    if ($value$plusargs("PER_BANK=%d", arg)) per_bank = (arg != 0);
    $display("[%0t] switch_fast_mr4: %s refresh, MR4 code %0d, switches at every pair of rates under traffic", $time,
             per_bank ? "per-bank" : "all-bank", FM_CODE);
    fm_bring_up("switch_fast_mr4", per_bank);
    set_traffic_knobs(0, 100, 3);
    rd_count_on = 1;
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    corner_feed_on = 1;
    fork
      corner_feed(40, 3);
    join_none
    first = switches.size();
    foreach (fm_targets[i]) begin
      wait_cycles(600 + $urandom_range(0, watch_ref_period()));
      fm_switch("switch_fast_mr4", fm_targets[i]);
    end
    corner_feed_on = 0;
    wait_idle(200000, "traffic after the switches");
    rd_count_on = 0;
    fm_close("switch_fast_mr4", first, first_result, 1);
  endtask

  // Hot-bank backlog: every port keeps a number of one-line reads open, each to a line of its own
  // pool in bank 0, one row per line, so that nearly every read costs tRC and the drain grows
  // with the number of open reads. The pool is written first, so that every read has data to
  // check, and writes of the fill that wait below the write watermark drain with the first
  // switch.
  localparam int LD_POOL = 64;
  bit ld_feed_on = 0;

  function automatic bit [35:0] ld_pool_addr(int p, int i);
    bit [35:0] row = 36'(p * LD_POOL + i);
    bit [35:0] col = 36'((i * 7) % 64);
    if (NC == 1) return (row << 16) + (col << 10);
    return (row << 17) + (col << 11) + (36'(i % 2) << 8);
  endfunction

  task automatic ld_fill();
    for (int p = 0; p < NP; p++)
      for (int i = 0; i < LD_POOL; i++) post(make_txn(1, p, 8'(i % 4), ld_pool_addr(p, i), 8'd0, 3'd5, BURST_INCR));
    wait_idle(200000, "hot-bank fill");
  endtask

  // With a hot channel named, the backlog goes to that channel alone, so that the other channel
  // empties early and owes refresh while the hot one still drains
  int ld_hot_channel = -1;

  function automatic int ld_pick();
    if (NC > 1 && ld_hot_channel >= 0) return 2 * $urandom_range(0, LD_POOL / 2 - 1) + ld_hot_channel;
    return $urandom_range(0, LD_POOL - 1);
  endfunction

  task automatic ld_feed();
    while (ld_feed_on) begin
      for (int p = 0; p < NP; p++)
        while (ports[p].ar_q.size() < 2)
          post(make_txn(0, p, 8'($urandom_range(0, 3)), ld_pool_addr(p, ld_pick()), 8'd0, 3'd5, BURST_INCR));
      @(posedge clk);
    end
  endtask

  // Open reads per port before each switch
  int ld_depths[12] = '{4, 5, 6, 8, 12, 16, 4, 5, 7, 10, 14, 16};

  task automatic test_switch_long_drain();
    int first;
    int first_result = fm_results.size();
    int long_drains = 0;
    void'($value$plusargs("HOT_CHANNEL=%d", ld_hot_channel));
    $display("[%0t] switch_long_drain: per-bank refresh, MR4 code %0d, switches armed behind a hot-bank backlog on %s",
             $time, FM_CODE, (NC > 1 && ld_hot_channel >= 0) ? $sformatf("channel %0d alone", ld_hot_channel) :
             "every channel");
    fm_bring_up("switch_long_drain", 1);
    set_traffic_knobs(0, 100, 16);
    ld_fill();
    $display("[%0t] switch_long_drain: %0d lines of bank 0 written on every port", $time, LD_POOL);
    rd_count_on = 1;
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    ld_feed_on = 1;
    fork
      ld_feed();
    join_none
    first = switches.size();
    foreach (ld_depths[i]) begin
      set_traffic_knobs(0, 100, ld_depths[i]);
      wait_cycles(800 + $urandom_range(0, watch_ref_period()));
      fm_switch("switch_long_drain", fm_targets[i % 6]);
      if (fm_results[$].drain_intervals >= 14) long_drains++;
    end
    ld_feed_on = 0;
    wait_idle(200000, "traffic after the switches");
    rd_count_on = 0;
    $display("MEASURED switch_long_drain %0d of %0d switches drained for 14 intervals or more", long_drains,
             $size(ld_depths));
    if (long_drains < $size(ld_depths))
      report_error($sformatf("switch_long_drain: only %0d switches drained for 14 intervals or more", long_drains));
    fm_close("switch_long_drain", first, first_result, 0);
  endtask

  // Short drains whose first pull-in falls near their end. The idle channels pull refresh in to
  // CREDIT, traffic then raises the debt by one per interval, and each request is timed from the
  // device model's tick to a debt of -6, a little later each round, so that in some rounds the
  // preparation ends with the debt at the floor of -3 and the tick to -2 comes during the drain.
  localparam int PE_SWITCHES = 24;
  localparam int PE_STEP = 3;
  localparam int PE_WAIT = 4000;

  // The channels tick together but pay refresh on their own, so the aim follows channel 0
  task automatic pe_wait_debt(string who, int debt, bit at_most);
    longint t0 = cycle;
    while (cycle - t0 < PE_WAIT) begin
      if (at_most ? dev_debt(0) <= debt : dev_debt(0) == debt) return;
      @(posedge clk);
    end
    report_error($sformatf("%s: channel 0 device debt %0d, not %s %0d, after %0d cycles", who, dev_debt(0),
                           at_most ? "at most" : "at", debt, PE_WAIT));
  endtask

  // Reads of a written set of lines on every bank, so that the channels go idle between rounds
  // with no write left below the watermark
  localparam int PE_LINES = 128;
  bit pe_feed_on = 0;

  function automatic bit [35:0] pe_addr(int p, int i);
    return region_base(p) + (36'(i / 32) << 17) + (36'(i % 32) << 6);
  endfunction

  task automatic pe_feed();
    while (pe_feed_on) begin
      for (int p = 0; p < NP; p++)
        while (ports[p].ar_q.size() < 2)
          post(make_txn(0, p, 8'($urandom_range(0, 3)), pe_addr(p, $urandom_range(0, PE_LINES - 1)), 8'd0, 3'd5,
                        BURST_INCR));
      @(posedge clk);
    end
  endtask

  task automatic test_switch_pull_in_edge();
    int first;
    int first_result = fm_results.size();
    int drain_refs = 0;
    $display("[%0t] switch_pull_in_edge: per-bank refresh, MR4 code %0d, requests timed so that the drain's first pull-in falls near its end",
             $time, FM_CODE);
    fm_bring_up("switch_pull_in_edge", 1);
    set_traffic_knobs(0, 100, 16);
    for (int p = 0; p < NP; p++)
      for (int i = 0; i < PE_LINES; i++) post(make_txn(1, p, 8'(i % 4), pe_addr(p, i), 8'd0, 3'd5, BURST_INCR));
    wait_idle(200000, "fill");
    set_traffic_knobs(0, 100, 2);
    rd_count_on = 1;
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    first = switches.size();
    for (int i = 0; i < PE_SWITCHES; i++) begin
      automatic int offset = i * PE_STEP;
      automatic int depth = 2 + 2 * (i % 3);
      wait_idle(200000, "traffic before the pull-in to CREDIT");
      pe_wait_debt("switch_pull_in_edge", -int'(chn_dv_pkg::REF_CREDIT), 1);
      set_traffic_knobs(0, 100, depth);
      pe_feed_on = 1;
      fork
        pe_feed();
      join_none
      pe_wait_debt("switch_pull_in_edge", -7, 0);
      pe_wait_debt("switch_pull_in_edge", -6, 0);
      wait_cycles(offset);
      $display("[%0t] switch_pull_in_edge: request %0d cycles after the tick to a debt of -6, %0d reads open per port",
               $time, offset, depth);
      fm_switch("switch_pull_in_edge", fm_targets[i % 6]);
      pe_feed_on = 0;

      // Refresh commands after arming and before the start of the blackout are pull-ins of the drain
      begin
        automatic watch_switch_t s = switches[$];
        automatic longint start = s.t_swap - s.blackout;
        automatic int n = 0;
        for (int c = 0; c < NC; c++)
          foreach (sw_ref_at[c][k]) if (sw_ref_at[c][k] >= s.t_arm && sw_ref_at[c][k] <= start) n++;
        if (n > 0) drain_refs++;
        $display("MEASURED switch_pull_in_edge offset %0d: %0d refresh commands in the drain, last %0d cycles before the blackout start",
                 offset, n, fm_results[$].last_ref_gap);
      end
    end
    wait_idle(200000, "traffic after the switches");
    rd_count_on = 0;
    $display("MEASURED switch_pull_in_edge %0d of %0d switches pulled refresh in during the drain", drain_refs,
             PE_SWITCHES);
    if (drain_refs == 0) report_error("switch_pull_in_edge: no switch pulled refresh in during its drain");
    fm_close("switch_pull_in_edge", first, first_result, 0);
  endtask
