// PHY interface

module chn_phy_if #(
    // The bank count is part of the channel's common parameter set
    /* verilator lint_off UNUSEDPARAM */
    parameter integer NUM_BANKS = 16,
    parameter integer WD_ROWS   = 64,
    parameter integer RRB_LINES = 32
) (
    clk,
    rst_n,
    cfg_phy,
    cur_rate,
    init_done,
    sw_own_power,
    sw_swap,
    active_empty,
    iss_cd,
    tm_rd_lat,
    tm_wr_lat,
    tm_bus_idle,
    tm_wck_on,
    wd_rd_en,
    wd_rd_row,
    wd_rd_data,
    wd_rd_be,
    wd_release,
    wd_release_row,
    rrb_avail,
    rrb_avail2,
    iss_busy,
    osc_req_valid,
    osc_req_cd,
    osc_req_ready,
    ref_near,
    mr4_flight,
    pwr_awake,
    upd_hold,
    upd_want,
    upd_wake,
    mrr_valid,
    mrr_tag,
    mrr_data,
    phy_idle,
    drift_alarm,
    hs_timeout,
    ret_valid,
    ret_ready,
    ret_port,
    ret_slot,
    ret_data,
    dfi_cmd,
    dfi_bg,
    dfi_ba,
    dfi_row,
    dfi_col,
    dfi_bl16,
    dfi_half,
    dfi_ap,
    dfi_ma,
    dfi_op,
    dfi_wrdata,
    dfi_wrdata_be,
    dfi_wrdata_en,
    dfi_rddata_en,
    dfi_rddata,
    dfi_rddata_valid,
    dfi_phyupd_req,
    dfi_phyupd_ack,
    dfi_ctrlupd_req,
    dfi_ctrlupd_ack,
    dfi_retrain_req,
    dfi_retrain_ack,
    dfi_wck_en
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WD_ROW_W = $clog2(WD_ROWS);

  input wire clk;
  input wire rst_n;
  input wire [CHN_CY_W-1:0] cfg_phy;
  input wire [CHN_RATE_W-1:0] cur_rate;
  input wire init_done;
  input wire sw_own_power;
  input wire sw_swap;
  input wire active_empty;
  input wire [2*CHN_CD_W-1:0] iss_cd;
  input wire [CHN_TP_W-1:0] tm_rd_lat;
  input wire [CHN_TP_W-1:0] tm_wr_lat;
  input wire tm_bus_idle;
  input wire tm_wck_on;
  output wire wd_rd_en;
  output wire [WD_ROW_W-1:0] wd_rd_row;
  input wire [CHN_LINE_W-1:0] wd_rd_data;
  input wire [CHN_LINE_BE_W-1:0] wd_rd_be;
  output wire wd_release;
  output wire [WD_ROW_W-1:0] wd_release_row;
  output wire rrb_avail;
  output wire rrb_avail2;
  input wire iss_busy;
  output wire osc_req_valid;
  output wire [CHN_CD_W-1:0] osc_req_cd;
  input wire osc_req_ready;
  input wire ref_near;
  input wire mr4_flight;
  input wire pwr_awake;
  output wire upd_hold;
  output wire upd_want;
  output wire upd_wake;
  output wire mrr_valid;
  output wire [CHN_TAG_W-1:0] mrr_tag;
  output wire [CHN_OP_W-1:0] mrr_data;
  output wire phy_idle;
  output wire drift_alarm;
  output wire hs_timeout;
  output wire ret_valid;
  input wire ret_ready;
  output wire [CHN_PORT_W-1:0] ret_port;
  output wire [CHN_ROB_SLOT_W-1:0] ret_slot;
  output wire [CHN_LINE_W-1:0] ret_data;
  output wire [CHN_PHASES*CHN_CMD_W-1:0] dfi_cmd;
  output wire [CHN_PHASES*CHN_BG_W-1:0] dfi_bg;
  output wire [CHN_PHASES*CHN_BA_W-1:0] dfi_ba;
  output wire [CHN_PHASES*CHN_ROW_W-1:0] dfi_row;
  output wire [CHN_PHASES*CHN_COL_W-1:0] dfi_col;
  output wire [CHN_PHASES-1:0] dfi_bl16;
  output wire [CHN_PHASES-1:0] dfi_half;
  output wire [CHN_PHASES-1:0] dfi_ap;
  output wire [CHN_PHASES*CHN_MA_W-1:0] dfi_ma;
  output wire [CHN_PHASES*CHN_OP_W-1:0] dfi_op;
  output wire [CHN_PHASES*CHN_PH_DATA_W-1:0] dfi_wrdata;
  output wire [CHN_PHASES*CHN_PH_BE_W-1:0] dfi_wrdata_be;
  output wire [CHN_PHASES-1:0] dfi_wrdata_en;
  output wire [CHN_PHASES-1:0] dfi_rddata_en;
  input wire [CHN_PHASES*CHN_PH_DATA_W-1:0] dfi_rddata;
  input wire [CHN_PHASES-1:0] dfi_rddata_valid;
  input wire dfi_phyupd_req;
  output wire dfi_phyupd_ack;
  output wire dfi_ctrlupd_req;
  input wire dfi_ctrlupd_ack;
  output wire dfi_retrain_req;
  input wire dfi_retrain_ack;
  output wire dfi_wck_en;

  localparam integer LINE_W = (RRB_LINES > 1) ? $clog2(RRB_LINES) : 1;
  localparam integer POS_W = 8;
  localparam integer HOLD_AGE_W = 6;
  localparam [HOLD_AGE_W-1:0] HOLD_AGE_LAST = {HOLD_AGE_W{1'b1}};

  // Position of this cycle in CK of the current rate
  wire rate_6400 = (cur_rate == CHN_RATE_6400);
  wire rate_1600 = (cur_rate == CHN_RATE_1600);
  reg odd_q;
  reg [POS_W-1:0] pos;
  wire cmd_cycle = ~rate_1600 | ~odd_q;
  wire [1:0] step = rate_6400 ? 2'd2 : (cmd_cycle ? 2'd1 : 2'd0);
  wire [1:0] rate_mask = {rate_6400, cmd_cycle};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      odd_q <= 1'b0;
      pos   <= {POS_W{1'b0}};
    end else begin
      odd_q <= rate_1600 & ~odd_q;
      pos   <= pos + {{(POS_W - 2) {1'b0}}, step};
    end
  end

  // Decode the issued commands
  wire [1:0] rd_hit;
  wire [1:0] wr_hit;
  wire [1:0] queue_hit;
  wire [1:0] mrr_hit;
  wire [1:0] cmd_bl16;
  wire [1:0] cmd_half;
  wire [2*WD_ROW_W-1:0] wr_row;
  wire [2*CHN_TAG_W-1:0] cmd_tag;
  reg [CHN_PHASES*CHN_CMD_W-1:0] cmd_q;
  reg [CHN_PHASES*CHN_BG_W-1:0] bg_q;
  reg [CHN_PHASES*CHN_BA_W-1:0] ba_q;
  reg [CHN_PHASES*CHN_ROW_W-1:0] row_q;
  reg [CHN_PHASES*CHN_COL_W-1:0] col_q;
  reg [CHN_PHASES-1:0] bl16_q;
  reg [CHN_PHASES-1:0] half_q;
  reg [CHN_PHASES-1:0] ap_q;
  reg [CHN_PHASES*CHN_MA_W-1:0] ma_q;
  reg [CHN_PHASES*CHN_OP_W-1:0] op_q;
  genvar q;

  generate
    for (q = 0; q < CHN_PHASES; q = q + 1) begin : g_cmd
      wire [ CHN_CD_W-1:0] cd = iss_cd[q*CHN_CD_W+:CHN_CD_W];
      wire [CHN_CMD_W-1:0] code = cd[CHN_CD_V] ? cd[CHN_CD_CMD+:CHN_CMD_W] : CHN_CMD_NOP;
      assign rd_hit[q] = (code == CHN_CMD_RD);
      assign wr_hit[q] = (code == CHN_CMD_WR);
      assign queue_hit[q] = (code == CHN_CMD_ACT) | (code == CHN_CMD_RD) | (code == CHN_CMD_WR) |
          (code == CHN_CMD_PRE);
      assign mrr_hit[q] = (code == CHN_CMD_MRR);
      assign cmd_bl16[q] = cd[CHN_CD_BL16];
      assign cmd_half[q] = cd[CHN_CD_HALF];
      assign wr_row[q*WD_ROW_W+:WD_ROW_W] = cd[CHN_CD_TAG+:WD_ROW_W];
      assign cmd_tag[q*CHN_TAG_W+:CHN_TAG_W] = cd[CHN_CD_TAG+:CHN_TAG_W];

      // Command pins, one cycle after issue
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cmd_q[q*CHN_CMD_W+:CHN_CMD_W] <= CHN_CMD_NOP;
          bg_q[q*CHN_BG_W+:CHN_BG_W] <= {CHN_BG_W{1'b0}};
          ba_q[q*CHN_BA_W+:CHN_BA_W] <= {CHN_BA_W{1'b0}};
          row_q[q*CHN_ROW_W+:CHN_ROW_W] <= {CHN_ROW_W{1'b0}};
          col_q[q*CHN_COL_W+:CHN_COL_W] <= {CHN_COL_W{1'b0}};
          bl16_q[q] <= 1'b0;
          half_q[q] <= 1'b0;
          ap_q[q] <= 1'b0;
          ma_q[q*CHN_MA_W+:CHN_MA_W] <= {CHN_MA_W{1'b0}};
          op_q[q*CHN_OP_W+:CHN_OP_W] <= {CHN_OP_W{1'b0}};
        end else begin
          cmd_q[q*CHN_CMD_W+:CHN_CMD_W] <= code;
          bg_q[q*CHN_BG_W+:CHN_BG_W] <= cd[CHN_CD_BANK+CHN_BA_W+:CHN_BG_W];
          ba_q[q*CHN_BA_W+:CHN_BA_W] <= cd[CHN_CD_BANK+:CHN_BA_W];
          row_q[q*CHN_ROW_W+:CHN_ROW_W] <= cd[CHN_CD_ROW+:CHN_ROW_W];
          col_q[q*CHN_COL_W+:CHN_COL_W] <= cd[CHN_CD_COL+:CHN_COL_W];
          bl16_q[q] <= cd[CHN_CD_BL16];
          half_q[q] <= cd[CHN_CD_HALF];
          ap_q[q] <= cd[CHN_CD_AP];
          ma_q[q*CHN_MA_W+:CHN_MA_W] <= cd[CHN_CD_MA+:CHN_MA_W];
          op_q[q*CHN_OP_W+:CHN_OP_W] <= cd[CHN_CD_OP+:CHN_OP_W];
        end
      end
    end
  endgenerate

  assign dfi_cmd = cmd_q;
  assign dfi_bg = bg_q;
  assign dfi_ba = ba_q;
  assign dfi_row = row_q;
  assign dfi_col = col_q;
  assign dfi_bl16 = bl16_q;
  assign dfi_half = half_q;
  assign dfi_ap = ap_q;
  assign dfi_ma = ma_q;
  assign dfi_op = op_q;
  assign dfi_wck_en = tm_wck_on;

  // Error flags below are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire wr_late;
  wire rrb_empty;
  wire rrb_overflow;
  wire rd_error;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stream write data
  wire wr_idle;

  chn_phy_wr #(
      .WD_ROWS(WD_ROWS),
      .POS_W  (POS_W)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .pos(pos),
      .rate_mask(rate_mask),
      .wr_hit(wr_hit),
      .wr_row(wr_row),
      .wr_bl16(cmd_bl16),
      .wr_half(cmd_half),
      .wr_lat(tm_wr_lat),
      .wd_rd_en(wd_rd_en),
      .wd_rd_row(wd_rd_row),
      .wd_rd_data(wd_rd_data),
      .wd_rd_be(wd_rd_be),
      .wd_release(wd_release),
      .wd_release_row(wd_release_row),
      .dfi_wrdata(dfi_wrdata),
      .dfi_wrdata_be(dfi_wrdata_be),
      .dfi_wrdata_en(dfi_wrdata_en),
      .wr_idle(wr_idle),
      .wr_late(wr_late)
  );

  // Reserve a return line at read issue
  wire rd_issue = |rd_hit;
  wire rd_phase = rd_hit[1];
  wire [CHN_CD_W-1:0] rd_cd = iss_cd[rd_phase*CHN_CD_W+:CHN_CD_W];
  wire [3:0] rd_mask = ~rd_cd[CHN_CD_BL16] ? 4'b1111 : (rd_cd[CHN_CD_HALF] ? 4'b1100 : 4'b0011);
  wire [LINE_W-1:0] rd_line;
  wire [1:0] beat_v;
  wire [2*LINE_W-1:0] beat_line;
  wire [3:0] beat_part;
  wire [2*CHN_PH_DATA_W-1:0] beat_data;

  chn_rrb #(
      .LINES(RRB_LINES)
  ) u_rrb (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_en(rd_issue),
      .alloc_port(rd_cd[CHN_CD_PORT+:CHN_PORT_W]),
      .alloc_slot(rd_cd[CHN_CD_TAG+:CHN_ROB_SLOT_W]),
      .alloc_mask(rd_mask),
      .alloc_line(rd_line),
      .avail(rrb_avail),
      .avail2(rrb_avail2),
      .beat_v(beat_v),
      .beat_line(beat_line),
      .beat_part(beat_part),
      .beat_data(beat_data),
      .ret_valid(ret_valid),
      .ret_ready(ret_ready),
      .ret_port(ret_port),
      .ret_slot(ret_slot),
      .ret_data(ret_data),
      .empty(rrb_empty),
      .overflow(rrb_overflow)
  );

  // Enable reads and match the returned beats
  wire rd_idle;

  chn_phy_rd #(
      .LINE_W(LINE_W),
      .POS_W (POS_W)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .pos(pos),
      .rate_mask(rate_mask),
      .rd_hit(rd_hit),
      .mrr_hit(mrr_hit),
      .rd_bl16(cmd_bl16),
      .rd_half(cmd_half),
      .rd_line(rd_line),
      .mrr_tag_in(cmd_tag),
      .rd_lat(tm_rd_lat),
      .dfi_rddata_en(dfi_rddata_en),
      .dfi_rddata(dfi_rddata),
      .dfi_rddata_valid(dfi_rddata_valid),
      .beat_v(beat_v),
      .beat_line(beat_line),
      .beat_part(beat_part),
      .beat_data(beat_data),
      .mrr_valid(mrr_valid),
      .mrr_tag(mrr_tag),
      .mrr_data(mrr_data),
      .rd_idle(rd_idle),
      .rd_error(rd_error)
  );

  // No write data left to send and no read or MRR data left to come back
  assign phy_idle = wr_idle & rd_idle;

  // Hold the oscillator and the controller update from the start of a switch until the queue
  // has issued at the new rate, has nothing to issue, or 64 cycles have passed since the swap.
  // The last bound covers requests that cannot issue, such as those of a port at rate 0.
  reg maint_hold_q;
  reg [HOLD_AGE_W-1:0] hold_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_hold_q <= 1'b0;
      hold_age_q   <= {HOLD_AGE_W{1'b0}};
    end else if (sw_own_power) begin
      maint_hold_q <= 1'b1;
      hold_age_q   <= {{(HOLD_AGE_W - 1) {1'b0}}, sw_swap};
    end else begin
      if ((|queue_hit) || active_empty || (hold_age_q == HOLD_AGE_LAST)) begin
        maint_hold_q <= 1'b0;
      end
      if (maint_hold_q && (hold_age_q != HOLD_AGE_LAST)) begin
        hold_age_q <= hold_age_q + 1'b1;
      end
    end
  end

  // Run update windows, oscillator reads and retraining
  chn_phy_upd u_upd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_phy(cfg_phy),
      .init_done(init_done),
      .maint_hold(maint_hold_q),
      .ref_near(ref_near),
      .mr4_flight(mr4_flight),
      .tm_bus_idle(tm_bus_idle),
      .dfi_idle(phy_idle & ~iss_busy),
      .pwr_awake(pwr_awake),
      .mrr_valid(mrr_valid),
      .mrr_tag(mrr_tag),
      .mrr_data(mrr_data),
      .osc_req_valid(osc_req_valid),
      .osc_req_cd(osc_req_cd),
      .osc_req_ready(osc_req_ready),
      .upd_hold(upd_hold),
      .upd_want(upd_want),
      .upd_wake(upd_wake),
      .drift_alarm(drift_alarm),
      .hs_timeout(hs_timeout),
      .dfi_phyupd_req(dfi_phyupd_req),
      .dfi_phyupd_ack(dfi_phyupd_ack),
      .dfi_ctrlupd_req(dfi_ctrlupd_req),
      .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
      .dfi_retrain_req(dfi_retrain_req),
      .dfi_retrain_ack(dfi_retrain_ack)
  );

endmodule
