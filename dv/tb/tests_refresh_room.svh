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

  // Refresh commands of each channel from the request to its SRE, those after arming, and the
  // device model's debt at arming and at the SRE
  bit sp_on = 0;
  bit sp_armed = 0;
  bit sp_armed_q = 0;
  int sp_refpb[NC];
  int sp_refpb_armed[NC];
  int sp_refab[NC];
  int sp_seq_at_request[NC];
  int sp_debt_arm[NC];
  int sp_debt_sre[NC];
  bit sp_sre_seen[NC];

  function automatic void sp_request_start();
    sp_armed = 0;
    for (int c = 0; c < NC; c++) begin
      sp_refpb[c] = 0;
      sp_refpb_armed[c] = 0;
      sp_refab[c] = 0;
      sp_sre_seen[c] = 0;
      sp_seq_at_request[c] = dev_seq_entry(c);
    end
  endfunction

  always @(posedge clk)
    if (sp_on) begin
      if (probe_armed === 1'b1 && !sp_armed_q) begin
        sp_armed = 1;
        for (int c = 0; c < NC; c++) sp_debt_arm[c] = dev_debt(c);
      end
      sp_armed_q = (probe_armed === 1'b1);
      for (int c = 0; c < NC; c++)
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          if (!sp_sre_seen[c]) begin
            if (cmd == CHN_CMD_REFPB) sp_refpb[c]++;
            if (cmd == CHN_CMD_REFPB && sp_armed) sp_refpb_armed[c]++;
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

      // Request just after the pull-in that follows a tick, so that the debt stays below minus 2,
      // where no REFAB may issue, up to self-refresh entry
      owed0 = dev_owed(0);
      while (dev_owed(0) == owed0 && cycle - t0 < 4000) @(posedge clk);
      while ((dev_debt(0) != -SP_CREDIT || dev_debt(NC - 1) != -SP_CREDIT) && cycle - t0 < 4000) @(posedge clk);
      if (cycle - t0 >= 4000) begin
        report_error($sformatf("switch_refpb_threshold: switch %0d, the idle channels did not pull refresh in to CREDIT (debt %0d and %0d)",
                               i, dev_debt(0), dev_debt(NC - 1)));
        continue;
      end
      sp_request_start();
      request_switch(targets[i]);
      wait_switch_idle(20000, "switch_refpb_threshold");
      check_blackout_counter($sformatf("switch_refpb_threshold: switch %0d", i), switches_before);

      for (int c = 0; c < NC; c++) begin
        int seq = dev_seq_entry(c) - sp_seq_at_request[c];
        int least = -SP_CREDIT - threshold;
        $display("[%0t] switch_refpb_threshold: switch %0d to rate code %0d, ch%0d %0d REFPB (%0d the sequencer's, %0d after arming) and %0d REFAB before SRE, debt %0d at arming and %0d at SRE, threshold %0d",
                 $time, i, targets[i], c, sp_refpb[c], seq, sp_refpb_armed[c], sp_refab[c], sp_debt_arm[c],
                 sp_debt_sre[c], threshold);
        if (!sp_armed || !sp_sre_seen[c]) begin
          report_error($sformatf("switch_refpb_threshold: switch %0d, no arming or no SRE seen on channel %0d", i, c));
          continue;
        end
        if (sp_refab[c] > 0)
          report_error($sformatf("switch_refpb_threshold: switch %0d, a REFAB on channel %0d before SRE, so the case was not reached",
                                 i, c));

        // From minus CREDIT to the threshold, where the REFPB stop, which the model's count can lead
        // or trail by one
        if (seq < least)
          report_error($sformatf("switch_refpb_threshold: switch %0d, %0d REFPB of the sequencer on channel %0d before SRE, at least %0d needed from minus CREDIT to the threshold",
                                 i, seq, c, least));
        else reached++;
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

  function automatic int dev_cycles_to_tick(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.guard_next_tick();
    return g_ch[NC-1].u_phy.u_device.guard_next_tick();
  endfunction

  // Cycle of the device model's last interval end, counted or not
  function automatic longint dev_tick_at(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.guard_tick_at;
    return g_ch[NC-1].u_phy.u_device.guard_tick_at;
  endfunction

  // Intervals that the device model let end after an SRX, before tXSR had passed
  function automatic int dev_exit_ticks(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.guard_exit_ticks;
    return g_ch[NC-1].u_phy.u_device.guard_exit_ticks;
  endfunction

  // Self-refresh exits at CREDIT 0 and DEBT_LIMIT 1 with an interval shorter than ceil(tXSR) + W.
  // An interval that ends after the SRX, before tXSR has passed, must add nothing, or refresh
  // turns urgent while tXSR holds its REF command back and the next interval takes the debt past
  // DEBT_LIMIT. Per-bank refresh every 90 cycles (_pb) has W_PB below the interval with the
  // README's sets. All-bank refresh every 200 cycles (_ab) has W_AB below it, and the profiles
  // take a tXSR of 600 ns, longer than the interval. In even rounds the read that wakes the
  // channels is timed so that the device model's next interval ends 0 to 15 cycles after the
  // SRX, and in odd rounds so that it ends on the walk into self-refresh, as in top_sr_walk_due.
  // The device model must count no debt above DEBT_LIMIT.
  localparam int SX_INTERVAL_PB = 90;
  localparam int SX_INTERVAL_AB = 200;
  localparam int SX_TXSR_AB_PS = 600_000;
  localparam int SX_SR_IDLE = 40;
  localparam int SX_ROUNDS = 32;
  localparam int SX_PARK_WAIT = 4000;

  // The PHY model's longest drop of dfi_lp_ack, the L term of X_PD
  localparam int SX_LP_DROP = 16;

  bit sx_on = 0;
  longint sx_srx[NC];
  longint sx_tick_seen[NC];
  int sx_after_srx[NC];

  initial
    for (int c = 0; c < NC; c++) begin
      sx_srx[c] = -1;
      sx_tick_seen[c] = -1;
      sx_after_srx[c] = 0;
    end

  // Intervals that end within 16 cycles after an SRX, by the device model's timer
  always @(posedge clk)
    if (sx_on)
      for (int c = 0; c < NC; c++) begin
        if (dev_tick_at(c) != sx_tick_seen[c]) begin
          sx_tick_seen[c] = dev_tick_at(c);
          if (sx_srx[c] >= 0 && sx_tick_seen[c] >= sx_srx[c] && sx_tick_seen[c] - sx_srx[c] <= 16) begin
            sx_after_srx[c]++;
            $display("[%0t] sr_exit_due: ch%0d interval ended %0d cycles after SRX, device debt %0d", $time, c,
                     sx_tick_seen[c] - sx_srx[c], dev_debt(c));
          end
        end
        if (sx_srx[c] >= 0 && cycle - sx_srx[c] > 16) sx_srx[c] = -1;
        for (int ph = 0; ph < 2; ph++)
          if (dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_SRX) sx_srx[c] = cycle;
      end

  task automatic test_sr_exit_due();
    int arg;
    bit per_bank = 1;
    int interval;
    int txsr_ps = 0;
    longint srx_latency = 20;
    longint pde_latency = 60;
    if ($value$plusargs("PER_BANK=%d", arg)) per_bank = (arg != 0);
    interval = per_bank ? SX_INTERVAL_PB : SX_INTERVAL_AB;
    if (!per_bank) txsr_ps = SX_TXSR_AB_PS;
    void'($value$plusargs("REF_INTERVAL=%d", interval));
    void'($value$plusargs("TXSR_PS=%d", txsr_ps));
    $display("[%0t] sr_exit_due: %s refresh every %0d cycles, %s, CREDIT 0, DEBT_LIMIT 1, power-down and self-refresh",
             $time, per_bank ? "per-bank" : "all-bank", interval,
             txsr_ps > 0 ? $sformatf("tXSR %0d ps", txsr_ps) : "the README's tXSR");

    // W below the interval, ceil(tXSR) + W not below it
    chn_dv_pkg::ensure_sets();
    if (txsr_ps > 0)
      for (int r = 0; r < CHN_NUM_PROFILES; r++) chn_dv_pkg::tset[r][CHN_TP_TXSR] = chn_dv_pkg::ck(txsr_ps, r);
    for (int r = 0; r < 3; r++) begin
      int x_pd = ck_cycles(r, chn_dv_pkg::tp(r, CHN_TP_TCKE) + chn_dv_pkg::tp(r, CHN_TP_TXP)) + SX_LP_DROP + 3;
      int w = urgent_ref_bound(r, per_bank) + x_pd;
      int old_rule = watch_tp_cycles(r, CHN_TP_TXSR) + w;
      $display("sr_exit_due: rate code %0d, W %0d with X_PD %0d, ceil(tXSR) + W %0d, interval %0d", r, w, x_pd, old_rule,
               interval);
      if (w >= interval) report_error("sr_exit_due: REF_INTERVAL breaks the rule W < P");
      if (old_rule < interval) report_error("sr_exit_due: ceil(tXSR) + W is below the interval, so the case is not tested");
    end

    program_profiles();
    program_map();
    program_settings(per_bank, 0, 0, 0);
    u_apb.wr(CHN_REG_REF_INTERVAL, 32'(interval));
    u_apb.wr(CHN_REG_REF_LIMITS, 32'(1 | (0 << 8)));
    u_apb.wr(CHN_REG_PWR_PD_IDLE, 32'd8);
    u_apb.wr(CHN_REG_PWR_SR_IDLE, 32'(SX_SR_IDLE));
    u_apb.wr(CHN_REG_PWR_CTRL, 32'h3);
    start_init();
    wait_init_done();
    set_traffic_knobs(0, 100, 16);
    rd_count_on = 1;
    wk_on = 1;
    sx_on = 1;

    for (int i = 0; i < SX_ROUNDS; i++) begin
      longint tick_at;
      longint post_at;
      longint posted;
      longint t0 = cycle;
      int sre_before;

      // Park first
      while (g_ch[0].u_phy.u_device.pstate != CHN_PST_SR && cycle - t0 < SX_PARK_WAIT) @(posedge clk);
      if (cycle - t0 >= SX_PARK_WAIT) begin
        report_error($sformatf("sr_exit_due: round %0d, channel 0 not in self-refresh after %0d cycles", i, SX_PARK_WAIT));
        break;
      end
      sre_before = rd_sre[0];

      // Aim the SRX just before the tick in even rounds, and the walk onto it in odd ones
      tick_at = cycle + dev_cycles_to_tick(0);
      if (i % 2 == 0) post_at = tick_at - srx_latency - (i / 2) % 16;
      else post_at = tick_at - SX_SR_IDLE - (i / 2) % 16 - pde_latency;
      while (post_at < cycle + 2) post_at += interval;
      while (cycle < post_at) @(posedge clk);
      posted = cycle;
      rd_burst(1, 50, 4);

      // Learn the latencies from the read to SRX and to the next PDE
      while (!(sx_srx[0] >= posted) && cycle < posted + 400) @(posedge clk);
      if (i % 2 == 0 && sx_srx[0] >= posted) srx_latency = sx_srx[0] - posted;
      wait_idle(40000, "wake read");
      while (wk_pde[0] < posted && cycle < posted + 2000) @(posedge clk);
      if (i % 2 == 1 && wk_pde[0] >= posted) pde_latency = wk_pde[0] - posted;

      // Wait for the channel to park again
      while (rd_sre[0] == sre_before && cycle < posted + 3000) @(posedge clk);
      wait_cycles(20);
    end
    wk_on = 0;
    sx_on = 0;
    rd_count_on = 0;
    rd_report("sr_exit_due", "end");
    rd_check_counts("sr_exit_due", 1, 0);
    for (int c = 0; c < NC; c++) begin
      $display("MEASURED sr_exit_due_exit_ticks ch%0d %0d intervals ended within 16 cycles after SRX, %0d before tXSR after it",
               c, sx_after_srx[c], dev_exit_ticks(c));
      $display("sr_exit_due: ch%0d %0d walks into self-refresh stopped by a refresh, %0d went on to SRE after an interval end",
               c, wk_stopped[c], wk_passed[c]);
      if (dev_exit_ticks(c) < SX_ROUNDS / 2 || sx_after_srx[c] == 0)
        report_error($sformatf("sr_exit_due: %0d intervals ended before tXSR after an SRX on channel %0d, %0d of them just after it, so the case was not reached",
                               dev_exit_ticks(c), c, sx_after_srx[c]));
      if (rd_sre[c] < SX_ROUNDS / 2)
        report_error($sformatf("sr_exit_due: channel %0d entered self-refresh only %0d times", c, rd_sre[c]));
    end
    if (wk_stopped[0] + wk_passed[0] == 0)
      report_error("sr_exit_due: no interval ended on a walk into self-refresh, so that case was not reached");
  endtask
