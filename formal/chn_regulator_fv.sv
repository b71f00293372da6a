// Regulator bucket bound proof

module chn_regulator_fv #(
    parameter integer NUM_CH = 2,
    parameter integer RQ_DEPTH = 4,
    parameter integer WQ_DEPTH = 4,
    parameter integer STALE_ENV = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [76:0] cfg_port,
    input wire [1:0] rd_take,
    input wire [1:0] wr_take
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer FRAC_W = 16;
  localparam longint ONE = 64'sd1 <<< FRAC_W;
  localparam longint STALE_LINES = 8;
  localparam longint RD_FLOOR = -(STALE_LINES + RQ_DEPTH * NUM_CH) * ONE;
  localparam longint WR_FLOOR = -(STALE_LINES + WQ_DEPTH * NUM_CH) * ONE;

  wire rd_hi;
  wire wr_hi;
  wire rd_limited;
  wire wr_limited;

  chn_regulator #(
      .NUM_CH  (NUM_CH),
      .RQ_DEPTH(RQ_DEPTH),
      .WQ_DEPTH(WQ_DEPTH)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_port  (cfg_port),
      .rd_take   (rd_take),
      .wr_take   (wr_take),
      .rd_hi     (rd_hi),
      .wr_hi     (wr_hi),
      .rd_limited(rd_limited),
      .wr_limited(wr_limited)
  );

  // Start in reset
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  always @(*) if (init_q) assume (!rst_n);

  // Takes are column commands of both channels, at most two per cycle
  always @(*) begin
    assume (rd_take <= 2'd2);
    assume (wr_take <= 2'd2);
  end

  // With STALE_ENV, a line is picked only on a tier one or two cycles old and never past the
  // hard limit, and its take reaches the bucket from the issue register a cycle after the
  // pick, so only the stale-tier debt can build up
  reg [2:0] rd_line_q;
  reg [2:0] wr_line_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_line_q <= 3'b000;
      wr_line_q <= 3'b000;
    end else begin
      rd_line_q <= {rd_line_q[1:0], dut.rd_has_line};
      wr_line_q <= {wr_line_q[1:0], dut.wr_has_line};
    end
  end
  always @(*) begin
    if (STALE_ENV != 0) begin
      if (rd_take != 2'd0) assume (|rd_line_q[2:1]);
      if (wr_take != 2'd0) assume (|wr_line_q[2:1]);
    end
  end

  // Widen the counts and the settings
  wire signed [63:0] rd_count = 64'(dut.rd_count_q);
  wire signed [63:0] wr_count = 64'(dut.wr_count_q);
  wire signed [63:0] rd_burst = {40'd0, cfg_port[CHN_CP_RD_BURST+:CHN_CP_BURST_W], 16'd0};
  wire signed [63:0] wr_burst = {40'd0, cfg_port[CHN_CP_WR_BURST+:CHN_CP_BURST_W], 16'd0};
  wire signed [63:0] rd_rate = {48'd0, cfg_port[CHN_CP_RD_RATE+:CHN_CP_RATE_W]};
  wire signed [63:0] wr_rate = {48'd0, cfg_port[CHN_CP_WR_RATE+:CHN_CP_RATE_W]};
  wire signed [63:0] rd_take_fx = {46'd0, rd_take, 16'd0};
  wire signed [63:0] wr_take_fx = {46'd0, wr_take, 16'd0};

  // Remember the previous cycle
  reg past_valid_q = 1'b0;
  reg signed [63:0] rd_cap_q;
  reg signed [63:0] wr_cap_q;
  reg signed [63:0] rd_low_q;
  reg signed [63:0] wr_low_q;
  reg signed [63:0] rd_high_q;
  reg signed [63:0] wr_high_q;
  always @(posedge clk) begin
    past_valid_q <= rst_n;
    rd_cap_q <= rd_burst;
    wr_cap_q <= wr_burst;
    rd_high_q <= rd_count + rd_rate - rd_take_fx;
    wr_high_q <= wr_count + wr_rate - wr_take_fx;
    rd_low_q <= ((rd_count + rd_rate > rd_burst) ? rd_burst : rd_count + rd_rate) - rd_take_fx;
    wr_low_q <= ((wr_count + wr_rate > wr_burst) ? wr_burst : wr_count + wr_rate) - wr_take_fx;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Count never above the burst size in force when it was written
      if (past_valid_q) begin
        a_rd_within_burst : assert (rd_count <= rd_cap_q);
        a_wr_within_burst : assert (wr_count <= wr_cap_q);
      end

      // Debt within eight stale lines plus every entry of all channels
      a_rd_debt : assert (rd_count >= RD_FLOOR);
      a_wr_debt : assert (wr_count >= WR_FLOOR);

      // Count moves by the rate and the take only, clamped by burst and debt bound
      if (past_valid_q) begin
        a_rd_no_gain : assert (rd_count <= rd_high_q || rd_count == RD_FLOOR);
        a_wr_no_gain : assert (wr_count <= wr_high_q || wr_count == WR_FLOOR);
        a_rd_no_loss : assert (rd_count >= rd_low_q);
        a_wr_no_loss : assert (wr_count >= wr_low_q);
      end

      // Tiers follow whole lines held
      a_rd_tier : assert (rd_hi == (cfg_port[CHN_CP_GUARANTEED] && rd_count >= ONE));
      a_wr_tier : assert (wr_hi == (cfg_port[CHN_CP_GUARANTEED] && wr_count >= ONE));
      a_rd_limit : assert (rd_limited == (cfg_port[CHN_CP_HARD_LIMIT] && rd_count < ONE));
      a_wr_limit : assert (wr_limited == (cfg_port[CHN_CP_HARD_LIMIT] && wr_count < ONE));
    end
  end

  // Stale-tier debt stays within eight lines, two a cycle for the four cycles of takes from
  // the last count holding a whole line (a smaller burst may clamp that line away at once)
  always @(posedge clk) begin
    if (rst_n && STALE_ENV != 0) begin
      a_rd_stale_debt : assert (rd_count >= -STALE_LINES * ONE);
      a_wr_stale_debt : assert (wr_count >= -STALE_LINES * ONE);
      c_rd_stale_past_six : cover (rd_count < -6 * ONE);
      c_rd_stale_eight : cover (rd_count == -STALE_LINES * ONE);
    end
  end

  // Reach a full bucket and a debt
  always @(posedge clk) begin
    if (rst_n) begin
      c_rd_full : cover (rd_count == rd_burst && rd_burst != 0);
      if (STALE_ENV == 0) begin
        c_rd_floor : cover (rd_count == RD_FLOOR);
        c_wr_floor : cover (wr_count == WR_FLOOR);
      end
    end
  end

endmodule
