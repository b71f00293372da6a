  // Maintenance commands that meet other commands in one cycle

  // Commands of each channel on the DFI, by the cycle in which they show, recorded only in the
  // tests below so that the records stay short in every other test
  bit ms_on = 0;
  longint ms_mr4_at[NC];
  longint ms_mr4_reads[NC][$];
  longint ms_mrw_at[NC][$];
  longint ms_refpb_at[NC][$];
  longint ms_rfm_at[NC][$];
  longint ms_column_at[NC][$];
  longint ms_pde_at[NC][$];
  longint ms_sre_at[NC];
  longint ms_phyupd_req_at[NC][$];
  longint ms_phyupd_ack_at[NC][$];
  longint ms_ctrlupd_at[NC][$];
  logic [NC-1:0] ms_phyupd_req_q = '0;
  logic [NC-1:0] ms_phyupd_ack_q = '0;
  logic [NC-1:0] ms_ctrlupd_q = '0;

  // First pclk edge that samples PENABLE high in the last access to a chosen register
  bit [15:0] ms_access_reg = 16'hFFFF;
  longint ms_access_at = -1;
  bit ms_access_open = 0;

  initial
    for (int c = 0; c < NC; c++) begin
      ms_mr4_at[c] = -1;
      ms_sre_at[c] = -1;
    end

  // Clear the records of one trial
  function automatic void ms_clear();
    for (int c = 0; c < NC; c++) begin
      ms_mr4_reads[c].delete();
      ms_mrw_at[c].delete();
      ms_refpb_at[c].delete();
      ms_rfm_at[c].delete();
      ms_column_at[c].delete();
      ms_pde_at[c].delete();
      ms_phyupd_req_at[c].delete();
      ms_phyupd_ack_at[c].delete();
      ms_ctrlupd_at[c].delete();
      ms_sre_at[c] = -1;
    end
  endfunction

  always @(posedge clk) begin
    if (ms_on && rst_n && init_done_seen)
      for (int c = 0; c < NC; c++) begin
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          if (cmd == CHN_CMD_MRR && dfi_ma[(c*2+ph)*8+:8] == CHN_MR_REFRESH) begin
            ms_mr4_at[c] = cycle;
            ms_mr4_reads[c].push_back(cycle);
          end
          // Mode-register writes up to the first SRE, which leaves out the FSP-OP write
          if (cmd == CHN_CMD_MRW && ms_sre_at[c] < 0) ms_mrw_at[c].push_back(cycle);
          if (cmd == CHN_CMD_REFPB) ms_refpb_at[c].push_back(cycle);
          if (cmd == CHN_CMD_RFMPB) ms_rfm_at[c].push_back(cycle);
          if (cmd == CHN_CMD_RD || cmd == CHN_CMD_WR) ms_column_at[c].push_back(cycle);
          if (cmd == CHN_CMD_PDE) ms_pde_at[c].push_back(cycle);
          if (cmd == CHN_CMD_SRE && ms_sre_at[c] < 0) ms_sre_at[c] = cycle;
        end
        if (dfi_phyupd_req[c] === 1'b1 && !ms_phyupd_req_q[c]) ms_phyupd_req_at[c].push_back(cycle);
        if (dfi_phyupd_ack[c] === 1'b1 && !ms_phyupd_ack_q[c]) ms_phyupd_ack_at[c].push_back(cycle);
        if (dfi_ctrlupd_req[c] === 1'b1 && !ms_ctrlupd_q[c]) ms_ctrlupd_at[c].push_back(cycle);
      end
    ms_phyupd_req_q <= dfi_phyupd_req;
    ms_phyupd_ack_q <= dfi_phyupd_ack;
    ms_ctrlupd_q <= dfi_ctrlupd_req;
  end

  always @(posedge pclk) begin
    if (psel && penable && paddr == ms_access_reg && !ms_access_open) begin
      ms_access_at = cycle;
      ms_access_open = 1;
    end
    if (!(psel && penable)) ms_access_open = 0;
  end

  // Write a register and return the cycle of the pclk edge that first samples its PENABLE
  task automatic ms_write(bit [15:0] addr, bit [31:0] value, output longint access);
    ms_access_reg = addr;
    ms_access_at = -1;
    u_apb.wr(addr, value);
    access = ms_access_at;
    ms_access_reg = 16'hFFFF;
  endtask

  // Cycles from a call made just after a pclk edge to the edge that samples its PENABLE: the
  // set-up and enable phases take two falling edges, and the next rising edge samples
  localparam int MS_CALL_TO_ACCESS = 2 * (PCLK_PS / CLK_PS);

  // First entry of a record at or after a cycle, or -1
  function automatic longint ms_first_after(longint list[$], longint from);
    foreach (list[i]) if (list[i] >= from) return list[i];
    return -1;
  endfunction

  // Last entry of a record before a cycle, or -1
  function automatic longint ms_last_before(longint list[$], longint limit);
    longint found = -1;
    foreach (list[i]) if (list[i] < limit) found = list[i];
    return found;
  endfunction

  // Whether a channel's active copy is empty, from the sequencer's bound checker
  function automatic bit ms_active_empty(int c);
`ifdef CHN_GATE_LEVEL
    return 1'b0;
`else
    return u_dut.u_switch.u_switch_chk.ch_active_empty[c] === 1'b1;
`endif
  endfunction

  // The active copy of each channel in a chosen cycle
  longint ms_empty_cycle[NC];
  bit ms_empty_seen[NC];

  initial for (int c = 0; c < NC; c++) ms_empty_cycle[c] = -1;

  always @(posedge clk)
    for (int c = 0; c < NC; c++) if (cycle == ms_empty_cycle[c]) ms_empty_seen[c] = ms_active_empty(c);

  // Offsets of a trial, from the command on the DFI to the cycle in which the other path's
  // command falls due, with the coincidence at one or two cycles
  localparam int MS_NEAR = 4;
  int ms_histogram[2 * MS_NEAR + 1];

  function automatic void ms_histogram_clear();
    foreach (ms_histogram[i]) ms_histogram[i] = 0;
  endfunction

  function automatic bit ms_note(longint offset);
    if (offset >= -MS_NEAR && offset <= MS_NEAR) ms_histogram[offset+MS_NEAR]++;
    return offset == 1 || offset == 2;
  endfunction

  function automatic string ms_histogram_text();
    string s = "";
    for (int i = 0; i <= 2 * MS_NEAR; i++) s = {s, $sformatf(" %0d:%0d", i - MS_NEAR, ms_histogram[i])};
    return s;
  endfunction

  function automatic void ms_device_quiet(string who);
    if (model_errors() > 0) report_error($sformatf("%s: the PHY and device models flagged %0d errors", who, model_errors()));
  endfunction

  // Boot rate from +RATE, with the second set point at another rate
  task automatic ms_boot_rate(string who);
    int rate = CHN_RATE_6400;
    void'($value$plusargs("RATE=%d", rate));
    if (rate != CHN_RATE_6400) u_apb.wr(CHN_REG_INIT_CFG, 32'(rate | ((rate == CHN_RATE_3200 ? 0 : 1) << 4)));
    $display("[%0t] %s: boot rate code %0d", $time, who, rate);
  endtask

  // MR4 reads that fall due among the mode-register writes of a switch's preparation, at rest.
  // The MR4 interval runs from one MRR on the DFI to the request of the next, so the next read
  // falls due MR4_INTERVAL cycles after the last one. Each switch request is placed so that the
  // preparation's first MRW comes a chosen number of cycles before that, from the lead of the
  // first MRW after the SWITCH access, learned per rate on the switches before. A trial counts
  // where the read fell due between the first and the last MRW of the preparation on every
  // channel, with the channel's active copy empty in that cycle, and another trial follows
  // until enough have counted.
  localparam int MW_MR4_INTERVAL = 1500;
  localparam int MW_HITS = 6;
  localparam int MW_TRIALS_MAX = 24;
  localparam int MW_LEAD_GUESS = 8;

  task automatic test_switch_mr4_during_mrw();
    int lead[3] = '{-1, -1, -1};
    int span[3] = '{10, 10, 10};
    int hits = 0;
    int trials = 0;
    int hits_by_channel[NC];
    int checked_before[NC];
    int late_before[NC];
    string who = "switch_mr4_during_mrw";
    ms_on = 1;
    $display("[%0t] %s: MR4 reads every %0d cycles, switches at rest aimed so that a read falls due among the preparation's MRW commands",
             $time, who, MW_MR4_INTERVAL);
    program_profiles();
    program_map();
    program_settings(1, 1, 0, 0);
    u_apb.wr(CHN_REG_MR4_INTERVAL, 32'(MW_MR4_INTERVAL));
    start_init();
    wait_init_done();
    for (int c = 0; c < NC; c++) begin
      hits_by_channel[c] = 0;
      checked_before[c] = dev_mr4_checked(c);
      late_before[c] = dev_mr4_late(c);
    end
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    wait_cycles(2000);

    while (hits < MW_HITS && trials < MW_TRIALS_MAX) begin
      automatic int target = fm_targets[trials % 6];
      automatic int from = watch_rate(0);
      automatic int aim = 1 + ((span[from] > 2 ? span[from] - 2 : 0) * (hits % MW_HITS)) / (MW_HITS - 1);
      automatic int use_lead = (lead[from] >= 0) ? lead[from] : MW_LEAD_GUESS;
      automatic longint seen = ms_mr4_at[0];
      automatic longint due[NC];
      automatic longint t0 = cycle;
      automatic int count_before = switches.size();
      automatic bit hit = 1;
      automatic longint access;
      automatic longint first_mrw;
      automatic longint last_mrw;
      trials++;

      // A fresh MR4 read on channel 0 fixes the next due cycle
      while (ms_mr4_at[0] == seen && cycle - t0 < 2 * MW_MR4_INTERVAL) @(posedge clk);
      if (ms_mr4_at[0] == seen) begin
        report_error($sformatf("%s: no MR4 read on channel 0 within %0d cycles", who, 2 * MW_MR4_INTERVAL));
        return;
      end
      wait_cycles(4);
      for (int c = 0; c < NC; c++) begin
        due[c] = ms_mr4_at[c] + MW_MR4_INTERVAL;
        ms_empty_cycle[c] = due[c];
        ms_empty_seen[c] = 0;
      end

      // Request on the pclk edge that puts the first MRW aim cycles before the due read
      forever begin
        @(posedge pclk);
        if (cycle + MS_CALL_TO_ACCESS + use_lead >= due[0] - aim) break;
      end
      ms_clear();
      $display("[%0t] %s: trial %0d, rate code %0d -> %0d, MR4 read due at cycle %0d, first MRW aimed %0d cycles before it (lead %0d)",
               $time, who, trials, from, target, due[0], aim, use_lead);
      sw_request_target = target;
      sw_targets.push_back(target);
      ms_write(CHN_REG_SWITCH, 32'(target) | 32'h100, access);
      wait_switch_idle(40000, who);
      check_blackout_counter($sformatf("%s: trial %0d", who, trials), count_before);
      if (switches.size() <= count_before) return;

      // Where the reads fell due against the preparation's MRW commands
      for (int c = 0; c < NC; c++) begin
        automatic longint mrr = ms_first_after(ms_mr4_reads[c], due[c] - 2);
        automatic bit in_window;
        if (ms_mrw_at[c].size() < 2) begin
          report_error($sformatf("%s: channel %0d showed %0d MRW commands before its SRE", who, c, ms_mrw_at[c].size()));
          hit = 0;
          continue;
        end
        first_mrw = ms_mrw_at[c][0];
        last_mrw = ms_mrw_at[c][$];
        in_window = due[c] >= first_mrw && due[c] <= last_mrw && ms_empty_seen[c];
        if (c == 0) begin
          lead[from] = int'(first_mrw - access);
          span[from] = int'(last_mrw - first_mrw);
        end
        if (in_window) hits_by_channel[c]++;
        hit &= in_window;
        $display("MEASURED %s trial %0d ch%0d: %0d MRW from cycle %0d to %0d, MR4 read due at %0d (%s), MRR at %s, active copy %s then, SRE at %0d",
                 who, trials, c, ms_mrw_at[c].size(), first_mrw, last_mrw, due[c],
                 in_window ? "inside" : "outside", mrr >= 0 ? $sformatf("%0d (+%0d)", mrr, mrr - due[c]) : "none",
                 ms_empty_seen[c] ? "empty" : "not seen empty", ms_sre_at[c]);
      end
      if (hit) hits++;
      wait_cycles(200);
    end

    $display("MEASURED %s %0d of %0d trials had the MR4 read fall due among the preparation's MRW commands on every channel",
             who, hits, trials);
    if (hits < MW_HITS)
      report_error($sformatf("%s: the aim missed, only %0d of %0d trials had the MR4 read fall due among the MRW commands",
                             who, hits, trials));
    for (int c = 0; c < NC; c++) begin
      $display("MEASURED %s ch%0d: %0d aimed reads, %0d MR4 reads held to T_MR4 by the device model, %0d late, at most %0d cycles past",
               who, c, hits_by_channel[c], dev_mr4_checked(c) - checked_before[c], dev_mr4_late(c) - late_before[c],
               dev_mr4_late_max(c));
      if (dev_mr4_late(c) > late_before[c])
        report_error($sformatf("%s: channel %0d issued %0d MR4 reads later than T_MR4", who, c,
                               dev_mr4_late(c) - late_before[c]));
    end
  endtask

  // RFM between the last requests of a drain. A low IMT makes every few ACTs to a bank ask for
  // RFMPB. Every port keeps one-line reads open, half of them to rows of bank 0, so that nearly
  // each costs an ACT there, and half to lines spread over the other banks, so that the drain's
  // last requests can follow an RFMPB to bank 0 closely. A switch counts once an RFMPB showed on
  // a channel after arming and one to RF_LAST RD or WR commands of the drain followed it there
  // before the SRE.
  localparam bit [31:0] RF_RAA = 32'h0804_1004;
  localparam int RF_HITS = 6;
  localparam int RF_LAST = 4;
  localparam int RF_SWITCHES_MAX = 18;
  bit rf_feed_on = 0;

  task automatic rf_feed();
    bit hot = 0;
    while (rf_feed_on) begin
      for (int p = 0; p < NP; p++)
        while (ports[p].ar_q.size() < 2) begin
          hot = !hot;
          post(make_txn(0, p, 8'($urandom_range(0, 3)),
                        hot ? ld_pool_addr(p, $urandom_range(0, LD_POOL - 1)) : pe_addr(p, $urandom_range(0, PE_LINES - 1)),
                        8'd0, 3'd5, BURST_INCR));
        end
      @(posedge clk);
    end
  endtask

  int rf_depths[6] = '{3, 4, 6, 8, 5, 7};

  task automatic test_switch_rfm_drain();
    int hits = 0;
    int done = 0;
    int first = switches.size();
    string who = "switch_rfm_drain";
    ms_on = 1;
    $display("[%0t] %s: per-bank refresh, RFM with IMT %0d, switches drained through RFMPB commands", $time, who,
             RF_RAA[7:0]);
    program_profiles();
    program_map();
    program_settings(1, 1, 1, 0);
    u_apb.wr(CHN_REG_RFM_RAA, RF_RAA);
    start_init();
    wait_init_done();
    if (!watch_switch_rules_kept(watch_rate(0)))
      report_error($sformatf("%s: the refresh settings break the switch rules of the Refresh section", who));

    // Written lines for every read
    set_traffic_knobs(0, 100, 16);
    ld_fill();
    for (int p = 0; p < NP; p++)
      for (int i = 0; i < PE_LINES; i++) post(make_txn(1, p, 8'(i % 4), pe_addr(p, i), 8'd0, 3'd5, BURST_INCR));
    wait_idle(200000, "fill");
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    rf_feed_on = 1;
    fork
      rf_feed();
    join_none

    while (hits < RF_HITS && done < RF_SWITCHES_MAX) begin
      automatic int target = fm_targets[done % 6];
      automatic int count_before = switches.size();
      automatic watch_switch_t s;
      automatic bit hit = 0;
      set_traffic_knobs(0, 100, rf_depths[done % 6]);
      wait_cycles(600 + $urandom_range(0, 200));
      ms_clear();
      request_switch(target);
      wait_switch_idle(40000, who);
      check_blackout_counter($sformatf("%s: switch %0d", who, done), count_before);
      done++;
      if (switches.size() <= count_before) break;
      s = switches[$];
      for (int c = 0; c < NC; c++) begin
        automatic longint rfm = -1;
        automatic int after = 0;
        for (int k = 0; k < ms_rfm_at[c].size(); k++)
          if (ms_rfm_at[c][k] >= s.t_arm && (ms_sre_at[c] < 0 || ms_rfm_at[c][k] < ms_sre_at[c])) rfm = ms_rfm_at[c][k];
        if (rfm >= 0)
          for (int k = 0; k < ms_column_at[c].size(); k++)
            if (ms_column_at[c][k] > rfm && (ms_sre_at[c] < 0 || ms_column_at[c][k] < ms_sre_at[c])) after++;
        if (rfm >= 0 && after > 0 && after <= RF_LAST) hit = 1;
        $display("MEASURED %s switch %0d %0d->%0d ch%0d: last RFMPB after arming %s, %0d RD or WR after it before SRE, SRE %0d cycles after it, blackout %0d limit %0d",
                 who, done, s.from_rate, s.to_rate, c, rfm >= 0 ? $sformatf("at +%0d", rfm - s.t_arm) : "none", after,
                 (rfm >= 0 && ms_sre_at[c] >= 0) ? ms_sre_at[c] - rfm : -1, s.blackout, s.limit);
      end
      if (hit) hits++;
      if (s.relock < watch_relock_floor(s.to_rate))
        report_error($sformatf("%s: relock of %0d cycles below tFC, so the switch is not held to the mission's budget",
                               who, s.relock));
    end
    rf_feed_on = 0;
    wait_idle(200000, "traffic after the switches");
    $display("MEASURED %s %0d of %0d switches had an RFMPB between the drain's last requests", who, hits, done);
    if (hits < RF_HITS)
      report_error($sformatf("%s: the aim missed, only %0d of %0d switches had an RFMPB between the drain's last requests",
                             who, hits, done));
    for (int c = 0; c < NC; c++)
      if (rfm_count[c] == 0) report_error($sformatf("%s: no RFM command on channel %0d", who, c));
  endtask

  // Power-down entry due in the cycle after a pulled-in REFPB. The idle channels hold the debt at
  // minus CREDIT, so each interval end is followed by one REFPB that pulls refresh in, a fixed
  // number of cycles after the device model's tick. With the idle timer long run out, PD_EN
  // makes the PDE due a fixed number of cycles after the access that sets it. Both figures are
  // learned away from any tick, and then PD_EN is set on the pclk edge that puts the PDE due
  // one cycle after the REFPB plus an offset from -4 to +3, twice each.
  localparam int PD_TRIALS = 16;
  localparam int PD_WAIT = 2000;

  // Cycles from the device model's tick on a channel to the REFPB that follows it
  function automatic longint pd_tick_to_refpb(int c, longint tick);
    longint r = ms_first_after(ms_refpb_at[c], tick);
    return (r >= 0 && r - tick < 40) ? r - tick : -1;
  endfunction

  task automatic pd_settle(string who);
    longint t0 = cycle;
    while ((dev_debt(0) > -int'(chn_dv_pkg::REF_CREDIT) + 1 || dev_debt(NC - 1) > -int'(chn_dv_pkg::REF_CREDIT) + 1) &&
           cycle - t0 < 20000)
      @(posedge clk);
    if (cycle - t0 >= 20000) report_error($sformatf("%s: the idle channels did not pull refresh in to CREDIT", who));
    wait_cycles(300);
  endtask

  // Wake every channel with one read each, after PD_EN is cleared
  task automatic pd_wake(string who);
    u_apb.wr(CHN_REG_PWR_CTRL, 32'h0);
    for (int p = 0; p < NP; p++) post(make_txn(0, p, 8'd0, pe_addr(p, p), 8'd0, 3'd5, BURST_INCR));
    if (NC > 1)
      for (int p = 0; p < NP; p++) post(make_txn(0, p, 8'd1, pe_addr(p, p) + 36'h40, 8'd0, 3'd5, BURST_INCR));
    wait_idle(40000, {who, ": wake"});
  endtask

  task automatic test_pde_after_refpb();
    string who = "pde_after_refpb";
    longint tick_lead = -1;
    longint pde_lead = -1;
    int coincide = 0;
    ms_on = 1;
    $display("[%0t] %s: per-bank refresh pulled in on idle channels, PD_EN set so that PDE falls due after a REFPB",
             $time, who);
    program_profiles();
    program_map();
    program_settings(1, 0, 0, 0);
    u_apb.wr(CHN_REG_PWR_PD_IDLE, 32'd8);
    ms_boot_rate(who);
    start_init();
    wait_init_done();
    set_traffic_knobs(0, 100, 16);
    for (int p = 0; p < NP; p++)
      for (int i = 0; i < 16; i++) post(make_txn(1, p, 8'(i % 4), pe_addr(p, i), 8'd0, 3'd5, BURST_INCR));
    wait_idle(200000, "fill");
    pd_settle(who);
    ms_histogram_clear();

    // Learn the REFPB after a tick, and the PDE after the access
    for (int k = 0; k < 3 && tick_lead < 0; k++) begin
      automatic longint tick = cycle + longint'(dev_next_tick(0));
      ms_clear();
      wait_cycles(int'(tick - cycle) + 45);
      tick_lead = pd_tick_to_refpb(0, tick);
    end
    if (tick_lead < 0) begin
      report_error($sformatf("%s: no REFPB followed the device model's tick on the idle channel", who));
      return;
    end
    begin
      automatic longint access;
      automatic longint t0;
      ms_clear();
      ms_write(CHN_REG_PWR_CTRL, 32'h1, access);
      t0 = cycle;
      while (ms_pde_at[0].size() == 0 && cycle - t0 < PD_WAIT) @(posedge clk);
      if (ms_pde_at[0].size() == 0) begin
        report_error($sformatf("%s: no PDE within %0d cycles of PD_EN on an idle channel", who, PD_WAIT));
        return;
      end
      pde_lead = ms_pde_at[0][0] - access;
    end
    $display("[%0t] %s: REFPB %0d cycles after the tick, PDE %0d cycles after the PD_EN access", $time, who, tick_lead,
             pde_lead);
    pd_wake(who);
    pd_settle(who);

    for (int trial = 0; trial < PD_TRIALS; trial++) begin
      automatic int offset = -MS_NEAR + (trial % 8);
      automatic longint tick;
      automatic longint access;
      automatic longint t0 = cycle;
      automatic bit found = 0;

      // The pclk edge whose access puts the PDE due at the aimed cycle after the tick's REFPB
      while (!found && cycle - t0 < 20 * int'(snoop_ref_interval[15:0])) begin
        @(posedge pclk);
        tick = cycle + longint'(dev_next_tick(0));
        if (cycle + MS_CALL_TO_ACCESS + pde_lead == tick + tick_lead + 1 + offset) found = 1;
      end
      if (!found) begin
        report_error($sformatf("%s: trial %0d found no pclk edge for offset %0d", who, trial, offset));
        continue;
      end
      ms_clear();
      ms_write(CHN_REG_PWR_CTRL, 32'h1, access);
      t0 = cycle;
      while ((ms_pde_at[0].size() == 0 || ms_pde_at[NC-1].size() == 0) && cycle - t0 < PD_WAIT) @(posedge clk);
      for (int c = 0; c < NC; c++) begin
        automatic longint due = access + pde_lead;
        automatic longint refpb = ms_last_before(ms_refpb_at[c], due + MS_NEAR + 1);
        automatic longint pde = ms_pde_at[c].size() > 0 ? ms_pde_at[c][0] : -1;
        automatic bit hit = (refpb >= 0) ? ms_note(due - refpb) : 0;
        if (hit) coincide++;
        $display("MEASURED %s trial %0d offset %0d ch%0d: REFPB at %0d, PDE due at %0d (%s), PDE at %s",
                 who, trial, offset, c, refpb, due, refpb >= 0 ? $sformatf("REFPB %0d", due - refpb) : "no REFPB",
                 pde < 0 ? "none" : (refpb >= 0 ? $sformatf("%0d (+%0d after the REFPB)", pde, pde - refpb) : $sformatf("%0d", pde)));
        if (pde < 0)
          report_error($sformatf("%s: trial %0d: channel %0d entered no power-down within %0d cycles of PD_EN", who,
                                 trial, c, PD_WAIT));
      end
      pd_wake(who);
      pd_settle(who);
    end

    $display("MEASURED %s %0d channel trials with PDE due one or two cycles after the REFPB on the DFI, offsets%s",
             who, coincide, ms_histogram_text());
    if (coincide == 0) report_error($sformatf("%s: the aim missed, no PDE fell due one or two cycles after a REFPB", who));
    ms_device_quiet(who);
  endtask

  // Update windows due in the cycle after an MR4 read. For PHY updates the PHY model's request is
  // placed from the next due MR4 read, so that the acknowledge would rise one cycle after the MRR
  // plus an offset from -4 to +3, twice each. For controller updates PHY_CTRLUPD is rewritten in
  // each trial, at least UP_WRITE_ROOM cycles ahead, to put the update due at the MRR plus such
  // an offset. UP_SETTLE covers an MR4 read held by the last window, and UP_DATA_SPAN is more
  // than an MRR's data takes to return.
  localparam int UP_MR4_INTERVAL = 600;
  localparam int UP_TRIALS = 16;
  localparam int UP_SETTLE = 64;
  localparam int UP_WRITE_ROOM = 64;
  localparam int UP_DATA_SPAN = 64;
  // Controller updates with nothing in their way begin PHY_CTRLUPD + 2 cycles apart
  localparam int UP_CTRLUPD_EXTRA = 2;

  task automatic up_next_mr4(string who, output longint at);
    longint seen = ms_mr4_at[0];
    longint t0 = cycle;
    while (ms_mr4_at[0] == seen && cycle - t0 < 4 * UP_MR4_INTERVAL) @(posedge clk);
    if (ms_mr4_at[0] == seen) report_error($sformatf("%s: no MR4 read within %0d cycles", who, 4 * UP_MR4_INTERVAL));
    at = ms_mr4_at[0];
  endtask

  task automatic up_set_phyupd(int interval);
    g_ch[0].u_phy.set_phyupd(interval);
    g_ch[NC-1].u_phy.set_phyupd(interval);
  endtask

  // Wait for the window of the last controller update to close and for an MR4 read that it held
  task automatic up_ctrl_settle(string who);
    longint t0 = cycle;
    while ((dfi_ctrlupd_req !== '0 || dfi_ctrlupd_ack !== '0) && cycle - t0 < 2 * UP_MR4_INTERVAL) @(posedge clk);
    if (dfi_ctrlupd_req !== '0 || dfi_ctrlupd_ack !== '0)
      report_error($sformatf("%s: a controller update window stayed open for %0d cycles", who, 2 * UP_MR4_INTERVAL));
    wait_cycles(UP_SETTLE);
  endtask

  // Wait for one more controller update request on every channel
  task automatic up_ctrl_wait(string who, int trial, string what);
    int seen[NC];
    longint t0 = cycle;
    for (int c = 0; c < NC; c++) seen[c] = ms_ctrlupd_at[c].size();
    for (int c = 0; c < NC; c++)
      while (ms_ctrlupd_at[c].size() == seen[c] && cycle - t0 < 3 * UP_MR4_INTERVAL) @(posedge clk);
    for (int c = 0; c < NC; c++)
      if (ms_ctrlupd_at[c].size() == seen[c])
        report_error($sformatf("%s: controller trial %0d: channel %0d raised no %s request within %0d cycles", who, trial, c,
                               what, 3 * UP_MR4_INTERVAL));
  endtask

  task automatic test_update_after_mrr();
    string who = "update_after_mrr";
    longint mrr_lag = -1;
    longint req_lag = -1;
    longint ack_lag = -1;
    int coincide_phy = 0;
    int coincide_ctrl = 0;
    ms_on = 1;
    $display("[%0t] %s: MR4 reads every %0d cycles on idle channels, PHY and controller updates due after them", $time,
             who, UP_MR4_INTERVAL);
    program_profiles();
    program_map();
    program_settings(1, 1, 0, 0);
    u_apb.wr(CHN_REG_MR4_INTERVAL, 32'(UP_MR4_INTERVAL));
    ms_boot_rate(who);
    start_init();
    wait_init_done();
    wait_cycles(500);

    // Learn the MRR after its due cycle, and the PHY request and acknowledge after set_phyupd
    begin
      automatic longint a;
      automatic longint b;
      automatic longint call;
      up_next_mr4(who, a);
      up_next_mr4(who, b);
      mrr_lag = b - a - UP_MR4_INTERVAL;
      wait_cycles(UP_MR4_INTERVAL / 3);
      ms_clear();
      call = cycle;
      up_set_phyupd(20);
      while (ms_phyupd_ack_at[0].size() == 0 && cycle - call < 500) @(posedge clk);
      up_set_phyupd(0);
      if (ms_phyupd_ack_at[0].size() == 0 || ms_phyupd_req_at[0].size() == 0) begin
        report_error($sformatf("%s: the PHY update was not acknowledged within 500 cycles", who));
        return;
      end
      req_lag = ms_phyupd_req_at[0][0] - call - 20;
      ack_lag = ms_phyupd_ack_at[0][0] - ms_phyupd_req_at[0][0];
    end
    $display("[%0t] %s: MRR %0d cycles after its due cycle, PHY request %0d cycles after the set interval, acknowledge %0d after the request",
             $time, who, mrr_lag, req_lag, ack_lag);

    // PHY updates, with the request placed from the MRR expected next. The controller can first
    // answer a request in the cycle after it rises on the DFI, so that is when the window falls
    // due.
    ms_histogram_clear();
    for (int trial = 0; trial < UP_TRIALS; trial++) begin
      automatic int offset = -MS_NEAR + (trial % 8);
      automatic longint last;
      automatic longint expected;
      automatic longint call;
      automatic longint t0;
      up_next_mr4(who, last);
      wait_cycles(20);
      ms_clear();
      expected = last + UP_MR4_INTERVAL + mrr_lag;
      call = cycle;
      up_set_phyupd(int'(expected + offset - req_lag - call));
      t0 = cycle;
      while (ms_phyupd_req_at[0].size() == 0 && cycle - t0 < 2 * UP_MR4_INTERVAL) @(posedge clk);
      up_set_phyupd(0);
      while (ms_phyupd_ack_at[0].size() == 0 && cycle - t0 < 2 * UP_MR4_INTERVAL) @(posedge clk);
      wait_cycles(100);
      for (int c = 0; c < NC; c++) begin
        automatic longint req = ms_phyupd_req_at[c].size() > 0 ? ms_phyupd_req_at[c][0] : -1;
        automatic longint ack = ms_phyupd_ack_at[c].size() > 0 ? ms_phyupd_ack_at[c][0] : -1;
        automatic longint due = req + 1;
        automatic longint mrr = ms_last_before(ms_mr4_reads[c], due + MS_NEAR + 1);
        automatic bit hit = (req >= 0 && mrr >= 0) ? ms_note(due - mrr) : 0;
        if (hit) coincide_phy++;
        $display("MEASURED %s PHY trial %0d offset %0d ch%0d: MRR at %0d, request at %0d, window due at %0d (%s), acknowledge at %0d",
                 who, trial, offset, c, mrr, req, due, mrr >= 0 ? $sformatf("offset %0d from the MRR", due - mrr) : "MRR held behind it", ack);
        if (req >= 0 && ack < 0)
          report_error($sformatf("%s: PHY trial %0d: channel %0d did not acknowledge the PHY update", who, trial, c));
      end
    end
    $display("MEASURED %s PHY updates: %0d channel trials with the window due one or two cycles after the MRR, offsets%s",
             who, coincide_phy, ms_histogram_text());

    // Controller updates, each aimed at the MRR expected next. An update begins in the cycle in
    // which the controller has stopped issuing for it, which on a channel with no data in flight
    // is the cycle its request rises, and the next one falls due PHY_CTRLUPD + 2 cycles later. Each
    // trial is therefore set up by an update placed half an MR4 interval from the reads, whose
    // requests give the start, and PHY_CTRLUPD is then rewritten to put the trial's update due
    // at an offset of -4 to +3 from the MRR, twice each. A request that waits for the MRR's data
    // begins earlier than it rises, so the set-up update keeps that unknown start out of the aim.
    ms_histogram_clear();
    ms_clear();
    u_apb.wr(CHN_REG_PHY_CTRLUPD, 32'(UP_MR4_INTERVAL));
    begin
      automatic longint t0 = cycle;
      for (int c = 0; c < NC; c++)
        while (ms_ctrlupd_at[c].size() < 1 && cycle - t0 < 4 * UP_MR4_INTERVAL) @(posedge clk);
      for (int c = 0; c < NC; c++)
        if (ms_ctrlupd_at[c].size() < 1) begin
          report_error($sformatf("%s: channel %0d raised no controller update within %0d cycles of enabling them", who, c,
                                 4 * UP_MR4_INTERVAL));
          return;
        end
    end
    for (int trial = 0; trial < UP_TRIALS; trial++) begin
      automatic int offset = -MS_NEAR + (trial % 8);
      automatic longint setup[NC];
      automatic bit clean[NC];
      automatic longint expected;
      automatic longint period;
      automatic longint written;

      // Place the set-up update half an MR4 interval after a read of channel 0
      begin
        automatic longint previous = -1;
        automatic longint prior[NC];
        automatic longint target;
        up_ctrl_settle(who);
        for (int c = 0; c < NC; c++) begin
          prior[c] = ms_ctrlupd_at[c][$];
          if (previous < 0 || prior[c] < previous) previous = prior[c];
        end
        target = ms_mr4_at[0] + (UP_MR4_INTERVAL + mrr_lag) / 2;
        while (target < cycle + UP_WRITE_ROOM) target += UP_MR4_INTERVAL + mrr_lag;
        u_apb.wr(CHN_REG_PHY_CTRLUPD, 32'(target - previous - UP_CTRLUPD_EXTRA));
        up_ctrl_wait(who, trial, "set-up");
        up_ctrl_settle(who);

        // Check the set-up request against a start that no MR4 read's data held back
        for (int c = 0; c < NC; c++) begin
          automatic longint mrr = ms_last_before(ms_mr4_reads[c], prior[c] + 1);
          if ((mrr < 0 || prior[c] - mrr > UP_DATA_SPAN) && ms_ctrlupd_at[c][$] < prior[c] + target - previous)
            report_error($sformatf("%s: controller trial %0d: channel %0d set-up request at %0d, before its due cycle %0d",
                                   who, trial, c, ms_ctrlupd_at[c][$], prior[c] + target - previous));
        end
      end

      // Take each channel's start from a set-up request with no MR4 read in flight
      for (int c = 0; c < NC; c++) begin
        automatic longint mrr;
        setup[c] = ms_ctrlupd_at[c][$];
        mrr = ms_last_before(ms_mr4_reads[c], setup[c] + 1);
        clean[c] = mrr < 0 || setup[c] - mrr > UP_DATA_SPAN;
      end
      if (!clean[0]) begin
        report_error($sformatf("%s: controller trial %0d: the set-up request of channel 0 at %0d came within %0d cycles of an MR4 read",
                               who, trial, setup[0], UP_DATA_SPAN));
        continue;
      end

      // Aim at the first MRR of channel 0 that leaves room for the register write
      expected = ms_mr4_at[0] + UP_MR4_INTERVAL + mrr_lag;
      while (expected + offset < cycle + UP_WRITE_ROOM) expected += UP_MR4_INTERVAL + mrr_lag;
      period = expected + offset - setup[0] - UP_CTRLUPD_EXTRA;
      ms_write(CHN_REG_PHY_CTRLUPD, 32'(period), written);
      up_ctrl_wait(who, trial, "aimed");
      up_ctrl_settle(who);

      for (int c = 0; c < NC; c++) begin
        automatic longint req = ms_ctrlupd_at[c][$];
        automatic longint due = setup[c] + period + UP_CTRLUPD_EXTRA;
        automatic longint mrr = ms_last_before(ms_mr4_reads[c], due + MS_NEAR + 1);
        automatic bit hit;
        if (!clean[c]) begin
          $display("MEASURED %s controller trial %0d ch%0d: not aimed, the set-up request at %0d came within %0d cycles of an MR4 read",
                   who, trial, c, setup[c], UP_DATA_SPAN);
          continue;
        end
        if (written < 0 || written >= due)
          report_error($sformatf("%s: controller trial %0d: PHY_CTRLUPD written at %0d, not before the due cycle %0d",
                                 who, trial, written, due));
        if (req <= setup[c] || req < due)
          report_error($sformatf("%s: controller trial %0d: channel %0d request at %0d, before its due cycle %0d (PHY_CTRLUPD %0d after the start at %0d)",
                                 who, trial, c, req, due, period, setup[c]));
        hit = mrr >= 0 && req >= due ? ms_note(due - mrr) : 0;
        if (hit) coincide_ctrl++;
        $display("MEASURED %s controller trial %0d offset %0d ch%0d: MRR aimed at %0d, %s, start at %0d, request due at %0d (PHY_CTRLUPD %0d), request at %0d",
                 who, trial, offset, c, expected,
                 mrr >= 0 && due - mrr <= 2 * MS_NEAR ? $sformatf("MRR at %0d (offset %0d)", mrr, due - mrr) : "MRR held behind it",
                 setup[c], due, period, req);
      end
    end
    $display("MEASURED %s controller updates: %0d channel trials with the request due one or two cycles after the MRR, offsets%s",
             who, coincide_ctrl, ms_histogram_text());
    u_apb.wr(CHN_REG_PHY_CTRLUPD, 32'h0);

    if (coincide_phy == 0) report_error($sformatf("%s: the aim missed, no PHY update acknowledge fell due after an MRR", who));
    if (coincide_ctrl == 0) report_error($sformatf("%s: the aim missed, no controller update fell due after an MRR", who));
    for (int c = 0; c < NC; c++)
      if (dev_mr4_late(c) > 0)
        report_error($sformatf("%s: channel %0d issued %0d MR4 reads later than T_MR4", who, c, dev_mr4_late(c)));
    ms_device_quiet(who);
  endtask

  // Self-refresh entry of a switch due in the cycle after a pulled-in REFPB. The settings of the
  // REFPB threshold test put the self-refresh threshold below minus CREDIT, so that before each
  // SRE the sequencer pulls refresh in with REFPB, and SRE falls due in the cycle after the last
  // of them, once the data is over and the banks are closed. Each switch is requested at an
  // offset of 0 to 7 cycles after the idle channels' pull-in that follows a tick, at rest or
  // behind a short drain of reads. A channel counts where the last REFPB before its SRE came
  // after arming and at least SE_DATA_CLEAR cycles after its last RD or WR, which is more than
  // the longest wait of self-refresh entry for the data and the banks.
  localparam int SE_SWITCHES = 16;
  localparam int SE_DATA_CLEAR = 64;

  task automatic test_sre_after_refpb();
    string who = "sre_after_refpb";
    int coincide = 0;
    int channels = 0;
    int first = switches.size();
    ms_on = 1;
    $display("[%0t] %s: per-bank refresh every %0d cycles, MR4 on, DEBT_LIMIT %0d, CREDIT %0d, REFPB of the sequencer before SRE",
             $time, who, SP_INTERVAL, SP_LIMIT, SP_CREDIT);
    program_profiles();
    program_map();
    program_settings(1, 1, 0, 0);
    u_apb.wr(CHN_REG_REF_INTERVAL, 32'(SP_INTERVAL));
    u_apb.wr(CHN_REG_REF_LIMITS, 32'(SP_LIMIT | (SP_CREDIT << 8)));
    u_apb.wr(CHN_REG_MR4_INTERVAL, 32'(SP_MR4_INTERVAL));
    start_init();
    wait_init_done();
    rd_set_temperature(3);
    set_traffic_knobs(0, 100, 16);
    for (int p = 0; p < NP; p++)
      for (int i = 0; i < PE_LINES; i++) post(make_txn(1, p, 8'(i % 4), pe_addr(p, i), 8'd0, 3'd5, BURST_INCR));
    wait_idle(200000, "fill");
    rd_count_on = 1;
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    ms_histogram_clear();

    for (int i = 0; i < SE_SWITCHES; i++) begin
      automatic int offset = i % 8;
      automatic bit drain = (i / 8) % 2;
      automatic int count_before = switches.size();
      automatic longint t0;
      automatic int owed0;
      automatic watch_switch_t s;

      // The idle channels pull refresh in to CREDIT, then the request follows the next pull-in
      wait_idle(200000, "traffic before the pull-in to CREDIT");
      t0 = cycle;
      while ((dev_debt(0) != -SP_CREDIT || dev_debt(NC - 1) != -SP_CREDIT) && cycle - t0 < 4000) @(posedge clk);
      owed0 = dev_owed(0);
      while (dev_owed(0) == owed0 && cycle - t0 < 4000) @(posedge clk);
      while ((dev_debt(0) != -SP_CREDIT || dev_debt(NC - 1) != -SP_CREDIT) && cycle - t0 < 4000) @(posedge clk);
      if (cycle - t0 >= 4000) begin
        report_error($sformatf("%s: switch %0d, the idle channels did not pull refresh in to CREDIT", who, i));
        continue;
      end
      if (drain)
        for (int p = 0; p < NP; p++)
          for (int k = 0; k < 3; k++)
            post(make_txn(0, p, 8'(k), pe_addr(p, $urandom_range(0, PE_LINES - 1)), 8'd0, 3'd5, BURST_INCR));
      wait_cycles(offset);
      ms_clear();
      request_switch(fm_targets[i % 6]);
      wait_switch_idle(40000, who);
      check_blackout_counter($sformatf("%s: switch %0d", who, i), count_before);
      if (switches.size() <= count_before) continue;
      s = switches[$];

      for (int c = 0; c < NC; c++) begin
        automatic longint sre = ms_sre_at[c];
        automatic longint refpb = ms_last_before(ms_refpb_at[c], sre >= 0 ? sre : s.t_swap);
        automatic longint column = ms_last_before(ms_column_at[c], sre >= 0 ? sre : s.t_swap);
        automatic bit clear = column < 0 || column < s.t_arm || refpb - column >= SE_DATA_CLEAR;
        automatic bit hit = 0;
        automatic longint mr4 = ms_last_before(ms_mr4_reads[c], sre >= 0 ? sre : s.t_swap);
        channels++;
        if (refpb >= s.t_arm && clear) hit = ms_note(1);
        if (hit) coincide++;
        $display("MEASURED %s switch %0d %0d->%0d %s offset %0d ch%0d: last REFPB at %s, last RD or WR at %s, last MR4 read at %s, SRE at +%0d%s, %0d REFPB after arming, blackout %0d limit %0d",
                 who, i, s.from_rate, s.to_rate, drain ? "after a drain" : "at rest", offset, c,
                 refpb >= 0 ? $sformatf("+%0d", refpb - s.t_arm) : "none",
                 column >= s.t_arm ? $sformatf("+%0d", column - s.t_arm) : "none after arming",
                 mr4 >= s.t_arm ? $sformatf("+%0d", mr4 - s.t_arm) : "none after arming",
                 sre - s.t_arm, hit ? $sformatf(" (%0d after that REFPB, due 1 after it)", sre - refpb) : "",
                 ms_refpb_at[c].size(), s.blackout, s.limit);
      end
      wait_cycles(200);
    end
    rd_count_on = 0;
    $display("MEASURED %s %0d of %0d channel switches had the SRE due one cycle after a REFPB of the sequencer, offsets%s",
             who, coincide, channels, ms_histogram_text());
    if (coincide == 0) report_error($sformatf("%s: the aim missed, no SRE fell due after a REFPB", who));
    rd_check_counts(who, SP_LIMIT, SP_CREDIT);
    ms_device_quiet(who);
  endtask
