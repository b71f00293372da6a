// Command queue under test

// The including module declares NUM_PORTS, RQ_DEPTH, WQ_DEPTH, NB and WD_ROW_W, drives every
// input of the unit and assigns iss_cd, the commands that reach the device

  // Outputs of the unit
  wire [NUM_PORTS-1:0] rd_req_ready;
  wire [NUM_PORTS-1:0] wr_req_ready;
  wire [NUM_PORTS-1:0] rd_issue;
  wire [NUM_PORTS-1:0] wr_issue;
  wire seq_req_ready;
  wire ref_req_ready;
  wire osc_req_ready;
  wire [CHN_LINE_W-1:0] wd_rd_data;
  wire [CHN_LINE_BE_W-1:0] wd_rd_be;
  wire [2*CHN_CD_W-1:0] sch_cd;
  wire [2*CHN_CD_W-1:0] iss_cd;
  wire active_empty;
  wire q_empty;
  wire [7:0] q_count;
  wire [11:0] q_oldest_age;
  wire q_latcrit_pending;
  wire q_busy;
  wire iss_busy;

  chn_cmdq #(
      .NUM_PORTS(NUM_PORTS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .NUM_BANKS(NB)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .sched_clk_en(sched_clk_en),
      .shadow_clk_en(shadow_clk_en),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req_lr(rd_req_lr),
      .rd_req_slot(rd_req_slot),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req_lr(wr_req_lr),
      .wr_req_data(wr_req_data),
      .wr_req_be(wr_req_be),
      .port_rd_hi(port_rd_hi),
      .port_wr_hi(port_wr_hi),
      .port_rd_limited(port_rd_limited),
      .port_wr_limited(port_wr_limited),
      .rd_issue(rd_issue),
      .wr_issue(wr_issue),
      .cfg_port(cfg_port),
      .cfg_sched(cfg_sched),
      .sw_armed(sw_armed),
      .sw_swap(sw_swap),
      .seq_req_valid(seq_req_valid),
      .seq_req_cd(seq_req_cd),
      .seq_req_ready(seq_req_ready),
      .ref_req_valid(ref_req_valid),
      .ref_req_cd(ref_req_cd),
      .ref_req_ready(ref_req_ready),
      .ref_wait(ref_wait),
      .osc_req_valid(osc_req_valid),
      .osc_req_cd(osc_req_cd),
      .osc_req_ready(osc_req_ready),
      .ref_block_act(ref_block_act),
      .ref_block_col(ref_block_col),
      .pwr_hold(pwr_hold),
      .upd_hold(upd_hold),
      .tm_act_ok(tm_act_ok),
      .tm_rd_ok(tm_rd_ok),
      .tm_wr_ok(tm_wr_ok),
      .tm_pre_ok(tm_pre_ok),
      .tm_refpb_ok(tm_refpb_ok),
      .tm_rfm_ok(tm_rfm_ok),
      .tm_cmd_ok(tm_cmd_ok),
      .tm_bank_open(tm_bank_open),
      .tm_bank_row(tm_bank_row),
      .tm_phase_mask(tm_phase_mask),
      .tm_wck_synced(tm_wck_synced),
      .rrb_avail(rrb_avail),
      .rrb_avail2(rrb_avail2),
      .wd_rd_en(wd_rd_en),
      .wd_rd_row(wd_rd_row),
      .wd_rd_data(wd_rd_data),
      .wd_rd_be(wd_rd_be),
      .wd_release(wd_release),
      .wd_release_row(wd_release_row),
      .iss_cd(iss_cd),
      .sch_cd(sch_cd),
      .active_empty(active_empty),
      .active_banks(),
      .q_empty(q_empty),
      .q_count(q_count),
      .q_oldest_age(q_oldest_age),
      .q_latcrit_pending(q_latcrit_pending),
      .q_busy(q_busy),
      .iss_busy(iss_busy)
  );
