// Rate governor testbench

module tb_governor;

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam int NUM_CH = 2;
  localparam int WINDOW = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // Settings
  logic gov_enable = 1'b0;
  logic [1:0] rate_floor = CHN_RATE_1600;
  logic [1:0] rate_ceiling = CHN_RATE_6400;
  logic [3:0] quiet_windows = 4'd4;
  logic [15:0] window_len = 16'(WINDOW);
  logic [7:0] thresh_low = 8'd16;
  logic [7:0] thresh_high = 8'd160;
  logic [6:0] thresh_queue = 7'd32;
  logic [CHN_CG_W-1:0] cfg_gov;

  always_comb begin
    cfg_gov = '0;
    cfg_gov[CHN_CG_ENABLE] = gov_enable;
    cfg_gov[CHN_CG_FLOOR+:2] = rate_floor;
    cfg_gov[CHN_CG_CEILING+:2] = rate_ceiling;
    cfg_gov[CHN_CG_QUIET+:4] = quiet_windows;
    cfg_gov[CHN_CG_WINDOW+:16] = window_len;
    cfg_gov[CHN_CG_LOW+:8] = thresh_low;
    cfg_gov[CHN_CG_HIGH+:8] = thresh_high;
    cfg_gov[CHN_CG_QUEUE_HI+:7] = thresh_queue;
  end

  // Load seen by the governor: constant slots per cycle and queue depth
  logic init_done = 1'b0;
  wire sw_busy;
  logic [1:0] cur_rate = CHN_RATE_6400;
  int slots_per_cycle = 0;
  int queue_depth = 0;
  logic [NUM_CH*CHN_PHASES-1:0] ch_bus_slots;
  logic [NUM_CH*8-1:0] ch_queue_occ;
  wire gov_req;
  wire [1:0] gov_target;

  // Spread the busy slots so the count per cycle is exact
  always_comb begin
    ch_bus_slots = '0;
    for (int i = 0; i < NUM_CH * CHN_PHASES; i++) ch_bus_slots[i] = (i < slots_per_cycle);
    ch_queue_occ = '0;
    ch_queue_occ[7:0] = 8'(queue_depth / 2);
    ch_queue_occ[15:8] = 8'(queue_depth);
  end

  chn_governor #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_gov(cfg_gov),
      .init_done(init_done),
      .sw_busy(sw_busy),
      .cur_rate(cur_rate),
      .ch_bus_slots(ch_bus_slots),
      .ch_queue_occ(ch_queue_occ),
      .gov_req(gov_req),
      .gov_target(gov_target)
  );

  int errors = 0;
  int requests = 0;
  logic [1:0] last_target;
  logic hold_busy = 1'b0;
  logic switch_busy = 1'b0;

  assign sw_busy = hold_busy | switch_busy;

  // Sequencer stand-in: take every request after a short switch
  always @(posedge clk) begin
    if (rst_n && gov_req) begin
      requests++;
      last_target = gov_target;
      if (sw_busy || !init_done) begin
        errors++;
        $error("tb_governor: FAIL request while busy or before init done");
      end
      switch_busy <= 1'b1;
      repeat (40) @(posedge clk);
      cur_rate <= last_target;
      switch_busy <= 1'b0;
    end
  end

  task automatic expect_requests(input string what, input int windows, input int count,
                                 input logic [1:0] final_rate);
    requests = 0;
    repeat (windows * WINDOW + 8) @(posedge clk);
    while (switch_busy) @(posedge clk);
    if (requests != count || cur_rate != final_rate) begin
      errors++;
      $error("tb_governor: FAIL %s: %0d requests ending at rate %0d, expected %0d ending at %0d",
             what, requests, cur_rate, count, final_rate);
    end else begin
      $display("tb_governor: %s: %0d requests, rate %0d", what, count, final_rate);
    end
  endtask

  initial begin
    repeat (3) @(posedge clk);
    rst_n = 1;

    $display("tb_governor: no request before init done or while disabled");
    expect_requests("disabled, idle", 6, 0, CHN_RATE_6400);
    gov_enable = 1;
    expect_requests("before init done, idle", 6, 0, CHN_RATE_6400);

    $display("tb_governor: step down after the quiet windows, never past the floor");
    init_done = 1;
    expect_requests("6400 idle, first three windows", 3, 0, CHN_RATE_6400);
    expect_requests("6400 idle, fourth window", 2, 1, CHN_RATE_3200);
    rate_floor = CHN_RATE_3200;
    expect_requests("3200 idle at floor 3200", 8, 0, CHN_RATE_3200);
    rate_floor = CHN_RATE_1600;
    expect_requests("3200 idle at floor 1600", 3, 1, CHN_RATE_1600);
    expect_requests("1600 idle at the slowest rate", 8, 0, CHN_RATE_1600);

    $display("tb_governor: utilization against HIGH, scaled to the rate");
    slots_per_cycle = 1;
    thresh_high = 8'd128;
    expect_requests("1 slot per cycle from 1600, HIGH 128", 4, 1, CHN_RATE_3200);
    thresh_high = 8'd127;
    expect_requests("1 slot per cycle at 3200, HIGH 127", 4, 1, CHN_RATE_6400);
    slots_per_cycle = 2;
    thresh_high = 8'd128;
    expect_requests("2 slots per cycle at 6400, HIGH 128", 4, 0, CHN_RATE_6400);

    $display("tb_governor: LOW boundary and a busy window restarting the quiet count");
    slots_per_cycle = 1;
    thresh_low = 8'd64;
    expect_requests("1 slot per cycle at 6400, LOW 64", 8, 0, CHN_RATE_6400);
    thresh_low = 8'd65;
    quiet_windows = 4'd2;
    expect_requests("1 slot per cycle at 6400, LOW 65, two quiet windows", 4, 1, CHN_RATE_3200);
    thresh_low = 8'd16;
    quiet_windows = 4'd5;
    slots_per_cycle = 0;
    repeat (3 * WINDOW) @(posedge clk);
    slots_per_cycle = 1;
    repeat (3 * WINDOW) @(posedge clk);
    slots_per_cycle = 0;
    expect_requests("quiet count restarted by busy windows", 2, 0, CHN_RATE_3200);

    $display("tb_governor: queue occupancy against QUEUE_HIGH, ceiling");
    quiet_windows = 4'd15;
    queue_depth   = 32;
    thresh_queue  = 7'd32;
    expect_requests("32 queued at 3200, QUEUE_HIGH 32", 4, 0, CHN_RATE_3200);
    rate_ceiling = CHN_RATE_3200;
    thresh_queue = 7'd31;
    expect_requests("32 queued at 3200, QUEUE_HIGH 31, ceiling 3200", 4, 0, CHN_RATE_3200);
    rate_ceiling = CHN_RATE_6400;
    expect_requests("32 queued at 3200, QUEUE_HIGH 31", 4, 1, CHN_RATE_6400);

    $display("tb_governor: no request while a switch runs");
    queue_depth = 0;
    quiet_windows = 4'd1;
    hold_busy = 1;
    expect_requests("sequencer busy", 6, 0, CHN_RATE_6400);
    hold_busy = 0;
    expect_requests("after the sequencer finishes", 3, 2, CHN_RATE_1600);

    if (errors == 0) $display("PASS tb_governor");
    else begin
      $display("FAIL tb_governor: %0d errors", errors);
      $error("tb_governor failed");
    end
    $finish;
  end

  initial begin
    #2ms;
    $display("FAIL tb_governor: watchdog expired");
    $error("tb_governor watchdog expired");
    $finish;
  end

endmodule
