  // Admission while a channel leaves deep sleep

  localparam int DA_STALL_ALLOWANCE = 8;
  localparam int DA_READS_PER_PORT = 24;
  localparam int DA_WRITES_PER_PORT = 12;
  localparam int DA_ROB_LINES = 128;

  bit da_watch = 0;
  bit da_window[NC];
  int da_rd_lines[NP][NC];
  int da_wr_lines[NP][NC];
  int da_rd_total[NC];
  int da_wr_total[NC];
  int da_ar_stall[NP];
  int da_aw_stall[NP];
  int da_ar_flags[NP];
  int da_aw_flags[NP];
  int da_accepted_in_window[NC];
  int da_cap_rd = CAP_RESET > RQ_DEPTH ? RQ_DEPTH : CAP_RESET;
  int da_cap_wr = CAP_RESET > WQ_DEPTH ? WQ_DEPTH : CAP_RESET;

  function automatic int da_channel(bit [35:0] addr);
    int ch, bg, ba, col;
    line_place(addr, ch, bg, ba, col);
    return ch;
  endfunction

  // Read lines a port holds in its reorder buffer: accepted and not yet returned
  function automatic int da_rob_lines(int p);
    int n = 0;
    foreach (ports[p].r_wait[i]) n += burst_lines(ports[p].r_wait[i].len, ports[p].r_wait[i].size);
    return n;
  endfunction

  // Single-line bursts only, so a burst's lines all go to the channel of its address
  always @(posedge clk) begin
    if (da_watch && rst_n) begin
      for (int c = 0; c < NC; c++)
        for (int ph = 0; ph < 2; ph++)
          if (da_window[c] && (dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_RD || dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_WR)) begin
            da_window[c] = 0;
            $display("[%0t] deep_sleep_admission: first column command on channel %0d, %0d lines admitted before it",
                     $time, c, da_accepted_in_window[c]);
          end
      for (int p = 0; p < NP; p++) begin
        automatic int c_ar = da_channel(s_axi_araddr[p*36+:36]);
        automatic int c_aw = da_channel(s_axi_awaddr[p*36+:36]);
        if (s_axi_arvalid[p] && s_axi_arready[p]) begin
          da_rd_lines[p][c_ar]++;
          da_rd_total[c_ar]++;
          if (da_window[c_ar]) da_accepted_in_window[c_ar]++;
        end
        if (s_axi_awvalid[p] && s_axi_awready[p]) begin
          da_wr_lines[p][c_aw]++;
          da_wr_total[c_aw]++;
          if (da_window[c_aw]) da_accepted_in_window[c_aw]++;
        end

        // Ready may stay low only for a full queue or a full reorder buffer
        da_ar_stall[p] = (s_axi_arvalid[p] && !s_axi_arready[p] && da_window[c_ar]) ? da_ar_stall[p] + 1 : 0;
        da_aw_stall[p] = (s_axi_awvalid[p] && !s_axi_awready[p] && da_window[c_aw]) ? da_aw_stall[p] + 1 : 0;
        if (da_ar_stall[p] == DA_STALL_ALLOWANCE + 1 && da_rd_lines[p][c_ar] < da_cap_rd &&
            da_rd_total[c_ar] < RQ_DEPTH && da_rob_lines(p) + 1 <= DA_ROB_LINES) begin
          da_ar_flags[p]++;
          report_error($sformatf("deep_sleep_admission: port %0d AR held off %0d cycles during the exit of channel %0d with %0d of its read lines there (cap %0d), %0d in all",
                                 p, DA_STALL_ALLOWANCE + 1, c_ar, da_rd_lines[p][c_ar], da_cap_rd, da_rd_total[c_ar]));
        end
        if (da_aw_stall[p] == DA_STALL_ALLOWANCE + 1 && da_wr_lines[p][c_aw] < da_cap_wr &&
            da_wr_total[c_aw] < WQ_DEPTH) begin
          da_aw_flags[p]++;
          report_error($sformatf("deep_sleep_admission: port %0d AW held off %0d cycles during the exit of channel %0d with %0d of its write lines there (cap %0d), %0d in all",
                                 p, DA_STALL_ALLOWANCE + 1, c_aw, da_wr_lines[p][c_aw], da_cap_wr, da_wr_total[c_aw]));
        end
      end
    end
  end

  task automatic test_deep_sleep_admission();
    bit [35:0] base = 36'h0200_0000;
    int waited = 0;
    longint t_post;
    $display("[%0t] deep_sleep_admission: traffic posted while the channels leave deep sleep", $time);
    bring_up(0, 1, 0, 0);
    u_apb.wr(CHN_REG_PWR_PD_IDLE, 32'd16);
    u_apb.wr(CHN_REG_PWR_SR_IDLE, 32'd200);
    u_apb.wr(CHN_REG_PWR_SRPD_IDLE, 32'd100);
    u_apb.wr(CHN_REG_PWR_DS_IDLE, 32'd200);
    u_apb.wr(CHN_REG_PWR_CTRL, 32'h0F);
    set_traffic_knobs(0, 100, 64);

    // Old data on half of the lines the reads will touch
    for (int p = 0; p < NP; p++)
      for (int i = 0; i < DA_READS_PER_PORT; i += 2)
        post(make_txn(1, p, 8'h1, base + 36'(p) * 36'h1_0000 + 36'(i) * 36'h40, 8'd1, 3'd5, BURST_INCR));
    wait_idle(100000, "fill");

    // Wait for deep sleep on every channel
    forever begin
      bit all_ds = 1;
      for (int c = 0; c < NC; c++) if (lp_state[c] != CHN_PST_DS) all_ds = 0;
      if (all_ds) break;
      waited++;
      if (waited > 20000) begin
        report_error("deep_sleep_admission: the channels did not reach deep sleep in 20000 cycles");
        finish_test();
      end
      @(posedge clk);
    end
    $display("[%0t] deep_sleep_admission: every channel in deep sleep, tXDSM is %0d CK", $time,
             chn_dv_pkg::tp(CHN_RATE_6400, CHN_TP_TXDSM));

    // Reads and writes of single lines on both channels, more than one channel's read queue holds
    for (int c = 0; c < NC; c++) begin
      da_window[c] = 1;
      da_rd_total[c] = 0;
      da_wr_total[c] = 0;
      da_accepted_in_window[c] = 0;
    end
    for (int p = 0; p < NP; p++) begin
      for (int c = 0; c < NC; c++) begin
        da_rd_lines[p][c] = 0;
        da_wr_lines[p][c] = 0;
      end
      da_ar_stall[p] = 0;
      da_aw_stall[p] = 0;
      da_ar_flags[p] = 0;
      da_aw_flags[p] = 0;
    end
    da_watch = 1;
    t_post = cycle;
    for (int p = 0; p < NP; p++) begin
      for (int i = 0; i < DA_READS_PER_PORT; i++)
        post(make_txn(0, p, 8'(i % 4), base + 36'(p) * 36'h1_0000 + 36'(i) * 36'h40, 8'd1, 3'd5, BURST_INCR));
      for (int i = 0; i < DA_WRITES_PER_PORT; i++)
        post(make_txn(1, p, 8'(4 + i % 4), base + 36'(p) * 36'h1_0000 + 36'h8000 + 36'(i) * 36'h40, 8'd1, 3'd5,
                      BURST_INCR, 0));
    end
    wait_cycles(2000);
    for (int c = 0; c < NC; c++)
      $display("[%0t] deep_sleep_admission: channel %0d, %0d read and %0d write lines accepted in the first 2000 cycles of the exit",
               $time, c, da_rd_total[c], da_wr_total[c]);

    // Wait out tXDSM, then every read must return the right data
    wait_idle(400000, "traffic after the deep-sleep exit");
    da_watch = 0;
    $display("[%0t] deep_sleep_admission: all traffic done %0d cycles after it was posted", $time, cycle - t_post);

    // Reads of the written lines after the exit
    for (int p = 0; p < NP; p++)
      for (int i = 0; i < DA_WRITES_PER_PORT; i++)
        post(make_txn(0, p, 8'h9, base + 36'(p) * 36'h1_0000 + 36'h8000 + 36'(i) * 36'h40, 8'd1, 3'd5, BURST_INCR));
    wait_idle(400000, "read-back");
  endtask
