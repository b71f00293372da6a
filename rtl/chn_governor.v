// Data-rate governor

module chn_governor #(
    parameter integer NUM_CH = 2
) (
    clk,
    rst_n,
    cfg_gov,
    init_done,
    sw_busy,
    sw_request,
    cur_rate,
    ch_bus_slots,
    ch_queue_occ,
    gov_req,
    gov_target
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire [CHN_CG_W-1:0] cfg_gov;
  input wire init_done;
  input wire sw_busy;
  input wire sw_request;
  input wire [CHN_RATE_W-1:0] cur_rate;
  input wire [NUM_CH*CHN_PHASES-1:0] ch_bus_slots;
  input wire [NUM_CH*8-1:0] ch_queue_occ;
  output wire gov_req;
  output wire [CHN_RATE_W-1:0] gov_target;

  localparam integer WIN_W = 16;
  localparam integer SLOT_SUM_W = 3;
  localparam integer BUSY_W = WIN_W + SLOT_SUM_W;
  localparam integer OCC_W = WIN_W + 8;
  localparam integer NORM_W = BUSY_W + 2 + 7;
  localparam integer LIMIT_W = WIN_W + 8 + 1;
  localparam integer QUIET_W = 4;

  // Settings
  wire gov_enable = cfg_gov[CHN_CG_ENABLE];
  wire [CHN_RATE_W-1:0] rate_floor = cfg_gov[CHN_CG_FLOOR+:CHN_RATE_W];
  wire [CHN_RATE_W-1:0] rate_ceiling = cfg_gov[CHN_CG_CEILING+:CHN_RATE_W];
  wire [QUIET_W-1:0] quiet_windows = cfg_gov[CHN_CG_QUIET+:QUIET_W];
  wire [WIN_W-1:0] window_len = cfg_gov[CHN_CG_WINDOW+:WIN_W];
  wire [7:0] thresh_low = cfg_gov[CHN_CG_LOW+:8];
  wire [7:0] thresh_high = cfg_gov[CHN_CG_HIGH+:8];
  wire [6:0] thresh_queue = cfg_gov[CHN_CG_QUEUE_HI+:7];

  // Busy slots and deepest queue this cycle
  reg [SLOT_SUM_W-1:0] slots_now;
  reg [7:0] occ_now;
  integer i;

  always @* begin
    slots_now = {SLOT_SUM_W{1'b0}};
    occ_now   = 8'd0;
    for (i = 0; i < NUM_CH * CHN_PHASES; i = i + 1) begin
      slots_now = slots_now + {{(SLOT_SUM_W - 1) {1'b0}}, ch_bus_slots[i]};
    end
    for (i = 0; i < NUM_CH; i = i + 1) begin
      if (ch_queue_occ[i*8+:8] > occ_now) begin
        occ_now = ch_queue_occ[i*8+:8];
      end
    end
  end

  // Register the samples to keep the adders off the channel paths
  reg [SLOT_SUM_W-1:0] slots_q;
  reg [7:0] occ_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_q <= {SLOT_SUM_W{1'b0}};
      occ_q   <= 8'd0;
    end else begin
      slots_q <= slots_now;
      occ_q   <= occ_now;
    end
  end

  // Thresholds scaled to the window, one product per cycle
  reg  [LIMIT_W-1:0] low_limit_q;
  reg  [LIMIT_W-1:0] high_limit_q;
  reg  [  OCC_W-1:0] queue_limit_q;
  wire [WIN_W+8-1:0] low_product = thresh_low * window_len;
  wire [WIN_W+8-1:0] high_product = thresh_high * window_len;
  wire [  OCC_W-1:0] queue_product = thresh_queue * window_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_limit_q   <= {LIMIT_W{1'b0}};
      high_limit_q  <= {LIMIT_W{1'b0}};
      queue_limit_q <= {OCC_W{1'b0}};
    end else begin
      low_limit_q   <= (NUM_CH > 1) ? {low_product, 1'b0} : {1'b0, low_product};
      high_limit_q  <= (NUM_CH > 1) ? {high_product, 1'b0} : {1'b0, high_product};
      queue_limit_q <= queue_product;
    end
  end

  // Window accumulation
  wire switch_claimed = sw_busy | sw_request;
  wire running = gov_enable & init_done & ~switch_claimed & (window_len != {WIN_W{1'b0}});
  reg [WIN_W-1:0] win_count_q;
  reg [BUSY_W-1:0] busy_acc_q;
  reg [OCC_W-1:0] occ_acc_q;
  reg [BUSY_W-1:0] busy_done_q;
  reg [OCC_W-1:0] occ_done_q;
  reg done_q;
  reg gov_req_q;
  wire win_last = (win_count_q == window_len - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_count_q <= {WIN_W{1'b0}};
      busy_acc_q <= {BUSY_W{1'b0}};
      occ_acc_q <= {OCC_W{1'b0}};
      busy_done_q <= {BUSY_W{1'b0}};
      occ_done_q <= {OCC_W{1'b0}};
      done_q <= 1'b0;
    end else if (!running || gov_req_q) begin
      win_count_q <= {WIN_W{1'b0}};
      busy_acc_q <= {BUSY_W{1'b0}};
      occ_acc_q <= {OCC_W{1'b0}};
      done_q <= 1'b0;
    end else if (win_last) begin
      win_count_q <= {WIN_W{1'b0}};
      busy_acc_q <= {BUSY_W{1'b0}};
      occ_acc_q <= {OCC_W{1'b0}};
      busy_done_q <= busy_acc_q + {{(BUSY_W - SLOT_SUM_W) {1'b0}}, slots_q};
      occ_done_q <= occ_acc_q + {{(OCC_W - 8) {1'b0}}, occ_q};
      done_q <= 1'b1;
    end else begin
      win_count_q <= win_count_q + 1'b1;
      busy_acc_q <= busy_acc_q + {{(BUSY_W - SLOT_SUM_W) {1'b0}}, slots_q};
      occ_acc_q <= occ_acc_q + {{(OCC_W - 8) {1'b0}}, occ_q};
      done_q <= 1'b0;
    end
  end

  // Scale busy slots to 6400 slots per 256: busy << rate, then times 128
  reg [NORM_W-1:0] busy_norm;

  always @* begin
    case (cur_rate)
      CHN_RATE_6400: busy_norm = {2'b00, busy_done_q, 7'd0};
      CHN_RATE_3200: busy_norm = {1'b0, busy_done_q, 8'd0};
      default: busy_norm = {busy_done_q, 9'd0};
    endcase
  end

  wire window_low = busy_norm < {{(NORM_W - LIMIT_W) {1'b0}}, low_limit_q};
  wire window_high = (busy_norm > {{(NORM_W - LIMIT_W) {1'b0}}, high_limit_q}) |
      (occ_done_q > queue_limit_q);
  wire can_step_up = (cur_rate > rate_ceiling) & (cur_rate <= CHN_RATE_1600);
  wire can_step_down = (cur_rate < rate_floor) & (cur_rate < CHN_RATE_1600);

  // Decide at the end of each window
  reg [QUIET_W-1:0] quiet_q;
  reg [CHN_RATE_W-1:0] target_q;
  wire quiet_reached = ({1'b0, quiet_q} + 1'b1) >= {1'b0, quiet_windows};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q   <= {QUIET_W{1'b0}};
      gov_req_q <= 1'b0;
      target_q  <= CHN_RATE_6400;
    end else begin
      gov_req_q <= 1'b0;
      if (!running) begin
        quiet_q <= {QUIET_W{1'b0}};
      end else if (done_q && !gov_req_q) begin
        if (window_high) begin
          quiet_q <= {QUIET_W{1'b0}};
          if (can_step_up) begin
            gov_req_q <= 1'b1;
            target_q  <= cur_rate - 1'b1;
          end
        end else if (window_low) begin
          if (quiet_reached && can_step_down) begin
            quiet_q   <= {QUIET_W{1'b0}};
            gov_req_q <= 1'b1;
            target_q  <= cur_rate + 1'b1;
          end else if (quiet_q != {QUIET_W{1'b1}}) begin
            quiet_q <= quiet_q + 1'b1;
          end
        end else begin
          quiet_q <= {QUIET_W{1'b0}};
        end
      end
    end
  end

  // Drop a decision that meets a switch request in its own cycle, so software wins the tie and
  // nothing is left for the sequencer to hold
  assign gov_req = gov_req_q & ~switch_claimed;
  assign gov_target = target_q;

endmodule
