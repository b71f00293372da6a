// Queue admission

module chn_admit #(
    parameter integer NUM_PORTS = 6,
    parameter integer RQ_DEPTH  = 64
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
    cfg_port,
    adm_copy,
    adm_open,
    rd_full,
    wr_full,
    rd_port_count,
    wr_port_count,
    adm_rd_en,
    adm_rd_port,
    adm_rd_lr,
    adm_rd_tag,
    adm_wr_en,
    adm_wr_port,
    adm_wr_lr,
    adm_wr_line
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer CNT_W = $clog2(RQ_DEPTH + 1);
  localparam integer WD_W = CHN_LINE_W + CHN_LINE_BE_W;
  localparam integer RD_PAYLOAD_W = CHN_ROB_SLOT_W + CHN_LR_W;
  localparam integer WR_PAYLOAD_W = WD_W + CHN_LR_W;

  input wire clk;
  input wire rst_n;
  input wire [NUM_PORTS-1:0] rd_req_valid;
  output wire [NUM_PORTS-1:0] rd_req_ready;
  input wire [NUM_PORTS*CHN_LR_W-1:0] rd_req_lr;
  input wire [NUM_PORTS*CHN_ROB_SLOT_W-1:0] rd_req_slot;
  input wire [NUM_PORTS-1:0] wr_req_valid;
  output wire [NUM_PORTS-1:0] wr_req_ready;
  input wire [NUM_PORTS*CHN_LR_W-1:0] wr_req_lr;
  input wire [NUM_PORTS*CHN_LINE_W-1:0] wr_req_data;
  input wire [NUM_PORTS*CHN_LINE_BE_W-1:0] wr_req_be;
  input wire [NUM_PORTS-1:0] port_rd_hi;
  input wire [NUM_PORTS-1:0] port_wr_hi;
  // Admission reads only the caps of each port's settings
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NUM_PORTS*CHN_CP_W-1:0] cfg_port;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire adm_copy;
  input wire [1:0] adm_open;
  input wire [1:0] rd_full;
  input wire [1:0] wr_full;
  input wire [2*NUM_PORTS*CNT_W-1:0] rd_port_count;
  input wire [2*NUM_PORTS*CNT_W-1:0] wr_port_count;
  output wire adm_rd_en;
  output wire [CHN_PORT_W-1:0] adm_rd_port;
  output wire [CHN_LR_W-1:0] adm_rd_lr;
  output wire [CHN_ROB_SLOT_W-1:0] adm_rd_tag;
  output wire adm_wr_en;
  output wire [CHN_PORT_W-1:0] adm_wr_port;
  output wire [CHN_LR_W-1:0] adm_wr_lr;
  output wire [WD_W-1:0] adm_wr_line;

  genvar p;

  // Requests and caps of each port
  wire [NUM_PORTS*RD_PAYLOAD_W-1:0] rd_payload;
  wire [NUM_PORTS*WR_PAYLOAD_W-1:0] wr_payload;
  wire [NUM_PORTS*CHN_CP_CAP_W-1:0] rd_cap;
  wire [NUM_PORTS*CHN_CP_CAP_W-1:0] wr_cap;

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      assign rd_payload[p*RD_PAYLOAD_W+:RD_PAYLOAD_W] = {
        rd_req_slot[p*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W], rd_req_lr[p*CHN_LR_W+:CHN_LR_W]
      };
      assign wr_payload[p*WR_PAYLOAD_W+:WR_PAYLOAD_W] = {
        wr_req_be[p*CHN_LINE_BE_W+:CHN_LINE_BE_W],
        wr_req_data[p*CHN_LINE_W+:CHN_LINE_W],
        wr_req_lr[p*CHN_LR_W+:CHN_LR_W]
      };
      assign rd_cap[p*CHN_CP_CAP_W+:CHN_CP_CAP_W] = cfg_port[p*CHN_CP_W+CHN_CP_RD_CAP+:CHN_CP_CAP_W];
      assign wr_cap[p*CHN_CP_CAP_W+:CHN_CP_CAP_W] = cfg_port[p*CHN_CP_W+CHN_CP_WR_CAP+:CHN_CP_CAP_W];
    end
  endgenerate

  // Admit one read and one write per cycle
  chn_admit_side #(
      .NUM_PORTS(NUM_PORTS),
      .RQ_DEPTH (RQ_DEPTH),
      .PAYLOAD_W(RD_PAYLOAD_W)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(rd_req_valid),
      .req_ready(rd_req_ready),
      .req_payload(rd_payload),
      .port_hi(port_rd_hi),
      .port_cap(rd_cap),
      .adm_copy(adm_copy),
      .adm_open(adm_open),
      .full(rd_full),
      .port_count(rd_port_count),
      .adm_en(adm_rd_en),
      .adm_port(adm_rd_port),
      .adm_payload({adm_rd_tag, adm_rd_lr})
  );

  chn_admit_side #(
      .NUM_PORTS(NUM_PORTS),
      .RQ_DEPTH (RQ_DEPTH),
      .PAYLOAD_W(WR_PAYLOAD_W)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(wr_req_valid),
      .req_ready(wr_req_ready),
      .req_payload(wr_payload),
      .port_hi(port_wr_hi),
      .port_cap(wr_cap),
      .adm_copy(adm_copy),
      .adm_open(adm_open),
      .full(wr_full),
      .port_count(wr_port_count),
      .adm_en(adm_wr_en),
      .adm_port(adm_wr_port),
      .adm_payload({adm_wr_line, adm_wr_lr})
  );

endmodule
