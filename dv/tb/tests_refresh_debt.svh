  // Refresh debt, credit and MR4 reads at the tests' settings

  // Refresh and MR4 commands seen on the DFI per channel
  bit rd_count_on = 0;
  int rd_refab[NC];
  int rd_refpb[NC];
  int rd_sre[NC];
  int rd_mr4[NC];

  initial
    for (int c = 0; c < NC; c++) begin
      rd_refab[c] = 0;
      rd_refpb[c] = 0;
      rd_sre[c] = 0;
      rd_mr4[c] = 0;
    end

  always @(posedge clk)
    if (rd_count_on)
      for (int c = 0; c < NC; c++)
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          if (cmd == CHN_CMD_REFAB) rd_refab[c]++;
          if (cmd == CHN_CMD_REFPB) rd_refpb[c]++;
          if (cmd == CHN_CMD_SRE) rd_sre[c]++;
          if (cmd == CHN_CMD_MRR && dfi_ma[(c*2+ph)*8+:8] == CHN_MR_REFRESH) rd_mr4[c]++;
        end

  // Device model of a channel: MR4 reads held to T_MR4, late reads and the most cycles by which
  // one missed its bound
  function automatic int dev_mr4_checked(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.mr4_reads_checked;
    return g_ch[NC-1].u_phy.u_device.mr4_reads_checked;
  endfunction

  function automatic int dev_mr4_late(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.mr4_late_reads;
    return g_ch[NC-1].u_phy.u_device.mr4_late_reads;
  endfunction

  function automatic int dev_mr4_late_max(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.mr4_late_max;
    return g_ch[NC-1].u_phy.u_device.mr4_late_max;
  endfunction

  function automatic void rd_set_temperature(int code);
    g_ch[0].u_phy.u_device.set_mr(CHN_MR_REFRESH, code);
    g_ch[NC-1].u_phy.u_device.set_mr(CHN_MR_REFRESH, code);
  endfunction

  // Post one-line reads and writes on every port
  task automatic rd_burst(int per_port, int write_pct, int rows);
    for (int p = 0; p < NP; p++)
      for (int i = 0; i < per_port; i++) begin
        bit is_write = ($urandom_range(0, 99) < write_pct);
        bit [35:0] a = region_base(p) + (36'($urandom_range(0, rows - 1)) << 17) +
                       (36'($urandom_range(0, 255)) << 6);
        post(make_txn(is_write, p, 8'($urandom_range(0, 3)), a, 8'($urandom_range(0, 1)), 3'd5, BURST_INCR));
      end
  endtask

  task automatic rd_report(string who, string phase);
    for (int c = 0; c < NC; c++)
      $display("[%0t] %s: %s, ch%0d %0d REFAB, %0d REFPB, %0d SRE, %0d MR4 reads, device debt %0d (max %0d, credit max %0d)",
               $time, who, phase, c, rd_refab[c], rd_refpb[c], rd_sre[c], rd_mr4[c], dev_debt(c), dev_debt_max(c),
               dev_credit_max(c));
  endtask

  // Closing checks of the device model's refresh counts
  task automatic rd_check_counts(string who, int limit, int credit);
    for (int c = 0; c < NC; c++) begin
      $display("MEASURED %s_debt_max ch%0d %0d limit %0d", who, c, dev_debt_max(c), limit);
      $display("MEASURED %s_credit_max ch%0d %0d credit %0d", who, c, dev_credit_max(c), credit);
      $display("MEASURED %s_mr4_late ch%0d %0d of %0d reads, at most %0d cycles past their bound", who, c,
               dev_mr4_late(c), dev_mr4_checked(c), dev_mr4_late_max(c));
      if (dev_owed(c) == 0 || rd_refab[c] + rd_refpb[c] == 0)
        report_error($sformatf("%s: channel %0d device counted %0d intervals and saw %0d refresh commands", who, c,
                               dev_owed(c), rd_refab[c] + rd_refpb[c]));
      if (dev_overruns(c) > 0)
        report_error($sformatf("%s: the device counted the debt past DEBT_LIMIT %0d times on channel %0d", who,
                               dev_overruns(c), c));
    end
  endtask

  // Per-bank refresh with MR4 code 4: the idle channel pulls refresh in, then traffic comes
  // back, in rounds with other codes and with self-refresh between. The device model holds
  // the pull-in to CREDIT, plus one for the phase of the controller's interval timer, except
  // after a REFAB that pays a whole round.
  localparam int PI_ROUNDS = 6;
  localparam int PI_MR4_INTERVAL = 400;
  localparam int PI_IDLE = 1500;

  task automatic test_refresh_pull_in();
    int codes[PI_ROUNDS] = '{4, 2, 4, 3, 4, 5};
    $display("[%0t] refresh_pull_in: per-bank refresh at REF_INTERVAL %0d, CREDIT %0d, idle channel then traffic, MR4 codes 2 to 5",
             $time, chn_dv_pkg::REF_INTERVAL_PB_CYCLES, chn_dv_pkg::REF_CREDIT);
    program_profiles();
    program_map();
    program_settings(1, 1, 0, 0);
    u_apb.wr(CHN_REG_MR4_INTERVAL, 32'(PI_MR4_INTERVAL));
    u_apb.wr(CHN_REG_PWR_PD_IDLE, 32'd16);
    u_apb.wr(CHN_REG_PWR_SR_IDLE, 32'd150);
    u_apb.wr(CHN_REG_PWR_CTRL, 32'h3);
    start_init();
    wait_init_done();
    set_traffic_knobs(0, 100, 16);
    rd_count_on = 1;

    foreach (codes[i]) begin
      // Set the temperature, and let the controller read it under light traffic
      rd_set_temperature(codes[i]);
      rd_burst(4, 40, 4);
      wait_idle(40000, "traffic before the idle gap");
      wait_cycles(PI_MR4_INTERVAL);

      // Idle: refresh is pulled in to CREDIT, then the channel parks
      wait_cycles(PI_IDLE);
      rd_report("refresh_pull_in", $sformatf("round %0d, MR4 code %0d, after the idle gap", i, codes[i]));

      // Traffic again
      rd_burst(12, 40, 8);
      wait_idle(40000, "traffic after the idle gap");
    end
    rd_count_on = 0;
    rd_check_counts("refresh_pull_in", chn_dv_pkg::REF_DEBT_LIMIT, chn_dv_pkg::REF_CREDIT);
    for (int c = 0; c < NC; c++) begin
      if (rd_sre[c] == 0) report_error($sformatf("refresh_pull_in: channel %0d never entered self-refresh", c));
      if (dev_credit_max(c) < chn_dv_pkg::REF_CREDIT)
        report_error($sformatf("refresh_pull_in: channel %0d pulled in only %0d refreshes, so the case was not reached",
                               c, dev_credit_max(c)));
    end
  endtask

  // MR4 reads that fall due while the idle channel pulls per-bank refresh in, at the rate of
  // +RATE. Steady traffic first postpones refresh, so that each idle gap starts a long run of
  // pulled-in REFPB, tpbR2pbR apart, and the odd MR4 interval moves the reads across that
  // spacing. Every read must issue within T_MR4 of its request, which the device model checks.
  localparam int MP_ROUNDS = 8;
  localparam int MP_MR4_INTERVAL = 131;
  localparam int MP_BUSY = 1200;

  task automatic test_mr4_pull_in();
    int rate = CHN_RATE_3200;
    void'($value$plusargs("RATE=%d", rate));
    $display("[%0t] mr4_pull_in: MR4 reads every %0d cycles while the idle channel pulls per-bank refresh in, rate code %0d",
             $time, MP_MR4_INTERVAL, rate);
    program_profiles();
    program_map();
    program_settings(1, 1, 0, 0);
    u_apb.wr(CHN_REG_INIT_CFG, 32'(rate | ((rate == CHN_RATE_3200 ? 0 : 1) << 4)));
    u_apb.wr(CHN_REG_MR4_INTERVAL, 32'(MP_MR4_INTERVAL));
    start_init();
    wait_init_done();
    u_apb.rd_expect(CHN_REG_STATUS, 32'(rate << CHN_ST_RATE), 32'(3 << CHN_ST_RATE));
    set_traffic_knobs(0, 100, 16);
    rd_count_on = 1;
    for (int i = 0; i < MP_ROUNDS; i++) begin
      rd_set_temperature(i % 2 == 0 ? 3 : 2);
      rs_hot(MP_BUSY, 40);
      wait_idle(40000, "traffic before the pull-in");
      wait_cycles(600 + 17 * i);
      rd_report("mr4_pull_in", $sformatf("round %0d", i));
    end
    rd_count_on = 0;
    rd_check_counts("mr4_pull_in", chn_dv_pkg::REF_DEBT_LIMIT, chn_dv_pkg::REF_CREDIT);
    for (int c = 0; c < NC; c++) begin
      $display("mr4_pull_in: ch%0d T_MR4 %0d cycles at rate code %0d", c, rr_t_mr4(rate), rate);
      if (dev_mr4_checked(c) < MP_ROUNDS)
        report_error($sformatf("mr4_pull_in: the device model held only %0d MR4 reads to T_MR4 on channel %0d",
                               dev_mr4_checked(c), c));
    end
  endtask

  // The README's settings with every maintenance feature on: per-bank refresh every 97 cycles,
  // DEBT_LIMIT and CREDIT 8, MR4 reads, power-down, self-refresh, PHY-requested and
  // controller-requested update windows and oscillator runs. Light traffic lets the channel
  // park, and bursts on hot rows postpone refresh to the limit and stop at once, so that the
  // channel parks soon after. The device model must count no debt above DEBT_LIMIT.
  localparam int RS_MR4_INTERVAL = 1000;
  localparam int RS_OSC_INTERVAL = 1500;
  localparam int RS_CTRLUPD = 2000;
  localparam int RS_PHYUPD = 2500;
  localparam int RS_PHASE = 3000;
  localparam int RS_AIM_CYCLES = 6000;

  // The PHY's side of the X and U terms: the longest drop of dfi_lp_ack after dfi_lp_req falls,
  // and the most cycles that update windows hold the command bus within any REF_INTERVAL
  bit rs_watch_on = 0;
  int rs_lp_drop_max[NC];
  int rs_upd_max[NC];
  longint rs_lp_fall[NC];
  bit rs_upd_hist[NC][$];
  int rs_upd_sum[NC];
  logic [NC-1:0] rs_lp_req_q = '0;
  logic [NC-1:0] rs_lp_ack_q = '0;

  initial
    for (int c = 0; c < NC; c++) begin
      rs_lp_drop_max[c] = 0;
      rs_upd_max[c] = 0;
      rs_lp_fall[c] = -1;
      rs_upd_sum[c] = 0;
    end

  always @(posedge clk) begin
    if (rs_watch_on)
      for (int c = 0; c < NC; c++) begin
        automatic bit open = dfi_phyupd_ack[c] === 1'b1 || dfi_ctrlupd_req[c] === 1'b1 || dfi_ctrlupd_ack[c] === 1'b1;
        if (dfi_lp_req[c] !== 1'b1 && rs_lp_req_q[c]) rs_lp_fall[c] = cycle;
        if (dfi_lp_ack[c] !== 1'b1 && rs_lp_ack_q[c] && rs_lp_fall[c] >= 0 && cycle - rs_lp_fall[c] > rs_lp_drop_max[c])
          rs_lp_drop_max[c] = int'(cycle - rs_lp_fall[c]);
        rs_upd_hist[c].push_back(open);
        rs_upd_sum[c] += int'(open);
        if (rs_upd_hist[c].size() > int'(snoop_ref_interval[15:0])) rs_upd_sum[c] -= int'(rs_upd_hist[c].pop_front());
        if (rs_upd_sum[c] > rs_upd_max[c]) rs_upd_max[c] = rs_upd_sum[c];
      end
    rs_lp_req_q <= dfi_lp_req;
    rs_lp_ack_q <= dfi_lp_ack;
  end

  // Programming rules of the Refresh section for per-bank refresh with MR4 reads, power-down,
  // self-refresh and update windows, from the PHY's measured drop and windows
  function automatic bit rs_rules_hold(int interval, int limit, int credit, int lp_drop, int upd, bit show);
    int p_near = 4 * (interval / 4);
    bit ok = 1;
    if (limit + credit < 16) ok = 0;
    for (int r = 0; r < 3; r++) begin
      int x_pd = ck_cycles(r, chn_dv_pkg::tp(r, CHN_TP_TCKE) + chn_dv_pkg::tp(r, CHN_TP_TXP)) + lp_drop + 3;
      // X and U drop out only where every urgent threshold lies above 2^s
      bit near_covers = x_pd < p_near && upd < p_near && limit > 1 && limit - 1 > 2 && limit - 2 > 4;
      int x = near_covers ? 0 : x_pd;
      int u = near_covers ? 0 : upd;
      int w_pb = urgent_ref_bound(r, 1) + x + u;
      int w_ab = rr_w_ab_per_bank(r) + x + u;
      int w = w_pb > w_ab ? w_pb : w_ab;
      if (show)
        $display("refresh_readme_set: rate code %0d, X_PD %0d, U_PHY %0d, P_NEAR %0d, W_PB %0d against %0d, W_AB %0d against %0d, ceil(tXSR) + W %0d against %0d",
                 r, x_pd, upd, p_near, w_pb, interval, w_ab, 3 * interval / 4, watch_tp_cycles(r, CHN_TP_TXSR) + w,
                 limit * interval / 4);
      if (w_pb >= interval || 4 * w_ab >= 3 * interval || 13 * interval <= 4 * watch_tp_cycles(r, CHN_TP_TRFCAB)) ok = 0;
      if (4 * (watch_tp_cycles(r, CHN_TP_TXSR) + w) >= limit * interval) ok = 0;
    end
    return ok;
  endfunction

  task automatic rs_hot(int cycles, int write_pct);
    longint stop = cycle + cycles;
    while (cycle < stop) begin
      for (int p = 0; p < NP; p++)
        while (ports[p].ar_q.size() + ports[p].aw_q.size() < 8) begin
          bit is_write = ($urandom_range(0, 99) < write_pct);
          bit [35:0] a = RG_ROW_BASE + (36'($urandom_range(0, 2047)) << 6);
          post(make_txn(is_write, p, 8'($urandom_range(0, 3)), a, 8'd0, 3'd5, BURST_INCR));
        end
      @(posedge clk);
    end
  endtask

  // Raise a PHY update on both channels a few cycles after the tick that makes the per-bank
  // fallback REFAB urgent on channel 0, once per approach of the debt to that tick
  bit rs_aim_on = 0;
  int rs_aimed = 0;

  task automatic rs_aim_updates(int urgent_at);
    while (rs_aim_on) begin
      int wait_for;
      int offset = rs_aimed % 8;
      while (rs_aim_on && dev_debt(0) != urgent_at - 1) @(posedge clk);
      if (!rs_aim_on) break;
      wait_for = g_ch[0].u_phy.u_device.guard_next_tick() + offset;
      g_ch[0].u_phy.set_phyupd(wait_for);
      g_ch[NC-1].u_phy.set_phyupd(wait_for);
      while (rs_aim_on && dfi_phyupd_req[0] !== 1'b1) @(posedge clk);
      g_ch[0].u_phy.set_phyupd(0);
      g_ch[NC-1].u_phy.set_phyupd(0);
      rs_aimed++;
      $display("[%0t] refresh_readme_set: PHY update %0d requested %0d cycles after the tick that makes the REFAB urgent, device debt %0d",
               $time, rs_aimed, offset, dev_debt(0));
      while (rs_aim_on && dev_debt(0) >= urgent_at - 1) @(posedge clk);
    end
  endtask

  task automatic test_refresh_readme_set();
    int interval = chn_dv_pkg::REF_INTERVAL_PB_CYCLES;
    int codes[3] = '{3, 4, 3};
    $display("[%0t] refresh_readme_set: per-bank refresh every %0d cycles, DEBT_LIMIT %0d, CREDIT %0d, MR4, power-down, self-refresh, updates and oscillator runs",
             $time, interval, chn_dv_pkg::REF_DEBT_LIMIT, chn_dv_pkg::REF_CREDIT);
    chn_dv_pkg::ensure_sets();

    program_profiles();
    program_map();
    program_settings(1, 1, 0, 0);
    u_apb.wr(CHN_REG_MR4_INTERVAL, 32'(RS_MR4_INTERVAL));
    u_apb.wr(CHN_REG_PWR_PD_IDLE, 32'd8);
    u_apb.wr(CHN_REG_PWR_SR_IDLE, 32'd200);
    u_apb.wr(CHN_REG_PWR_CTRL, 32'h3);
    u_apb.wr(CHN_REG_PHY_OSC_INTERVAL, 32'(RS_OSC_INTERVAL));
    u_apb.wr(CHN_REG_PHY_CTRLUPD, 32'(RS_CTRLUPD));
    dev_set_osc(0, 16'h0800, 0);
    if (NC > 1) dev_set_osc(NC - 1, 16'h0800, 0);
    start_init();
    wait_init_done();
    g_ch[0].u_phy.set_phyupd(RS_PHYUPD);
    g_ch[NC-1].u_phy.set_phyupd(RS_PHYUPD);
    set_traffic_knobs(0, 100, 32);
    rd_count_on = 1;
    rs_watch_on = 1;

    foreach (codes[i]) begin
      rd_set_temperature(codes[i]);

      // Light traffic, so that the channel parks between requests
      for (int k = 0; k < 10; k++) begin
        rd_burst(1, 40, 8);
        wait_cycles($urandom_range(100, 400));
      end
      wait_idle(40000, "light traffic");
      rd_report("refresh_readme_set", $sformatf("MR4 code %0d, light traffic", codes[i]));

      // Bursts on hot rows that postpone refresh, each stopping at once
      for (int k = 0; k < 3; k++) begin
        rs_hot(RS_PHASE / 3, 50);
        wait_idle(40000, "hot-row burst");
        wait_cycles($urandom_range(150, 450));
      end
      rd_report("refresh_readme_set", $sformatf("MR4 code %0d, bursts", codes[i]));
    end

    // Hot rows at MR4 code 4, where the urgent refresh is a REFAB at DEBT_LIMIT - 1, with a PHY
    // update window opening just after each tick that makes it urgent
    g_ch[0].u_phy.set_phyupd(0);
    g_ch[NC-1].u_phy.set_phyupd(0);
    rd_set_temperature(4);
    wait_cycles(RS_MR4_INTERVAL + 100);
    rs_aim_on = 1;
    fork
      rs_aim_updates(chn_dv_pkg::REF_DEBT_LIMIT - 1);
    join_none
    rs_hot(RS_AIM_CYCLES, 50);
    rs_aim_on = 0;
    wait_idle(40000, "hot rows with aimed updates");
    rd_report("refresh_readme_set", "MR4 code 4, updates at the urgent tick");
    rd_count_on = 0;
    rs_watch_on = 0;

    // The settings must keep every rule with the PHY's measured terms
    begin
      int lp_drop = 0;
      int upd = 0;
      for (int c = 0; c < NC; c++) begin
        $display("MEASURED refresh_readme_set_phy ch%0d dfi_lp_ack drop at most %0d cycles, update windows at most %0d cycles within REF_INTERVAL",
                 c, rs_lp_drop_max[c], rs_upd_max[c]);
        if (rs_lp_drop_max[c] > lp_drop) lp_drop = rs_lp_drop_max[c];
        if (rs_upd_max[c] > upd) upd = rs_upd_max[c];
        if (rs_upd_max[c] == 0) report_error($sformatf("refresh_readme_set: no update window seen on channel %0d", c));
      end
      if (!rs_rules_hold(interval, chn_dv_pkg::REF_DEBT_LIMIT, chn_dv_pkg::REF_CREDIT, lp_drop, upd, 1))
        report_error("refresh_readme_set: the README's refresh settings break a programming rule of the Refresh section");
    end
    rd_check_counts("refresh_readme_set", chn_dv_pkg::REF_DEBT_LIMIT, chn_dv_pkg::REF_CREDIT);
    if (rs_aimed < 4) report_error($sformatf("refresh_readme_set: only %0d PHY updates aimed at an urgent tick", rs_aimed));
    for (int c = 0; c < NC; c++)
      if (rd_sre[c] == 0) report_error($sformatf("refresh_readme_set: channel %0d never entered self-refresh", c));
  endtask

  // DEBT_LIMIT below the switch's self-refresh room: per-bank refresh every 97 cycles with MR4
  // reads on, so the room counts intervals of a quarter of REF_INTERVAL, and DEBT_LIMIT 2. The
  // sequencer must pull refresh in below zero before self-refresh entry, and the device model
  // must count no debt above DEBT_LIMIT across every switch.
  localparam int SR_ROOM_LIMIT = 2;

  function automatic int switch_room(int rate, int interval, bit mr4_en);
    int span = watch_tp_cycles(rate, CHN_TP_TXSR) + watch_tp_cycles(rate, CHN_TP_TZQLAT) + 16;
    int p = mr4_en ? interval / 4 : interval;
    int room = (span + p - 1) / p;
    return room < 1 ? 1 : room;
  endfunction

  task automatic test_switch_debt_room();
    int interval = chn_dv_pkg::REF_INTERVAL_PB_CYCLES;
    int targets[6] = '{CHN_RATE_3200, CHN_RATE_1600, CHN_RATE_6400, CHN_RATE_1600, CHN_RATE_3200, CHN_RATE_6400};
    int codes[6] = '{3, 4, 3, 5, 3, 4};
    int room_min = 1000;
    $display("[%0t] switch_debt_room: per-bank refresh every %0d cycles, MR4 on, DEBT_LIMIT %0d, switches under traffic",
             $time, interval, SR_ROOM_LIMIT);
    chn_dv_pkg::ensure_sets();
    for (int r = 0; r < 3; r++) begin
      int room = switch_room(r, interval, 1);
      $display("switch_debt_room: target rate code %0d, self-refresh room %0d intervals, threshold %0d", r, room,
               SR_ROOM_LIMIT - room);
      if (room < room_min) room_min = room;
    end
    if (room_min <= SR_ROOM_LIMIT)
      report_error($sformatf("switch_debt_room: DEBT_LIMIT %0d is not below the room of %0d", SR_ROOM_LIMIT, room_min));
    if (!rr_rules_hold(1, interval)) report_error("switch_debt_room: REF_INTERVAL breaks the programming rules");

    program_profiles();
    program_map();
    program_settings(1, 1, 0, 0);
    u_apb.wr(CHN_REG_REF_LIMITS, 32'(SR_ROOM_LIMIT | (chn_dv_pkg::REF_CREDIT << 8)));
    u_apb.wr(CHN_REG_MR4_INTERVAL, 32'd1000);
    start_init();
    wait_init_done();
    set_traffic_knobs(0, 100, 32);
    rd_count_on = 1;
    corner_feed_on = 1;
    fork
      corner_feed(50, 6);
    join_none
    foreach (targets[i]) begin
      int switches_before = switches.size();
      rd_set_temperature(codes[i]);
      wait_cycles(1200);
      request_switch(targets[i]);
      wait_switch_idle(20000, "switch_debt_room");
      rd_report("switch_debt_room", $sformatf("switch %0d to rate code %0d, MR4 code %0d", i, targets[i], codes[i]));
      wait_cycles(200);
    end
    corner_feed_on = 0;
    wait_idle(200000, "traffic after the switches");
    rd_count_on = 0;
    rd_check_counts("switch_debt_room", SR_ROOM_LIMIT, chn_dv_pkg::REF_CREDIT);
  endtask

  // The power manager's walk into self-refresh with a refresh falling due on the way, at
  // CREDIT 0 and DEBT_LIMIT 1, so that every tick makes refresh urgent. All-bank refresh every
  // 400 cycles keeps every programming rule. Each round wakes the channels with one read per
  // port and lets them park again. The read is timed from the device model's next tick on
  // channel 0 and the latency from a read to the PDE seen in the rounds before, so that the
  // tick comes 0 to 15 cycles after the walk starts.
  localparam int WK_INTERVAL = 400;
  localparam int WK_SR_IDLE = 40;
  localparam int WK_ROUNDS = 32;

  // The device model's tick may trail the controller's by a cycle or two, and a wake that
  // appears as the SRE is decided does not stop it, so an SRE this close to the tick is allowed
  localparam int WK_MARGIN = 4;

  bit wk_on = 0;
  longint wk_pde[NC];
  longint wk_walk_start[NC];
  longint wk_tick_at[NC];
  int wk_owed_at_start[NC];
  int wk_stopped[NC];
  int wk_passed[NC];

  initial
    for (int c = 0; c < NC; c++) begin
      wk_pde[c] = -1;
      wk_walk_start[c] = -1;
      wk_tick_at[c] = -1;
      wk_stopped[c] = 0;
      wk_passed[c] = 0;
    end

  // A walk starts with the PDX that the self-refresh timer calls for, WK_SR_IDLE cycles after
  // the PDE, and ends at its SRE or at a refresh that stops it. An interval that ends on the way
  // shows as a change of the device model's count.
  always @(posedge clk)
    if (wk_on)
      for (int c = 0; c < NC; c++) begin
        if (wk_walk_start[c] >= 0 && dev_owed(c) != wk_owed_at_start[c] && wk_tick_at[c] < wk_walk_start[c])
          wk_tick_at[c] = cycle;
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          if (cmd == CHN_CMD_PDE) wk_pde[c] = cycle;
          if (cmd == CHN_CMD_PDX && wk_pde[c] >= 0 && cycle - wk_pde[c] >= WK_SR_IDLE - 1) begin
            wk_walk_start[c] = cycle;
            wk_owed_at_start[c] = dev_owed(c);
          end
          if ((cmd == CHN_CMD_REFAB || cmd == CHN_CMD_REFPB) && wk_walk_start[c] >= 0 &&
              dev_owed(c) != wk_owed_at_start[c]) begin
            wk_stopped[c]++;
            $display("[%0t] sr_walk_due: ch%0d %s stopped the walk into self-refresh (PDX at cycle %0d), device debt %0d",
                     $time, c, chn_dv_pkg::cmd_name(cmd), wk_walk_start[c], dev_debt(c));
          end
          if (cmd == CHN_CMD_ACT || cmd == CHN_CMD_REFAB || cmd == CHN_CMD_REFPB) wk_walk_start[c] = -1;
          if (cmd == CHN_CMD_SRE && wk_walk_start[c] >= 0) begin
            if (dev_owed(c) != wk_owed_at_start[c]) begin
              wk_passed[c]++;
              $display("[%0t] sr_walk_due: ch%0d SRE %0d cycles after an interval ended on the walk (PDX at cycle %0d), device debt %0d",
                       $time, c, cycle - wk_tick_at[c], wk_walk_start[c], dev_debt(c));
              if (cycle - wk_tick_at[c] > WK_MARGIN)
                report_error($sformatf("sr_walk_due: ch%0d SRE %0d cycles after the tick that made refresh urgent",
                                       c, cycle - wk_tick_at[c]));
            end
            wk_walk_start[c] = -1;
          end
        end
      end

  task automatic test_sr_walk_due();
    int reached = 0;
    longint latency = 60;
    $display("[%0t] sr_walk_due: all-bank refresh every %0d cycles, CREDIT 0, DEBT_LIMIT 1, power-down and self-refresh",
             $time, WK_INTERVAL);
    chn_dv_pkg::ensure_sets();
    for (int r = 0; r < 3; r++) begin
      int xsr = watch_tp_cycles(r, CHN_TP_TXSR) + 4 + watch_tp_cycles(r, CHN_TP_TRFCAB);
      $display("sr_walk_due: rate code %0d, W_AB %0d plus the PHY's dfi_lp_ack drop, self-refresh rule %0d", r,
               ck_cycles(r, chn_dv_pkg::tp(r, CHN_TP_TCKE) + chn_dv_pkg::tp(r, CHN_TP_TXP)) + 3 +
               urgent_ref_bound(r, 0), xsr);
      if (xsr >= WK_INTERVAL) report_error("sr_walk_due: REF_INTERVAL breaks the self-refresh rule");
    end
    program_profiles();
    program_map();
    program_settings(0, 0, 0, 0);
    u_apb.wr(CHN_REG_REF_INTERVAL, 32'(WK_INTERVAL));
    u_apb.wr(CHN_REG_REF_LIMITS, 32'(1 | (0 << 8)));
    u_apb.wr(CHN_REG_PWR_PD_IDLE, 32'd8);
    u_apb.wr(CHN_REG_PWR_SR_IDLE, 32'(WK_SR_IDLE));
    u_apb.wr(CHN_REG_PWR_CTRL, 32'h3);
    start_init();
    wait_init_done();
    set_traffic_knobs(0, 100, 16);
    rd_count_on = 1;
    wk_on = 1;
    for (int i = 0; i < WK_ROUNDS; i++) begin
      longint tick_at;
      longint post_at;
      longint posted;
      int sre_before = rd_sre[0];

      // Aim the PDE so that the tick falls on the walk, SR_IDLE after it
      tick_at = cycle + g_ch[0].u_phy.u_device.guard_next_tick();
      post_at = tick_at - WK_SR_IDLE - (i % 16) - latency;
      while (post_at < cycle + 2) post_at += WK_INTERVAL;
      while (cycle < post_at) @(posedge clk);
      posted = cycle;
      rd_burst(1, 50, 4);
      wait_idle(40000, "wake read");
      while (wk_pde[0] < posted && cycle < posted + 2000) @(posedge clk);
      if (wk_pde[0] >= posted) latency = wk_pde[0] - posted;

      // Wait for the channel to park again
      while (rd_sre[0] == sre_before && cycle < posted + 3000) @(posedge clk);
      wait_cycles(20);
    end
    wk_on = 0;
    rd_count_on = 0;
    rd_report("sr_walk_due", "end");
    rd_check_counts("sr_walk_due", 1, 0);
    for (int c = 0; c < NC; c++) begin
      $display("sr_walk_due: ch%0d %0d walks into self-refresh stopped by a REFAB, %0d went on to SRE after an interval end",
               c, wk_stopped[c], wk_passed[c]);
      reached += wk_stopped[c] + wk_passed[c];
      if (rd_sre[c] < WK_ROUNDS / 2)
        report_error($sformatf("sr_walk_due: channel %0d entered self-refresh only %0d times", c, rd_sre[c]));
    end
    if (reached == 0) report_error("sr_walk_due: no interval ended on a walk into self-refresh, so the case was not reached");
  endtask
