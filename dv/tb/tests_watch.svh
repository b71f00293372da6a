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
  typedef struct {
    longint t_prep;
    longint t_sre;
    longint t_init;
    longint t_relock;
    longint t_zq;
    longint t_first;
    longint t_swap;
    longint start_late;
    longint start_early;
    int from_rate;
    int to_rate;
    bit by_software;
    longint blackout;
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
  longint sw_ref_end = -1;
  longint sw_mrw_last = -1;
  longint sw_exit_end = -1;
  bit sw_init_q = 0;
  logic [NC-1:0] sw_complete_all_q = '0;
  logic [NC-1:0] sw_relock_seen = '0;
  int sw_budget_misses = 0;
  longint sw_blackout_max = 0;
  longint sw_blackout_early_max = 0;

  function automatic longint max_of(longint a, longint b);
    return (a > b) ? a : b;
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
      for (int c = 0; c < NC; c++) begin
        if ((dfi_rddata_en[c*2+:2] | dfi_wrdata_en[c*2+:2]) != 0) sw_data_last = cycle;
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          automatic int r = watch_rate(c);
          if (cmd == CHN_CMD_REFAB) sw_ref_end = max_of(sw_ref_end, cycle + watch_tp_cycles(r, CHN_TP_TRFCAB));
          if (cmd == CHN_CMD_REFPB) sw_ref_end = max_of(sw_ref_end, cycle + watch_tp_cycles(r, CHN_TP_TRFCPB));
          if (cmd == CHN_CMD_MRW) sw_mrw_last = cycle;
          if (cmd == CHN_CMD_PDX) sw_exit_end = max_of(sw_exit_end, cycle + watch_tp_cycles(r, CHN_TP_TXP));
          if (cmd == CHN_CMD_SRX && sw_phase == SW_IDLE)
            sw_exit_end = max_of(sw_exit_end, cycle + watch_tp_cycles(r, CHN_TP_TXSR));
          if (c == 0 && cmd == CHN_CMD_MRW && dfi_ma[ph*8+:8] == CHN_MR_FSP) mr16 = 1;
          if (cmd == CHN_CMD_SRE) sre = 1;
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
            sw_phase = SW_PREP;
            if (sw_watch_ready) sw_watch_start();
          end
        SW_PREP: begin
          // The channels drain together, so the last self-refresh entry on any channel counts
          if (sre) begin
            sw_cur.t_sre = cycle;
            // Latest point the blackout can start, and the earliest
            sw_cur.start_late = max_of(max_of(sw_data_last, sw_ref_end), max_of(sw_mrw_last, sw_exit_end));
            sw_cur.start_early = sw_data_last;
          end
          if (dfi_init_start[0] === 1'b1 && !sw_init_q) begin
            sw_cur.t_init = cycle;
            sw_cur.to_rate = int'(dfi_frequency[1:0]);
            if (sw_cur.t_sre < 0) begin
              sw_cur.t_sre = cycle;
              sw_cur.start_late = max_of(max_of(sw_data_last, sw_ref_end), max_of(sw_mrw_last, sw_exit_end));
              sw_cur.start_early = sw_data_last;
            end
            sw_relock_seen = '0;
            sw_phase = SW_HANDSHAKE;
          end
        end
        // The handshake ends when the slower channel has relocked
        SW_HANDSHAKE: begin
          for (int c = 0; c < NC; c++)
            if (dfi_init_complete[c] === 1'b1 && !sw_complete_all_q[c]) sw_relock_seen[c] = 1'b1;
          if (&sw_relock_seen) begin
            sw_cur.t_relock = cycle;
            sw_phase = SW_RELOCKED;
          end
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
            sw_cur.t_swap = queue_cmd ? cycle : settle;
            sw_cur.budget = 64 + txsr + relock;
            sw_cur.blackout = sw_cur.t_swap - sw_cur.start_late;
            if (sw_cur.blackout > sw_blackout_max) sw_blackout_max = sw_cur.blackout;
            if (sw_cur.t_swap - sw_cur.start_early > sw_blackout_early_max)
              sw_blackout_early_max = sw_cur.t_swap - sw_cur.start_early;
            $display("[%0t] watch: %s switch %0d -> %0d, prepared at cycle %0d, SRE +%0d, relock %0d cycles, ZQLATCH +%0d, swap +%0d (%s); blackout %0d cycles (from the last data %0d), budget %0d (64 + tXSR %0d + relock %0d)",
                     $time, sw_cur.by_software ? "software" : "governor", sw_cur.from_rate, sw_cur.to_rate,
                     sw_cur.t_prep, sw_cur.t_sre - sw_cur.t_prep, relock, sw_cur.t_zq - sw_cur.t_prep,
                     sw_cur.t_swap - sw_cur.t_prep, queue_cmd ? "first queue command" : "ZQLATCH plus tZQLAT",
                     sw_cur.blackout, sw_cur.t_swap - sw_cur.start_early, sw_cur.budget, txsr, relock);
            if (sw_cur.blackout > sw_cur.budget) begin
              sw_budget_misses++;
              report_error($sformatf("switch %0d -> %0d: blackout %0d cycles over the budget of %0d",
                                     sw_cur.from_rate, sw_cur.to_rate, sw_cur.blackout, sw_cur.budget));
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
    for (int c = 0; c < NC; c++) sw_complete_all_q[c] = (dfi_init_complete[c] === 1'b1);
  end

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
