// Command queue batch-order testbench

`timescale 1ns / 1ps

module tb_cmdq_batch;

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NUM_PORTS = 3;
  localparam integer RQ_DEPTH = 32;
  localparam integer WQ_DEPTH = 16;
  localparam integer NB = 16;
  localparam integer WD_ROWS = 2 * WQ_DEPTH;
  localparam integer WD_ROW_W = $clog2(WD_ROWS);
  localparam integer ROW = 5;
  localparam integer WR_HIGH = 8;
  localparam integer WR_LOW = 2;
  localparam integer RD_MIN = 4;
  localparam integer RD_MAX = 16;
  localparam integer WR_MIN = 4;
  localparam integer WR_MAX = 16;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.25 clk = ~clk;

  `include "cmdq_stim.svh"
  `include "cmdq_dut.svh"

  assign iss_cd = sch_cd;

  // Open every bank on one row and make every column command ready, so that the scheduler
  // alone decides the order
  initial begin
    wr_req_be = '1;
    tm_rd_ok = '1;
    tm_wr_ok = '1;
    tm_bank_open = '1;
    tm_bank_row = {NB{CHN_ROW_W'(ROW)}};
  end

  integer errors = 0;
  integer cyc = 0;
  string  case_name = "reset";

  always @(posedge clk) cyc <= cyc + 1;

  task automatic fail(input string msg);
    errors = errors + 1;
    $display("FAIL [%0d] %s: %s", cyc, case_name, msg);
    $error("tb_cmdq_batch: %s", msg);
  endtask

  // Record the column commands in issue order, and the cycles of column and REFPB commands
  int col_cmd  [$];
  int col_bank [$];
  int col_cyc  [$];
  int refpb_cyc[$];
  always @(posedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < 2; q++) begin
        logic [CHN_CD_W-1:0] cd;
        int cmd;
        cd  = sch_cd[q*CHN_CD_W+:CHN_CD_W];
        cmd = cd[CHN_CD_CMD+:CHN_CMD_W];
        if (cd[CHN_CD_V] && (cmd == CHN_CMD_RD || cmd == CHN_CMD_WR)) begin
          col_cmd.push_back(cmd);
          col_bank.push_back(cd[CHN_CD_BANK+:CHN_BANK_W]);
          col_cyc.push_back(cyc);
        end
        if (cd[CHN_CD_V] && cmd == CHN_CMD_REFPB) refpb_cyc.push_back(cyc);
      end
    end
  end

  // Clock enable from a power manager that follows the queue
  always @(posedge clk) sched_clk_en <= rst_n && !q_empty;

  function automatic [CHN_LR_W-1:0] lr_of(input int bank, input int col);
    lr_of = line_request(bank, ROW, col, 1'b0, 1'b0);
  endfunction

  // Present reads on ports 0 and 2 and one write on port 1, the write with the first reads,
  // each request held until it is taken
  task automatic reads_and_write(input int reads, input int wr_bank, input int slot_base);
    int rd_left [2];
    bit rd_taken[2];
    int rd_next;
    bit wr_left;
    rd_next = 0;
    wr_left = 1;
    rd_left[0] = (reads + 1) / 2;
    rd_left[1] = reads / 2;
    for (int n = 0; n < 200 && (wr_left || rd_left[0] > 0 || rd_left[1] > 0); n++) begin
      for (int k = 0; k < 2; k++) begin
        int p;
        p = 2 * k;
        if (!rd_req_valid[p] && rd_left[k] > 0) begin
          rd_req_lr[p*CHN_LR_W+:CHN_LR_W] = lr_of(rd_next % NB, 8);
          rd_req_slot[p*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W] = CHN_ROB_SLOT_W'(slot_base + rd_next);
          rd_req_valid[p] = 1'b1;
          rd_next++;
        end
      end
      if (wr_left) begin
        wr_req_lr[CHN_LR_W+:CHN_LR_W] = lr_of(wr_bank, 16);
        wr_req_data[CHN_LINE_W+:CHN_LINE_W] = {16{32'hC0DE_0000 + slot_base}};
        wr_req_valid[1] = 1'b1;
      end
      @(posedge clk);
      for (int k = 0; k < 2; k++) begin
        rd_taken[k] = rd_req_valid[2*k] && rd_req_ready[2*k];
        if (rd_taken[k]) rd_left[k]--;
      end
      if (wr_req_valid[1] && wr_req_ready[1]) wr_left = 0;
      @(negedge clk);
      for (int k = 0; k < 2; k++) begin
        if (rd_taken[k]) rd_req_valid[2*k] = 1'b0;
      end
      if (!wr_left) wr_req_valid[1] = 1'b0;
    end
    if (wr_left || rd_left[0] > 0 || rd_left[1] > 0) fail("requests not admitted");
  endtask

  // Present reads on ports 0 and 2, each held until it is taken
  task automatic reads_only(input int reads, input int slot_base);
    int rd_left [2];
    bit rd_taken[2];
    int rd_next;
    rd_next = 0;
    rd_left[0] = (reads + 1) / 2;
    rd_left[1] = reads / 2;
    for (int n = 0; n < 200 && (rd_left[0] > 0 || rd_left[1] > 0); n++) begin
      for (int k = 0; k < 2; k++) begin
        if (!rd_req_valid[2*k] && rd_left[k] > 0) begin
          rd_req_lr[2*k*CHN_LR_W+:CHN_LR_W] = lr_of(rd_next % 8, 40 + rd_next);
          rd_req_slot[2*k*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W] = CHN_ROB_SLOT_W'(slot_base + rd_next);
          rd_req_valid[2*k] = 1'b1;
          rd_next++;
        end
      end
      @(posedge clk);
      for (int k = 0; k < 2; k++) begin
        rd_taken[k] = rd_req_valid[2*k] && rd_req_ready[2*k];
        if (rd_taken[k]) rd_left[k]--;
      end
      @(negedge clk);
      for (int k = 0; k < 2; k++) begin
        if (rd_taken[k]) rd_req_valid[2*k] = 1'b0;
      end
    end
    if (rd_left[0] > 0 || rd_left[1] > 0) fail("reads not admitted");
  endtask

  // Wait for every column command and check that the write came after every read
  task automatic expect_reads_first(input int reads);
    int wr_at;
    for (int n = 0; n < 300 && col_cmd.size() < reads + 1; n++) @(negedge clk);
    wr_at = -1;
    foreach (col_cmd[i]) if (col_cmd[i] == CHN_CMD_WR) wr_at = i;
    if (col_cmd.size() != reads + 1) begin
      fail($sformatf("%0d column commands issued, expected %0d", col_cmd.size(), reads + 1));
    end else if (wr_at != reads) begin
      fail($sformatf("WR issued as column command %0d of %0d, expected last", wr_at + 1, reads + 1
           ));
    end else begin
      $display("[%0d] %s: %0d RD, then the WR", cyc, case_name, reads);
    end
    col_cmd.delete();
    col_bank.delete();
    col_cyc.delete();
  endtask

  // Raise a REFPB to a closed bank once reads flow, and check that it shares its cycle with a
  // read, because a row or maintenance command may go beside a column command to another bank
  task automatic refpb_beside_reads(input int reads, input int ref_bank);
    bit shared;
    tm_bank_open[ref_bank] = 1'b0;
    tm_refpb_ok = '1;
    refpb_cyc.delete();
    fork
      reads_only(reads, 32);
      begin
        while (col_cmd.size() == 0) @(negedge clk);
        ref_req_cd = '0;
        ref_req_cd[CHN_CD_V] = 1'b1;
        ref_req_cd[CHN_CD_CMD+:CHN_CMD_W] = CHN_CMD_REFPB;
        ref_req_cd[CHN_CD_BANK+:CHN_BANK_W] = CHN_BANK_W'(ref_bank);
        ref_req_valid = 1'b1;
        for (int n = 0; n < 100 && ref_req_valid; n++) begin
          @(posedge clk);
          if (ref_req_ready) begin
            @(negedge clk);
            ref_req_valid = 1'b0;
          end
        end
      end
    join
    for (int n = 0; n < 300 && col_cmd.size() < reads; n++) @(negedge clk);
    shared = 0;
    foreach (col_cyc[i]) if (refpb_cyc.size() > 0 && col_cyc[i] == refpb_cyc[0]) shared = 1;
    if (refpb_cyc.size() != 1) begin
      fail($sformatf("%0d REFPB issued, expected 1", refpb_cyc.size()));
    end else if (col_cmd.size() != reads) begin
      fail($sformatf("%0d reads issued, expected %0d", col_cmd.size(), reads));
    end else if (col_cyc[reads-1] > refpb_cyc[0] && !shared) begin
      fail($sformatf("REFPB at cycle %0d issued alone while reads waited", refpb_cyc[0]));
    end else begin
      $display("[%0d] %s: REFPB beside a read at cycle %0d", cyc, case_name, refpb_cyc[0]);
    end
    col_cmd.delete();
    col_bank.delete();
    col_cyc.delete();
    tm_bank_open[ref_bank] = 1'b1;
  endtask

  initial begin
    set_sched(WR_HIGH, WR_LOW, RD_MIN, RD_MAX, WR_MIN, WR_MAX, 2000, 0, 0);
    for (int p = 0; p < NUM_PORTS; p++) set_port(p, RQ_DEPTH, WQ_DEPTH, 0, 300);

    // A write batch starts only at WR_HIGH eligible writes or when no read can issue, so reads
    // that arrive with one write, faster than they issue, all leave before the write
    case_name = "after power-on reset";
    $display("tb_cmdq_batch: six reads and one write %s", case_name);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);
    reads_and_write(6, 15, 0);
    expect_reads_first(6);

    // Reset with a write batch running, then present both in the first cycle after reset
    case_name = "first cycle after a mid-traffic reset";
    $display("tb_cmdq_batch: six reads and one write %s", case_name);
    for (int i = 0; i < 4; i++) begin
      wr_req_lr[CHN_LR_W+:CHN_LR_W] = lr_of(6 + i, 24);
      wr_req_valid[1] = 1'b1;
      @(posedge clk);
      @(negedge clk);
    end
    wr_req_valid[1] = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    col_cmd.delete();
    col_bank.delete();
    rst_n = 1'b1;
    reads_and_write(6, 15, 16);
    expect_reads_first(6);

    // Reset again and let a REFPB meet a stream of reads
    case_name = "REFPB during reads";
    $display("tb_cmdq_batch: twelve reads with a REFPB to a closed bank");
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    col_cmd.delete();
    col_bank.delete();
    col_cyc.delete();
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    refpb_beside_reads(12, 12);

    if (errors == 0) begin
      $display("PASS tb_cmdq_batch");
    end else begin
      $display("FAIL tb_cmdq_batch: %0d errors", errors);
      $fatal(1, "tb_cmdq_batch failed");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(2.5 * 3000);
    $display("FAIL tb_cmdq_batch: watchdog expired");
    $fatal(1, "tb_cmdq_batch watchdog");
  end

endmodule
