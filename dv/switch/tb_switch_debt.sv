// Switch debt bound testbench

`timescale 1ns / 1ps

module tb_switch_debt;

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer LEVEL_W = 8;
  localparam integer CYCLES = 200000;
  localparam integer PHASES = 8;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg restart = 1'b1;
  reg per_bank = 1'b0;
  reg steady = 1'b1;
  reg [CHN_CR_INTERVAL_W-1:0] period = 16'd40;
  reg frozen = 1'b0;
  reg [CHN_CR_DEBT_W-1:0] debt = '0;
  reg refab_issued = 1'b0;
  reg refpb_issued = 1'b0;
  wire [LEVEL_W-1:0] upper;
  wire [LEVEL_W-1:0] lower;

  chn_switch_debt #(
      .LEVEL_W(LEVEL_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .restart(restart),
      .per_bank(per_bank),
      .steady(steady),
      .period(period),
      .frozen(frozen),
      .debt(debt),
      .refab_issued(refab_issued),
      .refpb_issued(refpb_issued),
      .upper(upper),
      .lower(lower)
  );

  // Reference debt, kept as the specification's refresh section counts it: one per interval
  // outside self-refresh, less each refresh, restarted at zero on a change of the refresh unit
  int true_debt = 0;
  int gap = 0;
  int next_gap = 40;
  int interval = 40;
  int errors = 0;
  int checks = 0;
  int below_zero = 0;
  int exact = 0;
  int pay_rate = 8;
  int pull_rate = 2;
  bit change_q = 1'b0;

  function automatic int shown(int d);
    if (d <= 0) return 0;
    if (d >= 15) return 15;
    return d;
  endfunction

  // Draw the next tick spacing: exactly one interval with MR4 reads off, otherwise anything from
  // a quarter of it to four times it
  function automatic int draw_gap();
    if (steady) return interval;
    return interval / 4 + int'($urandom_range(0, 4 * interval - interval / 4));
  endfunction

  task automatic start_phase(int p);
    per_bank = p[0];
    steady = (p % 3) != 2;
    interval = 24 + 17 * p;
    pay_rate = 4 + 3 * (p % 4);
    pull_rate = (p % 2) ? 30 : 2;
    period = steady ? 16'(interval) : 16'(interval / 4);
    $display("[%0t] switch_debt: phase %0d, %s refresh, interval %0d cycles, MR4 reads %s", $time,
             p, per_bank ? "per-bank" : "all-bank", interval, steady ? "off" : "on");
  endtask

  initial begin
    int p;
    start_phase(0);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cyc = 0; cyc < CYCLES; cyc++) begin
      bit tick;
      bit change;
      int pay;
      int pb;
      @(negedge clk);

      // Check the bounds against the debt that the DUT sees in this cycle
      checks++;
      if ($signed(upper) < true_debt || $signed(lower) > true_debt) begin
        errors++;
        if (errors < 10)
          $display("ERROR [%0t] switch_debt: debt %0d outside the bounds %0d to %0d", $time,
                   true_debt, $signed(lower), $signed(upper));
      end
      if (true_debt < 0) below_zero++;
      if (true_debt < 0 && $signed(upper) == true_debt) exact++;

      // Move to the next phase of settings, which restarts the debt
      change = 1'b0;
      p = cyc / (CYCLES / PHASES);
      if (cyc % (CYCLES / PHASES) == 0 && cyc != 0) begin
        start_phase(p);
        change = 1'b1;
      end

      // Draw this cycle's refresh commands, more of them while the debt is positive
      refab_issued = 1'b0;
      refpb_issued = 1'b0;
      pay = 0;
      pb = 0;
      if (true_debt > 0 ? ($urandom_range(0, 99) < 2 * pay_rate) :
          (true_debt > -8 && $urandom_range(0, 999) < pull_rate)) begin
        if (per_bank && (true_debt < -2 || $urandom_range(0, 3) != 0)) begin
          refpb_issued = 1'b1;
          pb = ($urandom_range(0, 7) == 0) ? 2 : 1;
        end else begin
          refab_issued = 1'b1;
          pay = per_bank ? 16 : 1;
        end
      end
      frozen = ($urandom_range(0, 999) < 3) ? ~frozen : frozen;

      // Advance the reference by one cycle
      tick = 1'b0;
      if (change) begin
        gap = 0;
        next_gap = draw_gap();
      end else if (gap + 1 >= next_gap) begin
        tick = 1'b1;
        gap = 0;
        next_gap = draw_gap();
      end else begin
        gap++;
      end
      @(posedge clk);
      true_debt = true_debt - pay - pb + ((tick && !frozen) ? 1 : 0);
      if (true_debt > 63) true_debt = 63;
      if (true_debt < -48) true_debt = -48;
      if (change) true_debt = 0;
      debt <= 4'(shown(true_debt));
      restart <= change;
      if (cyc % 25000 == 0)
        $display("[%0t] switch_debt: cycle %0d, debt %0d, bounds %0d to %0d", $time, cyc, true_debt,
                 $signed(lower), $signed(upper));
    end
    $display("switch_debt: %0d cycles checked, %0d below zero, %0d of them with an exact bound",
             checks, below_zero, exact);
    if (below_zero == 0 || exact == 0) begin
      errors++;
      $display("ERROR switch_debt: the debt never went below zero or was never known exactly");
    end
    if (errors == 0) $display("PASS tb_switch_debt");
    else $display("FAIL tb_switch_debt: %0d errors", errors);
    $finish;
  end

endmodule
