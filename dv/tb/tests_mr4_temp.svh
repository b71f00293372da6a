  // MR4 temperature steps under traffic

  localparam int MT_MR4_INTERVAL = 1000;
  localparam int MT_STEP = 3000;
  localparam int MT_READ_SLACK = 256;

  // Last MRR of MR4 per channel, in cycles
  longint mt_last_mr4[NC];
  int mt_mr4_reads[NC];

  initial
    for (int c = 0; c < NC; c++) begin
      mt_last_mr4[c]  = -1;
      mt_mr4_reads[c] = 0;
    end

  always @(posedge clk) begin
    for (int c = 0; c < NC; c++)
      for (int ph = 0; ph < 2; ph++)
        if (dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_MRR && dfi_ma[(c*2+ph)*8+:8] == CHN_MR_REFRESH) begin
          mt_last_mr4[c] = cycle;
          mt_mr4_reads[c]++;
        end
  end

  function automatic void dev_set_temperature(int c, int code);
    if (c == 0) g_ch[0].u_phy.u_device.set_mr(CHN_MR_REFRESH, code);
    else g_ch[NC-1].u_phy.u_device.set_mr(CHN_MR_REFRESH, code);
  endfunction

  function automatic string mt_scale_name(int code);
    case (code)
      0, 1: return "x4";
      2: return "x2";
      3: return "x1";
      4: return "x1/2";
      default: return "x1/4";
    endcase
  endfunction

  // Moderate random traffic on every port until told to stop
  bit mt_traffic_on = 0;

  task automatic mt_traffic();
    while (mt_traffic_on) begin
      for (int p = 0; p < NP; p++)
        if (ports[p].ar_q.size() + ports[p].aw_q.size() < 2)
          post(rand_burst($urandom_range(0, 99) < 40, p, region_base(p), 65536, 0, 0, 3));
      wait_cycles(4);
    end
  endtask

  // Codes 111 and 000 are the alarms, each raised on one channel while the other stays in range
  task automatic test_mr4_temperature();
    int codes0[10] = '{4, 5, 7, 5, 4, 3, 2, 1, 1, 3};
    int codes1[10] = '{4, 5, 5, 5, 4, 3, 2, 1, 0, 3};
    bit [31:0] status;
    bit [31:0] int_status;
    bit int_expected = 0;
    int refs_before[NC];
    $display("[%0t] mr4_temperature: MR4 steps to every refresh-rate code and back, under traffic", $time);
    program_profiles();
    program_map();
    program_settings(0, 1, 0, 0);
    u_apb.wr(CHN_REG_MR4_INTERVAL, 32'(MT_MR4_INTERVAL));
    dev_readback_check(1);
    dev_credit_check(1);
    u_apb.wr(CHN_REG_INT_ENABLE, 32'(1 << CHN_INT_MR4));
    start_init();
    wait_init_done();
    u_apb.wr(CHN_REG_INT_STATUS, 32'h1F);
    wait_cycles(MT_MR4_INTERVAL + MT_READ_SLACK);
    u_apb.rd_expect(CHN_REG_INT_STATUS, 32'h0, 32'(1 << CHN_INT_MR4));
    u_apb.rd_expect(CHN_REG_STATUS, 32'h0, 32'(1 << CHN_ST_MR4_ALARM));
    if (irq !== 1'b0) report_error("mr4_temperature: irq high with the MR4 interrupt clear");
    set_traffic_knobs(1, 100, 8);
    mt_traffic_on = 1;
    fork
      mt_traffic();
    join_none
    foreach (codes0[i]) begin
      longint t0 = cycle;
      bit alarm;
      int code[NC];
      code[0] = codes0[i];
      if (NC > 1) code[NC-1] = codes1[i];
      else if (codes1[i] inside {0, 7}) code[0] = codes1[i];
      alarm = 0;
      for (int c = 0; c < NC; c++) begin
        dev_set_temperature(c, code[c]);
        if (code[c] inside {0, 7}) alarm = 1;
      end
      if (alarm) int_expected = 1;
      $display("[%0t] mr4_temperature: step %0d, MR4 code %0d on ch0 and %0d on ch%0d", $time, i, code[0],
               code[NC-1], NC - 1);

      // The controller must read the new code within one MR4 interval
      wait_cycles(MT_MR4_INTERVAL + MT_READ_SLACK);
      for (int c = 0; c < NC; c++) begin
        if (mt_last_mr4[c] < t0)
          report_error($sformatf("mr4_temperature: step %0d, no MR4 read on channel %0d within %0d cycles of the change",
                                 i, c, MT_MR4_INTERVAL + MT_READ_SLACK));
        refs_before[c] = ref_count[c];
      end
      wait_cycles(MT_STEP - MT_MR4_INTERVAL - MT_READ_SLACK - 200);
      for (int c = 0; c < NC; c++)
        $display("[%0t] mr4_temperature: step %0d ch%0d interval %s, %0d refresh commands in %0d cycles, device debt max %0d",
                 $time, i, c, mt_scale_name(code[c]), ref_count[c] - refs_before[c],
                 MT_STEP - MT_MR4_INTERVAL - MT_READ_SLACK - 200, dev_debt_max(c));

      // Alarm status follows the last read, the interrupt holds until cleared
      u_apb.rd(CHN_REG_STATUS, status);
      u_apb.rd(CHN_REG_INT_STATUS, int_status);
      if (status[CHN_ST_MR4_ALARM] !== alarm)
        report_error($sformatf("mr4_temperature: step %0d, STATUS.MR4_ALARM %0d, expected %0d (codes %0d and %0d)",
                               i, status[CHN_ST_MR4_ALARM], alarm, code[0], code[NC-1]));
      if (int_status[CHN_INT_MR4] !== int_expected)
        report_error($sformatf("mr4_temperature: step %0d, INT_STATUS.MR4 %0d, expected %0d", i,
                               int_status[CHN_INT_MR4], int_expected));
      if (irq !== int_expected)
        report_error($sformatf("mr4_temperature: step %0d, irq %b, expected %0d", i, irq, int_expected));
      if (int_expected && !alarm) begin
        u_apb.wr(CHN_REG_INT_STATUS, 32'(1 << CHN_INT_MR4));
        int_expected = 0;
        u_apb.rd_expect(CHN_REG_INT_STATUS, 32'h0, 32'(1 << CHN_INT_MR4));
        wait_cycles(4);
        if (irq !== 1'b0) report_error($sformatf("mr4_temperature: step %0d, irq still high after the W1C", i));
      end
      while (cycle < t0 + MT_STEP) @(posedge clk);
    end
    mt_traffic_on = 0;
    wait_idle(200000, "traffic under MR4 steps");
    for (int c = 0; c < NC; c++) begin
      $display("MEASURED mr4_refresh_debt_max ch%0d %0d limit %0d, %0d MR4 reads", c, dev_debt_max(c),
               chn_dv_pkg::REF_DEBT_LIMIT, mt_mr4_reads[c]);
      if (mt_mr4_reads[c] < ($size(codes0) * MT_STEP) / MT_MR4_INTERVAL - 1)
        report_error($sformatf("mr4_temperature: only %0d MR4 reads on channel %0d", mt_mr4_reads[c], c));
    end
  endtask
