  // Self-refresh without power-down, updates that meet power-down, oscillator runs and power-down

  // Update windows per channel: the cycle each opened and closed, the power state on the DFI as it
  // opened, the last PDX before it and the cycles in which the device was parked while it was open
  typedef struct {
    longint open_at;
    longint close_at;
    bit phy;
    int state_at_open;
    longint pdx_before;
    longint pde_before;
    int parked_cycles;
  } pwf_window_t;

  bit pwf_on = 0;
  pwf_window_t pwf_windows[NC][$];
  longint pwf_phy_req_at[NC][$];
  int pwf_state_at_req[NC][$];
  longint pwf_last_pdx[NC];
  longint pwf_last_pde[NC];
  bit pwf_open[NC];
  int pwf_state[NC];
  logic [NC-1:0] pwf_phy_req_q = '0;

  initial
    for (int c = 0; c < NC; c++) begin
      pwf_state[c] = CHN_PST_ACTIVE;
      pwf_last_pdx[c] = -1;
      pwf_last_pde[c] = -1;
      pwf_open[c] = 0;
    end

  function automatic void pwf_clear();
    for (int c = 0; c < NC; c++) begin
      pwf_windows[c].delete();
      pwf_phy_req_at[c].delete();
      pwf_state_at_req[c].delete();
    end
  endfunction

  // The power state follows the entry and exit commands on the DFI, from the cycle each shows
  always @(posedge clk) begin
    for (int c = 0; c < NC; c++) begin
      if (!rst_n) pwf_state[c] = CHN_PST_ACTIVE;
      for (int ph = 0; ph < 2; ph++)
        case (dfi_cmd[(c*2+ph)*5+:5])
          CHN_CMD_PDE: pwf_state[c] = (pwf_state[c] == CHN_PST_SR) ? CHN_PST_SRPD : CHN_PST_PD;
          CHN_CMD_PDX: pwf_state[c] = (pwf_state[c] == CHN_PST_SRPD) ? CHN_PST_SR : CHN_PST_ACTIVE;
          CHN_CMD_SRE: pwf_state[c] = CHN_PST_SR;
          CHN_CMD_SRX: pwf_state[c] = CHN_PST_ACTIVE;
          CHN_CMD_DSE: pwf_state[c] = CHN_PST_DS;
          CHN_CMD_DSX: pwf_state[c] = CHN_PST_SR;
          default: ;
        endcase
    end
    if (pwf_on && rst_n)
      for (int c = 0; c < NC; c++) begin
        automatic bit window = (dfi_phyupd_ack[c] === 1'b1) || (dfi_ctrlupd_req[c] === 1'b1) ||
                               (dfi_ctrlupd_ack[c] === 1'b1);
        for (int ph = 0; ph < 2; ph++) begin
          if (dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_PDX) pwf_last_pdx[c] = cycle;
          if (dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_PDE) pwf_last_pde[c] = cycle;
        end
        if (dfi_phyupd_req[c] === 1'b1 && !pwf_phy_req_q[c]) begin
          pwf_phy_req_at[c].push_back(cycle);
          pwf_state_at_req[c].push_back(pwf_state[c]);
        end
        if (window && !pwf_open[c]) begin
          automatic pwf_window_t w;
          w.open_at = cycle;
          w.close_at = -1;
          w.phy = (dfi_phyupd_ack[c] === 1'b1);
          w.state_at_open = pwf_state[c];
          w.pdx_before = pwf_last_pdx[c];
          w.pde_before = pwf_last_pde[c];
          w.parked_cycles = 0;
          pwf_windows[c].push_back(w);
        end
        if (window && pwf_state[c] != CHN_PST_ACTIVE) pwf_windows[c][$].parked_cycles++;
        if (!window && pwf_open[c]) pwf_windows[c][$].close_at = cycle;
        pwf_open[c] = window;
      end
    pwf_phy_req_q <= dfi_phyupd_req;
  end

  // Wait until every channel shows a power-down or self-refresh entry at or after a cycle
  task automatic pwf_wait_entry(int cmd, longint from, int limit, string who, output bit all_entered);
    longint t0 = cycle;
    all_entered = 0;
    while (!all_entered && cycle - t0 < limit) begin
      @(posedge clk);
      all_entered = 1;
      for (int c = 0; c < NC; c++) if (pf_first(c, cmd, from) < 0) all_entered = 0;
    end
    if (!all_entered)
      report_error($sformatf("%s: no %s on every channel within %0d cycles", who, chn_dv_pkg::cmd_name(cmd), limit));
  endtask

  // One single-line read to each channel
  task automatic pwf_one_read_per_channel(int round);
    for (int c = 0; c < NC; c++)
      post(make_txn(0, 0, 8'(c), region_base(0) + 36'(round % 16) * 36'h1000 + 36'(c) * 36'h100, 8'd1, 3'd5,
                    BURST_INCR));
  endtask

  // Self-refresh with SR_EN and PD_EN clear, and with SRPD_EN too. Close-page is off, so the
  // read leaves its bank open. After the read's RD the channel is idle, and SRE must follow
  // within PWR_SR_IDLE plus the closing of the bank (tRPab), a refresh command still running
  // (tRFCpb), tCMDPD, the read's data and a few cycles of the power manager's steps.
  localparam int SWP_ROUNDS = 3;
  localparam int SWP_SRPD_IDLE = 300;
  localparam int SWP_STEPS = 24;

  task automatic test_sr_without_pd();
    string who = "sr_without_pd";
    int slack;
    int late = 0;
    $display("[%0t] %s: SR_EN with PD_EN clear, PWR_SR_IDLE of 100 to 400 cycles, one read then idle", $time, who);
    program_profiles();
    program_map();
    program_settings(1, 1, 0, 0);
    u_apb.wr(CHN_REG_SCHED_POLICY, 32'h2);
    u_apb.wr(CHN_REG_PWR_SRPD_IDLE, 32'(SWP_SRPD_IDLE));
    start_init();
    wait_init_done();
    set_traffic_knobs(0, 100, 8);
    slack = watch_tp_cycles(CHN_RATE_6400, CHN_TP_TRPAB) + watch_tp_cycles(CHN_RATE_6400, CHN_TP_TRFCPB) +
            watch_tp_cycles(CHN_RATE_6400, CHN_TP_TCMDPD) +
            ck_cycles(CHN_RATE_6400, chn_dv_pkg::tp(CHN_RATE_6400, CHN_TP_RL) + chn_dv_pkg::BURST_CK) + SWP_STEPS;

    for (int round = 0; round < 2 * SWP_ROUNDS; round++) begin
      automatic bit srpd = (round >= SWP_ROUNDS);
      automatic int sr_idle = $urandom_range(100, 400);
      automatic longint t0;
      automatic bit entered;
      u_apb.wr(CHN_REG_PWR_SR_IDLE, 32'(sr_idle));
      u_apb.wr(CHN_REG_PWR_CTRL, srpd ? 32'h6 : 32'h2);
      pf_clear();
      pf_on = 1;
      t0 = cycle;
      pwf_one_read_per_channel(round);
      wait_idle(20000, "read");
      pwf_wait_entry(CHN_CMD_SRE, t0, sr_idle + slack + 2000, who, entered);
      if (srpd) wait_cycles(SWP_SRPD_IDLE + 64);
      pf_on = 0;

      for (int c = 0; c < NC; c++) begin
        automatic longint rd = pf_first(c, CHN_CMD_RD, t0);
        automatic longint sre = (rd >= 0) ? pf_first(c, CHN_CMD_SRE, rd) : -1;
        automatic longint prea = (rd >= 0) ? pf_first(c, CHN_CMD_PREA, rd) : -1;
        automatic longint pde_active = (sre >= 0) ? pf_count(c, CHN_CMD_PDE, t0, sre) : pf_count(c, CHN_CMD_PDE, t0);
        automatic longint srpd_entry = (sre >= 0) ? pf_first(c, CHN_CMD_PDE, sre + 1) : -1;
        $display("MEASURED %s round %0d %s ch%0d: PWR_SR_IDLE %0d, RD at %0d, %s, SRE %s%s", who, round,
                 srpd ? "SR_EN SRPD_EN" : "SR_EN", c, sr_idle, rd,
                 prea >= 0 && (sre < 0 || prea < sre) ? $sformatf("PREA at +%0d", prea - rd) : "no PREA",
                 sre >= 0 ? $sformatf("at +%0d (bound %0d to %0d)", sre - rd, sr_idle - 4, sr_idle + slack) : "none",
                 srpd ? (srpd_entry >= 0 ? $sformatf(", SRPD entry %0d cycles after SRE", srpd_entry - sre) : ", no SRPD entry") : "");
        if (rd < 0) begin
          report_error($sformatf("%s: round %0d: no RD on channel %0d", who, round, c));
          continue;
        end
        if (sre < 0) begin
          late++;
          report_error($sformatf("%s: round %0d: channel %0d entered no self-refresh within %0d cycles of its read with PWR_SR_IDLE %0d",
                                 who, round, c, sr_idle + slack + 2000, sr_idle));
          continue;
        end
        if (sre - rd < sr_idle - 4)
          report_error($sformatf("%s: round %0d: channel %0d SRE %0d cycles after the RD, before PWR_SR_IDLE %0d", who, round,
                                 c, sre - rd, sr_idle));
        if (sre - rd > sr_idle + slack) begin
          late++;
          report_error($sformatf("%s: round %0d: channel %0d SRE %0d cycles after the RD, past PWR_SR_IDLE %0d plus %0d",
                                 who, round, c, sre - rd, sr_idle, slack));
        end
        if (pde_active > 0)
          report_error($sformatf("%s: round %0d: channel %0d issued %0d PDE from ACTIVE with PD_EN clear", who, round, c,
                                 pde_active));
        if (srpd && (srpd_entry < 0 || srpd_entry - sre > SWP_SRPD_IDLE + 64))
          report_error($sformatf("%s: round %0d: channel %0d no SR power-down within %0d cycles of SRE with PWR_SRPD_IDLE %0d",
                                 who, round, c, SWP_SRPD_IDLE + 64, SWP_SRPD_IDLE));
      end
    end
    $display("MEASURED %s %0d of %0d channel rounds without self-refresh entry in time", who, late, 2 * SWP_ROUNDS * NC);
    u_apb.wr(CHN_REG_PWR_CTRL, 32'h0);
    ms_device_quiet(who);
  endtask

  // PHY and controller updates that fall due while the channel is in power-down. The device must
  // leave power-down (PDX after at least tCKE, then tXP) before the window opens, and stay active
  // until it closes.
  localparam int UPD_TRIALS = 3;
  localparam int UPD_CTRL_PERIOD = 700;

  function automatic void upd_check_windows(string who, string kind, int first[NC], ref int met, ref int faults);
    int txp = watch_tp_cycles(CHN_RATE_6400, CHN_TP_TXP);
    for (int c = 0; c < NC; c++)
      for (int i = first[c]; i < pwf_windows[c].size(); i++) begin
        automatic pwf_window_t w = pwf_windows[c][i];
        automatic longint prev_close = (i > 0) ? pwf_windows[c][i-1].close_at : -1;
        automatic bit parked = w.pde_before >= 0 && w.pde_before > prev_close;
        automatic bit bad = 0;
        if (parked) met++;
        if (w.state_at_open != CHN_PST_ACTIVE) bad = 1;
        if (parked && (w.pdx_before < w.pde_before || w.open_at - w.pdx_before < txp)) bad = 1;
        if (w.parked_cycles > 0) bad = 1;
        $display("MEASURED %s %s window ch%0d: open %0d to %0d, %s, state %0d as it opened, %0d cycles parked while open%s",
                 who, kind, c, w.open_at, w.close_at,
                 parked ? $sformatf("PDE at %0d, PDX %s", w.pde_before,
                                    w.pdx_before > w.pde_before ? $sformatf("%0d cycles before the window", w.open_at - w.pdx_before) : "none before the window") :
                          "no power-down since the last window",
                 w.state_at_open, w.parked_cycles, bad ? " (fault)" : "");
        if (bad) begin
          faults++;
          report_error($sformatf("%s: %s update window on channel %0d opened at %0d with the device %s: expected PDX, tCKE and tXP (%0d cycles) before it and the device active throughout",
                                 who, kind, c, w.open_at,
                                 w.state_at_open != CHN_PST_ACTIVE ? "in power-down" :
                                 (w.parked_cycles > 0 ? "parked during the window" :
                                  $sformatf("active only %0d cycles after PDX", w.open_at - w.pdx_before)), txp));
        end
      end
  endfunction

  task automatic test_update_in_pd();
    string who = "update_in_pd";
    int first[NC];
    int met_phy = 0;
    int met_ctrl = 0;
    int faults = 0;
    $display("[%0t] %s: PD_EN, PWR_PD_IDLE 8, MR4 off, PHY and controller updates due in power-down", $time, who);
    program_profiles();
    program_map();
    program_settings(1, 0, 0, 0);
    u_apb.wr(CHN_REG_PWR_PD_IDLE, 32'd8);
    start_init();
    wait_init_done();
    set_traffic_knobs(0, 100, 8);
    u_apb.wr(CHN_REG_PWR_CTRL, 32'h1);
    pwf_clear();
    pf_clear();
    pf_on = 1;
    pwf_on = 1;

    // PHY updates, each requested a few cycles into a power-down that one read leaves behind
    for (int trial = 0; trial < UPD_TRIALS; trial++) begin
      automatic longint t0 = cycle;
      automatic bit entered;
      automatic bit all_pd = 0;
      automatic int req_first[NC];
      for (int c = 0; c < NC; c++) begin
        first[c] = pwf_windows[c].size();
        req_first[c] = pwf_phy_req_at[c].size();
      end
      pwf_one_read_per_channel(trial);
      wait_idle(20000, "read");
      pwf_wait_entry(CHN_CMD_PDE, t0, 2000, who, entered);
      for (int k = 0; k < 400 && !all_pd; k++) begin
        @(posedge clk);
        all_pd = 1;
        for (int c = 0; c < NC; c++) if (pwf_state[c] != CHN_PST_PD) all_pd = 0;
      end
      wait_cycles($urandom_range(5, 40));
      up_set_phyupd(1);
      t0 = cycle;
      while (pwf_phy_req_at[0].size() == req_first[0] && cycle - t0 < 100) @(posedge clk);
      up_set_phyupd(0);
      t0 = cycle;
      while ((dfi_phyupd_req !== '0 || dfi_phyupd_ack !== '0) && cycle - t0 < 4000) @(posedge clk);
      wait_cycles(4);
      for (int c = 0; c < NC; c++) begin
        if (pwf_phy_req_at[c].size() == req_first[c] || pwf_state_at_req[c][req_first[c]] != CHN_PST_PD)
          report_error($sformatf("%s: PHY trial %0d: channel %0d was not in power-down when the PHY raised its request, so the case was not reached",
                                 who, trial, c));
        if (pwf_windows[c].size() == first[c])
          report_error($sformatf("%s: PHY trial %0d: channel %0d opened no update window within 4000 cycles", who, trial, c));
      end
      upd_check_windows(who, "PHY", first, met_phy, faults);
    end

    // Controller updates every UPD_CTRL_PERIOD cycles, each falling due in the power-down that
    // follows the last window, with no traffic
    for (int c = 0; c < NC; c++) first[c] = pwf_windows[c].size();
    u_apb.wr(CHN_REG_PHY_CTRLUPD, 32'(UPD_CTRL_PERIOD));
    begin
      automatic longint t0 = cycle;
      automatic bit done = 0;
      while (!done && cycle - t0 < (UPD_TRIALS + 2) * UPD_CTRL_PERIOD + 2000) begin
        @(posedge clk);
        done = 1;
        for (int c = 0; c < NC; c++) if (pwf_windows[c].size() < first[c] + UPD_TRIALS + 1 || pwf_open[c]) done = 0;
      end
    end
    u_apb.wr(CHN_REG_PHY_CTRLUPD, 32'h0);
    wait_cycles(4);
    for (int c = 0; c < NC; c++)
      if (pwf_windows[c].size() < first[c] + UPD_TRIALS + 1)
        report_error($sformatf("%s: channel %0d opened %0d controller update windows, %0d expected", who, c,
                               pwf_windows[c].size() - first[c], UPD_TRIALS + 1));
    upd_check_windows(who, "controller", first, met_ctrl, faults);
    pwf_on = 0;
    pf_on = 0;

    $display("MEASURED %s %0d of %0d PHY and %0d of %0d controller windows met power-down, %0d windows with the device not active",
             who, met_phy, UPD_TRIALS * NC, met_ctrl, (UPD_TRIALS + 1) * NC, faults);
    if (met_phy < UPD_TRIALS * NC)
      report_error($sformatf("%s: only %0d PHY update windows came after a power-down entry", who, met_phy));
    if (met_ctrl < UPD_TRIALS * NC)
      report_error($sformatf("%s: only %0d controller update windows came after a power-down entry", who, met_ctrl));
    u_apb.wr(CHN_REG_PWR_CTRL, 32'h0);
    ms_device_quiet(who);
  endtask

  // Oscillator runs on idle channels with power-down after 8 idle cycles and refresh and MR4 off.
  // From each OSCSTART to the MRR of MR36 the device must stay out of power-down.
  localparam int ORN_SETTINGS = 3;
  localparam int ORN_RUNS = 3;

  task automatic test_osc_run_no_pd();
    string who = "osc_run_no_pd";
    int runs = 0;
    int woken = 0;
    int faults = 0;
    $display("[%0t] %s: refresh and MR4 off, PD_EN, PWR_PD_IDLE 8, oscillator runs on idle channels", $time, who);
    program_profiles();
    program_map();
    program_settings(1, 0, 0, 0);
    u_apb.wr(CHN_REG_REF_CTRL, 32'h0);
    u_apb.wr(CHN_REG_PWR_PD_IDLE, 32'd8);
    start_init();
    wait_init_done();
    u_apb.wr(CHN_REG_PWR_CTRL, 32'h1);
    pf_clear();
    pf_on = 1;

    for (int s = 0; s < ORN_SETTINGS; s++) begin
      automatic int interval = $urandom_range(300, 700);
      automatic int runtime = $urandom_range(20, 80);
      automatic longint t0;
      automatic int have;

      // Change the settings after a run's last read, and judge the runs that start after that
      u_apb.wr(CHN_REG_PHY_OSC_RUNTIME, 32'(runtime));
      u_apb.wr(CHN_REG_PHY_OSC_INTERVAL, 32'(interval));
      $display("[%0t] %s: PHY_OSC_INTERVAL %0d, PHY_OSC_RUNTIME %0d", $time, who, interval, runtime);
      t0 = cycle;
      have = 0;
      while (have < ORN_RUNS + 1 && cycle - t0 < (ORN_RUNS + 2) * (interval + runtime + 100)) begin
        @(posedge clk);
        have = 0;
        foreach (pf_cmds[0][i])
          if (pf_cmds[0][i].cmd == CHN_CMD_MRR && pf_cmds[0][i].ma == CHN_MR_OSC_MSB && pf_cmds[0][i].cycle >= t0) have++;
      end

      // Judge the runs whose OSCSTART came after the settings were written
      for (int c = 0; c < NC; c++) begin
        foreach (pf_cmds[c][i]) begin
          automatic longint osc;
          automatic longint mr35;
          automatic longint mr36;
          automatic int pde_in_run;
          automatic longint pde_before;
          if (pf_cmds[c][i].cmd != CHN_CMD_OSCSTART || pf_cmds[c][i].cycle < t0) continue;
          osc = pf_cmds[c][i].cycle;
          mr35 = pf_first(c, CHN_CMD_MRR, osc, CHN_MR_OSC_LSB);
          mr36 = pf_first(c, CHN_CMD_MRR, osc, CHN_MR_OSC_MSB);
          if (mr36 < 0) continue;
          pde_in_run = pf_count(c, CHN_CMD_PDE, osc, mr36);
          pde_before = pf_last(c, CHN_CMD_PDE, osc);
          runs++;
          if (pde_before > pf_last(c, CHN_CMD_MRR, osc, CHN_MR_OSC_MSB)) woken++;
          $display("MEASURED %s ch%0d OSCSTART at %0d, MRR of MR35 at +%0d, of MR36 at +%0d, %0d PDE between%s", who, c,
                   osc, mr35 - osc, mr36 - osc, pde_in_run,
                   pde_before > pf_last(c, CHN_CMD_MRR, osc, CHN_MR_OSC_MSB) ? ", woken from power-down" : "");
          if (pde_in_run > 0) begin
            faults++;
            report_error($sformatf("%s: channel %0d entered power-down %0d times between the OSCSTART at %0d and the MRR of MR36 at %0d",
                                   who, c, pde_in_run, osc, mr36));
          end
        end
      end
    end
    pf_on = 0;
    u_apb.wr(CHN_REG_PHY_OSC_INTERVAL, 32'h0);
    u_apb.wr(CHN_REG_PWR_CTRL, 32'h0);
    $display("MEASURED %s %0d of %0d oscillator runs with a power-down entry inside the run, %0d runs started from power-down",
             who, faults, runs, woken);
    if (runs < ORN_SETTINGS * ORN_RUNS)
      report_error($sformatf("%s: only %0d oscillator runs judged", who, runs));
    if (woken == 0) report_error($sformatf("%s: no oscillator run started from power-down, so the case was not reached", who));
    ms_device_quiet(who);
  endtask
