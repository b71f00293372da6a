// Refresh debt limit around self-refresh entry

`timescale 1ns / 1ps

module tb_refresh_limit;

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NB = 16;
  localparam integer INTERVAL = 40;
  localparam integer GRANT_DELAY = 3;
  localparam integer EPISODES = 60;
  localparam integer XSR = 9;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.25 clk = ~clk;

  reg [CHN_CR_W-1:0] cfg_ref = '0;
  reg init_done = 1'b0;
  reg [CHN_PST_W-1:0] pstate = CHN_PST_RESET;
  reg [2*CHN_CD_W-1:0] iss_cd;
  wire ref_req_valid;
  wire [CHN_CD_W-1:0] ref_req_cd;
  wire ref_req_ready;
  wire [NB-1:0] ref_block_act;
  wire [NB-1:0] ref_block_col;
  wire ref_due;
  wire ref_clear;
  wire [CHN_CR_DEBT_W-1:0] ref_debt;
  wire ref_urgent;
  wire signed [CHN_REF_LEVEL_W-1:0] ref_level;
  wire tm_ref_ok;
  wire mr4_wake;
  wire mr4_alarm;

  chn_refresh #(
      .NUM_BANKS(NB)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ref(cfg_ref),
      .init_done(init_done),
      .sw_armed(1'b0),
      .sw_own_power(1'b0),
      .pstate(pstate),
      .q_empty(1'b1),
      .active_empty(1'b1),
      .active_banks({NB{1'b0}}),
      .iss_cd(iss_cd),
      .tm_bank_open({NB{1'b0}}),
      .tm_pre_ok({2 * NB{1'b1}}),
      .tm_refpb_ok({2 * NB{1'b1}}),
      .tm_rfm_ok({2 * NB{1'b1}}),
      .tm_cmd_ok({2 * CHN_NUM_CMDS{1'b1}}),
      .tm_phase_mask(2'b11),
      .tm_ref_ok(tm_ref_ok),
      .mrr_valid(1'b0),
      .mrr_tag({CHN_TAG_W{1'b0}}),
      .mrr_data({CHN_OP_W{1'b0}}),
      .upd_want(1'b0),
      .ref_req_valid(ref_req_valid),
      .ref_req_cd(ref_req_cd),
      .ref_req_ready(ref_req_ready),
      .ref_wait(),
      .ref_block_act(ref_block_act),
      .ref_block_col(ref_block_col),
      .ref_due(ref_due),
      .ref_clear(ref_clear),
      .ref_debt(ref_debt),
      .ref_level(ref_level),
      .ref_bank(),
      .ref_busy(),
      .ref_urgent(ref_urgent),
      .ref_near(),
      .ref_sr_block(),
      .mr4_wake(mr4_wake),
      .mr4_flight(),
      .mr4_alarm(mr4_alarm),
      .ref_refab_issued(),
      .ref_refpb_issued()
  );

  integer errors = 0;
  integer cyc = 0;
  integer limit = 1;

  task automatic fail(input string msg);
    errors = errors + 1;
    if (errors <= 20) $display("ERROR @%0d: %s", cyc, msg);
  endtask

  // Grant each request a fixed number of cycles after it appears
  integer wait_count = 0;
  assign ref_req_ready = ref_req_valid & (wait_count >= GRANT_DELAY);
  wire ref_fire = ref_req_valid & ref_req_ready;
  wire [CHN_CMD_W-1:0] req_cmd = ref_req_cd[CHN_CD_CMD+:CHN_CMD_W];

  always @(*) begin
    iss_cd = '0;
    if (ref_fire) iss_cd[0+:CHN_CD_W] = ref_req_cd;
  end

  // Tick times, learned from the first debt increment after the start. A tick adds to the debt
  // only outside self-refresh and once a refresh can issue after the exit, XSR cycles after it.
  integer first_tick = -1;
  integer prev_debt = 0;
  wire in_self = (pstate == CHN_PST_SR);
  reg exit_hold = 1'b0;
  integer since_exit = 0;
  assign tm_ref_ok = !in_self && (since_exit >= XSR);
  wire on_tick = (first_tick >= 0) && (cyc >= first_tick) && ((cyc - first_tick) % INTERVAL == 0);
  wire is_tick = on_tick && !in_self && !exit_hold;

  // Reference debt: a counted tick adds one and each REFAB pays one. The refresh manager's own
  // level must move by exactly the same steps, one cycle later.
  integer model_debt = 0;
  integer model_on = 0;
  integer prev_level = 0;
  integer prev_pay = 0;
  logic prev_tick = 1'b0;
  integer exits_checked = 0;
  integer held_ticks = 0;

  // Power-manager stand-in: enter self-refresh in a planned cycle unless ref_due was set in the
  // cycle before, and leave it a planned number of cycles before a tick. The channel is idle, so
  // refresh is pulled in to a debt of zero (CREDIT is 0) between ticks.
  integer plan_enter = -1;
  integer plan_exit = -1;
  integer tries = 0;
  integer entries = 0;
  integer entries_near_tick = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      integer checking;
      // Values of the cycle that ends here
      if (ref_fire && req_cmd != CHN_CMD_REFAB) fail($sformatf("unexpected command %0d", req_cmd));
      wait_count <= (ref_req_valid && !ref_req_ready) ? wait_count + 1 : 0;
      checking = model_on;
      if (first_tick < 0 && init_done && ref_debt == prev_debt + 1) begin
        first_tick = cyc - 1;
        model_debt = ref_debt;
        model_on   = 1;
        $display("[%0d] limit %0d: first tick in cycle %0d", cyc, limit, first_tick);
      end
      prev_debt = ref_debt;
      if (checking) begin
        // The level of this cycle shows the tick and the payment of the cycle before
        if (int'(ref_level) - prev_level + prev_pay != (prev_tick ? 1 : 0)) begin
          fail($sformatf(
               "level went from %0d to %0d, expected a tick: %0d", prev_level, ref_level, prev_tick
               ));
        end
        if (ref_fire) model_debt = model_debt - 1;
        if (is_tick) model_debt = model_debt + 1;
        if (model_debt > limit) fail($sformatf("debt %0d above the limit %0d", model_debt, limit));
      end
      prev_level = int'(ref_level);
      prev_pay   = ref_fire ? 1 : 0;
      prev_tick  = is_tick;
      if (ref_debt > limit)
        fail($sformatf("reported debt %0d above the limit %0d", ref_debt, limit));

      // Follow the exit time, and count the ticks that fall in it
      if (in_self) begin
        exit_hold  <= 1'b1;
        since_exit <= 0;
      end else begin
        since_exit <= since_exit + 1;
        if (exit_hold && on_tick) held_ticks++;
        if (exit_hold && tm_ref_ok) begin
          exit_hold <= 1'b0;
          exits_checked++;
        end
      end

      // Plan the next power state
      if (in_self && cyc + 1 == plan_exit) begin
        pstate <= CHN_PST_ACTIVE;
        plan_exit = -1;
      end else if (!in_self && plan_enter >= 0 && cyc + 1 >= plan_enter) begin
        if (!ref_due) begin
          pstate <= CHN_PST_SR;
          entries++;
          if (((cyc + 1 - first_tick) % INTERVAL) <= 2) entries_near_tick++;
          plan_enter = -1;
        end else if (cyc + 1 > plan_enter + 8) begin
          plan_enter = -1;
        end
      end
      cyc <= cyc + 1;
    end
  end

  // Run one limit: entries planned from two cycles before a tick to two after it, exits one to
  // four cycles before the next tick
  task automatic run_limit(input integer lim);
    integer next_tick;
    limit = lim;
    rst_n = 1'b0;
    init_done = 1'b0;
    pstate = CHN_PST_RESET;
    first_tick = -1;
    prev_debt = 0;
    prev_level = 0;
    prev_pay = 0;
    prev_tick = 1'b0;
    exit_hold = 1'b0;
    model_on = 0;
    plan_enter = -1;
    plan_exit = -1;
    cfg_ref = '0;
    cfg_ref[CHN_CR_ENABLE] = 1'b1;
    cfg_ref[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W] = 16'(INTERVAL);
    cfg_ref[CHN_CR_DEBT_LIMIT+:CHN_CR_DEBT_W] = 4'(lim);
    cfg_ref[CHN_CR_CREDIT+:CHN_CR_DEBT_W] = 4'd0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    pstate = CHN_PST_ACTIVE;
    init_done = 1'b1;
    while (first_tick < 0) @(posedge clk);
    entries = 0;
    entries_near_tick = 0;
    held_ticks = 0;
    for (int e = 0; e < EPISODES; e++) begin
      next_tick  = first_tick + ((cyc - first_tick) / INTERVAL + 2) * INTERVAL;
      plan_enter = next_tick - 2 + (e % 5);
      plan_exit  = next_tick + INTERVAL - 1 - (e / 5) % 4;
      while (cyc < next_tick + 2 * INTERVAL) @(posedge clk);
      if (pstate != CHN_PST_ACTIVE) fail("self-refresh stand-in did not exit");
    end
    $display(
        "[%0d] limit %0d: %0d self-refresh entries, %0d of them within two cycles after a tick",
        cyc, lim, entries, entries_near_tick);
    if (entries < EPISODES / 2) fail($sformatf("only %0d self-refresh entries", entries));
    if (exits_checked < entries) fail($sformatf("only %0d exits followed", exits_checked));
    if (held_ticks == 0) fail("no tick fell in the exit time");
    $display("[%0d] limit %0d: %0d ticks fell in the exit time and added nothing", cyc, lim,
             held_ticks);
  endtask

  initial begin
    run_limit(1);
    run_limit(2);
    run_limit(3);
    if (errors == 0) begin
      $display("PASS tb_refresh_limit");
    end else begin
      $display("FAIL tb_refresh_limit: %0d errors", errors);
      $fatal(1, "tb_refresh_limit failed");
    end
    $finish;
  end

  initial begin
    repeat (100000) @(posedge clk);
    $display("FAIL tb_refresh_limit: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
