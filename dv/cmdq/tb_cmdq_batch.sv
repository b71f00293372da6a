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

  // Every bank open on one row and every column command ready, so that the scheduler alone
  // decides the order
  reg sched_clk_en = 1'b0;
  reg shadow_clk_en = 1'b0;
  reg [NUM_PORTS-1:0] rd_req_valid = '0;
  reg [NUM_PORTS*CHN_LR_W-1:0] rd_req_lr = '0;
  reg [NUM_PORTS*CHN_ROB_SLOT_W-1:0] rd_req_slot = '0;
  reg [NUM_PORTS-1:0] wr_req_valid = '0;
  reg [NUM_PORTS*CHN_LR_W-1:0] wr_req_lr = '0;
  reg [NUM_PORTS*CHN_LINE_W-1:0] wr_req_data = '0;
  reg [NUM_PORTS*CHN_LINE_BE_W-1:0] wr_req_be = '1;
  reg [NUM_PORTS-1:0] port_rd_hi = '0;
  reg [NUM_PORTS-1:0] port_wr_hi = '0;
  reg [NUM_PORTS-1:0] port_rd_limited = '0;
  reg [NUM_PORTS-1:0] port_wr_limited = '0;
  reg [NUM_PORTS*CHN_CP_W-1:0] cfg_port = '0;
  reg [CHN_CS_W-1:0] cfg_sched = '0;
  reg sw_armed = 1'b0;
  reg sw_swap = 1'b0;
  reg seq_req_valid = 1'b0;
  reg [CHN_CD_W-1:0] seq_req_cd = '0;
  reg ref_req_valid = 1'b0;
  reg [CHN_CD_W-1:0] ref_req_cd = '0;
  reg osc_req_valid = 1'b0;
  reg [CHN_CD_W-1:0] osc_req_cd = '0;
  reg [NB-1:0] ref_block_act = '0;
  reg pwr_hold = 1'b0;
  reg upd_hold = 1'b0;
  reg [2*NB-1:0] tm_act_ok = '0;
  reg [2*NB-1:0] tm_rd_ok = '1;
  reg [2*NB-1:0] tm_wr_ok = '1;
  reg [2*NB-1:0] tm_pre_ok = '0;
  reg [2*NB-1:0] tm_refpb_ok = '0;
  reg [2*NB-1:0] tm_rfm_ok = '0;
  reg [2*CHN_NUM_CMDS-1:0] tm_cmd_ok = '0;
  reg [NB-1:0] tm_bank_open = '1;
  reg [NB*CHN_ROW_W-1:0] tm_bank_row = {NB{CHN_ROW_W'(ROW)}};
  reg [1:0] tm_phase_mask = 2'b11;
  reg tm_wck_synced = 1'b1;
  reg rrb_avail = 1'b1;
  reg wd_rd_en = 1'b0;
  reg [WD_ROW_W-1:0] wd_rd_row = '0;
  reg wd_release = 1'b0;
  reg [WD_ROW_W-1:0] wd_release_row = '0;

  wire [NUM_PORTS-1:0] rd_req_ready;
  wire [NUM_PORTS-1:0] wr_req_ready;
  wire [NUM_PORTS-1:0] rd_issue;
  wire [NUM_PORTS-1:0] wr_issue;
  wire seq_req_ready;
  wire ref_req_ready;
  wire osc_req_ready;
  wire [CHN_LINE_W-1:0] wd_rd_data;
  wire [CHN_LINE_BE_W-1:0] wd_rd_be;
  wire [2*CHN_CD_W-1:0] sch_cd;
  wire [2*CHN_CD_W-1:0] iss_cd = sch_cd;
  wire active_empty;
  wire q_empty;
  wire [7:0] q_count;
  wire [11:0] q_oldest_age;
  wire q_latcrit_pending;
  wire q_busy;

  chn_cmdq #(
      .NUM_PORTS(NUM_PORTS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .NUM_BANKS(NB)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .sched_clk_en(sched_clk_en),
      .shadow_clk_en(shadow_clk_en),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req_lr(rd_req_lr),
      .rd_req_slot(rd_req_slot),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req_lr(wr_req_lr),
      .wr_req_data(wr_req_data),
      .wr_req_be(wr_req_be),
      .port_rd_hi(port_rd_hi),
      .port_wr_hi(port_wr_hi),
      .port_rd_limited(port_rd_limited),
      .port_wr_limited(port_wr_limited),
      .rd_issue(rd_issue),
      .wr_issue(wr_issue),
      .cfg_port(cfg_port),
      .cfg_sched(cfg_sched),
      .sw_armed(sw_armed),
      .sw_swap(sw_swap),
      .seq_req_valid(seq_req_valid),
      .seq_req_cd(seq_req_cd),
      .seq_req_ready(seq_req_ready),
      .ref_req_valid(ref_req_valid),
      .ref_req_cd(ref_req_cd),
      .ref_req_ready(ref_req_ready),
      .osc_req_valid(osc_req_valid),
      .osc_req_cd(osc_req_cd),
      .osc_req_ready(osc_req_ready),
      .ref_block_act(ref_block_act),
      .ref_block_col({NB{1'b0}}),
      .pwr_hold(pwr_hold),
      .upd_hold(upd_hold),
      .tm_act_ok(tm_act_ok),
      .tm_rd_ok(tm_rd_ok),
      .tm_wr_ok(tm_wr_ok),
      .tm_pre_ok(tm_pre_ok),
      .tm_refpb_ok(tm_refpb_ok),
      .tm_rfm_ok(tm_rfm_ok),
      .tm_cmd_ok(tm_cmd_ok),
      .tm_bank_open(tm_bank_open),
      .tm_bank_row(tm_bank_row),
      .tm_phase_mask(tm_phase_mask),
      .tm_wck_synced(tm_wck_synced),
      .rrb_avail(rrb_avail),
      .wd_rd_en(wd_rd_en),
      .wd_rd_row(wd_rd_row),
      .wd_rd_data(wd_rd_data),
      .wd_rd_be(wd_rd_be),
      .wd_release(wd_release),
      .wd_release_row(wd_release_row),
      .iss_cd(iss_cd),
      .sch_cd(sch_cd),
      .active_empty(active_empty),
      .q_empty(q_empty),
      .q_count(q_count),
      .q_oldest_age(q_oldest_age),
      .q_latcrit_pending(q_latcrit_pending),
      .q_busy(q_busy)
  );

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
    lr_of = '0;
    lr_of[CHN_LR_COL+:CHN_COL_W] = CHN_COL_W'(col);
    lr_of[CHN_LR_ROW+:CHN_ROW_W] = CHN_ROW_W'(ROW);
    lr_of[CHN_LR_BANK+:CHN_BANK_W] = CHN_BANK_W'(bank);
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
    cfg_sched[CHN_CS_WR_HI+:CHN_CS_WM_W] = CHN_CS_WM_W'(WR_HIGH);
    cfg_sched[CHN_CS_WR_LO+:CHN_CS_WM_W] = CHN_CS_WM_W'(WR_LOW);
    cfg_sched[CHN_CS_RD_MIN+:CHN_CS_BATCH_W] = CHN_CS_BATCH_W'(RD_MIN);
    cfg_sched[CHN_CS_RD_MAX+:CHN_CS_BATCH_W] = CHN_CS_BATCH_W'(RD_MAX);
    cfg_sched[CHN_CS_WR_MIN+:CHN_CS_BATCH_W] = CHN_CS_BATCH_W'(WR_MIN);
    cfg_sched[CHN_CS_WR_MAX+:CHN_CS_BATCH_W] = CHN_CS_BATCH_W'(WR_MAX);
    cfg_sched[CHN_CS_STARVE+:CHN_CS_STARVE_W] = CHN_CS_STARVE_W'(2000);
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg_port[p*CHN_CP_W+CHN_CP_GUARANTEED] = 1'b1;
      cfg_port[p*CHN_CP_W+CHN_CP_AGE_BOUND+:CHN_CP_AGE_W] = CHN_CP_AGE_W'(300);
      cfg_port[p*CHN_CP_W+CHN_CP_RD_CAP+:CHN_CP_CAP_W] = CHN_CP_CAP_W'(RQ_DEPTH);
      cfg_port[p*CHN_CP_W+CHN_CP_WR_CAP+:CHN_CP_CAP_W] = CHN_CP_CAP_W'(WQ_DEPTH);
    end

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
