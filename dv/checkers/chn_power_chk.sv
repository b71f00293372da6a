// Power manager checker

module chn_power_chk #(
    parameter integer NUM_BANKS = 16
) (
    clk,
    rst_n,
    init_done,
    sw_armed,
    sw_own_power,
    ref_due,
    ref_urgent,
    ref_near,
    ref_busy,
    ref_level,
    ref_sr_block,
    mr4_flight,
    upd_wake,
    iss_cd,
    pwr_cd,
    pwr_hold,
    pwr_awake,
    tm_bank_open,
    pstate,
    dfi_lp_req,
    dfi_lp_ack,
    lp_timeout
);

  `include "chn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire sw_armed;
  input wire sw_own_power;
  input wire ref_due;
  input wire ref_urgent;
  input wire ref_near;
  input wire ref_busy;
  input wire [CHN_REF_LEVEL_W-1:0] ref_level;
  input wire ref_sr_block;
  input wire mr4_flight;
  input wire upd_wake;
  input wire [2*CHN_CD_W-1:0] iss_cd;
  input wire [CHN_CD_W-1:0] pwr_cd;
  input wire pwr_hold;
  input wire pwr_awake;
  input wire [NUM_BANKS-1:0] tm_bank_open;
  input wire [CHN_PST_W-1:0] pstate;
  input wire dfi_lp_req;
  input wire dfi_lp_ack;
  input wire lp_timeout;

  wire pwr_valid = pwr_cd[CHN_CD_V];
  wire [CHN_CMD_W-1:0] pwr_cmd = pwr_cd[CHN_CD_CMD+:CHN_CMD_W];
  wire pwr_entry = pwr_valid && (pwr_cmd == CHN_CMD_PDE || pwr_cmd == CHN_CMD_SRE ||
                                 pwr_cmd == CHN_CMD_DSE || pwr_cmd == CHN_CMD_PREA);

  // Device power-state steps
  function automatic bit step_legal(input logic [2:0] from, input logic [2:0] to);
    case (from)
      CHN_PST_RESET: return to == CHN_PST_ACTIVE;
      CHN_PST_ACTIVE: return to == CHN_PST_PD || to == CHN_PST_SR || to == CHN_PST_RESET;
      CHN_PST_PD: return to == CHN_PST_ACTIVE || to == CHN_PST_RESET;
      CHN_PST_SR:
      return to == CHN_PST_ACTIVE || to == CHN_PST_SRPD || to == CHN_PST_DS || to == CHN_PST_RESET;
      CHN_PST_SRPD: return to == CHN_PST_SR || to == CHN_PST_RESET;
      CHN_PST_DS: return to == CHN_PST_SR || to == CHN_PST_RESET;
      default: return 1'b0;
    endcase
  endfunction

  a_pstate_step :
  assert property (@(posedge clk) disable iff (!rst_n) (pstate != $past(
      pstate
  )) |-> step_legal(
      $past(pstate), pstate
  ))
  else $error("power: illegal state step %0d -> %0d", $past(pstate), pstate);

  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_valid |-> pwr_hold)
  else $error("power: command issued without holding the scheduler");

  a_not_owner :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_valid |-> !sw_armed)
  else $error("power: command while the sequencer owns the power state");

  a_no_entry_owned :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_entry |-> !sw_own_power)
  else $error("power: entry command while the sequencer claims the power state");

  a_sre_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pwr_valid && pwr_cmd == CHN_CMD_SRE) |-> tm_bank_open == '0)
  else $error("power: SRE with a bank open");

  a_cmd_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    pwr_valid |-> ((pstate == CHN_PST_ACTIVE && (pwr_cmd == CHN_CMD_PDE ||
        pwr_cmd == CHN_CMD_SRE || pwr_cmd == CHN_CMD_PREA)) ||
      (pstate == CHN_PST_PD && pwr_cmd == CHN_CMD_PDX) ||
      (pstate == CHN_PST_SR && (pwr_cmd == CHN_CMD_SRX || pwr_cmd == CHN_CMD_PDE ||
        pwr_cmd == CHN_CMD_DSE)) ||
      (pstate == CHN_PST_SRPD && pwr_cmd == CHN_CMD_PDX) ||
      (pstate == CHN_PST_DS && pwr_cmd == CHN_CMD_DSX)))
  else $error("power: command %0d illegal in state %0d", pwr_cmd, pstate);

  a_lp_parked :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      dfi_lp_req
  ) |-> (init_done && pstate != CHN_PST_ACTIVE && pstate != CHN_PST_RESET))
  else $error("power: low-power request while the device is active");

  a_lp_timeout_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      lp_timeout
  ) |-> $past(
      dfi_lp_req != dfi_lp_ack
  ))
  else $error("power: handshake timeout with no handshake waiting");

  // No self-refresh entry while refresh is owed, and no power-down while refresh is due, near
  // or urgent. A pull-in, presented at a debt of zero or less, is the one refresh job that
  // power-down may cut short.
  wire pde_active = pwr_valid && pwr_cmd == CHN_CMD_PDE && pstate == CHN_PST_ACTIVE;

  a_sre_paid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pwr_valid && pwr_cmd == CHN_CMD_SRE) |-> !ref_sr_block)
  else $error("power: self-refresh entry with refresh owed");

  a_pde_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    pde_active |-> ($signed(ref_level) <= 0 && !ref_near && !ref_urgent))
  else
    $error(
        "power: power-down entry with refresh due (debt %0d, near %0b, urgent %0b)",
        $signed(ref_level),
        ref_near,
        ref_urgent
    );

  a_pde_job :
  assert property (@(posedge clk) disable iff (!rst_n) pde_active |-> (!ref_due || ref_busy))
  else $error("power: power-down entry with refresh-manager work due other than a pull-in");

  // No power-down spans an MR4 read, from its MRR to the cycle its code applies
  a_pde_mr4 :
  assert property (@(posedge clk) disable iff (!rst_n) pde_active |-> !mr4_flight)
  else $error("power: power-down entry with an MR4 read in flight");

  a_pd_mr4 :
  assert property (@(posedge clk) disable iff (!rst_n) pstate == CHN_PST_PD |-> !mr4_flight)
  else $error("power: MR4 read in flight in power-down");

  // No power-down entry inside an oscillator run, from its OSCSTART to the MRR of MR36
  function automatic bit phase_is(input int ph, input logic [CHN_CMD_W-1:0] cmd);
    return iss_cd[ph*CHN_CD_W+CHN_CD_V] && iss_cd[ph*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] == cmd;
  endfunction

  logic osc_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || !init_done) osc_open <= 1'b0;
    else if (phase_is(0, CHN_CMD_OSCSTART) || phase_is(1, CHN_CMD_OSCSTART)) osc_open <= 1'b1;
    else
      for (int ph = 0; ph < 2; ph++)
        if (phase_is(ph, CHN_CMD_MRR) &&
            iss_cd[ph*CHN_CD_W+CHN_CD_TAG+:CHN_TAG_W] == CHN_MRR_DST_OSC &&
            iss_cd[ph*CHN_CD_W+CHN_CD_MA+:CHN_MA_W] == CHN_MR_OSC_MSB)
          osc_open <= 1'b0;
  end

  a_pde_osc :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pwr_valid && pwr_cmd == CHN_CMD_PDE && pstate == CHN_PST_ACTIVE) |-> !osc_open)
  else $error("power: power-down entry inside an oscillator run");

  // No entry while an update is pending or open, and the device counts as awake for an update
  // window only when it is active with no power command in flight
  a_entry_upd :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pwr_valid && (pwr_cmd == CHN_CMD_PDE || pwr_cmd == CHN_CMD_SRE || pwr_cmd == CHN_CMD_DSE))
      |-> !upd_wake)
  else $error("power: entry command with an update pending");

  a_awake_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pwr_awake && init_done && !sw_armed) |-> (pstate == CHN_PST_ACTIVE && !pwr_valid))
  else $error("power: device reported awake in state %0d", pstate);

  a_merge_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    pwr_valid |-> (iss_cd[CHN_CD_CMD+:CHN_CMD_W] == pwr_cmd))
  else $error("power: command merged with another on phase 0");

endmodule

bind chn_power chn_power_chk #(
    .NUM_BANKS(NUM_BANKS)
) u_power_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .sw_armed(sw_armed),
    .sw_own_power(sw_own_power),
    .ref_due(ref_due),
    .ref_urgent(ref_urgent),
    .ref_near(ref_near),
    .ref_busy(ref_busy),
    .ref_level(ref_level),
    .ref_sr_block(ref_sr_block),
    .mr4_flight(mr4_flight),
    .upd_wake(upd_wake),
    .iss_cd(iss_cd),
    .pwr_cd(pwr_cd),
    .pwr_hold(pwr_hold),
    .pwr_awake(pwr_awake),
    .tm_bank_open(tm_bank_open),
    .pstate(pstate),
    .dfi_lp_req(dfi_lp_req),
    .dfi_lp_ack(dfi_lp_ack),
    .lp_timeout(lp_timeout)
);
