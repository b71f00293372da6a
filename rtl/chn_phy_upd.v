// PHY update, retraining and oscillator control

module chn_phy_upd (
    clk,
    rst_n,
    cfg_phy,
    init_done,
    maint_hold,
    ref_near,
    mr4_flight,
    tm_bus_idle,
    dfi_idle,
    pwr_awake,
    mrr_valid,
    mrr_tag,
    mrr_data,
    osc_req_valid,
    osc_req_cd,
    osc_req_ready,
    upd_hold,
    upd_want,
    upd_wake,
    drift_alarm,
    hs_timeout,
    dfi_phyupd_req,
    dfi_phyupd_ack,
    dfi_ctrlupd_req,
    dfi_ctrlupd_ack,
    dfi_retrain_req,
    dfi_retrain_ack
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer TW = CHN_CY_INTERVAL_W;
  localparam integer CW = 16;

  // Update window states
  localparam [2:0] U_IDLE = 3'd0;
  localparam [2:0] U_PHY_DRAIN = 3'd1;
  localparam [2:0] U_PHY_ACK = 3'd2;
  localparam [2:0] U_CTL_DRAIN = 3'd3;
  localparam [2:0] U_CTL_REQ = 3'd4;
  localparam [2:0] U_CTL_DROP = 3'd5;

  // Oscillator states
  localparam [2:0] O_IDLE = 3'd0;
  localparam [2:0] O_START = 3'd1;
  localparam [2:0] O_RUN = 3'd2;
  localparam [2:0] O_READ_LSB = 3'd3;
  localparam [2:0] O_READ_MSB = 3'd4;
  localparam [2:0] O_WAIT = 3'd5;
  localparam [2:0] O_CHECK = 3'd6;

  // Retraining states
  localparam [1:0] R_IDLE = 2'd0;
  localparam [1:0] R_REQ = 2'd1;
  localparam [1:0] R_DROP = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire [CHN_CY_W-1:0] cfg_phy;
  input wire init_done;
  input wire maint_hold;
  input wire ref_near;
  input wire mr4_flight;
  input wire tm_bus_idle;
  input wire dfi_idle;
  input wire pwr_awake;
  input wire mrr_valid;
  input wire [CHN_TAG_W-1:0] mrr_tag;
  input wire [CHN_OP_W-1:0] mrr_data;
  output wire osc_req_valid;
  output reg [CHN_CD_W-1:0] osc_req_cd;
  input wire osc_req_ready;
  output reg upd_hold;
  output wire upd_want;
  output reg upd_wake;
  output reg drift_alarm;
  output wire hs_timeout;
  input wire dfi_phyupd_req;
  output reg dfi_phyupd_ack;
  output reg dfi_ctrlupd_req;
  input wire dfi_ctrlupd_ack;
  output reg dfi_retrain_req;
  input wire dfi_retrain_ack;

  wire [TW-1:0] ctrlupd_interval = cfg_phy[CHN_CY_CTRLUPD+:TW];
  wire [TW-1:0] osc_interval = cfg_phy[CHN_CY_OSC_INTERVAL+:TW];
  wire [CW-1:0] osc_thresh = cfg_phy[CHN_CY_OSC_THRESH+:CW];
  wire [CW-1:0] osc_runtime = cfg_phy[CHN_CY_OSC_RUNTIME+:CW];
  wire [CW-1:0] hs_limit = cfg_phy[CHN_CY_HS_TIMEOUT+:CW];

  reg [2:0] ustate;
  reg [2:0] ustate_next;
  reg [TW-1:0] ctl_timer;
  reg ctl_pending;
  reg [1:0] drain_count;
  reg [CW-1:0] upd_wait;
  reg upd_timeout;
  reg [2:0] ostate;
  reg osc_pend;
  reg [TW-1:0] osc_timer;
  reg [CW-1:0] run_timer;
  reg [CHN_OP_W-1:0] count_lsb;
  reg got_lsb;
  reg [2*CHN_OP_W-1:0] count;
  reg [2*CHN_OP_W-1:0] baseline;
  reg baseline_v;
  reg rebase;
  reg [1:0] rstate;
  reg [CW-1:0] retrain_wait;
  reg retrain_timeout;
  reg drift_seen;
  wire quiet;
  wire osc_mrr;
  wire [2*CHN_OP_W-1:0] drift;

  // Grant no window while an MR4 read is in flight, so that its code never changes the refresh
  // rate inside one. The hold stops a new MRR, so the drain only waits for the code.
  assign quiet = tm_bus_idle & dfi_idle & pwr_awake & ~mr4_flight & (drain_count == 2'd3);
  assign osc_mrr = mrr_valid & (mrr_tag == CHN_MRR_DST_OSC);
  assign hs_timeout = upd_timeout | retrain_timeout;

  // Keep oscillator commands back while a switch runs and until the queue has issued at the new
  // rate, so that no run or read lengthens the blackout or delays the first queued command
  assign osc_req_valid = osc_pend & ~maint_hold;

  // Request a controller update periodically
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_timer   <= {TW{1'b0}};
      ctl_pending <= 1'b0;
    end else begin
      if (!init_done || (ctrlupd_interval == {TW{1'b0}})) begin
        ctl_timer   <= {TW{1'b0}};
        ctl_pending <= 1'b0;
      end else begin
        // Count the interval from the start of the previous window, because paying a near
        // refresh first can hold a window back for longer than the wait for an idle bus
        if (ctl_pending) begin
          ctl_timer <= {TW{1'b0}};
        end else if (ctl_timer >= ctrlupd_interval - 1'b1) begin
          ctl_timer   <= {TW{1'b0}};
          ctl_pending <= 1'b1;
        end else begin
          ctl_timer <= ctl_timer + 1'b1;
        end
        // Take the update back to pending when a near refresh ends its drain, so that it begins
        // again once the refresh is paid
        if (ustate == U_CTL_DRAIN) begin
          ctl_pending <= (ustate_next == U_IDLE);
        end
      end
    end
  end

  // Defer a due controller update while maintenance is held
  wire ctl_start = ctl_pending & ~maint_hold;

  // Open no window while a refresh is urgent or a tick from it, and ask the refresh manager to
  // pay one first. A window opened earlier then ends before the refresh can turn urgent.
  wire upd_pending = (ustate == U_IDLE) & (dfi_phyupd_req | ctl_start);
  assign upd_want = upd_pending & ref_near;

  // Update window: once the device is up, hold the scheduler, drain, then run the handshake.
  // A refresh that turns near during the drain, by a tick or by a faster MR4 code, sends the
  // window back to wait, so that the scheduler is released to pay it.
  always @(*) begin
    ustate_next = ustate;
    case (ustate)
      U_IDLE: begin
        if (ref_near || !pwr_awake) begin
          ustate_next = U_IDLE;
        end else if (dfi_phyupd_req) begin
          ustate_next = U_PHY_DRAIN;
        end else if (ctl_start) begin
          ustate_next = U_CTL_DRAIN;
        end
      end
      U_PHY_DRAIN: begin
        if (!dfi_phyupd_req || ref_near) begin
          ustate_next = U_IDLE;
        end else if (quiet) begin
          ustate_next = U_PHY_ACK;
        end
      end
      U_PHY_ACK: begin
        if (!dfi_phyupd_req) begin
          ustate_next = U_IDLE;
        end
      end
      U_CTL_DRAIN: begin
        if (ref_near) begin
          ustate_next = U_IDLE;
        end else if (quiet) begin
          ustate_next = U_CTL_REQ;
        end
      end
      U_CTL_REQ: begin
        if (dfi_ctrlupd_ack) begin
          ustate_next = U_CTL_DROP;
        end
      end
      U_CTL_DROP: begin
        if (!dfi_ctrlupd_ack) begin
          ustate_next = U_IDLE;
        end
      end
      default: ustate_next = U_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ustate <= U_IDLE;
      upd_hold <= 1'b0;
      upd_wake <= 1'b0;
      dfi_phyupd_ack <= 1'b0;
      dfi_ctrlupd_req <= 1'b0;
      drain_count <= 2'd0;
      upd_wait <= {CW{1'b0}};
      upd_timeout <= 1'b0;
    end else begin
      ustate <= ustate_next;
      upd_hold <= (ustate_next != U_IDLE);
      // Wake a parked device for a pending window, which opens once the device is up again
      upd_wake <= (ustate_next != U_IDLE) | dfi_phyupd_req | ctl_pending;
      dfi_phyupd_ack <= (ustate_next == U_PHY_ACK);
      dfi_ctrlupd_req <= (ustate_next == U_CTL_REQ);
      if ((ustate_next == U_PHY_DRAIN) || (ustate_next == U_CTL_DRAIN)) begin
        drain_count <= (drain_count == 2'd3) ? drain_count : drain_count + 1'b1;
      end else begin
        drain_count <= 2'd0;
      end

      // Count the wait for each PHY answer
      if ((ustate_next == ustate) &&
          ((ustate == U_PHY_ACK) || (ustate == U_CTL_REQ) || (ustate == U_CTL_DROP))) begin
        if (upd_wait != {CW{1'b1}}) begin
          upd_wait <= upd_wait + 1'b1;
        end
        upd_timeout <= upd_timeout | ((hs_limit != {CW{1'b0}}) && (upd_wait >= hs_limit));
      end else begin
        upd_wait <= {CW{1'b0}};
        upd_timeout <= 1'b0;
      end
    end
  end

  // Time the interval from each OSCSTART, so that the run and the reads do not lengthen it
  wire osc_on = init_done & (osc_interval != {TW{1'b0}});
  wire osc_start_fire = (ostate == O_START) & osc_req_ready;
  wire osc_due = osc_on & (osc_timer >= osc_interval - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      osc_timer <= {TW{1'b0}};
    end else if (!osc_on || osc_start_fire) begin
      osc_timer <= {{(TW - 1) {1'b0}}, osc_on};
    end else if (!osc_due) begin
      osc_timer <= osc_timer + 1'b1;
    end
  end

  // Request the first MRR PHY_OSC_RUNTIME + 1 cycles after OSCSTART, because OSCSTART may take
  // phase 1 and the MRR phase 0, and the run must last PHY_OSC_RUNTIME whole cycles
  wire [CW:0] run_elapsed = {1'b0, run_timer} + {{CW{1'b0}}, 1'b1};
  wire run_end = run_elapsed >= {1'b0, osc_runtime};

  // Read the oscillator count at intervals
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ostate <= O_IDLE;
      run_timer <= {CW{1'b0}};
      osc_pend <= 1'b0;
      osc_req_cd <= {CHN_CD_W{1'b0}};
      count_lsb <= {CHN_OP_W{1'b0}};
      count <= {2 * CHN_OP_W{1'b0}};
      got_lsb <= 1'b0;
    end else begin
      case (ostate)
        O_IDLE: begin
          if (osc_due && !maint_hold) begin
            ostate   <= O_START;
            osc_pend <= 1'b1;
          end
          osc_req_cd <= {CHN_CD_W{1'b0}};
          osc_req_cd[CHN_CD_V] <= 1'b1;
          osc_req_cd[CHN_CD_CMD+:CHN_CMD_W] <= CHN_CMD_OSCSTART;
          osc_req_cd[CHN_CD_TAG+:CHN_TAG_W] <= CHN_MRR_DST_OSC;
        end
        O_START: begin
          if (osc_req_ready) begin
            osc_pend <= 1'b0;
            run_timer <= {CW{1'b0}};
            ostate <= O_RUN;
          end
        end
        O_RUN: begin
          if (run_end) begin
            ostate <= O_READ_LSB;
            osc_pend <= 1'b1;
            osc_req_cd[CHN_CD_CMD+:CHN_CMD_W] <= CHN_CMD_MRR;
            osc_req_cd[CHN_CD_MA+:CHN_MA_W] <= CHN_MR_OSC_LSB;
          end else begin
            run_timer <= run_timer + 1'b1;
          end
        end
        O_READ_LSB: begin
          if (osc_req_ready) begin
            ostate <= O_READ_MSB;
            osc_req_cd[CHN_CD_MA+:CHN_MA_W] <= CHN_MR_OSC_MSB;
          end
        end
        O_READ_MSB: begin
          if (osc_req_ready) begin
            ostate   <= O_WAIT;
            osc_pend <= 1'b0;
          end
        end
        O_WAIT: begin
          if (osc_mrr && got_lsb) begin
            ostate <= O_CHECK;
          end
        end
        default: begin
          ostate <= O_IDLE;
        end
      endcase

      // Results return in issue order, LSB first
      if (ostate == O_START) begin
        got_lsb <= 1'b0;
      end else if (osc_mrr && !got_lsb) begin
        count_lsb <= mrr_data;
        got_lsb   <= 1'b1;
      end else if (osc_mrr) begin
        count   <= {mrr_data, count_lsb};
        got_lsb <= 1'b0;
      end
    end
  end

  // Compare the count with the baseline
  assign drift = (count > baseline) ? (count - baseline) : (baseline - count);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      baseline <= {2 * CHN_OP_W{1'b0}};
      baseline_v <= 1'b0;
      rebase <= 1'b0;
      drift_alarm <= 1'b0;
      drift_seen <= 1'b0;
    end else begin
      drift_seen <= 1'b0;
      if (ostate == O_CHECK) begin
        if (!baseline_v || rebase) begin
          baseline <= count;
          baseline_v <= 1'b1;
          rebase <= 1'b0;
          drift_alarm <= 1'b0;
        end else if (drift > osc_thresh) begin
          drift_alarm <= 1'b1;
          drift_seen  <= 1'b1;
        end
      end
      if ((rstate == R_DROP) && !dfi_retrain_ack) begin
        rebase <= 1'b1;
      end
    end
  end

  // Request retraining on drift
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rstate <= R_IDLE;
      dfi_retrain_req <= 1'b0;
      retrain_wait <= {CW{1'b0}};
      retrain_timeout <= 1'b0;
    end else begin
      case (rstate)
        R_IDLE: begin
          if (drift_seen) begin
            rstate <= R_REQ;
            dfi_retrain_req <= 1'b1;
          end
        end
        R_REQ: begin
          if (dfi_retrain_ack) begin
            rstate <= R_DROP;
            dfi_retrain_req <= 1'b0;
          end
        end
        R_DROP: begin
          if (!dfi_retrain_ack) begin
            rstate <= R_IDLE;
          end
        end
        default: rstate <= R_IDLE;
      endcase
      if (rstate != R_IDLE) begin
        if (retrain_wait != {CW{1'b1}}) begin
          retrain_wait <= retrain_wait + 1'b1;
        end
        retrain_timeout <= retrain_timeout |
            ((hs_limit != {CW{1'b0}}) && (retrain_wait >= hs_limit));
      end else begin
        retrain_wait <= {CW{1'b0}};
        retrain_timeout <= 1'b0;
      end
    end
  end

endmodule
