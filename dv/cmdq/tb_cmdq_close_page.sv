// Command queue close-page testbench

`timescale 1ns / 1ps

module tb_cmdq_close_page;

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NUM_PORTS = 3;
  localparam integer RQ_DEPTH = 32;
  localparam integer WQ_DEPTH = 16;
  localparam integer NB = 16;
  localparam integer WD_ROWS = 2 * WQ_DEPTH;
  localparam integer WD_ROW_W = $clog2(WD_ROWS);
  localparam integer ROW = 5;

  // Bank timing of the stand-in engine, in cycles
  localparam integer T_RCD = 3;
  localparam integer T_RP = 4;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.25 clk = ~clk;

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
  reg upd_hold = 1'b1;
  reg [1:0] tm_phase_mask = 2'b01;
  reg [2*CHN_NUM_CMDS-1:0] tm_cmd_ok = '0;

  // Bank state of the stand-in engine
  reg [NB-1:0] bank_open = '0;
  reg [CHN_ROW_W-1:0] bank_row[NB];
  int bank_ready_at[NB];
  reg [NB-1:0] act_ok;
  reg [NB-1:0] col_ok;
  reg [NB-1:0] pre_ok;
  reg [NB*CHN_ROW_W-1:0] tm_bank_row;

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

  integer errors = 0;
  integer cyc = 0;
  string  case_name = "reset";

  always @(posedge clk) cyc <= cyc + 1;

  // Derive each bank's readiness from its state and the cycle it was last changed
  always @(*) begin
    for (int b = 0; b < NB; b++) begin
      act_ok[b] = !bank_open[b] && (cyc >= bank_ready_at[b]);
      col_ok[b] = bank_open[b] && (cyc >= bank_ready_at[b]);
      pre_ok[b] = bank_open[b] && (cyc >= bank_ready_at[b]);
      tm_bank_row[b*CHN_ROW_W+:CHN_ROW_W] = bank_row[b];
    end
  end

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
      .sw_armed(1'b0),
      .sw_swap(1'b0),
      .seq_req_valid(1'b0),
      .seq_req_cd({CHN_CD_W{1'b0}}),
      .seq_req_ready(seq_req_ready),
      .ref_req_valid(1'b0),
      .ref_req_cd({CHN_CD_W{1'b0}}),
      .ref_req_ready(ref_req_ready),
      .ref_wait(1'b0),
      .osc_req_valid(1'b0),
      .osc_req_cd({CHN_CD_W{1'b0}}),
      .osc_req_ready(osc_req_ready),
      .ref_block_act({NB{1'b0}}),
      .ref_block_col({NB{1'b0}}),
      .pwr_hold(1'b0),
      .upd_hold(upd_hold),
      .tm_act_ok({2{act_ok}}),
      .tm_rd_ok({2{col_ok}}),
      .tm_wr_ok({2{col_ok}}),
      .tm_pre_ok({2{pre_ok}}),
      .tm_refpb_ok({2 * NB{1'b0}}),
      .tm_rfm_ok({2 * NB{1'b0}}),
      .tm_cmd_ok(tm_cmd_ok),
      .tm_bank_open(bank_open),
      .tm_bank_row(tm_bank_row),
      .tm_phase_mask(tm_phase_mask),
      .tm_wck_synced(1'b1),
      .rrb_avail(1'b1),
      .rrb_avail2(1'b1),
      .wd_rd_en(1'b0),
      .wd_rd_row({WD_ROW_W{1'b0}}),
      .wd_rd_data(wd_rd_data),
      .wd_rd_be(wd_rd_be),
      .wd_release(1'b0),
      .wd_release_row({WD_ROW_W{1'b0}}),
      .iss_cd(iss_cd),
      .sch_cd(sch_cd),
      .active_empty(active_empty),
      .active_banks(),
      .q_empty(q_empty),
      .q_count(q_count),
      .q_oldest_age(q_oldest_age),
      .q_latcrit_pending(q_latcrit_pending),
      .q_busy(q_busy),
      .iss_busy()
  );

  task automatic fail(input string msg);
    errors = errors + 1;
    $display("FAIL [%0d] %s: %s", cyc, case_name, msg);
    $error("tb_cmdq_close_page: %s", msg);
  endtask

  // Follow the commands in the engine's bank state, and record them per bank
  int act_count[NB];
  int rd_count [NB];
  int ap_count [NB];
  int pre_count[NB];
  bit last_ap  [NB];

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_open <= '0;
      for (int b = 0; b < NB; b++) begin
        bank_ready_at[b] <= 0;
        bank_row[b] <= '0;
      end
    end else begin
      for (int q = 0; q < 2; q++) begin
        logic [CHN_CD_W-1:0] cd;
        int cmd;
        int b;
        cd  = sch_cd[q*CHN_CD_W+:CHN_CD_W];
        cmd = cd[CHN_CD_CMD+:CHN_CMD_W];
        b   = cd[CHN_CD_BANK+:CHN_BANK_W];
        if (cd[CHN_CD_V]) begin
          case (cmd)
            CHN_CMD_ACT: begin
              if (!act_ok[b]) fail($sformatf("ACT to bank %0d before it is ready", b));
              bank_open[b] <= 1'b1;
              bank_row[b] <= cd[CHN_CD_ROW+:CHN_ROW_W];
              bank_ready_at[b] <= cyc + T_RCD;
              act_count[b]++;
            end
            CHN_CMD_RD: begin
              if (!col_ok[b]) fail($sformatf("RD to bank %0d before it is ready", b));
              if (cd[CHN_CD_ROW+:CHN_ROW_W] != bank_row[b]) begin
                fail($sformatf("RD to bank %0d row %0d, open row %0d", b,
                               cd[CHN_CD_ROW+:CHN_ROW_W], bank_row[b]));
              end
              rd_count[b]++;
              last_ap[b] = cd[CHN_CD_AP];
              if (cd[CHN_CD_AP]) begin
                ap_count[b]++;
                bank_open[b] <= 1'b0;
                bank_ready_at[b] <= cyc + T_RP;
              end
            end
            CHN_CMD_PRE: begin
              if (!pre_ok[b]) fail($sformatf("PRE to bank %0d before it is ready", b));
              pre_count[b]++;
              bank_open[b] <= 1'b0;
              bank_ready_at[b] <= cyc + T_RP;
            end
            default: fail($sformatf("unexpected command %0d on bank %0d", cmd, b));
          endcase
        end
      end
    end
  end

  function automatic [CHN_LR_W-1:0] lr_of(input int bank, input int col);
    lr_of = '0;
    lr_of[CHN_LR_COL+:CHN_COL_W] = CHN_COL_W'(col);
    lr_of[CHN_LR_ROW+:CHN_ROW_W] = CHN_ROW_W'(ROW);
    lr_of[CHN_LR_BANK+:CHN_BANK_W] = CHN_BANK_W'(bank);
  endfunction

  // Admit one read on port 0 and wait until it is taken
  task automatic read_one(input int bank, input int col, input int slot);
    rd_req_lr[0+:CHN_LR_W] = lr_of(bank, col);
    rd_req_slot[0+:CHN_ROB_SLOT_W] = CHN_ROB_SLOT_W'(slot);
    rd_req_valid[0] = 1'b1;
    for (int n = 0; n < 50; n++) begin
      @(posedge clk);
      if (rd_req_ready[0]) break;
    end
    if (!rd_req_ready[0]) fail($sformatf("read to bank %0d column %0d not admitted", bank, col));
    @(negedge clk);
    rd_req_valid[0] = 1'b0;
  endtask

  task automatic clear_counts();
    for (int b = 0; b < NB; b++) begin
      act_count[b] = 0;
      rd_count[b]  = 0;
      ap_count[b]  = 0;
      pre_count[b] = 0;
      last_ap[b]   = 0;
    end
  endtask

  // Queue reads to one row of each listed bank while issue is held, then let them issue. With
  // CLOSE_PAGE set, only the last queued access to a bank carries auto-precharge, so the reads
  // of one row need exactly one ACT and the bank is closed by the last of them.
  task automatic row_of_reads(input int banks[], input int reads[]);
    int total;
    int done;
    total = 0;
    clear_counts();
    upd_hold = 1'b1;
    foreach (banks[i]) begin
      for (int k = 0; k < reads[i]; k++) begin
        read_one(banks[i], 8 + k, total);
        total++;
      end
    end
    repeat (4) @(negedge clk);
    $display("[%0d] %s: %0d reads queued, releasing issue", cyc, case_name, total);
    upd_hold = 1'b0;
    for (int n = 0; n < 400 && !q_empty; n++) @(negedge clk);
    repeat (8) @(negedge clk);
    if (!q_empty) fail("reads still queued after 400 cycles");
    done = 0;
    foreach (banks[i]) begin
      int b;
      b = banks[i];
      done += rd_count[b];
      if (rd_count[b] != reads[i]) begin
        fail($sformatf("bank %0d: %0d RD issued, expected %0d", b, rd_count[b], reads[i]));
      end else if (act_count[b] != 1) begin
        fail($sformatf("bank %0d: %0d ACT for %0d reads of one row, expected 1", b,
                       act_count[b], reads[i]));
      end else if (ap_count[b] != 1 || !last_ap[b]) begin
        fail($sformatf("bank %0d: %0d RD with auto-precharge, last %s, expected only the last",
                       b, ap_count[b], last_ap[b] ? "with" : "without"));
      end else if (pre_count[b] != 0) begin
        fail($sformatf("bank %0d: %0d PRE after an auto-precharge", b, pre_count[b]));
      end else begin
        $display("[%0d] %s: bank %0d, %0d RD on one ACT, auto-precharge on the last", cyc,
                 case_name, b, reads[i]);
      end
    end
    if (done != total) fail($sformatf("%0d RD issued, expected %0d", done, total));
  endtask

  initial begin
    cfg_sched[CHN_CS_WR_HI+:CHN_CS_WM_W] = CHN_CS_WM_W'(8);
    cfg_sched[CHN_CS_WR_LO+:CHN_CS_WM_W] = CHN_CS_WM_W'(2);
    cfg_sched[CHN_CS_RD_MIN+:CHN_CS_BATCH_W] = CHN_CS_BATCH_W'(4);
    cfg_sched[CHN_CS_RD_MAX+:CHN_CS_BATCH_W] = CHN_CS_BATCH_W'(16);
    cfg_sched[CHN_CS_WR_MIN+:CHN_CS_BATCH_W] = CHN_CS_BATCH_W'(4);
    cfg_sched[CHN_CS_WR_MAX+:CHN_CS_BATCH_W] = CHN_CS_BATCH_W'(16);
    cfg_sched[CHN_CS_STARVE+:CHN_CS_STARVE_W] = CHN_CS_STARVE_W'(2000);
    cfg_sched[CHN_CS_CLOSE_PAGE] = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg_port[p*CHN_CP_W+CHN_CP_GUARANTEED] = 1'b1;
      cfg_port[p*CHN_CP_W+CHN_CP_AGE_BOUND+:CHN_CP_AGE_W] = CHN_CP_AGE_W'(300);
      cfg_port[p*CHN_CP_W+CHN_CP_RD_CAP+:CHN_CP_CAP_W] = CHN_CP_CAP_W'(RQ_DEPTH);
      cfg_port[p*CHN_CP_W+CHN_CP_WR_CAP+:CHN_CP_CAP_W] = CHN_CP_CAP_W'(WQ_DEPTH);
    end
    clear_counts();

    case_name = "three reads of one row";
    $display("tb_cmdq_close_page: %s with CLOSE_PAGE set", case_name);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    sched_clk_en = 1'b1;
    repeat (8) @(negedge clk);
    row_of_reads('{3}, '{3});

    case_name = "rows of reads in three banks";
    $display("tb_cmdq_close_page: %s with CLOSE_PAGE set", case_name);
    row_of_reads('{2, 9, 14}, '{2, 1, 4});

    case_name = "first cycle after a reset";
    $display("tb_cmdq_close_page: two reads of one row %s", case_name);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    row_of_reads('{6}, '{2});

    if (errors == 0) begin
      $display("PASS tb_cmdq_close_page");
    end else begin
      $display("FAIL tb_cmdq_close_page: %0d errors", errors);
      $fatal(1, "tb_cmdq_close_page failed");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(2.5 * 4000);
    $display("FAIL tb_cmdq_close_page: watchdog expired");
    $fatal(1, "tb_cmdq_close_page watchdog");
  end

endmodule
