// Timing engine checker

module chn_timing_chk #(
    parameter integer NUM_BANKS = 16
) (
    clk,
    rst_n,
    cur_rate,
    engine_rate,
    sw_swap,
    step,
    banks_closed,
    tm_wck_on,
    iss_cd,
    tm_act_ok,
    tm_rd_ok,
    tm_wr_ok,
    tm_pre_ok,
    tm_refpb_ok,
    tm_rfm_ok,
    tm_cmd_ok,
    tm_phase_mask,
    bus_busy,
    bus_new,
    dfi_busy,
    dfi_new
);

  `include "chn_defs.vh"

  localparam integer NB = NUM_BANKS;

  input wire clk;
  input wire rst_n;
  input wire [CHN_RATE_W-1:0] cur_rate;
  input wire [CHN_RATE_W-1:0] engine_rate;
  input wire sw_swap;
  input wire [1:0] step;
  input wire banks_closed;
  input wire tm_wck_on;
  input wire [2*CHN_CD_W-1:0] iss_cd;
  input wire [2*NB-1:0] tm_act_ok;
  input wire [2*NB-1:0] tm_rd_ok;
  input wire [2*NB-1:0] tm_wr_ok;
  input wire [2*NB-1:0] tm_pre_ok;
  input wire [2*NB-1:0] tm_refpb_ok;
  input wire [2*NB-1:0] tm_rfm_ok;
  input wire [2*CHN_NUM_CMDS-1:0] tm_cmd_ok;
  input wire [1:0] tm_phase_mask;
  input wire [63:0] bus_busy;
  input wire [63:0] bus_new;
  input wire [63:0] dfi_busy;
  input wire [63:0] dfi_new;

  // Cleared by a testbench that issues illegal commands on purpose
  bit issue_check_en = 1'b1;

  // Readiness of the previous cycle, which is the one for the commands of this cycle because a
  // command issues from the issue register one cycle after its pick
  logic [2*NB-1:0] act_ok_q;
  logic [2*NB-1:0] rd_ok_q;
  logic [2*NB-1:0] wr_ok_q;
  logic [2*NB-1:0] pre_ok_q;
  logic [2*NB-1:0] refpb_ok_q;
  logic [2*NB-1:0] rfm_ok_q;
  logic [2*CHN_NUM_CMDS-1:0] cmd_ok_q;
  logic [1:0] phase_mask_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_ok_q <= '0;
      rd_ok_q <= '0;
      wr_ok_q <= '0;
      pre_ok_q <= '0;
      refpb_ok_q <= '0;
      rfm_ok_q <= '0;
      cmd_ok_q <= '0;
      phase_mask_q <= '0;
    end else begin
      act_ok_q <= tm_act_ok;
      rd_ok_q <= tm_rd_ok;
      wr_ok_q <= tm_wr_ok;
      pre_ok_q <= tm_pre_ok;
      refpb_ok_q <= tm_refpb_ok;
      rfm_ok_q <= tm_rfm_ok;
      cmd_ok_q <= tm_cmd_ok;
      phase_mask_q <= tm_phase_mask;
    end
  end

  function automatic bit cmd_ready(input int q);
    logic [CHN_CD_W-1:0] cd;
    int bank;
    int code;
    cd   = iss_cd[q*CHN_CD_W+:CHN_CD_W];
    bank = cd[CHN_CD_BANK+:CHN_BANK_W];
    code = cd[CHN_CD_CMD+:CHN_CMD_W];
    if (!cd[CHN_CD_V] || code == CHN_CMD_NOP) return 1'b1;
    if (bank >= NB && (code == CHN_CMD_ACT || code == CHN_CMD_RD || code == CHN_CMD_WR ||
                       code == CHN_CMD_PRE || code == CHN_CMD_REFPB || code == CHN_CMD_RFMPB))
      return 1'b0;
    case (code)
      CHN_CMD_ACT: return act_ok_q[q*NB+bank];
      CHN_CMD_RD: return rd_ok_q[q*NB+bank];
      CHN_CMD_WR: return wr_ok_q[q*NB+bank];
      CHN_CMD_PRE: return pre_ok_q[q*NB+bank];
      CHN_CMD_REFPB: return refpb_ok_q[q*NB+bank];
      CHN_CMD_RFMPB: return rfm_ok_q[q*NB+bank];
      default: return cmd_ok_q[q*CHN_NUM_CMDS+code];
    endcase
  endfunction

  function automatic bit is_code(input int q, input int code);
    logic [CHN_CD_W-1:0] cd;
    cd = iss_cd[q*CHN_CD_W+:CHN_CD_W];
    return cd[CHN_CD_V] && (cd[CHN_CD_CMD+:CHN_CMD_W] == code);
  endfunction

  wire ready0 = cmd_ready(0);
  wire ready1 = cmd_ready(1);
  wire act_pair_ok = !(is_code(0, CHN_CMD_ACT) && iss_cd[CHN_CD_W+CHN_CD_V]);

  // Every issued command was ready for its phase
  a_phase0_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !issue_check_en) ready0)
  else $error("timing: command on phase 0 issued while not ready");

  a_phase1_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !issue_check_en) ready1)
  else $error("timing: command on phase 1 issued while not ready");

  // Nothing on a phase the rate does not carry
  a_phase_mask :
  assert property (@(posedge clk) disable iff (!rst_n || !issue_check_en)
      !(iss_cd[CHN_CD_V] && !phase_mask_q[0]) && !(iss_cd[CHN_CD_W+CHN_CD_V] && !phase_mask_q[1]))
  else $error("timing: command on a masked phase");

  // An ACT on phase 0 at 6400 takes phase 1 as well
  a_act_pair :
  assert property (@(posedge clk) disable iff (!rst_n || !issue_check_en) act_pair_ok)
  else $error("timing: command on the second phase of an ACT");

  // No command in the cycle of a rate change or the next, which the engine steps at the old rate
  logic rate_settle_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rate_settle_q <= 1'b0;
    else rate_settle_q <= (cur_rate != engine_rate);
  end

  function automatic bit issues(input int q);
    logic [CHN_CD_W-1:0] cd;
    cd = iss_cd[q*CHN_CD_W+:CHN_CD_W];
    return cd[CHN_CD_V] && (cd[CHN_CD_CMD+:CHN_CMD_W] != CHN_CMD_NOP);
  endfunction

  wire any_issue = issues(0) || issues(1);

  a_rate_settle :
  assert property (@(posedge clk) disable iff (!rst_n || !issue_check_en)
      !((cur_rate != engine_rate || rate_settle_q) && any_issue))
  else $error("timing: command issued while the engine settles on a new rate");

  // Swap with no command in the cycle, every bank closed, WCK stopped and no data slot booked
  a_swap_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !issue_check_en)
      sw_swap |-> !any_issue && banks_closed && !tm_wck_on && bus_busy == 64'd0 && dfi_busy == 64'd0)
  else $error("timing: swap with a command, an open bank, WCK running or data booked");

  // A swap changes the rate, except one before the first command after reset
  logic swap_q;
  logic issued_q;
  logic [CHN_RATE_W-1:0] rate_prev_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_q <= 1'b0;
      issued_q <= 1'b0;
      rate_prev_q <= CHN_RATE_6400;
    end else begin
      swap_q <= sw_swap;
      issued_q <= issued_q | any_issue;
      rate_prev_q <= cur_rate;
    end
  end

  a_swap_rate :
  assert property (@(posedge clk) disable iff (!rst_n || !issue_check_en)
      swap_q && issued_q |-> cur_rate != rate_prev_q)
  else $error("timing: swap without a rate change after the first command");

  // The cycle after a swap counts no more CK than the new rate gives
  a_swap_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_q |-> step <= ((cur_rate == CHN_RATE_6400) ? 2'd2 : 2'd1))
  else $error("timing: cycle after a swap counted %0d CK", step);

  // No two bursts on one data slot
  a_slot_collision :
  assert property (@(posedge clk) disable iff (!rst_n || !issue_check_en) (bus_busy & bus_new) == 64'd0)
  else $error("timing: data-slot collision");

  a_dfi_slot_collision :
  assert property (@(posedge clk) disable iff (!rst_n || !issue_check_en) (dfi_busy & dfi_new) == 64'd0)
  else $error("timing: DFI data-slot collision");

endmodule

bind chn_timing chn_timing_chk #(
    .NUM_BANKS(NUM_BANKS)
) u_timing_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cur_rate(cur_rate),
    .engine_rate(u_ready.rate_q),
    .sw_swap(sw_swap),
    .step(step),
    .banks_closed(banks_closed),
    .tm_wck_on(tm_wck_on),
    .iss_cd(iss_cd),
    .tm_act_ok(tm_act_ok),
    .tm_rd_ok(tm_rd_ok),
    .tm_wr_ok(tm_wr_ok),
    .tm_pre_ok(tm_pre_ok),
    .tm_refpb_ok(tm_refpb_ok),
    .tm_rfm_ok(tm_rfm_ok),
    .tm_cmd_ok(tm_cmd_ok),
    .tm_phase_mask(tm_phase_mask),
    .bus_busy(u_bus.busy_q),
    .bus_new(u_bus.mask_new),
    .dfi_busy(u_dfi_bus.busy_q),
    .dfi_new(u_dfi_bus.mask_new)
);
