// Refresh manager reset testbench

`timescale 1ns / 1ps

module tb_refresh_reset;

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NB = 16;
  localparam integer INTERVAL = 2000;
  localparam integer RAA_IMT = 8;
  localparam integer RAA_MMT = 12;
  localparam integer HAMMER_BANK = 3;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.25 clk = ~clk;

  reg [CHN_CR_W-1:0] cfg_ref = '0;
  reg init_done = 1'b0;
  reg [CHN_PST_W-1:0] pstate = CHN_PST_ACTIVE;
  reg [2*CHN_CD_W-1:0] iss_cd = '0;
  wire ref_req_valid;
  wire [CHN_CD_W-1:0] ref_req_cd;
  wire [NB-1:0] ref_block_act;
  wire [NB-1:0] ref_block_col;
  wire ref_due;
  wire ref_clear;
  wire [CHN_CR_DEBT_W-1:0] ref_debt;
  wire ref_urgent;
  wire mr4_wake;
  wire mr4_alarm;

  // Traffic stays pending, so that no refresh is pulled in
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
      .q_empty(1'b0),
      .active_empty(1'b0),
      .active_banks({NB{1'b1}}),
      .iss_cd(iss_cd),
      .tm_bank_open({NB{1'b0}}),
      .tm_pre_ok({2 * NB{1'b1}}),
      .tm_refpb_ok({2 * NB{1'b1}}),
      .tm_rfm_ok({2 * NB{1'b1}}),
      .tm_cmd_ok({2 * CHN_NUM_CMDS{1'b1}}),
      .tm_phase_mask(2'b11),
      .tm_ref_ok(1'b1),
      .mrr_valid(1'b0),
      .mrr_tag({CHN_TAG_W{1'b0}}),
      .mrr_data({CHN_OP_W{1'b0}}),
      .upd_want(1'b0),
      .ref_req_valid(ref_req_valid),
      .ref_req_cd(ref_req_cd),
      .ref_req_ready(1'b0),
      .ref_wait(),
      .ref_block_act(ref_block_act),
      .ref_block_col(ref_block_col),
      .ref_due(ref_due),
      .ref_clear(ref_clear),
      .ref_debt(ref_debt),
      .ref_level(),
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
  integer checked = 0;
  wire [CHN_CMD_W-1:0] req_cmd = ref_req_cd[CHN_CD_CMD+:CHN_CMD_W];

  always @(posedge clk) cyc <= cyc + 1;

  task automatic fail(input string msg);
    errors = errors + 1;
    if (errors < 10) $display("ERROR @%0d: %s", cyc, msg);
  endtask

  // Check every cycle that no bank is held and no RFM is asked for
  task automatic expect_quiet(input string phase, input integer cycles);
    repeat (cycles) begin
      @(negedge clk);
      checked = checked + 1;
      if (ref_block_act !== {NB{1'b0}}) begin
        fail($sformatf(
             "%s: ACT blocked to banks %h with no activation counted", phase, ref_block_act));
      end
      if (ref_req_valid === 1'b1 && req_cmd == CHN_CMD_RFMPB) begin
        fail($sformatf("%s: RFMPB requested with no activation counted", phase));
      end
      if (!init_done && ref_req_valid !== 1'b0) begin
        fail($sformatf("%s: request before initialization", phase));
      end
    end
  endtask

  // Issue ACTs to one bank on phase 0
  task automatic activate(input integer bank, input integer count);
    repeat (count) begin
      @(negedge clk);
      iss_cd = '0;
      iss_cd[CHN_CD_V] = 1'b1;
      iss_cd[CHN_CD_CMD+:CHN_CMD_W] = CHN_CMD_ACT;
      iss_cd[CHN_CD_BANK+:CHN_BANK_W] = CHN_BANK_W'(bank);
      @(negedge clk);
      iss_cd = '0;
    end
  endtask

  // Reset the unit with the settings kept, as a reset of the clk domain alone does to this unit
  task automatic reset_unit(input integer cycles);
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    iss_cd = '0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    cfg_ref[CHN_CR_ENABLE] = 1'b1;
    cfg_ref[CHN_CR_RFM_EN] = 1'b1;
    cfg_ref[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W] = 16'(INTERVAL);
    cfg_ref[CHN_CR_DEBT_LIMIT+:CHN_CR_DEBT_W] = 4'd6;
    cfg_ref[CHN_CR_CREDIT+:CHN_CR_DEBT_W] = 4'd3;
    cfg_ref[CHN_CR_RAA_IMT+:CHN_CR_RAA_W] = 8'(RAA_IMT);
    cfg_ref[CHN_CR_RAA_MMT+:CHN_CR_RAA_W] = 8'(RAA_MMT);
    cfg_ref[CHN_CR_RAA_DEC_REF+:CHN_CR_RAA_W] = 8'd2;
    cfg_ref[CHN_CR_RAA_DEC_RFM+:CHN_CR_RAA_W] = 8'd6;

    // Leave the power-on reset with RFM enabled
    $display("tb_refresh_reset: power-on reset with RFM enabled");
    reset_unit(4);
    expect_quiet("after power-on reset", 16);
    init_done = 1'b1;
    expect_quiet("after initialization", 16);

    // Count activations below the RFM threshold
    $display("tb_refresh_reset: %0d ACTs to bank %0d, one below IMT", RAA_IMT - 1, HAMMER_BANK);
    activate(HAMMER_BANK, RAA_IMT - 1);
    expect_quiet("below IMT", 8);

    // Reset in mid-traffic, then count again from zero
    $display("tb_refresh_reset: reset in mid-traffic, then %0d more ACTs", RAA_IMT - 1);
    reset_unit(3);
    expect_quiet("after mid-traffic reset", 16);
    init_done = 1'b1;
    expect_quiet("after second initialization", 4);
    activate(HAMMER_BANK, RAA_IMT - 1);
    expect_quiet("below IMT after reset", 8);

    // Cross the thresholds, so the checks above are known to see RFM
    $display("tb_refresh_reset: cross IMT and MMT on bank %0d", HAMMER_BANK);
    activate(HAMMER_BANK, RAA_MMT - RAA_IMT + 2);
    repeat (2) @(negedge clk);
    if (!(ref_req_valid && req_cmd == CHN_CMD_RFMPB)) fail("no RFMPB request past IMT");
    if (!ref_block_act[HAMMER_BANK]) fail("ACT not blocked past MMT");

    $display("tb_refresh_reset: %0d cycles checked", checked);
    if (errors == 0) begin
      $display("PASS tb_refresh_reset");
    end else begin
      $display("FAIL tb_refresh_reset: %0d errors", errors);
      $fatal(1, "tb_refresh_reset failed");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(2.5 * 2000);
    $display("FAIL tb_refresh_reset: watchdog expired");
    $fatal(1, "tb_refresh_reset watchdog");
  end

endmodule
