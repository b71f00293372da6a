// Maintenance across a switch checker

module chn_maint_chk (
    clk,
    rst_n,
    sw_own_power,
    sw_armed,
    sw_swap,
    active_empty,
    iss_cd,
    dfi_ctrlupd_req
);

  `include "chn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire sw_own_power;
  input wire sw_armed;
  input wire sw_swap;
  input wire active_empty;
  input wire [2*CHN_CD_W-1:0] iss_cd;
  input wire dfi_ctrlupd_req;

  // Classify the issued commands
  logic [1:0] queue_cmd;
  logic [1:0] osc_cmd;
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [CHN_CD_W-1:0] cd;
      logic [CHN_CMD_W-1:0] cmd;
      cd = iss_cd[p*CHN_CD_W+:CHN_CD_W];
      cmd = cd[CHN_CD_CMD+:CHN_CMD_W];
      queue_cmd[p] = cd[CHN_CD_V] && (cmd == CHN_CMD_ACT || cmd == CHN_CMD_RD ||
                                      cmd == CHN_CMD_WR || cmd == CHN_CMD_PRE);
      osc_cmd[p] = cd[CHN_CD_V] && (cmd == CHN_CMD_OSCSTART || (cmd == CHN_CMD_MRR &&
          (cd[CHN_CD_MA+:CHN_MA_W] == CHN_MR_OSC_LSB || cd[CHN_CD_MA+:CHN_MA_W] == CHN_MR_OSC_MSB)));
    end
  end

  // Follow a switch from its start, and from its arming, to the first queue command after the
  // swap, an empty active copy then, or the end of the hold's bound after the swap
  localparam int HOLD_LIMIT = 64;
  int unsigned since_swap;
  logic own_span_q;
  logic own_span_qq;
  logic arm_span_q;
  wire span_end = |queue_cmd || active_empty || since_swap == HOLD_LIMIT - 1;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_swap  <= 0;
      own_span_q  <= 1'b0;
      own_span_qq <= 1'b0;
      arm_span_q  <= 1'b0;
    end else begin
      if (sw_swap) since_swap <= 1;
      else if (since_swap != 0 && since_swap < HOLD_LIMIT) since_swap <= since_swap + 1;
      if (sw_own_power) own_span_q <= 1'b1;
      else if (span_end) own_span_q <= 1'b0;
      if (sw_armed) arm_span_q <= 1'b1;
      else if (span_end) arm_span_q <= 1'b0;
      own_span_qq <= own_span_q;
    end
  end

  // A command picked in the first cycle of the switch may still issue
  a_no_osc_in_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
    own_span_q && own_span_qq |-> osc_cmd == 2'b00)
  else $error("maint: oscillator command between the start of a switch and the first queue command after it");

  // A window open at the start of the switch closes before the preparation's mode-register
  // writes, so none is open from arming on
  a_no_ctrlupd_in_switch :
  assert property (@(posedge clk) disable iff (!rst_n) (sw_armed || arm_span_q) |-> !dfi_ctrlupd_req)
  else $error("maint: controller update between arming and the first queue command after the swap");

endmodule

bind chn_channel chn_maint_chk u_maint_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sw_own_power(sw_own_power),
    .sw_armed(sw_armed),
    .sw_swap(sw_swap),
    .active_empty(active_empty),
    .iss_cd(iss_cd),
    .dfi_ctrlupd_req(dfi_ctrlupd_req)
);
