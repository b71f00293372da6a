// Scheduler stage 2, batch control

module chn_sched #(
    parameter integer NUM_PORTS = 6,
    parameter integer RQ_DEPTH  = 64,
    parameter integer WQ_DEPTH  = 32,
    parameter integer NUM_BANKS = 16
) (
    clk,
    rst_n,
    cfg_sched,
    sw_armed,
    active_sel,
    sched_en,
    s1_fresh,
    s1_rd_v,
    s1_rd_slot,
    s1_rd_key,
    s1_rd_row,
    s1_rd_col,
    s1_rd_bl16,
    s1_rd_half,
    s1_rd_port,
    s1_rd_tag,
    s1_wr_v,
    s1_wr_slot,
    s1_wr_key,
    s1_wr_row,
    s1_wr_col,
    s1_wr_bl16,
    s1_wr_half,
    s1_wr_port,
    s1_multi_hit,
    s1_bank_busy,
    s1_col_rd_hit,
    s1_col_wr_hit,
    s1_col_miss,
    s1_col_open,
    s1_col_rank,
    s1_prep_want,
    s1_prep_rank,
    s1_rd_elig,
    s1_wr_elig,
    s1_rd_pri,
    s1_wr_pri,
    seq_req_valid,
    seq_req_cd,
    seq_req_ready,
    ref_req_valid,
    ref_req_cd,
    ref_req_ready,
    osc_req_valid,
    osc_req_cd,
    osc_req_ready,
    ref_block_act,
    ref_block_col,
    pwr_hold,
    upd_hold,
    tm_act_ok,
    tm_rd_ok,
    tm_wr_ok,
    tm_pre_ok,
    tm_refpb_ok,
    tm_rfm_ok,
    tm_cmd_ok,
    tm_bank_open,
    tm_phase_mask,
    tm_wck_synced,
    rrb_avail,
    rrb_avail2,
    sch_cd,
    iss_rd_en,
    iss_rd_slot,
    iss_wr_en,
    iss_wr_slot,
    rd_issue,
    wr_issue,
    batch_wr_next,
    iss_busy
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NB = NUM_BANKS;
  localparam integer NB_IDX_W = (NB > 1) ? $clog2(NB) : 1;
  localparam integer RQ_IDX_W = $clog2(RQ_DEPTH);
  localparam integer WQ_IDX_W = $clog2(WQ_DEPTH);
  localparam integer AGE_W = CHN_CP_AGE_W;
  localparam integer KEY_W = AGE_W + 4;
  localparam integer K_HIT = AGE_W;
  localparam integer BUCKET_W = 4;
  localparam integer RANK_W = 3 + BUCKET_W;
  localparam integer RCNT_W = $clog2(RQ_DEPTH + 1);
  localparam integer WCNT_W = CHN_CS_WM_W + 1;
  localparam integer LEN_W = CHN_CS_BATCH_W;
  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};
  localparam integer STALL_W = 5;
  localparam [STALL_W-1:0] STALL_MAX = {STALL_W{1'b1}};
  localparam integer BLOCK_W = 3;
  localparam [BLOCK_W-1:0] TAIL_STALL = 3;
  localparam [LEN_W-1:0] PREP_TAIL = 4;
  localparam [RCNT_W-1:0] PREP_TAIL_RD = 4;
  localparam [WCNT_W-1:0] PREP_TAIL_WR = 4;

  input wire clk;
  input wire rst_n;
  input wire [CHN_CS_W-1:0] cfg_sched;
  input wire sw_armed;
  input wire active_sel;
  input wire sched_en;
  input wire s1_fresh;
  input wire [NB-1:0] s1_rd_v;
  input wire [NB*RQ_IDX_W-1:0] s1_rd_slot;
  input wire [NB*KEY_W-1:0] s1_rd_key;
  input wire [NB*CHN_ROW_W-1:0] s1_rd_row;
  input wire [NB*CHN_COL_W-1:0] s1_rd_col;
  input wire [NB-1:0] s1_rd_bl16;
  input wire [NB-1:0] s1_rd_half;
  input wire [NB*CHN_PORT_W-1:0] s1_rd_port;
  input wire [NB*CHN_ROB_SLOT_W-1:0] s1_rd_tag;
  input wire [NB-1:0] s1_wr_v;
  input wire [NB*WQ_IDX_W-1:0] s1_wr_slot;
  input wire [NB*KEY_W-1:0] s1_wr_key;
  input wire [NB*CHN_ROW_W-1:0] s1_wr_row;
  input wire [NB*CHN_COL_W-1:0] s1_wr_col;
  input wire [NB-1:0] s1_wr_bl16;
  input wire [NB-1:0] s1_wr_half;
  input wire [NB*CHN_PORT_W-1:0] s1_wr_port;
  input wire [NB-1:0] s1_multi_hit;
  input wire [NB-1:0] s1_bank_busy;
  input wire [NB-1:0] s1_col_rd_hit;
  input wire [NB-1:0] s1_col_wr_hit;
  input wire [NB-1:0] s1_col_miss;
  input wire [NB-1:0] s1_col_open;
  input wire [NB*RANK_W-1:0] s1_col_rank;
  input wire [NB-1:0] s1_prep_want;
  input wire [NB*RANK_W-1:0] s1_prep_rank;
  input wire [RCNT_W-1:0] s1_rd_elig;
  input wire [WCNT_W-1:0] s1_wr_elig;
  input wire s1_rd_pri;
  input wire s1_wr_pri;
  input wire seq_req_valid;
  input wire [CHN_CD_W-1:0] seq_req_cd;
  output wire seq_req_ready;
  input wire ref_req_valid;
  input wire [CHN_CD_W-1:0] ref_req_cd;
  output wire ref_req_ready;
  input wire osc_req_valid;
  input wire [CHN_CD_W-1:0] osc_req_cd;
  output wire osc_req_ready;
  input wire [NB-1:0] ref_block_act;
  input wire [NB-1:0] ref_block_col;
  input wire pwr_hold;
  input wire upd_hold;
  input wire [2*NB-1:0] tm_act_ok;
  input wire [2*NB-1:0] tm_rd_ok;
  input wire [2*NB-1:0] tm_wr_ok;
  input wire [2*NB-1:0] tm_pre_ok;
  input wire [2*NB-1:0] tm_refpb_ok;
  input wire [2*NB-1:0] tm_rfm_ok;
  input wire [2*CHN_NUM_CMDS-1:0] tm_cmd_ok;
  input wire [NB-1:0] tm_bank_open;
  input wire [1:0] tm_phase_mask;
  input wire tm_wck_synced;
  input wire rrb_avail;
  input wire rrb_avail2;
  output reg [2*CHN_CD_W-1:0] sch_cd;
  output reg iss_rd_en;
  output reg [RQ_IDX_W-1:0] iss_rd_slot;
  output reg iss_wr_en;
  output reg [WQ_IDX_W-1:0] iss_wr_slot;
  output reg [NUM_PORTS-1:0] rd_issue;
  output reg [NUM_PORTS-1:0] wr_issue;
  output wire batch_wr_next;
  output wire iss_busy;

  integer b;
  integer p;

  // State of the previous cycle
  reg spill_q;
  reg spill_new_q;
  reg [NB-1:0] touched_q;
  reg [NB-1:0] held_q;
  reg batch_wr_q;
  reg [LEN_W-1:0] batch_len_q;
  reg [STALL_W-1:0] batch_stall_q;
  reg [BLOCK_W-1:0] batch_block_q;
  reg [CHN_BG_W-1:0] last_bg_q;
  reg last_bg_v_q;
  reg prep_v_q;
  reg [NB-1:0] prep_oh_q;
  reg [CHN_ROW_W-1:0] prep_row_q;

  // Wires of the pick
  wire go;
  wire c_issue;
  wire [CHN_BG_W-1:0] c_bg;
  wire [NB-1:0] col_elig;
  wire [NB-1:0] row_none;
  wire spill_new;
  wire col_wr = batch_wr_q;
  wire [NB-1:0] batch_v = col_wr ? s1_wr_v : s1_rd_v;

  // Picks of this cycle, for the issue register
  wire [2*CHN_CD_W-1:0] pick_cd;
  wire pick_rd_en;
  wire [RQ_IDX_W-1:0] pick_rd_slot;
  wire pick_wr_en;
  wire [WQ_IDX_W-1:0] pick_wr_slot;
  wire [NUM_PORTS-1:0] pick_rd_issue;
  wire [NUM_PORTS-1:0] pick_wr_issue;

  // Stage-1 results are two cycles older than the command they would follow, so an entry or
  // bank held in the issue register or issued in the cycle before is left out of the pick
  wire [NB-1:0] stale = held_q | touched_q;

  // A read held in the register has not yet taken its return line
  wire rrb_ok = iss_rd_en ? rrb_avail2 : rrb_avail;

  // Global pick of the cycle
  chn_sched_global #(
      .NUM_PORTS(NUM_PORTS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .NUM_BANKS(NUM_BANKS)
  ) u_global (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_sched(cfg_sched),
      .sw_armed(sw_armed),
      .active_sel(active_sel),
      .sched_en(sched_en),
      .s1_fresh(s1_fresh),
      .s1_rd_slot(s1_rd_slot),
      .s1_rd_row(s1_rd_row),
      .s1_rd_col(s1_rd_col),
      .s1_rd_bl16(s1_rd_bl16),
      .s1_rd_half(s1_rd_half),
      .s1_rd_port(s1_rd_port),
      .s1_rd_tag(s1_rd_tag),
      .s1_wr_slot(s1_wr_slot),
      .s1_wr_row(s1_wr_row),
      .s1_wr_col(s1_wr_col),
      .s1_wr_bl16(s1_wr_bl16),
      .s1_wr_half(s1_wr_half),
      .s1_wr_port(s1_wr_port),
      .s1_multi_hit(s1_multi_hit),
      .s1_bank_busy(s1_bank_busy),
      .s1_col_rd_hit(s1_col_rd_hit),
      .s1_col_wr_hit(s1_col_wr_hit),
      .s1_col_miss(s1_col_miss),
      .s1_col_open(s1_col_open),
      .s1_col_rank(s1_col_rank),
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
      .ref_block_col(ref_block_col),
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
      .tm_phase_mask(tm_phase_mask),
      .tm_wck_synced(tm_wck_synced),
      .rrb_avail(rrb_ok),
      .spill_q(spill_q),
      .touched_q(stale),
      .batch_wr_q(batch_wr_q),
      .last_bg_q(last_bg_q),
      .last_bg_v_q(last_bg_v_q),
      .prep_v_q(prep_v_q),
      .prep_oh_q(prep_oh_q),
      .prep_row_q(prep_row_q),
      .sch_cd(pick_cd),
      .iss_rd_en(pick_rd_en),
      .iss_rd_slot(pick_rd_slot),
      .iss_wr_en(pick_wr_en),
      .iss_wr_slot(pick_wr_slot),
      .rd_issue(pick_rd_issue),
      .wr_issue(pick_wr_issue),
      .go(go),
      .c_issue(c_issue),
      .c_bg(c_bg),
      .col_elig(col_elig),
      .row_none(row_none),
      .spill_new(spill_new)
  );

  // Banks of the picked commands, which the issue register holds in the next cycle
  reg [NB-1:0] touched_d;
  reg [CHN_CD_W-1:0] cd_tmp;
  reg [CHN_CMD_W-1:0] cmd_tmp;

  always @(*) begin
    touched_d = {NB{1'b0}};
    cd_tmp = {CHN_CD_W{1'b0}};
    cmd_tmp = CHN_CMD_NOP;
    for (p = 0; p < 2; p = p + 1) begin
      cd_tmp  = pick_cd[p*CHN_CD_W+:CHN_CD_W];
      cmd_tmp = cd_tmp[CHN_CD_CMD+:CHN_CMD_W];
      if (cd_tmp[CHN_CD_V]) begin
        if (cmd_tmp == CHN_CMD_PREA) begin
          touched_d = {NB{1'b1}};
        end else if ((cmd_tmp == CHN_CMD_ACT) || (cmd_tmp == CHN_CMD_PRE) ||
                     (cmd_tmp == CHN_CMD_RD) || (cmd_tmp == CHN_CMD_WR) ||
                     (cmd_tmp == CHN_CMD_REFPB) || (cmd_tmp == CHN_CMD_RFMPB)) begin
          touched_d[cd_tmp[CHN_CD_BANK+:NB_IDX_W]] = 1'b1;
        end
      end
    end
  end

  // Batch direction
  wire [RCNT_W-1:0] rd_elig = s1_fresh ? s1_rd_elig : {RCNT_W{1'b0}};
  wire [WCNT_W-1:0] wr_elig = s1_fresh ? s1_wr_elig : {WCNT_W{1'b0}};
  wire rd_pri = s1_fresh & s1_rd_pri;
  wire wr_pri = s1_fresh & s1_wr_pri;
  wire [CHN_CS_WM_W-1:0] wr_high = cfg_sched[CHN_CS_WR_HI+:CHN_CS_WM_W];
  wire [CHN_CS_WM_W-1:0] wr_low = cfg_sched[CHN_CS_WR_LO+:CHN_CS_WM_W];
  wire [LEN_W-1:0] rd_min = cfg_sched[CHN_CS_RD_MIN+:LEN_W];
  wire [LEN_W-1:0] rd_max = cfg_sched[CHN_CS_RD_MAX+:LEN_W];
  wire [LEN_W-1:0] wr_min = cfg_sched[CHN_CS_WR_MIN+:LEN_W];
  wire [LEN_W-1:0] wr_max = cfg_sched[CHN_CS_WR_MAX+:LEN_W];
  wire [LEN_W-1:0] len_next = (c_issue && (batch_len_q != LEN_MAX)) ?
      batch_len_q + {{(LEN_W - 1) {1'b0}}, 1'b1} : batch_len_q;

  // Candidates of the batch direction by row state, and the other direction's banks to prepare
  reg [NB-1:0] prep_want;
  reg [NB-1:0] batch_miss;
  reg [NB-1:0] batch_hit;

  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      prep_want[b] = s1_prep_want[b] & ~tm_bank_open[b] & ~ref_block_act[b] & s1_fresh & ~stale[b];
      batch_hit[b] = (col_wr ? s1_wr_key[b*KEY_W+K_HIT] : s1_rd_key[b*KEY_W+K_HIT]) &
          ~ref_block_col[b];
      batch_miss[b] = batch_v[b] & ~batch_hit[b];
    end
  end

  // A batch whose direction has issued nothing for a while gives way, because its entries
  // can wait on timing or a refresh for longer than the other direction should
  wire stalled = (batch_stall_q == STALL_MAX);

  // Past its minimum length a write batch whose writes can issue nothing, neither a column
  // nor a row command, for a few cycles gives way, because its last writes tend to wait on
  // row cycles in few banks while the reads could use the bus. A write whose row is open or
  // opening keeps the batch, because a turnaround costs more than the wait for tRCD. A switch
  // drain counts only writes that can issue, so that its last transfer is not a write held
  // back by bank cycles, which would lengthen the blackout.
  wire tail_idle = batch_wr_q & (batch_len_q >= wr_min) & (batch_block_q == TAIL_STALL);
  wire batch_waits = sw_armed ? (|col_elig) : (|(batch_v & batch_hit));
  wire blocked = go & ~batch_waits & ~(|row_none);

  wire to_write = ~batch_wr_q & (wr_elig != {WCNT_W{1'b0}}) &
      ((rd_elig == {RCNT_W{1'b0}}) | stalled | (batch_len_q >= rd_max) |
       ((batch_len_q >= rd_min) & ((wr_elig >= {1'b0, wr_high}) | (wr_pri & ~rd_pri))));
  wire to_read = batch_wr_q & (rd_elig != {RCNT_W{1'b0}}) &
      ((wr_elig == {WCNT_W{1'b0}}) | stalled | tail_idle | (batch_len_q >= wr_max) |
       ((batch_len_q >= wr_min) & ((wr_elig <= {1'b0, wr_low}) | (rd_pri & ~wr_pri))));

  // Choose the other direction's bank to prepare. The choice is registered and checked again
  // when it fires. It is made while the batch direction has no row work of its own, and in the
  // last part of a batch, where the next direction's rows pay off, but not in a switch drain.
  wire prep_found;
  wire [NB-1:0] prep_oh;

  /* verilator lint_off PINCONNECTEMPTY */
  chn_sched_pick #(
      .N(NB),
      .KEY_W(RANK_W),
      .IDX_W(NB_IDX_W),
      .FLAT(0)
  ) u_prep_pick (
      .valid(prep_want),
      .key(s1_prep_rank),
      .found(prep_found),
      .index(),
      .onehot(prep_oh),
      .best_key()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg [CHN_ROW_W-1:0] prep_row;

  always @(*) begin
    prep_row = {CHN_ROW_W{1'b0}};
    for (b = 0; b < NB; b = b + 1) begin
      prep_row = prep_row | ({CHN_ROW_W{prep_oh[b]}} & (col_wr ?
          s1_rd_row[b*CHN_ROW_W+:CHN_ROW_W] : s1_wr_row[b*CHN_ROW_W+:CHN_ROW_W]));
    end
  end

  // Last part of a batch
  wire [LEN_W:0] len_tail = {1'b0, batch_len_q} + {1'b0, PREP_TAIL};
  wire near_end = batch_wr_q ?
      ((len_tail >= {1'b0, wr_max}) | (wr_elig <= {1'b0, wr_low} + PREP_TAIL_WR)) :
      ((len_tail >= {1'b0, rd_max}) | (rd_elig <= PREP_TAIL_RD) |
       ((len_tail >= {1'b0, rd_min}) & (wr_elig >= {1'b0, wr_high})));
  wire prep_v = prep_found & (~(|batch_miss) | near_end) & ~(to_write | to_read) & ~sw_armed;

  // Stage 1 registers the candidates of the next cycle's batch direction
  assign batch_wr_next = batch_wr_q ^ (to_write | to_read);

  // Register the cycle's outcome
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_q <= 1'b0;
      spill_new_q <= 1'b0;
      touched_q <= {NB{1'b0}};
      held_q <= {NB{1'b0}};
      batch_wr_q <= 1'b0;
      batch_len_q <= {LEN_W{1'b0}};
      batch_stall_q <= {STALL_W{1'b0}};
      batch_block_q <= {BLOCK_W{1'b0}};
      last_bg_q <= {CHN_BG_W{1'b0}};
      last_bg_v_q <= 1'b0;
      prep_v_q <= 1'b0;
      prep_oh_q <= {NB{1'b0}};
      prep_row_q <= {CHN_ROW_W{1'b0}};
    end else begin
      prep_v_q <= prep_v;
      prep_oh_q <= prep_oh;
      prep_row_q <= prep_row;
      // Mark the slot of an ACT's second half, the next cycle at 6400 and 3200 and, past a
      // cycle without a slot, the one after at 1600. The mark must not wait for an open phase 0,
      // because at 1600 the timing engine closes that slot itself and the next one would be lost.
      spill_new_q <= spill_new;
      spill_q <= spill_new | (spill_new_q & ~tm_phase_mask[0]);
      held_q <= touched_d;
      touched_q <= held_q;
      if (to_write || to_read) begin
        batch_wr_q <= ~batch_wr_q;
        batch_len_q <= {LEN_W{1'b0}};
        batch_stall_q <= {STALL_W{1'b0}};
        batch_block_q <= {BLOCK_W{1'b0}};
      end else begin
        if (!blocked) begin
          batch_block_q <= {BLOCK_W{1'b0}};
        end else if (batch_block_q != TAIL_STALL) begin
          batch_block_q <= batch_block_q + {{(BLOCK_W - 1) {1'b0}}, 1'b1};
        end
        batch_len_q <= len_next;
        if (c_issue || !go) begin
          batch_stall_q <= {STALL_W{1'b0}};
        end else if (!stalled) begin
          batch_stall_q <= batch_stall_q + {{(STALL_W - 1) {1'b0}}, 1'b1};
        end
      end
      if (c_issue) begin
        last_bg_q   <= c_bg;
        last_bg_v_q <= 1'b1;
      end
    end
  end

  // Issue register. Every consumer takes the cycle's commands from it, none from the pick.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cd <= {2 * CHN_CD_W{1'b0}};
      iss_rd_en <= 1'b0;
      iss_rd_slot <= {RQ_IDX_W{1'b0}};
      iss_wr_en <= 1'b0;
      iss_wr_slot <= {WQ_IDX_W{1'b0}};
      rd_issue <= {NUM_PORTS{1'b0}};
      wr_issue <= {NUM_PORTS{1'b0}};
    end else begin
      sch_cd <= pick_cd;
      iss_rd_en <= pick_rd_en;
      iss_rd_slot <= pick_rd_slot;
      iss_wr_en <= pick_wr_en;
      iss_wr_slot <= pick_wr_slot;
      rd_issue <= pick_rd_issue;
      wr_issue <= pick_wr_issue;
    end
  end

  assign iss_busy = sch_cd[CHN_CD_V] | sch_cd[CHN_CD_W+CHN_CD_V];

endmodule
