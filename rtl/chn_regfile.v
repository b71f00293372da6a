// Register file

module chn_regfile #(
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

  // Register access from the bridge
  input wire reg_req;
  input wire reg_write;
  input wire [15:0] reg_addr;
  input wire [31:0] reg_wdata;
  output wire reg_ack;
  output wire [31:0] reg_rdata;
  output wire reg_err;

  // Configuration buses
  output wire [CHN_CM_W-1:0] cfg_map;
  output wire [NP*CHN_CP_W-1:0] cfg_port;
  output wire [CHN_CS_W-1:0] cfg_sched;
  output wire [CHN_CR_W-1:0] cfg_ref;
  output wire [CHN_CW_W-1:0] cfg_pwr;
  output wire [CHN_CY_W-1:0] cfg_phy;
  output wire [CHN_CG_W-1:0] cfg_gov;
  output wire [CHN_CI_W-1:0] cfg_init;

  // Sequencer controls
  output wire ctl_init_start;
  output wire ctl_sw_req;
  output wire [CHN_RATE_W-1:0] ctl_sw_target;

  // Profile read port
  input wire [1:0] prof_sel;
  input wire [CHN_TP_IDX_W-1:0] prof_tp_idx;
  output wire [CHN_TP_W-1:0] prof_tp_data;
  input wire [CHN_MR_IDX_W-1:0] prof_mr_idx;
  output wire [MR_W-1:0] prof_mr_data;
  output wire [CHN_NUM_PROFILES-1:0] prof_committed;
  input wire prof_loading;

  // Status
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

  // Counter events
  input wire [NP-1:0] stat_rd_beat;
  input wire [NP-1:0] stat_wr_beat;
  input wire [NP-1:0] stat_lat_valid;
  input wire [NP*16-1:0] stat_lat_value;
  input wire [NC*CHN_PST_W-1:0] stat_pstate;

  output wire irq;

  // Reorder buffer lines held per unit of read cap: two queue copies per channel
  localparam integer CAP_LINES_PER_ENTRY = 2 * NUM_CH;
  localparam [10:0] CAP_SCALE = CAP_LINES_PER_ENTRY[10:0];

  // ---------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------

  wire aligned = (reg_addr[1:0] == 2'b00);

  // Configuration registers
  wire word_hit;
  wire map_hit;
  wire switch_hit;
  wire port_hit;
  wire cap_hit;
  wire [31:0] word_rdata;
  wire [CHN_INT_W-1:0] int_enable;

  // Profile words
  wire prof_space = aligned && (reg_addr[15:10] == CHN_REG_PROF_BASE[15:10]);
  wire [1:0] prof_idx = reg_addr[9:8];
  wire [7:0] prof_off = reg_addr[7:0];
  wire prof_ok = prof_space && ({30'd0, prof_idx} < CHN_NUM_PROFILES);
  wire tp_hit = prof_ok && ({24'd0, prof_off} < CHN_TP_NUM * 4);
  wire pctrl_hit = prof_ok && (prof_off == CHN_REG_PROF_CTRL[7:0]);
  wire mr_hit = prof_ok && (prof_off >= CHN_REG_PROF_MR[7:0]);
  wire [CHN_TP_IDX_W-1:0] prof_word = tp_hit ? prof_off[7:2] : {2'b00, prof_off[5:2]};
  wire prof_refused = prof_loading && (prof_sel == prof_idx);

  // Latency rule: within the data-bus maps, and no shorter than the PHY paths of the rate
  wire [CHN_TP_W-1:0] lat_value = reg_wdata[CHN_TP_W-1:0];
  wire lat_word = (prof_word >= CHN_TP_RL[CHN_TP_IDX_W-1:0]) &&
      (prof_word <= CHN_TP_PHYWRDATA[CHN_TP_IDX_W-1:0]);
  reg [CHN_TP_W-1:0] lat_min;

  always @* begin
    lat_min = {CHN_TP_W{1'b0}};
    if (prof_word == CHN_TP_PHYRDEN[CHN_TP_IDX_W-1:0]) begin
      case (prof_idx)
        2'd0: lat_min = CHN_PHYRDEN_MIN_6400[CHN_TP_W-1:0];
        2'd1: lat_min = CHN_PHYRDEN_MIN_3200[CHN_TP_W-1:0];
        default: lat_min = CHN_PHYRDEN_MIN_1600[CHN_TP_W-1:0];
      endcase
    end else if (prof_word == CHN_TP_PHYWRDATA[CHN_TP_IDX_W-1:0]) begin
      case (prof_idx)
        2'd0: lat_min = CHN_PHYWRDATA_MIN_6400[CHN_TP_W-1:0];
        2'd1: lat_min = CHN_PHYWRDATA_MIN_3200[CHN_TP_W-1:0];
        default: lat_min = CHN_PHYWRDATA_MIN_1600[CHN_TP_W-1:0];
      endcase
    end
  end

  wire lat_bad = lat_word && ((lat_value > CHN_LAT_MAX[CHN_TP_W-1:0]) || (lat_value < lat_min));

  // Read-only and strobe registers
  wire id_hit = (reg_addr == CHN_REG_ID);
  wire ctrl_hit = (reg_addr == CHN_REG_CTRL);
  wire status_hit = (reg_addr == CHN_REG_STATUS);
  wire int_status_hit = (reg_addr == CHN_REG_INT_STATUS);
  wire cnt_ctrl_hit = (reg_addr == CHN_REG_CNT_CTRL);
  wire [31:0] cnt_rdata;
  wire cnt_hit;

  // Cap rule: queue depths and the reorder buffer (2 x channels x cap + 64 lines)
  wire [6:0] cap_rd = reg_wdata[6:0];
  wire [6:0] cap_wr = reg_wdata[14:8];
  wire [10:0] cap_rob_lines = CAP_SCALE * {4'd0, cap_rd} + 11'd64;
  wire cap_bad = (cap_rd == 7'd0) || (cap_wr == 7'd0) || ({25'd0, cap_rd} > RQ_DEPTH) ||
      ({25'd0, cap_wr} > WQ_DEPTH) || ({21'd0, cap_rob_lines} > CHN_ROB_LINES);

  // ---------------------------------------------------------------------
  // Access outcome
  // ---------------------------------------------------------------------

  reg [CHN_INT_W-1:0] int_status_q;
  wire [CHN_TP_W-1:0] prof_rd_tp;
  wire [MR_W-1:0] prof_rd_mr;
  wire [31:0] status_word;
  reg [31:0] rd_value;
  reg hit;
  reg read_only;
  reg refused;

  always @* begin
    rd_value = 32'd0;
    hit = 1'b1;
    read_only = 1'b0;
    refused = 1'b0;
    if (word_hit) begin
      rd_value = word_rdata;
      refused  = map_hit && !st_quiescent;
    end else if (port_hit) begin
      rd_value = word_rdata;
      refused  = cap_hit && cap_bad;
    end else if (tp_hit) begin
      rd_value = {16'd0, prof_rd_tp};
      refused  = prof_refused || lat_bad;
    end else if (mr_hit) begin
      rd_value = {prof_rd_mr[MR_W-1], 15'd0, prof_rd_mr[MR_W-2:0]};
      refused  = prof_refused;
    end else if (pctrl_hit) begin
      rd_value = {31'd0, prof_committed[prof_idx]};
      refused  = prof_refused;
    end else if (id_hit) begin
      rd_value  = CHN_ID_VALUE;
      read_only = 1'b1;
    end else if (status_hit) begin
      rd_value  = status_word;
      read_only = 1'b1;
    end else if (int_status_hit) begin
      rd_value = {{(32 - CHN_INT_W) {1'b0}}, int_status_q};
    end else if (ctrl_hit || cnt_ctrl_hit) begin
      rd_value = 32'd0;
    end else if (cnt_hit) begin
      rd_value  = cnt_rdata;
      read_only = 1'b1;
    end else begin
      hit = 1'b0;
    end
  end

  wire access_err = !hit || (reg_write && (read_only || refused));
  wire do_write = reg_req && reg_write && !access_err;
  wire do_read = reg_req && !reg_write && !access_err;

  // Respond one cycle after the request
  reg ack_q;
  reg err_q;
  reg [31:0] rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= 32'd0;
    end else begin
      ack_q <= reg_req;
      if (reg_req) begin
        err_q   <= access_err;
        rdata_q <= (access_err || reg_write) ? 32'd0 : rd_value;
      end
    end
  end

  assign reg_ack   = ack_q;
  assign reg_err   = err_q;
  assign reg_rdata = rdata_q;

  // ---------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------

  // Global and port words
  chn_regfile_cfg #(
      .NUM_PORTS(NP),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .CAP_RESET(CAP_RESET)
  ) u_cfg (
      .clk(clk),
      .rst_n(rst_n),
      .reg_addr(reg_addr),
      .reg_wdata(reg_wdata),
      .wr_en(do_write),
      .word_hit(word_hit),
      .map_hit(map_hit),
      .switch_hit(switch_hit),
      .port_hit(port_hit),
      .cap_hit(cap_hit),
      .rd_data(word_rdata),
      .int_enable(int_enable),
      .sw_target(ctl_sw_target),
      .cfg_map(cfg_map),
      .cfg_port(cfg_port),
      .cfg_sched(cfg_sched),
      .cfg_ref(cfg_ref),
      .cfg_pwr(cfg_pwr),
      .cfg_phy(cfg_phy),
      .cfg_gov(cfg_gov),
      .cfg_init(cfg_init)
  );

  // Profiles
  chn_regfile_prof u_prof (
      .clk(clk),
      .rst_n(rst_n),
      .tp_wr_en(do_write && tp_hit),
      .mr_wr_en(do_write && mr_hit),
      .ctrl_wr_en(do_write && pctrl_hit),
      .wr_prof(prof_idx),
      .wr_idx(prof_word),
      .wr_data(reg_wdata),
      .rd_prof(prof_idx),
      .rd_idx(prof_word),
      .rd_tp_data(prof_rd_tp),
      .rd_mr_data(prof_rd_mr),
      .prof_sel(prof_sel),
      .prof_tp_idx(prof_tp_idx),
      .prof_tp_data(prof_tp_data),
      .prof_mr_idx(prof_mr_idx),
      .prof_mr_data(prof_mr_data),
      .prof_committed(prof_committed)
  );

  // Counters
  chn_regfile_cnt #(
      .NUM_CH(NC),
      .NUM_PORTS(NP)
  ) u_cnt (
      .clk(clk),
      .rst_n(rst_n),
      .clear(do_write && cnt_ctrl_hit && reg_wdata[0]),
      .rd_en(do_read),
      .rd_addr(reg_addr),
      .rd_data(cnt_rdata),
      .rd_hit(cnt_hit),
      .stat_rd_beat(stat_rd_beat),
      .stat_wr_beat(stat_wr_beat),
      .stat_lat_valid(stat_lat_valid),
      .stat_lat_value(stat_lat_value),
      .stat_pstate(stat_pstate),
      .st_sw_done(st_sw_done),
      .st_blackout(st_blackout)
  );

  // ---------------------------------------------------------------------
  // Control strobes, status and interrupts
  // ---------------------------------------------------------------------

  reg init_started_q;
  reg init_start_q;
  reg sw_req_q;

  // Pulse the sequencer controls
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_started_q <= 1'b0;
      init_start_q <= 1'b0;
      sw_req_q <= 1'b0;
    end else begin
      init_start_q <= do_write && ctrl_hit && reg_wdata[0] && !init_started_q;
      sw_req_q <= do_write && switch_hit && reg_wdata[8] && st_init_done;
      if (do_write && ctrl_hit && reg_wdata[0]) begin
        init_started_q <= 1'b1;
      end
    end
  end

  assign ctl_init_start = init_start_q;
  assign ctl_sw_req = sw_req_q;

  // Status word
  assign status_word = {
    21'd0,
    st_sw_pending,
    st_sw_pending_target,
    |st_hs_timeout,
    |st_drift_alarm,
    |st_mr4_alarm,
    st_quiescent,
    st_cur_rate,
    st_sw_busy,
    st_init_done
  };

  // Interrupt sources, set on their rising edge
  wire [CHN_INT_W-1:0] int_source;
  reg  [CHN_INT_W-1:0] int_source_q;
  assign int_source[CHN_INT_INIT_DONE] = st_init_done;
  assign int_source[CHN_INT_SWITCH_DONE] = st_sw_done;
  assign int_source[CHN_INT_MR4] = |st_mr4_alarm;
  assign int_source[CHN_INT_DRIFT] = |st_drift_alarm;
  assign int_source[CHN_INT_HS_TIMEOUT] = |st_hs_timeout;
  wire [CHN_INT_W-1:0] int_clear = (do_write && int_status_hit) ? reg_wdata[CHN_INT_W-1:0] :
      {CHN_INT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_source_q <= {CHN_INT_W{1'b0}};
      int_status_q <= {CHN_INT_W{1'b0}};
    end else begin
      int_source_q <= int_source;
      int_status_q <= (int_status_q & ~int_clear) | (int_source & ~int_source_q);
    end
  end

  assign irq = |(int_status_q & int_enable);

endmodule
