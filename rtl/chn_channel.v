// Chinon-DMC channel

module chn_channel #(
    parameter integer NUM_PORTS = 6,
    parameter integer RQ_DEPTH  = 64,
    parameter integer WQ_DEPTH  = 32,
    parameter integer NUM_BANKS = 16,
    parameter integer RRB_LINES = 32
) (
    clk,
    rst_n,
    rd_req_valid,
    rd_req_ready,
    rd_req_lr,
    rd_req_slot,
    wr_req_valid,
    wr_req_ready,
    wr_req_lr,
    wr_req_data,
    wr_req_be,
    port_rd_hi,
    port_wr_hi,
    port_rd_limited,
    port_wr_limited,
    rd_issue,
    wr_issue,
    cfg_port,
    cfg_sched,
    cfg_ref,
    cfg_pwr,
    cfg_phy,
    init_done,
    sw_armed,
    sw_swap,
    sw_own_power,
    cur_rate,
    tset_wr_en,
    tset_wr_idx,
    tset_wr_data,
    seq_cmd_valid,
    seq_cmd_cd,
    seq_cmd_ready,
    seq_hold,
    active_empty,
    banks_closed,
    banks_open,
    ref_clear,
    ref_debt,
    ref_level,
    ref_bank,
    ref_busy,
    pstate,
    data_busy,
    phy_idle,
    refab_issued,
    refpb_issued,
    ref_late,
    seq_timing_ok,
    mrr_seq_valid,
    mrr_seq_data,
    busy,
    mr4_alarm,
    drift_alarm,
    hs_timeout,
    bus_slots,
    queue_occ,
    ret_valid,
    ret_ready,
    ret_port,
    ret_slot,
    ret_data,
    dfi_cmd,
    dfi_bg,
    dfi_ba,
    dfi_row,
    dfi_col,
    dfi_bl16,
    dfi_half,
    dfi_ap,
    dfi_ma,
    dfi_op,
    dfi_wrdata,
    dfi_wrdata_be,
    dfi_wrdata_en,
    dfi_rddata_en,
    dfi_rddata,
    dfi_rddata_valid,
    dfi_lp_req,
    dfi_lp_wakeup,
    dfi_lp_ack,
    dfi_phyupd_req,
    dfi_phyupd_ack,
    dfi_ctrlupd_req,
    dfi_ctrlupd_ack,
    dfi_retrain_req,
    dfi_retrain_ack,
    dfi_wck_en
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  input wire clk;
  input wire rst_n;

  // Line requests from the ports
  input wire [NUM_PORTS-1:0] rd_req_valid;
  output wire [NUM_PORTS-1:0] rd_req_ready;
  input wire [NUM_PORTS*CHN_LR_W-1:0] rd_req_lr;
  input wire [NUM_PORTS*CHN_ROB_SLOT_W-1:0] rd_req_slot;
  input wire [NUM_PORTS-1:0] wr_req_valid;
  output wire [NUM_PORTS-1:0] wr_req_ready;
  input wire [NUM_PORTS*CHN_LR_W-1:0] wr_req_lr;
  input wire [NUM_PORTS*CHN_LINE_W-1:0] wr_req_data;
  input wire [NUM_PORTS*CHN_LINE_BE_W-1:0] wr_req_be;

  // Regulator tiers and token takes
  input wire [NUM_PORTS-1:0] port_rd_hi;
  input wire [NUM_PORTS-1:0] port_wr_hi;
  input wire [NUM_PORTS-1:0] port_rd_limited;
  input wire [NUM_PORTS-1:0] port_wr_limited;
  output wire [NUM_PORTS-1:0] rd_issue;
  output wire [NUM_PORTS-1:0] wr_issue;

  // Configuration
  input wire [NUM_PORTS*CHN_CP_W-1:0] cfg_port;
  input wire [CHN_CS_W-1:0] cfg_sched;
  input wire [CHN_CR_W-1:0] cfg_ref;
  input wire [CHN_CW_W-1:0] cfg_pwr;
  input wire [CHN_CY_W-1:0] cfg_phy;

  // Sequencer
  input wire init_done;
  input wire sw_armed;
  input wire sw_swap;
  input wire sw_own_power;
  input wire [CHN_RATE_W-1:0] cur_rate;
  input wire tset_wr_en;
  input wire [CHN_TP_IDX_W-1:0] tset_wr_idx;
  input wire [CHN_TP_W-1:0] tset_wr_data;
  input wire seq_cmd_valid;
  input wire [CHN_CD_W-1:0] seq_cmd_cd;
  output wire seq_cmd_ready;
  input wire seq_hold;
  output wire active_empty;
  output wire banks_closed;
  output wire banks_open;
  output wire ref_clear;
  output wire [CHN_CR_DEBT_W-1:0] ref_debt;
  output signed [CHN_REF_LEVEL_W-1:0] ref_level;
  output wire [CHN_BANK_W-1:0] ref_bank;
  output wire ref_busy;
  output wire [CHN_PST_W-1:0] pstate;
  output wire data_busy;
  output wire phy_idle;
  output wire refab_issued;
  output wire refpb_issued;
  output wire ref_late;
  output wire seq_timing_ok;
  output wire mrr_seq_valid;
  output wire [CHN_OP_W-1:0] mrr_seq_data;

  // Status
  output wire busy;
  output wire mr4_alarm;
  output wire drift_alarm;
  output wire hs_timeout;
  output wire [CHN_PHASES-1:0] bus_slots;
  output wire [7:0] queue_occ;

  // Read return
  output wire ret_valid;
  input wire ret_ready;
  output wire [CHN_PORT_W-1:0] ret_port;
  output wire [CHN_ROB_SLOT_W-1:0] ret_slot;
  output wire [CHN_LINE_W-1:0] ret_data;

  // DFI
  output wire [CHN_PHASES*CHN_CMD_W-1:0] dfi_cmd;
  output wire [CHN_PHASES*CHN_BG_W-1:0] dfi_bg;
  output wire [CHN_PHASES*CHN_BA_W-1:0] dfi_ba;
  output wire [CHN_PHASES*CHN_ROW_W-1:0] dfi_row;
  output wire [CHN_PHASES*CHN_COL_W-1:0] dfi_col;
  output wire [CHN_PHASES-1:0] dfi_bl16;
  output wire [CHN_PHASES-1:0] dfi_half;
  output wire [CHN_PHASES-1:0] dfi_ap;
  output wire [CHN_PHASES*CHN_MA_W-1:0] dfi_ma;
  output wire [CHN_PHASES*CHN_OP_W-1:0] dfi_op;
  output wire [CHN_PHASES*CHN_PH_DATA_W-1:0] dfi_wrdata;
  output wire [CHN_PHASES*CHN_PH_BE_W-1:0] dfi_wrdata_be;
  output wire [CHN_PHASES-1:0] dfi_wrdata_en;
  output wire [CHN_PHASES-1:0] dfi_rddata_en;
  input wire [CHN_PHASES*CHN_PH_DATA_W-1:0] dfi_rddata;
  input wire [CHN_PHASES-1:0] dfi_rddata_valid;
  output wire dfi_lp_req;
  output wire [CHN_LP_WAKE_W-1:0] dfi_lp_wakeup;
  input wire dfi_lp_ack;
  input wire dfi_phyupd_req;
  output wire dfi_phyupd_ack;
  output wire dfi_ctrlupd_req;
  input wire dfi_ctrlupd_ack;
  output wire dfi_retrain_req;
  input wire dfi_retrain_ack;
  output wire dfi_wck_en;


  localparam integer NB = NUM_BANKS;
  localparam integer WD_ROWS = 2 * WQ_DEPTH;
  localparam integer WD_ROW_W = $clog2(WD_ROWS);

  // Issued commands of this cycle
  wire [2*CHN_CD_W-1:0] sch_cd;
  wire [CHN_CD_W-1:0] pwr_cd;
  wire [2*CHN_CD_W-1:0] iss_cd;

  // Timing readiness
  wire [2*NB-1:0] tm_act_ok;
  wire [2*NB-1:0] tm_rd_ok;
  wire [2*NB-1:0] tm_wr_ok;
  wire [2*NB-1:0] tm_pre_ok;
  wire [2*NB-1:0] tm_refpb_ok;
  wire [2*NB-1:0] tm_rfm_ok;
  wire [2*CHN_NUM_CMDS-1:0] tm_cmd_ok;
  wire [NB-1:0] tm_bank_open;
  wire [NB*CHN_ROW_W-1:0] tm_bank_row;
  wire [1:0] tm_phase_mask;
  wire tm_wck_on;
  wire tm_wck_synced;
  wire tm_bus_idle;
  wire [1:0] tm_data_slots;
  wire [CHN_TP_W-1:0] tm_rd_lat;
  wire [CHN_TP_W-1:0] tm_wr_lat;

  // Maintenance requests
  wire ref_req_valid;
  wire [CHN_CD_W-1:0] ref_req_cd;
  wire ref_req_ready;
  wire ref_wait;
  wire osc_req_valid;
  wire [CHN_CD_W-1:0] osc_req_cd;
  wire osc_req_ready;
  wire [NB-1:0] ref_block_act;
  wire [NB-1:0] ref_block_col;
  wire [NB-1:0] sched_block_act;
  wire [NB-1:0] sched_block_col;
  wire ref_due;
  wire ref_urgent;
  wire mr4_wake;
  wire mr4_flight;

  // Write data RAM read port
  wire wd_rd_en;
  wire [WD_ROW_W-1:0] wd_rd_row;
  wire [CHN_LINE_W-1:0] wd_rd_data;
  wire [CHN_LINE_BE_W-1:0] wd_rd_be;
  wire wd_release;
  wire [WD_ROW_W-1:0] wd_release_row;

  // Read return space
  wire rrb_avail;
  wire rrb_avail2;
  wire iss_busy;
  wire phy_if_idle;

  // MRR data
  wire mrr_valid;
  wire [CHN_TAG_W-1:0] mrr_tag;
  wire [CHN_OP_W-1:0] mrr_data;

  // Holds and clock enables
  wire upd_hold;
  wire upd_want;
  wire upd_wake;
  wire pwr_awake;
  wire ref_near;
  wire ref_sr_block;
  wire phy_hs_timeout;
  wire lp_timeout;
  wire pwr_hold;
  wire sched_clk_en;
  wire shadow_clk_en;

  // Queue status
  wire q_empty;
  wire [NB-1:0] q_active_banks;
  wire [7:0] q_count;
  wire [11:0] q_oldest_age;
  wire q_latcrit_pending;
  wire q_busy;

  // Merge the issue register and the power manager's registered command, which goes only in a
  // cycle whose issue register is empty
  assign iss_cd = {sch_cd[CHN_CD_W+:CHN_CD_W], sch_cd[0+:CHN_CD_W] | pwr_cd};

  // Block every bank while the sequencer holds the scheduler for its PREA and REFAB
  assign sched_block_act = ref_block_act | {NB{seq_hold}};
  assign sched_block_col = ref_block_col | {NB{seq_hold}};

  // Command queues and scheduler
  chn_cmdq #(
      .NUM_PORTS(NUM_PORTS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .NUM_BANKS(NB)
  ) u_cmdq (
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
      .seq_req_valid(seq_cmd_valid),
      .seq_req_cd(seq_cmd_cd),
      .seq_req_ready(seq_cmd_ready),
      .ref_req_valid(ref_req_valid),
      .ref_req_cd(ref_req_cd),
      .ref_req_ready(ref_req_ready),
      .ref_wait(ref_wait),
      .osc_req_valid(osc_req_valid),
      .osc_req_cd(osc_req_cd),
      .osc_req_ready(osc_req_ready),
      .ref_block_act(sched_block_act),
      .ref_block_col(sched_block_col),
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
      .active_banks(q_active_banks),
      .q_empty(q_empty),
      .q_count(q_count),
      .q_oldest_age(q_oldest_age),
      .q_latcrit_pending(q_latcrit_pending),
      .q_busy(q_busy),
      .iss_busy(iss_busy)
  );

  // Timing engine
  chn_timing #(
      .NUM_BANKS(NB)
  ) u_timing (
      .clk(clk),
      .rst_n(rst_n),
      .cur_rate(cur_rate),
      .tset_wr_en(tset_wr_en),
      .tset_wr_idx(tset_wr_idx),
      .tset_wr_data(tset_wr_data),
      .sw_swap(sw_swap),
      .cfg_pwr(cfg_pwr),
      .iss_cd(iss_cd),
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
      .tm_wck_on(tm_wck_on),
      .tm_wck_synced(tm_wck_synced),
      .tm_bus_idle(tm_bus_idle),
      .tm_data_slots(tm_data_slots),
      .tm_rd_lat(tm_rd_lat),
      .tm_wr_lat(tm_wr_lat),
      .banks_closed(banks_closed)
  );

  // PHY interface and read return buffer
  chn_phy_if #(
      .NUM_BANKS(NB),
      .WD_ROWS  (WD_ROWS),
      .RRB_LINES(RRB_LINES)
  ) u_phy_if (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_phy(cfg_phy),
      .cur_rate(cur_rate),
      .init_done(init_done),
      .sw_own_power(sw_own_power),
      .sw_swap(sw_swap),
      .active_empty(active_empty),
      .iss_cd(iss_cd),
      .tm_rd_lat(tm_rd_lat),
      .tm_wr_lat(tm_wr_lat),
      .tm_bus_idle(tm_bus_idle),
      .tm_wck_on(tm_wck_on),
      .wd_rd_en(wd_rd_en),
      .wd_rd_row(wd_rd_row),
      .wd_rd_data(wd_rd_data),
      .wd_rd_be(wd_rd_be),
      .wd_release(wd_release),
      .wd_release_row(wd_release_row),
      .rrb_avail(rrb_avail),
      .rrb_avail2(rrb_avail2),
      .iss_busy(iss_busy),
      .osc_req_valid(osc_req_valid),
      .osc_req_cd(osc_req_cd),
      .osc_req_ready(osc_req_ready),
      .ref_near(ref_near),
      .mr4_flight(mr4_flight),
      .pwr_awake(pwr_awake),
      .upd_hold(upd_hold),
      .upd_want(upd_want),
      .upd_wake(upd_wake),
      .mrr_valid(mrr_valid),
      .mrr_tag(mrr_tag),
      .mrr_data(mrr_data),
      .phy_idle(phy_if_idle),
      .drift_alarm(drift_alarm),
      .hs_timeout(phy_hs_timeout),
      .ret_valid(ret_valid),
      .ret_ready(ret_ready),
      .ret_port(ret_port),
      .ret_slot(ret_slot),
      .ret_data(ret_data),
      .dfi_cmd(dfi_cmd),
      .dfi_bg(dfi_bg),
      .dfi_ba(dfi_ba),
      .dfi_row(dfi_row),
      .dfi_col(dfi_col),
      .dfi_bl16(dfi_bl16),
      .dfi_half(dfi_half),
      .dfi_ap(dfi_ap),
      .dfi_ma(dfi_ma),
      .dfi_op(dfi_op),
      .dfi_wrdata(dfi_wrdata),
      .dfi_wrdata_be(dfi_wrdata_be),
      .dfi_wrdata_en(dfi_wrdata_en),
      .dfi_rddata_en(dfi_rddata_en),
      .dfi_rddata(dfi_rddata),
      .dfi_rddata_valid(dfi_rddata_valid),
      .dfi_phyupd_req(dfi_phyupd_req),
      .dfi_phyupd_ack(dfi_phyupd_ack),
      .dfi_ctrlupd_req(dfi_ctrlupd_req),
      .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
      .dfi_retrain_req(dfi_retrain_req),
      .dfi_retrain_ack(dfi_retrain_ack),
      .dfi_wck_en(dfi_wck_en)
  );

  // Refresh manager, whose debt stays frozen after a self-refresh exit until a REFAB may issue
  wire tm_ref_ok;

  chn_refresh #(
      .NUM_BANKS(NB)
  ) u_refresh (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ref(cfg_ref),
      .init_done(init_done),
      .sw_armed(sw_armed),
      .sw_own_power(sw_own_power),
      .pstate(pstate),
      .q_empty(q_empty),
      .active_empty(active_empty),
      .active_banks(q_active_banks),
      .iss_cd(iss_cd),
      .tm_bank_open(tm_bank_open),
      .tm_pre_ok(tm_pre_ok),
      .tm_refpb_ok(tm_refpb_ok),
      .tm_rfm_ok(tm_rfm_ok),
      .tm_cmd_ok(tm_cmd_ok),
      .tm_phase_mask(tm_phase_mask),
      .tm_ref_ok(tm_ref_ok),
      .mrr_valid(mrr_valid),
      .mrr_tag(mrr_tag),
      .mrr_data(mrr_data),
      .upd_want(upd_want),
      .ref_req_valid(ref_req_valid),
      .ref_req_cd(ref_req_cd),
      .ref_req_ready(ref_req_ready),
      .ref_wait(ref_wait),
      .ref_block_act(ref_block_act),
      .ref_block_col(ref_block_col),
      .ref_due(ref_due),
      .ref_clear(ref_clear),
      .ref_debt(ref_debt),
      .ref_level(ref_level),
      .ref_bank(ref_bank),
      .ref_busy(ref_busy),
      .ref_urgent(ref_urgent),
      .ref_near(ref_near),
      .ref_sr_block(ref_sr_block),
      .mr4_wake(mr4_wake),
      .mr4_flight(mr4_flight),
      .mr4_alarm(mr4_alarm),
      .ref_refab_issued(refab_issued),
      .ref_refpb_issued(refpb_issued)
  );

  // Power manager
  chn_power #(
      .NUM_BANKS(NB)
  ) u_power (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_pwr(cfg_pwr),
      .cfg_phy(cfg_phy),
      .init_done(init_done),
      .sw_armed(sw_armed),
      .sw_own_power(sw_own_power),
      .q_empty(q_empty),
      .q_count(q_count),
      .q_latcrit_pending(q_latcrit_pending),
      .ref_due(ref_due),
      .ref_wait(ref_wait),
      .ref_urgent(ref_urgent),
      .ref_near(ref_near),
      .ref_busy(ref_busy),
      .ref_level(ref_level),
      .ref_sr_block(ref_sr_block),
      .mr4_wake(mr4_wake),
      .mr4_flight(mr4_flight),
      .osc_due(osc_req_valid),
      .upd_hold(upd_hold),
      .upd_wake(upd_wake),
      .iss_cd(iss_cd),
      .tm_cmd_ok(tm_cmd_ok),
      .tm_bank_open(tm_bank_open),
      .tm_bus_idle(tm_bus_idle),
      .pwr_cd(pwr_cd),
      .pwr_hold(pwr_hold),
      .pwr_awake(pwr_awake),
      .sched_clk_en(sched_clk_en),
      .shadow_clk_en(shadow_clk_en),
      .pstate(pstate),
      .dfi_lp_req(dfi_lp_req),
      .dfi_lp_wakeup(dfi_lp_wakeup),
      .dfi_lp_ack(dfi_lp_ack),
      .lp_timeout(lp_timeout)
  );

  // The power manager counts the wake age itself, because stage 1 is gated while parked
  wire unused_oldest_age = &{1'b0, q_oldest_age};

  // Sequencer and status views
  assign mrr_seq_valid = mrr_valid & (mrr_tag == CHN_MRR_DST_SEQ);
  assign mrr_seq_data = mrr_data;
  assign banks_open = |tm_bank_open;

  // The frequency-change handshake starts only with the issue register empty
  assign phy_idle = phy_if_idle & ~iss_busy;
  assign data_busy = |tm_data_slots;

  // Timing readiness of the sequencer's command on a phase of this cycle
  localparam integer CMD_SPAN = 1 << CHN_CMD_W;
  localparam integer BANK_IDX_W = (NB > 1) ? $clog2(NB) : 1;
  wire [CHN_CMD_W-1:0] seq_cmd = seq_cmd_cd[CHN_CD_CMD+:CHN_CMD_W];
  wire [BANK_IDX_W-1:0] seq_bank = seq_cmd_cd[CHN_CD_BANK+:BANK_IDX_W];
  wire [CMD_SPAN-1:0] seq_cmd_ok0 = {
    {(CMD_SPAN - CHN_NUM_CMDS) {1'b0}}, tm_cmd_ok[0+:CHN_NUM_CMDS]
  };
  wire [CMD_SPAN-1:0] seq_cmd_ok1 = {
    {(CMD_SPAN - CHN_NUM_CMDS) {1'b0}}, tm_cmd_ok[CHN_NUM_CMDS+:CHN_NUM_CMDS]
  };
  wire [NB-1:0] seq_pre_ok0 = tm_pre_ok[0+:NB];
  wire [NB-1:0] seq_pre_ok1 = tm_pre_ok[NB+:NB];
  wire [NB-1:0] seq_refpb_ok0 = tm_refpb_ok[0+:NB];
  wire [NB-1:0] seq_refpb_ok1 = tm_refpb_ok[NB+:NB];
  wire [1:0] seq_ok = (seq_cmd == CHN_CMD_PRE) ? {seq_pre_ok1[seq_bank], seq_pre_ok0[seq_bank]} :
      (seq_cmd == CHN_CMD_REFPB) ? {seq_refpb_ok1[seq_bank], seq_refpb_ok0[seq_bank]} :
      {seq_cmd_ok1[seq_cmd], seq_cmd_ok0[seq_cmd]};
  assign seq_timing_ok = |(seq_ok & tm_phase_mask);

  // Release the refresh freeze on REFAB readiness of a phase in use. The readiness is for the
  // cycle after, so it is registered to say whether a REFAB could issue in this cycle.
  wire [1:0] refab_ok = {seq_cmd_ok1[CHN_CMD_REFAB], seq_cmd_ok0[CHN_CMD_REFAB]};
  reg refab_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refab_ok_q <= 1'b0;
    end else begin
      refab_ok_q <= |(refab_ok & tm_phase_mask);
    end
  end

  assign tm_ref_ok = refab_ok_q;

  assign ref_late = iss_cd[CHN_CD_W+CHN_CD_V] &
      ((iss_cd[CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_REFAB) |
       (iss_cd[CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_REFPB));
  assign bus_slots = tm_data_slots;
  // Bursts on the bus do not make the channel busy. An issued RD stays a request of its port,
  // which holds its reorder lines until the R beats leave, and an MRR or the data of an issued
  // WR is no request.
  assign busy = q_busy;
  assign queue_occ = q_count;
  assign hs_timeout = phy_hs_timeout | lp_timeout;

endmodule
