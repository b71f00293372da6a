// Refresh freeze checker

module chn_refresh_freeze_chk (
    clk,
    rst_n,
    st_self,
    self_hold_q,
    tm_cmd_ok,
    tm_phase_mask
);

  `include "chn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire st_self;
  input wire self_hold_q;
  input wire [2*CHN_NUM_CMDS-1:0] tm_cmd_ok;
  input wire [1:0] tm_phase_mask;

  // REFAB readiness on a phase that the rate uses, in this cycle. The timing engine's readiness
  // is for the cycle after the one that shows it, so it is taken from the cycle before.
  wire refab_next = (tm_cmd_ok[CHN_CMD_REFAB] & tm_phase_mask[0]) |
      (tm_cmd_ok[CHN_NUM_CMDS+CHN_CMD_REFAB] & tm_phase_mask[1]);
  logic refab_slot;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) refab_slot <= 1'b0;
    else refab_slot <= refab_next;
  end

  a_freeze_end_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(self_hold_q) |-> $past(refab_slot))
  else $error("refresh: freeze after self-refresh exit ended without a REFAB slot");

  a_freeze_end_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (self_hold_q && !st_self && refab_slot) |=> !self_hold_q)
  else $error("refresh: freeze after self-refresh exit held past a REFAB slot");

endmodule

bind chn_channel chn_refresh_freeze_chk u_refresh_freeze_chk (
    .clk(clk),
    .rst_n(rst_n),
    .st_self(u_refresh.st_self),
    .self_hold_q(u_refresh.self_hold_q),
    .tm_cmd_ok(tm_cmd_ok),
    .tm_phase_mask(tm_phase_mask)
);
