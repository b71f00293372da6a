  // Bandwidth, latency, residency and switch counters against the testbench's own counts

  typedef struct {
    longint rd_bytes;
    longint wr_bytes;
    longint lat_sum;
    longint lat_count;
    longint lat_max;
  } cnt_port_t;

  // Testbench counts of a port since its baseline
  longint cnt_rd_beats0[NP];
  longint cnt_wr_beats0[NP];
  longint cnt_lat_from = 0;

  function automatic cnt_port_t cnt_expected(int p);
    cnt_port_t e;
    e.rd_bytes = 32 * (longint'(ports[p].rd_beats) - cnt_rd_beats0[p]);
    e.wr_bytes = 32 * (longint'(ports[p].wr_beats) - cnt_wr_beats0[p]);
    e.lat_sum = 0;
    e.lat_count = 0;
    e.lat_max = 0;
    foreach (ports[p].completed[i]) begin
      chn_axi_txn t = ports[p].completed[i];
      if (!t.is_write && t.t_done >= cnt_lat_from) begin
        longint lat = (t.t_done - t.t_addr) / CLK_PS;
        e.lat_sum += lat;
        e.lat_count++;
        if (lat > e.lat_max) e.lat_max = lat;
      end
    end
    return e;
  endfunction

  task automatic cnt_baseline();
    for (int p = 0; p < NP; p++) begin
      cnt_rd_beats0[p] = ports[p].rd_beats;
      cnt_wr_beats0[p] = ports[p].wr_beats;
      ports[p].completed.delete();
    end
    cnt_lat_from = $time + 1;
  endtask

  task automatic cnt_read64(bit [15:0] addr, output longint value);
    bit [31:0] lo, hi;
    u_apb.rd(addr, lo);
    u_apb.rd(addr + 16'h4, hi);
    value = {hi, lo};
  endtask

  task automatic cnt_read_port(int p, output cnt_port_t v);
    bit [31:0] x;
    cnt_read64(cnt_port_reg(p, CHN_REG_CNT_RD_BYTES_LO), v.rd_bytes);
    cnt_read64(cnt_port_reg(p, CHN_REG_CNT_WR_BYTES_LO), v.wr_bytes);
    cnt_read64(cnt_port_reg(p, CHN_REG_CNT_LAT_SUM_LO), v.lat_sum);
    u_apb.rd(cnt_port_reg(p, CHN_REG_CNT_LAT_COUNT), x);
    v.lat_count = x;
    u_apb.rd(cnt_port_reg(p, CHN_REG_CNT_LAT_MAX), x);
    v.lat_max = x;
  endtask

  // Compare one counter with the testbench's count, exactly or within a range
  function automatic void cnt_check(string what, longint got, longint lo, longint hi);
    if (got < lo || got > hi)
      report_error($sformatf("counters: %s is %0d, the testbench counted %0d%s", what, got, lo,
                             lo == hi ? "" : $sformatf(" to %0d", hi)));
  endfunction

  task automatic cnt_compare_ports(string when);
    for (int p = 0; p < NP; p++) begin
      cnt_port_t e = cnt_expected(p);
      cnt_port_t v;
      cnt_read_port(p, v);
      $display("[%0t] counters %s: port %0d RD %0d bytes (tb %0d), WR %0d bytes (tb %0d), latency sum %0d (tb %0d) count %0d (tb %0d) max %0d (tb %0d)",
               $time, when, p, v.rd_bytes, e.rd_bytes, v.wr_bytes, e.wr_bytes, v.lat_sum, e.lat_sum, v.lat_count,
               e.lat_count, v.lat_max, e.lat_max);
      cnt_check($sformatf("port %0d read bytes %s", p, when), v.rd_bytes, e.rd_bytes, e.rd_bytes);
      cnt_check($sformatf("port %0d write bytes %s", p, when), v.wr_bytes, e.wr_bytes, e.wr_bytes);
      cnt_check($sformatf("port %0d latency sum %s", p, when), v.lat_sum, e.lat_sum, e.lat_sum);
      cnt_check($sformatf("port %0d latency count %s", p, when), v.lat_count, e.lat_count, e.lat_count);
      cnt_check($sformatf("port %0d latency maximum %s", p, when), v.lat_max, e.lat_max, e.lat_max);
    end
  endtask

  // Device residency and power commands of a channel
  function automatic longint cnt_res(int c, int state);
    if (c == 0) return g_ch[0].u_phy.u_device.residency_of(state);
    return g_ch[NC-1].u_phy.u_device.residency_of(state);
  endfunction

  function automatic longint cnt_power_cmds(int c);
    int n = 0;
    int codes[6] = '{CHN_CMD_PDE, CHN_CMD_PDX, CHN_CMD_SRE, CHN_CMD_SRX, CHN_CMD_DSE, CHN_CMD_DSX};
    foreach (codes[k])
      n += (c == 0) ? g_ch[0].u_phy.u_device.command_count(codes[k]) :
                      g_ch[NC-1].u_phy.u_device.command_count(codes[k]);
    return n;
  endfunction

  task automatic cnt_traffic(int per_port, int write_pct);
    for (int p = 0; p < NP; p++) begin
      for (int i = 0; i < per_port; i++) begin
        chn_axi_txn t;
        if ($urandom_range(0, 19) == 0)
          t = make_txn($urandom_range(0, 1), p, 8'($urandom_range(0, 3)), 36'h8000_0000 + 36'($urandom_range(0, 255) * 64),
                       8'($urandom_range(0, 3)), 3'd5, BURST_INCR);
        else
          t = rand_burst($urandom_range(0, 99) < write_pct, p, region_base(p), 8192, 1, 1, 15);
        post(t);
      end
    end
  endtask

  task automatic test_counters();
    longint res_lo[NC][5];
    longint res_hi[NC][5];
    longint cmds0[NC];
    int states[5] = '{CHN_PST_ACTIVE, CHN_PST_PD, CHN_PST_SR, CHN_PST_SRPD, CHN_PST_DS};
    bit [15:0] res_off[5] = '{CHN_REG_CNT_RES_ACTIVE, CHN_REG_CNT_RES_PD, CHN_REG_CNT_RES_SR,
                              CHN_REG_CNT_RES_SRPD, CHN_REG_CNT_RES_DS};
    longint v64;
    bit [31:0] v;
    int same_rate = 0;
    int sw_before;
    $display("[%0t] counters: random traffic on every port, counters against the testbench", $time);
    chn_dv_pkg::ensure_sets();
    for (int r = 0; r < CHN_NUM_PROFILES; r++) chn_dv_pkg::tset[r][CHN_TP_TXDSM] = short_txdsm(r);
    bring_up(0, 1, 0, 0);
    u_apb.wr(CHN_REG_PWR_PD_IDLE, 32'd8);
    u_apb.wr(CHN_REG_PWR_SR_IDLE, 32'd600);
    u_apb.wr(CHN_REG_PWR_SRPD_IDLE, 32'd300);
    u_apb.wr(CHN_REG_PWR_DS_IDLE, 32'd400);
    u_apb.wr(CHN_REG_PWR_CTRL, 32'h1F);
    for (int p = 0; p < NP; p++) ports[p].keep_completed = 1;
    set_traffic_knobs(2, 70, 16);

    // Clear at rest
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    cnt_baseline();
    cnt_compare_ports("after a clear at rest");
    u_apb.rd_expect(CHN_REG_CNT_SWITCHES, 32'h0);
    u_apb.rd_expect(CHN_REG_CNT_BLACKOUT_MAX, 32'h0);

    // Counts under traffic, with reads while counting
    cnt_traffic(40, 40);
    for (int k = 0; k < 6; k++) begin
      int p = k % NP;
      longint rd_before = 32 * (longint'(ports[p].rd_beats) - cnt_rd_beats0[p]);
      longint wr_before = 32 * (longint'(ports[p].wr_beats) - cnt_wr_beats0[p]);
      longint rd_after, wr_after;
      longint got_rd, got_wr;
      wait_cycles($urandom_range(100, 400));
      rd_before = 32 * (longint'(ports[p].rd_beats) - cnt_rd_beats0[p]);
      wr_before = 32 * (longint'(ports[p].wr_beats) - cnt_wr_beats0[p]);
      cnt_read64(cnt_port_reg(p, CHN_REG_CNT_RD_BYTES_LO), got_rd);
      cnt_read64(cnt_port_reg(p, CHN_REG_CNT_WR_BYTES_LO), got_wr);
      rd_after = 32 * (longint'(ports[p].rd_beats) - cnt_rd_beats0[p]);
      wr_after = 32 * (longint'(ports[p].wr_beats) - cnt_wr_beats0[p]);
      $display("[%0t] counters: port %0d read while counting, RD %0d in [%0d, %0d], WR %0d in [%0d, %0d]", $time, p,
               got_rd, rd_before, rd_after, got_wr, wr_before, wr_after);
      cnt_check($sformatf("port %0d read bytes read under traffic", p), got_rd, rd_before, rd_after);
      cnt_check($sformatf("port %0d write bytes read under traffic", p), got_wr, wr_before, wr_after);
    end
    wait_idle(400000, "traffic of the first count");
    cnt_compare_ports("after traffic");

    // Clear under traffic: each counter then holds a count between the ends of the write
    cnt_traffic(30, 40);
    wait_cycles(600);
    begin
      longint rd_at_start[NP];
      longint wr_at_start[NP];
      longint rd_at_end[NP];
      longint wr_at_end[NP];
      for (int p = 0; p < NP; p++) begin
        rd_at_start[p] = ports[p].rd_beats;
        wr_at_start[p] = ports[p].wr_beats;
      end
      u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
      for (int p = 0; p < NP; p++) begin
        rd_at_end[p] = ports[p].rd_beats;
        wr_at_end[p] = ports[p].wr_beats;
      end
      wait_idle(400000, "traffic across the clear");
      for (int p = 0; p < NP; p++) begin
        cnt_port_t v;
        cnt_read_port(p, v);
        $display("[%0t] counters: port %0d after a clear under traffic, RD %0d bytes, WR %0d bytes", $time, p,
                 v.rd_bytes, v.wr_bytes);
        cnt_check($sformatf("port %0d read bytes after a clear under traffic", p), v.rd_bytes,
                  32 * (longint'(ports[p].rd_beats) - rd_at_end[p]), 32 * (longint'(ports[p].rd_beats) - rd_at_start[p]));
        cnt_check($sformatf("port %0d write bytes after a clear under traffic", p), v.wr_bytes,
                  32 * (longint'(ports[p].wr_beats) - wr_at_end[p]), 32 * (longint'(ports[p].wr_beats) - wr_at_start[p]));
      end
    end

    // Residency: clear at rest, then traffic, idle down to deep sleep, traffic again
    for (int c = 0; c < NC; c++) begin
      for (int s = 0; s < 5; s++) res_lo[c][s] = cnt_res(c, states[s]);
      cmds0[c] = cnt_power_cmds(c);
    end
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    for (int c = 0; c < NC; c++) for (int s = 0; s < 5; s++) res_hi[c][s] = cnt_res(c, states[s]);
    cnt_baseline();
    sw_before = switches.size();

    // Switches under traffic, one request to the active rate, then idle and more traffic
    cnt_traffic(20, 40);
    wait_cycles(300);
    request_switch(CHN_RATE_3200);
    wait_switch_idle(40000, "switch to 3200");
    cnt_traffic(20, 40);
    wait_cycles(300);
    request_switch(CHN_RATE_6400);
    wait_switch_idle(40000, "switch to 6400");
    sw_request_target = -1;
    u_apb.wr(CHN_REG_SWITCH, 32'(CHN_RATE_6400) | 32'h100);
    same_rate++;
    wait_idle(400000, "traffic around the switches");
    wait_cycles(3000);
    cnt_traffic(10, 40);
    wait_idle(400000, "traffic after the idle time");
    cnt_compare_ports("after switches and idle time");

    // Residency counters against the device model's time in each state
    for (int c = 0; c < NC; c++) begin
      bit [15:0] base = CHN_REG_CNT_CH_BASE + 16'(c) * CHN_REG_CNT_CH_STRIDE;
      longint got[5];
      longint dev_lo[5];
      longint dev_hi[5];
      longint slack = 2 * (cnt_power_cmds(c) - cmds0[c]) + 4;
      for (int s = 0; s < 5; s++) begin
        dev_lo[s] = cnt_res(c, states[s]) - res_hi[c][s];
        u_apb.rd(base + res_off[s], v);
        got[s] = v;
        dev_hi[s] = cnt_res(c, states[s]) - res_lo[c][s];
      end
      $display("[%0t] counters: channel %0d residency ACTIVE %0d PD %0d SR %0d SRPD %0d DS %0d; device ACTIVE %0d PD %0d SR %0d SRPD %0d DS %0d (slack %0d)",
               $time, c, got[0], got[1], got[2], got[3], got[4], dev_hi[0], dev_hi[1], dev_hi[2], dev_hi[3], dev_hi[4], slack);
      for (int s = 0; s < 5; s++) begin
        cnt_check($sformatf("channel %0d residency of state %0d", c, states[s]), got[s], dev_lo[s] - slack, dev_hi[s] + slack);
        if (s > 0 && dev_hi[s] == 0) report_error($sformatf("counters: channel %0d never in state %0d, so its counter was not tested", c, states[s]));
      end
    end

    // Switch count and longest blackout
    u_apb.rd(CHN_REG_CNT_SWITCHES, v);
    $display("[%0t] counters: CNT_SWITCHES %0d, the DFI showed %0d switches and %0d requests went to the active rate",
             $time, v, switches.size() - sw_before, same_rate);
    cnt_check("CNT_SWITCHES", v, switches.size() - sw_before + same_rate, switches.size() - sw_before + same_rate);
    u_apb.rd(CHN_REG_CNT_BLACKOUT_MAX, v);
    $display("[%0t] counters: CNT_BLACKOUT_MAX %0d, the watch measured at most %0d since the clear", $time, v,
             sw_cnt_max);
    cnt_check("CNT_BLACKOUT_MAX", v, sw_cnt_max, sw_cnt_max);

    // A clear at rest clears every counter
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    cnt_baseline();
    cnt_compare_ports("after the last clear");
    u_apb.rd_expect(CHN_REG_CNT_SWITCHES, 32'h0);
    u_apb.rd_expect(CHN_REG_CNT_BLACKOUT_MAX, 32'h0);
    for (int p = 0; p < NP; p++) ports[p].keep_completed = 0;
  endtask
