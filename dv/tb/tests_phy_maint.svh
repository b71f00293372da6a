  // Oscillator reads, retraining and update windows under traffic

  localparam int PM_OSC_INTERVAL = 2000;
  localparam int PM_OSC_THRESH = 16;
  localparam int PM_OSC_RUNTIME = 256;
  localparam int PM_CTRLUPD = 3000;
  localparam int PM_PHYUPD = 4000;
  localparam int PM_TRAFFIC_CYCLES = 36000;
  localparam int PM_OSC_SLACK = 200;
  localparam int PM_RETRAIN_BOUND = 100;
  localparam int PM_CTRLUPD_SLACK = 256;
  // The request waits for an idle bus after the periodic stop, so two requests may come this
  // much closer than PHY_CTRLUPD
  localparam int PM_IDLE_WAIT = 64;

  bit pm_on = 0;
  longint pm_oscstart[NC];
  longint pm_oscstart_prev[NC];
  int pm_oscstarts[NC];
  bit pm_read_lsb[NC];
  bit pm_read_msb[NC];
  int pm_counts[NC];
  bit pm_base_valid[NC];
  int pm_base[NC];
  bit pm_expect[NC];
  longint pm_expect_since[NC];
  int pm_expect_drift[NC];
  bit pm_retrain_done[NC];
  int pm_retrains[NC];
  longint pm_ctrlupd_prev[NC];
  int pm_ctrlupds[NC];
  int pm_phyupds[NC];
  logic [NC-1:0] pm_retrain_q = '0;
  logic [NC-1:0] pm_retrain_ack_q = '0;
  logic [NC-1:0] pm_ctrlupd_q = '0;
  logic [NC-1:0] pm_phyupd_ack_q = '0;

  // Each kind of finding is printed twice per channel, then counted
  localparam int PM_KINDS = 6;
  localparam int PM_PRINTS = 2;
  int pm_flags[NC][PM_KINDS];
  string pm_kind_name[PM_KINDS] = '{"OSCSTART spacing", "oscillator MRR delay", "controller update spacing",
                                     "retraining without drift", "missing retraining", "oscillator read order"};

  function automatic void pm_flag(int c, int kind, string text);
    pm_flags[c][kind]++;
    if (pm_flags[c][kind] <= PM_PRINTS) report_error(text);
  endfunction

  function automatic int dev_osc_count(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.osc_count;
    return g_ch[NC-1].u_phy.u_device.osc_count;
  endfunction

  function automatic void pm_reset();
    for (int c = 0; c < NC; c++) begin
      pm_oscstart[c] = -1;
      pm_oscstart_prev[c] = -1;
      pm_oscstarts[c] = 0;
      pm_read_lsb[c] = 0;
      pm_read_msb[c] = 0;
      pm_counts[c] = 0;
      pm_base_valid[c] = 0;
      pm_expect[c] = 0;
      pm_retrain_done[c] = 0;
      pm_retrains[c] = 0;
      pm_ctrlupd_prev[c] = -1;
      pm_ctrlupds[c] = 0;
      pm_phyupds[c] = 0;
      for (int k = 0; k < PM_KINDS; k++) pm_flags[c][k] = 0;
    end
  endfunction

  // Read count against the baseline, as the specification defines drift
  function automatic void pm_count_read(int c);
    int count = dev_osc_count(c);
    int drift;
    pm_counts[c]++;
    if (!pm_base_valid[c]) begin
      pm_base[c] = count;
      pm_base_valid[c] = 1;
      $display("[%0t] phy_maintenance: ch%0d oscillator baseline %0d", $time, c, count);
      return;
    end
    drift = count - pm_base[c];
    if (drift < 0) drift = -drift;
    if (drift > PM_OSC_THRESH && !pm_expect[c]) begin
      pm_expect[c] = 1;
      pm_expect_since[c] = cycle;
      pm_expect_drift[c] = count - pm_base[c];
    end
  endfunction

  always @(posedge clk) begin
    if (pm_on) begin
      for (int c = 0; c < NC; c++) begin
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          automatic logic [7:0] ma = dfi_ma[(c*2+ph)*8+:8];
          if (cmd == CHN_CMD_OSCSTART) begin
            if (pm_oscstart[c] >= 0 && (!pm_read_lsb[c] || !pm_read_msb[c]))
              pm_flag(c, 5, $sformatf("phy_maintenance: ch%0d OSCSTART before the count of the previous run was read", c));
            if (pm_oscstart[c] >= 0 && (cycle - pm_oscstart[c] < PM_OSC_INTERVAL - 2 ||
                                        cycle - pm_oscstart[c] > PM_OSC_INTERVAL + PM_OSC_SLACK))
              pm_flag(c, 0, $sformatf("phy_maintenance: ch%0d OSCSTART %0d cycles after the previous one, PHY_OSC_INTERVAL %0d",
                                     c, cycle - pm_oscstart[c], PM_OSC_INTERVAL));
            pm_oscstart[c] = cycle;
            pm_oscstarts[c]++;
            pm_read_lsb[c] = 0;
            pm_read_msb[c] = 0;
          end
          if (cmd == CHN_CMD_MRR && (ma == CHN_MR_OSC_LSB || ma == CHN_MR_OSC_MSB)) begin
            if (pm_oscstart[c] < 0) pm_flag(c, 5, $sformatf("phy_maintenance: ch%0d MRR of MR%0d without OSCSTART", c, ma));
            else if (cycle - pm_oscstart[c] > PM_OSC_RUNTIME + PM_OSC_SLACK)
              pm_flag(c, 1, $sformatf("phy_maintenance: ch%0d MRR of MR%0d %0d cycles after OSCSTART, PHY_OSC_RUNTIME %0d",
                                     c, ma, cycle - pm_oscstart[c], PM_OSC_RUNTIME));
            if (ma == CHN_MR_OSC_LSB) pm_read_lsb[c] = 1;
            else pm_read_msb[c] = 1;
            if (pm_read_lsb[c] && pm_read_msb[c] && pm_oscstart[c] >= 0) begin
              if (pm_retrain_done[c]) begin
                pm_base_valid[c] = 0;
                pm_retrain_done[c] = 0;
              end
              pm_count_read(c);
            end
          end
        end

        // Retraining only after a count past the threshold, and soon after it
        if (dfi_retrain_req[c] === 1'b1 && !pm_retrain_q[c]) begin
          pm_retrains[c]++;
          if (!pm_expect[c])
            pm_flag(c, 3, $sformatf("phy_maintenance: ch%0d retraining request with every count within %0d of the baseline %0d",
                                   c, PM_OSC_THRESH, pm_base[c]));
          else
            $display("[%0t] phy_maintenance: ch%0d retraining %0d cycles after a drift of %0d", $time, c,
                     cycle - pm_expect_since[c], pm_expect_drift[c]);
          pm_expect[c] = 0;
        end
        if (pm_expect[c] && cycle - pm_expect_since[c] == PM_RETRAIN_BOUND)
          pm_flag(c, 4, $sformatf("phy_maintenance: ch%0d no retraining request %0d cycles after a count %0d from the baseline",
                                 c, PM_RETRAIN_BOUND, pm_expect_drift[c]));
        if (dfi_retrain_ack[c] === 1'b1 && !pm_retrain_ack_q[c]) pm_retrain_done[c] = 1;

        // Controller updates every PHY_CTRLUPD cycles, each raised once the bus is idle
        if (dfi_ctrlupd_req[c] === 1'b1 && !pm_ctrlupd_q[c]) begin
          if (pm_ctrlupd_prev[c] >= 0 && (cycle - pm_ctrlupd_prev[c] < PM_CTRLUPD - PM_IDLE_WAIT ||
                                          cycle - pm_ctrlupd_prev[c] > PM_CTRLUPD + PM_CTRLUPD_SLACK))
            pm_flag(c, 2, $sformatf("phy_maintenance: ch%0d controller update %0d cycles after the previous one, PHY_CTRLUPD %0d",
                                   c, cycle - pm_ctrlupd_prev[c], PM_CTRLUPD));
          pm_ctrlupd_prev[c] = cycle;
          pm_ctrlupds[c]++;
        end
        if (dfi_phyupd_ack[c] === 1'b1 && !pm_phyupd_ack_q[c]) pm_phyupds[c]++;
      end
    end
    pm_retrain_q <= dfi_retrain_req;
    pm_retrain_ack_q <= dfi_retrain_ack;
    pm_ctrlupd_q <= dfi_ctrlupd_req;
    pm_phyupd_ack_q <= dfi_phyupd_ack;
  end

  // Drift up on channel 0 and down on the last channel, then reverse channel 0
  function automatic void dev_set_osc(int c, int base, int slope);
    if (c == 0) g_ch[0].u_phy.u_device.set_osc(base, slope, 2, PM_OSC_RUNTIME);
    else g_ch[NC-1].u_phy.u_device.set_osc(base, slope, 2, PM_OSC_RUNTIME);
  endfunction

  function automatic void dev_set_osc_slope(int c, int slope);
    if (c == 0) g_ch[0].u_phy.u_device.set_osc_slope(slope);
    else g_ch[NC-1].u_phy.u_device.set_osc_slope(slope);
  endfunction

  task automatic test_phy_maintenance();
    int rate = CHN_RATE_6400;
    bit [31:0] int_status;
    int total_retrains = 0;
    void'($value$plusargs("RATE=%d", rate));
    $display("[%0t] phy_maintenance: oscillator drift, retraining, PHY and controller updates at rate code %0d",
             $time, rate);
    pm_reset();
    program_profiles();
    program_map();
    program_settings(1, 1, 0, 0);
    u_apb.wr(CHN_REG_INIT_CFG, 32'(rate | ((rate == CHN_RATE_3200 ? 0 : 1) << 4)));
    u_apb.wr(CHN_REG_PHY_OSC_INTERVAL, 32'(PM_OSC_INTERVAL));
    u_apb.wr(CHN_REG_PHY_OSC_THRESH, 32'(PM_OSC_THRESH));
    u_apb.wr(CHN_REG_PHY_OSC_RUNTIME, 32'(PM_OSC_RUNTIME));
    u_apb.wr(CHN_REG_PHY_CTRLUPD, 32'(PM_CTRLUPD));
    dev_set_osc(0, 16'h0800, 25);
    if (NC > 1) dev_set_osc(NC - 1, 16'h0A00, -30);
    pm_on = 1;
    start_init();
    wait_init_done();
    u_apb.rd_expect(CHN_REG_STATUS, 32'(rate << CHN_ST_RATE), 32'(3 << CHN_ST_RATE));
    u_apb.wr(CHN_REG_INT_STATUS, 32'h1F);
    g_ch[0].u_phy.set_phyupd(PM_PHYUPD);
    g_ch[NC-1].u_phy.set_phyupd(PM_PHYUPD);
    set_traffic_knobs(2, 90, 16);
    for (int p = 0; p < NP; p++) fill_region(p, region_base(p), 8192);
    wait_idle(400000, "fill");
    begin
      longint stop = cycle + PM_TRAFFIC_CYCLES;
      bit reversed = 0;
      while (cycle < stop) begin
        random_traffic(10, 40, 1, 1, 8192, 0, 15);
        while (cycle < stop && !all_idle(NP)) @(posedge clk);
        if (!reversed && cycle > stop - PM_TRAFFIC_CYCLES / 2) begin
          dev_set_osc_slope(0, -25);
          reversed = 1;
        end
      end
    end
    wait_idle(400000, "traffic under maintenance");
    pm_on = 0;
    g_ch[0].u_phy.set_phyupd(0);
    g_ch[NC-1].u_phy.set_phyupd(0);

    for (int c = 0; c < NC; c++) begin
      $display("phy_maintenance: ch%0d %0d OSCSTART, %0d counts read, %0d retraining requests, %0d controller updates, %0d PHY updates",
               c, pm_oscstarts[c], pm_counts[c], pm_retrains[c], pm_ctrlupds[c], pm_phyupds[c]);
      total_retrains += pm_retrains[c];
      for (int k = 0; k < PM_KINDS; k++)
        if (pm_flags[c][k] > PM_PRINTS)
          report_error($sformatf("phy_maintenance: ch%0d %0d findings of %s in all", c, pm_flags[c][k], pm_kind_name[k]));
      if (pm_oscstarts[c] < PM_TRAFFIC_CYCLES / PM_OSC_INTERVAL - 1)
        report_error($sformatf("phy_maintenance: ch%0d only %0d OSCSTART in about %0d cycles", c, pm_oscstarts[c],
                               PM_TRAFFIC_CYCLES));
      if (pm_retrains[c] == 0) report_error($sformatf("phy_maintenance: ch%0d drift never led to retraining", c));
      if (pm_ctrlupds[c] < PM_TRAFFIC_CYCLES / (PM_CTRLUPD + PM_CTRLUPD_SLACK) - 1)
        report_error($sformatf("phy_maintenance: ch%0d only %0d controller updates", c, pm_ctrlupds[c]));
      if (pm_phyupds[c] == 0) report_error($sformatf("phy_maintenance: ch%0d no PHY update window", c));
    end
    u_apb.rd(CHN_REG_INT_STATUS, int_status);
    if (int_status[CHN_INT_DRIFT] !== (total_retrains > 0))
      report_error($sformatf("phy_maintenance: INT_STATUS.DRIFT %0d after %0d retraining requests",
                             int_status[CHN_INT_DRIFT], total_retrains));
  endtask
