// Refresh debt limit

module chn_refresh_formal_chk #(
    parameter int CFG_W = 84,
    parameter int LIMIT_POS = 20,
    parameter int INTERVAL_POS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [CFG_W-1:0] cfg_ref,
    input logic [6:0] debt_q,
    input logic [3:0] ref_debt,
    input logic tick,
    input logic [2:0] code_now,
    input logic [17:0] tick_count_q,
    input logic rate_up_q,
    input logic [2:0] rate_step_q,
    input logic [17:0] period_q
);

  wire [3:0] limit = cfg_ref[LIMIT_POS+:4];
  wire signed [6:0] debt = $signed(debt_q);

  // The limit applies from the cycle after software rewrites it
  logic [CFG_W-1:0] cfg_prev;
  always_ff @(posedge clk) cfg_prev <= cfg_ref;
  wire stable_cfg = (cfg_prev == cfg_ref);

  // Tick bounds that the debt proofs assume in place of the interval counter. Ticks come at
  // least REF_INTERVAL / 4 cycles apart, and 16 x (REF_INTERVAL / 4 - 1) apart when each cycle
  // is weighed by its MR4 rate, 1 for codes 000 and 001 up to 16 for codes 101 to 111. A new
  // setting starts the count again at the next tick.
  wire [15:0] interval = cfg_ref[INTERVAL_POS+:16];
  wire [2:0] rank = (code_now <= 3'd1) ? 3'd0 : (code_now >= 3'd5) ? 3'd4 : code_now - 3'd1;
  int quarter;
  int since_tick;
  int progress;
  logic counting;
  assign quarter = int'(interval >> 2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting   <= 1'b0;
      since_tick <= 0;
      progress   <= 0;
    end else if (!stable_cfg) begin
      counting <= 1'b0;
    end else if (tick) begin
      counting   <= 1'b1;
      since_tick <= 1;
      progress   <= 0;
    end else begin
      since_tick <= since_tick + 1;
      progress   <= progress + (1 << rank);
    end
  end

  // Invariants of the tick proofs, which relate the counter to the bounds
  logic [2:0] rank_prev;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rank_prev <= 3'd2;
    else rank_prev <= rank;
  end

  a_debt_limit :
  assert property (@(posedge clk) disable iff (!rst_n) !stable_cfg || debt <= $signed(
      {3'b000, limit}
  ))
  else $error("refresh: debt %0d above its limit %0d", debt, limit);

  a_debt_status :
  assert property (@(posedge clk) disable iff (!rst_n) !stable_cfg || ref_debt <= limit)
  else $error("refresh: reported debt %0d above its limit %0d", ref_debt, limit);

  // In the cycle in which a faster code applies the count is still kept at the old rate
  wire [ 2:0] count_rank = rate_up_q ? rank_prev : rank;
  wire [22:0] count_now = {5'd0, tick_count_q} << count_rank;
  wire [22:0] count_then = {5'd0, tick_count_q} << rank_prev;
  wire [17:0] period_then = {interval, 2'b00} >> rank_prev;

  a_count_since :
  assert property (@(posedge clk) disable iff (!rst_n)
    (counting && stable_cfg) |-> int'(tick_count_q) < since_tick)
  else $error("refresh: interval count ahead of the cycles since the last tick");

  a_count_weighed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (counting && stable_cfg) |-> (int'(count_now) <= progress && int'(count_then) <= progress))
  else $error("refresh: weighed interval count ahead of the weighed cycles");

  a_rate_step :
  assert property (@(posedge clk) disable iff (!rst_n) (rate_up_q && stable_cfg && $past(
      stable_cfg
  )) |-> (rank > rank_prev && rate_step_q == rank - rank_prev))
  else $error("refresh: count halved by %0d for rank %0d after %0d", rate_step_q, rank, rank_prev);

  a_period :
  assert property (@(posedge clk) disable iff (!rst_n)
    stable_cfg |-> (period_q == '0 || period_q == period_then))
  else $error("refresh: period does not follow the interval and the MR4 code");

  a_tick_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tick && counting && stable_cfg) |-> since_tick >= quarter)
  else $error("refresh: tick less than REF_INTERVAL / 4 after the previous one");

  a_tick_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tick && counting && stable_cfg) |-> progress >= 16 * (quarter - 1))
  else $error("refresh: tick before the weighed interval has passed");

endmodule

bind chn_refresh chn_refresh_formal_chk #(
    .CFG_W(CHN_CR_W),
    .LIMIT_POS(CHN_CR_DEBT_LIMIT),
    .INTERVAL_POS(CHN_CR_INTERVAL)
) u_refresh_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_ref(cfg_ref),
    .debt_q(debt_q),
    .ref_debt(ref_debt),
    .tick(tick),
    .code_now(code_now),
    .tick_count_q(tick_count_q),
    .rate_up_q(rate_up_q),
    .rate_step_q(rate_step_q),
    .period_q(period_q)
);
