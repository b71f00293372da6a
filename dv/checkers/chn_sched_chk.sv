// Scheduler checker

module chn_sched_chk #(
    parameter integer NUM_PORTS = 6,
    parameter integer RQ_DEPTH  = 64,
    parameter integer WQ_DEPTH  = 32,
    parameter integer NUM_BANKS = 16
) (
    clk,
    rst_n,
    sch_cd,
    pwr_hold,
    upd_hold,
    seq_req_valid,
    seq_req_ready,
    ref_req_valid,
    ref_req_cd,
    ref_req_ready,
    ref_wait,
    sched_en,
    tm_pre_ok,
    tm_refpb_ok,
    tm_rfm_ok,
    tm_cmd_ok,
    tm_phase_mask,
    tm_wck_synced,
    rrb_avail,
    rrb_avail2,
    iss_cd,
    held_rd,
    active_sel,
    sch_iss_rd_en,
    sch_iss_rd_slot,
    sch_iss_wr_en,
    sch_iss_wr_slot,
    copy_rd_valid,
    copy_wr_valid,
    rd_issue,
    wr_issue,
    batch_wr,
    s1_fresh,
    s1_rd_v,
    s1_rd_key,
    s1_wr_v,
    s1_wr_key,
    s1_col_rd_hit,
    s1_col_wr_hit,
    s1_col_miss
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer RQ = RQ_DEPTH;
  localparam integer WQ = WQ_DEPTH;
  localparam integer RQ_IDX_W = $clog2(RQ);
  localparam integer WQ_IDX_W = $clog2(WQ);
  localparam integer NB = NUM_BANKS;
  localparam integer KEY_W = CHN_CP_AGE_W + 4;
  localparam integer K_HIT = CHN_CP_AGE_W;

  input wire clk;
  input wire rst_n;
  input wire [2*CHN_CD_W-1:0] sch_cd;
  input wire pwr_hold;
  input wire upd_hold;
  input wire seq_req_valid;
  input wire seq_req_ready;
  input wire ref_req_valid;
  input wire [CHN_CD_W-1:0] ref_req_cd;
  input wire ref_req_ready;
  input wire ref_wait;
  input wire sched_en;
  input wire [2*NB-1:0] tm_pre_ok;
  input wire [2*NB-1:0] tm_refpb_ok;
  input wire [2*NB-1:0] tm_rfm_ok;
  input wire [2*CHN_NUM_CMDS-1:0] tm_cmd_ok;
  input wire [1:0] tm_phase_mask;
  input wire tm_wck_synced;
  input wire rrb_avail;
  input wire rrb_avail2;
  input wire [2*CHN_CD_W-1:0] iss_cd;
  input wire held_rd;
  input wire active_sel;
  input wire sch_iss_rd_en;
  input wire [RQ_IDX_W-1:0] sch_iss_rd_slot;
  input wire sch_iss_wr_en;
  input wire [WQ_IDX_W-1:0] sch_iss_wr_slot;
  input wire [2*RQ-1:0] copy_rd_valid;
  input wire [2*WQ-1:0] copy_wr_valid;
  input wire [NUM_PORTS-1:0] rd_issue;
  input wire [NUM_PORTS-1:0] wr_issue;
  input wire batch_wr;
  input wire s1_fresh;
  input wire [NB-1:0] s1_rd_v;
  input wire [NB*KEY_W-1:0] s1_rd_key;
  input wire [NB-1:0] s1_wr_v;
  input wire [NB*KEY_W-1:0] s1_wr_key;
  input wire [NB-1:0] s1_col_rd_hit;
  input wire [NB-1:0] s1_col_wr_hit;
  input wire [NB-1:0] s1_col_miss;

  // Classify each phase
  wire [CHN_CD_W-1:0] cd0 = sch_cd[0+:CHN_CD_W];
  wire [CHN_CD_W-1:0] cd1 = sch_cd[CHN_CD_W+:CHN_CD_W];
  wire [1:0] valid = {cd1[CHN_CD_V], cd0[CHN_CD_V]};
  wire [CHN_CMD_W-1:0] cmd0 = cd0[CHN_CD_CMD+:CHN_CMD_W];
  wire [CHN_CMD_W-1:0] cmd1 = cd1[CHN_CD_CMD+:CHN_CMD_W];
  wire [CHN_BANK_W-1:0] bank0 = cd0[CHN_CD_BANK+:CHN_BANK_W];
  wire [CHN_BANK_W-1:0] bank1 = cd1[CHN_CD_BANK+:CHN_BANK_W];

  function automatic is_column(input [CHN_CMD_W-1:0] cmd);
    is_column = (cmd == CHN_CMD_RD) || (cmd == CHN_CMD_WR) || (cmd == CHN_CMD_CASWS);
  endfunction

  function automatic is_bank_row(input [CHN_CMD_W-1:0] cmd);
    is_bank_row = (cmd == CHN_CMD_ACT) || (cmd == CHN_CMD_PRE) || (cmd == CHN_CMD_REFPB) ||
        (cmd == CHN_CMD_RFMPB);
  endfunction

  wire [1:0] col = {valid[1] & is_column(cmd1), valid[0] & is_column(cmd0)};
  wire [1:0] rdwr = {
    valid[1] & (cmd1 == CHN_CMD_RD || cmd1 == CHN_CMD_WR),
    valid[0] & (cmd0 == CHN_CMD_RD || cmd0 == CHN_CMD_WR)
  };
  wire [1:0] row = valid & ~col;
  wire [1:0] bank_row = {valid[1] & is_bank_row(cmd1), valid[0] & is_bank_row(cmd0)};
  wire [1:0] alone = row & ~bank_row;
  wire [1:0] act = {valid[1] & (cmd1 == CHN_CMD_ACT), valid[0] & (cmd0 == CHN_CMD_ACT)};
  wire [1:0] rd = {valid[1] & (cmd1 == CHN_CMD_RD), valid[0] & (cmd0 == CHN_CMD_RD)};

  // Track the second half of an ACT spilled into the next CK, which is the next cycle at 6400
  // and 3200 and, past a cycle without a command slot, the one after at 1600
  reg spill_q;
  reg spill_late_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_q <= 1'b0;
      spill_late_q <= 1'b0;
    end else begin
      spill_q <= act[1] | (act[0] & ~tm_phase_mask[1]);
      spill_late_q <= spill_q & ~tm_phase_mask[0];
    end
  end

  a_one_column :
  assert property (@(posedge clk) disable iff (!rst_n) col != 2'b11)
  else $error("sched: two column commands in one cycle");

  a_one_row :
  assert property (@(posedge clk) disable iff (!rst_n) row != 2'b11)
  else $error("sched: two row or maintenance commands in one cycle");

  a_pair_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rdwr[0] && bank_row[1]) || (rdwr[1] && bank_row[0]) |-> bank0 != bank1)
  else $error("sched: row command to the column command's bank %0d", bank0);

  a_alone :
  assert property (@(posedge clk) disable iff (!rst_n) alone != 2'b00 |-> col == 2'b00)
  else $error("sched: all-bank or mode-register command with a column command");

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) upd_hold |-> valid == 2'b00)
  else $error("sched: command issued under an update hold");

  a_pwr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pwr_hold |-> (valid == 2'b00) || (seq_req_ready && $onehot(
      valid
  )))
  else $error("sched: command other than the sequencer's issued under a power hold");

  a_seq_no_act :
  assert property (@(posedge clk) disable iff (!rst_n) seq_req_valid |-> act == 2'b00 ||
    (seq_req_ready && $onehot(
      valid
  )))
  else $error("sched: ACT issued while a sequencer request waits");

  a_phase_mask :
  assert property (@(posedge clk) disable iff (!rst_n) (valid & ~tm_phase_mask) == 2'b00)
  else $error("sched: command on a phase the rate does not allow");

  // SRX and ZQLATCH of a switch issue after the PHY has relocked to the target rate, where
  // phase 1 may carry no CK edge
  a_exit_first_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid[1] |-> (cmd1 != CHN_CMD_SRX) && (cmd1 != CHN_CMD_ZQLATCH))
  else $error("sched: SRX or ZQLATCH on phase 1");

  a_act_two_phase :
  assert property (@(posedge clk) disable iff (!rst_n) (act[0] && tm_phase_mask[1]) |-> !valid[1])
  else $error("sched: command on the second phase of an ACT");

  a_act_spill :
  assert property (@(posedge clk) disable iff (!rst_n) (spill_q || spill_late_q) |-> !valid[0])
  else $error("sched: command on the slot of a spilled ACT");

  // A read held in the issue register has not taken its line yet, so a read is picked only
  // while one line is left beside it
  a_rd_rrb :
  assert property (@(posedge clk) disable iff (!rst_n) rd != 2'b00 |-> (held_rd ? rrb_avail2 : rrb_avail))
  else $error("sched: read picked without read return space");

  // The issue register holds the previous cycle's pick
  a_issue_register :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 iss_cd == $past(sch_cd))
  else $error("sched: issue register differs from the previous pick");

  // No bank command of the pick goes to a bank held in the issue register or held in the cycle
  // before, whose stage-1 candidates are stale
  function automatic logic [NB-1:0] banks_of(input [2*CHN_CD_W-1:0] cds);
    logic [NB-1:0] m;
    logic [CHN_CD_W-1:0] cd;
    m = '0;
    for (int q = 0; q < 2; q++) begin
      cd = cds[q*CHN_CD_W+:CHN_CD_W];
      if (cd[CHN_CD_V]) begin
        if (cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_PREA) m = '1;
        else if (is_bank_row(
                cd[CHN_CD_CMD+:CHN_CMD_W]
            ) || cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_RD || cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_WR)
          m[cd[CHN_CD_BANK+:CHN_BANK_W]] = 1'b1;
      end
    end
    return m;
  endfunction

  logic [NB-1:0] held_before_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_before_q <= '0;
    else held_before_q <= banks_of(iss_cd);
  end

  // ACT, RD and WR come from stage 1 alone; a maintenance PRE or refresh is checked by timing
  function automatic logic [NB-1:0] stage1_banks(input [2*CHN_CD_W-1:0] cds);
    logic [NB-1:0] m;
    logic [CHN_CD_W-1:0] cd;
    m = '0;
    for (int q = 0; q < 2; q++) begin
      cd = cds[q*CHN_CD_W+:CHN_CD_W];
      if (cd[CHN_CD_V] && (cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_ACT ||
                           cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_RD || cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_WR))
        m[cd[CHN_CD_BANK+:CHN_BANK_W]] = 1'b1;
    end
    return m;
  endfunction

  wire [NB-1:0] pick_banks = stage1_banks(sch_cd);
  wire [NB-1:0] stale_banks = banks_of(iss_cd) | held_before_q;

  a_stale_bank :
  assert property (@(posedge clk) disable iff (!rst_n) (pick_banks & stale_banks) == '0)
  else $error("sched: command picked to a bank held in the issue register or the cycle before");

  a_wck_synced :
  assert property (@(posedge clk) disable iff (!rst_n) rdwr != 2'b00 |-> tm_wck_synced)
  else $error("sched: RD or WR issued before WCK sync");

  a_active_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_iss_rd_en |-> copy_rd_valid[active_sel*RQ+sch_iss_rd_slot])
  else $error("sched: read issued that is not in the active copy");

  a_active_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_iss_wr_en |-> copy_wr_valid[active_sel*WQ+sch_iss_wr_slot])
  else $error("sched: write issued that is not in the active copy");

  a_take_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rd_issue, wr_issue}
  ) && ((rd_issue != '0) == sch_iss_rd_en) && ((wr_issue != '0) == sch_iss_wr_en))
  else $error("sched: token takes do not match the issued command");

  // Take the page-hit bit of each bank's read and write candidate
  logic [NB-1:0] rd_hit;
  logic [NB-1:0] wr_hit;
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      rd_hit[b] = s1_rd_key[b*KEY_W+K_HIT];
      wr_hit[b] = s1_wr_key[b*KEY_W+K_HIT];
    end
  end

  // Stage 1 registers the batch direction's candidates by the direction that stage 2 takes in
  // the same edge, so they must equal the read or write candidates of that direction
  a_batch_candidates :
  assert property (@(posedge clk) disable iff (!rst_n) s1_fresh |->
    (s1_col_rd_hit == ({NB{~batch_wr}} & s1_rd_v & rd_hit)) &&
    (s1_col_wr_hit == ({NB{batch_wr}} & s1_wr_v & wr_hit)) &&
    (s1_col_miss == (batch_wr ? (s1_wr_v & ~wr_hit) : (s1_rd_v & ~rd_hit))))
  else $error("sched: stage-1 candidates differ from those of the batch direction");

  // A refresh request may leave the scheduler clock off only while its timing refuses it on
  // every phase of the cycle, so the gate never hides a command that the pick would fire
  wire [CHN_CMD_W-1:0] ref_cmd = ref_req_cd[CHN_CD_CMD+:CHN_CMD_W];
  wire [$clog2(NB)-1:0] ref_bank = ref_req_cd[CHN_CD_BANK+:$clog2(NB)];

  logic [1:0] ref_phases_ok;
  always_comb begin
    case (ref_cmd)
      CHN_CMD_PRE: ref_phases_ok = {tm_pre_ok[NB+ref_bank], tm_pre_ok[ref_bank]};
      CHN_CMD_REFPB: ref_phases_ok = {tm_refpb_ok[NB+ref_bank], tm_refpb_ok[ref_bank]};
      CHN_CMD_RFMPB: ref_phases_ok = {tm_rfm_ok[NB+ref_bank], tm_rfm_ok[ref_bank]};
      CHN_CMD_PREA, CHN_CMD_REFAB:
      ref_phases_ok = {tm_cmd_ok[CHN_NUM_CMDS+ref_cmd], tm_cmd_ok[ref_cmd]};
      default: ref_phases_ok = 2'b11;
    endcase
  end

  wire ref_timed = (ref_cmd == CHN_CMD_PRE) || (ref_cmd == CHN_CMD_PREA) ||
      (ref_cmd == CHN_CMD_REFPB) || (ref_cmd == CHN_CMD_REFAB) || (ref_cmd == CHN_CMD_RFMPB);

  a_ref_gate_open :
  assert property (@(posedge clk) disable iff (!rst_n) (ref_req_valid && !ref_wait) |-> sched_en)
  else $error("sched: scheduler clock off with a refresh request that can issue");

  a_ref_wait_timed :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_wait |-> (ref_req_valid && ref_timed && (ref_phases_ok & tm_phase_mask) == 2'b00))
  else
    $error(
        "sched: refresh command %0d to bank %0d marked waiting with its timing ready on phases %b",
        $sampled(
            ref_cmd
        ),
        $sampled(
            ref_bank
        ),
        $sampled(
            ref_phases_ok & tm_phase_mask
        )
    );

  a_ref_wait_fire :
  assert property (@(posedge clk) disable iff (!rst_n) ref_wait |-> !ref_req_ready)
  else $error("sched: refresh request fired while marked waiting");

endmodule

bind chn_cmdq chn_sched_chk #(
    .NUM_PORTS(NUM_PORTS),
    .RQ_DEPTH (RQ_DEPTH),
    .WQ_DEPTH (WQ_DEPTH),
    .NUM_BANKS(NUM_BANKS)
) u_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sch_cd(u_sched.pick_cd),
    .pwr_hold(pwr_hold),
    .upd_hold(upd_hold),
    .seq_req_valid(seq_req_valid),
    .seq_req_ready(seq_req_ready),
    .ref_req_valid(ref_req_valid),
    .ref_req_cd(ref_req_cd),
    .ref_req_ready(ref_req_ready),
    .ref_wait(ref_wait),
    .sched_en(sched_en),
    .tm_pre_ok(tm_pre_ok),
    .tm_refpb_ok(tm_refpb_ok),
    .tm_rfm_ok(tm_rfm_ok),
    .tm_cmd_ok(tm_cmd_ok),
    .tm_phase_mask(tm_phase_mask),
    .tm_wck_synced(tm_wck_synced),
    .rrb_avail(rrb_avail),
    .rrb_avail2(rrb_avail2),
    .iss_cd(sch_cd),
    .held_rd(sch_iss_rd_en),
    .active_sel(active_sel_q),
    .sch_iss_rd_en(u_sched.pick_rd_en),
    .sch_iss_rd_slot(u_sched.pick_rd_slot),
    .sch_iss_wr_en(u_sched.pick_wr_en),
    .sch_iss_wr_slot(u_sched.pick_wr_slot),
    .copy_rd_valid(copy_rd_valid),
    .copy_wr_valid(copy_wr_valid),
    .rd_issue(u_sched.pick_rd_issue),
    .wr_issue(u_sched.pick_wr_issue),
    .batch_wr(u_sched.batch_wr_q),
    .s1_fresh(s1_fresh),
    .s1_rd_v(s1_rd_v),
    .s1_rd_key(s1_rd_key),
    .s1_wr_v(s1_wr_v),
    .s1_wr_key(s1_wr_key),
    .s1_col_rd_hit(s1_col_rd_hit),
    .s1_col_wr_hit(s1_col_wr_hit),
    .s1_col_miss(s1_col_miss)
);
