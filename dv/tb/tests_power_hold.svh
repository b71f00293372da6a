  // Power-down idle timer and the maintenance hold after a switch

  // Power-down with PWR_PD_IDLE longer than the refresh interval. A channel counts as idle once
  // its queue is empty, and stays idle while the device model's debt is zero or below, no MR4
  // read is in flight and no exit time runs. A refresh pulled in at a debt of zero or below is
  // not due, so it neither restarts the count nor blocks PDE. The model's interval end can lead
  // or trail the controller's by up to PDL_TICK_PHASE cycles, so a debt of zero with the model's
  // next tick that close counts as due, and a PDE at a debt of one that close after the model's
  // tick counts as taken at zero.
  localparam int PDL_TICK_PHASE = 16;
  localparam int PDL_ROUNDS = 3;
  localparam int PDL_TAIL = 1500;
  localparam int PDL_INTERVALS = 16;

  // The specification gives no latency from the last idle cycle to the PDE on the DFI, so the
  // test allows the registered idle count, the power manager's decision, the issue register and
  // the DFI register. PDL_EARLY is the least that the queue entry can leave before its RD shows.
  localparam int PDL_STEPS = 4;
  localparam int PDL_EARLY = 2;

  bit pdl_on = 0;
  int pdl_pd_idle = 64;
  int pdl_state[NC];
  bit pdl_read_open[NC];
  longint pdl_busy_until[NC];
  longint pdl_spacing_end[NC];
  longint pdl_last_cmd_at[NC];
  int pdl_last_cmd[NC];
  longint pdl_idle_since[NC];
  longint pdl_tick_at[NC];
  int pdl_owed_q[NC];
  longint pdl_pde_at[NC];
  bit pdl_flagged[NC];
  int pdl_late[NC];
  int pdl_due_pde[NC];
  int pdl_pdes[NC];
  longint pdl_spare_min[NC];

  function automatic void pdl_reset();
    for (int c = 0; c < NC; c++) begin
      pdl_state[c] = CHN_PST_ACTIVE;
      pdl_read_open[c] = 0;
      pdl_busy_until[c] = -1;
      pdl_spacing_end[c] = -1;
      pdl_last_cmd_at[c] = -1;
      pdl_last_cmd[c] = CHN_CMD_NOP;
      pdl_idle_since[c] = cycle;
      pdl_tick_at[c] = -1;
      pdl_owed_q[c] = watch_owed(c);
      pdl_pde_at[c] = -1;
      pdl_flagged[c] = 0;
      pdl_late[c] = 0;
      pdl_due_pde[c] = 0;
      pdl_pdes[c] = 0;
      pdl_spare_min[c] = -1;
    end
  endfunction

  // Cycles after a command before a PDE may follow it, by the timing table
  function automatic longint pdl_spacing(int rate, int cmd);
    longint s = watch_tp_cycles(rate, CHN_TP_TCMDPD);
    case (cmd)
      CHN_CMD_REFAB: s = max_of(s, watch_tp_cycles(rate, CHN_TP_TRFCAB));
      CHN_CMD_MRR: s = max_of(s, watch_tp_cycles(rate, CHN_TP_TMRR));
      CHN_CMD_PDX: s = max_of(s, watch_tp_cycles(rate, CHN_TP_TXP));
      CHN_CMD_SRX: s = max_of(s, watch_tp_cycles(rate, CHN_TP_TXSR));
      default: ;
    endcase
    return s;
  endfunction

  // Commands on the DFI, by the cycle in which they show
  always @(posedge clk)
    if (pdl_on && rst_n)
      for (int c = 0; c < NC; c++)
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          automatic int rate = watch_rate(c);
          if (cmd === CHN_CMD_NOP || $isunknown(cmd)) continue;

          // Spare of a PDE against its deadline, where the channel was idle before it
          if (cmd == CHN_CMD_PDE && pdl_state[c] == CHN_PST_ACTIVE && pdl_idle_since[c] <= cycle) begin
            automatic longint spare = max_of(pdl_idle_since[c] + pdl_pd_idle, pdl_spacing_end[c]) + PDL_STEPS - cycle;
            if (pdl_spare_min[c] < 0 || spare < pdl_spare_min[c]) pdl_spare_min[c] = spare;
          end
          pdl_spacing_end[c] = max_of(pdl_spacing_end[c], cycle + pdl_spacing(rate, int'(cmd)));
          pdl_last_cmd_at[c] = cycle;
          pdl_last_cmd[c] = int'(cmd);
          case (cmd)
            CHN_CMD_ACT, CHN_CMD_RD, CHN_CMD_WR: begin
              pdl_busy_until[c] = max_of(pdl_busy_until[c], cycle);
              if (cmd == CHN_CMD_RD) pdl_read_open[c] = 0;
            end
            CHN_CMD_PDX: pdl_busy_until[c] = max_of(pdl_busy_until[c], cycle + watch_tp_cycles(rate, CHN_TP_TXP));
            // An MR4 read blocks PDE until its code applies, three cycles after its data, which
            // returns at most 16 cycles after its enable
            CHN_CMD_MRR:
            if (dfi_ma[(c*2+ph)*8+:8] == CHN_MR_REFRESH)
              pdl_busy_until[c] = max_of(pdl_busy_until[c], cycle + watch_tp_cycles(rate, CHN_TP_PHYRDEN) + 16 + 2 + 3);
            default: ;
          endcase
          case (cmd)
            CHN_CMD_PDE: begin
              pdl_state[c] = (pdl_state[c] == CHN_PST_SR) ? CHN_PST_SRPD : CHN_PST_PD;
              pdl_pde_at[c] = cycle;
              pdl_pdes[c]++;
            end
            CHN_CMD_PDX: pdl_state[c] = (pdl_state[c] == CHN_PST_SRPD) ? CHN_PST_SR : CHN_PST_ACTIVE;
            CHN_CMD_SRE: pdl_state[c] = CHN_PST_SR;
            CHN_CMD_SRX: pdl_state[c] = CHN_PST_ACTIVE;
            CHN_CMD_DSE: pdl_state[c] = CHN_PST_DS;
            CHN_CMD_DSX: pdl_state[c] = CHN_PST_SR;
            default: ;
          endcase
        end

  // Judge each cycle after every model has taken its edge: the cycle whose edge has passed is
  // cycle - 1 here
  always @(negedge clk)
    if (pdl_on && rst_n)
      for (int c = 0; c < NC; c++) begin
        automatic longint now = cycle - 1;
        automatic int debt = watch_debt(c);
        automatic int owed = watch_owed(c);
        automatic int next = dev_next_tick(c);
        automatic bit busy;
        if (owed > pdl_owed_q[c]) pdl_tick_at[c] = now;
        pdl_owed_q[c] = owed;
        busy = pdl_read_open[c] || now <= pdl_busy_until[c] || debt > 0 ||
               (debt == 0 && next >= 0 && next <= PDL_TICK_PHASE);
        if (busy) begin
          pdl_idle_since[c] = now + 1;
          pdl_flagged[c] = 0;
        end

        // No PDE while a refresh is due or near
        if (pdl_pde_at[c] == now) begin
          automatic int trail = (pdl_tick_at[c] >= 0 && now - pdl_tick_at[c] <= PDL_TICK_PHASE) ? 1 : 0;
          if (debt - trail > 0) begin
            pdl_due_pde[c]++;
            report_error($sformatf("pd_idle_long: channel %0d issued PDE in cycle %0d with a refresh due: device debt %0d (last interval end at %0d), expected no PDE above a debt of 0",
                                   c, now, debt, pdl_tick_at[c]));
          end
        end

        // PDE due PWR_PD_IDLE idle cycles after the channel turned idle
        if (pdl_state[c] == CHN_PST_ACTIVE && !busy && !pdl_flagged[c]) begin
          automatic longint deadline = max_of(pdl_idle_since[c] + pdl_pd_idle, pdl_spacing_end[c]) + PDL_STEPS;
          if (now > deadline) begin
            pdl_flagged[c] = 1;
            pdl_late[c]++;
            report_error($sformatf("pd_idle_long: channel %0d still in ACTIVE in cycle %0d, idle since cycle %0d with PWR_PD_IDLE %0d: expected PDE by cycle %0d, seen none (device debt %0d, last command %s at %0d)",
                                   c, now, pdl_idle_since[c], pdl_pd_idle, deadline, debt,
                                   chn_dv_pkg::cmd_name(pdl_last_cmd[c]), pdl_last_cmd_at[c]));
          end
        end
      end

  // One read to each channel, then PWR_PD_IDLE plus 16 intervals plus 1,500 idle cycles
  task automatic pdl_round(string who, string phase, int round, int pd_idle, int interval);
    longint t0;
    longint stretch = longint'(pd_idle) + PDL_INTERVALS * longint'(interval) + PDL_TAIL;
    u_apb.wr(CHN_REG_PWR_PD_IDLE, 32'(pd_idle));
    pdl_pd_idle = pd_idle;
    pf_clear();
    t0 = cycle;
    for (int c = 0; c < NC; c++) pdl_read_open[c] = 1;
    pwf_one_read_per_channel(round);
    wait_idle(20000, "read");
    for (int c = 0; c < NC; c++) begin
      automatic longint rd = pf_first(c, CHN_CMD_RD, t0);
      if (rd < 0) begin
        report_error($sformatf("%s: %s round %0d: no RD on channel %0d", who, phase, round, c));
        pdl_read_open[c] = 0;
      end
    end
    begin
      automatic longint rd0 = pf_first(0, CHN_CMD_RD, t0);
      automatic longint stop = (rd0 >= 0 ? rd0 : cycle) + stretch;
      while (cycle < stop) @(posedge clk);
    end

    for (int c = 0; c < NC; c++) begin
      automatic longint rd = pf_first(c, CHN_CMD_RD, t0);
      automatic longint pde = (rd >= 0) ? pf_first(c, CHN_CMD_PDE, rd) : -1;
      automatic int pdes = (rd >= 0) ? pf_count(c, CHN_CMD_PDE, rd) : 0;
      automatic int pdxs = (rd >= 0) ? pf_count(c, CHN_CMD_PDX, rd) : 0;
      automatic int refs = (rd >= 0) ? pf_count(c, CHN_CMD_REFPB, rd) + pf_count(c, CHN_CMD_REFAB, rd) : 0;
      if (rd < 0) continue;
      $display("MEASURED %s %s round %0d ch%0d: PWR_PD_IDLE %0d, REF_INTERVAL %0d, RD at %0d, first PDE %s, %0d PDE and %0d PDX and %0d refresh commands in %0d idle cycles",
               who, phase, round, c, pd_idle, interval, rd,
               pde >= 0 ? $sformatf("+%0d", pde - rd) : "none", pdes, pdxs, refs, stretch);
      if (pde < 0)
        report_error($sformatf("%s: %s round %0d: channel %0d issued no PDE in the %0d idle cycles after its read with PWR_PD_IDLE %0d and REF_INTERVAL %0d: expected PDE once %0d idle cycles had passed",
                               who, phase, round, c, stretch, pd_idle, interval, pd_idle));
      else if (pde - rd < pd_idle - PDL_EARLY)
        report_error($sformatf("%s: %s round %0d: channel %0d issued PDE %0d cycles after its RD, before PWR_PD_IDLE %0d idle cycles",
                               who, phase, round, c, pde - rd, pd_idle));
    end
  endtask

  task automatic test_pd_idle_long();
    string who = "pd_idle_long";
    int interval;
    $display("[%0t] %s: PD_EN alone, PWR_PD_IDLE above REF_INTERVAL, one read then a long idle stretch", $time, who);
    program_profiles();
    program_map();
    program_settings(1, 1, 0, 0);
    start_init();
    wait_init_done();
    set_traffic_knobs(0, 100, 8);
    u_apb.wr(CHN_REG_PWR_CTRL, 32'h1);
    pdl_reset();
    pf_on = 1;
    pdl_on = 1;

    // Per-bank refresh every 97 cycles, MR4 reads on, DEBT_LIMIT and CREDIT of 8
    interval = int'(snoop_ref_interval[15:0]);
    $display("[%0t] %s: per-bank refresh every %0d cycles, DEBT_LIMIT %0d, CREDIT %0d, MR4 reads on", $time, who,
             interval, snoop_ref_limits[3:0], snoop_ref_limits[11:8]);
    for (int round = 0; round < PDL_ROUNDS; round++)
      pdl_round(who, "per-bank", round, $urandom_range(107, 485), interval);

    // All-bank refresh, written with ENABLE clear. MR4 reads stay off, because with them W_AB
    // (tRFCab and more) must stay below REF_INTERVAL / 4, which intervals of 300 to 600 miss.
    interval = $urandom_range(300, 600);
    u_apb.wr(CHN_REG_REF_CTRL, 32'h0);
    u_apb.wr(CHN_REG_REF_INTERVAL, 32'(interval));
    u_apb.wr(CHN_REG_REF_CTRL, 32'h1);
    $display("[%0t] %s: all-bank refresh every %0d cycles, MR4 reads off", $time, who, interval);
    for (int round = 0; round < PDL_ROUNDS; round++)
      pdl_round(who, "all-bank", PDL_ROUNDS + round, $urandom_range(interval + 1, 2 * interval), interval);

    pdl_on = 0;
    pf_on = 0;
    for (int c = 0; c < NC; c++)
      $display("MEASURED %s ch%0d: %0d PDE in all, least spare %s, %0d idle stretches past their PDE bound, %0d PDE with a refresh due",
               who, c, pdl_pdes[c], pdl_spare_min[c] < 0 && pdl_pdes[c] == 0 ? "none" : $sformatf("%0d cycles", pdl_spare_min[c]),
               pdl_late[c], pdl_due_pde[c]);
    u_apb.wr(CHN_REG_PWR_CTRL, 32'h0);
    ms_device_quiet(who);
  endtask

  // Oscillator runs and controller updates after a switch whose shadow copy holds reads that can
  // never issue. Port 0 is best-effort with HARD_LIMIT, PORT_RD_RATE 0 and an empty bucket, so it
  // is served only by the drain of a switch. Eight reads wait for the drain, and sixteen more,
  // spread over every channel, enter the shadow copy once SRE has issued. After the swap no queue
  // command can issue and the active copy is never empty, so the hold of PHY maintenance ends 64
  // cycles after the swap, and the run and the update that fell due meanwhile are requested then.
  //
  // The swap is taken from the DFI: it comes in the fourth cycle before the first one that tZQLAT
  // of the new profile allows after the switch's ZQLATCH. With E the end of the hold, the first
  // OSCSTART is requested at the latest of E, PHY_OSC_INTERVAL after the last OSCSTART before the
  // swap, and 5 cycles after the read data that carries the MR36 byte of that run. Where the
  // hold kept back that run's reads, the MRR of MR36 issues within T_OSC - PHY_OSC_RUNTIME of E.
  // The first controller update falls due at the later of E and PHY_CTRLUPD after the last one
  // began, and its request rises once the near refresh that it pays and the data in flight are
  // over. The cadence then runs from these two. Each bound adds the commands of the refresh
  // manager and of the oscillator runs that issue meanwhile, with their own spacing, and the
  // update windows that hold the command bus, which the bounds of PHY maintenance leave out.
  localparam int MH_HOLD = 64;
  localparam int MH_HELD_FIRST = 8;
  localparam int MH_HELD_SHADOW = 16;
  localparam int MH_OSC_DATA_WAIT = 5;

  // Cycles from a maintenance request to its command on the DFI, which the specification does
  // not give: the request register, the command slot, the issue register and the DFI register
  localparam int MH_STEPS = 4;

  bit mh_on = 0;
  longint mh_beat_at[NC][$];
  longint mh_upd_at[NC][$];
  longint mh_win_from[NC][$];
  longint mh_win_to[NC][$];
  bit mh_win_open[NC];
  logic [NC-1:0] mh_upd_q = '0;

  function automatic void mh_clear();
    for (int c = 0; c < NC; c++) begin
      mh_beat_at[c].delete();
      mh_upd_at[c].delete();
      mh_win_from[c].delete();
      mh_win_to[c].delete();
      mh_win_open[c] = 0;
    end
  endfunction

  // Read data beats, controller update requests, and windows that hold the command bus
  always @(posedge clk) begin
    if (mh_on && rst_n)
      for (int c = 0; c < NC; c++) begin
        automatic bit window = (dfi_phyupd_ack[c] === 1'b1) || (dfi_ctrlupd_req[c] === 1'b1) ||
                               (dfi_ctrlupd_ack[c] === 1'b1);
        for (int ph = 0; ph < 2; ph++) if (dfi_rddata_valid[c*2+ph] === 1'b1) mh_beat_at[c].push_back(cycle);
        if (dfi_ctrlupd_req[c] === 1'b1 && !mh_upd_q[c]) mh_upd_at[c].push_back(cycle);
        if (window && !mh_win_open[c]) begin
          mh_win_from[c].push_back(cycle);
          mh_win_to[c].push_back(-1);
        end
        if (!window && mh_win_open[c]) mh_win_to[c][$] = cycle - 1;
        mh_win_open[c] = window;
      end
    mh_upd_q <= dfi_ctrlupd_req;
  end

  // Last entry before a cycle, or -1
  function automatic longint mh_before(longint list[$], longint limit);
    longint found = -1;
    foreach (list[i]) if (list[i] < limit) found = list[i];
    return found;
  endfunction

  // Time that other commands and update windows take from the command bus between two cycles.
  // For an OSCSTART every refresh command adds its spacing to the next refresh command or to any
  // command, and an MRR tMRR. For a controller update every REFPB or REFAB adds W of the Refresh
  // section, because a near refresh is paid before the update begins, and an MRR adds tMRR and
  // the return of its data, which the update waits for. Update windows add their length, from
  // the wait for an idle bus before the request to the fall of the last handshake signal, and
  // the restart after it.
  function automatic longint mh_allowance(int c, int rate, longint from, longint upto, bit update, output string parts);
    longint sum = 0;
    longint data_wait = watch_tp_cycles(rate, CHN_TP_PHYRDEN) + 16 + 2;
    int refs = 0;
    int mrrs = 0;
    int windows = 0;
    foreach (pf_cmds[c][i]) begin
      automatic longint at = pf_cmds[c][i].cycle;
      // An update also waits for an MR4 read that issued before it fell due and is still in
      // flight, because no update begins until the read's code applies
      automatic longint lo = (update && pf_cmds[c][i].cmd == CHN_CMD_MRR) ? from - data_wait : from;
      if (at < lo || at >= upto) continue;
      case (pf_cmds[c][i].cmd)
        CHN_CMD_REFPB: begin
          sum += update ? urgent_ref_bound(rate, 1) : watch_tp_cycles(rate, CHN_TP_TPBR2PBR);
          refs++;
        end
        CHN_CMD_REFAB: begin
          sum += watch_tp_cycles(rate, CHN_TP_TRFCAB) + (update ? urgent_ref_bound(rate, 0) : 0);
          refs++;
        end
        CHN_CMD_MRR: begin
          sum += watch_tp_cycles(rate, CHN_TP_TMRR) + (update ? data_wait : 0);
          mrrs++;
        end
        CHN_CMD_PRE, CHN_CMD_PREA, CHN_CMD_OSCSTART: sum += 1;
        default: ;
      endcase
    end
    if (!update)
      foreach (mh_win_from[c][k]) begin
        automatic longint a = max_of(mh_win_from[c][k] - data_wait, from);
        automatic longint b = min_of(mh_win_to[c][k] < 0 ? upto : mh_win_to[c][k] + 1, upto);
        if (b > a) begin
          sum += b - a + MH_STEPS;
          windows++;
        end
      end
    parts = $sformatf("%0d refresh, %0d MRR, %0d windows", refs, mrrs, windows);
    return sum;
  endfunction

  // First cycle after a command in which a command of any bank may issue, by the timing table
  function automatic longint mh_spacing(int rate, int cmd);
    case (cmd)
      CHN_CMD_REFAB: return watch_tp_cycles(rate, CHN_TP_TRFCAB);
      CHN_CMD_MRR: return watch_tp_cycles(rate, CHN_TP_TMRR);
      CHN_CMD_MRW: return watch_tp_cycles(rate, CHN_TP_TMRD);
      CHN_CMD_ZQLATCH: return watch_tp_cycles(rate, CHN_TP_TZQLAT);
      CHN_CMD_SRX: return watch_tp_cycles(rate, CHN_TP_TXSR);
      CHN_CMD_PDX: return watch_tp_cycles(rate, CHN_TP_TXP);
      default: return 1;
    endcase
  endfunction

  // Latest cycle for a command requested at a cycle. It waits for the spacing of the commands
  // before the request, then MH_STEPS, one more at 1600 MT/s where only every other cycle has a
  // command slot, and the allowance of every command and window that falls before the bound
  // reached so far.
  function automatic longint mh_bound(int c, int rate, longint due, bit update, longint stop, output longint allow,
                                      output string parts);
    longint ready = due;
    longint bound;
    longint last = -1;
    foreach (pf_cmds[c][i])
      if (pf_cmds[c][i].cycle < due)
        ready = max_of(ready, pf_cmds[c][i].cycle + mh_spacing(rate, pf_cmds[c][i].cmd));
    bound = ready + MH_STEPS + (rate == CHN_RATE_1600 ? 1 : 0);
    allow = 0;
    parts = "";
    // An update that falls due with refresh near pays one refresh first, whose command can come
    // up to W of the Refresh section later, so commands that far past the bound count too
    while (bound != last && bound <= stop) begin
      last = bound;
      allow = mh_allowance(c, rate, ready, bound + (update ? urgent_ref_bound(rate, 1) : 0), update, parts);
      bound = ready + MH_STEPS + (rate == CHN_RATE_1600 ? 1 : 0) + allow;
    end
    if (ready > due) parts = $sformatf("%s, spacing of earlier commands to %0d", parts, ready);
    return bound;
  endfunction

  // Judge one OSCSTART that was requested at a known cycle: it issues no earlier than the request
  // and no later than the request plus MH_STEPS and the allowance
  function automatic void mh_judge_osc(string who, int c, int rate, string what, longint due, longint seen,
                                       longint stop);
    string parts;
    longint allow;
    longint bound = mh_bound(c, rate, due, 0, stop, allow, parts);
    $display("MEASURED %s ch%0d %s: due at %0d, seen %s, bound %0d (%0d cycles of other commands: %s)", who, c, what,
             due, seen >= 0 ? $sformatf("at %0d (+%0d)", seen, seen - due) : "none", bound, allow, parts);
    if (seen < 0)
      report_error($sformatf("%s: channel %0d %s: expected OSCSTART by cycle %0d (requested at %0d), seen none through cycle %0d",
                             who, c, what, bound, due, stop));
    else if (seen > bound)
      report_error($sformatf("%s: channel %0d %s: expected OSCSTART by cycle %0d (requested at %0d), seen at %0d",
                             who, c, what, bound, due, seen));
    else if (seen < due - 1)
      report_error($sformatf("%s: channel %0d %s: OSCSTART at %0d, before its request at %0d", who, c, what, seen, due));
  endfunction

  // Judge one controller update request that fell due at a known cycle
  function automatic void mh_judge_upd(string who, int c, int rate, string what, longint due, longint earliest,
                                       longint seen, longint stop);
    string parts;
    longint allow;
    longint bound = mh_bound(c, rate, due, 1, stop, allow, parts);
    longint data = mh_before(mh_beat_at[c], seen >= 0 ? seen : stop);
    bound = max_of(bound, data + 1 + MH_STEPS);
    $display("MEASURED %s ch%0d %s: due at %0d, request %s, bound %0d (%0d cycles of other commands: %s, last read data at %0d)",
             who, c, what, due, seen >= 0 ? $sformatf("at %0d (+%0d)", seen, seen - due) : "none", bound, allow, parts,
             data);
    if (seen < 0)
      report_error($sformatf("%s: channel %0d %s: expected dfi_ctrlupd_req by cycle %0d (due at %0d), seen none through cycle %0d",
                             who, c, what, bound, due, stop));
    else if (seen > bound)
      report_error($sformatf("%s: channel %0d %s: expected dfi_ctrlupd_req by cycle %0d (due at %0d), seen at %0d",
                             who, c, what, bound, due, seen));
    else if (seen < earliest)
      report_error($sformatf("%s: channel %0d %s: dfi_ctrlupd_req at %0d, before its earliest due cycle %0d", who, c, what,
                             seen, earliest));
  endfunction

  // Cycle of the read data beat that carries the byte of an MRR. The PHY returns every beat in
  // slot order, so the byte's beat follows the slots of every read issued before it since the
  // record began, which the test starts with no read in flight.
  function automatic longint mh_mrr_data(int c, longint mrr);
    int slots = 0;
    foreach (pf_cmds[c][i]) begin
      if (pf_cmds[c][i].cycle >= mrr) break;
      if (pf_cmds[c][i].cmd == CHN_CMD_MRR) slots += 2;
      if (pf_cmds[c][i].cmd == CHN_CMD_RD) slots += pf_cmds[c][i].bl16 ? 2 : 4;
    end
    return slots < mh_beat_at[c].size() ? mh_beat_at[c][slots] : -1;
  endfunction

  // Cycle in which the next OSCSTART is requested: PHY_OSC_INTERVAL after an OSCSTART, or 5
  // cycles after the data of its MR36 read where that comes later
  function automatic longint mh_osc_next_due(int c, longint osc, int interval, longint stop, output longint mr36);
    longint valid;
    mr36 = pf_first(c, CHN_CMD_MRR, osc + 1, CHN_MR_OSC_MSB);
    if (mr36 < 0 || mr36 > stop) return -1;
    valid = mh_mrr_data(c, mr36);
    if (valid < 0) return -1;
    return max_of(osc + interval, valid + MH_OSC_DATA_WAIT);
  endfunction

  task automatic test_switch_hold_rate0();
    string who = "switch_hold_rate0";
    int osc_interval = $urandom_range(300, 600);
    int ctrlupd = $urandom_range(400, 800);
    int target = $urandom_range(0, 1) ? CHN_RATE_3200 : CHN_RATE_1600;
    chn_axi_txn first[$];
    chn_axi_txn shadow[$];
    longint access;
    longint prep;
    longint sre;
    longint stop;
    longint swap[NC];
    longint hold_end[NC];
    $display("[%0t] %s: PHY_OSC_INTERVAL %0d, PHY_CTRLUPD %0d, port 0 held at rate 0, switch to rate code %0d", $time,
             who, osc_interval, ctrlupd, target);
    program_profiles();
    program_map();
    program_settings(1, 1, 0, 0);
    u_apb.wr(CHN_REG_PHY_OSC_INTERVAL, 32'(osc_interval));
    u_apb.wr(CHN_REG_PHY_CTRLUPD, 32'(ctrlupd));
    u_apb.wr(port_reg(0, CHN_REG_PORT_CLASS), 32'h4);
    u_apb.wr(port_reg(0, CHN_REG_PORT_RD_RATE), 32'h0);
    u_apb.wr(port_reg(0, CHN_REG_PORT_RD_BURST), 32'h0);
    start_init();
    wait_init_done();
    set_traffic_knobs(0, 100, 32);
    pf_clear();
    mh_clear();
    pf_on = 1;
    mh_on = 1;

    // Let the cadence of runs and updates settle, then the reads that wait for the drain
    wait_cycles(2 * (osc_interval > ctrlupd ? osc_interval : ctrlupd) + $urandom_range(0, 300));
    for (int i = 0; i < MH_HELD_FIRST; i++) begin
      automatic chn_axi_txn t = make_txn(0, 0, 8'(i % 4), region_base(0) + 36'h4000 + 36'(i * 64), 8'd1, 3'd5, BURST_INCR);
      post(t);
      first.push_back(t);
    end
    wait_cycles(200);
    foreach (first[i])
      if (first[i].done)
        report_error($sformatf("%s: read %0d of port 0 served before the switch with PORT_RD_RATE 0 and an empty bucket", who, i));

    // Switch, and the reads for the shadow copy once SRE has issued
    ms_access_reg = CHN_REG_SWITCH;
    ms_access_at = -1;
    request_switch(target);
    access = ms_access_at;
    ms_access_reg = 16'hFFFF;
    begin
      automatic longint t0 = cycle;
      while (pf_first(0, CHN_CMD_SRE, access) < 0 && cycle - t0 < 20000) @(posedge clk);
    end
    sre = pf_first(0, CHN_CMD_SRE, access);
    if (sre < 0) begin
      report_error($sformatf("%s: no SRE within 20000 cycles of the switch request", who));
      return;
    end
    for (int i = 0; i < MH_HELD_SHADOW; i++) begin
      automatic chn_axi_txn t = make_txn(0, 0, 8'(i % 4), region_base(0) + 36'h8000 + 36'(i * 64), 8'd1, 3'd5, BURST_INCR);
      post(t);
      shadow.push_back(t);
    end
    wait_switch_idle(20000, who);

    // The swap and the end of the hold on each channel, from the DFI
    prep = pf_first(0, CHN_CMD_MRW, access, CHN_MR_FSP);
    for (int c = 0; c < NC; c++) begin
      automatic longint srx = pf_first(c, CHN_CMD_SRX, access);
      automatic longint zq = (srx >= 0) ? pf_first(c, CHN_CMD_ZQLATCH, srx) : -1;
      if (zq < 0) begin
        report_error($sformatf("%s: channel %0d shows no SRX and ZQLATCH after the switch request", who, c));
        return;
      end
      swap[c] = zq + watch_tp_cycles(target, CHN_TP_TZQLAT) - 4;
      hold_end[c] = swap[c] + MH_HOLD;
    end
    // At 1600 MT/s the sequencer probe has given the swap one cycle later than the ZQLATCH and
    // tZQLAT place it, so the later of the two ends the hold
    if (PROBE_ON && switches.size() > 0 && switches[$].t_swap != swap[0]) begin
      $display("[%0t] %s: the swap taken from the ZQLATCH and tZQLAT is cycle %0d, the sequencer probe gives %0d",
               $time, who, swap[0], switches[$].t_swap);
      if (switches[$].t_swap > swap[0] && switches[$].t_swap <= swap[0] + 1)
        for (int c = 0; c < NC; c++) begin
          swap[c] = switches[$].t_swap;
          hold_end[c] = swap[c] + MH_HOLD;
        end
      else
        report_error($sformatf("%s: the swap taken from the ZQLATCH and tZQLAT is cycle %0d, the sequencer probe gives %0d",
                               who, swap[0], switches[$].t_swap));
    end
    stop = swap[0] + MH_HOLD + 3 * (osc_interval > ctrlupd ? osc_interval : ctrlupd) + 600;
    while (cycle < stop) @(posedge clk);
    $display("[%0t] %s: preparation from cycle %0d, SRE at %0d, swap at %0d, observed through %0d", $time, who, prep,
             sre, swap[0], stop);

    // The shadow reads wait throughout, which is the case of the test
    begin
      automatic int served = 0;
      foreach (shadow[i]) if (shadow[i].done) served++;
      if (served > 0)
        report_error($sformatf("%s: %0d of the %0d reads of port 0 in the shadow copy were served after the swap with PORT_RD_RATE 0",
                               who, served, MH_HELD_SHADOW));
      foreach (first[i])
        if (!first[i].done) report_error($sformatf("%s: read %0d of port 0 in the active copy at arming was not served by the drain", who, i));
    end

    for (int c = 0; c < NC; c++) begin
      automatic longint queue_cmd = -1;
      automatic longint osc_prev;
      automatic longint upd_prev;
      automatic longint mr36;
      automatic longint due;
      automatic longint osc;
      automatic longint upd;
      automatic int k;

      // The hold ends earlier at a queue command
      foreach (pf_cmds[c][i])
        if (pf_cmds[c][i].cycle > swap[c] && queue_cmd < 0 &&
            pf_cmds[c][i].cmd inside {CHN_CMD_ACT, CHN_CMD_RD, CHN_CMD_WR})
          queue_cmd = pf_cmds[c][i].cycle;
      if (queue_cmd >= 0 && queue_cmd < hold_end[c]) hold_end[c] = queue_cmd;
      $display("MEASURED %s ch%0d: swap at %0d, hold to %0d, first queue command %s", who, c, swap[c], hold_end[c],
               queue_cmd >= 0 ? $sformatf("at %0d", queue_cmd) : "none");

      // Nothing of the maintenance inside the hold
      foreach (pf_cmds[c][i])
        if (pf_cmds[c][i].cycle >= prep && pf_cmds[c][i].cycle < hold_end[c] - 1 &&
            (pf_cmds[c][i].cmd == CHN_CMD_OSCSTART ||
             (pf_cmds[c][i].cmd == CHN_CMD_MRR && pf_cmds[c][i].ma inside {CHN_MR_OSC_LSB, CHN_MR_OSC_MSB})))
          report_error($sformatf("%s: channel %0d issued %s at %0d inside the hold, from the preparation at %0d to %0d",
                                 who, c, chn_dv_pkg::cmd_name(pf_cmds[c][i].cmd), pf_cmds[c][i].cycle, prep,
                                 hold_end[c]));
      foreach (mh_upd_at[c][i])
        if (mh_upd_at[c][i] >= prep && mh_upd_at[c][i] < hold_end[c] - 1)
          report_error($sformatf("%s: channel %0d raised dfi_ctrlupd_req at %0d inside the hold, from the preparation at %0d to %0d",
                                 who, c, mh_upd_at[c][i], prep, hold_end[c]));

      // The deferred oscillator run
      osc_prev = pf_last(c, CHN_CMD_OSCSTART, prep);
      if (osc_prev < 0) begin
        report_error($sformatf("%s: channel %0d issued no OSCSTART before the switch, so the case was not reached", who, c));
        continue;
      end
      due = mh_osc_next_due(c, osc_prev, osc_interval, stop, mr36);
      if (mr36 >= hold_end[c] - 1) begin
        automatic string parts;
        automatic longint reads = watch_ck_cycles(target, chn_dv_pkg::tp(target, CHN_TP_TWTRL) > chn_dv_pkg::tp(target, CHN_TP_TCCDL) ?
                                                  chn_dv_pkg::tp(target, CHN_TP_TWTRL) : chn_dv_pkg::tp(target, CHN_TP_TCCDL));
        automatic longint bound;
        if (reads < watch_ck_cycles(target, 6)) reads = watch_ck_cycles(target, 6);
        reads = 12 + reads + watch_tp_cycles(target, CHN_TP_TMRR);
        bound = hold_end[c] + reads + MH_STEPS + mh_allowance(c, target, hold_end[c], mr36, 0, parts);
        $display("MEASURED %s ch%0d: reads of the run started at %0d held past the swap, MRR of MR36 at %0d, bound %0d", who, c,
                 osc_prev, mr36, bound);
        if (mr36 > bound)
          report_error($sformatf("%s: channel %0d MRR of MR36 of the run started at %0d: expected by cycle %0d, seen at %0d",
                                 who, c, osc_prev, bound, mr36));
      end
      if (due < 0) begin
        report_error($sformatf("%s: channel %0d: the run started at %0d read no MR36 with its data back through cycle %0d, and no OSCSTART followed: expected the reads and an OSCSTART within the bounds of PHY maintenance after the hold ended at %0d",
                               who, c, osc_prev, stop, hold_end[c]));
      end else begin
        due = max_of(due, hold_end[c]);
        osc = pf_first(c, CHN_CMD_OSCSTART, osc_prev + 1);
        mh_judge_osc(who, c, target, "first OSCSTART after the swap", due, osc, stop);

        // The cadence from the deferred run on
        k = 2;
        while (osc >= 0) begin
          automatic longint next = pf_first(c, CHN_CMD_OSCSTART, osc + 1);
          due = mh_osc_next_due(c, osc, osc_interval, stop, mr36);
          if (due < 0 || due > stop - MH_STEPS) break;
          mh_judge_osc(who, c, target, $sformatf("OSCSTART %0d after the swap", k), due, next, stop);
          osc = next;
          k++;
        end
        if (k < 3 && pf_first(c, CHN_CMD_OSCSTART, osc_prev + 1) >= 0)
          report_error($sformatf("%s: channel %0d: no OSCSTART after the first one after the swap was judged through cycle %0d",
                                 who, c, stop));
      end

      // The deferred controller update
      upd_prev = mh_before(mh_upd_at[c], prep);
      if (upd_prev < 0) begin
        report_error($sformatf("%s: channel %0d raised no controller update before the switch, so the case was not reached", who, c));
        continue;
      end
      due = max_of(upd_prev + ctrlupd, hold_end[c]);
      upd = -1;
      foreach (mh_upd_at[c][i]) if (mh_upd_at[c][i] >= hold_end[c] - 1 && upd < 0) upd = mh_upd_at[c][i];
      mh_judge_upd(who, c, target, "first controller update after the swap", due, hold_end[c] - 1, upd, stop);
      k = 2;
      while (upd >= 0) begin
        automatic longint next = -1;
        due = upd + ctrlupd;
        if (due > stop - MH_STEPS) break;
        foreach (mh_upd_at[c][i]) if (mh_upd_at[c][i] > upd && next < 0) next = mh_upd_at[c][i];
        mh_judge_upd(who, c, target, $sformatf("controller update %0d after the swap", k), due,
                     due - (watch_tp_cycles(target, CHN_TP_PHYRDEN) + 16 + 2), next, stop);
        upd = next;
        k++;
      end
      if (k < 3 && mh_before(mh_upd_at[c], stop + 1) >= hold_end[c] - 1)
        report_error($sformatf("%s: channel %0d: no controller update after the first one after the swap was judged through cycle %0d",
                               who, c, stop));
    end

    // Let the held reads go, so that the test ends with every read checked
    mh_on = 0;
    pf_on = 0;
    u_apb.wr(port_reg(0, CHN_REG_PORT_RD_BURST), 32'd64);
    u_apb.wr(port_reg(0, CHN_REG_PORT_RD_RATE), 32'h8000);
    wait_idle(40000, "held reads after the rate is restored");
    ms_device_quiet(who);
  endtask
