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
  localparam integer CMP_W = 9;
  localparam integer PORT_SPAN = 1 << CHN_PORT_W;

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
  input wire [NUM_PORTS*CHN_CP_W-1:0] cfg_port;
  input wire adm_copy;
  input wire [1:0] adm_open;
  input wire [1:0] rd_full;
  input wire [1:0] wr_full;
  input wire [2*NUM_PORTS*CNT_W-1:0] rd_port_count;
  input wire [2*NUM_PORTS*CNT_W-1:0] wr_port_count;
  output wire adm_rd_en;
  output reg [CHN_PORT_W-1:0] adm_rd_port;
  output reg [CHN_LR_W-1:0] adm_rd_lr;
  output reg [CHN_ROB_SLOT_W-1:0] adm_rd_tag;
  output wire adm_wr_en;
  output reg [CHN_PORT_W-1:0] adm_wr_port;
  output reg [CHN_LR_W-1:0] adm_wr_lr;
  output reg [WD_W-1:0] adm_wr_line;

  integer p;
  integer k;

  // Ports with room in each copy, selected by the admission copy last because the copy
  // can change with the swap pulse of this cycle
  reg [2*NUM_PORTS-1:0] rd_room;
  reg [2*NUM_PORTS-1:0] wr_room;
  integer c;

  always @(*) begin
    for (c = 0; c < 2; c = c + 1) begin
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        rd_room[c*NUM_PORTS+p] = adm_open[c] & ~rd_full[c] &
            ({{(CMP_W - CHN_CP_CAP_W) {1'b0}}, cfg_port[p*CHN_CP_W+CHN_CP_RD_CAP+:CHN_CP_CAP_W]} >
             {{(CMP_W - CNT_W) {1'b0}}, rd_port_count[(c*NUM_PORTS+p)*CNT_W+:CNT_W]});
        wr_room[c*NUM_PORTS+p] = adm_open[c] & ~wr_full[c] &
            ({{(CMP_W - CHN_CP_CAP_W) {1'b0}}, cfg_port[p*CHN_CP_W+CHN_CP_WR_CAP+:CHN_CP_CAP_W]} >
             {{(CMP_W - CNT_W) {1'b0}}, wr_port_count[(c*NUM_PORTS+p)*CNT_W+:CNT_W]});
      end
    end
  end

  wire [NUM_PORTS-1:0] rd_req = rd_req_valid &
      (adm_copy ? rd_room[NUM_PORTS+:NUM_PORTS] : rd_room[0+:NUM_PORTS]);
  wire [NUM_PORTS-1:0] wr_req = wr_req_valid &
      (adm_copy ? wr_room[NUM_PORTS+:NUM_PORTS] : wr_room[0+:NUM_PORTS]);

  // Prefer the high regulator tier
  wire [NUM_PORTS-1:0] rd_pool = (|(rd_req & port_rd_hi)) ? (rd_req & port_rd_hi) : rd_req;
  wire [NUM_PORTS-1:0] wr_pool = (|(wr_req & port_wr_hi)) ? (wr_req & port_wr_hi) : wr_req;

  // Pools over the whole port field
  reg [PORT_SPAN-1:0] rd_pool_all;
  reg [PORT_SPAN-1:0] wr_pool_all;

  always @(*) begin
    rd_pool_all = {PORT_SPAN{1'b0}};
    wr_pool_all = {PORT_SPAN{1'b0}};
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      rd_pool_all[p] = rd_pool[p];
      wr_pool_all[p] = wr_pool[p];
    end
  end

  // Round robin after the last grant
  reg [CHN_PORT_W-1:0] rd_last_q;
  reg [CHN_PORT_W-1:0] wr_last_q;
  reg [ NUM_PORTS-1:0] rd_grant;
  reg [ NUM_PORTS-1:0] wr_grant;
  reg [CHN_PORT_W-1:0] rd_grant_idx;
  reg [CHN_PORT_W-1:0] wr_grant_idx;
  reg [  CHN_PORT_W:0] cand;

  always @(*) begin
    rd_grant = {NUM_PORTS{1'b0}};
    wr_grant = {NUM_PORTS{1'b0}};
    rd_grant_idx = {CHN_PORT_W{1'b0}};
    wr_grant_idx = {CHN_PORT_W{1'b0}};
    cand = {(CHN_PORT_W + 1) {1'b0}};
    for (k = NUM_PORTS; k >= 1; k = k - 1) begin
      cand = {1'b0, rd_last_q} + k[CHN_PORT_W:0];
      if (cand >= NUM_PORTS[CHN_PORT_W:0]) begin
        cand = cand - NUM_PORTS[CHN_PORT_W:0];
      end
      if (rd_pool_all[cand[CHN_PORT_W-1:0]]) begin
        rd_grant_idx = cand[CHN_PORT_W-1:0];
      end
      cand = {1'b0, wr_last_q} + k[CHN_PORT_W:0];
      if (cand >= NUM_PORTS[CHN_PORT_W:0]) begin
        cand = cand - NUM_PORTS[CHN_PORT_W:0];
      end
      if (wr_pool_all[cand[CHN_PORT_W-1:0]]) begin
        wr_grant_idx = cand[CHN_PORT_W-1:0];
      end
    end
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      rd_grant[p] = (|rd_pool) & (rd_grant_idx == p[CHN_PORT_W-1:0]);
      wr_grant[p] = (|wr_pool) & (wr_grant_idx == p[CHN_PORT_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_last_q <= NUM_PORTS[CHN_PORT_W-1:0] - 1'b1;
      wr_last_q <= NUM_PORTS[CHN_PORT_W-1:0] - 1'b1;
    end else begin
      if (|rd_pool) begin
        rd_last_q <= rd_grant_idx;
      end
      if (|wr_pool) begin
        wr_last_q <= wr_grant_idx;
      end
    end
  end

  assign rd_req_ready = rd_grant;
  assign wr_req_ready = wr_grant;
  assign adm_rd_en = |rd_pool;
  assign adm_wr_en = |wr_pool;

  // Select the granted requests
  always @(*) begin
    adm_rd_port = rd_grant_idx;
    adm_wr_port = wr_grant_idx;
    adm_rd_lr   = {CHN_LR_W{1'b0}};
    adm_rd_tag  = {CHN_ROB_SLOT_W{1'b0}};
    adm_wr_lr   = {CHN_LR_W{1'b0}};
    adm_wr_line = {WD_W{1'b0}};
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      adm_rd_lr = adm_rd_lr | ({CHN_LR_W{rd_grant[p]}} & rd_req_lr[p*CHN_LR_W+:CHN_LR_W]);
      adm_rd_tag = adm_rd_tag |
          ({CHN_ROB_SLOT_W{rd_grant[p]}} & rd_req_slot[p*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W]);
      adm_wr_lr = adm_wr_lr | ({CHN_LR_W{wr_grant[p]}} & wr_req_lr[p*CHN_LR_W+:CHN_LR_W]);
      adm_wr_line = adm_wr_line | ({WD_W{wr_grant[p]}} &
          {wr_req_be[p*CHN_LINE_BE_W+:CHN_LINE_BE_W], wr_req_data[p*CHN_LINE_W+:CHN_LINE_W]});
    end
  end

endmodule
