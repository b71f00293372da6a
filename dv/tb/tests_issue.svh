  // Column pairs across bank groups, ACT spacing and the read return buffer at its last line

  localparam int PBG_WARMUP = 2000;
  localparam int PBG_WINDOW = 8000;
  localparam int RRB_LINES_SPEC = 32;
  localparam bit [35:0] PBG_SEQ_BASE = 36'h0400_0000;
  localparam int PBG_SEQ_LINES = 2048;
  localparam int RRL_READS = 2400;
  localparam int RRL_HOLD_CYCLES = 4000;
  localparam int RRL_EXTRA_RL = 44;
  localparam int RRL_PORTS = 2;

  // DFI watch of RD pairs and ACT spacing, in CK of the active rate
  bit pbg_on = 0;
  int pbg_rate = 0;
  longint pbg_rd_cmds[NC];
  longint pbg_rd_pairs[NC];
  longint pbg_act_cmds[NC];
  longint pbg_act_at_trrd[NC];
  longint pbg_act_min_gap[NC];
  longint pbg_last_rd_ck[NC];
  int pbg_last_rd_bg[NC];
  longint pbg_last_act_ck[NC];
  longint pbg_busy[NC];
  longint pbg_cycles = 0;
  int pbg_phase_faults = 0;
  int pbg_parity = -1;

  function automatic void pbg_clear();
    for (int c = 0; c < NC; c++) begin
      pbg_rd_cmds[c] = 0;
      pbg_rd_pairs[c] = 0;
      pbg_act_cmds[c] = 0;
      pbg_act_at_trrd[c] = 0;
      pbg_act_min_gap[c] = -1;
      pbg_last_rd_ck[c] = -1000;
      pbg_last_rd_bg[c] = -1;
      pbg_last_act_ck[c] = -1000;
      pbg_busy[c] = 0;
    end
    pbg_cycles = 0;
  endfunction

  // CK of a phase: two per cycle at 6400, one at 3200, one every other cycle at 1600
  function automatic longint pbg_ck(int ph);
    if (pbg_rate == CHN_RATE_6400) return 2 * cycle + ph;
    if (pbg_rate == CHN_RATE_3200) return cycle;
    return cycle / 2;
  endfunction

  always @(posedge clk) begin
    if (pbg_on && rst_n) begin
      pbg_cycles++;
      for (int c = 0; c < NC; c++) begin
        pbg_busy[c] += popcount2(dfi_rddata_en[c*2+:2]) + popcount2(dfi_wrdata_en[c*2+:2]);
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          automatic int bg = int'(dfi_bg[(c*2+ph)*2+:2]);
          automatic longint ck = pbg_ck(ph);
          if (cmd === CHN_CMD_NOP) continue;

          // At 1600 every command lies on phase 0 of cycles of one parity
          if (pbg_rate == CHN_RATE_1600) begin
            if (pbg_parity < 0) pbg_parity = int'(cycle % 2);
            if (ph != 0 || int'(cycle % 2) != pbg_parity) begin
              pbg_phase_faults++;
              report_error($sformatf("pair_bg: ch%0d %s on phase %0d of a cycle of parity %0d at 1600, first command had parity %0d",
                                     c, chn_dv_pkg::cmd_name(cmd), ph, cycle % 2, pbg_parity));
            end
          end
          if (cmd == CHN_CMD_RD) begin
            pbg_rd_cmds[c]++;
            if (bg != pbg_last_rd_bg[c] &&
                ck - pbg_last_rd_ck[c] == longint'(chn_dv_pkg::tset[pbg_rate][CHN_TP_TCCDS]))
              pbg_rd_pairs[c]++;
            pbg_last_rd_ck[c] = ck;
            pbg_last_rd_bg[c] = bg;
          end
          if (cmd == CHN_CMD_ACT) begin
            automatic longint gap = ck - pbg_last_act_ck[c];
            pbg_act_cmds[c]++;
            if (pbg_last_act_ck[c] > -1000) begin
              if (pbg_act_min_gap[c] < 0 || gap < pbg_act_min_gap[c]) pbg_act_min_gap[c] = gap;
              if (gap == longint'(chn_dv_pkg::tset[pbg_rate][CHN_TP_TRRD])) pbg_act_at_trrd[c]++;
            end
            pbg_last_act_ck[c] = ck;
          end
        end
      end
    end
  end

  // Boot at a given rate, with the other fast profile on set point 1
  task automatic pbg_boot(int rate);
    $display("[%0t] bring-up at rate code %0d: profiles, map, settings, INIT_START", $time, rate);
    program_profiles();
    program_map();
    program_settings(1, 1, 0, 0);
    u_apb.wr(CHN_REG_INIT_CFG, 32'(rate | ((rate == CHN_RATE_3200 ? 0 : 1) << 4)));
    start_init();
    wait_init_done();
    u_apb.rd_expect(CHN_REG_STATUS, 32'(rate << CHN_ST_RATE), 32'(3 << CHN_ST_RATE));
  endtask

  // Slots per controller cycle on one channel's data bus
  function automatic real pbg_slots(int rate);
    return (rate == CHN_RATE_6400) ? 2.0 : (rate == CHN_RATE_3200) ? 1.0 : 0.5;
  endfunction

  // One measured part: sequential lines (kind 0) or bank-spread random lines (kind 1) on every port
  task automatic pbg_part(string name, int rate, int kind, int target);
    int warmup = PBG_WARMUP * (rate == CHN_RATE_6400 ? 1 : 2);
    int window = PBG_WINDOW * (rate == CHN_RATE_6400 ? 1 : 2);
    int lines_per_port = int'(real'((warmup + window) * NC) * pbg_slots(rate) / 4.0) / NP + 300;
    for (int i = 0; i < lines_per_port; i++)
      for (int p = 0; p < NP; p++) begin
        bit [35:0] a;
        if (kind == 0) a = PBG_SEQ_BASE + 36'((i * NP + p) % PBG_SEQ_LINES) * 36'd64;
        else a = (36'h0400_0000 + (36'($urandom_range(0, 32'h00FF_FFFF)) << 6)) & 36'h0_7FFF_FFC0;
        post(make_txn(0, p, 8'(i % 4), a, 8'd1, 3'd5, BURST_INCR));
      end
    wait_cycles(warmup);
    pbg_clear();
    pbg_on = 1;
    wait_cycles(window);
    pbg_on = 0;
    for (int c = 0; c < NC; c++) begin
      real pct = 100.0 * real'(pbg_busy[c]) / (pbg_slots(rate) * real'(pbg_cycles));
      $display("MEASURED %s ch%0d %0.1f%s", name, c, pct, target > 0 ? $sformatf(" target %0d", target) : "");
      $display("  %s ch%0d: %0d busy slots in %0d cycles, %0d RD, %0d of them %0d CK after a RD to another bank group, %0d ACT, %0d at tRRD (%0d CK), shortest ACT gap %0d CK",
               name, c, pbg_busy[c], pbg_cycles, pbg_rd_cmds[c], pbg_rd_pairs[c],
               chn_dv_pkg::tset[rate][CHN_TP_TCCDS], pbg_act_cmds[c], pbg_act_at_trrd[c],
               chn_dv_pkg::tset[rate][CHN_TP_TRRD], pbg_act_min_gap[c]);
      if (target > 0 && pct < real'(target))
        report_error($sformatf("%s ch%0d: utilization %0.1f%% below the target of %0d%%", name, c, pct, target));
      if (kind == 0 && pbg_rd_pairs[c] == 0)
        report_error($sformatf("%s ch%0d: no RD issued tCCD_S after a RD to another bank group", name, c));
    end
    for (int p = 0; p < NP; p++) ports[p].cancel_queued();
    wait_idle(200000, $sformatf("drain after %s", name));
  endtask

  // Rounds of one read to a new row in every bank of every channel, posted at once on an idle
  // block, so that rows open back to back before any RD is due
  task automatic pbg_act_rounds(string name, int rate);
    pbg_clear();
    pbg_on = 1;
    for (int round = 0; round < 8; round++) begin
      for (int k = 0; k < 16 * NC; k++) begin
        bit [35:0] a = 36'h0800_0000 + (36'(round) * 36'd2048 + 36'(k)) * 36'd64;
        post(make_txn(0, k % NP, 8'(k % 4), a, 8'd1, 3'd5, BURST_INCR));
      end
      wait_idle(20000, $sformatf("%s round %0d", name, round));
      wait_cycles(100);
    end
    pbg_on = 0;
    for (int c = 0; c < NC; c++) begin
      $display("  %s ch%0d: %0d ACT, %0d of them tRRD (%0d CK) after the ACT before, shortest ACT gap %0d CK", name, c,
               pbg_act_cmds[c], pbg_act_at_trrd[c], chn_dv_pkg::tset[rate][CHN_TP_TRRD], pbg_act_min_gap[c]);
      if (pbg_act_at_trrd[c] == 0)
        report_error($sformatf("%s ch%0d: no ACT issued tRRD after the ACT before it", name, c));
    end
  endtask

  task automatic test_pair_bg();
    int rate = CHN_RATE_6400;
    string tag;
    void'($value$plusargs("RATE=%d", rate));
    tag = (rate == CHN_RATE_6400) ? "6400" : (rate == CHN_RATE_3200) ? "3200" : "1600";
    $display("[%0t] pair_bg: read pairs across bank groups and ACTs at tRRD at rate code %0d", $time, rate);
    pbg_rate = rate;
    pbg_parity = -1;
    pbg_boot(rate);
    set_traffic_knobs(0, 100, 64);

    // The sequential part wraps over written lines, so its reads are checked. The random part
    // reads lines never written, for timing and utilization alone.
    for (int p = 0; p < NP; p++)
      for (int a = p * 512; a < PBG_SEQ_LINES * 64; a += NP * 512)
        post(make_txn(1, p, 8'(p), PBG_SEQ_BASE + 36'(a), 8'd15, 3'd5, BURST_INCR));
    wait_idle(200000, "fill of the sequential lines");
    pbg_part($sformatf("pair_bg_%s_sequential", tag), rate, 0, rate == CHN_RATE_6400 ? 90 : 0);
    pbg_part($sformatf("pair_bg_%s_random", tag), rate, 1, rate == CHN_RATE_6400 ? 70 : 0);
    pbg_act_rounds($sformatf("pair_bg_%s_act_rounds", tag), rate);
    if (pbg_phase_faults > 0) report_error($sformatf("pair_bg: %0d commands off the 1600 phase", pbg_phase_faults));
  endtask

  // Read return buffer at its last free line

  // Reads of ports 0 and 1 carry their channel in ID bit 0, so the last R beat tells the
  // channel, and the other ID bits change from read to read, so that few lines wait in the
  // reorder buffer for an older read of their ID
  int rrl_posted[NC];
  bit rrl_on = 0;
  longint rrl_rd_cmds[NC];
  longint rrl_returned[NC];
  longint rrl_held_max[NC];
  longint rrl_cycles = 0;

  always @(posedge clk) begin
    if (rrl_on && rst_n) begin
      rrl_cycles++;
      for (int c = 0; c < NC; c++) begin
        for (int ph = 0; ph < 2; ph++)
          if (dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_RD) rrl_rd_cmds[c]++;
        for (int p = 0; p < RRL_PORTS; p++)
          if (s_axi_rvalid[p] && s_axi_rready[p] && s_axi_rlast[p] && int'(s_axi_rid[p*8]) == c) rrl_returned[c]++;
        if (rrl_rd_cmds[c] - rrl_returned[c] > rrl_held_max[c]) rrl_held_max[c] = rrl_rd_cmds[c] - rrl_returned[c];
      end
    end
  end

  task automatic test_rrb_one_line();
    bit [35:0] base = region_base(0) + 36'h0010_0000;
    int held = NP - 1;
    int other = 1 % NP;
    int rate = CHN_RATE_3200;
    longint t_start;
    int accepted_lines;
    int other_done = 0;
    chn_axi_txn other_reads[$];
    $display("[%0t] rrb_one_line: read return buffer against slow and fast R consumers", $time);

    // Boot at 3200 MT/s with RL and PHYRDEN 44 CK above the test set, so that one channel's
    // reads in flight outnumber its read return buffer lines and reads wait for a free line
    chn_dv_pkg::ensure_sets();
    chn_dv_pkg::set_latency(rate, chn_dv_pkg::tset[rate][CHN_TP_RL] + RRL_EXTRA_RL,
                            chn_dv_pkg::tset[rate][CHN_TP_WL]);
    $display("[%0t] rrb_one_line: RL %0d and PHYRDEN %0d CK at rate code %0d", $time,
             chn_dv_pkg::tset[rate][CHN_TP_RL], chn_dv_pkg::tset[rate][CHN_TP_PHYRDEN], rate);
    pbg_boot(rate);
    set_traffic_knobs(0, 100, 100000);
    fill_region(0, base, RRL_READS * 64);
    fill_region(held, region_base(held), 16384);
    if (other != held) fill_region(other, region_base(other), 16384);
    wait_idle(400000, "fill");

    // Hold R on one port until its reorder buffer stops AR, while another port reads on the same
    // channels
    $display("[%0t] rrb_one_line: R held on port %0d for %0d cycles", $time, held, RRL_HOLD_CYCLES);
    ports[held].hold_r = 1;
    for (int i = 0; i < 200; i++)
      post(make_txn(0, held, 8'(i % 4), region_base(held) + 36'(i % 256) * 36'd64, 8'd1, 3'd5, BURST_INCR));
    wait_cycles(RRL_HOLD_CYCLES / 2);
    if (other != held)
      for (int i = 0; i < 64; i++) begin
        chn_axi_txn t = make_txn(0, other, 8'(i % 4), region_base(other) + 36'(i) * 36'd64, 8'd1, 3'd5, BURST_INCR);
        post(t);
        other_reads.push_back(t);
      end
    wait_cycles(RRL_HOLD_CYCLES / 2);
    accepted_lines = sfr_rob_reserved(held);
    foreach (other_reads[i]) if (other_reads[i].done) other_done++;
    $display("[%0t] rrb_one_line: port %0d holds %0d accepted read lines with R low, %0d of %0d reads of port %0d done",
             $time, held, accepted_lines, other_done, other_reads.size(), other);
    if (accepted_lines > SRT_ROB_LINES + 4)
      report_error($sformatf("rrb_one_line: %0d read lines accepted with R held, above the reorder buffer's %0d lines plus the four that R can free",
                             accepted_lines, SRT_ROB_LINES));
    if (accepted_lines < SRT_ROB_LINES)
      report_error($sformatf("rrb_one_line: only %0d read lines accepted with R held, AR low with reorder room", accepted_lines));
    foreach (other_reads[i])
      if (!other_reads[i].done)
        report_error($sformatf("rrb_one_line: port %0d read %0d not done %0d cycles after it was posted, behind port %0d's held R",
                               other, i, RRL_HOLD_CYCLES / 2, held));
    ports[held].hold_r = 0;
    wait_idle(100000, "held reads");

    // Two ports read half lines of channel 0, bank groups in turn, so that reads pair on
    // consecutive cycles and come faster than one port's reorder rule lets it take them
    $display("[%0t] rrb_one_line: %0d half-line reads on ports 0 and 1 to channel 0", $time, RRL_READS);
    for (int c = 0; c < NC; c++) begin
      rrl_posted[c] = 0;
      rrl_rd_cmds[c] = 0;
      rrl_returned[c] = 0;
      rrl_held_max[c] = 0;
    end
    rrl_cycles = 0;
    sqm_wait_quiescent("rrb_one_line");
    rrl_on = 1;
    t_start = cycle;
    for (int i = 0; i < RRL_READS; i++) begin
      int line = (i / 8) * 4 + i % 4;
      bit [35:0] a = base + 36'(NC > 1 ? (line / 4) * 8 + line % 4 : line) * 36'd64 + 36'((i / 4) % 2) * 36'd32;
      int c = da_channel(a);
      chn_axi_txn t = make_txn(0, i % RRL_PORTS, {7'(i / RRL_PORTS), 1'(c)}, a, 8'd0, 3'd5, BURST_INCR);
      post(t);
      rrl_posted[c]++;
    end
    wait_idle(200000, "half-line reads");
    wait_cycles(2);
    rrl_on = 0;
    for (int c = 0; c < NC; c++) begin
      $display("MEASURED rrb_one_line ch%0d held %0d reads issued and not yet returned at most, %0d RD in %0d cycles (%0.2f per cycle)",
               c, rrl_held_max[c], rrl_rd_cmds[c], rrl_cycles, real'(rrl_rd_cmds[c]) / real'(rrl_cycles));
      if (rrl_rd_cmds[c] != rrl_posted[c] || rrl_returned[c] != rrl_posted[c])
        report_error($sformatf("rrb_one_line: %0d RD and %0d returns on channel %0d for %0d reads", rrl_rd_cmds[c],
                               rrl_returned[c], c, rrl_posted[c]));
    end
    if (rrl_held_max[0] < RRB_LINES_SPEC - 1)
      report_error($sformatf("rrb_one_line: channel 0 held at most %0d issued reads, so its return buffer of %0d lines never came within one line of full",
                             rrl_held_max[0], RRB_LINES_SPEC));
    $display("[%0t] rrb_one_line: %0d cycles for the half-line reads", $time, cycle - t_start);
  endtask

  // Reads and writes at the largest latencies, and profile writes past them refused

  localparam int LLM_LINES = 4096;
  localparam int LLM_READS = 1200;

  bit llm_on = 0;
  longint llm_rd_cmds[NC];
  longint llm_wr_cmds[NC];

  always @(posedge clk) begin
    if (llm_on && rst_n) begin
      for (int c = 0; c < NC; c++)
        for (int ph = 0; ph < 2; ph++) begin
          if (dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_RD) llm_rd_cmds[c]++;
          if (dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_WR) llm_wr_cmds[c]++;
        end
    end
  end

  task automatic test_lat_limit();
    int rate = CHN_RATE_6400;
    bit [35:0] base = region_base(0) + 36'h0020_0000;
    bit [31:0] status;
    int chunk = LLM_LINES / NP / 64 * 64;
    void'($value$plusargs("RATE=%d", rate));
    $display("[%0t] lat_limit: RL, WL and PHYRDEN at %0d CK and PHYWRDATA at %0d CK in every profile, boot at rate code %0d",
             $time, CHN_LAT_MAX, CHN_LAT_MAX - 2, rate);

    // Every latency of every set at the limit, with the parameters that follow from them. The
    // PHY model needs PHYWRDATA below WL to carry write data to the device.
    chn_dv_pkg::ensure_sets();
    for (int n = 0; n < CHN_NUM_PROFILES; n++) begin
      chn_dv_pkg::set_latency(n, CHN_LAT_MAX, CHN_LAT_MAX);
      chn_dv_pkg::tset[n][CHN_TP_PHYRDEN] = CHN_LAT_MAX;
      chn_dv_pkg::tset[n][CHN_TP_PHYWRDATA] = CHN_LAT_MAX - 2;
    end
    pbg_boot(rate);
    set_traffic_knobs(2, 90, 32);
    for (int c = 0; c < NC; c++) begin
      llm_rd_cmds[c] = 0;
      llm_wr_cmds[c] = 0;
    end
    llm_on = 1;

    // Fill whole 4 KB pages from every port, and meanwhile try a latency past the limit in each
    // profile
    for (int p = 0; p < NP; p++) fill_region(p, base + 36'(p * chunk) * 36'd64, chunk * 64);
    $display("[%0t] lat_limit: %0d CK refused in every latency register, and PHY latencies below their minimum",
             $time, CHN_LAT_MAX + 1);
    for (int n = 0; n < CHN_NUM_PROFILES; n++)
      for (int i = CHN_TP_RL; i <= CHN_TP_PHYWRDATA; i++) begin
        int low = 0;
        if (i == CHN_TP_PHYRDEN)
          low = (n == 0) ? CHN_PHYRDEN_MIN_6400 : (n == 1) ? CHN_PHYRDEN_MIN_3200 : CHN_PHYRDEN_MIN_1600;
        if (i == CHN_TP_PHYWRDATA)
          low = (n == 0) ? CHN_PHYWRDATA_MIN_6400 : (n == 1) ? CHN_PHYWRDATA_MIN_3200 : CHN_PHYWRDATA_MIN_1600;
        u_apb.wr_refused(prof_reg(n, CHN_REG_PROF_TP + 16'(4 * i)), 32'(CHN_LAT_MAX + 1));
        u_apb.wr_refused(prof_reg(n, CHN_REG_PROF_TP + 16'(4 * i)), 32'h0000_FFFF);
        if (low > 0) u_apb.wr_refused(prof_reg(n, CHN_REG_PROF_TP + 16'(4 * i)), 32'(low - 1));
        u_apb.rd_expect(prof_reg(n, CHN_REG_PROF_TP + 16'(4 * i)), 32'(chn_dv_pkg::tset[n][i]));
      end
    wait_idle(400000, "fill");
    $display("[%0t] lat_limit: %0d lines written", $time, chunk * NP);

    // Single lines, half lines and four-line bursts inside a page, read from any port, with line
    // writes among them
    for (int i = 0; i < LLM_READS; i++) begin
      int p = $urandom_range(0, NP - 1);
      bit [35:0] a = base + 36'($urandom_range(0, chunk * NP - 4)) * 36'd64;
      case (i % 4)
        0: post(make_txn(0, p, 8'(i % 8), a, 8'd1, 3'd5, BURST_INCR));
        1: post(make_txn(0, p, 8'(i % 8), a + 36'd32, 8'd0, 3'd5, BURST_INCR));
        2: post(make_txn(0, p, 8'(i % 8), a & ~36'hFF, 8'd7, 3'd5, BURST_INCR));
        default: post(make_txn(1, p, 8'(i % 8), a, 8'd1, 3'd5, BURST_INCR));
      endcase
    end
    wait_idle(400000, "reads and writes");
    llm_on = 0;
    u_apb.rd(CHN_REG_STATUS, status);
    for (int c = 0; c < NC; c++) begin
      $display("MEASURED lat_limit ch%0d %0d RD and %0d WR at %0d CK latencies, rate code %0d", c, llm_rd_cmds[c],
               llm_wr_cmds[c], CHN_LAT_MAX, int'(status[CHN_ST_RATE+:2]));
      if (llm_rd_cmds[c] == 0 || llm_wr_cmds[c] == 0)
        report_error($sformatf("lat_limit: channel %0d issued %0d RD and %0d WR", c, llm_rd_cmds[c], llm_wr_cmds[c]));
    end
    if (int'(status[CHN_ST_RATE+:2]) != rate)
      report_error($sformatf("lat_limit: STATUS rate code %0d, booted at %0d", int'(status[CHN_ST_RATE+:2]), rate));
  endtask
