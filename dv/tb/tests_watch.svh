  // DFI watch shared by the governor, counter and mixed tests

  // Rate of a channel from its PHY model
  function automatic int watch_rate(int c);
    if (c == 0) return g_ch[0].u_phy.rate();
    return g_ch[NC-1].u_phy.rate();
  endfunction

  function automatic int watch_tp_cycles(int rate, int idx);
    int ck_count = chn_dv_pkg::tp(rate, idx);
    if (rate == CHN_RATE_6400) return (ck_count + 1) / 2;
    if (rate == CHN_RATE_3200) return ck_count;
    return 2 * ck_count;
  endfunction

  // A deep-sleep exit of 2 us at every rate, in units of 16 CK, keeps runs short. It is a time,
  // so a wait that spans a rate change means the same at both rates.
  function automatic int short_txdsm(int rate);
    return (chn_dv_pkg::ck(64'd2_000_000, rate) + 15) / 16;
  endfunction

  // Column commands per rate, direction and burst length
  longint bl_count[3][2][2];
  longint mrr_mr4_count = 0;
  longint refab_count = 0;
  longint refpb_count = 0;
  longint pde_count = 0;
  longint sre_count = 0;
  longint dse_count = 0;

  initial begin
    for (int r = 0; r < 3; r++)
      for (int w = 0; w < 2; w++)
        for (int b = 0; b < 2; b++) bl_count[r][w][b] = 0;
  end

  always @(posedge clk) begin
    if (rst_n && init_done_seen) begin
      for (int c = 0; c < NC; c++) begin
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          automatic int r = watch_rate(c);
          if ((cmd == CHN_CMD_RD || cmd == CHN_CMD_WR) && r < 3)
            bl_count[r][cmd == CHN_CMD_WR][dfi_bl16[c*2+ph] === 1'b1]++;
          if (cmd == CHN_CMD_MRR && dfi_ma[(c*2+ph)*8+:8] == CHN_MR_REFRESH) mrr_mr4_count++;
          if (cmd == CHN_CMD_REFAB) refab_count++;
          if (cmd == CHN_CMD_REFPB) refpb_count++;
          if (cmd == CHN_CMD_PDE) pde_count++;
          if (cmd == CHN_CMD_SRE) sre_count++;
          if (cmd == CHN_CMD_DSE) dse_count++;
        end
      end
    end
  end

  // Report the burst-length mix and fail on a rate or length that was never used
  function automatic void check_bl_mix(string who, int need_rates = 3);
    string names[3] = '{"6400", "3200", "1600"};
    for (int r = 0; r < need_rates; r++) begin
      $display("  %s: at %s MT/s RD BL32 %0d BL16 %0d, WR BL32 %0d BL16 %0d", who, names[r],
               bl_count[r][0][0], bl_count[r][0][1], bl_count[r][1][0], bl_count[r][1][1]);
      for (int w = 0; w < 2; w++)
        for (int b = 0; b < 2; b++)
          if (bl_count[r][w][b] == 0)
            report_error($sformatf("%s: no %s %s command at %s MT/s", who, w ? "WR" : "RD",
                                   b ? "BL16" : "BL32", names[r]));
    end
  endfunction

  // Switch records seen on the DFI. A switch is seen from the MRW of MR16 of its preparation to
  // the first queue command after its ZQLATCH.
  //
  // The blackout starts at the later of the end of the last data transfer at the old rate and
  // the end of any refresh that was mandatory at arming, or at arming when the active copies were
  // empty then. Arming is not visible on the DFI, so the watch takes a start that is never later.
  // Arming follows the preparation, whose mode-register writes and refreshes are all over by
  // then. With the copies empty at arming the start is arming, which comes after the cycle of the
  // last column command, and otherwise the start is the end of a data transfer of a column
  // command issued after arming. Either way the start is no earlier than the cycle after the last
  // column command and no earlier than the end of the preparation's last known refresh or MRW.
  //
  // A refresh is known to be the preparation's when it issued before a point known to precede
  // arming, or when it issued after the last column command of its channel at a debt at which
  // that command cannot be urgent, and below the self-refresh threshold. The drain starts no
  // refresh that is not mandatory once its active copy has emptied, the REFAB before self-refresh
  // entry comes only above that threshold, and the device model tells a refresh that can be
  // mandatory from its debt and command, allowing one interval for the phase of the controller's
  // timer. The check takes this start and the first queue command, the
  // longest reading. The report also gives the shortest reading, from the latest possible start
  // (the end of the last data transfer at the pins, or the first SRE) to the end of tZQLAT.
  typedef struct {
    longint t_prep;
    longint t_sre;
    longint t_sre_last;
    longint t_fsp_op;
    longint t_init;
    longint t_relock;
    longint t_srx;
    longint t_zq;
    longint t_first;
    longint t_swap;
    longint t_settle;
    longint t_arm_lo;
    longint t_data;
    longint t_col;
    longint start_lo;
    longint start_hi;
    int prep_refs;
    int from_rate;
    int to_rate;
    bit by_software;
    longint blackout;
    longint blackout_lo;
    longint budget;
  } watch_switch_t;

  localparam int SW_IDLE = 0;
  localparam int SW_PREP = 1;
  localparam int SW_HANDSHAKE = 2;
  localparam int SW_RELOCKED = 3;
  localparam int SW_LATCHED = 4;

  watch_switch_t switches[$];
  watch_switch_t sw_cur;
  int sw_phase = SW_IDLE;
  int sw_request_target = -1;
  int sw_targets[$];
  bit sw_watch_ready = 0;
  longint sw_last_swap = 0;
  longint sw_data_last = -1;
  longint sw_col_last = -1;
  longint sw_col_last_ch[NC];
  longint sw_prep_mrw = -1;
  bit sw_init_q = 0;
  logic [NC-1:0] sw_complete_q = '0;
  logic [NC-1:0] sw_relocked = '0;
  int sw_budget_misses = 0;
  int sw_undecided = 0;
  longint sw_blackout_max = 0;
  longint sw_blackout_low_max = 0;

  initial for (int c = 0; c < NC; c++) sw_col_last_ch[c] = -1;

  function automatic longint max_of(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // Refresh log of a channel's device model
  function automatic int watch_ref_count(int c);
    if (c == 0) return g_ch[0].u_phy.u_device.ref_log_size();
    return g_ch[NC-1].u_phy.u_device.ref_log_size();
  endfunction

  function automatic void watch_ref_entry(int c, int k, output longint at, output bit all_bank,
                                          output bit maybe_urgent, output int debt_before);
    longint offset;
    // The PHY model counts cycles from its own reset
    if (c == 0) begin
      g_ch[0].u_phy.u_device.ref_log_entry(k, at, all_bank, maybe_urgent, debt_before);
      offset = cycle - longint'(g_ch[0].u_phy.cycle);
    end else begin
      g_ch[NC-1].u_phy.u_device.ref_log_entry(k, at, all_bank, maybe_urgent, debt_before);
      offset = cycle - longint'(g_ch[NC-1].u_phy.cycle);
    end
    at += offset;
  endfunction

  // Lowest cycle that arming can take: after the preparation's last MRW and after the end of
  // every refresh known to be the preparation's. Also counts those refreshes and gives the
  // latest end of any refresh before the first SRE.
  // Self-refresh threshold of a switch to a rate: DEBT_LIMIT less the intervals that fit in tXSR
  // plus tZQLAT of the new profile plus 16 cycles, at least one
  function automatic int watch_sr_threshold(int to_rate);
    int interval = int'(snoop_ref_interval[15:0]);
    int span = watch_tp_cycles(to_rate, CHN_TP_TXSR) + watch_tp_cycles(to_rate, CHN_TP_TZQLAT) + 16;
    int room;
    if (snoop_ref_ctrl[2]) interval = interval / 4;
    if (interval < 1) interval = 1;
    room = (span + interval - 1) / interval;
    if (room < 1) room = 1;
    return int'(snoop_ref_limits[3:0]) - room;
  endfunction

  function automatic longint watch_arm_low(longint t_prep, longint t_sre, int from_rate, int to_rate,
                                           output int prep_refs, output longint ref_end_last);
    longint at[$];
    longint stop[$];
    bit known[$];
    bit changed = 1;
    longint low = sw_prep_mrw;
    int threshold = watch_sr_threshold(to_rate);
    ref_end_last = -1;
    for (int c = 0; c < NC; c++)
      for (int k = 0; k < watch_ref_count(c); k++) begin
        longint t;
        bit all_bank, maybe_urgent;
        int debt_before;
        watch_ref_entry(c, k, t, all_bank, maybe_urgent, debt_before);
        if (t < t_prep || t >= t_sre) continue;
        at.push_back(t);
        stop.push_back(t + watch_tp_cycles(from_rate, all_bank ? CHN_TP_TRFCAB : CHN_TP_TRFCPB));
        // The REFAB before self-refresh entry comes at a debt above the self-refresh threshold
        known.push_back(!maybe_urgent && debt_before < threshold && t > sw_col_last_ch[c]);
        ref_end_last = max_of(ref_end_last, stop[$]);
      end
    while (changed) begin
      changed = 0;
      foreach (at[i]) begin
        if (!known[i] && at[i] < low) known[i] = 1;
        if (known[i] && stop[i] > low) begin
          low = stop[i];
          changed = 1;
        end
      end
    end
    prep_refs = 0;
    foreach (known[i]) if (known[i]) prep_refs++;
    return low;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sw_phase = SW_IDLE;
    end else if (init_done_seen) begin
      automatic int rate0 = watch_rate(0);
      automatic bit mr16 = 0;
      automatic bit sre = 0;
      automatic bit zq = 0;
      automatic bit queue_cmd = 0;
      automatic bit prep = (sw_phase == SW_PREP && sw_cur.t_sre < 0);
      for (int c = 0; c < NC; c++) begin
        if ((dfi_rddata_en[c*2+:2] | dfi_wrdata_en[c*2+:2]) != 0) sw_data_last = cycle + 1;
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          if (cmd == CHN_CMD_RD || cmd == CHN_CMD_WR) begin
            sw_col_last = cycle;
            sw_col_last_ch[c] = cycle;
          end
          // Mode-register writes of the preparation
          if (prep && !sre && cmd == CHN_CMD_MRW) sw_prep_mrw = cycle;
          if (c == 0 && cmd == CHN_CMD_MRW && dfi_ma[ph*8+:8] == CHN_MR_FSP) mr16 = 1;
          if (cmd == CHN_CMD_SRE) sre = 1;
          if (c == 0 && cmd == CHN_CMD_MRW && dfi_ma[ph*8+:8] == CHN_MR_FSP && sw_phase == SW_PREP &&
              sw_cur.t_sre >= 0)
            sw_cur.t_fsp_op = cycle;
          if (c == 0 && cmd == CHN_CMD_SRX && sw_phase == SW_RELOCKED) sw_cur.t_srx = cycle;
          if (c == 0 && cmd == CHN_CMD_ZQLATCH) zq = 1;
          if (cmd inside {CHN_CMD_ACT, CHN_CMD_RD, CHN_CMD_WR, CHN_CMD_PRE}) queue_cmd = 1;
        end
      end

      case (sw_phase)
        SW_IDLE:
          if (mr16) begin
            sw_cur = '{default: -1};
            sw_cur.t_prep = cycle;
            sw_cur.from_rate = rate0;
            sw_cur.by_software = (sw_request_target >= 0);
            sw_prep_mrw = cycle;
            sw_phase = SW_PREP;
            if (sw_watch_ready) sw_watch_start();
          end
        SW_PREP: begin
          if (sre && sw_cur.t_sre < 0) sw_cur.t_sre = cycle;
          if (sre) sw_cur.t_sre_last = cycle;
          // Both channels are in self-refresh at the handshake, so no data of the old rate follows
          if (dfi_init_start[0] === 1'b1 && !sw_init_q) begin
            if (sw_cur.t_sre < 0) sw_cur.t_sre = cycle;
            sw_cur.t_data = sw_data_last;
            sw_cur.t_col = sw_col_last;
            begin
              // The transfer ends at the device pins up to RL - PHYRDEN or WL - PHYWRDATA later
              automatic longint pins = max_of(watch_tp_cycles(sw_cur.from_rate, CHN_TP_RL) -
                                              watch_tp_cycles(sw_cur.from_rate, CHN_TP_PHYRDEN),
                                              watch_tp_cycles(sw_cur.from_rate, CHN_TP_WL) -
                                              watch_tp_cycles(sw_cur.from_rate, CHN_TP_PHYWRDATA));
              automatic longint ref_end_last;
              sw_cur.t_arm_lo = watch_arm_low(sw_cur.t_prep, sw_cur.t_sre, sw_cur.from_rate,
                                              int'(dfi_frequency[1:0]), sw_cur.prep_refs, ref_end_last);
              sw_cur.start_lo = max_of(sw_cur.t_arm_lo, sw_col_last + 1);
              sw_cur.start_hi = max_of(max_of(sw_data_last + pins, sw_cur.t_sre), ref_end_last);
            end
            sw_cur.t_init = cycle;
            sw_relocked = '0;
            sw_cur.to_rate = int'(dfi_frequency[1:0]);
            sw_phase = SW_HANDSHAKE;
          end
        end
        // The channels relock on their own, and the switch waits for the slower one
        SW_HANDSHAKE: begin
          for (int c = 0; c < NC; c++)
            if (dfi_init_complete[c] === 1'b1 && !sw_complete_q[c] && !sw_relocked[c]) begin
              sw_relocked[c] = 1'b1;
              sw_cur.t_relock = cycle;
            end
          if (&sw_relocked) sw_phase = SW_RELOCKED;
        end
        SW_RELOCKED:
          if (zq) begin
            sw_cur.t_zq = cycle;
            sw_phase = SW_LATCHED;
          end
        SW_LATCHED: begin
          automatic longint settle = sw_cur.t_zq + watch_tp_cycles(sw_cur.to_rate, CHN_TP_TZQLAT);
          if (queue_cmd || cycle > settle + 16) begin
            automatic longint txsr = watch_tp_cycles(sw_cur.to_rate, CHN_TP_TXSR);
            automatic longint relock = sw_cur.t_relock - sw_cur.t_init;
            sw_cur.t_first = queue_cmd ? cycle : -1;
            sw_cur.t_settle = settle;
            sw_cur.t_swap = queue_cmd ? cycle : settle;
            sw_cur.budget = 64 + txsr + relock;
            // Longest reading to the first queue command, shortest to the end of tZQLAT
            sw_cur.blackout = sw_cur.t_swap - sw_cur.start_lo;
            sw_cur.blackout_lo = settle - sw_cur.start_hi;
            if (sw_cur.blackout > sw_blackout_max) sw_blackout_max = sw_cur.blackout;
            if (sw_cur.blackout_lo > sw_blackout_low_max) sw_blackout_low_max = sw_cur.blackout_lo;
            $display("[%0t] watch: %s switch %0d -> %0d, prepared at cycle %0d, SRE +%0d and +%0d, FSP-OP MRW +%0d, handshake +%0d, relock %0d cycles, SRX +%0d, ZQLATCH +%0d, swap +%0d (%s)",
                     $time, sw_cur.by_software ? "software" : "governor", sw_cur.from_rate, sw_cur.to_rate,
                     sw_cur.t_prep, sw_cur.t_sre - sw_cur.t_prep, sw_cur.t_sre_last - sw_cur.t_prep,
                     sw_cur.t_fsp_op - sw_cur.t_prep,
                     sw_cur.t_init - sw_cur.t_prep, relock, sw_cur.t_srx - sw_cur.t_prep,
                     sw_cur.t_zq - sw_cur.t_prep, sw_cur.t_swap - sw_cur.t_prep,
                     queue_cmd ? "first queue command" : "ZQLATCH plus tZQLAT");
            $display("  blackout %0d cycles (at least %0d), budget %0d (64 + tXSR %0d + relock %0d); start at +%0d: last column command +%0d, end of the preparation +%0d after %0d known refreshes, last data +%0d",
                     sw_cur.blackout, sw_cur.blackout_lo, sw_cur.budget, txsr, relock, sw_cur.start_lo - sw_cur.t_prep,
                     sw_cur.t_col - sw_cur.t_prep, sw_cur.t_arm_lo - sw_cur.t_prep, sw_cur.prep_refs,
                     sw_cur.t_data - sw_cur.t_prep);
            if (sw_cur.blackout > sw_cur.budget) begin
              sw_budget_misses++;
              if (sw_cur.blackout_lo <= sw_cur.budget) sw_undecided++;
              report_error($sformatf("switch %0d -> %0d: blackout %0d cycles (at least %0d) over the budget of %0d",
                                     sw_cur.from_rate, sw_cur.to_rate, sw_cur.blackout, sw_cur.blackout_lo,
                                     sw_cur.budget));
            end
            // A software switch goes to a requested target, and the latest one ends the requests
            if (sw_cur.by_software) begin
              automatic int hit[$] = sw_targets.find_last_index(x) with (x == sw_cur.to_rate);
              if (hit.size() == 0)
                report_error($sformatf("software switch went to rate %0d, which was not requested", sw_cur.to_rate));
              else if (hit[0] == sw_targets.size() - 1) begin
                sw_targets.delete();
                sw_request_target = -1;
              end else begin
                for (int k = 0; k <= hit[0]; k++) void'(sw_targets.pop_front());
              end
            end
            switches.push_back(sw_cur);
            sw_last_swap = sw_cur.t_swap;
            sw_watch = 0;
            sw_phase = SW_IDLE;
          end
        end
        default: sw_phase = SW_IDLE;
      endcase
    end
    sw_init_q = (dfi_init_start[0] === 1'b1);
    for (int c = 0; c < NC; c++) sw_complete_q[c] = (dfi_init_complete[c] === 1'b1);
  end

  // The controller's own blackout counter against the budget of the switch the watch saw last.
  // The counters are cleared before the request, so CNT_BLACKOUT_MAX holds that switch alone.
  task automatic check_blackout_counter(string who, int switches_before);
    bit [31:0] v;
    longint t0 = cycle;
    while ((sw_phase != SW_IDLE || switches.size() <= switches_before) && cycle - t0 < 20000) @(posedge clk);
    if (switches.size() <= switches_before) begin
      report_error($sformatf("%s: the DFI watch saw no switch", who));
      return;
    end
    u_apb.rd(CHN_REG_CNT_BLACKOUT_MAX, v);
    $display("[%0t] %s: CNT_BLACKOUT_MAX %0d cycles, DFI watch %0d (at least %0d), budget %0d", $time, who, v,
             switches[$].blackout, switches[$].blackout_lo, switches[$].budget);
    if (v > switches[$].budget)
      report_error($sformatf("%s: CNT_BLACKOUT_MAX %0d over the budget of %0d", who, v, switches[$].budget));
  endtask

  function automatic int count_switches(bit by_software);
    int n = 0;
    foreach (switches[i]) if (switches[i].by_software == by_software) n++;
    return n;
  endfunction

  // Software switch request; the watch attributes the next switch to it
  task automatic request_switch(int target);
    $display("[%0t] software: switch request to rate code %0d", $time, target);
    sw_request_target = target;
    sw_targets.push_back(target);
    u_apb.wr(CHN_REG_SWITCH, 32'(target) | 32'h100);
  endtask

  // Wait until no switch runs, by the DFI watch and STATUS
  task automatic wait_switch_idle(int limit, string what);
    bit [31:0] status;
    longint t0 = cycle;
    forever begin
      u_apb.rd(CHN_REG_STATUS, status);
      if (!status[CHN_ST_SWITCH_BUSY] && !status[10] && sw_phase == SW_IDLE) break;
      if (cycle - t0 > limit) begin
        report_error($sformatf("%s: switch still busy after %0d cycles (STATUS 0x%08h, watch phase %0d)",
                               what, limit, status, sw_phase));
        return;
      end
    end
  endtask

  // Lines of a burst and their channels under the map that the test programmed
  function automatic int watch_channel(bit [35:0] addr, bit [31:0] ch_mask);
    bit [29:0] line = addr[35:6];
    if (NC == 1) return 0;
    return ^(line & ch_mask[29:0]);
  endfunction
