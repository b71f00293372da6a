  // AXI input rules at reset, quiescence and full rate

  localparam int SRT_ACCEPT_BOUND = 8;
  localparam int SRT_PRESENT_CYCLES = 300;
  localparam int SRT_ROOM_MARGIN = 3;
  localparam int SRT_ROB_LINES = 128;

  // Handshakes and ready levels seen since the watch was armed
  bit srt_watch = 0;
  longint srt_first_aw[NP];
  longint srt_first_ar[NP];
  longint srt_first_w[NP];
  int srt_reset_cycles = 0;
  int srt_ready_in_reset = 0;

  task automatic srt_arm();
    for (int p = 0; p < NP; p++) begin
      srt_first_aw[p] = -1;
      srt_first_ar[p] = -1;
      srt_first_w[p] = -1;
    end
    srt_reset_cycles = 0;
    srt_ready_in_reset = 0;
    srt_watch = 1;
  endtask

  always @(posedge clk) begin
    if (srt_watch) begin
      if (rst_n !== 1'b1) srt_reset_cycles++;
      for (int p = 0; p < NP; p++) begin
        if (rst_n !== 1'b1) begin
          if (s_axi_awready[p] !== 1'b0 || s_axi_arready[p] !== 1'b0 || s_axi_wready[p] !== 1'b0) begin
            srt_ready_in_reset++;
            report_error($sformatf("port %0d: ready not low while rst_n is asserted (awready %b arready %b wready %b, valid %b %b %b)",
                                   p, s_axi_awready[p], s_axi_arready[p], s_axi_wready[p], s_axi_awvalid[p],
                                   s_axi_arvalid[p], s_axi_wvalid[p]));
          end
        end else begin
          if (s_axi_awvalid[p] && s_axi_awready[p] === 1'b1 && srt_first_aw[p] < 0) srt_first_aw[p] = $time;
          if (s_axi_arvalid[p] && s_axi_arready[p] === 1'b1 && srt_first_ar[p] < 0) srt_first_ar[p] = $time;
          if (s_axi_wvalid[p] && s_axi_wready[p] === 1'b1 && srt_first_w[p] < 0) srt_first_w[p] = $time;
        end
      end
    end
  end

  function automatic void srt_present_in_reset(bit on);
    for (int p = 0; p < NP; p++) ports[p].present_in_reset = on;
  endfunction

  // One write and one read per port, on both channels where there are two
  task automatic srt_post_probes(bit [35:0] offset, output chn_axi_txn writes[$],
                                output chn_axi_txn reads[$]);
    writes.delete();
    reads.delete();
    for (int p = 0; p < NP; p++) begin
      chn_axi_txn w = make_txn(1, p, 8'hA, region_base(p) + offset, 8'd1, 3'd5, BURST_INCR);
      chn_axi_txn r = make_txn(0, p, 8'hB, region_base(p) + offset + 36'h100, 8'd1, 3'd5, BURST_INCR);
      post(w);
      post(r);
      writes.push_back(w);
      reads.push_back(r);
    end
  endtask

  // Cycles from the INIT_DONE interrupt to a handshake, for the reports
  function automatic string srt_rel(longint t);
    if (t < 0) return "none";
    return $sformatf("%0d", (t - t_irq_rise) / CLK_PS);
  endfunction

  // Nothing is accepted before INIT_DONE, and everything presented is accepted right after it
  function automatic void srt_check_accept(string phase);
    if (t_irq_rise < 0) begin
      report_error($sformatf("%s: no INIT_DONE interrupt seen", phase));
      return;
    end
    for (int p = 0; p < NP; p++) begin
      longint first[3] = '{srt_first_aw[p], srt_first_w[p], srt_first_ar[p]};
      string names[3] = '{"AW", "W", "AR"};
      $display("[%0t] %s: port %0d first handshakes relative to the INIT_DONE interrupt: AW %s, W %s, AR %s cycles",
               $time, phase, p, srt_rel(first[0]), srt_rel(first[1]), srt_rel(first[2]));
      for (int k = 0; k < 3; k++) begin
        if (first[k] < 0) begin
          report_error($sformatf("%s: port %0d %s presented since the reset but never accepted", phase, p, names[k]));
          continue;
        end
        if (first[k] < t_irq_rise - 2 * CLK_PS)
          report_error($sformatf("%s: port %0d %s accepted at %0t, %0d cycles before the INIT_DONE interrupt at %0t",
                                 phase, p, names[k], first[k], (t_irq_rise - first[k]) / CLK_PS, t_irq_rise));
        for (int c = 0; c < NC; c++)
          if (first[k] <= t_init_zq[c])
            report_error($sformatf("%s: port %0d %s accepted at %0t, not after the ZQLATCH of initialization on channel %0d at %0t",
                                   phase, p, names[k], first[k], c, t_init_zq[c]));
        if (first[k] > t_irq_rise + SRT_ACCEPT_BOUND * CLK_PS)
          report_error($sformatf("%s: port %0d %s presented since the reset accepted only %0d cycles after the INIT_DONE interrupt, bound %0d",
                                 phase, p, names[k], (first[k] - t_irq_rise) / CLK_PS, SRT_ACCEPT_BOUND));
      end
    end
    if (srt_reset_cycles == 0) report_error($sformatf("%s: the watch saw no reset cycle", phase));
    $display("[%0t] %s: %0d reset cycles watched with every port presenting, %0d with a ready high", $time, phase,
             srt_reset_cycles, srt_ready_in_reset);
  endfunction

  // Wait until every posted burst is on the bus, so that a probe posted next is presented at once
  task automatic srt_wait_presented(int limit);
    int waited = 0;
    forever begin
      bit pending = 0;
      for (int p = 0; p < NP; p++)
        if (ports[p].aw_q.size() + ports[p].w_q.size() + ports[p].ar_q.size() > 0) pending = 1;
      if (!pending) break;
      if (waited >= limit) begin
        report_error($sformatf("bursts still queued in the masters after %0d cycles", limit));
        break;
      end
      @(posedge clk);
      waited++;
    end
  endtask

  // Read back what the probes wrote, from the port that wrote it
  task automatic srt_read_back(chn_axi_txn writes[$], string what);
    foreach (writes[i]) post(make_txn(0, writes[i].port, 8'hC, writes[i].addr, 8'd1, 3'd5, BURST_INCR));
    wait_idle(20000, what);
  endtask

  task automatic test_slice_reset_ready();
    chn_axi_txn writes[$];
    chn_axi_txn reads[$];
    bit [31:0] v;
    bit err;
    longint t_release;
    $display("[%0t] slice_reset_ready: AW, W and AR presented through each reset and until INIT_DONE", $time);
    set_traffic_knobs(0, 100, 64);

    // Both domains in reset, every port presenting from the first reset cycle
    @(posedge clk);
    #(CLK_PS / 4);
    rst_n = 1'b0;
    presetn = 1'b0;
    srt_arm();
    srt_present_in_reset(1);
    srt_post_probes(36'h0, writes, reads);
    wait_cycles(20);
    @(posedge pclk);
    #(PCLK_PS / 4);
    presetn = 1'b1;
    release_clk_reset();
    $display("[%0t] slice_reset_ready: both resets released, probes stay presented for %0d cycles before programming",
             $time, SRT_PRESENT_CYCLES);
    wait_cycles(SRT_PRESENT_CYCLES);
    foreach (writes[i])
      if (writes[i].t_addr >= 0 || reads[i].t_addr >= 0)
        report_error($sformatf("slice_reset_ready: port %0d accepted a probe before INIT_START", i));
    bring_up();
    wait_idle(20000, "probes after the first reset");
    srt_check_accept("power-on reset");
    srt_present_in_reset(0);
    srt_read_back(writes, "read-back after the first reset");

    // Reset clk alone in mid-traffic, and present once the masters have dropped what was open
    $display("[%0t] slice_reset_ready: clk reset alone in mid-traffic", $time);
    set_traffic_knobs(1, 90, 16);
    random_traffic(30, 50, 0, 0, 16384, 0, 15);
    wait_cycles(800);
    set_traffic_knobs(0, 100, 64);
    @(posedge clk);
    #(CLK_PS / 4);
    rst_n = 1'b0;
    mem.invalidate_all();
    srt_arm();
    wait_cycles(3);
    srt_present_in_reset(1);
    srt_post_probes(36'h4000, writes, reads);
    wait_cycles(20);
    u_apb.read(CHN_REG_ID, v, err);
    if (!err) report_error("slice_reset_ready: APB read during the clk reset got no PSLVERR");
    release_clk_reset();
    wait_cycles(SRT_PRESENT_CYCLES);
    foreach (writes[i])
      if (writes[i].t_addr >= 0 || reads[i].t_addr >= 0)
        report_error($sformatf("slice_reset_ready: port %0d accepted a probe after the clk reset before INIT_START", i));
    bring_up();
    wait_idle(20000, "probes after the clk reset");
    srt_check_accept("clk reset in mid-traffic");
    srt_read_back(writes, "read-back after the clk reset");
    srt_watch = 0;
    srt_present_in_reset(0);

    // pclk reset alone in mid-traffic, probes presented in the first clk cycle after its release
    $display("[%0t] slice_reset_ready: pclk reset alone in mid-traffic", $time);
    set_traffic_knobs(1, 90, 16);
    random_traffic(30, 50, 0, 0, 16384, 0, 15);
    wait_cycles(300);
    srt_wait_presented(20000);
    @(posedge pclk);
    #(PCLK_PS / 3);
    presetn = 1'b0;
    repeat (4) @(posedge pclk);
    #(PCLK_PS / 4);
    presetn = 1'b1;
    t_release = $time;
    srt_post_probes(36'h8000, writes, reads);
    u_apb.read(CHN_REG_ID, v, err);
    if (err || v !== CHN_ID_VALUE)
      report_error($sformatf("slice_reset_ready: first APB read after the pclk reset gave 0x%08h, PSLVERR %0d", v, err));
    u_apb.rd_expect(CHN_REG_STATUS, 32'h1, 32'h1);
    wait_idle(400000, "traffic across the pclk reset");
    foreach (writes[i])
      $display("[%0t] slice_reset_ready: port %0d probes accepted %0d (AW) and %0d (AR) cycles after the pclk reset release",
               $time, i, (writes[i].t_addr - t_release) / CLK_PS, (reads[i].t_addr - t_release) / CLK_PS);
    srt_read_back(writes, "read-back after the pclk reset");
  endtask

  // Address map writes and quiescence

  localparam int SQM_QUIET_BOUND = 5000;
  localparam int SQM_TRIALS = 26;

  longint sqm_edge = -1;
  bit sqm_edge_armed = 0;

  // pclk edge that samples PENABLE high for the MAP_CAPACITY write of a race trial
  always @(posedge pclk) begin
    if (sqm_edge_armed && sqm_edge < 0 && psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 &&
        paddr == CHN_REG_MAP_CAPACITY)
      sqm_edge = $time;
  end

  // First RD of one line on the DFI after the watch is armed
  bit sqm_rd_watch = 0;
  int sqm_rd_ch;
  int sqm_rd_bg;
  int sqm_rd_ba;
  int sqm_rd_col;
  longint sqm_rd_time = -1;

  always @(posedge clk) begin
    if (sqm_rd_watch && sqm_rd_time < 0)
      for (int ph = 0; ph < 2; ph++) begin
        automatic int slice = sqm_rd_ch * 2 + ph;
        if (dfi_cmd[slice*5+:5] == CHN_CMD_RD && int'(dfi_bg[slice*2+:2]) == sqm_rd_bg &&
            int'(dfi_ba[slice*2+:2]) == sqm_rd_ba && int'(dfi_col[slice*6+:6]) == sqm_rd_col)
          sqm_rd_time = $time;
      end
  end

  task automatic sqm_wait_quiescent(string what);
    bit [31:0] status;
    longint t_start = cycle;
    forever begin
      u_apb.rd(CHN_REG_STATUS, status);
      if (status[CHN_ST_QUIESCENT]) break;
      if (cycle - t_start > SQM_QUIET_BOUND) begin
        report_error($sformatf("%s: STATUS.QUIESCENT still 0 %0d cycles after the last response (STATUS 0x%08h)", what,
                               SQM_QUIET_BOUND, status));
        finish_test();
      end
    end
  endtask

  // Clock cycles from the pclk edge of the write to a clk edge, rounded to the nearest edge
  function automatic int sqm_cycles_after_edge(longint t);
    return int'((t - sqm_edge + 20 * CLK_PS + CLK_PS / 2) / CLK_PS) - 20;
  endfunction

  // Every MAP register refused while a write waits for its W beats on port p, then written once quiet
  task automatic sqm_static_port(int p);
    bit [15:0] regs[7] = '{CHN_REG_MAP_CH_MASK, CHN_REG_MAP_BG0_MASK, CHN_REG_MAP_BG1_MASK, CHN_REG_MAP_BA0_MASK,
                           CHN_REG_MAP_BA1_MASK, CHN_REG_MAP_POS, CHN_REG_MAP_CAPACITY};
    bit [31:0] old_value[7];
    bit [31:0] status;
    chn_axi_txn w;
    int waited = 0;
    foreach (regs[i]) u_apb.rd(regs[i], old_value[i]);
    ports[p].hold_w = 1;
    w = make_txn(1, p, 8'h5, region_base(p) + 36'h2000, 8'd1, 3'd5, BURST_INCR);
    post(w);
    while (w.t_addr < 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (w.t_addr < 0) begin
      report_error($sformatf("slice_quiesce_map: port %0d AW not accepted in 200 cycles on an idle block", p));
      finish_test();
    end
    wait_cycles(4);
    u_apb.rd(CHN_REG_STATUS, status);
    if (status[CHN_ST_QUIESCENT])
      report_error($sformatf("slice_quiesce_map: STATUS.QUIESCENT set while port %0d holds a write without its W beats", p));
    foreach (regs[i]) begin
      u_apb.wr_refused(regs[i], old_value[i] ^ 32'h0000_0100);
      u_apb.rd_expect(regs[i], old_value[i]);
    end
    $display("[%0t] slice_quiesce_map: port %0d, AW without W: all seven MAP writes refused, values kept", $time, p);
    ports[p].hold_w = 0;
    wait_idle(20000, "write released");
    sqm_wait_quiescent("slice_quiesce_map");
    foreach (regs[i]) begin
      u_apb.wr(regs[i], old_value[i] ^ 32'h0000_0100);
      u_apb.rd_expect(regs[i], old_value[i] ^ 32'h0000_0100);
      u_apb.wr(regs[i], old_value[i]);
      u_apb.rd_expect(regs[i], old_value[i]);
    end
    $display("[%0t] slice_quiesce_map: port %0d, quiescent again: all seven MAP writes taken", $time, p);
  endtask

  // One race trial: the request meets the MAP_CAPACITY write at a chosen offset. The register
  // file takes the write two to four cycles after the pclk edge that samples PENABLE high, so a
  // request accepted by the cycle after that edge must refuse it, and one accepted five or more
  // cycles after it must not.
  task automatic sqm_race_trial(int trial, bit is_read, int delay, ref int must_refuse, ref int must_take,
                               ref int refused, ref int unjudged);
    bit [31:0] cap_old;
    bit [31:0] cap_new;
    bit [31:0] cap_now;
    bit err;
    chn_axi_txn t;
    int p = trial % NP;
    int rel;
    int ch, bg, ba, col;
    bit [35:0] addr = region_base(p) + 36'h0004_0000 + 36'(trial) * 36'h0002_0000;
    string verdict;
    u_apb.rd(CHN_REG_MAP_CAPACITY, cap_old);
    cap_new = (cap_old == 32'h0200_0000) ? 32'h0100_0000 : 32'h0200_0000;
    t = make_txn(is_read ? 0 : 1, p, 8'h6, addr, 8'd1, 3'd5, BURST_INCR);
    if (!is_read) ports[p].hold_w = 1;
    line_place(addr, ch, bg, ba, col);
    sqm_rd_ch = ch;
    sqm_rd_bg = bg;
    sqm_rd_ba = ba;
    sqm_rd_col = col;
    sqm_rd_time = -1;
    sqm_rd_watch = is_read;
    sqm_edge = -1;
    sqm_edge_armed = 1;
    fork
      u_apb.write(CHN_REG_MAP_CAPACITY, cap_new, err);
      begin
        wait_cycles(delay);
        post(t);
      end
    join
    sqm_edge_armed = 0;
    while (t.t_addr < 0) @(posedge clk);
    u_apb.rd(CHN_REG_MAP_CAPACITY, cap_now);
    if (cap_now !== (err ? cap_old : cap_new))
      report_error($sformatf("slice_quiesce_map: trial %0d MAP_CAPACITY reads 0x%08h after a write of 0x%08h %s (was 0x%08h)",
                             trial, cap_now, cap_new, err ? "refused" : "taken", cap_old));
    rel = sqm_cycles_after_edge(t.t_addr);
    if (err) refused++;
    verdict = "either outcome allowed";
    if (rel <= 1) begin
      // A read must still be queued, before its RD, through the last cycle that can take the write
      if (is_read && (sqm_rd_time >= 0 && sqm_rd_time <= sqm_edge + 10 * CLK_PS)) begin
        unjudged++;
        verdict = "not judged, the RD issued too early";
      end else begin
        must_refuse++;
        verdict = "must be refused";
        if (!err)
          report_error($sformatf("slice_quiesce_map: trial %0d, %s accepted %0d cycles after the pclk edge of the MAP_CAPACITY write, yet the write was taken",
                                 trial, is_read ? "AR" : "AW", rel));
      end
    end else if (rel >= 5) begin
      must_take++;
      verdict = "must be taken";
      if (err)
        report_error($sformatf("slice_quiesce_map: trial %0d, %s accepted %0d cycles after the pclk edge, after the write, yet the write was refused",
                               trial, is_read ? "AR" : "AW", rel));
    end
    $display("[%0t] slice_quiesce_map: trial %0d %s on port %0d, handshake %0d cycles after the PENABLE edge, write %s (%s)",
             $time, trial, is_read ? "AR" : "AW", p, rel, err ? "refused" : "taken", verdict);
    ports[p].hold_w = 0;
    wait_idle(20000, "race trial");
    sqm_rd_watch = 0;
    sqm_wait_quiescent("slice_quiesce_map");
  endtask

  task automatic test_slice_quiesce_map();
    int must_refuse = 0;
    int must_take = 0;
    int refused = 0;
    int unjudged = 0;
    bit [31:0] cap;
    $display("[%0t] slice_quiesce_map: MAP writes against requests held in the ports", $time);
    bring_up();
    set_traffic_knobs(0, 100, 64);
    for (int p = 0; p < NP; p++) fill_region(p, region_base(p), 1024);
    wait_idle(50000, "fill");
    sqm_wait_quiescent("slice_quiesce_map");
    for (int p = 0; p < NP; p++) sqm_static_port(p);

    $display("[%0t] slice_quiesce_map: %0d race trials of AW without W and %0d of AR against a MAP_CAPACITY write",
             $time, SQM_TRIALS, SQM_TRIALS);
    for (int k = 0; k < 2 * SQM_TRIALS; k++)
      sqm_race_trial(k, k >= SQM_TRIALS, k % SQM_TRIALS, must_refuse, must_take, refused, unjudged);
    $display("slice_quiesce_map: %0d race trials, %0d writes refused, %0d had to be refused, %0d had to be taken, %0d not judged",
             2 * SQM_TRIALS, refused, must_refuse, must_take, unjudged);
    if (must_refuse < 4 || must_take < 4)
      report_error($sformatf("slice_quiesce_map: the sweep judged only %0d trials that must refuse and %0d that must take, at least 4 of each needed",
                             must_refuse, must_take));

    // Traffic under the last map, read back at the reset capacity
    u_apb.rd(CHN_REG_MAP_CAPACITY, cap);
    if (cap != 32'h0200_0000) u_apb.wr(CHN_REG_MAP_CAPACITY, 32'h0200_0000);
    random_traffic(20, 40, 0, 0, 1024, 0, 7);
    wait_idle(200000, "traffic after the trials");
  endtask

  // Ready at full rate. In every cycle the watch decides from the bus and the DFI whether the
  // specification's flow-control rules leave a port's ready no reason to be low, and counts a
  // missed handshake in such a cycle.

  bit sfr_on = 0;
  bit sfr_track_room = 0;
  int sfr_active = -1;
  longint sfr_aw_acc[NP];
  longint sfr_wlast_acc[NP];
  longint sfr_aw_must[NP];
  longint sfr_aw_hit[NP];
  longint sfr_ar_must[NP];
  longint sfr_ar_hit[NP];
  longint sfr_w_must[NP];
  longint sfr_w_hit[NP];
  longint sfr_ar_hs[NP];
  longint sfr_w_hs[NP];
  bit sfr_w_prev[NP];
  longint sfr_rd_lines[NC];
  longint sfr_wr_lines[NC];
  longint sfr_rd_cmds[NC];
  longint sfr_wr_cmds[NC];
  int sfr_miss_prints = 0;
  int sfr_cap_rd = CAP_RESET > RQ_DEPTH ? RQ_DEPTH : CAP_RESET;
  int sfr_cap_wr = CAP_RESET > WQ_DEPTH ? WQ_DEPTH : CAP_RESET;

  function automatic void sfr_clear();
    for (int p = 0; p < NP; p++) begin
      sfr_aw_acc[p] = 0;
      sfr_wlast_acc[p] = 0;
      sfr_aw_must[p] = 0;
      sfr_aw_hit[p] = 0;
      sfr_ar_must[p] = 0;
      sfr_ar_hit[p] = 0;
      sfr_w_must[p] = 0;
      sfr_w_hit[p] = 0;
      sfr_ar_hs[p] = 0;
      sfr_w_hs[p] = 0;
      sfr_w_prev[p] = 0;
    end
    for (int c = 0; c < NC; c++) begin
      sfr_rd_lines[c] = 0;
      sfr_wr_lines[c] = 0;
      sfr_rd_cmds[c] = 0;
      sfr_wr_cmds[c] = 0;
    end
  endfunction

  function automatic void sfr_miss(int p, string what, string why);
    sfr_miss_prints++;
    if (sfr_miss_prints <= 10)
      $display("[%0t] slice_full_rate: port %0d %s ready low with %s", $time, p, what, why);
  endfunction

  // Lines an INCR burst touches
  function automatic int txn_lines(chn_axi_txn t);
    longint unsigned last = longint'(t.addr) + ((longint'(t.len) + 1) << t.size) - 1;
    return int'((last >> 6) - (longint'(t.addr) >> 6)) + 1;
  endfunction

  // Lines of a port's reads accepted and not yet returned, an upper bound of its reserved
  // reorder lines
  function automatic int sfr_rob_reserved(int p);
    int n = 0;
    foreach (ports[p].r_wait[i]) n += txn_lines(ports[p].r_wait[i]);
    return n;
  endfunction

  // With one port active, lines accepted to a channel minus its column commands bound the
  // port's entries in that channel's queue from above
  function automatic bit sfr_room(bit is_read);
    for (int c = 0; c < NC; c++) begin
      longint held = is_read ? sfr_rd_lines[c] - sfr_rd_cmds[c] : sfr_wr_lines[c] - sfr_wr_cmds[c];
      if (held > (is_read ? sfr_cap_rd : sfr_cap_wr) - SRT_ROOM_MARGIN) return 0;
    end
    return 1;
  endfunction

  always @(posedge clk) begin
    if (sfr_on && rst_n) begin
      for (int p = 0; p < NP; p++) begin
        // AW is low only while four accepted bursts lack their last W beat
        if (s_axi_awvalid[p] && sfr_aw_acc[p] - sfr_wlast_acc[p] < 4) begin
          sfr_aw_must[p]++;
          if (s_axi_awready[p] === 1'b1) sfr_aw_hit[p]++;
          else sfr_miss(p, "AW", $sformatf("%0d bursts lacking their last W beat", sfr_aw_acc[p] - sfr_wlast_acc[p]));
        end

        // AR and W only where the port is alone, below its cap with margin and with reorder room
        if (sfr_track_room && p == sfr_active) begin
          if (s_axi_arvalid[p] && sfr_room(1) && sfr_rob_reserved(p) <= SRT_ROB_LINES - 64) begin
            sfr_ar_must[p]++;
            if (s_axi_arready[p] === 1'b1) sfr_ar_hit[p]++;
            else sfr_miss(p, "AR", $sformatf("%0d reorder lines reserved at most and room in both channels", sfr_rob_reserved(p)));
          end
          // The specification bounds no wait of W for its AW, so W is judged only while its
          // beats stream behind accepted AWs
          if (s_axi_wvalid[p] && sfr_w_prev[p] && sfr_room(0) && sfr_wlast_acc[p] < sfr_aw_acc[p]) begin
            sfr_w_must[p]++;
            if (s_axi_wready[p] === 1'b1) sfr_w_hit[p]++;
            else sfr_miss(p, "W", "room in both channels, its AW accepted and a W beat taken the cycle before");
          end
        end

        // Handshakes of this cycle
        if (s_axi_awvalid[p] && s_axi_awready[p]) begin
          sfr_aw_acc[p]++;
          sfr_wr_lines[da_channel(s_axi_awaddr[p*36+:36])]++;
        end
        sfr_w_prev[p] = s_axi_wvalid[p] && s_axi_wready[p];
        if (s_axi_wvalid[p] && s_axi_wready[p]) begin
          sfr_w_hs[p]++;
          if (s_axi_wlast[p]) sfr_wlast_acc[p]++;
        end
        if (s_axi_arvalid[p] && s_axi_arready[p]) begin
          sfr_ar_hs[p]++;
          sfr_rd_lines[da_channel(s_axi_araddr[p*36+:36])]++;
        end
      end
      for (int c = 0; c < NC; c++)
        for (int ph = 0; ph < 2; ph++) begin
          if (dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_RD) sfr_rd_cmds[c]++;
          if (dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_WR) sfr_wr_cmds[c]++;
        end
    end
  end

  // Single-line reads and half-line writes, one line after another so both channels take turns
  task automatic sfr_post_stream(int p, int count, bit [35:0] rd_base, bit [35:0] wr_base);
    for (int i = 0; i < count; i++) begin
      post(make_txn(0, p, 8'(i % 4), rd_base + 36'(i) * 36'd64, 8'd0, 3'd5, BURST_INCR));
      post(make_txn(1, p, 8'(i % 4), wr_base + 36'(i) * 36'd64 + 36'((i / 7) % 2) * 36'd32, 8'd0, 3'd5, BURST_INCR));
    end
  endtask

  function automatic void sfr_report(string phase, bit room, ref longint aw_must, ref longint aw_hit,
                                    ref longint ar_must, ref longint ar_hit, ref longint w_must, ref longint w_hit);
    for (int p = 0; p < NP; p++) begin
      aw_must += sfr_aw_must[p];
      aw_hit += sfr_aw_hit[p];
      ar_must += sfr_ar_must[p];
      ar_hit += sfr_ar_hit[p];
      w_must += sfr_w_must[p];
      w_hit += sfr_w_hit[p];
      $display("  %s port %0d: AW %0d handshakes in %0d cycles of must-be-high, %0d AW, %0d W beats and %0d AR accepted%s",
               phase, p, sfr_aw_hit[p], sfr_aw_must[p], sfr_aw_acc[p], sfr_w_hs[p], sfr_ar_hs[p],
               room ? $sformatf(", AR %0d in %0d, W %0d in %0d", sfr_ar_hit[p], sfr_ar_must[p], sfr_w_hit[p],
                                sfr_w_must[p]) : "");
    end
  endfunction

  task automatic test_slice_full_rate();
    longint aw_must = 0, aw_hit = 0, ar_must = 0, ar_hit = 0, w_must = 0, w_hit = 0;
    longint start;
    $display("[%0t] slice_full_rate: valid held high on AW, W and AR of every port", $time);
    bring_up();
    set_traffic_knobs(0, 100, 100000);
    for (int p = 0; p < NP; p++) fill_region(p, region_base(p), 16384);
    wait_idle(200000, "fill");
    sqm_wait_quiescent("slice_full_rate");

    // Every port at once, where the bus alone decides only the AW rule
    sfr_clear();
    sfr_miss_prints = 0;
    sfr_on = 1;
    start = cycle;
    for (int p = 0; p < NP; p++) sfr_post_stream(p, 400, region_base(p), region_base(p) + 36'h0008_0000);
    wait_idle(400000, "every port at full rate");
    sfr_on = 0;
    $display("[%0t] slice_full_rate: every port at once, %0d cycles", $time, cycle - start);
    sfr_report("all ports", 0, aw_must, aw_hit, ar_must, ar_hit, w_must, w_hit);
    sqm_wait_quiescent("slice_full_rate");

    // One port at a time, with the cap and reorder rules decided from the bus and the DFI
    for (int p = 0; p < NP; p++) begin
      sfr_clear();
      sfr_active = p;
      sfr_track_room = 1;
      sfr_on = 1;
      start = cycle;
      sfr_post_stream(p, 600, region_base(p) + 36'h2000, region_base(p) + 36'h000C_0000);
      wait_idle(400000, "one port at full rate");
      sfr_on = 0;
      sfr_track_room = 0;
      $display("[%0t] slice_full_rate: port %0d alone, %0d cycles", $time, p, cycle - start);
      sfr_report("alone", 1, aw_must, aw_hit, ar_must, ar_hit, w_must, w_hit);
      sqm_wait_quiescent("slice_full_rate");
    end
    sfr_active = -1;

    $display("MEASURED slice_full_rate AW %0d of %0d, AR %0d of %0d, W %0d of %0d must-be-high cycles with a handshake",
             aw_hit, aw_must, ar_hit, ar_must, w_hit, w_must);
    if (aw_hit != aw_must || ar_hit != ar_must || w_hit != w_must)
      report_error($sformatf("slice_full_rate: ready low in %0d AW, %0d AR and %0d W cycles where the flow-control rules leave it no reason",
                             aw_must - aw_hit, ar_must - ar_hit, w_must - w_hit));
    if (aw_must < 1000 || ar_must < 100 || w_must < 100)
      report_error($sformatf("slice_full_rate: too few cycles judged (AW %0d, AR %0d, W %0d)", aw_must, ar_must, w_must));
  endtask
