  // Refresh guarantee under hot rows

  // Device model of a channel, by channel number
  function automatic int dev_debt_max(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.guard_debt_max;
    return g_ch[NC-1].u_phy.u_device.guard_debt_max;
  endfunction

  function automatic int dev_credit_max(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.guard_credit_max;
    return g_ch[NC-1].u_phy.u_device.guard_credit_max;
  endfunction

  function automatic int dev_overruns(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.guard_overruns;
    return g_ch[NC-1].u_phy.u_device.guard_overruns;
  endfunction

  function automatic int dev_owed(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.guard_owed;
    return g_ch[NC-1].u_phy.u_device.guard_owed;
  endfunction

  function automatic int dev_refab_per_bank(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.guard_refab_per_bank;
    return g_ch[NC-1].u_phy.u_device.guard_refab_per_bank;
  endfunction

  function automatic void dev_credit_check(bit enable);
    g_ch[0].u_phy.u_device.set_credit_check(enable);
    g_ch[NC-1].u_phy.u_device.set_credit_check(enable);
  endfunction

  // Hold the device to reading a new MR4 code back within one MR4 interval and 256 cycles
  function automatic void dev_readback_check(bit enable);
    g_ch[0].u_phy.u_device.set_readback_check(enable);
    g_ch[NC-1].u_phy.u_device.set_readback_check(enable);
  endfunction

  // Refresh settings as written on the APB, so that the device model holds every test to them
  bit [31:0] snoop_ref_ctrl = 32'h0;
  bit [31:0] snoop_ref_interval = 32'd1560;
  bit [31:0] snoop_ref_limits = 32'h0808;
  bit [31:0] snoop_mr4_interval = 32'd400000;

  // The register file takes a write two to four cycles after the pclk edge that samples PENABLE
  // high, and the device model restarts its interval four counts after that edge. A pclk edge
  // falls just after a clk edge, so the count read at the end of the transfer already holds the
  // cycle in progress, which the device model's next clk edge counts as well. The cycles elapsed
  // since the restart leave that cycle out.
  localparam int SNOOP_TAKE_CYCLES = 4;
  longint snoop_access_cycle = -1;

  function automatic void dev_update_ref_guard(int elapsed = 0);
    bit enable = snoop_ref_ctrl[0];
    bit per_bank = snoop_ref_ctrl[1];
    bit mr4_en = snoop_ref_ctrl[2];
    int interval = int'(snoop_ref_interval[15:0]);
    int limit = int'(snoop_ref_limits[3:0]);
    int credit = int'(snoop_ref_limits[11:8]);
    int mr4_interval = int'(snoop_mr4_interval[23:0]);
    g_ch[0].u_phy.u_device.update_ref_guard(enable, interval, per_bank, limit, credit, mr4_en, mr4_interval,
                                            elapsed);
    g_ch[NC-1].u_phy.u_device.update_ref_guard(enable, interval, per_bank, limit, credit, mr4_en,
                                               mr4_interval, elapsed);
  endfunction

  always @(posedge pclk) begin
    if (!rst_n) begin
      snoop_ref_ctrl = 32'h0;
      snoop_ref_interval = 32'd1560;
      snoop_ref_limits = 32'h0808;
      snoop_mr4_interval = 32'd400000;
      snoop_access_cycle = -1;
      dev_update_ref_guard();
    end else if (psel && penable) begin
      if (snoop_access_cycle < 0) snoop_access_cycle = cycle;
      if (pready && pwrite && !pslverr) begin
        case (paddr)
          CHN_REG_REF_CTRL: snoop_ref_ctrl = pwdata;
          CHN_REG_REF_INTERVAL: snoop_ref_interval = pwdata;
          CHN_REG_REF_LIMITS: snoop_ref_limits = pwdata;
          CHN_REG_MR4_INTERVAL: snoop_mr4_interval = pwdata;
          default: ;
        endcase
        if (paddr inside {CHN_REG_REF_CTRL, CHN_REG_REF_INTERVAL, CHN_REG_REF_LIMITS, CHN_REG_MR4_INTERVAL})
          dev_update_ref_guard(int'(cycle - snoop_access_cycle) - SNOOP_TAKE_CYCLES - 1);
      end
      if (pready) snoop_access_cycle = -1;
    end
  end

  // REFAB commands of the sequencer, which alone may pull refresh in past CREDIT, and its REFAB
  // and REFPB commands once the channel's active copy is empty, which may go on to the
  // self-refresh threshold, from the sequencer checker's view of its command ports. A netlist has no such
  // names, so there the device model lets every REFAB with PER_BANK set pass CREDIT.
`ifndef CHN_GATE_LEVEL
  initial begin
    g_ch[0].u_phy.u_device.set_sequencer_known(1'b1);
    g_ch[NC-1].u_phy.u_device.set_sequencer_known(1'b1);
  end

  always @(posedge clk)
    for (int c = 0; c < NC; c++)
      if (u_dut.u_switch.u_switch_chk.seq_cmd_valid[c] === 1'b1) begin
        automatic logic [CHN_CMD_W-1:0] cmd = u_dut.u_switch.u_switch_chk.seq_cmd_cd[c*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W];
        automatic int bank = int'(u_dut.u_switch.u_switch_chk.seq_cmd_cd[c*CHN_CD_W+CHN_CD_BANK+:CHN_BANK_W]);
        automatic bit drained = u_dut.u_switch.u_switch_chk.ch_active_empty[c] === 1'b1;
        if (cmd == CHN_CMD_REFAB) begin
          if (c == 0) g_ch[0].u_phy.u_device.sequencer_refab(drained);
          else g_ch[NC-1].u_phy.u_device.sequencer_refab(drained);
        end
        if (cmd == CHN_CMD_REFPB && drained) begin
          if (c == 0) g_ch[0].u_phy.u_device.sequencer_refpb(bank);
          else g_ch[NC-1].u_phy.u_device.sequencer_refpb(bank);
        end
      end
`endif

  // Request a switch and poll until it is done, without the ready watch of do_switch
  task automatic switch_and_wait(int target, string who);
    bit [31:0] status;
    int polls = 0;
    int switches_before = switches.size();
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    sw_targets.push_back(target);
    u_apb.wr(CHN_REG_SWITCH, 32'(target) | 32'h100);
    forever begin
      u_apb.rd(CHN_REG_STATUS, status);
      if (!status[CHN_ST_SWITCH_BUSY] && status[CHN_ST_RATE+:2] == 2'(target)) break;
      polls++;
      if (polls > 3000) begin
        report_error($sformatf("%s: switch to rate %0d not done (STATUS 0x%08h)", who, target, status));
        finish_test();
      end
    end
    $display("[%0t] %s: now at rate code %0d", $time, who, target);
    check_blackout_counter(who, switches_before);
  endtask

  // One 128 KB block holds one row of every bank of both channels under the reset map
  localparam bit [35:0] RG_ROW_BASE = 36'h0100_0000;
  localparam int RG_PHASE_CYCLES = 6000;

  // Four hot lines: two bank groups, two columns of one bank and another row of that bank
  localparam int RG_HOT_LINE = 100;
  int rg_hot[4] = '{RG_HOT_LINE, RG_HOT_LINE + 1, RG_HOT_LINE + 32, RG_HOT_LINE + 2048};

  // Keep eight bursts queued on every port, on the hot rows or on the four hot lines
  task automatic rg_hammer(int cycles, int write_pct, bit hot_lines = 0);
    longint stop = cycle + cycles;
    while (cycle < stop) begin
      for (int p = 0; p < NP; p++)
        while (ports[p].ar_q.size() + ports[p].aw_q.size() < 8) begin
          bit is_write = ($urandom_range(0, 99) < write_pct);
          bit [35:0] a = RG_ROW_BASE + (36'(hot_lines ? rg_hot[$urandom_range(0, 3)] : $urandom_range(0, 2047)) << 6);
          post(make_txn(is_write, p, 8'($urandom_range(0, 3)), a, 8'($urandom_range(0, 1)), 3'd5,
                        BURST_INCR));
        end
      @(posedge clk);
    end
  endtask

  task automatic test_refresh_guarantee();
    bit per_bank = 1;
    int per_bank_arg;
    int rates[4] = '{CHN_RATE_6400, CHN_RATE_3200, CHN_RATE_1600, CHN_RATE_6400};
    int refs_before[NC];
    if ($value$plusargs("PER_BANK=%d", per_bank_arg)) per_bank = (per_bank_arg != 0);
    $display("[%0t] refresh_guarantee: hot rows on every port, RFM on, %s refresh", $time,
             per_bank ? "per-bank" : "all-bank");
    bring_up(per_bank, 1, 1, 0);

    // A low RFM threshold, so that RFM competes with refresh on the hot banks
    u_apb.wr(CHN_REG_RFM_RAA, 32'h0804_1004);
    set_traffic_knobs(0, 100, 32);
    foreach (rates[i]) begin
      if (i > 0) switch_and_wait(rates[i], "refresh_guarantee");
      for (int c = 0; c < NC; c++) refs_before[c] = ref_count[c];
      rg_hammer(RG_PHASE_CYCLES, 70);
      rg_hammer(RG_PHASE_CYCLES, 20);
      rg_hammer(RG_PHASE_CYCLES, 50, 1);
      wait_idle(400000, "hot-row traffic");
      for (int c = 0; c < NC; c++)
        $display("[%0t] refresh_guarantee: rate code %0d ch%0d %0d refresh commands, device debt max %0d, %0d overruns so far",
                 $time, rates[i], c, ref_count[c] - refs_before[c], dev_debt_max(c), dev_overruns(c));
    end

    // The device model must have counted intervals and refreshes
    for (int c = 0; c < NC; c++) begin
      $display("MEASURED refresh_debt_max ch%0d %0d limit %0d", c, dev_debt_max(c), chn_dv_pkg::REF_DEBT_LIMIT);
      $display("MEASURED refresh_credit_max ch%0d %0d credit %0d", c, dev_credit_max(c), chn_dv_pkg::REF_CREDIT);
      if (per_bank)
        $display("refresh_guarantee: ch%0d %0d REFAB with per-bank refresh, each counted as a whole round of REFPB", c,
                 dev_refab_per_bank(c));
      if (dev_owed(c) == 0 || ref_count[c] == 0)
        report_error($sformatf("refresh_guarantee: channel %0d device counted %0d intervals and %0d refreshes", c,
                               dev_owed(c), ref_count[c]));
      if (rfm_count[c] == 0) report_error($sformatf("refresh_guarantee: no RFM command on channel %0d", c));
    end
  endtask
