// Regulator bucket bounds

module chn_regulator_formal_chk #(
    parameter int NUM_CH = 2,
    parameter int RQ_DEPTH = 64,
    parameter int WQ_DEPTH = 32,
    parameter int CNT_W = 26,
    parameter int CFG_W = 77
) (
    input logic clk,
    input logic rst_n,
    input logic [CFG_W-1:0] cfg_port,
    input logic [1:0] rd_take,
    input logic [1:0] wr_take,
    input logic rd_hi,
    input logic wr_hi,
    input logic rd_limited,
    input logic wr_limited,
    input logic signed [CNT_W-1:0] rd_count_q,
    input logic signed [CNT_W-1:0] wr_count_q
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam int FRAC_W = 16;
  localparam longint ONE = 64'sd1 <<< FRAC_W;
  localparam longint STALE_LINES = 8;
  localparam longint RD_FLOOR = -(STALE_LINES + longint'(RQ_DEPTH) * NUM_CH) * ONE;
  localparam longint WR_FLOOR = -(STALE_LINES + longint'(WQ_DEPTH) * NUM_CH) * ONE;

  // Widen the counts and the settings
  wire signed [63:0] rd_count = 64'(rd_count_q);
  wire signed [63:0] wr_count = 64'(wr_count_q);
  wire signed [63:0] rd_burst = {40'd0, cfg_port[CHN_CP_RD_BURST+:CHN_CP_BURST_W], 16'd0};
  wire signed [63:0] wr_burst = {40'd0, cfg_port[CHN_CP_WR_BURST+:CHN_CP_BURST_W], 16'd0};
  wire signed [63:0] rd_rate = {48'd0, cfg_port[CHN_CP_RD_RATE+:CHN_CP_RATE_W]};
  wire signed [63:0] wr_rate = {48'd0, cfg_port[CHN_CP_WR_RATE+:CHN_CP_RATE_W]};
  wire signed [63:0] rd_take_fx = {46'd0, rd_take, 16'd0};
  wire signed [63:0] wr_take_fx = {46'd0, wr_take, 16'd0};
  wire signed [63:0] rd_high = rd_count + rd_rate - rd_take_fx;
  wire signed [63:0] wr_high = wr_count + wr_rate - wr_take_fx;
  wire signed [63:0] rd_low = ((rd_count + rd_rate > rd_burst) ? rd_burst : rd_count + rd_rate) -
      rd_take_fx;
  wire signed [63:0] wr_low = ((wr_count + wr_rate > wr_burst) ? wr_burst : wr_count + wr_rate) -
      wr_take_fx;

  // The first cycle after reset has no previous bucket state
  logic past_valid;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_valid <= 1'b0;
    else past_valid <= 1'b1;
  end

  a_rd_within_burst :
  assert property (@(posedge clk) disable iff (!rst_n) !past_valid || rd_count <= $past(rd_burst))
  else $error("regulator: read count above its burst size");

  a_wr_within_burst :
  assert property (@(posedge clk) disable iff (!rst_n) !past_valid || wr_count <= $past(wr_burst))
  else $error("regulator: write count above its burst size");

  a_rd_debt :
  assert property (@(posedge clk) disable iff (!rst_n) rd_count >= RD_FLOOR)
  else $error("regulator: read debt beyond its bound");

  a_wr_debt :
  assert property (@(posedge clk) disable iff (!rst_n) wr_count >= WR_FLOOR)
  else $error("regulator: write debt beyond its bound");

  a_rd_no_gain :
  assert property (@(posedge clk) disable iff (!rst_n) !past_valid || rd_count <= $past(
      rd_high
  ) || rd_count == RD_FLOOR)
  else $error("regulator: read count rose by more than the rate");

  a_wr_no_gain :
  assert property (@(posedge clk) disable iff (!rst_n) !past_valid || wr_count <= $past(
      wr_high
  ) || wr_count == WR_FLOOR)
  else $error("regulator: write count rose by more than the rate");

  a_rd_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n) !past_valid || rd_count >= $past(rd_low))
  else $error("regulator: read count lost tokens");

  a_wr_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n) !past_valid || wr_count >= $past(wr_low))
  else $error("regulator: write count lost tokens");

  a_rd_tier :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_hi == (cfg_port[CHN_CP_GUARANTEED] && rd_count >= ONE) &&
      rd_limited == (cfg_port[CHN_CP_HARD_LIMIT] && rd_count < ONE))
  else $error("regulator: read tier does not follow the count");

  a_wr_tier :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_hi == (cfg_port[CHN_CP_GUARANTEED] && wr_count >= ONE) &&
      wr_limited == (cfg_port[CHN_CP_HARD_LIMIT] && wr_count < ONE))
  else $error("regulator: write tier does not follow the count");

endmodule

bind chn_regulator chn_regulator_formal_chk #(
    .NUM_CH(NUM_CH),
    .RQ_DEPTH(RQ_DEPTH),
    .WQ_DEPTH(WQ_DEPTH),
    .CNT_W(CNT_W),
    .CFG_W(CHN_CP_W)
) u_regulator_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_port(cfg_port),
    .rd_take(rd_take),
    .wr_take(wr_take),
    .rd_hi(rd_hi),
    .wr_hi(wr_hi),
    .rd_limited(rd_limited),
    .wr_limited(wr_limited),
    .rd_count_q(rd_count_q),
    .wr_count_q(wr_count_q)
);
