// Timing constraint counter

module chn_timing_cnt #(
    parameter integer NSRC = 2,
    parameter integer W = 17
) (
    clk,
    rst_n,
    step,
    step_next,
    src_val0,
    src_val1,
    src_le0,
    src_le1,
    src_hit0,
    src_hit1,
    rdy_next,
    rdy_ahead,
    hold_blk
);

  input wire clk;
  input wire rst_n;
  input wire [1:0] step;
  input wire [1:0] step_next;
  input wire [NSRC*W-1:0] src_val0;
  input wire [NSRC*W-1:0] src_val1;
  input wire [2*NSRC-1:0] src_le0;
  input wire [2*NSRC-1:0] src_le1;
  input wire [NSRC-1:0] src_hit0;
  input wire [NSRC-1:0] src_hit1;
  output wire [1:0] rdy_next;
  output wire [1:0] rdy_ahead;
  output wire [1:0] hold_blk;

  reg [W-1:0] remain_q;
  reg [W-1:0] remain_next;
  reg [W-1:0] dec;
  reg [W-1:0] hit_or;
  reg [W-1:0] one_or;
  reg [NSRC*W-1:0] keep0;
  reg [NSRC*W-1:0] keep1;
  reg [NSRC-1:0] take0;
  reg [NSRC-1:0] take1;
  reg block0;
  reg block1;
  reg multi;
  reg one_seen;
  integer i;

  // Age the remaining time by this cycle's CK
  always @(*) begin
    if (remain_q > {{(W - 2) {1'b0}}, step}) begin
      dec = remain_q - {{(W - 2) {1'b0}}, step};
    end else begin
      dec = {W{1'b0}};
    end
  end

  // Later deadline of each source and phase, ahead of the hits
  always @(*) begin
    for (i = 0; i < NSRC; i = i + 1) begin
      keep0[i*W+:W] = (src_val0[i*W+:W] > dec) ? src_val0[i*W+:W] : dec;
      keep1[i*W+:W] = (src_val1[i*W+:W] > dec) ? src_val1[i*W+:W] : dec;
    end
  end

  // Merge the sources hit this cycle. The hits come last in the cycle, so they only select
  // among values found above; phase 1 wins within a source.
  always @(*) begin
    hit_or = {W{1'b0}};
    one_or = {W{1'b0}};
    multi = 1'b0;
    one_seen = 1'b0;
    block0 = 1'b0;
    block1 = 1'b0;
    for (i = 0; i < NSRC; i = i + 1) begin
      take1[i] = src_hit1[i];
      take0[i] = src_hit0[i] & ~src_hit1[i];
      multi = multi | (one_seen & (take0[i] | take1[i]));
      one_seen = one_seen | take0[i] | take1[i];
      hit_or = hit_or | ({W{take1[i]}} & src_val1[i*W+:W]) | ({W{take0[i]}} & src_val0[i*W+:W]);
      one_or = one_or | ({W{take1[i]}} & keep1[i*W+:W]) | ({W{take0[i]}} & keep0[i*W+:W]);
      block0 = block0 | (src_hit0[i] & ~src_le0[2*i]) | (src_hit1[i] & ~src_le0[2*i+1]);
      block1 = block1 | (src_hit0[i] & ~src_le1[2*i]) | (src_hit1[i] & ~src_le1[2*i+1]);
    end
  end

  // Keep the later deadline; two sources at once take a safe upper bound
  always @(*) begin
    if (multi) begin
      remain_next = dec | hit_or;
    end else begin
      remain_next = one_or | ({W{~one_seen}} & dec);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remain_q <= {W{1'b0}};
    end else begin
      remain_q <= remain_next;
    end
  end

  // Readiness of the next cycle's phases. A step is at most 2 CK, so only the low bits compare.
  wire high_zero = (remain_q[W-1:2] == {(W - 2) {1'b0}});
  wire [2:0] low = {1'b0, remain_q[1:0]};
  assign rdy_next[0] = high_zero & (low <= {1'b0, step}) & ~block0;
  assign rdy_next[1] = high_zero & (low <= {1'b0, step} + 3'd1) & ~block1;

  // A command of this cycle blocks the next cycle's phases by itself, which the pick reads
  // beside the look-ahead tables
  assign hold_blk = {block1, block0};

  // Readiness of the cycle after next, from the time left and this cycle's commands. Two steps
  // are at most 4 CK, so three low bits compare.
  wire [3:0] reach = {2'b00, step} + {2'b00, step_next};
  wire ahead_zero = (remain_q[W-1:3] == {(W - 3) {1'b0}});
  wire [3:0] ahead_low = {1'b0, remain_q[2:0]};
  reg [1:0] block_ahead;
  reg src_zero;
  reg [3:0] src_low;
  integer n;

  always @(*) begin
    block_ahead = 2'b00;
    for (n = 0; n < NSRC; n = n + 1) begin
      src_zero = (src_val0[n*W+3+:W-3] == {(W - 3) {1'b0}});
      src_low  = {1'b0, src_val0[n*W+:3]};
      if (take0[n]) begin
        block_ahead[0] = block_ahead[0] | ~src_zero | (src_low > {2'b00, step_next});
        block_ahead[1] = block_ahead[1] | ~src_zero | (src_low > {2'b00, step_next} + 4'd1);
      end
      src_zero = (src_val1[n*W+3+:W-3] == {(W - 3) {1'b0}});
      src_low  = {1'b0, src_val1[n*W+:3]};
      if (src_hit1[n]) begin
        block_ahead[0] = block_ahead[0] | ~src_zero | (src_low > {2'b00, step_next});
        block_ahead[1] = block_ahead[1] | ~src_zero | (src_low > {2'b00, step_next} + 4'd1);
      end
    end
  end

  assign rdy_ahead[0] = ahead_zero & (ahead_low <= reach) & ~block_ahead[0];
  assign rdy_ahead[1] = ahead_zero & (ahead_low <= reach + 4'd1) & ~block_ahead[1];

endmodule
