// Layout harness of the register file and its profile-table reads

module chn_pnr_regfile #(
    parameter integer NUM_CH = 2,
    parameter integer NUM_PORTS = 6,
    parameter integer RQ_DEPTH = 64,
    parameter integer WQ_DEPTH = RQ_DEPTH / 2,
    parameter integer CAP_RESET = 16
) (
    clk,
    rst_n,
    reg_req,
    reg_write,
    reg_addr,
    reg_wdata,
    reg_ack,
    reg_rdata,
    reg_err,
    cfg_map,
    cfg_port,
    cfg_sched,
    cfg_ref,
    cfg_pwr,
    cfg_phy,
    cfg_gov,
    cfg_init,
    ctl_init_start,
    ctl_sw_req,
    ctl_sw_target,
    prof_sel,
    prof_tp_idx,
    prof_tp_data,
    prof_mr_idx,
    prof_mr_data,
    prof_committed,
    prof_loading,
    st_init_done,
    st_sw_busy,
    st_sw_pending,
    st_sw_pending_target,
    st_cur_rate,
    st_quiescent,
    st_mr4_alarm,
    st_drift_alarm,
    st_hs_timeout,
    st_sw_done,
    st_blackout,
    stat_rd_beat,
    stat_wr_beat,
    stat_lat_valid,
    stat_lat_value,
    stat_pstate,
    irq
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NP = NUM_PORTS;
  localparam integer NC = NUM_CH;
  localparam integer MR_W = 1 + CHN_MA_W + CHN_OP_W;

  input wire clk;
  input wire rst_n;
  input wire reg_req;
  input wire reg_write;
  input wire [15:0] reg_addr;
  input wire [31:0] reg_wdata;
  output wire reg_ack;
  output wire [31:0] reg_rdata;
  output wire reg_err;
  output wire [CHN_CM_W-1:0] cfg_map;
  output wire [NP*CHN_CP_W-1:0] cfg_port;
  output wire [CHN_CS_W-1:0] cfg_sched;
  output wire [CHN_CR_W-1:0] cfg_ref;
  output wire [CHN_CW_W-1:0] cfg_pwr;
  output wire [CHN_CY_W-1:0] cfg_phy;
  output wire [CHN_CG_W-1:0] cfg_gov;
  output wire [CHN_CI_W-1:0] cfg_init;
  output wire ctl_init_start;
  output wire ctl_sw_req;
  output wire [CHN_RATE_W-1:0] ctl_sw_target;
  input wire [1:0] prof_sel;
  input wire [CHN_TP_IDX_W-1:0] prof_tp_idx;
  output reg [CHN_TP_W-1:0] prof_tp_data;
  input wire [CHN_MR_IDX_W-1:0] prof_mr_idx;
  output reg [MR_W-1:0] prof_mr_data;
  output wire [CHN_NUM_PROFILES-1:0] prof_committed;
  input wire prof_loading;
  input wire st_init_done;
  input wire st_sw_busy;
  input wire st_sw_pending;
  input wire [CHN_RATE_W-1:0] st_sw_pending_target;
  input wire [CHN_RATE_W-1:0] st_cur_rate;
  input wire st_quiescent;
  input wire [NC-1:0] st_mr4_alarm;
  input wire [NC-1:0] st_drift_alarm;
  input wire [NC:0] st_hs_timeout;
  input wire st_sw_done;
  input wire [15:0] st_blackout;
  input wire [NP-1:0] stat_rd_beat;
  input wire [NP-1:0] stat_wr_beat;
  input wire [NP-1:0] stat_lat_valid;
  input wire [NP*16-1:0] stat_lat_value;
  input wire [NC*CHN_PST_W-1:0] stat_pstate;
  output wire irq;

  // Profile select and indexes, registers of the switch sequencer in the design
  reg [1:0] prof_sel_q;
  reg [CHN_TP_IDX_W-1:0] prof_tp_idx_q;
  reg [CHN_MR_IDX_W-1:0] prof_mr_idx_q;
  wire [CHN_TP_W-1:0] prof_tp_read;
  wire [MR_W-1:0] prof_mr_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prof_sel_q <= 2'd0;
      prof_tp_idx_q <= {CHN_TP_IDX_W{1'b0}};
      prof_mr_idx_q <= {CHN_MR_IDX_W{1'b0}};
    end else begin
      prof_sel_q <= prof_sel;
      prof_tp_idx_q <= prof_tp_idx;
      prof_mr_idx_q <= prof_mr_idx;
    end
  end

  // Profile data capture, as the switch sequencer takes it
  always @(posedge clk) begin
    prof_tp_data <= prof_tp_read;
    prof_mr_data <= prof_mr_read;
  end

  chn_regfile #(
      .NUM_CH(NUM_CH),
      .NUM_PORTS(NUM_PORTS),
      .RQ_DEPTH(RQ_DEPTH),
      .WQ_DEPTH(WQ_DEPTH),
      .CAP_RESET(CAP_RESET)
  ) u_regfile (
      .clk(clk),
      .rst_n(rst_n),
      .reg_req(reg_req),
      .reg_write(reg_write),
      .reg_addr(reg_addr),
      .reg_wdata(reg_wdata),
      .reg_ack(reg_ack),
      .reg_rdata(reg_rdata),
      .reg_err(reg_err),
      .cfg_map(cfg_map),
      .cfg_port(cfg_port),
      .cfg_sched(cfg_sched),
      .cfg_ref(cfg_ref),
      .cfg_pwr(cfg_pwr),
      .cfg_phy(cfg_phy),
      .cfg_gov(cfg_gov),
      .cfg_init(cfg_init),
      .ctl_init_start(ctl_init_start),
      .ctl_sw_req(ctl_sw_req),
      .ctl_sw_target(ctl_sw_target),
      .prof_sel(prof_sel_q),
      .prof_tp_idx(prof_tp_idx_q),
      .prof_tp_data(prof_tp_read),
      .prof_mr_idx(prof_mr_idx_q),
      .prof_mr_data(prof_mr_read),
      .prof_committed(prof_committed),
      .prof_loading(prof_loading),
      .st_init_done(st_init_done),
      .st_sw_busy(st_sw_busy),
      .st_sw_pending(st_sw_pending),
      .st_sw_pending_target(st_sw_pending_target),
      .st_cur_rate(st_cur_rate),
      .st_quiescent(st_quiescent),
      .st_mr4_alarm(st_mr4_alarm),
      .st_drift_alarm(st_drift_alarm),
      .st_hs_timeout(st_hs_timeout),
      .st_sw_done(st_sw_done),
      .st_blackout(st_blackout),
      .stat_rd_beat(stat_rd_beat),
      .stat_wr_beat(stat_wr_beat),
      .stat_lat_valid(stat_lat_valid),
      .stat_lat_value(stat_lat_value),
      .stat_pstate(stat_pstate),
      .irq(irq)
  );

endmodule
