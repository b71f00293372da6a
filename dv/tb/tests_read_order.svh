  // Read return across IDs of one port

  // First RD to a channel, bank group, bank and column after arming, per watch slot
  localparam int RO_WATCHES = 4;
  bit ro_armed[RO_WATCHES];
  int ro_ch[RO_WATCHES];
  int ro_bg[RO_WATCHES];
  int ro_ba[RO_WATCHES];
  int ro_col[RO_WATCHES];
  longint ro_rd_time[RO_WATCHES];

  initial for (int w = 0; w < RO_WATCHES; w++) ro_armed[w] = 0;

  always @(posedge clk) begin
    for (int w = 0; w < RO_WATCHES; w++)
      if (ro_armed[w] && ro_rd_time[w] < 0)
        for (int ph = 0; ph < 2; ph++) begin
          automatic int slice = ro_ch[w] * 2 + ph;
          if (dfi_cmd[slice*5+:5] == CHN_CMD_RD && int'(dfi_bg[slice*2+:2]) == ro_bg[w] &&
              int'(dfi_ba[slice*2+:2]) == ro_ba[w] && int'(dfi_col[slice*6+:6]) == ro_col[w])
            ro_rd_time[w] = cycle;
        end
  end

  function automatic void ro_arm(int w, bit [35:0] addr);
    line_place(addr, ro_ch[w], ro_bg[w], ro_ba[w], ro_col[w]);
    ro_rd_time[w] = -1;
    ro_armed[w] = 1;
  endfunction

  // Line address of a channel, bank group, bank, column and row under the reset map
  function automatic bit [35:0] ro_line(int ch, int bg, int ba, int col, int row);
    bit [29:0] line = '0;
    line[1:0] = 2'(bg);
    line[2] = 1'(ch);
    line[4:3] = 2'(ba);
    line[10:5] = 6'(col);
    line[28:11] = 18'(row);
    return {line, 6'h0};
  endfunction

  localparam int RO_ROUNDS = 6;
  localparam int RO_CONFLICTS = 24;
  localparam int RO_MARGIN = 40;

  // Port 1 keeps bank 0 of channel 0 busy with row misses. Port 0 reads that bank on ID A, then
  // an idle bank on ID B, then idle banks on A and B again. A's line in the busy bank waits for
  // the conflicts, so B's lines are ready long before it.
  task automatic test_read_order_ids();
    int reached = 0;
    int overtaken = 0;
    $display("[%0t] read_order_ids: a burst of one ID delayed by row conflicts, another ID ready first", $time);
    if (NC < 2) begin
      report_error("read_order_ids: needs the two channels of the large build");
      return;
    end
    bring_up();
    set_traffic_knobs(0, 100, 32);
    for (int round = 0; round < RO_ROUNDS; round++) begin
      bit [7:0] id_a = 8'(2 * round + 1);
      bit [7:0] id_b = 8'(2 * round + 2);
      int len = round % 3;
      bit [35:0] a1 = ro_line(0, 0, 0, 5, 1000 + round);
      bit [35:0] b1 = ro_line(1, 1, 2, 7 + round, 3);
      bit [35:0] a2 = ro_line(1, 2, 1, 9 + round, 4);
      bit [35:0] b2 = ro_line(1, 3, 3, 11 + round, 5);
      chn_axi_txn ta1, tb1, ta2, tb2;

      // Known data in every line that A and B read
      post(make_txn(1, 2, 8'h1, a1 - 36'h40, 8'(2 * len + 3), 3'd5, BURST_INCR));
      post(make_txn(1, 2, 8'h1, b1, 8'(2 * len + 1), 3'd5, BURST_INCR));
      post(make_txn(1, 2, 8'h1, a2, 8'd1, 3'd5, BURST_INCR));
      post(make_txn(1, 2, 8'h1, b2, 8'd1, 3'd5, BURST_INCR));
      wait_idle(20000, "writes of the lines read");

      // Row conflicts on the bank of A's slow line, other columns than A's
      for (int i = 0; i < RO_CONFLICTS; i++)
        post(make_txn(0, 1, 8'(i % 4), ro_line(0, 0, 0, 20 + (i % 40), 1 + i + 40 * round), 8'd1, 3'd5, BURST_INCR));
      wait_cycles(8);
      ro_arm(0, a1);
      ro_arm(1, b1);
      // Odd rounds start A one line earlier, in an idle bank, so its R beats can begin before
      // its slow line is in
      if (round % 2) ta1 = make_txn(0, 0, id_a, a1 - 36'h40, 8'd3, 3'd5, BURST_INCR);
      else ta1 = make_txn(0, 0, id_a, a1, 8'(2 * len + 1), 3'd5, BURST_INCR);
      tb1 = make_txn(0, 0, id_b, b1, 8'(2 * len + 1), 3'd5, BURST_INCR);
      ta2 = make_txn(0, 0, id_a, a2, 8'd1, 3'd5, BURST_INCR);
      tb2 = make_txn(0, 0, id_b, b2, 8'd1, 3'd5, BURST_INCR);
      post(ta1);

      // In odd rounds B is posted once A's first line has been read, so A's R beats can start
      // before B's data is in
      if (round % 2) begin
        int waited = 0;
        ro_arm(2, a1 - 36'h40);
        while (ro_rd_time[2] < 0 && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        ro_armed[2] = 0;
        if (ro_rd_time[2] < 0) report_error($sformatf("read_order_ids: round %0d, RD of A's first line not seen", round));
      end
      post(tb1);
      post(ta2);
      post(tb2);
      wait_idle(50000, "read order round");
      ro_armed[0] = 0;
      ro_armed[1] = 0;

      // Order within each ID
      if (ta2.t_done <= ta1.t_done) report_error($sformatf("read_order_ids: round %0d, ID 0x%02h bursts completed out of AR order", round, id_a));
      if (tb2.t_done <= tb1.t_done) report_error($sformatf("read_order_ids: round %0d, ID 0x%02h bursts completed out of AR order", round, id_b));

      // Across IDs, a burst whose data is in long before another's must not wait for it
      $display("[%0t] read_order_ids: round %0d, RD of A at %0d and of B at %0d, last R of A at %0d and of B at %0d (cycles)",
               $time, round, ro_rd_time[0], ro_rd_time[1], ta1.t_done / CLK_PS, tb1.t_done / CLK_PS);
      if (ro_rd_time[0] < 0 || ro_rd_time[1] < 0) begin
        report_error($sformatf("read_order_ids: round %0d, RD of A or B not seen on the DFI", round));
      end else if (ro_rd_time[0] > ro_rd_time[1] + RO_MARGIN) begin
        reached++;
        if (tb1.t_done > ta1.t_done) begin
          overtaken++;
          report_error($sformatf("read_order_ids: round %0d, ID 0x%02h read at cycle %0d returned after ID 0x%02h read at cycle %0d",
                                 round, id_b, ro_rd_time[1], id_a, ro_rd_time[0]));
        end
        if (tb2.t_done > ta1.t_done)
          report_error($sformatf("read_order_ids: round %0d, second ID 0x%02h burst waited for the delayed ID 0x%02h burst",
                                 round, id_b, id_a));
      end
    end
    $display("read_order_ids: A was delayed past B in %0d of %0d rounds, B waited for A in %0d", reached, RO_ROUNDS,
             overtaken);
    if (reached == 0) report_error("read_order_ids: A's read never issued well after B's, so the case was not reached");
  endtask
