// Port bandwidth regulator

module chn_regulator #(
    parameter integer NUM_CH   = 2,
    parameter integer RQ_DEPTH = 64,
    parameter integer WQ_DEPTH = 32
) (
    clk,
    rst_n,
    cfg_port,
    rd_take,
    wr_take,
    rd_hi,
    wr_hi,
    rd_limited,
    wr_limited
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire [CHN_CP_W-1:0] cfg_port;
  input wire [1:0] rd_take;
  input wire [1:0] wr_take;
  output wire rd_hi;
  output wire wr_hi;
  output wire rd_limited;
  output wire wr_limited;

  // Debt covers eight lines issued on a stale tier (four cycles of takes from
  // the tier's two cycles of age and the issue register, two channels) plus
  // every queued entry that may issue while the hard limit is bypassed (switch
  // drain or a linked successor), on all channels.
  localparam integer STALE_LINES = 8;
  localparam integer RD_DEBT_LINES = STALE_LINES + RQ_DEPTH * NUM_CH;
  localparam integer WR_DEBT_LINES = STALE_LINES + WQ_DEPTH * NUM_CH;

  // Count format: signed lines with a 16-bit fraction, wide enough for a full
  // bucket plus one cycle of rate and for the deepest debt plus one take
  localparam integer FRAC_W = 16;
  localparam integer DEBT_MAX = (RD_DEBT_LINES > WR_DEBT_LINES) ? RD_DEBT_LINES : WR_DEBT_LINES;
  localparam integer FILL_MAX = (1 << CHN_CP_BURST_W) + 1;
  localparam integer MAG_MAX = (FILL_MAX > DEBT_MAX + 3) ? FILL_MAX : DEBT_MAX + 3;
  localparam integer INT_W = $clog2(MAG_MAX) + 1;
  localparam integer CNT_W = INT_W + FRAC_W;

  // Settings
  wire guaranteed = cfg_port[CHN_CP_GUARANTEED];
  wire hard_limit = cfg_port[CHN_CP_HARD_LIMIT];
  wire [CHN_CP_RATE_W-1:0] rd_rate = cfg_port[CHN_CP_RD_RATE+:CHN_CP_RATE_W];
  wire [CHN_CP_BURST_W-1:0] rd_burst = cfg_port[CHN_CP_RD_BURST+:CHN_CP_BURST_W];
  wire [CHN_CP_RATE_W-1:0] wr_rate = cfg_port[CHN_CP_WR_RATE+:CHN_CP_RATE_W];
  wire [CHN_CP_BURST_W-1:0] wr_burst = cfg_port[CHN_CP_WR_BURST+:CHN_CP_BURST_W];

  // Bucket state
  reg signed [CNT_W-1:0] rd_count_q;
  reg signed [CNT_W-1:0] wr_count_q;

  // Fixed-point views of the settings
  wire signed [CNT_W-1:0] rd_rate_fx = {{(INT_W) {1'b0}}, rd_rate};
  wire signed [CNT_W-1:0] wr_rate_fx = {{(INT_W) {1'b0}}, wr_rate};
  wire signed [CNT_W-1:0] rd_burst_fx = {
    {(INT_W - CHN_CP_BURST_W) {1'b0}}, rd_burst, {FRAC_W{1'b0}}
  };
  wire signed [CNT_W-1:0] wr_burst_fx = {
    {(INT_W - CHN_CP_BURST_W) {1'b0}}, wr_burst, {FRAC_W{1'b0}}
  };
  wire signed [CNT_W-1:0] rd_take_fx = {{(INT_W - 2) {1'b0}}, rd_take, {FRAC_W{1'b0}}};
  wire signed [CNT_W-1:0] wr_take_fx = {{(INT_W - 2) {1'b0}}, wr_take, {FRAC_W{1'b0}}};
  localparam integer RD_FLOOR = -RD_DEBT_LINES * (1 << FRAC_W);
  localparam integer WR_FLOOR = -WR_DEBT_LINES * (1 << FRAC_W);
  wire signed [CNT_W-1:0] rd_floor_fx = RD_FLOOR[CNT_W-1:0];
  wire signed [CNT_W-1:0] wr_floor_fx = WR_FLOOR[CNT_W-1:0];

  // Add the rate and clamp to the burst size
  wire signed [CNT_W-1:0] rd_fill = rd_count_q + rd_rate_fx;
  wire signed [CNT_W-1:0] wr_fill = wr_count_q + wr_rate_fx;
  wire signed [CNT_W-1:0] rd_capped = (rd_fill > rd_burst_fx) ? rd_burst_fx : rd_fill;
  wire signed [CNT_W-1:0] wr_capped = (wr_fill > wr_burst_fx) ? wr_burst_fx : wr_fill;

  // Take issued lines and saturate the debt
  wire signed [CNT_W-1:0] rd_spent = rd_capped - rd_take_fx;
  wire signed [CNT_W-1:0] wr_spent = wr_capped - wr_take_fx;
  wire signed [CNT_W-1:0] rd_count_d = (rd_spent < rd_floor_fx) ? rd_floor_fx : rd_spent;
  wire signed [CNT_W-1:0] wr_count_d = (wr_spent < wr_floor_fx) ? wr_floor_fx : wr_spent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count_q <= {CNT_W{1'b0}};
      wr_count_q <= {CNT_W{1'b0}};
    end else begin
      rd_count_q <= rd_count_d;
      wr_count_q <= wr_count_d;
    end
  end

  // Tiers from whole lines held
  wire rd_has_line = ~rd_count_q[CNT_W-1] & (|rd_count_q[CNT_W-2:FRAC_W]);
  wire wr_has_line = ~wr_count_q[CNT_W-1] & (|wr_count_q[CNT_W-2:FRAC_W]);

  assign rd_hi = guaranteed & rd_has_line;
  assign wr_hi = guaranteed & wr_has_line;
  assign rd_limited = hard_limit & ~rd_has_line;
  assign wr_limited = hard_limit & ~wr_has_line;

endmodule
