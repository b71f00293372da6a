// Chinon-DMC netlist with build sizes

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

  // Size parameters are read only by the port declarations
  chn_dmc_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .pclk(pclk),
      .presetn(presetn),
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
      .irq(irq),
      .dfi_reset_n(dfi_reset_n),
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
      .dfi_init_start(dfi_init_start),
      .dfi_init_complete(dfi_init_complete),
      .dfi_frequency(dfi_frequency),
      .dfi_lp_req(dfi_lp_req),
      .dfi_lp_wakeup(dfi_lp_wakeup),
      .dfi_lp_ack(dfi_lp_ack),
      .dfi_phyupd_req(dfi_phyupd_req),
      .dfi_phyupd_ack(dfi_phyupd_ack),
      .dfi_ctrlupd_req(dfi_ctrlupd_req),
      .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
      .dfi_retrain_req(dfi_retrain_req),
      .dfi_retrain_ack(dfi_retrain_ack),
      .dfi_wck_en(dfi_wck_en)
  );

endmodule
