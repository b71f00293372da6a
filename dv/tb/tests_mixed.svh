  // Long mixed random test: everything a user can do at once

  localparam int MX_EPOCHS = 12;

  // Second address hash: line bit 0 alone picks the channel, so consecutive lines alternate
  bit mx_map_b = 0;
  bit [31:0] mx_masks[5];
  bit [31:0] mx_pos;

  // Placement of a line under the programmed map, from the map registers' definition
  function automatic void mx_place(bit [35:0] addr, output int ch, output int bg, output int ba,
                                   output int col, output int row);
    bit [29:0] line = addr[35:6];
    ch = (NC == 1) ? 0 : int'(^(line & mx_masks[0][29:0]));
    bg = {^(line & mx_masks[2][29:0]), ^(line & mx_masks[1][29:0])};
    ba = {^(line & mx_masks[4][29:0]), ^(line & mx_masks[3][29:0])};
    col = int'((line >> mx_pos[4:0]) & 30'h3F);
    row = int'((line >> mx_pos[12:8]) & 30'h3FFFF);
  endfunction

  task automatic mx_program_map();
    if (!mx_map_b) begin
      if (NC == 1) mx_masks = '{32'h0, 32'h1, 32'h2, 32'h4, 32'h8};
      else mx_masks = '{32'h4, 32'h1, 32'h2, 32'h8, 32'h10};
      mx_pos = (NC == 1) ? 32'h0A04 : 32'h0B05;
    end else if (NC == 1) begin
      mx_masks = '{32'h0, 32'h401, 32'h802, 32'h1004, 32'h2008};
      mx_pos = 32'h0A04;
    end else begin
      mx_masks = '{32'h1, 32'h1002, 32'h2004, 32'h4008, 32'h8010};
      mx_pos = 32'h0B05;
    end
    u_apb.wr(CHN_REG_MAP_CH_MASK, mx_masks[0]);
    u_apb.wr(CHN_REG_MAP_BG0_MASK, mx_masks[1]);
    u_apb.wr(CHN_REG_MAP_BG1_MASK, mx_masks[2]);
    u_apb.wr(CHN_REG_MAP_BA0_MASK, mx_masks[3]);
    u_apb.wr(CHN_REG_MAP_BA1_MASK, mx_masks[4]);
    u_apb.wr(CHN_REG_MAP_POS, mx_pos);
  endtask

  // Write commands seen on the DFI while the hash check runs
  bit mx_capture = 0;
  string mx_seen[$];

  always @(posedge clk) begin
    if (mx_capture)
      for (int c = 0; c < NC; c++)
        for (int ph = 0; ph < 2; ph++)
          if (dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_WR)
            mx_seen.push_back($sformatf("ch%0d bg%0d ba%0d col%0d", c, dfi_bg[(c*2+ph)*2+:2], dfi_ba[(c*2+ph)*2+:2],
                                        dfi_col[(c*2+ph)*6+:6]));
  end

  // Consecutive lines land where the hash says, and on alternating channels under the second map
  task automatic mx_check_hash();
    bit [35:0] base = region_base(0) + 36'h0003_0000;
    int per_ch[2] = '{0, 0};
    mx_seen.delete();
    mx_capture = 1;
    for (int i = 0; i < 8; i++) post(make_txn(1, 0, 8'h1, base + 36'(i * 64), 8'd1, 3'd5, BURST_INCR));
    wait_idle(20000, "hash check writes");
    wait_cycles(200);
    mx_capture = 0;
    for (int i = 0; i < 8; i++) begin
      int ch, bg, ba, col, row;
      string key;
      int hits[$];
      mx_place(base + 36'(i * 64), ch, bg, ba, col, row);
      key = $sformatf("ch%0d bg%0d ba%0d col%0d", ch, bg, ba, col);
      hits = mx_seen.find_index(x) with (x == key);
      if (hits.size() == 0)
        report_error($sformatf("hash: line %0d of the check was expected as WR %s, not seen", i, key));
      per_ch[ch]++;
      if (mx_map_b && NC > 1 && i > 0) begin
        int ch_prev, bg_prev, ba_prev, col_prev, row_prev;
        mx_place(base + 36'((i - 1) * 64), ch_prev, bg_prev, ba_prev, col_prev, row_prev);
        if (ch_prev == ch) report_error("hash: the second map sent two consecutive lines to one channel");
      end
    end
    $display("[%0t] mixed: hash %s, 8 consecutive lines, %0d and %0d per channel, %0d WR commands seen", $time,
             mx_map_b ? "B (consecutive lines on alternate channels)" : "A", per_ch[0], per_ch[1], mx_seen.size());
  endtask

  // Reads of many rows of one bank, so that its activation count crosses the RFM threshold in
  // every run, whatever the random epochs do
  localparam int MX_RFM_ROWS = 40;

  task automatic mx_rfm_hammer();
    bit [35:0] base = region_base(0);
    int ch0, bg0, ba0, col0, row0;
    int rows[$];
    int rfm_before = rfm_count[0] + rfm_count[NC-1];
    mx_place(base, ch0, bg0, ba0, col0, row0);
    rows.push_back(row0);
    post(make_txn(0, 0, 8'h2, base, 8'd1, 3'd5, BURST_INCR));
    for (int i = 1; i < 65536 && rows.size() < MX_RFM_ROWS; i++) begin
      int ch, bg, ba, col, row;
      bit [35:0] a = base + 36'(i) * 36'd64;
      bit seen = 0;
      mx_place(a, ch, bg, ba, col, row);
      foreach (rows[k]) if (rows[k] == row) seen = 1;
      if (ch == ch0 && bg == bg0 && ba == ba0 && !seen) begin
        rows.push_back(row);
        post(make_txn(0, 0, 8'h2, a, 8'd1, 3'd5, BURST_INCR));
      end
    end
    wait_idle(40000, "reads of one bank");
    $display("[%0t] mixed: %0d reads of distinct rows of ch%0d bank group %0d bank %0d, %0d RFM commands", $time,
             rows.size(), ch0, bg0, ba0, rfm_count[0] + rfm_count[NC-1] - rfm_before);
  endtask

  // Event counts
  int mx_incr = 0;
  int mx_wrap = 0;
  int mx_fixed = 0;
  int mx_narrow = 0;
  int mx_unaligned = 0;
  int mx_r_holds = 0;
  int mx_b_holds = 0;
  int mx_sw_requests = 0;
  int mx_ref_mode = 0;
  int mx_mr4_changes = 0;
  int mx_idle_gaps = 0;
  int mx_bucket = 0;
  int mx_profiles = 0;
  bit mx_variant[3] = '{0, 0, 0};

  task automatic mx_traffic(int per_port);
    for (int p = 0; p < NP; p++) begin
      for (int i = 0; i < per_port; i++) begin
        chn_axi_txn t = rand_burst($urandom_range(0, 99) < 40, p, region_base(p), 16384, 1, 1, 31);
        if (t.burst == BURST_INCR) mx_incr++;
        if (t.burst == BURST_WRAP) mx_wrap++;
        if (t.burst == BURST_FIXED) mx_fixed++;
        if (t.size < 3'd5) mx_narrow++;
        if (t.addr[4:0] != 0 && (t.addr & ((36'd1 << t.size) - 1)) != 0) mx_unaligned++;
        post(t);
      end
    end
  endtask

  // Rewrite a profile that is neither active nor a switch target, inside its commit bit
  task automatic mx_rewrite_profile();
    bit [31:0] status;
    bit err;
    int n;
    u_apb.rd(CHN_REG_STATUS, status);
    if (status[CHN_ST_SWITCH_BUSY] || status[10] || sw_phase != SW_IDLE) return;
    n = (int'(status[CHN_ST_RATE+:2]) + $urandom_range(1, 2)) % 3;
    u_apb.write(prof_reg(n, CHN_REG_PROF_CTRL), 32'h0, err);
    if (err) begin
      $display("[%0t] mixed: profile %0d busy, rewrite skipped", $time, n);
      return;
    end
    mx_variant[n] = !mx_variant[n];
    // The variant adds one CK to the row timings; the device model checks the same values
    chn_dv_pkg::default_set(n);
    if (mx_variant[n]) begin
      int idx[6] = '{CHN_TP_TRCD, CHN_TP_TRPPB, CHN_TP_TRAS, CHN_TP_TRC, CHN_TP_TRRD, CHN_TP_TWRPRE};
      foreach (idx[k]) chn_dv_pkg::tset[n][idx[k]]++;
    end
    chn_dv_pkg::tset[n][CHN_TP_TXDSM] = short_txdsm(n);
    for (int i = 0; i < CHN_TP_NUM; i++) begin
      u_apb.write(prof_reg(n, CHN_REG_PROF_TP + 16'(4 * i)), 32'(chn_dv_pkg::tset[n][i]), err);
      if (err) report_error($sformatf("mixed: write of profile %0d parameter %0d refused with COMMIT clear", n, i));
    end
    u_apb.wr(prof_reg(n, CHN_REG_PROF_CTRL), 32'h1);
    mx_profiles++;
    $display("[%0t] mixed: profile %0d rewritten (%s set) and committed", $time, n, mx_variant[n] ? "slower" : "default");
  endtask

  // Governor settings of the whole run
  localparam bit [31:0] MX_GOV_CTRL = 32'(1 | (CHN_RATE_1600 << 1) | (CHN_RATE_6400 << 3) | (2 << 5));

  // Bounds of the final epoch, in cycles and in rounds
  localparam int MX_FINAL_ROUNDS = 4;
  localparam int MX_GOV_WAIT = 20000;
  localparam int MX_PD_WAIT = 4000;

  function automatic bit mx_bl_missing(int rate);
    for (int w = 0; w < 2; w++)
      for (int b = 0; b < 2; b++) if (bl_count[rate][w][b] == 0) return 1'b1;
    return 1'b0;
  endfunction

  // Post a RD and a WR of a whole line and of one half on every port
  task automatic mx_bl_bursts();
    for (int p = 0; p < NP; p++)
      for (int k = 0; k < 2; k++) begin
        bit [35:0] line = region_base(p) + 36'($urandom_range(0, 255)) * 36'd64;
        bit [35:0] half = line + 36'($urandom_range(0, 1)) * 36'd32;
        post(make_txn(0, p, 8'($urandom_range(0, 3)), line, 8'd1, 3'd5, BURST_INCR));
        post(make_txn(1, p, 8'($urandom_range(0, 3)), line, 8'd1, 3'd5, BURST_INCR));
        post(make_txn(0, p, 8'($urandom_range(0, 3)), half, 8'd0, 3'd5, BURST_INCR));
        post(make_txn(1, p, 8'($urandom_range(0, 3)), half, 8'd0, 3'd5, BURST_INCR));
      end
  endtask

  // Post one burst of each kind that the random epochs missed
  task automatic mx_burst_kinds();
    bit [35:0] base = region_base(0) + 36'h0000_2000;
    if (mx_wrap == 0) begin
      post(make_txn(0, 0, 8'h1, base + 36'h20, 8'd3, 3'd5, BURST_WRAP));
      mx_wrap++;
    end
    if (mx_fixed == 0) begin
      post(make_txn(1, 0, 8'h1, base + 36'h80, 8'd1, 3'd5, BURST_FIXED));
      mx_fixed++;
    end
    if (mx_narrow == 0) begin
      post(make_txn(0, 0, 8'h1, base + 36'h100, 8'd3, 3'd2, BURST_INCR));
      mx_narrow++;
      mx_incr++;
    end
    if (mx_unaligned == 0) begin
      post(make_txn(1, 0, 8'h1, base + 36'h184, 8'd1, 3'd5, BURST_INCR));
      mx_unaligned++;
      mx_incr++;
    end
    if (mx_incr == 0) begin
      post(make_txn(0, 0, 8'h1, base + 36'h200, 8'd1, 3'd5, BURST_INCR));
      mx_incr++;
    end
    wait_idle(20000, "bursts of the missing kinds");
  endtask

  // Drive what the random epochs left unseen, each step until its goal is seen or its bound
  // ends. The governor is held off while the burst lengths are filled in at each rate, so that
  // it does not move the rate under the bursts.
  task automatic mx_final_epoch();
    longint t0 = cycle;
    int rounds = 0;
    $display("[%0t] mixed: final epoch", $time);
    mx_burst_kinds();

    // Fill in burst lengths per rate
    if (mx_bl_missing(CHN_RATE_6400) || mx_bl_missing(CHN_RATE_3200) || mx_bl_missing(CHN_RATE_1600)) begin
      int order[3] = '{CHN_RATE_1600, CHN_RATE_3200, CHN_RATE_6400};
      u_apb.wr(CHN_REG_GOV_CTRL, MX_GOV_CTRL & ~32'h1);
      wait_switch_idle(40000, "a switch before the final epoch");
      foreach (order[i]) begin
        for (rounds = 0; rounds < MX_FINAL_ROUNDS && mx_bl_missing(order[i]); rounds++) begin
          if (watch_rate(0) != order[i]) begin
            mx_sw_requests++;
            request_switch(order[i]);
            wait_switch_idle(40000, "a switch of the final epoch");
          end
          mx_bl_bursts();
          wait_idle(40000, "line and half-line bursts of the final epoch");
        end
        $display("[%0t] mixed: final epoch at rate %0d, %0d rounds of line and half-line bursts", $time, order[i],
                 rounds);
        if (mx_bl_missing(order[i]))
          report_error($sformatf("mixed: the final epoch saw no RD and WR of both lengths at rate %0d after %0d rounds",
                                 order[i], rounds));
      end
      u_apb.wr(CHN_REG_GOV_CTRL, MX_GOV_CTRL);
    end

    // Idle above the governor's floor until it steps the rate down
    if (count_switches(0) == 0) begin
      longint g0;
      if (watch_rate(0) == CHN_RATE_1600) begin
        mx_sw_requests++;
        request_switch(CHN_RATE_3200);
        wait_switch_idle(40000, "a switch above the governor's floor");
      end
      u_apb.wr(CHN_REG_GOV_CTRL, MX_GOV_CTRL);
      g0 = cycle;
      while (count_switches(0) == 0 && cycle - g0 < MX_GOV_WAIT) @(posedge clk);
      $display("[%0t] mixed: final epoch idle for %0d cycles, %0d governor switches", $time, cycle - g0,
               count_switches(0));
      if (count_switches(0) == 0)
        report_error($sformatf("mixed: the final epoch saw no governor switch in %0d idle cycles", MX_GOV_WAIT));
      wait_switch_idle(40000, "the governor's switch");
    end

    // Power-down from the idle timer
    if (pde_count == 0) begin
      longint p0 = cycle;
      while (pde_count == 0 && cycle - p0 < MX_PD_WAIT) @(posedge clk);
      if (pde_count == 0) report_error($sformatf("mixed: the final epoch saw no PDE in %0d idle cycles", MX_PD_WAIT));
    end

    // A profile rewrite between switches
    for (rounds = 0; rounds < MX_FINAL_ROUNDS && mx_profiles == 0; rounds++) begin
      wait_switch_idle(40000, "a switch before a profile rewrite");
      mx_rewrite_profile();
    end
    $display("[%0t] mixed: final epoch done in %0d cycles", $time, cycle - t0);
  endtask

  task automatic test_mixed();
    bit per_bank = 1;
    longint t_start;
    mx_map_b = $test$plusargs("MAP_B");
    $display("[%0t] mixed: %0d epochs of random bursts, switches, refresh modes, MR4, RFM, power states, buckets and profiles",
             $time, MX_EPOCHS);
    chn_dv_pkg::ensure_sets();
    for (int r = 0; r < CHN_NUM_PROFILES; r++) chn_dv_pkg::tset[r][CHN_TP_TXDSM] = short_txdsm(r);
    program_profiles();
    program_settings(1, 1, 1, 1);
    mx_program_map();
    start_init();
    wait_init_done();
    t_start = cycle;

    // Settings kept for the whole run
    u_apb.wr(CHN_REG_MR4_INTERVAL, 32'd2500);
    // A lower RFM threshold on one channel, whose runs are shorter, so that RFM comes in every run
    u_apb.wr(CHN_REG_RFM_RAA, NC == 1 ? 32'h0804_2008 : 32'h1008_3010);
    u_apb.wr(CHN_REG_PWR_PD_IDLE, 32'd16);
    u_apb.wr(CHN_REG_PWR_SR_IDLE, 32'd500);
    u_apb.wr(CHN_REG_PWR_SRPD_IDLE, 32'd200);
    u_apb.wr(CHN_REG_PWR_DS_IDLE, 32'd300);
    u_apb.wr(CHN_REG_GOV_WINDOW, 32'd1000);
    u_apb.wr(CHN_REG_GOV_THRESH, 32'(40 | (160 << 8) | (127 << 16)));
    u_apb.wr(CHN_REG_GOV_CTRL, MX_GOV_CTRL);
    sw_watch_ready = 1;
    set_traffic_knobs(2, 80, 16);
    mx_check_hash();
    mx_rfm_hammer();

    for (int epoch = 0; epoch < MX_EPOCHS; epoch++) begin
      int actions = $urandom_range(2, 4);
      set_traffic_knobs($urandom_range(0, 3), $urandom_range(20, 100), $urandom_range(4, 24));
      mx_traffic($urandom_range(4, 10));
      for (int a = 0; a < actions; a++) begin
        int kind = (epoch < 7) ? (epoch + a) % 7 : $urandom_range(0, 6);
        wait_cycles($urandom_range(50, 400));
        case (kind)
          0: begin
            int target;
            wait_switch_idle(40000, "a switch before a software request");
            target = (watch_rate(0) + $urandom_range(1, 2)) % 3;
            mx_sw_requests++;
            request_switch(target);
            if ($urandom_range(0, 1)) begin
              wait_cycles($urandom_range(20, 200));
              request_switch(3 - watch_rate(0) - target);
              mx_sw_requests++;
            end
          end
          1: begin
            per_bank = !per_bank;
            u_apb.wr(CHN_REG_REF_INTERVAL, 32'(per_bank ? chn_dv_pkg::REF_INTERVAL_CYCLES / 16 : chn_dv_pkg::REF_INTERVAL_CYCLES));
            u_apb.wr(CHN_REG_REF_CTRL, {28'h0, 1'b1, 1'b1, per_bank, 1'b1});
            mx_ref_mode++;
            $display("[%0t] mixed: %s refresh", $time, per_bank ? "per-bank" : "all-bank");
          end
          2: begin
            int code = $urandom_range(2, 4);
            g_ch[0].u_phy.u_device.set_mr(4, code);
            g_ch[NC-1].u_phy.u_device.set_mr(4, code);
            mx_mr4_changes++;
            $display("[%0t] mixed: device MR4 refresh-rate code %0d", $time, code);
          end
          3: begin
            int p = $urandom_range(0, NP - 1);
            // Hold R and B once each before drawing, so that both kinds happen in every run
            bit which = (mx_r_holds == 0) ? 1'b1 : (mx_b_holds == 0) ? 1'b0 : 1'($urandom_range(0, 1));
            if (which) ports[p].hold_r = 1;
            else ports[p].hold_b = 1;
            wait_cycles($urandom_range(200, 800));
            ports[p].hold_r = 0;
            ports[p].hold_b = 0;
            if (which) mx_r_holds++;
            else mx_b_holds++;
          end
          4: begin
            for (int p = 0; p < NP; p++) begin
              u_apb.wr(port_reg(p, CHN_REG_PORT_RD_RATE), 32'($urandom_range(16'h1000, 16'hFFFF)));
              u_apb.wr(port_reg(p, CHN_REG_PORT_WR_RATE), 32'($urandom_range(16'h1000, 16'hFFFF)));
              u_apb.wr(port_reg(p, CHN_REG_PORT_RD_BURST), 32'($urandom_range(2, 64)));
              u_apb.wr(port_reg(p, CHN_REG_PORT_WR_BURST), 32'($urandom_range(2, 64)));
              u_apb.wr(port_reg(p, CHN_REG_PORT_CLASS), 32'($urandom_range(0, 3)));
            end
            mx_bucket++;
          end
          5: mx_rewrite_profile();
          default: begin
            wait_idle(400000, "traffic before an idle gap");
            wait_cycles($urandom_range(1500, 3500));
            mx_idle_gaps++;
          end
        endcase
      end
      $display("[%0t] mixed: epoch %0d done, rate %0d, %0d switches so far", $time, epoch, watch_rate(0), switches.size());
    end
    wait_idle(800000, "the last epoch");
    wait_switch_idle(40000, "the last switch");
    mx_final_epoch();

    // Each kind of event happened
    $display("[%0t] mixed: %0d cycles; bursts INCR %0d WRAP %0d FIXED %0d narrow %0d unaligned %0d; R holds %0d, B holds %0d",
             $time, cycle - t_start, mx_incr, mx_wrap, mx_fixed, mx_narrow, mx_unaligned, mx_r_holds, mx_b_holds);
    $display("  switches: %0d software requests, %0d software switches, %0d governor switches, %0d over budget",
             mx_sw_requests, count_switches(1), count_switches(0), sw_budget_misses);
    $display("  refresh: %0d REFAB, %0d REFPB, %0d mode changes, %0d MR4 reads, %0d MR4 changes, %0d RFM",
             refab_count, refpb_count, mx_ref_mode, mrr_mr4_count, mx_mr4_changes, rfm_count[0] + rfm_count[NC-1]);
    $display("  power: %0d PDE, %0d SRE, %0d DSE, %0d idle gaps; %0d bucket rewrites, %0d profile rewrites",
             pde_count, sre_count, dse_count, mx_idle_gaps, mx_bucket, mx_profiles);
    check_bl_mix("mixed");
    begin
      int counts[19] = '{mx_incr, mx_wrap, mx_fixed, mx_narrow, mx_unaligned, mx_r_holds, mx_b_holds, count_switches(1),
                         count_switches(0), int'(refab_count), int'(refpb_count), int'(mrr_mr4_count),
                         rfm_count[0] + rfm_count[NC-1], int'(pde_count), int'(sre_count), mx_bucket, mx_profiles,
                         mx_ref_mode, mx_mr4_changes};
      string names[19] = '{"INCR bursts", "WRAP bursts", "FIXED bursts", "narrow bursts", "unaligned bursts",
                           "R holds", "B holds", "software switches", "governor switches", "all-bank refreshes",
                           "per-bank refreshes", "MR4 reads", "RFM commands", "power-down entries",
                           "self-refresh entries", "bucket rewrites", "profile rewrites", "refresh mode changes",
                           "MR4 changes"};
      foreach (counts[i]) if (counts[i] == 0) report_error($sformatf("mixed: no %s in the run", names[i]));
    end
  endtask
