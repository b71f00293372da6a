// Queue admission of one direction

module chn_admit_side #(
    parameter integer NUM_PORTS = 6,
    parameter integer RQ_DEPTH  = 64,
    parameter integer PAYLOAD_W = 32
) (
    clk,
    rst_n,
    req_valid,
    req_ready,
    req_payload,
    port_hi,
    port_cap,
    adm_copy,
    adm_open,
    full,
    port_count,
    adm_en,
    adm_port,
    adm_payload
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer CNT_W = $clog2(RQ_DEPTH + 1);
  localparam integer CMP_W = 9;
  localparam integer PORT_SPAN = 1 << CHN_PORT_W;

  input wire clk;
  input wire rst_n;
  input wire [NUM_PORTS-1:0] req_valid;
  output wire [NUM_PORTS-1:0] req_ready;
  input wire [NUM_PORTS*PAYLOAD_W-1:0] req_payload;
  input wire [NUM_PORTS-1:0] port_hi;
  input wire [NUM_PORTS*CHN_CP_CAP_W-1:0] port_cap;
  input wire adm_copy;
  input wire [1:0] adm_open;
  input wire [1:0] full;
  input wire [2*NUM_PORTS*CNT_W-1:0] port_count;
  output wire adm_en;
  output reg [CHN_PORT_W-1:0] adm_port;
  output reg [PAYLOAD_W-1:0] adm_payload;

  integer p;
  integer k;
  integer c;

  // Ports with room in each copy, selected by the admission copy last because the copy
  // can change with the swap pulse of this cycle
  reg [2*NUM_PORTS-1:0] room;

  always @(*) begin
    for (c = 0; c < 2; c = c + 1) begin
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        room[c*NUM_PORTS+p] = adm_open[c] & ~full[c] &
            ({{(CMP_W - CHN_CP_CAP_W) {1'b0}}, port_cap[p*CHN_CP_CAP_W+:CHN_CP_CAP_W]} >
             {{(CMP_W - CNT_W) {1'b0}}, port_count[(c*NUM_PORTS+p)*CNT_W+:CNT_W]});
      end
    end
  end

  wire [NUM_PORTS-1:0] req = req_valid &
      (adm_copy ? room[NUM_PORTS+:NUM_PORTS] : room[0+:NUM_PORTS]);

  // Prefer the high regulator tier
  wire [NUM_PORTS-1:0] pool = (|(req & port_hi)) ? (req & port_hi) : req;

  // Pool over the whole port field
  reg [PORT_SPAN-1:0] pool_all;

  always @(*) begin
    pool_all = {PORT_SPAN{1'b0}};
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      pool_all[p] = pool[p];
    end
  end

  // Round robin after the last grant
  reg [CHN_PORT_W-1:0] last_q;
  reg [ NUM_PORTS-1:0] grant;
  reg [CHN_PORT_W-1:0] grant_idx;
  reg [  CHN_PORT_W:0] cand;

  always @(*) begin
    grant = {NUM_PORTS{1'b0}};
    grant_idx = {CHN_PORT_W{1'b0}};
    cand = {(CHN_PORT_W + 1) {1'b0}};
    for (k = NUM_PORTS; k >= 1; k = k - 1) begin
      cand = {1'b0, last_q} + k[CHN_PORT_W:0];
      if (cand >= NUM_PORTS[CHN_PORT_W:0]) begin
        cand = cand - NUM_PORTS[CHN_PORT_W:0];
      end
      if (pool_all[cand[CHN_PORT_W-1:0]]) begin
        grant_idx = cand[CHN_PORT_W-1:0];
      end
    end
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      grant[p] = (|pool) & (grant_idx == p[CHN_PORT_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= NUM_PORTS[CHN_PORT_W-1:0] - 1'b1;
    end else if (|pool) begin
      last_q <= grant_idx;
    end
  end

  assign req_ready = grant;
  assign adm_en = |pool;

  // Select the granted request
  always @(*) begin
    adm_port = grant_idx;
    adm_payload = {PAYLOAD_W{1'b0}};
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      adm_payload = adm_payload | ({PAYLOAD_W{grant[p]}} & req_payload[p*PAYLOAD_W+:PAYLOAD_W]);
    end
  end

endmodule
