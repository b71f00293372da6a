// AXI port front end

// The port number names the instance only, since every port is built alike
/* verilator lint_off UNUSEDPARAM */
module chn_port #(
    parameter integer NUM_CH  = 2,
    parameter integer PORT_ID = 0
    /* verilator lint_on UNUSEDPARAM */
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
    init_done,
    rd_req_valid,
    rd_req_ready,
    rd_req_ch,
    rd_req_lr,
    rd_req_slot,
    wr_req_valid,
    wr_req_ready,
    wr_req_ch,
    wr_req_lr,
    wr_req_data,
    wr_req_be,
    rob_wr_valid,
    rob_wr_slot,
    rob_wr_data,
    busy,
    stat_rd_beat,
    stat_wr_beat,
    stat_lat_valid,
    stat_lat_value
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  input wire clk;
  input wire rst_n;

  input wire [CHN_AXI_ID_W-1:0] s_axi_awid;
  input wire [CHN_AXI_ADDR_W-1:0] s_axi_awaddr;
  input wire [CHN_AXI_LEN_W-1:0] s_axi_awlen;
  input wire [2:0] s_axi_awsize;
  input wire [1:0] s_axi_awburst;
  input wire s_axi_awlock;
  input wire [3:0] s_axi_awcache;
  input wire [2:0] s_axi_awprot;
  input wire [3:0] s_axi_awqos;
  input wire s_axi_awvalid;
  output wire s_axi_awready;

  input wire [CHN_AXI_DATA_W-1:0] s_axi_wdata;
  input wire [CHN_AXI_STRB_W-1:0] s_axi_wstrb;
  input wire s_axi_wlast;
  input wire s_axi_wvalid;
  output wire s_axi_wready;

  output wire [CHN_AXI_ID_W-1:0] s_axi_bid;
  output wire [1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  input wire s_axi_bready;

  input wire [CHN_AXI_ID_W-1:0] s_axi_arid;
  input wire [CHN_AXI_ADDR_W-1:0] s_axi_araddr;
  input wire [CHN_AXI_LEN_W-1:0] s_axi_arlen;
  input wire [2:0] s_axi_arsize;
  input wire [1:0] s_axi_arburst;
  input wire s_axi_arlock;
  input wire [3:0] s_axi_arcache;
  input wire [2:0] s_axi_arprot;
  input wire [3:0] s_axi_arqos;
  input wire s_axi_arvalid;
  output wire s_axi_arready;

  output wire [CHN_AXI_ID_W-1:0] s_axi_rid;
  output wire [CHN_AXI_DATA_W-1:0] s_axi_rdata;
  output wire [1:0] s_axi_rresp;
  output wire s_axi_rlast;
  output wire s_axi_rvalid;
  input wire s_axi_rready;

  input wire [CHN_CM_W-1:0] cfg_map;
  input wire init_done;

  output wire rd_req_valid;
  input wire rd_req_ready;
  output wire rd_req_ch;
  output wire [CHN_LR_W-1:0] rd_req_lr;
  output wire [CHN_ROB_SLOT_W-1:0] rd_req_slot;

  output wire wr_req_valid;
  input wire wr_req_ready;
  output wire wr_req_ch;
  output wire [CHN_LR_W-1:0] wr_req_lr;
  output wire [CHN_LINE_W-1:0] wr_req_data;
  output wire [CHN_LINE_BE_W-1:0] wr_req_be;

  input wire rob_wr_valid;
  input wire [CHN_ROB_SLOT_W-1:0] rob_wr_slot;
  input wire [CHN_LINE_W-1:0] rob_wr_data;

  output wire busy;
  output wire stat_rd_beat;
  output wire stat_wr_beat;
  output wire stat_lat_valid;
  output wire [15:0] stat_lat_value;

  localparam integer STAMP_W = 19;
  localparam integer PAGE_W = 12;
  localparam integer LINES_W = 7;

  // Sideband fields with no effect: exclusive accesses are done as normal accesses, and the
  // burst length alone marks the last W beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_sideband = ^{
    s_axi_awlock,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_awqos,
    s_axi_wlast,
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot,
    s_axi_arqos
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Count time and beats
  reg [STAMP_W-1:0] now_q;
  reg stat_rd_beat_q;
  wire wr_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= {STAMP_W{1'b0}};
      stat_rd_beat_q <= 1'b0;
    end else begin
      now_q <= now_q + 1'b1;
      stat_rd_beat_q <= s_axi_rvalid & s_axi_rready;
    end
  end

  assign stat_rd_beat = stat_rd_beat_q;
  assign stat_wr_beat = wr_beat;

  // Split reads and reorder their data
  wire rsv_valid;
  wire [LINES_W-1:0] rsv_lines;
  wire [CHN_ROB_SLOT_W:0] rsv_avail;
  wire [1:0] rsv_freed;
  wire [CHN_ROB_SLOT_W-1:0] free_slot;
  wire free_pop;
  wire start_valid;
  wire [CHN_ROB_SLOT_W-1:0] start_handle;
  wire [CHN_AXI_ID_W-1:0] start_id;
  wire [CHN_AXI_LEN_W-1:0] start_len;
  wire [2:0] start_size;
  wire [PAGE_W-1:0] start_addr;
  wire [PAGE_W-1:0] start_beat_mask;
  wire [1:0] start_resp;
  wire [STAMP_W-1:0] start_stamp;
  wire [LINES_W-1:0] start_lines;
  wire link_valid;
  wire [CHN_ROB_SLOT_W-1:0] link_prev;
  wire [CHN_ROB_SLOT_W-1:0] link_slot;
  wire rd_busy;
  wire rob_busy;
  wire wr_busy;

  chn_port_rd #(
      .NUM_CH (NUM_CH),
      .STAMP_W(STAMP_W)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_map(cfg_map),
      .accept_en(init_done),
      .now(now_q),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req_ch(rd_req_ch),
      .rd_req_lr(rd_req_lr),
      .rd_req_slot(rd_req_slot),
      .rsv_valid(rsv_valid),
      .rsv_lines(rsv_lines),
      .rsv_avail(rsv_avail),
      .rsv_freed(rsv_freed),
      .free_slot(free_slot),
      .free_pop(free_pop),
      .start_valid(start_valid),
      .start_handle(start_handle),
      .start_id(start_id),
      .start_len(start_len),
      .start_size(start_size),
      .start_addr(start_addr),
      .start_beat_mask(start_beat_mask),
      .start_resp(start_resp),
      .start_stamp(start_stamp),
      .start_lines(start_lines),
      .link_valid(link_valid),
      .link_prev(link_prev),
      .link_slot(link_slot),
      .busy(rd_busy)
  );

  chn_rob #(
      .STAMP_W(STAMP_W)
  ) u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .now(now_q),
      .rsv_valid(rsv_valid),
      .rsv_lines(rsv_lines),
      .rsv_avail(rsv_avail),
      .rsv_freed(rsv_freed),
      .free_slot(free_slot),
      .free_pop(free_pop),
      .start_valid(start_valid),
      .start_handle(start_handle),
      .start_id(start_id),
      .start_len(start_len),
      .start_size(start_size),
      .start_addr(start_addr),
      .start_beat_mask(start_beat_mask),
      .start_resp(start_resp),
      .start_stamp(start_stamp),
      .start_lines(start_lines),
      .link_valid(link_valid),
      .link_prev(link_prev),
      .link_slot(link_slot),
      .rob_wr_valid(rob_wr_valid),
      .rob_wr_slot(rob_wr_slot),
      .rob_wr_data(rob_wr_data),
      .r_id(s_axi_rid),
      .r_data(s_axi_rdata),
      .r_resp(s_axi_rresp),
      .r_last(s_axi_rlast),
      .r_valid(s_axi_rvalid),
      .r_ready(s_axi_rready),
      .busy(rob_busy),
      .stat_lat_valid(stat_lat_valid),
      .stat_lat_value(stat_lat_value)
  );

  // Collect writes into lines
  chn_port_wr #(
      .NUM_CH(NUM_CH)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_map(cfg_map),
      .accept_en(init_done),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req_ch(wr_req_ch),
      .wr_req_lr(wr_req_lr),
      .wr_req_data(wr_req_data),
      .wr_req_be(wr_req_be),
      .w_beat(wr_beat),
      .busy(wr_busy)
  );

  assign busy = rd_busy | rob_busy | wr_busy;

endmodule
