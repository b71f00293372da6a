  // Urgent REFAB wait and MR4 reads against update windows

  // W of the Refresh section for a REFAB with PER_BANK set, in cycles, with the power-down and
  // update terms given
  function automatic int uw_w_ab(int rate, int x, int u);
    int close_ck = chn_dv_pkg::tp(rate, CHN_TP_TRAS);
    int spacing_ck = chn_dv_pkg::tp(rate, CHN_TP_TRFCPB);
    int close;
    if (chn_dv_pkg::tp(rate, CHN_TP_TRTP) > close_ck) close_ck = chn_dv_pkg::tp(rate, CHN_TP_TRTP);
    if (chn_dv_pkg::tp(rate, CHN_TP_TWRPRE) > close_ck) close_ck = chn_dv_pkg::tp(rate, CHN_TP_TWRPRE);
    if (chn_dv_pkg::tp(rate, CHN_TP_TRFMPB) > spacing_ck) spacing_ck = chn_dv_pkg::tp(rate, CHN_TP_TRFMPB);
    if (chn_dv_pkg::tp(rate, CHN_TP_TMRR) > spacing_ck) spacing_ck = chn_dv_pkg::tp(rate, CHN_TP_TMRR);
    close = watch_ck_cycles(rate, close_ck) + watch_tp_cycles(rate, CHN_TP_TRPAB) + 1;
    return 4 + x + u + (close > watch_ck_cycles(rate, spacing_ck) ? close : watch_ck_cycles(rate, spacing_ck));
  endfunction

  // Debt at which the per-bank fallback REFAB is urgent with MR4 reads on: DEBT_LIMIT - 2 at
  // codes 100 to 111, above DEBT_LIMIT - 3 at the nominal code and slower
  function automatic int uw_refab_level(int code);
    int limit = int'(snoop_ref_limits[3:0]);
    if ((code & 7) >= 4) return limit - 2;
    return limit - 3 + 1;
  endfunction

  // The device model counts a command when it shows on the DFI, one cycle after the controller
  // issues it, and ends its intervals in the controller's cycles, so every check below allows
  // that one cycle and no more
  localparam int UW_DFI_LAG = 1;
  localparam int UW_SLACK = UW_DFI_LAG;

  // A REFAB with PER_BANK set lowers the debt by 16, so an urgent one leaves it at DEBT_LIMIT - 18
  // at the least
  localparam int UW_FLOOR_BELOW_LIMIT = 18;

  // An aimed MR4 read returns the nominal code with its data due 1 to UW_AIM_SPAN cycles after the
  // interval end that makes the REFAB urgent at code 100. No REFAB can issue that soon, because
  // its PREA and tRPab alone take longer, so the nominal code always applies while it waits.
  localparam int UW_AIM_SPAN = 8;
  localparam int UW_MR4_APPLY = 3;
  localparam int UW_MR4_INTERVAL = 30;
  localparam int UW_AIM_MR4_INTERVAL = 16;
  localparam int UW_FAST_CYCLES = 4000;
  localparam int UW_MIXED_CYCLES = 9000;

  bit uw_on = 0;
  bit uw_aim_on = 0;
  int uw_limit = 8;
  longint uw_urgent_since[NC];
  int uw_urgent_code[NC];
  bit uw_served[NC];
  int uw_over_run[NC];
  int uw_under_run[NC];
  int uw_debt_max[NC];
  int uw_debt_min[NC];
  int uw_latency[NC][2];
  longint uw_mrr_now[NC];
  int uw_mrr_phase[NC];
  longint uw_code_at_q[NC];
  bit uw_aimed[NC];
  bit uw_hold_nominal[NC];
  int uw_code_q[NC];
  longint uw_nominal_from[NC];

  // Results
  int uw_checked[NC];
  int uw_late[NC];
  int uw_wait_max[NC];
  int uw_wait_min[NC];
  int uw_early[NC];
  int uw_block_faults = 0;
  int uw_access_last = -100;
  int uw_over_events = 0;
  int uw_under_events = 0;
  int uw_aims = 0;
  int uw_fast_refab = 0;
  int uw_nominal_wait = 0;
  int uw_nominal_tick = 0;
  int uw_nominal_wait_max = 0;

  initial
    for (int c = 0; c < NC; c++) begin
      uw_urgent_since[c] = -1;
      uw_urgent_code[c] = 3;
      uw_served[c] = 0;
      uw_over_run[c] = 0;
      uw_under_run[c] = 0;
      uw_debt_max[c] = -100;
      uw_debt_min[c] = 100;
      uw_latency[c][0] = -1;
      uw_latency[c][1] = -1;
      uw_mrr_now[c] = -1;
      uw_mrr_phase[c] = 0;
      uw_code_at_q[c] = -1;
      uw_aimed[c] = 0;
      uw_hold_nominal[c] = 0;
      uw_code_q[c] = 3;
      uw_nominal_from[c] = -1;
      uw_checked[c] = 0;
      uw_late[c] = 0;
      uw_wait_max[c] = 0;
      uw_wait_min[c] = 1_000_000;
      uw_early[c] = 0;
    end

  // Everything is sampled on the falling edge, between the device model's steps, in the device
  // model's cycles. A command on the DFI now is taken by the device model in the next cycle.
  always @(negedge clk) begin
    if (uw_on && rst_n && init_done_seen) begin
      for (int c = 0; c < NC; c++) begin
        automatic longint now = ma_now(c);
        automatic int debt = watch_debt(c);
        automatic int code = watch_code(c, 0);
        automatic longint code_at = ma_code_at(c);
        automatic int level = uw_refab_level(code);
        automatic int floor_debt = uw_limit - UW_FLOOR_BELOW_LIMIT;

        // Debt within DEBT_LIMIT and no lower than an urgent REFAB may take it
        if (debt > uw_debt_max[c]) uw_debt_max[c] = debt;
        if (debt < uw_debt_min[c]) uw_debt_min[c] = debt;
        uw_over_run[c] = (debt > uw_limit) ? uw_over_run[c] + 1 : 0;
        if (uw_over_run[c] == UW_SLACK + 1) begin
          uw_over_events++;
          report_error($sformatf("refab_urgent_wait: ch%0d refresh debt %0d above DEBT_LIMIT %0d for more than %0d cycles, from device cycle %0d",
                                 c, debt, uw_limit, UW_SLACK, now - UW_SLACK));
        end
        uw_under_run[c] = (debt < floor_debt) ? uw_under_run[c] + 1 : 0;
        if (uw_under_run[c] == UW_SLACK + 1) begin
          uw_under_events++;
          report_error($sformatf("refab_urgent_wait: ch%0d refresh debt %0d below DEBT_LIMIT - %0d = %0d for more than %0d cycles, from device cycle %0d",
                                 c, debt, UW_FLOOR_BELOW_LIMIT, floor_debt, UW_SLACK, now - UW_SLACK));
        end

        // Track the nominal code in force
        if (code != uw_code_q[c]) begin
          uw_nominal_from[c] = ((code & 7) == 3) ? now : -1;
          uw_code_q[c] = code;
        end

        // The interval end that takes the debt to the REFAB's urgent level
        if (debt >= level) begin
          if (uw_urgent_since[c] < 0) begin
            uw_urgent_since[c] = now;
            uw_urgent_code[c] = code;
            uw_served[c] = 0;
          end
        end else uw_urgent_since[c] = -1;

        // Latency of MR4 data, learned per phase from the reads before
        if (code_at != uw_code_at_q[c] && code_at >= 0 && code_at <= now + UW_MR4_APPLY + 1 && uw_mrr_now[c] >= 0) begin
          automatic longint data = code_at - UW_MR4_APPLY;
          if (uw_latency[c][uw_mrr_phase[c]] < 0) begin
            uw_latency[c][uw_mrr_phase[c]] = int'(data - uw_mrr_now[c]);
            $display("[%0t] refab_urgent_wait: ch%0d MR4 data %0d cycles after its MRR on phase %0d", $time, c,
                     uw_latency[c][uw_mrr_phase[c]], uw_mrr_phase[c]);
          end
          if (uw_aimed[c])
            $display("[%0t] refab_urgent_wait: ch%0d aimed nominal code applies in device cycle %0d", $time, c, code_at);
          uw_aimed[c] = 0;
          uw_mrr_now[c] = -1;
        end
        uw_code_at_q[c] = code_at;

        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          automatic longint at = now + 1;

          // The REF command of the urgent REFAB within W_AB of the interval end
          if (cmd == CHN_CMD_REFAB) begin
            if (uw_urgent_since[c] >= 0 && !uw_served[c]) begin
              automatic int wait_cycles = int'(at - uw_urgent_since[c]);
              automatic int w = uw_w_ab(watch_rate(c), 0, 0);
              automatic bit at_nominal = (code & 7) == 3;
              uw_served[c] = 1;
              uw_checked[c]++;
              if (wait_cycles > uw_wait_max[c]) uw_wait_max[c] = wait_cycles;
              if (wait_cycles < uw_wait_min[c]) uw_wait_min[c] = wait_cycles;
              if ((uw_urgent_code[c] & 7) >= 4 && !at_nominal) uw_fast_refab++;
              if ((uw_urgent_code[c] & 7) >= 4 && at_nominal) begin
                uw_nominal_wait++;
                if (at - uw_nominal_from[c] > uw_nominal_wait_max) uw_nominal_wait_max = int'(at - uw_nominal_from[c]);
              end
              if ((uw_urgent_code[c] & 7) == 3) uw_nominal_tick++;
              $display("[%0t] refab_urgent_wait: ch%0d REFAB in device cycle %0d, %0d cycles after the interval end at %0d that made it urgent at code %0d, code %0d now, debt %0d, W_AB %0d",
                       $time, c, at, wait_cycles, uw_urgent_since[c], uw_urgent_code[c], code, debt, w);
              if (wait_cycles > w + UW_SLACK) begin
                uw_late[c]++;
                report_error($sformatf("refab_urgent_wait: ch%0d REFAB in device cycle %0d, %0d cycles after the interval end at %0d that took the debt to %0d (urgent at code %0d), beyond W_AB of %0d cycles and %0d for the DFI",
                                       c, at, wait_cycles, uw_urgent_since[c], level, uw_urgent_code[c], w, UW_SLACK));
              end
            end else if (uw_urgent_since[c] < 0) begin
              uw_early[c]++;
              $display("[%0t] refab_urgent_wait: ch%0d REFAB in device cycle %0d at device debt %0d, below the urgent level %0d, not timed",
                       $time, c, at, debt, level);
            end
            uw_hold_nominal[c] = 0;
          end

          // No ACT, RD or WR from the cycle after the interval end up to the REFAB
          if ((cmd == CHN_CMD_ACT || cmd == CHN_CMD_RD || cmd == CHN_CMD_WR) && uw_urgent_since[c] >= 0 && !uw_served[c]) begin
            if (int'(at - uw_urgent_since[c]) > uw_access_last) uw_access_last = int'(at - uw_urgent_since[c]);
            if (at > uw_urgent_since[c] + UW_SLACK) begin
              uw_block_faults++;
              report_error($sformatf("refab_urgent_wait: ch%0d %s in device cycle %0d, %0d cycles after the interval end at %0d that made the REFAB urgent",
                                     c, chn_dv_pkg::cmd_name(cmd), at, at - uw_urgent_since[c], uw_urgent_since[c]));
            end
          end

          // Code of each MR4 read: 100, or the nominal code for a read aimed just after the
          // interval end that makes the REFAB urgent, and on until that REFAB has issued
          if (cmd == CHN_CMD_MRR && dfi_ma[(c*2+ph)*8+:8] == CHN_MR_REFRESH) begin
            automatic bit aim = 0;
            uw_mrr_now[c] = at;
            uw_mrr_phase[c] = ph;
            if (uw_aim_on && !uw_hold_nominal[c] && uw_latency[c][ph] >= 0 && (code & 7) == 4 &&
                (watch_code(c, 1) & 7) == 4 && debt == uw_refab_level(4) - 1) begin
              automatic longint next_tick = now + longint'(dev_next_tick(c));
              automatic longint apply = at + longint'(uw_latency[c][ph]) + UW_MR4_APPLY;
              aim = apply > next_tick && apply - next_tick <= UW_AIM_SPAN;
            end
            if (aim) begin
              uw_aims++;
              uw_aimed[c] = 1;
              uw_hold_nominal[c] = 1;
            end
            ma_set_code(c, (uw_aim_on && uw_hold_nominal[c]) ? 3 : 4);
          end
        end
      end
    end
  end

  // Per-bank refresh with the README's settings and MR4 reads every 30 cycles under saturating
  // one-line traffic from every port. The device reports MR4 code 100 throughout the first phase.
  // In the second it reports the nominal code for reads whose data comes just after the interval
  // end that makes a REFAB urgent, and on until that REFAB, and code 100 otherwise. The PHY model
  // returns read data a fixed number of cycles after the enable (+PHY_RD_DELAY) so that the
  // latency of the MR4 data can be learned.
  task automatic test_refab_urgent_wait();
    string who = "refab_urgent_wait";
    $display("[%0t] %s: per-bank refresh, MR4 reads every %0d cycles, code 100 then code 100 with aimed nominal codes",
             $time, who, UW_MR4_INTERVAL);
    bring_up(1, 1, 0, 0);
    uw_limit = int'(snoop_ref_limits[3:0]);
    for (int r = 0; r < 3; r++)
      $display("%s: rate code %0d, W_AB %0d cycles with X and U of 0", who, r, uw_w_ab(r, 0, 0));
    u_apb.wr(CHN_REG_MR4_INTERVAL, 32'(UW_MR4_INTERVAL));
    for (int c = 0; c < NC; c++) ma_set_code(c, 4);
    set_traffic_knobs(0, 100, 16);
    rd_count_on = 1;
    corner_feed_on = 1;
    fork
      corner_feed(40, 8);
    join_none

    // Code 100 throughout
    uw_on = 1;
    wait_cycles(UW_FAST_CYCLES);
    $display("[%0t] %s: code 100 phase done, %0d REFAB timed on channel 0, most %0d cycles after the urgent interval end",
             $time, who, uw_checked[0], uw_wait_max[0]);
    for (int c = 0; c < NC; c++)
      if (uw_checked[c] == 0)
        report_error($sformatf("%s: no urgent REFAB on channel %0d at code 100 in %0d cycles", who, c, UW_FAST_CYCLES));

    // Nominal code aimed at urgent REFABs, with MR4 reads close enough that about one read in three
    // approaches of the debt to the urgent level can be aimed
    u_apb.wr(CHN_REG_MR4_INTERVAL, 32'(UW_AIM_MR4_INTERVAL));
    uw_aim_on = 1;
    wait_cycles(UW_MIXED_CYCLES);
    uw_aim_on = 0;
    uw_on = 0;
    for (int c = 0; c < NC; c++) ma_set_code(c, 3);
    corner_feed_on = 0;
    wait_idle(200000, "traffic after the phases");
    rd_count_on = 0;

    for (int c = 0; c < NC; c++)
      $display("MEASURED %s ch%0d %0d urgent REFAB timed, %0d to %0d cycles after their interval end, %0d past W_AB, %0d below the urgent level, debt %0d to %0d",
               who, c, uw_checked[c], uw_checked[c] > 0 ? uw_wait_min[c] : 0, uw_wait_max[c], uw_late[c], uw_early[c],
               uw_debt_min[c], uw_debt_max[c]);
    $display("MEASURED %s %0d REFAB urgent and issued at code 100, %0d urgent at code 100 and issued at the nominal code (%0d reads aimed, nominal for up to %0d cycles before the REFAB), %0d urgent at a nominal interval end",
             who, uw_fast_refab, uw_nominal_wait, uw_aims, uw_nominal_wait_max, uw_nominal_tick);
    $display("MEASURED %s %0d ACT, RD or WR to the blocked banks, the last %0d cycles after the interval end, %0d times above DEBT_LIMIT, %0d times below DEBT_LIMIT - %0d",
             who, uw_block_faults, uw_access_last, uw_over_events, uw_under_events, UW_FLOOR_BELOW_LIMIT);
    if (uw_nominal_wait == 0)
      report_error($sformatf("%s: no REFAB made urgent at code 100 issued after the nominal code applied (%0d reads aimed), so the nominal case was not reached",
                             who, uw_aims));
    rd_check_counts(who, uw_limit, int'(snoop_ref_limits[11:8]));
  endtask

  // MR4 reads in flight against PHY-update windows, controller updates and power-down

  localparam int UM_TRIALS = 6;
  localparam int UM_BUSY_CYCLES = 1500;
  localparam int UM_IDLE_CYCLES = 800;
  localparam int UM_PHYUPD_INTERVAL = 100;
  localparam int UM_HOLD_MIN = 58;
  localparam int UM_HOLD_MAX = 93;
  localparam int UM_AIM_HOLD_MIN = 88;
  localparam int UM_WINDOW_MIN = 60;
  localparam int UM_WINDOW_MAX = 95;
  localparam int UM_CTRLUPD = 700;
  localparam int UM_PD_IDLE = 8;
  localparam int UM_AIM_LAG = 6;
  localparam int UM_NEAR = 24;
  localparam int UM_MR4_APPLY = 3;

  bit um_on = 0;
  int um_limit = 8;
  longint um_flight_from[NC];
  longint um_flight_to[NC];
  longint um_code_at_q[NC];
  bit um_mrr_wait[NC];
  bit um_ack_q[NC];
  bit um_ctrl_q[NC];
  longint um_ack_rise[NC];
  int um_aim_wait[NC];
  int um_code_q[NC];
  longint um_fast_at[NC];
  int um_over_run[NC];
  int um_debt_max[NC];
  bit um_aimed_window[NC];
  longint um_watch_until[NC];
  int um_watch_debt[NC];
  int um_grant_debt[NC];
  int um_watch_code[NC];
  longint um_watch_grant[NC];
  int um_watch_grant_debt[NC];
  longint um_req_rise[NC];
  bit um_req_q[NC];
  bit um_aim_on = 0;
  bit um_trace = 0;

  // Results
  int um_reads = 0;
  int um_aims = 0;
  int um_faults = 0;
  int um_ack_rises = 0;
  int um_ctrl_rises = 0;
  int um_pdes = 0;
  int um_close_events = 0;
  int um_fast_codes = 0;
  int um_risky_open = 0;
  int um_risky_req = 0;
  int um_risky_before = 0;
  int um_over_events = 0;
  int um_over_longest = 0;
  int um_window_min = 1_000_000;
  int um_window_max = 0;
  int um_windows = 0;
  int um_hold_max = 0;

  initial
    for (int c = 0; c < NC; c++) begin
      um_flight_from[c] = -1;
      um_flight_to[c] = -1;
      um_code_at_q[c] = -1;
      um_mrr_wait[c] = 0;
      um_ack_q[c] = 0;
      um_ctrl_q[c] = 0;
      um_ack_rise[c] = -1;
      um_aim_wait[c] = -1;
      um_code_q[c] = 3;
      um_fast_at[c] = -1_000_000;
      um_over_run[c] = 0;
      um_debt_max[c] = -100;
      um_aimed_window[c] = 0;
      um_watch_until[c] = -1;
      um_watch_debt[c] = 0;
      um_grant_debt[c] = 0;
      um_watch_code[c] = 3;
      um_watch_grant[c] = -1;
      um_watch_grant_debt[c] = 0;
      um_req_rise[c] = -1;
      um_req_q[c] = 0;
    end

  // Shift of the refresh interval for an MR4 code, larger for a faster rate
  function automatic int um_speed(int code);
    case (code & 7)
      0, 1: return -2;
      2: return -1;
      3: return 0;
      4: return 1;
      default: return 2;
    endcase
  endfunction

  // An aimed window is one of the longest of the input
  function automatic void um_request_update(int c);
    if (c == 0) begin
      g_ch[0].u_phy.set_phyupd_window(UM_AIM_HOLD_MIN, UM_HOLD_MAX);
      g_ch[0].u_phy.request_phyupd();
    end else begin
      g_ch[NC-1].u_phy.set_phyupd_window(UM_AIM_HOLD_MIN, UM_HOLD_MAX);
      g_ch[NC-1].u_phy.request_phyupd();
    end
  endfunction

  function automatic void um_set_phyupd(int interval);
    g_ch[0].u_phy.set_phyupd(interval);
    g_ch[NC-1].u_phy.set_phyupd(interval);
  endfunction

  function automatic void um_window_range(int c);
    if (c == 0) g_ch[0].u_phy.set_phyupd_window(UM_HOLD_MIN, UM_HOLD_MAX);
    else g_ch[NC-1].u_phy.set_phyupd_window(UM_HOLD_MIN, UM_HOLD_MAX);
  endfunction

  function automatic bit um_in_flight(int c, longint at);
    return um_flight_from[c] >= 0 && at >= um_flight_from[c] && (um_flight_to[c] < 0 || at <= um_flight_to[c]);
  endfunction

  function automatic void um_event(int c, longint at, string what);
    if (um_in_flight(c, at)) begin
      um_faults++;
      report_error($sformatf("upd_window_mr4: ch%0d %s in device cycle %0d while the MR4 read of the MRR in cycle %0d is in flight (%s)",
                             c, what, at, um_flight_from[c],
                             um_flight_to[c] < 0 ? "data not returned yet" : $sformatf("its code applies in cycle %0d", um_flight_to[c])));
    end else if (um_flight_to[c] >= 0 && at > um_flight_to[c] && at - um_flight_to[c] <= UM_NEAR) um_close_events++;
  endfunction

  // Sampled on the falling edge in the device model's cycles, as for the urgent REFAB above
  always @(negedge clk) begin
    if (um_on && rst_n && init_done_seen) begin
      for (int c = 0; c < NC; c++) begin
        automatic longint now = ma_now(c);
        automatic longint at = now + 1;
        automatic int debt = watch_debt(c);
        automatic int code = watch_code(c, 0);
        automatic longint code_at = ma_code_at(c);
        automatic bit ack = dfi_phyupd_ack[c] === 1'b1;
        automatic bit req = dfi_phyupd_req[c] === 1'b1;
        automatic bit ctrl = dfi_ctrlupd_req[c] === 1'b1;

        // Debt within DEBT_LIMIT
        if (debt > um_debt_max[c]) um_debt_max[c] = debt;
        um_over_run[c] = (debt > um_limit) ? um_over_run[c] + 1 : 0;
        if (um_over_run[c] > um_over_longest) um_over_longest = um_over_run[c];
        if (um_over_run[c] == UW_SLACK + 1) begin
          um_over_events++;
          report_error($sformatf("upd_window_mr4: ch%0d refresh debt %0d above DEBT_LIMIT %0d for more than %0d cycles, from device cycle %0d",
                                 c, debt, um_limit, UW_SLACK, now - UW_SLACK));
        end

        // End of the flight: the code applies in the third cycle after its data
        if (um_mrr_wait[c] && code_at != um_code_at_q[c] && code_at >= 0 && code_at <= now + UM_MR4_APPLY + 1) begin
          um_flight_to[c] = code_at;
          um_mrr_wait[c] = 0;
        end
        um_code_at_q[c] = code_at;

        // Faster codes that apply near a window, and the debt that follows one in an open window
        if (code != um_code_q[c]) begin
          if (um_speed(code) > um_speed(um_code_q[c])) begin
            um_fast_codes++;
            um_fast_at[c] = now;
            if (um_ack_q[c]) begin
              um_risky_open++;
              um_watch_until[c] = now + UM_WINDOW_MAX + uw_w_ab(watch_rate(c), 0, 0);
              um_watch_debt[c] = debt;
              um_watch_code[c] = code;
              um_watch_grant[c] = um_ack_rise[c];
              um_watch_grant_debt[c] = um_grant_debt[c];
            end else if (req) um_risky_req++;
          end
          um_code_q[c] = code;
        end
        if (um_watch_until[c] >= 0) begin
          if (debt > um_watch_debt[c]) um_watch_debt[c] = debt;
          if (now >= um_watch_until[c]) begin
            $display("[%0t] upd_window_mr4: ch%0d faster code %0d applied in device cycle %0d with a window open since %0d at debt %0d, debt up to %0d in the %0d cycles after",
                     $time, c, um_watch_code[c], um_fast_at[c], um_watch_grant[c], um_watch_grant_debt[c], um_watch_debt[c],
                     um_watch_until[c] - um_fast_at[c]);
            um_watch_until[c] = -1;
          end
        end

        // Windows, controller updates and power-down entries
        if (ack && !um_ack_q[c]) begin
          um_ack_rises++;
          um_ack_rise[c] = at;
          um_grant_debt[c] = debt;
          if (at - um_fast_at[c] <= UM_NEAR) um_risky_before++;
          um_event(c, at, "dfi_phyupd_ack rose");
        end
        if (!ack && um_ack_q[c] && um_ack_rise[c] >= 0) begin
          automatic int length = int'(at - um_ack_rise[c]);
          um_windows++;
          if (length < um_window_min) um_window_min = length;
          if (length > um_window_max) um_window_max = length;
          if (um_aimed_window[c]) um_window_range(c);
          um_aimed_window[c] = 0;
          if (um_req_rise[c] >= 0 && at - um_req_rise[c] > um_hold_max) um_hold_max = int'(at - um_req_rise[c]);
        end
        if (req && !um_req_q[c]) um_req_rise[c] = at;
        if (um_trace && (req != um_req_q[c] || ack != um_ack_q[c] || ctrl != um_ctrl_q[c]))
          $display("[%0t] upd_window_mr4: ch%0d device cycle %0d, dfi_phyupd_req %0d, dfi_phyupd_ack %0d, dfi_ctrlupd_req %0d, debt %0d, code %0d",
                   $time, c, at, req, ack, ctrl, debt, code);
        if (ctrl && !um_ctrl_q[c]) begin
          um_ctrl_rises++;
          um_event(c, at, "dfi_ctrlupd_req rose");
        end
        um_req_q[c] = req;
        um_ack_q[c] = ack;
        um_ctrl_q[c] = ctrl;

        // Aimed update request a few cycles after the MRR of a faster code
        if (um_aim_wait[c] == 0 && !req && !ack) begin
          um_request_update(c);
          um_aimed_window[c] = 1;
        end
        if (um_aim_wait[c] >= 0) um_aim_wait[c]--;

        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          if (cmd == CHN_CMD_PDE) begin
            um_pdes++;
            um_event(c, at, "PDE");
          end

          // Each read returns 011 or 101 at random. One that returns the faster code raises a PHY
          // update 0 to UM_AIM_LAG cycles later.
          if (cmd == CHN_CMD_MRR && dfi_ma[(c*2+ph)*8+:8] == CHN_MR_REFRESH) begin
            automatic int next_code = ($urandom_range(0, 1) == 0) ? 3 : 5;
            um_reads++;
            um_flight_from[c] = at;
            um_flight_to[c] = -1;
            um_mrr_wait[c] = 1;
            ma_set_code(c, next_code);
            if (um_aim_on && um_speed(next_code) > um_speed(code) && um_speed(next_code) > um_speed(watch_code(c, 1))) begin
              um_aims++;
              um_aim_wait[c] = $urandom_range(0, UM_AIM_LAG);
            end
          end
        end
      end
    end
  end

  // The README's settings with power-down after 8 idle cycles and controller updates, MR4_INTERVAL
  // drawn from 30 to 60 in each trial, PHY-update windows of 60 to 95 cycles raised about once
  // every 100 cycles and again just after the MRR of a faster code, and saturating one-line
  // traffic from every port. Each trial ends with a quiet spell without traffic or PHY updates, so
  // that the channels enter power-down between MR4 reads.
  task automatic test_upd_window_mr4();
    string who = "upd_window_mr4";
    um_trace = $test$plusargs("UPD_TRACE");
    $display("[%0t] %s: MR4 codes 011 and 101 every 30 to 60 cycles, update windows of %0d to %0d cycles, %0d trials",
             $time, who, UM_WINDOW_MIN, UM_WINDOW_MAX, UM_TRIALS);
    program_profiles();
    program_map();
    program_settings(1, 1, 0, 0);
    u_apb.wr(CHN_REG_PWR_PD_IDLE, 32'(UM_PD_IDLE));
    u_apb.wr(CHN_REG_PWR_CTRL, 32'h1);
    u_apb.wr(CHN_REG_PHY_CTRLUPD, 32'(UM_CTRLUPD));
    start_init();
    wait_init_done();
    um_limit = int'(snoop_ref_limits[3:0]);
    for (int c = 0; c < NC; c++) um_window_range(c);
    set_traffic_knobs(0, 100, 16);
    rd_count_on = 1;
    um_on = 1;
    for (int i = 0; i < UM_TRIALS; i++) begin
      automatic int interval = $urandom_range(30, 60);
      u_apb.wr(CHN_REG_MR4_INTERVAL, 32'(interval));
      $display("[%0t] %s: trial %0d, MR4_INTERVAL %0d, %0d faster codes so far, %0d in an open window, %0d debt overruns",
               $time, who, i, interval, um_fast_codes, um_risky_open, um_over_events);
      um_set_phyupd(UM_PHYUPD_INTERVAL);
      um_aim_on = 1;
      corner_feed_on = 1;
      fork
        corner_feed(40, 8);
      join_none
      wait_cycles(UM_BUSY_CYCLES);
      corner_feed_on = 0;
      um_aim_on = 0;
      um_set_phyupd(0);
      wait_cycles(UM_IDLE_CYCLES);
    end
    um_on = 0;
    for (int c = 0; c < NC; c++) ma_set_code(c, 3);
    wait_idle(200000, "traffic after the trials");
    rd_count_on = 0;

    for (int c = 0; c < NC; c++)
      $display("MEASURED %s ch%0d debt max %0d, DEBT_LIMIT %0d", who, c, um_debt_max[c], um_limit);
    $display("MEASURED %s %0d MR4 reads, %0d faster codes applied, %0d inside an open update window, %0d with a window requested, %0d with a window opening within %0d cycles after, %0d updates aimed",
             who, um_reads, um_fast_codes, um_risky_open, um_risky_req, um_risky_before, UM_NEAR, um_aims);
    $display("MEASURED %s PHY update requests held the command bus up to %0d cycles from dfi_phyupd_req to the drop of dfi_phyupd_ack",
             who, um_hold_max);
    $display("MEASURED %s %0d update windows of %0d to %0d cycles, %0d window grants, %0d controller updates and %0d PDE checked, %0d within %0d cycles after a flight, %0d during one",
             who, um_windows, um_windows > 0 ? um_window_min : 0, um_window_max, um_ack_rises, um_ctrl_rises, um_pdes,
             um_close_events, UM_NEAR, um_faults);
    $display("MEASURED %s %0d times above DEBT_LIMIT, for up to %0d cycles", who, um_over_events, um_over_longest);

    // The windows must be those of the input, and below P_NEAR, which the rules restored ask for
    if (um_windows == 0 || um_window_min < UM_WINDOW_MIN || um_window_max > UM_WINDOW_MAX)
      report_error($sformatf("%s: %0d update windows of %0d to %0d cycles, not the %0d to %0d of the input", who, um_windows,
                             um_window_min, um_window_max, UM_WINDOW_MIN, UM_WINDOW_MAX));
    if (um_window_max >= 4 * (int'(snoop_ref_interval[15:0]) / 4))
      report_error($sformatf("%s: an update window of %0d cycles is not below P_NEAR", who, um_window_max));
    if (um_pdes == 0 || um_ctrl_rises == 0)
      report_error($sformatf("%s: %0d PDE and %0d controller updates, so their check did not run", who, um_pdes, um_ctrl_rises));
    if (um_risky_open + um_risky_req + um_risky_before == 0)
      report_error($sformatf("%s: no faster code applied near an update window, so the case was not reached", who));
    rd_check_counts(who, um_limit, int'(snoop_ref_limits[11:8]));
  endtask
