// Port array and read return

module chn_port_array #(
    parameter integer NUM_CH = 2,
    parameter integer NUM_PORTS = 6,
    parameter integer RQ_DEPTH = 64,
    parameter integer WQ_DEPTH = 32
) (
    clk,
    rst_n,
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
    cfg_map,
    cfg_port,
    init_done,
    port_rd_valid,
    port_rd_ready,
    port_rd_ch,
    port_rd_lr,
    port_rd_slot,
    port_wr_valid,
    port_wr_ready,
    port_wr_ch,
    port_wr_lr,
    port_wr_data,
    port_wr_be,
    port_busy,
    stat_rd_beat,
    stat_wr_beat,
    stat_lat_valid,
    stat_lat_value,
    port_rd_hi,
    port_wr_hi,
    port_rd_limited,
    port_wr_limited,
    ch_rd_issue,
    ch_wr_issue,
    ret_valid,
    ret_ready,
    ret_port,
    ret_slot,
    ret_data
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NP = NUM_PORTS;
  localparam integer NC = NUM_CH;

  input wire clk;
  input wire rst_n;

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

  // Address map and port settings
  input wire [CHN_CM_W-1:0] cfg_map;
  input wire [NP*CHN_CP_W-1:0] cfg_port;
  input wire init_done;

  // Line requests to the channels
  output wire [NP-1:0] port_rd_valid;
  input wire [NP-1:0] port_rd_ready;
  output wire [NP-1:0] port_rd_ch;
  output wire [NP*CHN_LR_W-1:0] port_rd_lr;
  output wire [NP*CHN_ROB_SLOT_W-1:0] port_rd_slot;
  output wire [NP-1:0] port_wr_valid;
  input wire [NP-1:0] port_wr_ready;
  output wire [NP-1:0] port_wr_ch;
  output wire [NP*CHN_LR_W-1:0] port_wr_lr;
  output wire [NP*CHN_LINE_W-1:0] port_wr_data;
  output wire [NP*CHN_LINE_BE_W-1:0] port_wr_be;
  output wire [NP-1:0] port_busy;

  // Port statistics
  output wire [NP-1:0] stat_rd_beat;
  output wire [NP-1:0] stat_wr_beat;
  output wire [NP-1:0] stat_lat_valid;
  output wire [NP*CHN_STAT_W-1:0] stat_lat_value;

  // Regulator tiers and token takes
  output wire [NP-1:0] port_rd_hi;
  output wire [NP-1:0] port_wr_hi;
  output wire [NP-1:0] port_rd_limited;
  output wire [NP-1:0] port_wr_limited;
  input wire [NC*NP-1:0] ch_rd_issue;
  input wire [NC*NP-1:0] ch_wr_issue;

  // Read return from the channels
  input wire [NC-1:0] ret_valid;
  output wire [NC-1:0] ret_ready;
  input wire [NC*CHN_PORT_W-1:0] ret_port;
  input wire [NC*CHN_ROB_SLOT_W-1:0] ret_slot;
  input wire [NC*CHN_LINE_W-1:0] ret_data;

  // Reorder buffer writes
  wire [NP-1:0] rob_wr_valid;
  wire [NP*CHN_ROB_SLOT_W-1:0] rob_wr_slot;
  wire [NP*CHN_LINE_W-1:0] rob_wr_data;

  // Ports and regulators
  genvar p;
  generate
    for (p = 0; p < NP; p = p + 1) begin : g_port
      wire [CHN_TAKE_W-1:0] rd_take;
      wire [CHN_TAKE_W-1:0] wr_take;

      chn_port #(
          .NUM_CH (NC),
          .PORT_ID(p)
      ) u_port (
          .clk(clk),
          .rst_n(rst_n),
          .s_axi_awid(s_axi_awid[p*CHN_AXI_ID_W+:CHN_AXI_ID_W]),
          .s_axi_awaddr(s_axi_awaddr[p*CHN_AXI_ADDR_W+:CHN_AXI_ADDR_W]),
          .s_axi_awlen(s_axi_awlen[p*CHN_AXI_LEN_W+:CHN_AXI_LEN_W]),
          .s_axi_awsize(s_axi_awsize[p*CHN_AXI_SIZE_W+:CHN_AXI_SIZE_W]),
          .s_axi_awburst(s_axi_awburst[p*CHN_AXI_BURST_W+:CHN_AXI_BURST_W]),
          .s_axi_awlock(s_axi_awlock[p]),
          .s_axi_awcache(s_axi_awcache[p*CHN_AXI_CACHE_W+:CHN_AXI_CACHE_W]),
          .s_axi_awprot(s_axi_awprot[p*CHN_AXI_PROT_W+:CHN_AXI_PROT_W]),
          .s_axi_awqos(s_axi_awqos[p*CHN_AXI_QOS_W+:CHN_AXI_QOS_W]),
          .s_axi_awvalid(s_axi_awvalid[p]),
          .s_axi_awready(s_axi_awready[p]),
          .s_axi_wdata(s_axi_wdata[p*CHN_AXI_DATA_W+:CHN_AXI_DATA_W]),
          .s_axi_wstrb(s_axi_wstrb[p*CHN_AXI_STRB_W+:CHN_AXI_STRB_W]),
          .s_axi_wlast(s_axi_wlast[p]),
          .s_axi_wvalid(s_axi_wvalid[p]),
          .s_axi_wready(s_axi_wready[p]),
          .s_axi_bid(s_axi_bid[p*CHN_AXI_ID_W+:CHN_AXI_ID_W]),
          .s_axi_bresp(s_axi_bresp[p*CHN_AXI_RESP_W+:CHN_AXI_RESP_W]),
          .s_axi_bvalid(s_axi_bvalid[p]),
          .s_axi_bready(s_axi_bready[p]),
          .s_axi_arid(s_axi_arid[p*CHN_AXI_ID_W+:CHN_AXI_ID_W]),
          .s_axi_araddr(s_axi_araddr[p*CHN_AXI_ADDR_W+:CHN_AXI_ADDR_W]),
          .s_axi_arlen(s_axi_arlen[p*CHN_AXI_LEN_W+:CHN_AXI_LEN_W]),
          .s_axi_arsize(s_axi_arsize[p*CHN_AXI_SIZE_W+:CHN_AXI_SIZE_W]),
          .s_axi_arburst(s_axi_arburst[p*CHN_AXI_BURST_W+:CHN_AXI_BURST_W]),
          .s_axi_arlock(s_axi_arlock[p]),
          .s_axi_arcache(s_axi_arcache[p*CHN_AXI_CACHE_W+:CHN_AXI_CACHE_W]),
          .s_axi_arprot(s_axi_arprot[p*CHN_AXI_PROT_W+:CHN_AXI_PROT_W]),
          .s_axi_arqos(s_axi_arqos[p*CHN_AXI_QOS_W+:CHN_AXI_QOS_W]),
          .s_axi_arvalid(s_axi_arvalid[p]),
          .s_axi_arready(s_axi_arready[p]),
          .s_axi_rid(s_axi_rid[p*CHN_AXI_ID_W+:CHN_AXI_ID_W]),
          .s_axi_rdata(s_axi_rdata[p*CHN_AXI_DATA_W+:CHN_AXI_DATA_W]),
          .s_axi_rresp(s_axi_rresp[p*CHN_AXI_RESP_W+:CHN_AXI_RESP_W]),
          .s_axi_rlast(s_axi_rlast[p]),
          .s_axi_rvalid(s_axi_rvalid[p]),
          .s_axi_rready(s_axi_rready[p]),
          .cfg_map(cfg_map),
          .init_done(init_done),
          .rd_req_valid(port_rd_valid[p]),
          .rd_req_ready(port_rd_ready[p]),
          .rd_req_ch(port_rd_ch[p]),
          .rd_req_lr(port_rd_lr[p*CHN_LR_W+:CHN_LR_W]),
          .rd_req_slot(port_rd_slot[p*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W]),
          .wr_req_valid(port_wr_valid[p]),
          .wr_req_ready(port_wr_ready[p]),
          .wr_req_ch(port_wr_ch[p]),
          .wr_req_lr(port_wr_lr[p*CHN_LR_W+:CHN_LR_W]),
          .wr_req_data(port_wr_data[p*CHN_LINE_W+:CHN_LINE_W]),
          .wr_req_be(port_wr_be[p*CHN_LINE_BE_W+:CHN_LINE_BE_W]),
          .rob_wr_valid(rob_wr_valid[p]),
          .rob_wr_slot(rob_wr_slot[p*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W]),
          .rob_wr_data(rob_wr_data[p*CHN_LINE_W+:CHN_LINE_W]),
          .busy(port_busy[p]),
          .stat_rd_beat(stat_rd_beat[p]),
          .stat_wr_beat(stat_wr_beat[p]),
          .stat_lat_valid(stat_lat_valid[p]),
          .stat_lat_value(stat_lat_value[p*CHN_STAT_W+:CHN_STAT_W])
      );

      // Token takes from both channels
      if (NC == 2) begin : g_take2
        assign rd_take = {1'b0, ch_rd_issue[p]} + {1'b0, ch_rd_issue[NP+p]};
        assign wr_take = {1'b0, ch_wr_issue[p]} + {1'b0, ch_wr_issue[NP+p]};
      end else begin : g_take1
        assign rd_take = {1'b0, ch_rd_issue[p]};
        assign wr_take = {1'b0, ch_wr_issue[p]};
      end

      chn_regulator #(
          .NUM_CH  (NC),
          .RQ_DEPTH(RQ_DEPTH),
          .WQ_DEPTH(WQ_DEPTH)
      ) u_regulator (
          .clk(clk),
          .rst_n(rst_n),
          .cfg_port(cfg_port[p*CHN_CP_W+:CHN_CP_W]),
          .rd_take(rd_take),
          .wr_take(wr_take),
          .rd_hi(port_rd_hi[p]),
          .wr_hi(port_wr_hi[p]),
          .rd_limited(port_rd_limited[p]),
          .wr_limited(port_wr_limited[p])
      );
    end
  endgenerate

  // Read return crossbar
  chn_return_xbar #(
      .NUM_CH(NC),
      .NUM_PORTS(NP)
  ) u_return_xbar (
      .clk(clk),
      .rst_n(rst_n),
      .ret_valid(ret_valid),
      .ret_ready(ret_ready),
      .ret_port(ret_port),
      .ret_slot(ret_slot),
      .ret_data(ret_data),
      .rob_wr_valid(rob_wr_valid),
      .rob_wr_slot(rob_wr_slot),
      .rob_wr_data(rob_wr_data)
  );

endmodule
