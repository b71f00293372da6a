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
  logic sw_request = 1'b0;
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
      .sw_request(sw_request),
      .cur_rate(cur_rate),
      .ch_bus_slots(ch_bus_slots),
      .ch_queue_occ(ch_queue_occ),
      .gov_req(gov_req),
      .gov_target(gov_target)
  );

  int errors = 0;
  int requests = 0;
  logic [1:0] last_target;
  longint last_cycle;
  logic hold_busy = 1'b0;
  logic switch_busy = 1'b0;
  longint cycle = 0;

  assign sw_busy = hold_busy | switch_busy;

  always @(posedge clk) cycle <= cycle + 1;

  // Check every cycle: no request before init done or while a switch is requested or runs
  always @(posedge clk) begin
    if (rst_n && gov_req && (sw_busy || sw_request || !init_done)) begin
      errors++;
      $error(
          "tb_governor: FAIL request at cycle %0d while a switch is requested or runs, or before init done",
          cycle);
    end
  end

  // Sequencer stand-in: take every request after a short switch
  always @(posedge clk) begin
    if (rst_n && gov_req) begin
      requests++;
      last_target = gov_target;
      last_cycle  = cycle;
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

  // Software switch as the governor sees it: three cycles of request on its way to the
  // sequencer (register write, strobe, held request), then 40 busy cycles. Without the request
  // cycles only the busy cycles are seen. Returns the first cycle with neither.
  task automatic software_switch(input logic [1:0] target, input bit with_request,
                                 output longint end_cycle);
    if (with_request) begin
      sw_request <= 1'b1;
      repeat (3) @(posedge clk);
      sw_request <= 1'b0;
    end
    hold_busy <= 1'b1;
    repeat (40) @(posedge clk);
    cur_rate  <= target;
    hold_busy <= 1'b0;
    end_cycle = cycle + 1;
  endtask

  // Wait for the next governor request; returns its cycle and target, or -1
  task automatic next_request(input int limit, output longint at, output logic [1:0] target);
    int n = requests;
    longint start = cycle;
    while (requests == n && cycle - start < limit) @(posedge clk);
    at = (requests == n) ? -1 : last_cycle;
    target = last_target;
    while (switch_busy) @(posedge clk);
  endtask

  // A software switch whose first cycle is at an offset from the governor's step down
  task automatic race_trial(input int offset, input bit with_request, input longint delay);
    longint back_end;
    longint soft_end;
    longint expect_at;
    longint at;
    logic [1:0] target;
    int n;
    int errors_before = errors;
    software_switch(CHN_RATE_6400, 1, back_end);
    expect_at = back_end + delay;
    n = requests;
    while (cycle < expect_at + offset - 1) @(posedge clk);
    software_switch(CHN_RATE_3200, with_request, soft_end);
    if (offset > 0) begin
      // Governor first: its step down stands, and the software switch follows
      if (requests != n + 1 || last_cycle != expect_at || last_target != CHN_RATE_3200) begin
        errors++;
        $error(
            "tb_governor: FAIL offset %0d: %0d requests, last at cycle %0d to %0d, expected one at %0d to 3200",
            offset, requests - n, last_cycle, last_target, expect_at);
      end
      while (switch_busy) @(posedge clk);
      if (last_cycle + 41 > soft_end) soft_end = last_cycle + 41;
      n = requests;
    end else if (requests != n) begin
      errors++;
      $error("tb_governor: FAIL offset %0d: governor request at cycle %0d with software first",
             offset, last_cycle);
    end
    // Fresh windows from the end of the last switch
    next_request(4 * WINDOW, at, target);
    if (at != soft_end + delay || target != CHN_RATE_1600) begin
      errors++;
      $error("tb_governor: FAIL offset %0d: next request at cycle %0d to %0d, expected %0d to 1600",
             offset, at, target, soft_end + delay);
    end else if (errors == errors_before) begin
      $display("tb_governor: %s at offset %0d from the step down: %s, then 1600 at cycle %0d",
               with_request ? "software request" : "sequencer busy", offset,
               offset > 0 ? "governor first" : "governor decision dropped", at);
    end
  endtask

  initial begin
    longint delay_first;
    longint delay_second;
    longint switch_end;
    longint at;
    logic [1:0] target;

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

    $display("tb_governor: switch requests around the governor's own step down");
    software_switch(CHN_RATE_6400, 1, switch_end);
    next_request(4 * WINDOW, at, target);
    delay_first = at - switch_end;
    software_switch(CHN_RATE_6400, 0, switch_end);
    next_request(4 * WINDOW, at, target);
    delay_second = at - switch_end;
    if (delay_first != delay_second || delay_first < WINDOW) begin
      errors++;
      $error(
          "tb_governor: FAIL step down %0d and %0d cycles after a switch, expected one delay of at least a window",
          delay_first, delay_second);
    end
    $display("tb_governor: step down %0d cycles after a switch ends", delay_first);
    for (int offset = -3; offset <= 1; offset++) begin
      race_trial(offset, 1, delay_first);
      race_trial(offset, 0, delay_first);
    end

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
