// Command queue and scheduler testbench

`timescale 1ns / 1ps

module tb_chn_cmdq;

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  parameter integer NUM_PORTS = 3;
  parameter integer RQ_DEPTH = 32;
  parameter integer WQ_DEPTH = 16;
  parameter integer RANDOM_REQS = 1500;

  localparam integer NB = 16;
  localparam integer WD_ROWS = 2 * WQ_DEPTH;
  localparam integer WD_ROW_W = $clog2(WD_ROWS);
  localparam integer WATCHDOG = 4000;

  // Device timing of the model, in CK
  localparam integer T_RCD = 8;
  localparam integer T_RP = 8;
  localparam integer T_RPAB = 10;
  localparam integer T_RAS = 14;
  localparam integer T_RRD = 2;
  localparam integer T_RTW = 6;
  localparam integer T_WTR = 6;
  localparam integer T_RTP = 4;
  localparam integer T_WR = 10;
  localparam integer T_RFC = 24;
  localparam integer T_MR = 4;
  localparam integer RRB_LINES = 8;
  localparam integer RRB_RETURN = 20;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.25 clk = ~clk;

  `include "cmdq_stim.svh"
  `include "cmdq_dut.svh"

  // Power-manager command beside the scheduler's phase 0
  reg [CHN_CD_W-1:0] pwr_cd = '0;
  assign iss_cd = {sch_cd[CHN_CD_W+:CHN_CD_W], sch_cd[0+:CHN_CD_W] | pwr_cd};

  // Bookkeeping
  integer errors = 0;
  int adm_slot = -1;
  int adm_slot_of[int];
  longint cyc = 0;
  string test_name = "reset";

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s: %s", cyc, test_name, msg);
  endtask

  // Request table, indexed by request id
  int next_id = 0;
  bit req_wr[int];
  int req_port[int];
  int req_bank[int];
  int req_row[int];
  int req_col[int];
  bit req_bl16[int];
  bit req_half[int];
  int req_slot[int];
  longint req_adm_cyc[int];
  longint req_iss_cyc[int];
  int req_epoch[int];
  bit req_admitted[int];
  bit req_issued[int];
  int outstanding = 0;
  int admitted_total = 0;
  int issued_total = 0;

  int rd_pend[NUM_PORTS][$];
  int wr_pend[NUM_PORTS][$];
  int rd_cur[NUM_PORTS];
  int wr_cur[NUM_PORTS];
  int rd_slot_next[NUM_PORTS];
  int rd_slot_id[NUM_PORTS][128];

  // Same-line order, oldest first
  int line_q[longint][$];

  function automatic longint line_key(input int bank, input int row, input int col);
    return (longint'(bank) << 32) | (longint'(row) << 8) | longint'(col);
  endfunction

  function automatic [CHN_LINE_W-1:0] data_of(input int id);
    data_of = {16{id[31:0] ^ 32'h5A5A_0000}};
    data_of[31:0] = id;
  endfunction

  function automatic [CHN_LINE_BE_W-1:0] be_of(input int id);
    be_of = {id[15:0] * 16'h9E37, id[15:0] ^ 16'hC3A5, ~id[15:0], 16'h0F0F | id[15:0]};
  endfunction

  function automatic int new_req(input bit wr, input int port, input int bank, input int row,
                                 input int col);
    int id;
    id = next_id++;
    req_wr[id] = wr;
    req_port[id] = port;
    req_bank[id] = bank;
    req_row[id] = row;
    req_col[id] = col;
    req_bl16[id] = (id % 5) == 3;
    req_half[id] = (id % 7) == 2;
    req_admitted[id] = 0;
    req_issued[id] = 0;
    outstanding++;
    if (wr) wr_pend[port].push_back(id);
    else rd_pend[port].push_back(id);
    return id;
  endfunction

  // Control knobs of the environment
  bit knob_blk_rd = 0;
  bit knob_blk_wr = 0;
  bit knob_blk_act = 0;
  bit knob_rrb_zero = 0;
  int knob_rate = 0;
  int knob_en_lag = 1;
  int knob_en_idle = 6;
  int knob_rel_min = 2;
  int knob_rel_max = 6;
  int knob_wck_idle = 0;
  bit knob_loose = 0;
  int t_ccd = 4;
  int knob_hold_rate = 0;
  bit knob_pwr_prea = 0;
  bit swap_pending = 0;
  int swap_quiet = 0;
  bit swap_drop_armed = 0;
  int swap_count = 0;
  int swap_rate = 0;
  longint last_swap_cyc = -1;

  // Device and timing model state
  bit m_open[NB];
  int m_row[NB];
  longint m_t_act[NB];
  longint m_t_col[NB];
  longint m_t_pre[NB];
  longint m_t_act_any = 0;
  longint m_t_rd_any = 0;
  longint m_t_wr_any = 0;
  longint m_t_mr = 0;
  longint m_act2_ck = -1;
  longint ck_now = 0;
  bit m_slow_en = 1;
  bit m_synced = 1;
  int m_idle = 0;
  int rrb_free = RRB_LINES;
  longint rrb_ret[$];

  // Coverage of the named cases
  int cov_pair6400 = 0;
  int cov_act_ph1 = 0;
  int cov_alone = 0;
  int cov_bank_maint = 0;
  int cov_ref_gated = 0;
  longint last_ref_fire = 0;
  int cov_same_cycle_rw = 0;
  int cov_adm_at_issue = 0;
  int cov_adm_at_act = 0;
  int cov_held_block = 0;
  int cov_casws = 0;
  int cov_ap = 0;
  int cov_cross_copy = 0;
  int act_count[NB];
  longint last_progress = 0;

  // Issue records of the ending cycle, used by the coincidence checks
  longint last_line_issue[longint];
  longint last_act_cyc[NB];
  int last_act_row[NB];

  function automatic longint ck_of(input int phase);
    return (knob_rate == 0) ? ck_now + phase : ck_now;
  endfunction

  function automatic [1:0] phase_mask();
    if (knob_rate == 0) return 2'b11;
    if (knob_rate == 1) return 2'b01;
    return m_slow_en ? 2'b01 : 2'b00;
  endfunction

  function automatic bit ok_act(input int b, input longint c);
    return !m_open[b] && c >= m_t_act[b] && c >= m_t_act_any;
  endfunction

  function automatic bit ok_col(input int b, input longint c, input bit wr);
    return m_open[b] && c >= m_t_col[b] && c >= (wr ? m_t_wr_any : m_t_rd_any);
  endfunction

  // Counters only, without the bank state, for the staleness test
  function automatic bit loose_act(input int b, input longint c);
    return c >= m_t_act[b] && c >= m_t_act_any;
  endfunction

  function automatic bit loose_col(input int b, input longint c, input bit wr);
    return c >= m_t_col[b] && c >= (wr ? m_t_wr_any : m_t_rd_any);
  endfunction

  function automatic bit ok_pre(input int b, input longint c);
    return m_open[b] && c >= m_t_pre[b];
  endfunction

  function automatic bit ok_closed(input int b, input longint c);
    return !m_open[b] && c >= m_t_act[b];
  endfunction

  function automatic bit ok_prea(input longint c);
    for (int b = 0; b < NB; b++) if (m_open[b] && c < m_t_pre[b]) return 0;
    return 1;
  endfunction

  function automatic bit ok_refab(input longint c);
    for (int b = 0; b < NB; b++) if (m_open[b] || c < m_t_act[b]) return 0;
    return 1;
  endfunction

  function automatic bit ok_cmd(input int cmd, input longint c);
    case (cmd)
      CHN_CMD_PREA: return ok_prea(c);
      CHN_CMD_REFAB: return ok_refab(c);
      CHN_CMD_CASWS: return 1;
      default: return c >= m_t_mr;
    endcase
  endfunction

  function automatic bit is_alone(input int cmd);
    return !(cmd == CHN_CMD_RD || cmd == CHN_CMD_WR || cmd == CHN_CMD_CASWS ||
             cmd == CHN_CMD_ACT || cmd == CHN_CMD_PRE || cmd == CHN_CMD_REFPB ||
             cmd == CHN_CMD_RFMPB);
  endfunction

  // Check one issued command against the model and apply it
  task automatic apply_cmd(input [CHN_CD_W-1:0] cd, input int phase, input bit from_sched);
    int cmd;
    int b;
    longint c;
    int id;
    longint key;
    cmd = cd[CHN_CD_CMD+:CHN_CMD_W];
    b   = cd[CHN_CD_BANK+:CHN_BANK_W];
    c   = ck_of(phase);
    if (!phase_mask() [phase]) fail($sformatf("command %0d on a closed phase %0d", cmd, phase));
    if (c == m_act2_ck) fail($sformatf("command %0d on the second half of an ACT", cmd));
    case (cmd)
      CHN_CMD_ACT: begin
        if (!ok_act(b, c)) fail($sformatf("ACT to bank %0d breaks the model timing", b));
        if (ref_block_act[b]) fail($sformatf("ACT to refresh-blocked bank %0d", b));
        m_open[b] = 1;
        m_row[b] = cd[CHN_CD_ROW+:CHN_ROW_W];
        m_t_col[b] = c + T_RCD;
        m_t_pre[b] = c + T_RAS;
        m_t_act_any = c + T_RRD;
        m_act2_ck = c + 1;
        act_count[b]++;
        last_act_cyc[b] = cyc + 1;
        last_act_row[b] = m_row[b];
        if (knob_rate == 0 && phase == 1) cov_act_ph1++;
      end
      CHN_CMD_RD, CHN_CMD_WR: begin
        bit wr;
        wr = (cmd == CHN_CMD_WR);
        if (!ok_col(b, c, wr))
          fail($sformatf("%s to bank %0d breaks the model timing", wr ? "WR" : "RD", b));
        if (ref_block_col[b])
          fail($sformatf("%s to bank %0d while its refresh blocks columns", wr ? "WR" : "RD", b));
        if (m_row[b] != cd[CHN_CD_ROW+:CHN_ROW_W])
          fail($sformatf(
               "column command to bank %0d row %0h, open row %0h",
               b,
               cd[CHN_CD_ROW+:CHN_ROW_W],
               m_row[b]
               ));
        if (!m_synced) fail("column command before WCK sync");
        m_idle = 0;
        m_t_rd_any = c + (wr ? T_WTR : t_ccd);
        m_t_wr_any = c + (wr ? t_ccd : T_RTW);
        if (m_t_pre[b] < c + (wr ? T_WR : T_RTP)) m_t_pre[b] = c + (wr ? T_WR : T_RTP);
        if (cd[CHN_CD_AP]) begin
          m_open[b]  = 0;
          m_t_act[b] = m_t_pre[b] + T_RP;
          cov_ap++;
        end
        if (!wr) begin
          if (rrb_free == 0) fail("RD issued with no read return space");
          rrb_free--;
          rrb_ret.push_back(cyc + RRB_RETURN);
        end
        score_issue(cd, wr);
      end
      CHN_CMD_PRE: begin
        if (!ok_pre(b, c)) fail($sformatf("PRE to bank %0d breaks the model timing", b));
        m_open[b]  = 0;
        m_t_act[b] = c + T_RP;
      end
      CHN_CMD_PREA: begin
        if (!ok_prea(c)) fail("PREA breaks the model timing");
        for (int k = 0; k < NB; k++) begin
          if (m_open[k]) m_t_act[k] = c + T_RPAB;
          m_open[k] = 0;
        end
      end
      CHN_CMD_REFAB: begin
        if (!ok_refab(c)) fail("REFAB breaks the model timing");
        for (int k = 0; k < NB; k++) m_t_act[k] = c + T_RFC;
      end
      CHN_CMD_REFPB, CHN_CMD_RFMPB: begin
        if (!ok_closed(b, c))
          fail($sformatf("per-bank refresh to bank %0d breaks the model timing", b));
        m_t_act[b] = c + T_RFC;
      end
      CHN_CMD_CASWS: begin
        m_synced = 1;
        m_idle   = 0;
        cov_casws++;
      end
      default: begin
        if (!ok_cmd(cmd, c)) fail($sformatf("command %0d breaks the model timing", cmd));
        m_t_mr = c + T_MR;
      end
    endcase
  endtask

  // Match an issued RD or WR to the oldest request of its line
  longint wd_due[$];
  int wd_row_q[$];
  int wd_id_q[$];

  task automatic score_issue(input [CHN_CD_W-1:0] cd, input bit wr);
    int id;
    int port;
    longint key;
    port = cd[CHN_CD_PORT+:CHN_PORT_W];
    key =
        line_key(cd[CHN_CD_BANK+:CHN_BANK_W], cd[CHN_CD_ROW+:CHN_ROW_W], cd[CHN_CD_COL+:CHN_COL_W]);
    if (!line_q.exists(key) || line_q[key].size() == 0) begin
      fail($sformatf("%s issued for a line with nothing queued", wr ? "WR" : "RD"));
      return;
    end
    id = line_q[key][0];
    if (req_wr[id] != wr || req_port[id] != port) begin
      fail($sformatf(
           "same-line order broken: %s port %0d issued, oldest is request %0d (%s port %0d)",
           wr ? "WR" : "RD",
           port,
           id,
           req_wr[id] ? "WR" : "RD",
           req_port[id]
           ));
      return;
    end
    if (!wr && rd_slot_id[port][cd[CHN_CD_TAG+:CHN_ROB_SLOT_W]] != id) begin
      fail($sformatf("RD tag %0d does not match request %0d", cd[CHN_CD_TAG+:CHN_TAG_W], id));
    end
    if (req_bl16[id] != cd[CHN_CD_BL16] || req_half[id] != cd[CHN_CD_HALF]) begin
      fail($sformatf("request %0d issued with the wrong burst fields", id));
    end
    if (req_epoch[id] > swap_count) begin
      fail($sformatf("request %0d of the shadow copy issued before the swap", id));
    end
    line_q[key].pop_front();
    req_issued[id] = 1;
    req_iss_cyc[id] = cyc;
    last_line_issue[key] = cyc + 1;
    outstanding--;
    issued_total++;
    last_progress = cyc;
    if (!wr) begin
      rd_slot_id[port][req_slot[id]] = -1;
      exp_rd_take = exp_rd_take | (1 << port);
    end else begin
      exp_wr_take = exp_wr_take | (1 << port);
      wd_due.push_back(cyc + knob_rel_min + $urandom_range(0, knob_rel_max - knob_rel_min));
      wd_row_q.push_back(cd[CHN_CD_TAG+:WD_ROW_W]);
      wd_id_q.push_back(id);
    end
  endtask

  // Record an admitted request
  task automatic on_admit(input int id);
    longint key;
    key = line_key(req_bank[id], req_row[id], req_col[id]);
    req_admitted[id] = 1;
    req_adm_cyc[id] = cyc;
    req_epoch[id] = swap_count + ((sw_armed || sw_swap) ? 1 : 0);
    if (line_q.exists(key)) begin
      for (int k = 0; k < line_q[key].size(); k++) begin
        if (req_epoch[line_q[key][k]] < req_epoch[id]) cov_cross_copy++;
      end
    end
    line_q[key].push_back(id);
    admitted_total++;
    last_progress = cyc;
    if (last_line_issue.exists(key) && last_line_issue[key] == cyc) cov_adm_at_issue++;
    if (last_act_cyc[req_bank[id]] == cyc && last_act_row[req_bank[id]] == req_row[id])
      cov_adm_at_act++;
  endtask

  // Write-data read and release model
  bit wd_check_pending = 0;
  int wd_check_next = 0;
  bit wd_check_v = 0;
  int wd_check_id = 0;
  longint rel_due[$];
  int rel_row[$];
  bit wd_row_busy[WD_ROWS];

  // Maintenance request queues
  reg [CHN_CD_W-1:0] seq_q[$];
  reg [CHN_CD_W-1:0] ref_q[$];
  reg [CHN_CD_W-1:0] osc_q[$];

  function automatic [CHN_CD_W-1:0] make_cd(input int cmd, input int bank);
    make_cd = '0;
    make_cd[CHN_CD_V] = 1'b1;
    make_cd[CHN_CD_CMD+:CHN_CMD_W] = cmd;
    make_cd[CHN_CD_BANK+:CHN_BANK_W] = bank;
    make_cd[CHN_CD_MA+:CHN_MA_W] = 8'd4;
  endfunction

  // A timed refresh command waits while the readiness allows it on neither phase
  function automatic bit ref_waits(input [CHN_CD_W-1:0] cd, input [2*NB-1:0] pre_ok,
                                   input [2*NB-1:0] closed_ok, input [2*CHN_NUM_CMDS-1:0] cmd_ok);
    int cmd;
    int b;
    cmd = cd[CHN_CD_CMD+:CHN_CMD_W];
    b   = cd[CHN_CD_BANK+:CHN_BANK_W];
    case (cmd)
      CHN_CMD_PRE: return !(pre_ok[b] || pre_ok[NB+b]);
      CHN_CMD_REFPB, CHN_CMD_RFMPB: return !(closed_ok[b] || closed_ok[NB+b]);
      CHN_CMD_PREA, CHN_CMD_REFAB: return !(cmd_ok[cmd] || cmd_ok[CHN_NUM_CMDS+cmd]);
      default: return 1'b0;
    endcase
  endfunction

  // Picks of the ending cycle and of the one before, and the state before the picks
  reg [2*CHN_CD_W-1:0] pick_cd = '0;
  reg [2*CHN_CD_W-1:0] pick_q = '0;
  bit open_before[NB];
  int row_before[NB];
  int held_rd = 0;
  longint exp_rd_take = 0;
  longint exp_wr_take = 0;

  // Main cycle process: check the ending cycle, then drive the next
  int en_wait = 0;
  int idle_cycles = 0;
  int hold_left = 0;
  bit hold_is_pwr = 0;
  bit pwr_prea_done = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      cyc++;

      // The power manager's command of the ending cycle goes straight to the device, and the
      // scheduler's picks of the ending cycle issue from the issue register in the next one
      if (pwr_cd[CHN_CD_V]) apply_cmd(pwr_cd, 0, 0);
      pick_cd = dut.u_sched.pick_cd;
      if (pwr_cd[CHN_CD_V] && (sch_cd[CHN_CD_V] || sch_cd[CHN_CD_W+CHN_CD_V]))
        fail("power command while the issue register holds a command");
      if (sch_cd !== pick_q) fail("issue register differs from the previous pick");
      pick_q = pick_cd;
      if (pick_cd[CHN_CD_V] && pick_cd[CHN_CD_W+CHN_CD_V] && knob_rate == 0) cov_pair6400++;
      for (int p = 0; p < 2; p++) begin
        int cmd;
        cmd = pick_cd[p*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W];
        if (pick_cd[p*CHN_CD_W+CHN_CD_V] && is_alone(cmd)) cov_alone++;
        if (pick_cd[p*CHN_CD_W+CHN_CD_V] && (cmd == CHN_CMD_REFPB || cmd == CHN_CMD_RFMPB))
          cov_bank_maint++;
      end
      if (rd_issue != '0 && !(sch_cd[CHN_CD_V] || sch_cd[CHN_CD_W+CHN_CD_V]))
        fail("token take without a command");

      // Token takes come from the issue register, for the picks of the cycle before
      if (rd_issue != exp_rd_take) fail("read token take does not match the port");
      if (wr_issue != exp_wr_take) fail("write token take does not match the port");
      exp_rd_take = 0;
      exp_wr_take = 0;

      // Maintenance handshakes
      if (seq_req_valid && seq_req_ready) begin
        if (!cd_on_bus(seq_req_cd)) fail("sequencer request acknowledged but not issued");
        void'(seq_q.pop_front());
      end
      if (ref_req_valid && ref_req_ready) begin
        if (!cd_on_bus(ref_req_cd)) fail("refresh request acknowledged but not issued");
        void'(ref_q.pop_front());
        last_ref_fire = cyc;
      end
      if (osc_req_valid && osc_req_ready) begin
        if (!cd_on_bus(osc_req_cd)) fail("oscillator request acknowledged but not issued");
        void'(osc_q.pop_front());
      end

      // Admissions, writes first so that a same-cycle pair is ordered write first
      if (|(wr_req_valid & wr_req_ready) && |(rd_req_valid & rd_req_ready)) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int q = 0; q < NUM_PORTS; q++) begin
            if (wr_req_valid[p] && wr_req_ready[p] && rd_req_valid[q] && rd_req_ready[q] &&
                line_key(
                    req_bank[wr_cur[p]], req_row[wr_cur[p]], req_col[wr_cur[p]]
                ) == line_key(
                    req_bank[rd_cur[q]], req_row[rd_cur[q]], req_col[rd_cur[q]]
                ))
              cov_same_cycle_rw++;
          end
        end
      end
      if ($countones(wr_req_valid & wr_req_ready) > 1) fail("two writes admitted in one cycle");
      if ($countones(rd_req_valid & rd_req_ready) > 1) fail("two reads admitted in one cycle");
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (wr_req_valid[p] && wr_req_ready[p]) begin
          on_admit(wr_cur[p]);
          wr_cur[p] = -1;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rd_req_valid[p] && rd_req_ready[p]) begin
          on_admit(rd_cur[p]);
          rd_cur[p] = -1;
        end
      end

      // Write data returned for a read of the ending cycle
      if (wd_check_v) begin
        if (wd_rd_data !== data_of(wd_check_id) || wd_rd_be !== be_of(wd_check_id)) begin
          fail($sformatf(
               "write data of request %0d wrong in its row (row reused too early?)", wd_check_id));
        end
        wd_check_v = 0;
      end

      // Swap in the ending cycle
      if (sw_swap) begin
        if (!active_empty) fail("swap with entries in the active copy");
        swap_count++;
        knob_rate = swap_rate;
        last_swap_cyc = cyc;
      end

      // Advance the model clock
      if (knob_rate == 0) ck_now += 2;
      else if (knob_rate == 1) ck_now += 1;
      else begin
        if (m_slow_en) ck_now += 1;
        m_slow_en = !m_slow_en;
      end
      if (knob_rate != 2) m_slow_en = 1;
      m_idle++;
      if (knob_wck_idle != 0 && m_idle > knob_wck_idle) m_synced = 0;

      // Bank state before the picked commands, as the timing engine shows it, then the picked
      // commands at the CK of the cycle in which they issue
      for (int b = 0; b < NB; b++) begin
        open_before[b] = m_open[b];
        row_before[b]  = m_row[b];
      end
      held_rd = 0;
      for (int p = 0; p < 2; p++) begin
        if (pick_cd[p*CHN_CD_W+CHN_CD_V]) begin
          apply_cmd(pick_cd[p*CHN_CD_W+:CHN_CD_W], p, 1);
          if (pick_cd[p*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_RD) held_rd = 1;
        end
      end
      while (rrb_ret.size() > 0 && rrb_ret[0] <= cyc) begin
        void'(rrb_ret.pop_front());
        rrb_free++;
      end
      if (outstanding > 0 && cyc - last_progress > WATCHDOG) begin
        fail($sformatf(
             "no progress, the scheduler hangs (maintenance queues %0d %0d %0d, ACT block %h)",
             seq_q.size(),
             ref_q.size(),
             osc_q.size(),
             ref_block_act
             ));
        $fatal(1, "FAIL watchdog in %s", test_name);
      end
      if ((dut.g_copy[0].u_queue.wr_full && !(&dut.g_copy[0].u_queue.u_wr.v_q)) ||
          (dut.g_copy[1].u_queue.wr_full && !(&dut.g_copy[1].u_queue.u_wr.v_q)))
        cov_held_block++;

      drive_next();
    end
  end

  // A handshake takes the request into the issue register
  function automatic bit cd_on_bus(input [CHN_CD_W-1:0] cd);
    return (pick_cd[0+:CHN_CD_W] == (cd | 1)) || (pick_cd[CHN_CD_W+:CHN_CD_W] == (cd | 1));
  endfunction

  // Drive the inputs of the next cycle
  task automatic drive_next();
    longint ck_save;
    bit slow_save;
    reg [1:0] mask;
    longint c;
    reg [2*NB-1:0] act_ok;
    reg [2*NB-1:0] rd_ok;
    reg [2*NB-1:0] wr_ok;
    reg [2*NB-1:0] pre_ok;
    reg [2*NB-1:0] closed_ok;
    reg [2*CHN_NUM_CMDS-1:0] cmd_ok;
    reg [NB*CHN_ROW_W-1:0] rows;
    reg [NB-1:0] open;

    // Port requests
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (wr_cur[p] < 0 && wr_pend[p].size() > 0) wr_cur[p] = wr_pend[p].pop_front();
      if (rd_cur[p] < 0 && rd_pend[p].size() > 0) begin
        int id;
        int s;
        id = rd_pend[p][0];
        s  = rd_slot_next[p];
        if (rd_slot_id[p][s] < 0) begin
          void'(rd_pend[p].pop_front());
          rd_slot_next[p] = (s + 1) % 128;
          rd_slot_id[p][s] = id;
          req_slot[id] = s;
          rd_cur[p] = id;
        end
      end
      wr_req_valid[p] <= (wr_cur[p] >= 0);
      rd_req_valid[p] <= (rd_cur[p] >= 0);
      if (wr_cur[p] >= 0) begin
        int id;
        id = wr_cur[p];
        wr_req_lr[p*CHN_LR_W+:CHN_LR_W] <= lr_of(id);
        wr_req_data[p*CHN_LINE_W+:CHN_LINE_W] <= data_of(id);
        wr_req_be[p*CHN_LINE_BE_W+:CHN_LINE_BE_W] <= be_of(id);
      end
      if (rd_cur[p] >= 0) begin
        rd_req_lr[p*CHN_LR_W+:CHN_LR_W] <= lr_of(rd_cur[p]);
        rd_req_slot[p*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W] <= req_slot[rd_cur[p]];
      end
    end

    // Timing readiness for the cycle after the next, as the pick of the next cycle reads it,
    // reflecting the commands held in the issue register
    ck_save   = ck_now;
    slow_save = m_slow_en;
    if (knob_rate == 0) ck_now += 2;
    else if (knob_rate == 1) ck_now += 1;
    else begin
      if (m_slow_en) ck_now += 1;
      m_slow_en = !m_slow_en;
    end
    mask = phase_mask();
    for (int p = 0; p < 2; p++) begin
      c = ck_of(p);
      for (int b = 0; b < NB; b++) begin
        act_ok[p*NB+b] = mask[p] && (knob_loose ? loose_act(b, c) : ok_act(b, c)) && !knob_blk_act;
        rd_ok[p*NB+b] = mask[p] && (knob_loose ? loose_col(b, c, 0) : ok_col(b, c, 0)) &&
            !knob_blk_rd;
        wr_ok[p*NB+b] = mask[p] && (knob_loose ? loose_col(b, c, 1) : ok_col(b, c, 1)) &&
            !knob_blk_wr;
        pre_ok[p*NB+b] = mask[p] && (knob_loose ? c >= m_t_pre[b] : ok_pre(b, c));
        closed_ok[p*NB+b] = mask[p] && ok_closed(b, c);
      end
      for (int k = 0; k < CHN_NUM_CMDS; k++) cmd_ok[p*CHN_NUM_CMDS+k] = mask[p] && ok_cmd(k, c);
    end
    ck_now = ck_save;
    m_slow_en = slow_save;

    // Withhold readiness from the pick of a swap cycle, which would issue at the new rate, and
    // close both phases for the two picks after it, as the timing engine does at a swap
    if (swap_pending) swap_quiet = 3;
    if (swap_quiet > 0) begin
      act_ok = '0;
      rd_ok = '0;
      wr_ok = '0;
      pre_ok = '0;
      closed_ok = '0;
      cmd_ok = '0;
      if (swap_quiet < 3) mask = 2'b00;
      swap_quiet--;
    end
    for (int b = 0; b < NB; b++) begin
      open[b] = open_before[b];
      rows[b*CHN_ROW_W+:CHN_ROW_W] = row_before[b];
    end
    tm_act_ok <= act_ok;
    tm_rd_ok <= rd_ok;
    tm_wr_ok <= wr_ok;
    tm_pre_ok <= pre_ok;
    tm_refpb_ok <= closed_ok;
    tm_rfm_ok <= closed_ok;
    tm_cmd_ok <= cmd_ok;
    tm_bank_open <= open;
    tm_bank_row <= rows;
    tm_phase_mask <= mask;
    // WCK as it runs in the cycle after the next, past an idle stop at the next edge
    tm_wck_synced <= m_synced && !(knob_wck_idle != 0 && m_idle + 1 > knob_wck_idle);
    // The return buffer has not counted a read held in the issue register
    rrb_avail <= (rrb_free + held_rd > 0) && !knob_rrb_zero;
    rrb_avail2 <= (rrb_free + held_rd > 1) && !knob_rrb_zero;

    // Write-data reads and releases
    wd_rd_en <= 1'b0;
    if (wd_due.size() > 0 && wd_due[0] <= cyc && !wd_check_pending && !wd_check_v) begin
      int row;
      row = wd_row_q.pop_front();
      void'(wd_due.pop_front());
      wd_rd_en  <= 1'b1;
      wd_rd_row <= row;
      wd_check_pending = 1;
      wd_check_next = wd_id_q.pop_front();
      rel_due.push_back(cyc + 2 + $urandom_range(0, knob_rel_max));
      rel_row.push_back(row);
    end else if (wd_check_pending) begin
      wd_check_pending = 0;
      wd_check_v = 1;
      wd_check_id = wd_check_next;
    end
    wd_release <= 1'b0;
    if (rel_due.size() > 0 && rel_due[0] <= cyc && !wd_check_pending && !wd_check_v) begin
      void'(rel_due.pop_front());
      wd_release <= 1'b1;
      wd_release_row <= rel_row.pop_front();
    end

    // Maintenance requests
    seq_req_valid <= seq_q.size() > 0;
    if (seq_q.size() > 0) seq_req_cd <= seq_q[0];
    ref_req_valid <= ref_q.size() > 0;
    if (ref_q.size() > 0) ref_req_cd <= ref_q[0];
    ref_wait <= (ref_q.size() > 0) && ref_waits(ref_q[0], pre_ok, closed_ok, cmd_ok);
    if (ref_wait && !dut.sched_en) cov_ref_gated++;
    osc_req_valid <= osc_q.size() > 0;
    if (osc_q.size() > 0) osc_req_cd <= osc_q[0];

    // Holds, with an optional precharge-all from the power manager
    pwr_cd <= '0;
    if (hold_left > 0) begin
      hold_left--;
      if (hold_is_pwr && knob_pwr_prea && !pwr_prea_done && mask[0] && ok_prea(
              ck_of(0)
          ) && hold_left > 2) begin
        pwr_cd <= make_cd(CHN_CMD_PREA, 0);
        pwr_prea_done = 1;
      end
    end else if (knob_hold_rate != 0 && $urandom_range(0, knob_hold_rate - 1) == 0) begin
      hold_left = $urandom_range(3, 20);
      hold_is_pwr = $urandom_range(0, 1);
      pwr_prea_done = 0;
    end
    pwr_hold <= (hold_left > 0) && hold_is_pwr;
    upd_hold <= (hold_left > 0) && !hold_is_pwr;

    // Clock enables from a power manager that reacts late
    if (!q_empty || seq_req_valid || (ref_req_valid && !ref_wait) || osc_req_valid) begin
      idle_cycles = 0;
      if (en_wait >= knob_en_lag) sched_clk_en <= 1'b1;
      else en_wait++;
    end else begin
      en_wait = 0;
      idle_cycles++;
      if (idle_cycles > knob_en_idle) sched_clk_en <= 1'b0;
    end
    shadow_clk_en <= sw_armed;

    // Sequencer
    sw_swap <= 1'b0;
    if (swap_pending) begin
      sw_swap <= 1'b1;
      swap_pending = 0;
      if (swap_drop_armed) sw_armed <= 1'b0;
    end else if (sw_swap) begin
      sw_armed <= 1'b0;
    end
  endtask

  function automatic [CHN_LR_W-1:0] lr_of(input int id);
    lr_of = line_request(req_bank[id], req_row[id], req_col[id], req_bl16[id], req_half[id]);
  endfunction

  // Configuration
  task automatic default_cfg();
    set_sched(WQ_DEPTH * 3 / 4, WQ_DEPTH / 4, 4, 32, 4, 16, 2000, 0, 1);
    for (int p = 0; p < NUM_PORTS; p++) set_port(p, RQ_DEPTH, WQ_DEPTH, p == 0, 300);
    port_rd_hi = '0;
    port_wr_hi = '0;
    port_rd_limited = '0;
    port_wr_limited = '0;
  endtask

  // Test sequencing helpers, all acting at the falling edge
  task automatic step(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic drain(input int limit);
    int n;
    n = 0;
    while ((outstanding > 0 || wd_due.size() > 0 || rel_due.size() > 0 || wd_check_pending ||
            wd_check_v) && n < limit) begin
      step(1);
      n++;
    end
    if (outstanding > 0)
      fail($sformatf("%0d requests still outstanding after %0d cycles", outstanding, limit));
  endtask

  task automatic switch_rate(input int rate, input int armed_cycles);
    sw_armed = 1'b1;
    step(armed_cycles);
    while (!active_empty) step(1);
    swap_rate = rate;
    swap_drop_armed = $urandom_range(0, 1);
    swap_pending = 1;
    step(3);
  endtask

  task automatic begin_test(input string name);
    test_name = name;
    $display("[%0d] test %s", cyc, name);
  endtask

  task automatic end_test();
    $display("[%0d] test %s done, %0d admitted, %0d issued, %0d errors so far", cyc, test_name,
             admitted_total, issued_total, errors);
  endtask

  task automatic random_traffic(input int n, input int wr_pct, input int rows, input int lines);
    for (int i = 0; i < n; i++) begin
      int p;
      p = $urandom_range(0, NUM_PORTS - 1);
      void'(new_req(
          $urandom_range(
              0, 99
          ) < wr_pct,
          p,
          $urandom_range(
              0, NB - 1
          ),
          $urandom_range(
              0, rows - 1
          ),
          $urandom_range(
              0, lines - 1)
      ));
      if ($urandom_range(0, 3) == 0) step(1);
    end
  endtask

  // Tests
  task automatic test_basic();
    begin_test("basic");
    random_traffic(300, 35, 4, 8);
    drain(20000);
    end_test();
  endtask

  task automatic test_same_line();
    begin_test("same_line_order");
    for (int i = 0; i < 40; i++) begin
      int b;
      b = $urandom_range(0, 3);
      // Present a write and a read of one line in the same cycle from two ports
      void'(new_req(1, 0, b, 1, i % 3));
      void'(new_req(0, 1, b, 1, i % 3));
      void'(new_req(0, 2, b, 2, i % 3));
      void'(new_req(1, 2, b, 1, i % 3));
      step($urandom_range(0, 3));
    end
    drain(20000);
    if (cov_same_cycle_rw == 0)
      fail("no read and write of one line were admitted in the same cycle");
    end_test();
  endtask

  task automatic test_dr1();
    int reads[$];
    int lone;
    begin_test("dr1_linked_writes");
    set_sched(4, 1, 2, 16, 2, 8, 2000, 0, 1);
    knob_rrb_zero = 1;
    for (int i = 0; i < 6; i++) void'(new_req(0, 0, 3, 5, i));
    step(10);
    for (int i = 0; i < 6; i++) void'(new_req(1, 1, 3, 5, i));
    step(80);
    if (outstanding != 12)
      fail($sformatf("expected the 12 requests to wait, %0d outstanding", outstanding));
    if (dut.u_sched.batch_wr_q) fail("write batch entered with every write linked behind a read");
    knob_rrb_zero = 0;
    drain(2000);
    end_test();

    begin_test("dr1_blocked_reads");
    begin
      int w0;
      int w1;
      // Start from a read batch, then hold the reads on return space
      void'(new_req(0, 0, 6, 2, 9));
      drain(500);
      knob_rrb_zero = 1;
      for (int i = 0; i < 4; i++) void'(new_req(0, 0, 6, 2, i));
      step(20);
      if (dut.u_sched.batch_wr_q) fail("not in a read batch before the writes arrive");
      w0 = new_req(1, 1, 7, 2, 0);
      w1 = new_req(1, 1, 8, 2, 0);
      step(150);
      if (!req_issued[w0] || !req_issued[w1])
        fail("writes below the watermark waited behind reads that cannot issue");
      knob_rrb_zero = 0;
      drain(2000);
    end
    end_test();

    begin_test("dr1_high_watermark");
    begin
      int w[6];
      int early;
      set_sched(6, 1, 2, 250, 2, 16, 4000, 0, 1);
      for (int i = 0; i < 300; i++) void'(new_req(0, i % 2, i % 4, 0, (i / 4) % 32));
      step(50);
      for (int i = 0; i < 5; i++) w[i] = new_req(1, 2, 8 + i, 1, 0);
      step(100);
      early = 0;
      for (int i = 0; i < 5; i++) early += req_issued[w[i]];
      if (early != 0)
        fail($sformatf("%0d writes issued below the high watermark during a read stream", early));
      w[5] = new_req(1, 2, 13, 1, 0);
      step(60);
      early = 0;
      for (int i = 0; i < 6; i++) early += req_issued[w[i]];
      if (early == 0) fail("no write batch at the high watermark");
      if (outstanding < 100) fail("read stream ended before the watermark check");
      drain(20000);
    end
    end_test();

    begin_test("dr1_low_watermark");
    begin
      int w[6];
      int done;
      set_sched(6, 3, 2, 250, 2, 250, 4000, 0, 1);
      for (int i = 0; i < 300; i++) void'(new_req(0, i % 2, i % 4, 0, (i / 4) % 32));
      step(50);
      for (int i = 0; i < 6; i++) w[i] = new_req(1, 2, 8 + i, 1, 0);
      done = 0;
      while (done == 0 && outstanding > 0) begin
        step(1);
        for (int i = 0; i < 6; i++) done += req_issued[w[i]];
      end
      step(40);
      done = 0;
      for (int i = 0; i < 6; i++) done += req_issued[w[i]];
      if (done == 6 || done < 3)
        fail($sformatf("write batch did not end at the low watermark (%0d of 6 issued)", done));
      if (outstanding < 100) fail("read stream ended before the watermark check");
      drain(20000);
    end
    end_test();

    begin_test("dr1_priority_preempt");
    begin
      int rd;
      int wr[$];
      int left;
      set_sched(4, 0, 2, 250, 4, 250, 4000, 0, 1);
      for (int i = 0; i < WQ_DEPTH - 2; i++) wr.push_back(new_req(1, 1, i % 8, 4, i / 8));
      step(12);
      if (!dut.u_sched.batch_wr_q) fail("write batch not under way before the read arrives");
      port_rd_hi[0] = 1'b1;
      rd = new_req(0, 0, 0, 4, 7);
      while (!req_issued[rd]) step(1);
      left = 0;
      foreach (wr[k]) left += !req_issued[wr[k]];
      $display("[%0d] high-tier read admitted at %0d, issued at %0d, %0d writes left", cyc,
               req_adm_cyc[rd], req_iss_cyc[rd], left);
      if (left < 3)
        fail($sformatf("high-tier read waited for the write batch to drain (%0d left)", left));
      port_rd_hi[0] = 1'b0;
      drain(20000);
    end
    end_test();

    begin_test("dr1_lone_write");
    set_sched(WQ_DEPTH - 1, 1, 2, 16, 2, 8, 4000, 0, 1);
    lone = -1;
    for (int i = 0; i < 240; i++) begin
      void'(new_req(0, i % 2, i % 4, 0, (i / 4) % 32));
      if (i == 10) lone = new_req(1, 2, 9, 3, 1);
    end
    while (!req_issued[lone] && outstanding > 0) step(1);
    if (!req_issued[lone]) fail("lone write below the watermark never issued");
    else if (outstanding < 60)
      fail($sformatf("lone write waited for the read stream (%0d left)", outstanding));
    drain(20000);
    default_cfg();
    end_test();
  endtask

  task automatic test_dr2();
    begin_test("dr2_pair_rules");
    for (int r = 0; r < 3; r++) begin
      if (r != 0) switch_rate(r, 5);
      for (int i = 0; i < 120; i++) begin
        void'(new_req(
            $urandom_range(
                0, 2
            ) == 0,
            $urandom_range(
                0, NUM_PORTS - 1
            ),
            $urandom_range(
                0, NB - 1
            ),
            $urandom_range(
                0, 3
            ),
            $urandom_range(
                0, 15)
        ));
        if (i % 15 == 7) begin
          seq_q.push_back(make_cd(CHN_CMD_MRW, 0));
          osc_q.push_back(make_cd(CHN_CMD_MRR, 0));
        end
        if (i % 40 == 20) refresh_all();
        if (i % 40 == 35) refresh_bank($urandom_range(0, NB - 1));
        step($urandom_range(0, 2));
      end
      drain(30000);
    end
    switch_rate(0, 5);
    if (cov_pair6400 == 0) fail("no cycle with two commands at 6400");
    if (cov_act_ph1 == 0) fail("no ACT on phase 1 at 6400");
    if (cov_alone == 0) fail("no all-bank or mode-register command issued");
    if (cov_bank_maint == 0) fail("no per-bank maintenance command issued");
    end_test();
  endtask

  // Sequencer requests pass a power hold and stop new ACTs while they wait
  task automatic test_seq_priority();
    int n;
    int acts;
    begin_test("seq_priority");
    for (int k = 0; k < 6; k++) begin
      for (int i = 0; i < 32; i++) void'(new_req(0, i % NUM_PORTS, i % NB, k + 1, i % 8));
      step(8 + k);
      hold_left   = 40;
      hold_is_pwr = 1;
      seq_q.push_back(make_cd(CHN_CMD_MRW, 0));
      n = 0;
      acts = 0;
      while (seq_q.size() > 0 && n < 400) begin
        @(posedge clk);
        for (int p = 0; p < 2; p++) begin
          if (seq_req_valid && !seq_req_ready && sch_cd[p*CHN_CD_W+CHN_CD_V] &&
              sch_cd[p*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_ACT)
            acts++;
        end
        @(negedge clk);
        n++;
      end
      if (seq_q.size() > 0) fail("sequencer request not issued under a power hold");
      else if (n > 40)
        fail($sformatf("sequencer request waited %0d cycles past the power hold", n));
      if (acts != 0) fail($sformatf("%0d ACTs issued while a sequencer request waited", acts));
      drain(5000);
    end
    end_test();
  endtask

  // Precharge requested for a bank that keeps serving page hits
  task automatic test_maint_bank();
    int n;
    begin_test("dr2_maint_bank");
    for (int k = 0; k < 12; k++) begin
      for (int i = 0; i < 16; i++) void'(new_req(0, i % NUM_PORTS, 3, 9, i));
      step(12 + k);
      if (m_open[3]) begin
        ref_q.push_back(make_cd(CHN_CMD_PRE, 3));
        n = 0;
        while (ref_q.size() > 0 && n < 2000) begin
          step(1);
          n++;
        end
        if (ref_q.size() > 0) fail("maintenance PRE never issued");
      end
      drain(3000);
    end
    end_test();
  endtask

  task automatic refresh_all();
    ref_block_act = '1;
    ref_block_col = '1;
    step(2);
    ref_q.push_back(make_cd(CHN_CMD_PREA, 0));
    while (ref_q.size() > 0) step(1);
    ref_q.push_back(make_cd(CHN_CMD_REFAB, 0));
    while (ref_q.size() > 0) step(1);
    ref_block_act = '0;
    ref_block_col = '0;
  endtask

  task automatic refresh_bank(input int b);
    ref_block_act[b] = 1'b1;
    ref_block_col[b] = 1'b1;
    step(2);
    // Withdraw the precharge if the scheduler closes the bank first
    if (m_open[b]) begin
      ref_q.push_back(make_cd(CHN_CMD_PRE, b));
      while (ref_q.size() > 0) begin
        if (!m_open[b] && !ref_req_ready) void'(ref_q.pop_front());
        step(1);
      end
    end
    ref_q.push_back(make_cd(CHN_CMD_REFPB, b));
    while (ref_q.size() > 0) step(1);
    ref_block_act[b] = 1'b0;
    ref_block_col[b] = 1'b0;
  endtask

  // Two REFPBs to one bank with the queues empty: the second waits out tRFCpb with the
  // scheduler clock off and issues once its timing allows, also behind a late clock enable
  task automatic test_ref_gate();
    int gated_before;
    int b;
    longint first_fire;
    begin_test("ref_gate");
    drain(3000);
    for (int k = 0; k < 8; k++) begin
      knob_en_lag  = (k < 4) ? 1 : 3;
      knob_en_idle = (k < 4) ? 6 : 0;
      step(20);
      b = $urandom_range(0, NB - 1);
      gated_before = cov_ref_gated;
      ref_q.push_back(make_cd(CHN_CMD_REFPB, b));
      ref_q.push_back(make_cd(CHN_CMD_REFPB, b));
      while (ref_q.size() > 1) step(1);
      first_fire = last_ref_fire;
      while (ref_q.size() > 0) step(1);
      if (cov_ref_gated == gated_before)
        fail($sformatf("scheduler clock on while the REFPB to bank %0d waited", b));
      if (last_ref_fire - first_fire > (T_RFC + 1) / 2 + 2)
        fail($sformatf(
             "REFPB to bank %0d issued %0d cycles after the one before",
             b,
             last_ref_fire - first_fire
             ));
    end
    $display("[%0d] ref_gate: scheduler clock off in %0d cycles with a REFPB waiting", cyc,
             cov_ref_gated);
    knob_en_lag  = 1;
    knob_en_idle = 6;
    end_test();
  endtask

  task automatic test_dr3();
    int a;
    int bb;
    int acts_before;
    begin_test("dr3_admit_at_issue");
    for (int k = 0; k < 4; k++) begin
      knob_blk_rd = 1;
      knob_blk_wr = 1;
      a = new_req(k % 2, 0, 4, 6, 10 + k);
      step(40);
      // Release the pick, and present the next request of the line one edge later, so that it
      // is admitted while the first one leaves the issue register
      knob_blk_rd = 0;
      knob_blk_wr = 0;
      step(1);
      bb = new_req((k / 2) % 2, 1, 4, 6, 10 + k);
      drain(3000);
    end
    if (cov_adm_at_issue == 0)
      fail("no request was admitted in the issue cycle of its predecessor");
    end_test();

    begin_test("dr3_admit_at_act");
    for (int k = 0; k < 4; k++) begin
      int b;
      b = 5 + k;
      knob_blk_act = 1;
      a = new_req(0, 0, b, 20 + k, 1);
      step(40);
      acts_before  = act_count[b];
      knob_blk_act = 0;
      step(1);
      bb = new_req(k % 2, 1, b, 20 + k, 2);
      drain(3000);
      if (act_count[b] != acts_before + 1)
        fail($sformatf("bank %0d needed %0d ACTs for two hits", b, act_count[b] - acts_before));
    end
    if (cov_adm_at_act == 0) fail("no request was admitted in the cycle of its ACT");
    end_test();
  endtask

  task automatic test_case1();
    int a;
    int bw;
    int cc;
    int d;
    int slot_a;
    int slot_c;
    int slot_d;
    begin_test("case1_generation_wrap");
    knob_blk_wr = 1;
    a = new_req(0, 0, 11, 7, 3);
    while (!req_admitted[a]) step(1);
    slot_a = adm_slot;
    bw = new_req(1, 1, 11, 7, 3);
    while (!req_admitted[bw] || !req_issued[a]) step(1);
    step(3);
    cc = new_req(0, 0, 12, 1, 1);
    while (!req_issued[cc]) step(1);
    slot_c = adm_slot_of[cc];
    step(3);
    d = new_req(0, 0, 11, 7, 3);
    while (!req_admitted[d]) step(1);
    slot_d = adm_slot_of[d];
    step(40);
    if (req_issued[d]) fail("read issued ahead of the older write of its line");
    knob_blk_wr = 0;
    drain(3000);
    if (!(slot_a == slot_c && slot_c == slot_d))
      fail($sformatf("slot not reused (%0d %0d %0d)", slot_a, slot_c, slot_d));
    if (req_issued[bw] && req_issued[d] && req_iss_cyc[bw] > req_iss_cyc[d])
      fail("write issued after the younger read");
    end_test();
  endtask

  // Read slot of the latest admission into copy 0, seen at the ports of the copy
  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rd_req_valid[p] && rd_req_ready[p]) begin
        adm_slot = dut.active_sel_q ? dut.g_copy[1].u_queue.u_rd.free_slot :
            dut.g_copy[0].u_queue.u_rd.free_slot;
        adm_slot_of[rd_cur_seen(p)] = adm_slot;
      end
    end
  end

  function automatic int rd_cur_seen(input int p);
    return rd_slot_id[p][rd_req_slot[p*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W]];
  endfunction

  task automatic test_case2();
    int a;
    int f;
    int z;
    begin_test("case2_limit_follower");
    port_rd_limited[2] = 1'b1;
    port_wr_limited[2] = 1'b1;
    a = new_req(0, 2, 13, 2, 4);
    z = new_req(0, 2, 14, 2, 4);
    step(10);
    f = new_req(1, 0, 13, 2, 4);
    step(200);
    if (!req_issued[a]) fail("hard-limited entry with a follower never issued");
    if (!req_issued[f]) fail("follower of a hard-limited entry never issued");
    if (req_issued[z]) fail("hard-limited entry without a follower issued");
    end_test();

    begin_test("case2_limit_drain");
    for (int i = 0; i < 6; i++) void'(new_req(i % 2, 2, i, 3, i));
    step(100);
    if (outstanding != 7)
      fail($sformatf("hard-limited entries issued (%0d outstanding)", outstanding));
    switch_rate(0, 4);
    if (outstanding != 0) fail("switch drain did not issue the hard-limited entries");
    port_rd_limited = '0;
    port_wr_limited = '0;
    drain(2000);
    end_test();
  endtask

  task automatic test_case4();
    begin_test("case4_data_row_held");
    knob_rel_min = 20;
    knob_rel_max = 90;
    for (int i = 0; i < 300; i++) begin
      void'(new_req(
          $urandom_range(
              0, 3
          ) != 0,
          $urandom_range(
              0, NUM_PORTS - 1
          ),
          $urandom_range(
              0, NB - 1
          ),
          $urandom_range(
              0, 1
          ),
          $urandom_range(
              0, 31)
      ));
    end
    drain(40000);
    knob_rel_min = 2;
    knob_rel_max = 6;
    if (cov_held_block == 0) fail("admission was never held back by an unreleased data row");
    end_test();
  endtask

  task automatic test_swap();
    int n_before;
    begin_test("swap");
    for (int r = 0; r < 4; r++) begin
      random_traffic(80, 30, 2, 4);
      fork
        switch_rate((r + 1) % 3, 30);
        random_traffic(60, 30, 2, 4);
      join
      drain(20000);
    end
    if (knob_rate != 1) fail("rate did not follow the swaps");
    if (cov_cross_copy == 0)
      fail("no request of the shadow copy met an older one of its line in the active copy");
    switch_rate(0, 3);
    end_test();
  endtask

  // Readiness that ignores bank state and allows back-to-back columns, so that only the
  // staleness rule keeps stale stage-1 candidates from issuing
  task automatic test_stale();
    begin_test("staleness");
    knob_loose = 1;
    t_ccd = 1;
    set_sched(WQ_DEPTH / 2, WQ_DEPTH / 4, 4, 24, 4, 12, 2000, 1, 1);
    random_traffic(400, 30, 3, 4);
    drain(30000);
    refresh_all();
    random_traffic(200, 30, 3, 4);
    drain(30000);
    knob_loose = 0;
    t_ccd = 4;
    default_cfg();
    end_test();
  endtask

  task automatic test_random();
    begin_test("random");
    set_sched(WQ_DEPTH / 2, WQ_DEPTH / 4, 4, 24, 4, 12, 400, 1, 1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_rd_hi[p] = (p % 2) == 0;
      port_wr_hi[p] = (p % 2) == 1;
    end
    knob_hold_rate = 60;
    knob_pwr_prea = 1;
    knob_wck_idle = 12;
    knob_en_lag = 3;
    knob_en_idle = 0;
    for (int r = 0; r < 3; r++) begin
      random_traffic(RANDOM_REQS / 3, 33, 6, 16);
      if (r == 1) begin
        fork
          switch_rate(1, 20);
          random_traffic(100, 33, 6, 16);
        join
      end
      if (r == 2) refresh_all();
    end
    drain(60000);
    switch_rate(0, 3);
    knob_hold_rate = 0;
    knob_pwr_prea = 0;
    knob_wck_idle = 0;
    knob_en_lag = 1;
    knob_en_idle = 6;
    default_cfg();
    if (cov_casws == 0) fail("no CAS-WS issued");
    if (cov_ap == 0) fail("no auto-precharge issued under the close-page policy");
    end_test();
  endtask

  // Run every test in order
  initial begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_cur[p] = -1;
      wr_cur[p] = -1;
      rd_slot_next[p] = 0;
      for (int s = 0; s < 128; s++) rd_slot_id[p][s] = -1;
    end
    for (int b = 0; b < NB; b++) begin
      m_open[b] = 0;
      m_row[b] = 0;
      m_t_act[b] = 0;
      m_t_col[b] = 0;
      m_t_pre[b] = 0;
      act_count[b] = 0;
      last_act_cyc[b] = -1;
      last_act_row[b] = -1;
    end
    default_cfg();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    step(5);
    test_basic();
    test_same_line();
    test_dr1();
    test_dr2();
    test_seq_priority();
    test_maint_bank();
    test_dr3();
    test_case1();
    test_case2();
    test_case4();
    test_swap();
    test_stale();
    test_ref_gate();
    test_random();
    step(50);
    if (q_busy || !q_empty) fail("queues not empty at the end");
    if (q_latcrit_pending || q_count != 0 || !active_empty)
      fail("queue status not idle at the end");
    if (admitted_total != next_id || issued_total != next_id)
      fail($sformatf("%0d requests, %0d admitted, %0d issued", next_id, admitted_total, issued_total
           ));
    $display(
        "summary: %0d requests, %0d 6400 pairs, %0d ACTs on phase 1, %0d all-bank commands, %0d CAS-WS, %0d auto-precharges",
        next_id, cov_pair6400, cov_act_ph1, cov_alone, cov_casws, cov_ap);
    $display("summary: scheduler clock off in %0d cycles with a refresh request waiting",
             cov_ref_gated);
    if (errors == 0) begin
      $display("PASS tb_chn_cmdq");
      $finish;
    end else begin
      $display("FAIL tb_chn_cmdq with %0d errors", errors);
      $fatal(1, "FAIL");
    end
  end

endmodule
