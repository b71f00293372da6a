  // Refresh dropped when REF_CTRL.ENABLE is cleared

  // All-bank refresh every 600 cycles under saturating traffic, with a tRPab of 200 CK so that the
  // REFAB follows its PREA by 100 cycles. As soon as a PREA shows on channel 0, REF_CTRL is
  // written with ENABLE clear. The write applies from the next command picked, and a pick shows
  // on the DFI two cycles later, so no REF command may show later than two cycles after the
  // APB transfer has ended (the register was written some cycles before PREADY came back).
  // The trials run pclk at 200 MHz, the fastest allowed, so that the write ends 15 to 25 cycles
  // after the PREA.
  localparam int RDP_TRIALS = 3;
  localparam int RDP_INTERVAL = 600;
  localparam int RDP_TRPAB = 200;
  localparam int RDP_PIPE = 2;

  task automatic test_ref_disable_pending();
    string who = "ref_disable_pending";
    int late_total = 0;
    $display("[%0t] %s: REFAB every %0d cycles, tRPab %0d CK, REF_CTRL.ENABLE cleared after the refresh's PREA", $time,
             who, RDP_INTERVAL, RDP_TRPAB);
    chn_dv_pkg::ensure_sets();
    chn_dv_pkg::tset[CHN_RATE_6400][CHN_TP_TRPAB] = RDP_TRPAB;
    program_profiles();
    program_map();
    program_settings(0, 0, 0, 0);
    u_apb.wr(CHN_REG_REF_INTERVAL, 32'(RDP_INTERVAL));
    u_apb.wr(CHN_REG_SCHED_POLICY, 32'h2);
    start_init();
    wait_init_done();
    set_traffic_knobs(0, 100, 32);
    corner_feed_on = 1;
    fork
      corner_feed(30, 8);
    join_none
    pclk_half_ps = PCLK_FAST_PS / 2;

    for (int trial = 0; trial < RDP_TRIALS; trial++) begin
      automatic longint t0 = cycle;
      automatic longint prea = -1;
      automatic longint written;
      automatic int late = 0;
      automatic string text = "";

      // Catch the next PREA of channel 0 and clear ENABLE at once
      pf_clear();
      pf_on = 1;
      while (prea < 0 && cycle - t0 < 12 * RDP_INTERVAL) begin
        @(posedge clk);
        prea = pf_first(0, CHN_CMD_PREA, t0);
      end
      if (prea < 0) begin
        report_error($sformatf("%s: trial %0d: no PREA on channel 0 within %0d cycles", who, trial, 12 * RDP_INTERVAL));
        break;
      end
      u_apb.wr(CHN_REG_REF_CTRL, 32'h0);
      written = cycle;
      wait_cycles(2 * watch_tp_cycles(CHN_RATE_6400, CHN_TP_TRPAB) + 100);
      pf_on = 0;

      for (int c = 0; c < NC; c++)
        foreach (pf_cmds[c][i])
          if ((pf_cmds[c][i].cmd == CHN_CMD_REFAB || pf_cmds[c][i].cmd == CHN_CMD_REFPB) && pf_cmds[c][i].cycle >= prea) begin
            text = {text, $sformatf(" ch%0d %s at %0d (%s%0d after the write)", c, chn_dv_pkg::cmd_name(pf_cmds[c][i].cmd),
                                    pf_cmds[c][i].cycle, pf_cmds[c][i].cycle >= written ? "+" : "",
                                    pf_cmds[c][i].cycle - written)};
            if (pf_cmds[c][i].cycle > written + RDP_PIPE) late++;
          end
      $display("MEASURED %s trial %0d: PREA at %0d, write ended %0d cycles after it, REF commands after the PREA:%s", who,
               trial, prea, written - prea, text == "" ? " none" : text);
      if (late > 0) begin
        late_total++;
        report_error($sformatf("%s: trial %0d: %0d REF commands later than %0d cycles after the REF_CTRL write that cleared ENABLE",
                               who, trial, late, RDP_PIPE));
      end

      // Refresh on again for the next trial
      u_apb.wr(CHN_REG_REF_CTRL, 32'h1);
    end
    pclk_half_ps = PCLK_PS / 2;
    corner_feed_on = 0;
    for (int p = 0; p < NP; p++) ports[p].cancel_queued();
    wait_idle(200000, "traffic after the trials");
    $display("MEASURED %s %0d of %0d trials with a REF command after ENABLE was cleared", who, late_total, RDP_TRIALS);
    ms_device_quiet(who);
  endtask
