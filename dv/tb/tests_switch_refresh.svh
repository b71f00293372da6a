  // Refresh during a switch's preparation

  // Refresh commands of each channel and the MRW of MR16 on channel 0, by the cycle in which they
  // show on the DFI, and the update requests that would add U to W. Recorded only in the tests
  // below.
  bit rz_on = 0;
  longint rz_ref_at[NC][$];
  bit rz_ref_ab[NC][$];
  longint rz_mr16_at[$];
  int rz_updates = 0;
  logic [NC-1:0] rz_phyupd_q = '0;
  logic [NC-1:0] rz_ctrlupd_q = '0;

  always @(posedge clk) begin
    if (rz_on && rst_n && init_done_seen)
      for (int c = 0; c < NC; c++) begin
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          if (cmd == CHN_CMD_REFAB || cmd == CHN_CMD_REFPB) begin
            rz_ref_at[c].push_back(cycle);
            rz_ref_ab[c].push_back(cmd == CHN_CMD_REFAB);
          end
          if (c == 0 && cmd == CHN_CMD_MRW && dfi_ma[ph*8+:8] == CHN_MR_FSP) rz_mr16_at.push_back(cycle);
        end
        if ((dfi_phyupd_req[c] === 1'b1 && !rz_phyupd_q[c]) || (dfi_ctrlupd_req[c] === 1'b1 && !rz_ctrlupd_q[c]))
          rz_updates++;
      end
    rz_phyupd_q <= dfi_phyupd_req;
    rz_ctrlupd_q <= dfi_ctrlupd_req;
  end

  // First MRW of MR16 on channel 0 at or after a cycle, waiting up to a bound for it
  task automatic rz_wait_mr16(longint from, int limit, output longint at);
    longint t0 = cycle;
    at = -1;
    while (cycle - t0 <= limit) begin
      foreach (rz_mr16_at[i])
        if (rz_mr16_at[i] >= from) begin
          at = rz_mr16_at[i];
          return;
        end
      @(posedge clk);
    end
  endtask

  // Refresh commands of a channel in a span of cycles, as text, and their count
  function automatic int rz_refs_in(int c, longint from, longint to, longint base, output string text);
    int n = 0;
    text = "";
    foreach (rz_ref_at[c][i])
      if (rz_ref_at[c][i] >= from && rz_ref_at[c][i] <= to) begin
        n++;
        if (n <= 6)
          text = {text, $sformatf(" %s at %0d", rz_ref_ab[c][i] ? "REFAB" : "REFPB", rz_ref_at[c][i] - base)};
      end
    if (n > 6) text = {text, $sformatf(" and %0d more", n - 6)};
    return n;
  endfunction

  // W of the Refresh section with X and U of 0, for a REFPB or for a REFAB with PER_BANK set:
  // 4 + max(ceil(max(tRAS, tRTP, tWRPRE)) + ceil(tRP) + 1, ceil(S))
  function automatic int rz_w(int rate, bit all_bank);
    int close_ck = chn_dv_pkg::tp(rate, CHN_TP_TRAS);
    int close;
    int spacing;
    if (chn_dv_pkg::tp(rate, CHN_TP_TRTP) > close_ck) close_ck = chn_dv_pkg::tp(rate, CHN_TP_TRTP);
    if (chn_dv_pkg::tp(rate, CHN_TP_TWRPRE) > close_ck) close_ck = chn_dv_pkg::tp(rate, CHN_TP_TWRPRE);
    close = watch_ck_cycles(rate, close_ck) + watch_tp_cycles(rate, all_bank ? CHN_TP_TRPAB : CHN_TP_TRPPB) + 1;
    spacing = watch_tp_cycles(rate, all_bank ? CHN_TP_TRFCPB : CHN_TP_TPBR2PBR);
    if (watch_tp_cycles(rate, CHN_TP_TRFMPB) > spacing) spacing = watch_tp_cycles(rate, CHN_TP_TRFMPB);
    if (watch_tp_cycles(rate, CHN_TP_TMRR) > spacing) spacing = watch_tp_cycles(rate, CHN_TP_TMRR);
    return 4 + (close > spacing ? close : spacing);
  endfunction

  // Clearing REF_CTRL.ENABLE during a switch's preparation. Saturating one-line traffic on every
  // port, per-bank refresh every 97 cycles with MR4 reads on, first with the README's DEBT_LIMIT
  // and CREDIT of 8, then with DEBT_LIMIT 3 and CREDIT 13. Each trial requests a switch and
  // writes REF_CTRL with ENABLE clear and PER_BANK and MR4_EN kept, so that the register file
  // takes the write a chosen 0 to 40 cycles after the first MRW of MR16 shows on the DFI. The
  // register file takes a write two to four cycles after the pclk edge that first samples PENABLE
  // high (the access edge), so the access edge is aimed three cycles before the chosen cycle. The
  // offsets of a setting are spread over the range in steps of 8. The write follows the MRW seen
  // on the DFI where the offset leaves time for the APB set-up, and is otherwise placed from the
  // median lead of that MRW after the SWITCH access seen so far, with up to ED_RETRIES more tries
  // where it misses the range.
  //
  // Each switch must complete within ED_SWITCH_BOUND cycles of the SWITCH access. That is the
  // test's own bound: the preparation takes well under 300 cycles with its refresh, a drain of
  // full active copies at one line per tRC takes under 2,400, and the blackout stays within
  // 64 + tXSR + relock, so a switch ends well under 3,000 cycles after its request. No refresh
  // command is picked from the cycle in which the write takes effect, at most four cycles after
  // the access edge, and a pick shows on the DFI two cycles later, so no REFAB or REFPB may show
  // more than ED_REF_LAST cycles after the access edge (one cycle after the write takes effect,
  // and one more for the count of the pclk edge), up to the write that sets ENABLE again once
  // the switch is over. With no refresh command from arming to the swap, the blackout runs from
  // the later of the end of the last data transfer and arming (the cycle before it, as the watch
  // counts), and CNT_BLACKOUT_MAX must match that figure. The watch holds the blackout to the
  // Frequency switch section's budget or bound, and the memory model checks every read.
  localparam int ED_TRIALS = 5;
  localparam int ED_OFFSET_MAX = 40;
  localparam int ED_OFFSET_STEP = 8;
  localparam int ED_TAKE_MIN = 2;
  localparam int ED_TAKE_MAX = 4;
  localparam int ED_REF_LAST = ED_TAKE_MAX + 1 + 1;
  localparam int ED_RETRIES = 3;
  localparam int ED_SWITCH_BOUND = 5000;
  localparam int ED_HOLD = 300;
  localparam int ED_LEAD_GUESS = 54;
  localparam int ED_SETTLE_MIN = 600;
  localparam int ED_SETTLE_MAX = 1000;
  localparam int ED_IN_RANGE_MIN = 4;

  task automatic test_switch_ref_disable_prep();
    string who = "switch_ref_disable_prep";
    int limits[2] = '{8 | (8 << 8), 3 | (13 << 8)};
    int targets[3] = '{CHN_RATE_3200, CHN_RATE_1600, CHN_RATE_6400};
    longint leads[$];
    longint lead = ED_LEAD_GUESS;
    longint call_to_access = 4;
    int in_range[2] = '{0, 0};
    int late_total = 0;
    int alone_checked = 0;
    int done_total = 0;
    longint done_max = 0;
    int n = 0;
    $display("[%0t] %s: REF_CTRL.ENABLE cleared 0 to %0d cycles after the first MRW of MR16 of a switch, saturating traffic",
             $time, who, ED_OFFSET_MAX);
    bring_up();
    set_traffic_knobs(0, 100, 32);
    corner_feed_on = 1;
    fork
      corner_feed(30, 8);
    join_none
    pclk_half_ps = PCLK_FAST_PS / 2;
    rz_on = 1;

    for (int s = 0; s < 2; s++) begin
      automatic int retries = 0;
      $display("[%0t] %s: DEBT_LIMIT %0d and CREDIT %0d", $time, who, limits[s] & 15, limits[s] >> 8);
      for (int i = 0; i < ED_TRIALS;) begin
        automatic int target = targets[n % 3];
        automatic int offset = i * ED_OFFSET_STEP + $urandom_range(0, ED_OFFSET_STEP - 1);
        automatic int switches_before;
        automatic longint t0;
        automatic longint access;
        automatic longint req_at;
        automatic longint access_at;
        automatic longint mr16;
        automatic longint done_at = -1;
        automatic longint enable_at;
        automatic longint first;
        automatic longint last;
        automatic bit hit;
        automatic bit [31:0] status;
        automatic string text;
        automatic int late = 0;
        if (i == ED_TRIALS - 1) offset = ED_OFFSET_MAX - $urandom_range(0, ED_OFFSET_STEP - 1);
        n++;

        // Let the debt build up under the traffic, then clear the counters
        wait_cycles($urandom_range(ED_SETTLE_MIN, ED_SETTLE_MAX));
        @(posedge pclk);
        t0 = cycle;
        ms_write(CHN_REG_CNT_CTRL, 32'h1, access);
        if (access >= t0) call_to_access = access - t0;

        // Request the switch, then clear ENABLE the chosen offset after the MRW of MR16
        switches_before = switches.size();
        $display("[%0t] %s: trial %0d, device debt %0d on channel 0, switch to rate code %0d, REF_CTRL write aimed to take effect %0d cycles after the first MRW of MR16",
                 $time, who, n, dev_debt(0), target, offset);
        request_switch(target);
        req_at = dl_req_edge;
        mr16 = -1;
        if (offset - 3 >= call_to_access + 2) begin
          rz_wait_mr16(req_at, 2000, mr16);
          if (mr16 < 0) begin
            report_error($sformatf("%s: trial %0d: no MRW of MR16 within 2000 cycles of the switch request", who, n));
            finish_test();
          end
          do @(posedge pclk); while (cycle + call_to_access < mr16 + offset - 3);
        end else begin
          do @(posedge pclk); while (cycle + call_to_access < req_at + lead + offset - 3);
        end
        ms_write(CHN_REG_REF_CTRL, 32'h6, access_at);
        if (mr16 < 0) rz_wait_mr16(req_at, 2000, mr16);
        if (mr16 < 0 || access_at < 0) begin
          report_error($sformatf("%s: trial %0d: no MRW of MR16 within 2000 cycles of the switch request, or no access edge of the REF_CTRL write",
                                 who, n));
          finish_test();
        end
        leads.push_back(mr16 - req_at);
        leads.sort();
        lead = leads[leads.size() / 2];
        first = access_at + ED_TAKE_MIN - mr16;
        last = access_at + ED_TAKE_MAX - mr16;
        hit = first >= 0 && last <= ED_OFFSET_MAX;
        if (hit) in_range[s]++;

        // The switch must complete
        while (1) begin
          u_apb.rd(CHN_REG_STATUS, status);
          if (!status[CHN_ST_SWITCH_BUSY] && status[CHN_ST_RATE+:2] == 2'(target)) begin
            done_at = cycle;
            break;
          end
          if (cycle - req_at > ED_SWITCH_BOUND) break;
        end
        if (done_at < 0) begin
          for (int c = 0; c < NC; c++) begin
            automatic int refs = rz_refs_in(c, access_at + ED_REF_LAST + 1, cycle, access_at, text);
            $display("  %s: channel %0d, %0d refresh commands after the write:%s", who, c, refs, text);
          end
          report_error($sformatf("%s: trial %0d: switch to rate code %0d not done %0d cycles after its request (STATUS 0x%08h), with REF_CTRL.ENABLE cleared %0d to %0d cycles after the first MRW of MR16 (access edge in cycle %0d, MRW in %0d)",
                                 who, n, target, cycle - req_at, status, first, last, access_at, mr16));
          finish_test();
        end
        done_total++;
        if (done_at - req_at > done_max) done_max = done_at - req_at;
        check_blackout_counter($sformatf("%s: trial %0d", who, n), switches_before);

        // Blackout from the data alone when no refresh command came from arming to the swap
        if (switches.size() > switches_before) begin
          automatic watch_switch_t sw = switches[$];
          automatic longint expect_start = max_of(sw.last_data, sw.t_arm - 1);
          automatic int refs_armed = 0;
          for (int c = 0; c < NC; c++) refs_armed += rz_refs_in(c, sw.t_arm, sw.t_swap, sw.t_arm, text);
          $display("MEASURED %s trial %0d: DEBT_LIMIT %0d, ENABLE cleared %0d to %0d cycles after the MRW of MR16 (aimed %0d), MRW %0d cycles after the request (%0d from a call to its access edge), armed +%0d and swapped +%0d after the access edge, done %0d cycles after the request, blackout %0d against %0d, counter %0d",
                   who, n, limits[s] & 15, first, last, offset, mr16 - req_at, call_to_access, sw.t_arm - access_at, sw.t_swap - access_at,
                   done_at - req_at, sw.blackout, sw.limit, sw.counter);
          if (refs_armed == 0) begin
            alone_checked++;
            if (sw.counter != sw.t_swap - expect_start)
              report_error($sformatf("%s: trial %0d: CNT_BLACKOUT_MAX %0d, but with no refresh command from arming to the swap the blackout runs from the data alone, %0d cycles (last data ends in cycle %0d, armed in %0d, swap in %0d)",
                                     who, n, sw.counter, sw.t_swap - expect_start, sw.last_data, sw.t_arm, sw.t_swap));
          end
          if (sw.blackout > sw.limit)
            report_error($sformatf("%s: trial %0d: blackout %0d cycles over its limit of %0d", who, n, sw.blackout, sw.limit));
        end else begin
          report_error($sformatf("%s: trial %0d: the watch closed no switch", who, n));
        end

        // Hold ENABLE clear a while under traffic, then check for refresh commands since the write
        wait_cycles(ED_HOLD);
        enable_at = cycle;
        for (int c = 0; c < NC; c++) begin
          automatic int refs = rz_refs_in(c, access_at + ED_REF_LAST + 1, enable_at, access_at, text);
          if (refs > 0) begin
            late++;
            report_error($sformatf("%s: trial %0d: channel %0d issued %0d refresh commands more than %0d cycles after the access edge of the REF_CTRL write that cleared ENABLE (cycles from that edge:%s)",
                                   who, n, c, refs, ED_REF_LAST, text));
          end
        end
        if (late > 0) late_total++;

        // Refresh on again, with the next setting's limits after the last trial of this one
        if (s == 0 && i == ED_TRIALS - 1) u_apb.wr(CHN_REG_REF_LIMITS, 32'(limits[1]));
        u_apb.wr(CHN_REG_REF_CTRL, 32'h7);
        for (int c = 0; c < NC; c++) begin
          rz_ref_at[c].delete();
          rz_ref_ab[c].delete();
        end
        rz_mr16_at.delete();

        // Try a trial that missed the range again, a few times
        if (hit || retries >= ED_RETRIES) i++;
        else begin
          retries++;
          $display("[%0t] %s: trial %0d missed the range, trying its offset again", $time, who, n);
        end
      end
    end

    pclk_half_ps = PCLK_PS / 2;
    corner_feed_on = 0;
    for (int p = 0; p < NP; p++) ports[p].cancel_queued();
    wait_idle(200000, "traffic after the switches");
    rz_on = 0;
    $display("MEASURED %s %0d of %0d switches done, longest %0d cycles from the request (bound %0d), %0d with refresh commands after the write, %0d blackouts checked from the data alone, writes taking effect 0 to %0d cycles after the MRW: %0d and %0d",
             who, done_total, n, done_max, ED_SWITCH_BOUND, late_total, alone_checked, ED_OFFSET_MAX, in_range[0],
             in_range[1]);
    for (int s = 0; s < 2; s++)
      if (in_range[s] < ED_IN_RANGE_MIN)
        report_error($sformatf("%s: only %0d writes with DEBT_LIMIT %0d took effect 0 to %0d cycles after the first MRW of MR16, %0d needed",
                               who, in_range[s], limits[s] & 15, ED_OFFSET_MAX, ED_IN_RANGE_MIN));
    if (alone_checked == 0) report_error($sformatf("%s: no switch ran without refresh from arming to the swap", who));
    ms_device_quiet(who);
  endtask

  // Urgent refresh at an urgent threshold of zero as a switch starts. Per-bank refresh with MR4
  // reads on, DEBT_LIMIT 3 and CREDIT 13, so that the urgent threshold of the nominal code,
  // DEBT_LIMIT - 3, is zero. REF_INTERVAL comes from +REF_INTERVAL or is drawn from 180 to 240
  // cycles, which keeps every switch rule. Saturating one-line traffic keeps refresh postponed,
  // so every interval end that takes the debt from -1 to 0 makes refresh urgent. Each trial
  // waits for the device model's debt on channel 0 to stand at -1 and places the switch request
  // so that its access edge comes a chosen -6 to 20 cycles before the model's next interval end.
  //
  // Over the whole run, for every interval end (by the device model's count) that makes refresh
  // urgent on a channel, the next REFPB or REFAB of the channel must show on the DFI within W
  // cycles of it, W from the Refresh section's formula with X and U of 0 (PD_EN is clear and
  // the test checks that no update window opens), at the rate of the interval end and of the
  // command. A refresh command that leaves the debt at or above the threshold starts a new
  // urgent refresh from that command. The device model's debt must never exceed DEBT_LIMIT, and
  // every switch must complete within UZ_SWITCH_BOUND cycles (the reasoning of ED_SWITCH_BOUND).
  // The case counts where an interval end takes a channel's debt from -1 to 0 from the cycle
  // after the SWITCH access edge to the first MRW of MR16, and no later than UZ_CASE_SPAN cycles
  // after that edge (the least lead of that MRW: a cycle to wake, 36 to load the timing set and
  // two to count the room). The test fails if the case never occurs.
  localparam int UZ_LIMIT = 3;
  localparam int UZ_CREDIT = 13;
  localparam int UZ_TRIALS = 6;
  localparam int UZ_AIM_MIN = -6;
  localparam int UZ_AIM_MAX = 20;
  localparam int UZ_SWITCH_BOUND = 5000;
  localparam int UZ_CASE_SPAN = 40;
  localparam int UZ_WARM_INTERVALS = 12;

  bit uz_on = 0;
  int uz_owed_q[NC];
  longint uz_open_at[NC];
  int uz_open_debt[NC];
  int uz_open_rate[NC];
  bit uz_open_flagged[NC];
  longint uz_last_ref[NC];
  bit uz_over[NC];

  // Urgent refreshes: channel, start, debt then, REF command and wait
  typedef struct {
    int ch;
    longint start;
    int debt;
    bit by_tick;
    longint ref_at;
    bit all_bank;
    int bound;
  } uz_event_t;
  uz_event_t uz_events[$];
  int uz_open_index[NC];
  int uz_late = 0;
  int uz_checked = 0;
  longint uz_wait_max = -1;
  longint uz_wait_min = -1;
  int uz_over_count = 0;
  int uz_debt_max = -99;
  int uz_w_max = 0;

  initial
    for (int c = 0; c < NC; c++) begin
      uz_owed_q[c] = 0;
      uz_open_at[c] = -1;
      uz_open_index[c] = -1;
      uz_last_ref[c] = -1;
      uz_over[c] = 0;
    end

  // What made a refresh urgent, for the messages
  function automatic string uz_cause(bit by_tick);
    if (by_tick) return "interval end";
    return "refresh command";
  endfunction

  // Debt at which refresh is urgent on a channel, from the Refresh section's table with
  // PER_BANK and MR4_EN set, the higher over the code in use and the one being applied
  function automatic int uz_threshold(int c);
    int t0 = (watch_code(c, 0) & 7) >= 4 ? UZ_LIMIT - 2 : UZ_LIMIT - 3;
    int t1 = (watch_code(c, 1) & 7) >= 4 ? UZ_LIMIT - 2 : UZ_LIMIT - 3;
    return t0 > t1 ? t0 : t1;
  endfunction

  always @(posedge clk) begin
    if (uz_on && rst_n && init_done_seen)
      for (int c = 0; c < NC; c++) begin
        automatic int owed = dev_owed(c);
        automatic int debt = dev_debt(c);
        automatic int thr = uz_threshold(c);
        automatic bit tick = owed > uz_owed_q[c];
        automatic bit ref_cmd = 0;
        automatic bit ab = 0;
        automatic int rate = watch_rate(c);
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          if (cmd == CHN_CMD_REFAB || cmd == CHN_CMD_REFPB) begin
            ref_cmd = 1;
            ab = (cmd == CHN_CMD_REFAB);
          end
        end

        // Close the open urgent refresh at the next refresh command
        if (ref_cmd) begin
          if (uz_open_at[c] >= 0) begin
            automatic longint wait_cycles_of = cycle - uz_open_at[c];
            automatic int w = rz_w(uz_open_rate[c], ab);
            if (rz_w(rate, ab) > w) w = rz_w(rate, ab);
            uz_events[uz_open_index[c]].ref_at = cycle;
            uz_events[uz_open_index[c]].all_bank = ab;
            uz_events[uz_open_index[c]].bound = w;
            uz_checked++;
            if (uz_wait_max < 0 || wait_cycles_of > uz_wait_max) uz_wait_max = wait_cycles_of;
            if (uz_wait_min < 0 || wait_cycles_of < uz_wait_min) uz_wait_min = wait_cycles_of;
            if (wait_cycles_of > w && !uz_open_flagged[c]) begin
              uz_late++;
              report_error($sformatf("switch_urgent_zero: ch%0d %s in cycle %0d, %0d cycles after the %s in cycle %0d that made refresh urgent at a debt of %0d (threshold %0d), over W of %0d",
                                     c, ab ? "REFAB" : "REFPB", cycle, wait_cycles_of,
                                     uz_cause(uz_events[uz_open_index[c]].by_tick),
                                     uz_open_at[c], uz_open_debt[c], thr, w));
            end
          end
          uz_open_at[c] = -1;
          uz_last_ref[c] = cycle;
        end else if (uz_open_at[c] < 0 && debt >= thr && (tick || (uz_last_ref[c] >= 0 && cycle == uz_last_ref[c] + 3))) begin
          // An interval end makes refresh urgent, or a refresh command left the debt at the threshold
          automatic uz_event_t e;
          e.ch = c;
          e.start = tick ? cycle : uz_last_ref[c];
          e.debt = debt;
          e.by_tick = tick;
          e.ref_at = -1;
          e.all_bank = 0;
          e.bound = 0;
          uz_events.push_back(e);
          uz_open_index[c] = uz_events.size() - 1;
          uz_open_at[c] = e.start;
          uz_open_debt[c] = debt;
          uz_open_rate[c] = rate;
          uz_open_flagged[c] = 0;
        end

        // The debt fell below the threshold without a refresh command: an interval taken back at
        // self-refresh entry, or a command of the cycles before that the model had not yet counted
        if (!ref_cmd && uz_open_at[c] >= 0 && debt < thr) begin
          uz_events[uz_open_index[c]].ref_at = -2;
          uz_open_at[c] = -1;
        end

        // No refresh command within the largest W of any rate and command
        if (uz_open_at[c] >= 0 && !uz_open_flagged[c] && cycle - uz_open_at[c] > uz_w_max) begin
          uz_open_flagged[c] = 1;
          uz_late++;
          report_error($sformatf("switch_urgent_zero: ch%0d no refresh command %0d cycles after the %s in cycle %0d that made refresh urgent at a debt of %0d (threshold %0d), past W of %0d, device debt now %0d",
                                 c, cycle - uz_open_at[c], uz_cause(uz_events[uz_open_index[c]].by_tick),
                                 uz_open_at[c], uz_open_debt[c], thr, uz_w_max, debt));
        end

        // The debt within DEBT_LIMIT
        if (debt > uz_debt_max) uz_debt_max = debt;
        if (debt > UZ_LIMIT && !uz_over[c]) begin
          uz_over_count++;
          report_error($sformatf("switch_urgent_zero: ch%0d device debt %0d in cycle %0d, above DEBT_LIMIT %0d", c, debt,
                                 cycle, UZ_LIMIT));
        end
        uz_over[c] = debt > UZ_LIMIT;
        uz_owed_q[c] = owed;
      end
    else
      for (int c = 0; c < NC; c++) uz_owed_q[c] = dev_owed(c);
  end

  task automatic test_switch_urgent_zero();
    string who = "switch_urgent_zero";
    int interval;
    int trials = UZ_TRIALS;
    int targets[3] = '{CHN_RATE_3200, CHN_RATE_1600, CHN_RATE_6400};
    int cases = 0;
    int case_trials = 0;
    int done_total = 0;
    longint done_max = 0;
    longint apb_latency;
    longint t_call;
    if (!$value$plusargs("REF_INTERVAL=%d", interval)) interval = $urandom_range(180, 240);
    void'($value$plusargs("TRIALS=%d", trials));
    $display("[%0t] %s: per-bank refresh every %0d cycles, MR4 reads on, DEBT_LIMIT %0d, CREDIT %0d, %0d switches aimed at an urgent interval end",
             $time, who, interval, UZ_LIMIT, UZ_CREDIT, trials);

    // W of each rate, and the Refresh section's programming rules at this interval
    chn_dv_pkg::ensure_sets();
    for (int r = 0; r < 3; r++) begin
      $display("%s: rate code %0d, W_PB %0d, W_AB %0d cycles", who, r, rz_w(r, 0), rz_w(r, 1));
      if (rz_w(r, 0) > uz_w_max) uz_w_max = rz_w(r, 0);
      if (rz_w(r, 1) > uz_w_max) uz_w_max = rz_w(r, 1);
      if (rz_w(r, 0) >= interval) report_error($sformatf("%s: REF_INTERVAL %0d breaks W_PB < REF_INTERVAL", who, interval));
      if (rz_w(r, 1) > 3 * (interval / 4))
        report_error($sformatf("%s: REF_INTERVAL %0d breaks W_AB <= 3 x floor(REF_INTERVAL / 4)", who, interval));
      if (13 * (interval / 4) <= watch_tp_cycles(r, CHN_TP_TRFCAB))
        report_error($sformatf("%s: REF_INTERVAL %0d breaks 13 x REF_INTERVAL / 4 > ceil(tRFCab)", who, interval));
    end

    program_profiles();
    program_map();
    program_settings(1, 1, 0, 0);
    u_apb.wr(CHN_REG_REF_INTERVAL, 32'(interval));
    u_apb.wr(CHN_REG_REF_LIMITS, 32'(UZ_LIMIT | (UZ_CREDIT << 8)));
    start_init();
    wait_init_done();
    set_traffic_knobs(0, 100, 32);
    uz_on = 1;
    rz_on = 1;
    corner_feed_on = 1;
    fork
      corner_feed(30, 8);
    join_none
    pclk_half_ps = PCLK_FAST_PS / 2;
    wait_cycles(UZ_WARM_INTERVALS * interval);
    $display("[%0t] %s: %0d urgent refreshes checked under traffic before the first switch, waits %0d to %0d cycles",
             $time, who, uz_checked, uz_wait_min, uz_wait_max);

    for (int i = 0; i < trials; i++) begin
      automatic int target = targets[i % 3];
      automatic int aim = $urandom_range(0, UZ_AIM_MAX - UZ_AIM_MIN) + UZ_AIM_MIN;
      automatic int switches_before;
      automatic int events_before = uz_events.size();
      automatic longint tick;
      automatic longint req_at;
      automatic longint mr16;
      automatic longint t0 = cycle;
      automatic bit [31:0] status;
      automatic int hits = 0;

      // Latency from a pclk edge to the access edge
      @(posedge pclk);
      t_call = cycle;
      u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
      apb_latency = apb_access_at - t_call;

      // Debt of -1 on channel 0 after a few intervals with urgent refresh under traffic, with its
      // next interval end far enough ahead to aim at
      while (dev_debt(0) < -1 && cycle - t0 < 40 * interval) @(posedge clk);
      wait_cycles($urandom_range(1, 3) * interval);
      while (!(dev_debt(0) == -1 && dev_next_tick(0) > aim + apb_latency + 6) && cycle - t0 < 40 * interval)
        @(posedge clk);
      if (cycle - t0 >= 40 * interval) begin
        report_error($sformatf("%s: trial %0d: channel 0 never stood at a debt of -1 before an interval end in %0d cycles (debt %0d)",
                               who, i, 40 * interval, dev_debt(0)));
        break;
      end
      tick = cycle + longint'(dev_next_tick(0));

      // Request so that the access edge comes aim cycles before the interval end
      do @(posedge pclk); while (cycle + apb_latency < tick - aim);
      switches_before = switches.size();
      request_switch(target);
      req_at = dl_req_edge;
      $display("[%0t] %s: trial %0d, request to rate code %0d with its access edge in cycle %0d, device interval end planned in %0d (%0d after it, %0d aimed)",
               $time, who, i, target, req_at, tick, tick - req_at, aim);
      rz_wait_mr16(req_at, 2000, mr16);

      // The switch must complete
      while (1) begin
        u_apb.rd(CHN_REG_STATUS, status);
        if (!status[CHN_ST_SWITCH_BUSY] && status[CHN_ST_RATE+:2] == 2'(target)) break;
        if (cycle - req_at > UZ_SWITCH_BOUND) begin
          report_error($sformatf("%s: trial %0d: switch to rate code %0d not done %0d cycles after its request (STATUS 0x%08h)",
                                 who, i, target, cycle - req_at, status));
          finish_test();
        end
      end
      done_total++;
      if (cycle - req_at > done_max) done_max = cycle - req_at;
      check_blackout_counter($sformatf("%s: trial %0d", who, i), switches_before);

      // The case: an interval end that took a channel's debt from -1 to 0 as the switch started
      for (int k = events_before; k < uz_events.size(); k++) begin
        automatic uz_event_t e = uz_events[k];
        automatic string outcome = "no refresh command yet";
        if (e.ref_at >= 0)
          outcome = $sformatf("%s %0d cycles after it (W %0d)", e.all_bank ? "REFAB" : "REFPB", e.ref_at - e.start, e.bound);
        if (e.ref_at == -2) outcome = "the debt fell back without a refresh command";
        if (e.by_tick && e.debt == 0 && e.start > req_at && e.start <= req_at + UZ_CASE_SPAN && (mr16 < 0 || e.start <= mr16)) begin
          hits++;
          $display("MEASURED %s trial %0d: ch%0d interval end %0d cycles after the SWITCH access (MRW of MR16 +%0d) took the debt to 0, %s",
                   who, i, e.ch, e.start - req_at, mr16 - req_at, outcome);
        end
      end
      cases += hits;
      if (hits > 0) case_trials++;
      $display("[%0t] %s: trial %0d done, %0d interval ends took the debt to 0 as the switch started", $time, who, i, hits);
    end

    pclk_half_ps = PCLK_PS / 2;
    corner_feed_on = 0;
    for (int p = 0; p < NP; p++) ports[p].cancel_queued();
    wait_idle(200000, "traffic after the switches");
    uz_on = 0;
    rz_on = 0;
    $display("MEASURED %s %0d urgent refreshes checked against W, %0d late, waits %0d to %0d cycles, device debt at most %0d (DEBT_LIMIT %0d), %0d switches done, longest %0d cycles (bound %0d)",
             who, uz_checked, uz_late, uz_wait_min, uz_wait_max, uz_debt_max, UZ_LIMIT, done_total, done_max,
             UZ_SWITCH_BOUND);
    $display("MEASURED %s the case occurred %0d times in %0d of %0d trials", who, cases, case_trials, trials);
    if (cases == 0)
      report_error($sformatf("%s: no interval end took the debt to 0 as a switch started, so the case was not reached", who));
    if (uz_checked == 0) report_error($sformatf("%s: no urgent refresh was checked", who));
    if (rz_updates > 0)
      report_error($sformatf("%s: %0d update windows were requested, so W would need its U term", who, rz_updates));
    ms_device_quiet(who);
  endtask
