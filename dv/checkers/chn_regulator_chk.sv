// Token bucket bound checker

module chn_regulator_chk #(
    parameter int NUM_CH = 2,
    parameter int RQ_DEPTH = 64,
    parameter int WQ_DEPTH = 32,
    parameter int CNT_W = 26,
    parameter int FRAC_W = 16,
    parameter int CFG_W = 77,
    parameter int RD_BURST_POS = 19,
    parameter int WR_BURST_POS = 43
) (
    input logic clk,
    input logic rst_n,
    input logic [CFG_W-1:0] cfg_port,
    input logic signed [CNT_W-1:0] rd_count_q,
    input logic signed [CNT_W-1:0] wr_count_q
);

  // Debt allowed by the specification: eight stale-tier lines plus every
  // entry that can issue past the hard limit on all channels
  localparam longint RD_DEBT = 8 + longint'(RQ_DEPTH) * NUM_CH;
  localparam longint WR_DEBT = 8 + longint'(WQ_DEPTH) * NUM_CH;

  wire [7:0] rd_burst = cfg_port[RD_BURST_POS+:8];
  wire [7:0] wr_burst = cfg_port[WR_BURST_POS+:8];
  wire signed [63:0] rd_count = 64'(rd_count_q);
  wire signed [63:0] wr_count = 64'(wr_count_q);

  a_rd_within_burst :
  assert property (@(posedge clk) disable iff (!rst_n) rd_count <= (longint'($past(
      rd_burst
  )) <<< FRAC_W))
  else $error("chn_regulator_chk: read count above its burst size");

  a_wr_within_burst :
  assert property (@(posedge clk) disable iff (!rst_n) wr_count <= (longint'($past(
      wr_burst
  )) <<< FRAC_W))
  else $error("chn_regulator_chk: write count above its burst size");

  a_rd_debt_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rd_count >= -(RD_DEBT <<< FRAC_W))
  else $error("chn_regulator_chk: read debt beyond its bound");

  a_wr_debt_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wr_count >= -(WR_DEBT <<< FRAC_W))
  else $error("chn_regulator_chk: write debt beyond its bound");

  c_rd_debt :
  cover property (@(posedge clk) disable iff (!rst_n) rd_count < 0);
  c_rd_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      rd_count == (longint'(rd_burst) <<< FRAC_W) && rd_burst != 0);

endmodule

bind chn_regulator chn_regulator_chk #(
    .NUM_CH(NUM_CH),
    .RQ_DEPTH(RQ_DEPTH),
    .WQ_DEPTH(WQ_DEPTH),
    .CNT_W(CNT_W),
    .FRAC_W(FRAC_W),
    .CFG_W(CHN_CP_W),
    .RD_BURST_POS(CHN_CP_RD_BURST),
    .WR_BURST_POS(CHN_CP_WR_BURST)
) u_regulator_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_port(cfg_port),
    .rd_count_q(rd_count_q),
    .wr_count_q(wr_count_q)
);
