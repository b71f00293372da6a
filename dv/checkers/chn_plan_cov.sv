// Test plan cover points

// Switches started while a channel's refresh debt is at DEBT_LIMIT. The testbench raises
// window_end in the last cycle in which the sequencer can take a software request, and at_limit
// when the device model's count of the channel's debt has stood at DEBT_LIMIT from the phase of
// the controller's interval timer before the first such cycle to window_end, with no refresh
// command between, so the controller's own debt was at the limit when the switch started.
module chn_plan_debt_cov (
    input logic clk,
    input logic rst_n,
    input logic window_end,
    input logic at_limit
);

  switch_at_debt_limit : cover property (@(posedge clk) disable iff (!rst_n) window_end && at_limit);

  // Count the same condition for the tests that aim at it
  int hits = 0;

  always @(posedge clk)
    if (rst_n && window_end && at_limit) begin
      hits++;
      $display("[%0t] cover switch_at_debt_limit: switch started with the refresh debt at its limit in %m", $time);
    end

endmodule

// Arming after the preparation with refresh mandatory, counted for the tests' reports
module chn_plan_refresh_cov (
    input logic clk,
    input logic rst_n,
    input logic sw_armed,
    input logic mandatory
);

  logic sw_armed_q;
  int hits = 0;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) sw_armed_q <= 1'b0;
    else begin
      if (sw_armed && !sw_armed_q && $test$plusargs("REFRESH_TRACE"))
        $display("[%0t] switch armed, refresh mandatory %b in %m", $time, mandatory);
      if (sw_armed && !sw_armed_q && mandatory) begin
        hits++;
        $display("[%0t] switch armed with refresh mandatory in %m", $time);
      end
      sw_armed_q <= sw_armed;
    end

endmodule

module chn_plan_switch_cov (
    input logic clk,
    input logic rst_n,
    input logic sw_req,
    input logic [2:0] pstate
);

  `include "chn_defs.vh"

  switch_from_deep_sleep :
  cover property (@(posedge clk) disable iff (!rst_n) sw_req && pstate == CHN_PST_DS);

endmodule

module chn_plan_queue_cov #(
    parameter integer WQ = 32
) (
    clk,
    rst_n,
    active_sel,
    adm_copy,
    adm_rd_en,
    adm_rd_lr,
    wr_valid,
    wr_bank,
    wr_row,
    wr_col
);

  `include "chn_defs.vh"

  localparam integer LINE_W = CHN_BANK_W + CHN_ROW_W + CHN_COL_W;

  input logic clk;
  input logic rst_n;
  input logic active_sel;
  input logic adm_copy;
  input logic adm_rd_en;
  input logic [CHN_LR_W-1:0] adm_rd_lr;
  input logic [2*WQ-1:0] wr_valid;
  input logic [2*WQ*CHN_BANK_W-1:0] wr_bank;
  input logic [2*WQ*CHN_ROW_W-1:0] wr_row;
  input logic [2*WQ*CHN_COL_W-1:0] wr_col;

  // Match the admitted read against the active copy's writes
  logic active_write_same_line;
  always_comb begin
    active_write_same_line = 1'b0;
    for (int i = 0; i < WQ; i++) begin
      automatic int e = int'(active_sel) * WQ + i;
      if (wr_valid[e] && {wr_bank[e*CHN_BANK_W+:CHN_BANK_W], wr_row[e*CHN_ROW_W+:CHN_ROW_W],
                          wr_col[e*CHN_COL_W+:CHN_COL_W]} == adm_rd_lr[CHN_LR_COL+:LINE_W])
        active_write_same_line = 1'b1;
    end
  end

  shadow_read_behind_active_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      adm_rd_en && adm_copy != active_sel && active_write_same_line);

  // Count the same condition for the tests that aim at it
  int hits = 0;

  always @(posedge clk)
    if (rst_n && adm_rd_en && adm_copy != active_sel && active_write_same_line) begin
      hits++;
      $display("[%0t] cover shadow_read_behind_active_write: read admitted to the shadow copy in %m", $time);
    end

endmodule

module chn_plan_channel_cov #(
    parameter integer NB = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [NB-1:0] rfm_need,
    input logic wr_batch
);

  rfm_mid_write_batch :
  cover property (@(posedge clk) disable iff (!rst_n)
      wr_batch && $past(wr_batch) && |(rfm_need & ~$past(rfm_need)));

endmodule

module chn_plan_regulator_cov #(
    parameter integer CFG_W = 77
) (
    input logic clk,
    input logic rst_n,
    input logic [CFG_W-1:0] cfg_port,
    input logic [1:0] rd_take,
    input logic [1:0] wr_take
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer BUCKET_W = CHN_CP_WR_BURST + CHN_CP_BURST_W - CHN_CP_RD_RATE;

  // Count down from the last token taken
  logic [4:0] recent_q;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) recent_q <= '0;
    else if (rd_take != '0 || wr_take != '0) recent_q <= 5'd16;
    else if (recent_q != '0) recent_q <= recent_q - 5'd1;

  bucket_reprogram_under_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) recent_q != '0 &&
      cfg_port[CHN_CP_RD_RATE+:BUCKET_W] != $past(cfg_port[CHN_CP_RD_RATE+:BUCKET_W]));

endmodule

bind chn_refresh chn_plan_refresh_cov u_plan_cov (
    .clk(clk),
    .rst_n(rst_n),
    .sw_armed(sw_armed),
    .mandatory(mandatory)
);

bind chn_switch chn_plan_switch_cov u_plan_cov (
    .clk(clk),
    .rst_n(rst_n),
    .sw_req(ctl_sw_req),
    .pstate(ch_pstate[2:0])
);

bind chn_cmdq chn_plan_queue_cov #(
    .WQ(WQ_DEPTH)
) u_plan_cov (
    .clk(clk),
    .rst_n(rst_n),
    .active_sel(active_sel_q),
    .adm_copy(adm_copy),
    .adm_rd_en(adm_rd_en),
    .adm_rd_lr(adm_rd_lr),
    .wr_valid(copy_wr_valid),
    .wr_bank(copy_wr_bank),
    .wr_row(copy_wr_row),
    .wr_col(copy_wr_col)
);

bind chn_channel chn_plan_channel_cov #(
    .NB(NUM_BANKS)
) u_plan_cov (
    .clk(clk),
    .rst_n(rst_n),
    .rfm_need(u_refresh.rfm_need_q),
    .wr_batch(u_cmdq.u_sched.batch_wr_q)
);

bind chn_regulator chn_plan_regulator_cov #(
    .CFG_W(CHN_CP_W)
) u_plan_cov (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_port(cfg_port),
    .rd_take(rd_take),
    .wr_take(wr_take)
);
