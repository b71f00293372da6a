// Sequencer checker

module chn_switch_chk #(
    parameter integer NUM_CH = 2
) (
    clk,
    rst_n,
    state_q,
    cfg_ref,
    init_done,
    sw_armed,
    sw_swap,
    sw_own_power,
    cur_rate,
    tset_wr_en,
    prof_loading,
    seq_cmd_valid,
    seq_cmd_cd,
    ch_active_empty,
    ch_pstate,
    ch_phy_idle,
    sw_done,
    sw_blackout,
    dfi_init_start,
    req_software,
    req_governor
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire [4:0] state_q;
  // Only REF_CTRL.ENABLE is checked
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CHN_CR_W-1:0] cfg_ref;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire init_done;
  input wire sw_armed;
  input wire sw_swap;
  input wire sw_own_power;
  input wire [CHN_RATE_W-1:0] cur_rate;
  input wire tset_wr_en;
  input wire prof_loading;
  input wire [NUM_CH-1:0] seq_cmd_valid;
  input wire [NUM_CH*CHN_CD_W-1:0] seq_cmd_cd;
  input wire [NUM_CH-1:0] ch_active_empty;
  input wire [NUM_CH*CHN_PST_W-1:0] ch_pstate;
  input wire [NUM_CH-1:0] ch_phy_idle;
  input wire sw_done;
  input wire [15:0] sw_blackout;
  input wire [NUM_CH-1:0] dfi_init_start;
  // Request strobes, read by the testbench's switch watch to tell who started a switch
  input wire req_software;
  input wire req_governor;

  // Report each switch with the blackout that the counters will see
  always @(posedge clk) begin
    if (rst_n && sw_done) $display("[%0t] switch: done at rate %0d, blackout %0d cycles", $time, cur_rate, sw_blackout);
  end

  // Allowed state steps of the sequencer
  function automatic bit step_legal(input logic [4:0] from, input logic [4:0] to);
    case (from)
      5'd0: return to == 5'd25;
      5'd25: return to == 5'd1;
      5'd1: return to == 5'd2;
      5'd2: return to == 5'd3;
      5'd3: return to == 5'd4;
      5'd4: return to == 5'd5 || to == 5'd14;
      5'd5: return to == 5'd6;
      5'd6: return to == 5'd7;
      5'd7: return to == 5'd8;
      5'd8: return to == 5'd7 || to == 5'd26 || to == 5'd9 || to == 5'd15;
      5'd9: return to == 5'd10;
      5'd10: return to == 5'd11;
      5'd11: return to == 5'd12;
      5'd12: return to == 5'd13;
      5'd13: return to == 5'd4;
      5'd14: return to == 5'd6;
      5'd15: return to == 5'd16;
      5'd16: return to == 5'd17;
      5'd17: return to == 5'd18;
      5'd18: return to == 5'd19;
      5'd19: return to == 5'd20;
      5'd20: return to == 5'd21;
      5'd21: return to == 5'd22;
      5'd22: return to == 5'd23;
      5'd23: return to == 5'd24;
      5'd24: return to == 5'd12;
      5'd26: return to == 5'd6;
      default: return 1'b0;
    endcase
  endfunction

  // Power commands among the presented ones
  function automatic bit has_power_cmd(input logic [NUM_CH-1:0] valid,
                                       input logic [NUM_CH*CHN_CD_W-1:0] cd);
    logic [CHN_CMD_W-1:0] cmd;
    bit found;
    found = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      cmd = cd[c*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W];
      if (valid[c] && (cmd == CHN_CMD_PDE || cmd == CHN_CMD_PDX || cmd == CHN_CMD_SRE ||
                       cmd == CHN_CMD_SRX || cmd == CHN_CMD_DSE || cmd == CHN_CMD_DSX)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Refresh commands among the presented ones
  function automatic bit has_ref_cmd(input logic [NUM_CH-1:0] valid,
                                     input logic [NUM_CH*CHN_CD_W-1:0] cd);
    logic [CHN_CMD_W-1:0] cmd;
    bit found;
    found = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      cmd = cd[c*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W];
      if (valid[c] && (cmd == CHN_CMD_REFAB || cmd == CHN_CMD_REFPB)) found = 1'b1;
    end
    return found;
  endfunction

  function automatic bit all_in_sr(input logic [NUM_CH*CHN_PST_W-1:0] pst);
    for (int c = 0; c < NUM_CH; c++) begin
      if (pst[c*CHN_PST_W+:CHN_PST_W] != CHN_PST_SR) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_state_step :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q != $past(
      state_q
  )) |-> step_legal(
      $past(state_q), state_q
  ))
  else $error("switch: illegal state step %0d -> %0d", $past(state_q), state_q);

  a_armed_owned :
  assert property (@(posedge clk) disable iff (!rst_n) sw_armed |-> sw_own_power)
  else $error("switch: armed without power ownership");

  a_arm_entry :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(sw_armed) |-> $past(state_q) == 5'd16)
  else $error("switch: armed outside the arm step");

  a_arm_exit :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(sw_armed) |-> $past(sw_swap))
  else $error("switch: disarmed without a swap");

  a_swap_empty :
  assert property (@(posedge clk) disable iff (!rst_n) sw_swap |-> &ch_active_empty)
  else $error("switch: swap with a non-empty active queue");

  a_swap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sw_swap |=> !sw_swap)
  else $error("switch: swap longer than one cycle");

  a_swap_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sw_swap && init_done) |=> (sw_done && sw_blackout != 16'd0))
  else $error("switch: swap without a done pulse and a blackout count");

  a_switch_swap_armed :
  assert property (@(posedge clk) disable iff (!rst_n) (sw_swap && init_done) |-> sw_armed)
  else $error("switch: swap of a switch while not armed");

  a_rate_on_swap :
  assert property (@(posedge clk) disable iff (!rst_n) (cur_rate != $past(
      cur_rate
  )) |-> $past(
      sw_swap
  ))
  else $error("switch: rate changed without a swap");

  a_power_owner :
  assert property (@(posedge clk) disable iff (!rst_n) has_power_cmd(
      seq_cmd_valid, seq_cmd_cd
  ) |-> sw_own_power)
  else $error("switch: power command while not the owner");

  a_no_refresh_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_ref[CHN_CR_ENABLE] |-> !has_ref_cmd(
      seq_cmd_valid, seq_cmd_cd
  ))
  else $error("switch: refresh presented while REF_CTRL.ENABLE is clear");

  a_quiet_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
    (init_done && !sw_own_power) |-> seq_cmd_valid == '0)
  else $error("switch: command outside initialization and switch");

  a_tset_loading :
  assert property (@(posedge clk) disable iff (!rst_n) tset_wr_en |-> $past(prof_loading))
  else $error("switch: timing-set write while no profile is loading");

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) $past(init_done) |-> init_done)
  else $error("switch: init_done fell");

  a_freq_in_sr :
  assert property (@(posedge clk) disable iff (!rst_n)
    (init_done && dfi_init_start[0]) |-> all_in_sr(
      ch_pstate
  ))
  else $error("switch: frequency change while a channel is out of self-refresh");

  a_freq_no_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    (init_done && dfi_init_start[0]) |-> &ch_phy_idle)
  else $error("switch: frequency change while read, MRR or write data is still in the PHY");

endmodule

bind chn_switch chn_switch_chk #(
    .NUM_CH(NUM_CH)
) u_switch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state_q(state_q),
    .cfg_ref(cfg_ref),
    .init_done(init_done),
    .sw_armed(sw_armed),
    .sw_swap(sw_swap),
    .sw_own_power(sw_own_power),
    .cur_rate(cur_rate),
    .tset_wr_en(tset_wr_en),
    .prof_loading(prof_loading),
    .seq_cmd_valid(seq_cmd_valid),
    .seq_cmd_cd(seq_cmd_cd),
    .ch_active_empty(ch_active_empty),
    .ch_pstate(ch_pstate),
    .ch_phy_idle(ch_phy_idle),
    .sw_done(sw_done),
    .sw_blackout(sw_blackout),
    .dfi_init_start(dfi_init_start),
    .req_software(ctl_sw_req),
    .req_governor(gov_req)
);
