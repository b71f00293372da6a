// Regulator unit testbench

module tb_regulator #(
    parameter int NUM_CH   = 2,
    parameter int RQ_DEPTH = 64,
    parameter int WQ_DEPTH = 32
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam longint ONE = 65536;
  localparam longint RD_DEBT = 8 + RQ_DEPTH * NUM_CH;
  localparam longint WR_DEBT = 8 + WQ_DEPTH * NUM_CH;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // Settings and takes
  logic guaranteed = 1'b0;
  logic hard_limit = 1'b0;
  logic [15:0] rd_rate = 16'h8000;
  logic [7:0] rd_burst = 8'd64;
  logic [15:0] wr_rate = 16'h8000;
  logic [7:0] wr_burst = 8'd64;
  logic [1:0] rd_take = 2'd0;
  logic [1:0] wr_take = 2'd0;
  wire rd_hi;
  wire wr_hi;
  wire rd_limited;
  wire wr_limited;
  logic [CHN_CP_W-1:0] cfg_port;

  always_comb begin
    cfg_port = '0;
    cfg_port[CHN_CP_GUARANTEED] = guaranteed;
    cfg_port[CHN_CP_LAT_CRIT] = 1'b0;
    cfg_port[CHN_CP_HARD_LIMIT] = hard_limit;
    cfg_port[CHN_CP_RD_RATE+:CHN_CP_RATE_W] = rd_rate;
    cfg_port[CHN_CP_RD_BURST+:CHN_CP_BURST_W] = rd_burst;
    cfg_port[CHN_CP_WR_RATE+:CHN_CP_RATE_W] = wr_rate;
    cfg_port[CHN_CP_WR_BURST+:CHN_CP_BURST_W] = wr_burst;
    cfg_port[CHN_CP_AGE_BOUND+:CHN_CP_AGE_W] = 12'd512;
    cfg_port[CHN_CP_RD_CAP+:CHN_CP_CAP_W] = 7'd16;
    cfg_port[CHN_CP_WR_CAP+:CHN_CP_CAP_W] = 7'd16;
  end

  chn_regulator #(
      .NUM_CH  (NUM_CH),
      .RQ_DEPTH(RQ_DEPTH),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_port(cfg_port),
      .rd_take(rd_take),
      .wr_take(wr_take),
      .rd_hi(rd_hi),
      .wr_hi(wr_hi),
      .rd_limited(rd_limited),
      .wr_limited(wr_limited)
  );

  // ---------------------------------------------------------------------
  // Reference bucket, in units of 1/65536 line
  // ---------------------------------------------------------------------

  longint model_rd = 0;
  longint model_wr = 0;

  function automatic longint bucket_step(longint count, longint rate, longint burst, longint take,
                                         longint debt);
    longint next;
    next = count + rate;
    if (next > burst * ONE) next = burst * ONE;
    next = next - take * ONE;
    if (next < -debt * ONE) next = -debt * ONE;
    return next;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_rd <= 0;
      model_wr <= 0;
    end else begin
      model_rd <= bucket_step(model_rd, rd_rate, rd_burst, rd_take, RD_DEBT);
      model_wr <= bucket_step(model_wr, wr_rate, wr_burst, wr_take, WR_DEBT);
    end
  end

  int errors = 0;
  int checks = 0;
  int rd_debt_cycles = 0;
  int rd_full_cycles = 0;
  int rd_floor_cycles = 0;
  int wr_floor_cycles = 0;

  // Compare state and tiers in the middle of every cycle
  always @(negedge clk) begin
    if (rst_n) begin
      longint dut_rd;
      longint dut_wr;
      dut_rd = longint'(u_dut.rd_count_q);
      dut_wr = longint'(u_dut.wr_count_q);
      checks++;
      if (dut_rd != model_rd || dut_wr != model_wr) begin
        errors++;
        $error("tb_regulator: FAIL count rd %0d wr %0d, model rd %0d wr %0d at %0t", dut_rd,
               dut_wr, model_rd, model_wr, $time);
      end
      if (rd_hi != (guaranteed && model_rd >= ONE) || wr_hi != (guaranteed && model_wr >= ONE) ||
          rd_limited != (hard_limit && model_rd < ONE) ||
          wr_limited != (hard_limit && model_wr < ONE)) begin
        errors++;
        $error("tb_regulator: FAIL tier outputs hi %b%b limited %b%b at %0t", rd_hi, wr_hi,
               rd_limited, wr_limited, $time);
      end
      if (model_rd < 0) rd_debt_cycles++;
      if (model_rd == longint'(rd_burst) * ONE) rd_full_cycles++;
      if (model_rd == -RD_DEBT * ONE) rd_floor_cycles++;
      if (model_wr == -WR_DEBT * ONE) wr_floor_cycles++;
    end
  end

  // The count never exceeds the burst size in force
  logic [7:0] rd_burst_prev;
  logic [7:0] wr_burst_prev;

  always @(posedge clk) begin
    rd_burst_prev <= rd_burst;
    wr_burst_prev <= wr_burst;
  end

  always @(negedge clk) begin
    if (rst_n && $time > 10) begin
      if (longint'(u_dut.rd_count_q) > longint'(rd_burst_prev) * ONE ||
          longint'(u_dut.wr_count_q) > longint'(wr_burst_prev) * ONE) begin
        errors++;
        $error("tb_regulator: FAIL count above burst at %0t", $time);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Stimulus, driven on the falling edge
  // ---------------------------------------------------------------------

  task automatic run(int cycles, int take_percent, bit change_cfg);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      #0.1;
      rd_take = ($urandom_range(0, 99) < take_percent) ? 2'($urandom_range(1, 2)) : 2'd0;
      wr_take = ($urandom_range(0, 99) < take_percent) ? 2'($urandom_range(1, 2)) : 2'd0;
      if (change_cfg && $urandom_range(0, 63) == 0) begin
        case ($urandom_range(
            0, 5
        ))
          0: rd_rate = 16'($urandom);
          1: wr_rate = 16'($urandom);
          2: rd_burst = 8'($urandom);
          3: wr_burst = 8'($urandom_range(0, 16));
          4: guaranteed = ~guaranteed;
          default: hard_limit = ~hard_limit;
        endcase
      end
    end
    @(negedge clk);
    #0.1;
    rd_take = 0;
    wr_take = 0;
  endtask

  logic [15:0] test_rates[] = '{16'h0000, 16'h0001, 16'h4000, 16'h8000, 16'hC000, 16'hFFFF};

  initial begin
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1;

    $display("tb_regulator: fill from empty to the burst size and hold");
    guaranteed = 1;
    run(200, 0, 0);
    if (model_rd != 64 * ONE) begin
      errors++;
      $error("tb_regulator: FAIL bucket not full after 200 cycles");
    end

    $display("tb_regulator: random takes of zero to two lines at several rates");
    foreach (test_rates[i]) begin
      rd_rate = test_rates[i];
      wr_rate = ~rd_rate;
      run(600, 40, 0);
    end

    $display("tb_regulator: smaller burst clamps at once");
    rd_rate  = 16'hFFFF;
    rd_burst = 8'd200;
    run(300, 0, 0);
    @(negedge clk);
    rd_burst = 8'd3;
    run(4, 0, 0);
    rd_burst = 8'd0;
    run(4, 0, 0);
    rd_rate  = 16'h0001;
    wr_rate  = 16'h0001;
    wr_burst = 8'd0;
    run(8, 0, 0);
    rd_burst = 8'd64;
    wr_burst = 8'd64;

    $display("tb_regulator: debt saturates at its bound");
    rd_rate = 0;
    wr_rate = 0;
    hard_limit = 1;
    run(400, 100, 0);
    if (rd_floor_cycles == 0 || wr_floor_cycles == 0) begin
      errors++;
      $error("tb_regulator: FAIL debt bound never reached");
    end

    $display("tb_regulator: settings rewritten under traffic");
    rd_rate = 16'h6000;
    wr_rate = 16'h3000;
    run(20000, 35, 1);
    run(5000, 60, 1);
    run(5000, 10, 1);

    $display("tb_regulator: %0d cycles compared, %0d in debt, %0d full, %0d failures", checks,
             rd_debt_cycles, rd_full_cycles, errors);
    if (rd_debt_cycles == 0 || rd_full_cycles == 0) begin
      errors++;
      $error("tb_regulator: FAIL stimulus never reached debt or a full bucket");
    end
    if (errors == 0) $display("PASS tb_regulator");
    else begin
      $display("FAIL tb_regulator: %0d errors", errors);
      $error("tb_regulator failed");
    end
    $finish;
  end

  initial begin
    #5ms;
    $display("FAIL tb_regulator: watchdog expired");
    $error("tb_regulator watchdog expired");
    $finish;
  end

endmodule
