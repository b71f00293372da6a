// Frequency switch refresh debt bounds

module chn_switch_debt #(
    parameter integer LEVEL_W = 8
) (
    clk,
    rst_n,
    restart,
    per_bank,
    steady,
    period,
    frozen,
    debt,
    refab_issued,
    refpb_issued,
    upper,
    lower
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire restart;
  input wire per_bank;
  input wire steady;
  input wire [CHN_CR_INTERVAL_W-1:0] period;
  input wire frozen;
  input wire [CHN_CR_DEBT_W-1:0] debt;
  input wire refab_issued;
  input wire refpb_issued;
  output wire [LEVEL_W-1:0] upper;
  output wire [LEVEL_W-1:0] lower;

  // The refresh manager holds its debt at or above this floor, and shows it up to this ceiling
  localparam signed [LEVEL_W-1:0] LEVEL_FLOOR = -48;
  localparam [CHN_CR_DEBT_W-1:0] SHOWN_MAX = {CHN_CR_DEBT_W{1'b1}};
  localparam signed [LEVEL_W-1:0] ROUND = 16;

  reg signed [LEVEL_W-1:0] upper_q;
  reg signed [LEVEL_W-1:0] lower_q;
  reg [CHN_CR_INTERVAL_W-1:0] since_q;
  reg [CHN_CR_INTERVAL_W-1:0] phase_q;
  reg locked_q;
  reg shown_q;
  reg full_q;
  reg signed [LEVEL_W-1:0] left_least_q;
  reg signed [LEVEL_W-1:0] left_most_q;

  // Refresh paid in this cycle, at least and at most. Two REFPBs in one cycle show as one.
  wire signed [LEVEL_W-1:0] pay_ab = !refab_issued ? 0 : per_bank ? ROUND : 1;
  wire signed [LEVEL_W-1:0] pay_least = pay_ab + (refpb_issued ? 1 : 0);
  wire signed [LEVEL_W-1:0] pay_most = pay_ab + (refpb_issued ? 2 : 0);

  // The reported debt is exact above zero and below its ceiling. A debt that a refresh took from
  // a shown value to zero or below without a tick is exactly zero, because a tick would have left
  // it above zero.
  wire shown = (debt != {CHN_CR_DEBT_W{1'b0}});
  wire full = (debt == SHOWN_MAX);
  wire signed [LEVEL_W-1:0] seen = $signed({{(LEVEL_W - CHN_CR_DEBT_W) {1'b0}}, debt});
  wire exact_zero = !shown && (restart || (shown_q && !full_q && (left_most_q >= 0)));

  // Find a tick from a rise of the debt. With MR4 reads off, ticks then follow exactly one
  // interval apart until the refresh settings change.
  wire timed = (period != {CHN_CR_INTERVAL_W{1'b0}});
  wire tick_seen = shown && !full && (!shown_q || (!full_q && (seen > left_least_q)));
  wire tick_due = locked_q && (phase_q >= period);

  // Bound the debt of this cycle. A hidden debt is at or below zero.
  wire signed [LEVEL_W-1:0] upper_now = shown ? seen : (exact_zero || (upper_q > 0)) ? 0 : upper_q;
  wire signed [LEVEL_W-1:0] lower_now = shown && !full ? seen : exact_zero ? 0 : lower_q;

  // Without a known phase, charge one tick to each bound taken afresh and then one per interval,
  // because ticks are at least an interval apart and may fall in the very next cycle
  wire fresh = shown || exact_zero || (upper_q > 0);
  wire charge = timed && (locked_q ? tick_due : (fresh || (since_q >= period - 1'b1)));
  wire rise = tick_due && !frozen;
  wire signed [LEVEL_W-1:0] upper_next = upper_now - pay_least + (charge ? 1 : 0);
  wire signed [LEVEL_W-1:0] lower_next = lower_now - pay_most + (rise ? 1 : 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_q <= {LEVEL_W{1'b0}};
      lower_q <= {LEVEL_W{1'b0}};
      since_q <= {CHN_CR_INTERVAL_W{1'b0}};
      phase_q <= {CHN_CR_INTERVAL_W{1'b0}};
      locked_q <= 1'b0;
      shown_q <= 1'b0;
      full_q <= 1'b0;
      left_least_q <= {LEVEL_W{1'b0}};
      left_most_q <= {LEVEL_W{1'b0}};
    end else begin
      upper_q <= (upper_next < LEVEL_FLOOR) ? LEVEL_FLOOR : upper_next;
      lower_q <= (lower_next < LEVEL_FLOOR) ? LEVEL_FLOOR : lower_next;
      since_q <= charge ? {CHN_CR_INTERVAL_W{1'b0}} : since_q + 1'b1;
      shown_q <= shown;
      full_q <= full;
      left_least_q <= seen - pay_least;
      left_most_q <= seen - pay_most;

      // Count the cycles since the last tick, which is one cycle old once it shows
      if (restart || !steady || !timed) begin
        locked_q <= 1'b0;
      end else if (tick_seen) begin
        locked_q <= 1'b1;
      end
      if (tick_seen) begin
        phase_q <= {{(CHN_CR_INTERVAL_W - 2) {1'b0}}, 2'd2};
      end else if (tick_due) begin
        phase_q <= {{(CHN_CR_INTERVAL_W - 1) {1'b0}}, 1'b1};
      end else begin
        phase_q <= phase_q + 1'b1;
      end
    end
  end

  assign upper = upper_now;
  assign lower = lower_now;

endmodule
