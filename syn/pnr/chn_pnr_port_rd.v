// Layout harness of the port's read side and reorder buffer

module chn_pnr_port_rd #(
    parameter integer NUM_CH = 2
) (
    clk,
    rst_n,
    cfg_map,
    accept_en,
    now,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arvalid,
    s_axi_arready,
    rd_req_valid,
    rd_req_ready,
    rd_req_ch,
    rd_req_lr,
    rd_req_slot,
    rob_wr_valid,
    rob_wr_slot,
    rob_wr_data,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready,
    stat_lat_valid,
    stat_lat_value,
    busy
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer STAMP_W = 19;
  localparam integer PAGE_W = 12;
  localparam integer LINES_W = 7;

  input wire clk;
  input wire rst_n;
  input wire [CHN_CM_W-1:0] cfg_map;
  input wire accept_en;
  input wire [STAMP_W-1:0] now;
  input wire [CHN_AXI_ID_W-1:0] s_axi_arid;
  input wire [CHN_AXI_ADDR_W-1:0] s_axi_araddr;
  input wire [CHN_AXI_LEN_W-1:0] s_axi_arlen;
  input wire [2:0] s_axi_arsize;
  input wire [1:0] s_axi_arburst;
  input wire s_axi_arvalid;
  output wire s_axi_arready;
  output wire rd_req_valid;
  input wire rd_req_ready;
  output wire rd_req_ch;
  output wire [CHN_LR_W-1:0] rd_req_lr;
  output wire [CHN_ROB_SLOT_W-1:0] rd_req_slot;
  input wire rob_wr_valid;
  input wire [CHN_ROB_SLOT_W-1:0] rob_wr_slot;
  input wire [CHN_LINE_W-1:0] rob_wr_data;
  output wire [CHN_AXI_ID_W-1:0] s_axi_rid;
  output wire [CHN_AXI_DATA_W-1:0] s_axi_rdata;
  output wire [1:0] s_axi_rresp;
  output wire s_axi_rlast;
  output wire s_axi_rvalid;
  input wire s_axi_rready;
  output wire stat_lat_valid;
  output wire [15:0] stat_lat_value;
  output wire busy;

  // Acceptance and time stamp, registers of the port
  reg accept_en_q;
  reg [STAMP_W-1:0] now_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_en_q <= 1'b0;
      now_q <= {STAMP_W{1'b0}};
    end else begin
      accept_en_q <= accept_en;
      now_q <= now;
    end
  end

  // Reservation, start and link between the read side and the reorder buffer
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

  chn_port_rd #(
      .NUM_CH (NUM_CH),
      .STAMP_W(STAMP_W)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_map(cfg_map),
      .accept_en(accept_en_q),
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

  assign busy = rd_busy | rob_busy;

endmodule
