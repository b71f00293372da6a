// Chinon-DMC top level

module chn_dmc #(
    parameter integer NUM_CH = 2,
    parameter integer NUM_PORTS = 6,
    parameter integer RQ_DEPTH = 64,
    parameter integer WQ_DEPTH = 32,
    parameter integer NUM_BANKS = 16,
    parameter integer RRB_LINES = 32,
    parameter integer CAP_RESET = 16
) (
    clk,
    rst_n,
    pclk,
    presetn,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awlock,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_awqos,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot,
    s_axi_arqos,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    pready,
    prdata,
    pslverr,
    irq,
    dfi_reset_n,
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
    dfi_init_start,
    dfi_init_complete,
    dfi_frequency,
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

  // Core clock and reset
  input wire clk;
  input wire rst_n;

  // APB clock and reset
  input wire pclk;
  input wire presetn;

  // AXI4 write address, one slice per port
  input wire [NUM_PORTS*CHN_AXI_ID_W-1:0] s_axi_awid;
  input wire [NUM_PORTS*CHN_AXI_ADDR_W-1:0] s_axi_awaddr;
  input wire [NUM_PORTS*CHN_AXI_LEN_W-1:0] s_axi_awlen;
  input wire [NUM_PORTS*CHN_AXI_SIZE_W-1:0] s_axi_awsize;
  input wire [NUM_PORTS*CHN_AXI_BURST_W-1:0] s_axi_awburst;
  input wire [NUM_PORTS-1:0] s_axi_awlock;
  input wire [NUM_PORTS*CHN_AXI_CACHE_W-1:0] s_axi_awcache;
  input wire [NUM_PORTS*CHN_AXI_PROT_W-1:0] s_axi_awprot;
  input wire [NUM_PORTS*CHN_AXI_QOS_W-1:0] s_axi_awqos;
  input wire [NUM_PORTS-1:0] s_axi_awvalid;
  output wire [NUM_PORTS-1:0] s_axi_awready;

  // AXI4 write data
  input wire [NUM_PORTS*CHN_AXI_DATA_W-1:0] s_axi_wdata;
  input wire [NUM_PORTS*CHN_AXI_STRB_W-1:0] s_axi_wstrb;
  input wire [NUM_PORTS-1:0] s_axi_wlast;
  input wire [NUM_PORTS-1:0] s_axi_wvalid;
  output wire [NUM_PORTS-1:0] s_axi_wready;

  // AXI4 write response
  output wire [NUM_PORTS*CHN_AXI_ID_W-1:0] s_axi_bid;
  output wire [NUM_PORTS*CHN_AXI_RESP_W-1:0] s_axi_bresp;
  output wire [NUM_PORTS-1:0] s_axi_bvalid;
  input wire [NUM_PORTS-1:0] s_axi_bready;

  // AXI4 read address
  input wire [NUM_PORTS*CHN_AXI_ID_W-1:0] s_axi_arid;
  input wire [NUM_PORTS*CHN_AXI_ADDR_W-1:0] s_axi_araddr;
  input wire [NUM_PORTS*CHN_AXI_LEN_W-1:0] s_axi_arlen;
  input wire [NUM_PORTS*CHN_AXI_SIZE_W-1:0] s_axi_arsize;
  input wire [NUM_PORTS*CHN_AXI_BURST_W-1:0] s_axi_arburst;
  input wire [NUM_PORTS-1:0] s_axi_arlock;
  input wire [NUM_PORTS*CHN_AXI_CACHE_W-1:0] s_axi_arcache;
  input wire [NUM_PORTS*CHN_AXI_PROT_W-1:0] s_axi_arprot;
  input wire [NUM_PORTS*CHN_AXI_QOS_W-1:0] s_axi_arqos;
  input wire [NUM_PORTS-1:0] s_axi_arvalid;
  output wire [NUM_PORTS-1:0] s_axi_arready;

  // AXI4 read data
  output wire [NUM_PORTS*CHN_AXI_ID_W-1:0] s_axi_rid;
  output wire [NUM_PORTS*CHN_AXI_DATA_W-1:0] s_axi_rdata;
  output wire [NUM_PORTS*CHN_AXI_RESP_W-1:0] s_axi_rresp;
  output wire [NUM_PORTS-1:0] s_axi_rlast;
  output wire [NUM_PORTS-1:0] s_axi_rvalid;
  input wire [NUM_PORTS-1:0] s_axi_rready;

  // APB register port
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [CHN_APB_ADDR_W-1:0] paddr;
  input wire [CHN_APB_DATA_W-1:0] pwdata;
  input wire [CHN_APB_STRB_W-1:0] pstrb;
  input wire [CHN_APB_PROT_W-1:0] pprot;
  output wire pready;
  output wire [CHN_APB_DATA_W-1:0] prdata;
  output wire pslverr;

  // Interrupt
  output wire irq;

  // DFI commands, two phases per channel
  output wire [NUM_CH-1:0] dfi_reset_n;
  output wire [NUM_CH*CHN_PHASES*CHN_CMD_W-1:0] dfi_cmd;
  output wire [NUM_CH*CHN_PHASES*CHN_BG_W-1:0] dfi_bg;
  output wire [NUM_CH*CHN_PHASES*CHN_BA_W-1:0] dfi_ba;
  output wire [NUM_CH*CHN_PHASES*CHN_ROW_W-1:0] dfi_row;
  output wire [NUM_CH*CHN_PHASES*CHN_COL_W-1:0] dfi_col;
  output wire [NUM_CH*CHN_PHASES-1:0] dfi_bl16;
  output wire [NUM_CH*CHN_PHASES-1:0] dfi_half;
  output wire [NUM_CH*CHN_PHASES-1:0] dfi_ap;
  output wire [NUM_CH*CHN_PHASES*CHN_MA_W-1:0] dfi_ma;
  output wire [NUM_CH*CHN_PHASES*CHN_OP_W-1:0] dfi_op;

  // DFI write data
  output wire [NUM_CH*CHN_PHASES*CHN_PH_DATA_W-1:0] dfi_wrdata;
  output wire [NUM_CH*CHN_PHASES*CHN_PH_BE_W-1:0] dfi_wrdata_be;
  output wire [NUM_CH*CHN_PHASES-1:0] dfi_wrdata_en;

  // DFI read data
  output wire [NUM_CH*CHN_PHASES-1:0] dfi_rddata_en;
  input wire [NUM_CH*CHN_PHASES*CHN_PH_DATA_W-1:0] dfi_rddata;
  input wire [NUM_CH*CHN_PHASES-1:0] dfi_rddata_valid;

  // DFI initialization and frequency change
  output wire [NUM_CH-1:0] dfi_init_start;
  input wire [NUM_CH-1:0] dfi_init_complete;
  output wire [NUM_CH*CHN_RATE_W-1:0] dfi_frequency;

  // DFI low power
  output wire [NUM_CH-1:0] dfi_lp_req;
  output wire [NUM_CH*CHN_LP_WAKE_W-1:0] dfi_lp_wakeup;
  input wire [NUM_CH-1:0] dfi_lp_ack;

  // DFI updates, retraining and WCK
  input wire [NUM_CH-1:0] dfi_phyupd_req;
  output wire [NUM_CH-1:0] dfi_phyupd_ack;
  output wire [NUM_CH-1:0] dfi_ctrlupd_req;
  input wire [NUM_CH-1:0] dfi_ctrlupd_ack;
  output wire [NUM_CH-1:0] dfi_retrain_req;
  input wire [NUM_CH-1:0] dfi_retrain_ack;
  output wire [NUM_CH-1:0] dfi_wck_en;


  localparam integer NP = NUM_PORTS;
  localparam integer NC = NUM_CH;

  // Reset synchronizers
  wire core_rst_n;
  wire apb_rst_n;

  chn_reset_sync u_core_reset (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(core_rst_n)
  );

  chn_reset_sync u_apb_reset (
      .clk(pclk),
      .rst_in_n(presetn),
      .rst_out_n(apb_rst_n)
  );

  // Configuration
  wire [CHN_CM_W-1:0] cfg_map;
  wire [NP*CHN_CP_W-1:0] cfg_port;
  wire [CHN_CS_W-1:0] cfg_sched;
  wire [CHN_CR_W-1:0] cfg_ref;
  wire [CHN_CW_W-1:0] cfg_pwr;
  wire [CHN_CY_W-1:0] cfg_phy;
  wire [CHN_CG_W-1:0] cfg_gov;
  wire [CHN_CI_W-1:0] cfg_init;

  // Register requests in the core domain
  wire reg_req;
  wire reg_write;
  wire [CHN_APB_ADDR_W-1:0] reg_addr;
  wire [CHN_APB_DATA_W-1:0] reg_wdata;
  wire reg_ack;
  wire [CHN_APB_DATA_W-1:0] reg_rdata;
  wire reg_err;

  // Sequencer controls
  wire ctl_init_start;
  wire ctl_sw_req;
  wire [CHN_RATE_W-1:0] ctl_sw_target;
  wire gov_req;
  wire [CHN_RATE_W-1:0] gov_target;
  wire init_done;
  wire sw_busy;
  wire sw_armed;
  wire sw_swap;
  wire sw_own_power;
  wire [CHN_RATE_W-1:0] cur_rate;
  wire sw_done;
  wire [CHN_STAT_W-1:0] sw_blackout;
  wire sw_hs_timeout;
  wire sw_pending;
  wire [CHN_RATE_W-1:0] sw_pending_target;

  // Profile read port
  wire [CHN_PROF_SEL_W-1:0] prof_sel;
  wire [CHN_TP_IDX_W-1:0] prof_tp_idx;
  wire [CHN_TP_W-1:0] prof_tp_data;
  wire [CHN_MR_IDX_W-1:0] prof_mr_idx;
  wire [CHN_MR_ENTRY_W-1:0] prof_mr_data;
  wire [CHN_NUM_PROFILES-1:0] prof_committed;
  wire prof_loading;

  // Timing set load
  wire tset_wr_en;
  wire [CHN_TP_IDX_W-1:0] tset_wr_idx;
  wire [CHN_TP_W-1:0] tset_wr_data;

  // Port to channel requests
  wire [NP-1:0] port_rd_valid;
  wire [NP-1:0] port_rd_ready;
  wire [NP-1:0] port_rd_ch;
  wire [NP*CHN_LR_W-1:0] port_rd_lr;
  wire [NP*CHN_ROB_SLOT_W-1:0] port_rd_slot;
  wire [NP-1:0] port_wr_valid;
  wire [NP-1:0] port_wr_ready;
  wire [NP-1:0] port_wr_ch;
  wire [NP*CHN_LR_W-1:0] port_wr_lr;
  wire [NP*CHN_LINE_W-1:0] port_wr_data;
  wire [NP*CHN_LINE_BE_W-1:0] port_wr_be;
  wire [NP-1:0] port_busy;

  // Port statistics
  wire [NP-1:0] stat_rd_beat;
  wire [NP-1:0] stat_wr_beat;
  wire [NP-1:0] stat_lat_valid;
  wire [NP*CHN_STAT_W-1:0] stat_lat_value;

  // Regulator tiers and token takes
  wire [NP-1:0] port_rd_hi;
  wire [NP-1:0] port_wr_hi;
  wire [NP-1:0] port_rd_limited;
  wire [NP-1:0] port_wr_limited;
  wire [NC*NP-1:0] ch_rd_issue;
  wire [NC*NP-1:0] ch_wr_issue;

  // Channel to sequencer
  wire [NC-1:0] seq_cmd_valid;
  wire [NC*CHN_CD_W-1:0] seq_cmd_cd;
  wire [NC-1:0] seq_cmd_ready;
  wire [NC-1:0] ch_active_empty;
  wire [NC-1:0] ch_banks_closed;
  wire [NC-1:0] ch_banks_open;
  wire [NC-1:0] ch_ref_clear;
  wire [NC*CHN_REF_LEVEL_W-1:0] ch_ref_level;
  wire [NC*CHN_BANK_W-1:0] ch_ref_bank;
  wire [NC-1:0] ch_ref_busy;
  wire [NC*CHN_PST_W-1:0] ch_pstate;
  wire [NC-1:0] ch_data_busy;
  wire [NC-1:0] ch_phy_idle;
  wire [NC-1:0] seq_hold;
  wire [NC-1:0] ch_refab_issued;
  wire [NC-1:0] ch_refpb_issued;
  wire [NC-1:0] ch_ref_late;
  wire [NC-1:0] ch_seq_timing_ok;
  wire [NC-1:0] ch_mrr_valid;
  wire [NC*CHN_OP_W-1:0] ch_mrr_data;

  // Channel status
  wire [NC-1:0] ch_busy;
  wire [NC-1:0] ch_mr4_alarm;
  wire [NC-1:0] ch_drift_alarm;
  wire [NC-1:0] ch_hs_timeout;
  wire [NC*CHN_PHASES-1:0] ch_bus_slots;
  wire [NC*CHN_OCC_W-1:0] ch_queue_occ;

  // Read return
  wire [NC-1:0] ret_valid;
  wire [NC-1:0] ret_ready;
  wire [NC*CHN_PORT_W-1:0] ret_port;
  wire [NC*CHN_ROB_SLOT_W-1:0] ret_slot;
  wire [NC*CHN_LINE_W-1:0] ret_data;

  // Interrupt sources
  wire quiescent = ~(|port_busy) & ~(|ch_busy);

  // APB bridge
  chn_apb_bridge u_apb_bridge (
      .pclk(pclk),
      .apb_rst_n(apb_rst_n),
      .clk(clk),
      .core_rst_n(core_rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .reg_req(reg_req),
      .reg_write(reg_write),
      .reg_addr(reg_addr),
      .reg_wdata(reg_wdata),
      .reg_ack(reg_ack),
      .reg_rdata(reg_rdata),
      .reg_err(reg_err)
  );

  // Register file and counters
  chn_regfile #(
      .NUM_CH(NC),
      .NUM_PORTS(NP),
      .RQ_DEPTH(RQ_DEPTH),
      .WQ_DEPTH(WQ_DEPTH),
      .CAP_RESET(CAP_RESET)
  ) u_regfile (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_req(reg_req),
      .reg_write(reg_write),
      .reg_addr(reg_addr),
      .reg_wdata(reg_wdata),
      .reg_ack(reg_ack),
      .reg_rdata(reg_rdata),
      .reg_err(reg_err),
      .cfg_map(cfg_map),
      .cfg_port(cfg_port),
      .cfg_sched(cfg_sched),
      .cfg_ref(cfg_ref),
      .cfg_pwr(cfg_pwr),
      .cfg_phy(cfg_phy),
      .cfg_gov(cfg_gov),
      .cfg_init(cfg_init),
      .ctl_init_start(ctl_init_start),
      .ctl_sw_req(ctl_sw_req),
      .ctl_sw_target(ctl_sw_target),
      .prof_sel(prof_sel),
      .prof_tp_idx(prof_tp_idx),
      .prof_tp_data(prof_tp_data),
      .prof_mr_idx(prof_mr_idx),
      .prof_mr_data(prof_mr_data),
      .prof_committed(prof_committed),
      .prof_loading(prof_loading),
      .st_init_done(init_done),
      .st_sw_busy(sw_busy),
      .st_sw_pending(sw_pending),
      .st_sw_pending_target(sw_pending_target),
      .st_cur_rate(cur_rate),
      .st_quiescent(quiescent),
      .st_mr4_alarm(ch_mr4_alarm),
      .st_drift_alarm(ch_drift_alarm),
      .st_hs_timeout({ch_hs_timeout, sw_hs_timeout}),
      .st_sw_done(sw_done),
      .st_blackout(sw_blackout),
      .stat_rd_beat(stat_rd_beat),
      .stat_wr_beat(stat_wr_beat),
      .stat_lat_valid(stat_lat_valid),
      .stat_lat_value(stat_lat_value),
      .stat_pstate(ch_pstate),
      .irq(irq)
  );

  // Ports, regulators and read return
  chn_port_array #(
      .NUM_CH(NC),
      .NUM_PORTS(NP),
      .RQ_DEPTH(RQ_DEPTH),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_port_array (
      .clk(clk),
      .rst_n(core_rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .cfg_map(cfg_map),
      .cfg_port(cfg_port),
      .init_done(init_done),
      .port_rd_valid(port_rd_valid),
      .port_rd_ready(port_rd_ready),
      .port_rd_ch(port_rd_ch),
      .port_rd_lr(port_rd_lr),
      .port_rd_slot(port_rd_slot),
      .port_wr_valid(port_wr_valid),
      .port_wr_ready(port_wr_ready),
      .port_wr_ch(port_wr_ch),
      .port_wr_lr(port_wr_lr),
      .port_wr_data(port_wr_data),
      .port_wr_be(port_wr_be),
      .port_busy(port_busy),
      .stat_rd_beat(stat_rd_beat),
      .stat_wr_beat(stat_wr_beat),
      .stat_lat_valid(stat_lat_valid),
      .stat_lat_value(stat_lat_value),
      .port_rd_hi(port_rd_hi),
      .port_wr_hi(port_wr_hi),
      .port_rd_limited(port_rd_limited),
      .port_wr_limited(port_wr_limited),
      .ch_rd_issue(ch_rd_issue),
      .ch_wr_issue(ch_wr_issue),
      .ret_valid(ret_valid),
      .ret_ready(ret_ready),
      .ret_port(ret_port),
      .ret_slot(ret_slot),
      .ret_data(ret_data)
  );

  // Merge channel grants
  wire [NP-1:0] port_grant_rd[0:NC-1];
  wire [NP-1:0] port_grant_wr[0:NC-1];

  // Channels
  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_ch
      wire [NP-1:0] rd_sel;
      wire [NP-1:0] wr_sel;
      wire [NP-1:0] rd_grant;
      wire [NP-1:0] wr_grant;

      // Route port requests by channel bit
      if (NC == 2) begin : g_route2
        assign rd_sel = port_rd_valid & (c == 1 ? port_rd_ch : ~port_rd_ch);
        assign wr_sel = port_wr_valid & (c == 1 ? port_wr_ch : ~port_wr_ch);
      end else begin : g_route1
        // The channel bit has no meaning with one channel
        wire unused_channel_bits = &{1'b0, port_rd_ch, port_wr_ch};

        assign rd_sel = port_rd_valid;
        assign wr_sel = port_wr_valid;
      end

      chn_channel #(
          .NUM_PORTS(NP),
          .RQ_DEPTH (RQ_DEPTH),
          .WQ_DEPTH (WQ_DEPTH),
          .NUM_BANKS(NUM_BANKS),
          .RRB_LINES(RRB_LINES)
      ) u_channel (
          .clk(clk),
          .rst_n(core_rst_n),
          .rd_req_valid(rd_sel),
          .rd_req_ready(rd_grant),
          .rd_req_lr(port_rd_lr),
          .rd_req_slot(port_rd_slot),
          .wr_req_valid(wr_sel),
          .wr_req_ready(wr_grant),
          .wr_req_lr(port_wr_lr),
          .wr_req_data(port_wr_data),
          .wr_req_be(port_wr_be),
          .port_rd_hi(port_rd_hi),
          .port_wr_hi(port_wr_hi),
          .port_rd_limited(port_rd_limited),
          .port_wr_limited(port_wr_limited),
          .rd_issue(ch_rd_issue[c*NP+:NP]),
          .wr_issue(ch_wr_issue[c*NP+:NP]),
          .cfg_port(cfg_port),
          .cfg_sched(cfg_sched),
          .cfg_ref(cfg_ref),
          .cfg_pwr(cfg_pwr),
          .cfg_phy(cfg_phy),
          .init_done(init_done),
          .sw_armed(sw_armed),
          .sw_swap(sw_swap),
          .sw_own_power(sw_own_power),
          .cur_rate(cur_rate),
          .tset_wr_en(tset_wr_en),
          .tset_wr_idx(tset_wr_idx),
          .tset_wr_data(tset_wr_data),
          .seq_cmd_valid(seq_cmd_valid[c]),
          .seq_cmd_cd(seq_cmd_cd[c*CHN_CD_W+:CHN_CD_W]),
          .seq_cmd_ready(seq_cmd_ready[c]),
          .seq_hold(seq_hold[c]),
          .active_empty(ch_active_empty[c]),
          .banks_closed(ch_banks_closed[c]),
          .banks_open(ch_banks_open[c]),
          .ref_clear(ch_ref_clear[c]),
          // Leave the clamped debt open, because the sequencer takes the signed level
          /* verilator lint_off PINCONNECTEMPTY */
          .ref_debt(),
          /* verilator lint_on PINCONNECTEMPTY */
          .ref_level(ch_ref_level[c*CHN_REF_LEVEL_W+:CHN_REF_LEVEL_W]),
          .ref_bank(ch_ref_bank[c*CHN_BANK_W+:CHN_BANK_W]),
          .ref_busy(ch_ref_busy[c]),
          .pstate(ch_pstate[c*CHN_PST_W+:CHN_PST_W]),
          .data_busy(ch_data_busy[c]),
          .phy_idle(ch_phy_idle[c]),
          .refab_issued(ch_refab_issued[c]),
          .refpb_issued(ch_refpb_issued[c]),
          .ref_late(ch_ref_late[c]),
          .seq_timing_ok(ch_seq_timing_ok[c]),
          .mrr_seq_valid(ch_mrr_valid[c]),
          .mrr_seq_data(ch_mrr_data[c*CHN_OP_W+:CHN_OP_W]),
          .busy(ch_busy[c]),
          .mr4_alarm(ch_mr4_alarm[c]),
          .drift_alarm(ch_drift_alarm[c]),
          .hs_timeout(ch_hs_timeout[c]),
          .bus_slots(ch_bus_slots[c*CHN_PHASES+:CHN_PHASES]),
          .queue_occ(ch_queue_occ[c*CHN_OCC_W+:CHN_OCC_W]),
          .ret_valid(ret_valid[c]),
          .ret_ready(ret_ready[c]),
          .ret_port(ret_port[c*CHN_PORT_W+:CHN_PORT_W]),
          .ret_slot(ret_slot[c*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W]),
          .ret_data(ret_data[c*CHN_LINE_W+:CHN_LINE_W]),
          .dfi_cmd(dfi_cmd[c*CHN_PHASES*CHN_CMD_W+:CHN_PHASES*CHN_CMD_W]),
          .dfi_bg(dfi_bg[c*CHN_PHASES*CHN_BG_W+:CHN_PHASES*CHN_BG_W]),
          .dfi_ba(dfi_ba[c*CHN_PHASES*CHN_BA_W+:CHN_PHASES*CHN_BA_W]),
          .dfi_row(dfi_row[c*CHN_PHASES*CHN_ROW_W+:CHN_PHASES*CHN_ROW_W]),
          .dfi_col(dfi_col[c*CHN_PHASES*CHN_COL_W+:CHN_PHASES*CHN_COL_W]),
          .dfi_bl16(dfi_bl16[c*CHN_PHASES+:CHN_PHASES]),
          .dfi_half(dfi_half[c*CHN_PHASES+:CHN_PHASES]),
          .dfi_ap(dfi_ap[c*CHN_PHASES+:CHN_PHASES]),
          .dfi_ma(dfi_ma[c*CHN_PHASES*CHN_MA_W+:CHN_PHASES*CHN_MA_W]),
          .dfi_op(dfi_op[c*CHN_PHASES*CHN_OP_W+:CHN_PHASES*CHN_OP_W]),
          .dfi_wrdata(dfi_wrdata[c*CHN_PHASES*CHN_PH_DATA_W+:CHN_PHASES*CHN_PH_DATA_W]),
          .dfi_wrdata_be(dfi_wrdata_be[c*CHN_PHASES*CHN_PH_BE_W+:CHN_PHASES*CHN_PH_BE_W]),
          .dfi_wrdata_en(dfi_wrdata_en[c*CHN_PHASES+:CHN_PHASES]),
          .dfi_rddata_en(dfi_rddata_en[c*CHN_PHASES+:CHN_PHASES]),
          .dfi_rddata(dfi_rddata[c*CHN_PHASES*CHN_PH_DATA_W+:CHN_PHASES*CHN_PH_DATA_W]),
          .dfi_rddata_valid(dfi_rddata_valid[c*CHN_PHASES+:CHN_PHASES]),
          .dfi_lp_req(dfi_lp_req[c]),
          .dfi_lp_wakeup(dfi_lp_wakeup[c*CHN_LP_WAKE_W+:CHN_LP_WAKE_W]),
          .dfi_lp_ack(dfi_lp_ack[c]),
          .dfi_phyupd_req(dfi_phyupd_req[c]),
          .dfi_phyupd_ack(dfi_phyupd_ack[c]),
          .dfi_ctrlupd_req(dfi_ctrlupd_req[c]),
          .dfi_ctrlupd_ack(dfi_ctrlupd_ack[c]),
          .dfi_retrain_req(dfi_retrain_req[c]),
          .dfi_retrain_ack(dfi_retrain_ack[c]),
          .dfi_wck_en(dfi_wck_en[c])
      );

      // Grants per port
      assign port_grant_rd[c] = rd_grant;
      assign port_grant_wr[c] = wr_grant;
    end
  endgenerate

  generate
    if (NC == 2) begin : g_grant2
      assign port_rd_ready = port_grant_rd[0] | port_grant_rd[1];
      assign port_wr_ready = port_grant_wr[0] | port_grant_wr[1];
    end else begin : g_grant1
      assign port_rd_ready = port_grant_rd[0];
      assign port_wr_ready = port_grant_wr[0];
    end
  endgenerate

  // Frequency switch and initialization sequencer
  chn_switch #(
      .NUM_CH(NC)
  ) u_switch (
      .clk(clk),
      .rst_n(core_rst_n),
      .cfg_init(cfg_init),
      .cfg_ref(cfg_ref),
      .cfg_phy(cfg_phy),
      .ctl_init_start(ctl_init_start),
      .ctl_sw_req(ctl_sw_req),
      .ctl_sw_target(ctl_sw_target),
      .gov_req(gov_req),
      .gov_target(gov_target),
      .prof_sel(prof_sel),
      .prof_tp_idx(prof_tp_idx),
      .prof_tp_data(prof_tp_data),
      .prof_mr_idx(prof_mr_idx),
      .prof_mr_data(prof_mr_data),
      .prof_committed(prof_committed),
      .prof_loading(prof_loading),
      .tset_wr_en(tset_wr_en),
      .tset_wr_idx(tset_wr_idx),
      .tset_wr_data(tset_wr_data),
      .seq_cmd_valid(seq_cmd_valid),
      .seq_cmd_cd(seq_cmd_cd),
      .seq_cmd_ready(seq_cmd_ready),
      .ch_active_empty(ch_active_empty),
      .ch_banks_closed(ch_banks_closed),
      .ch_banks_open(ch_banks_open),
      .ch_ref_clear(ch_ref_clear),
      .ch_ref_level(ch_ref_level),
      .ch_ref_bank(ch_ref_bank),
      .ch_ref_busy(ch_ref_busy),
      .ch_pstate(ch_pstate),
      .ch_data_busy(ch_data_busy),
      .ch_phy_idle(ch_phy_idle),
      .ch_refab_issued(ch_refab_issued),
      .ch_refpb_issued(ch_refpb_issued),
      .ch_ref_late(ch_ref_late),
      .ch_seq_timing_ok(ch_seq_timing_ok),
      .ch_mrr_valid(ch_mrr_valid),
      .ch_mrr_data(ch_mrr_data),
      .init_done(init_done),
      .sw_busy(sw_busy),
      .sw_armed(sw_armed),
      .sw_swap(sw_swap),
      .sw_own_power(sw_own_power),
      .seq_hold(seq_hold),
      .cur_rate(cur_rate),
      .sw_done(sw_done),
      .sw_blackout(sw_blackout),
      .hs_timeout(sw_hs_timeout),
      .sw_pending(sw_pending),
      .sw_pending_target(sw_pending_target),
      .dfi_reset_n(dfi_reset_n),
      .dfi_init_start(dfi_init_start),
      .dfi_init_complete(dfi_init_complete),
      .dfi_frequency(dfi_frequency)
  );

  // Count a SWITCH.REQ write as a request from the cycle the register file takes it
  wire gov_sw_request = ctl_sw_req | sw_pending |
      (reg_req & reg_write & (reg_addr == CHN_REG_SWITCH) & reg_wdata[8]);

  // Rate governor
  chn_governor #(
      .NUM_CH(NC)
  ) u_governor (
      .clk(clk),
      .rst_n(core_rst_n),
      .cfg_gov(cfg_gov),
      .init_done(init_done),
      .sw_busy(sw_busy),
      .sw_request(gov_sw_request),
      .cur_rate(cur_rate),
      .ch_bus_slots(ch_bus_slots),
      .ch_queue_occ(ch_queue_occ),
      .gov_req(gov_req),
      .gov_target(gov_target)
  );

endmodule
