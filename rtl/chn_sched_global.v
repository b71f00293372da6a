// Scheduler stage 2, global pick

module chn_sched_global #(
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
    s1_rd_slot,
    s1_rd_row,
    s1_rd_col,
    s1_rd_bl16,
    s1_rd_half,
    s1_rd_port,
    s1_rd_tag,
    s1_wr_slot,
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
    spill_q,
    touched_q,
    batch_wr_q,
    last_bg_q,
    last_bg_v_q,
    prep_v_q,
    prep_oh_q,
    prep_row_q,
    sch_cd,
    iss_rd_en,
    iss_rd_slot,
    iss_wr_en,
    iss_wr_slot,
    rd_issue,
    wr_issue,
    go,
    c_issue,
    c_bg,
    col_elig,
    row_none,
    spill_new
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NB = NUM_BANKS;
  localparam integer NB_IDX_W = (NB > 1) ? $clog2(NB) : 1;
  localparam integer RQ_IDX_W = $clog2(RQ_DEPTH);
  localparam integer WQ_IDX_W = $clog2(WQ_DEPTH);
  localparam integer BUCKET_W = 4;
  localparam integer RANK_W = 3 + BUCKET_W;

  input wire clk;
  input wire rst_n;
  input wire [CHN_CS_W-1:0] cfg_sched;
  input wire sw_armed;
  input wire active_sel;
  input wire sched_en;
  input wire s1_fresh;
  input wire [NB*RQ_IDX_W-1:0] s1_rd_slot;
  input wire [NB*CHN_ROW_W-1:0] s1_rd_row;
  input wire [NB*CHN_COL_W-1:0] s1_rd_col;
  input wire [NB-1:0] s1_rd_bl16;
  input wire [NB-1:0] s1_rd_half;
  input wire [NB*CHN_PORT_W-1:0] s1_rd_port;
  input wire [NB*CHN_ROB_SLOT_W-1:0] s1_rd_tag;
  input wire [NB*WQ_IDX_W-1:0] s1_wr_slot;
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
  input wire spill_q;
  input wire [NB-1:0] touched_q;
  input wire batch_wr_q;
  input wire [CHN_BG_W-1:0] last_bg_q;
  input wire last_bg_v_q;
  input wire prep_v_q;
  input wire [NB-1:0] prep_oh_q;
  input wire [CHN_ROW_W-1:0] prep_row_q;
  output reg [2*CHN_CD_W-1:0] sch_cd;
  output wire iss_rd_en;
  output wire [RQ_IDX_W-1:0] iss_rd_slot;
  output wire iss_wr_en;
  output wire [WQ_IDX_W-1:0] iss_wr_slot;
  output wire [NUM_PORTS-1:0] rd_issue;
  output wire [NUM_PORTS-1:0] wr_issue;
  output wire go;
  output wire c_issue;
  output wire [CHN_BG_W-1:0] c_bg;
  output reg [NB-1:0] col_elig;
  output wire [NB-1:0] row_none;
  output wire spill_new;

  integer b;

  // Command slots of this cycle
  wire two_phase = tm_phase_mask[1];
  wire [1:0] free = tm_phase_mask & {1'b1, ~spill_q};
  assign go = sched_en & ~pwr_hold & ~upd_hold;
  wire close_policy = cfg_sched[CHN_CS_CLOSE_PAGE] | sw_armed;
  wire bg_interleave = cfg_sched[CHN_CS_BG_INTERLEAVE];

  // Pick the maintenance request by source priority
  wire osc_pass;
  wire ref_first = ref_req_valid & ~osc_pass;
  wire [CHN_CD_W-1:0] m_cd = seq_req_valid ? seq_req_cd : ref_first ? ref_req_cd : osc_req_cd;
  wire [CHN_CMD_W-1:0] m_cmd = m_cd[CHN_CD_CMD+:CHN_CMD_W];
  wire [NB_IDX_W-1:0] m_bank = m_cd[CHN_CD_BANK+:NB_IDX_W];
  wire m_is_pre = (m_cmd == CHN_CMD_PRE);
  wire m_is_refpb = (m_cmd == CHN_CMD_REFPB);
  wire m_is_rfm = (m_cmd == CHN_CMD_RFMPB);
  wire m_bank_type = m_is_pre | m_is_refpb | m_is_rfm;
  wire [NB-1:0] pre_ok0 = tm_pre_ok[0+:NB];
  wire [NB-1:0] pre_ok1 = tm_pre_ok[NB+:NB];
  wire [NB-1:0] refpb_ok0 = tm_refpb_ok[0+:NB];
  wire [NB-1:0] refpb_ok1 = tm_refpb_ok[NB+:NB];
  wire [NB-1:0] rfm_ok0 = tm_rfm_ok[0+:NB];
  wire [NB-1:0] rfm_ok1 = tm_rfm_ok[NB+:NB];
  localparam integer CMD_SPAN = 1 << CHN_CMD_W;
  wire [CMD_SPAN-1:0] cmd_ok0 = {{(CMD_SPAN - CHN_NUM_CMDS) {1'b0}}, tm_cmd_ok[0+:CHN_NUM_CMDS]};
  wire [CMD_SPAN-1:0] cmd_ok1 = {
    {(CMD_SPAN - CHN_NUM_CMDS) {1'b0}}, tm_cmd_ok[CHN_NUM_CMDS+:CHN_NUM_CMDS]
  };
  // Look up each source's readiness before the priority select, which keeps the table
  // reads off the path through the select
  wire [3*CHN_CMD_W-1:0] src_cmd = {
    osc_req_cd[CHN_CD_CMD+:CHN_CMD_W],
    ref_req_cd[CHN_CD_CMD+:CHN_CMD_W],
    seq_req_cd[CHN_CD_CMD+:CHN_CMD_W]
  };
  wire [3*NB_IDX_W-1:0] src_bank = {
    osc_req_cd[CHN_CD_BANK+:NB_IDX_W],
    ref_req_cd[CHN_CD_BANK+:NB_IDX_W],
    seq_req_cd[CHN_CD_BANK+:NB_IDX_W]
  };
  wire [5:0] src_ok;

  genvar s;
  generate
    for (s = 0; s < 3; s = s + 1) begin : g_src_ok
      wire [CHN_CMD_W-1:0] cmd = src_cmd[s*CHN_CMD_W+:CHN_CMD_W];
      wire [ NB_IDX_W-1:0] bank = src_bank[s*NB_IDX_W+:NB_IDX_W];
      assign src_ok[2*s+:2] = (cmd == CHN_CMD_PRE) ? {pre_ok1[bank], pre_ok0[bank]} :
          (cmd == CHN_CMD_REFPB) ? {refpb_ok1[bank], refpb_ok0[bank]} :
          (cmd == CHN_CMD_RFMPB) ? {rfm_ok1[bank], rfm_ok0[bank]} :
          {cmd_ok1[cmd], cmd_ok0[cmd]};
    end
  endgenerate

  // Keep the sequencer's SRX and ZQLATCH on phase 0. A switch issues them after the PHY has
  // relocked, while the timing engine still offers the old rate's phases until the swap.
  wire [CHN_CMD_W-1:0] seq_cmd = seq_req_cd[CHN_CD_CMD+:CHN_CMD_W];
  wire seq_first_phase = (seq_cmd == CHN_CMD_SRX) | (seq_cmd == CHN_CMD_ZQLATCH);
  wire [1:0] seq_free = free & {~seq_first_phase, 1'b1};

  // An oscillator command takes the slot of a refresh request that cannot issue in this cycle
  wire [1:0] seq_ok = src_ok[1:0] & seq_free;
  wire [1:0] ref_ok = src_ok[3:2] & free;
  wire [1:0] osc_ok = src_ok[5:4] & free;
  assign osc_pass = osc_req_valid & ~(|ref_ok) & (|osc_ok);
  wire m_ok0 = seq_req_valid ? seq_ok[0] : ref_first ? ref_ok[0] : osc_ok[0];

  // The sequencer issues while it owns the power state, so pwr_hold does not stop it. Whether a
  // maintenance command fires is found without the source select, which is later.
  wire m_go = sched_en & ~upd_hold & (seq_req_valid | ~pwr_hold);
  wire m_fire = m_go & (seq_req_valid ? (|seq_ok) :
      ((ref_req_valid & (|ref_ok)) | (osc_req_valid & (|osc_ok))));
  wire m_phase = ~m_ok0;
  wire [1:0] m_phase_oh = m_fire ? (m_ok0 ? 2'b01 : 2'b10) : 2'b00;

  // Bank group of each bank
  wire [NB*CHN_BG_W-1:0] bank_bg;
  genvar g;
  generate
    for (g = 0; g < NB; g = g + 1) begin : g_bank_bg
      localparam integer BANK_GROUP = g >> CHN_BA_W;
      assign bank_bg[g*CHN_BG_W+:CHN_BG_W] = BANK_GROUP[CHN_BG_W-1:0];
    end
  endgenerate

  // Candidates of the batch direction. Stage 1 has selected them by the direction of this cycle
  // and marks a page hit by its direction, so the direction register reaches only the command
  // fields and the issue outputs.
  wire col_wr = batch_wr_q;
  wire [NB-1:0] col_v = s1_col_rd_hit | s1_col_wr_hit | s1_col_miss;
  wire [NB-1:0] col_miss = s1_col_miss & ~touched_q;
  reg [NB-1:0] pick_elig;
  reg [NB-1:0] col_ready;
  reg [NB-1:0] col_ok0;
  reg [NB-1:0] col_ok1;
  reg [NB-1:0] bg_other;
  reg base_ok;

  // The picks run without the freshness term, which reaches every bank, and the fire signals
  // take it at their end instead. The picked fields are don't-care while nothing fires.
  always @(*) begin
    base_ok = 1'b0;
    for (b = 0; b < NB; b = b + 1) begin
      base_ok = ((s1_col_rd_hit[b] & rrb_avail) | s1_col_wr_hit[b]) & ~touched_q[b] &
          ~ref_block_col[b];
      col_ok0[b] = free[0] & ((s1_col_rd_hit[b] & tm_rd_ok[b]) | (s1_col_wr_hit[b] & tm_wr_ok[b]));
      col_ok1[b] = free[1] &
          ((s1_col_rd_hit[b] & tm_rd_ok[NB+b]) | (s1_col_wr_hit[b] & tm_wr_ok[NB+b]));
      pick_elig[b] = base_ok & (~tm_wck_synced | col_ok0[b] | col_ok1[b]);
      col_elig[b] = pick_elig[b] & s1_fresh;
      col_ready[b] = base_ok & ((s1_col_rd_hit[b] & (tm_rd_ok[b] | tm_rd_ok[NB+b])) |
          (s1_col_wr_hit[b] & (tm_wr_ok[b] | tm_wr_ok[NB+b])));
      bg_other[b] = bg_interleave & last_bg_v_q & (bank_bg[b*CHN_BG_W+:CHN_BG_W] != last_bg_q);
    end
  end

  // A second bank group with a ready column command can take the next cycle's slot of the
  // same phase, which pairs the halves of two BL32 bursts on the data bus
  localparam integer NBG = (NB + (1 << CHN_BA_W) - 1) >> CHN_BA_W;
  reg [NBG-1:0] bg_ready;
  reg pair_next;
  integer k;

  always @(*) begin
    bg_ready  = {NBG{1'b0}};
    pair_next = 1'b0;
    for (b = 0; b < NB; b = b + 1) begin
      bg_ready[b>>CHN_BA_W] = bg_ready[b>>CHN_BA_W] | col_ready[b];
    end
    for (b = 0; b < NBG; b = b + 1) begin
      for (k = b + 1; k < NBG; k = k + 1) begin
        pair_next = pair_next | (bg_ready[b] & bg_ready[k]);
      end
    end
  end

  // Order the banks pairwise for the column and the row command. Ties go to the lower bank. A
  // row miss ranks above an idle open bank. The rank compares are made on the stage-1 registers
  // alone, so that the bank-group preference and the miss flags join the order only at its end.
  wire [NB*NB-1:0] col_beats;
  wire [NB*NB-1:0] row_beats;

  genvar i;
  genvar j;
  generate
    for (i = 0; i < NB; i = i + 1) begin : g_order
      assign col_beats[i*NB+i] = 1'b1;
      assign row_beats[i*NB+i] = 1'b1;
      for (j = i + 1; j < NB; j = j + 1) begin : g_pair
        wire [RANK_W-1:0] rank_i = s1_col_rank[i*RANK_W+:RANK_W];
        wire [RANK_W-1:0] rank_j = s1_col_rank[j*RANK_W+:RANK_W];
        wire high_above = rank_i[RANK_W-1-:3] > rank_j[RANK_W-1-:3];
        wire high_same = rank_i[RANK_W-1-:3] == rank_j[RANK_W-1-:3];
        wire low_first = rank_i[BUCKET_W-1:0] >= rank_j[BUCKET_W-1:0];
        wire rank_first = high_above | (high_same & low_first);
        wire col_first = high_above | (high_same & ((bg_other[i] & ~bg_other[j]) |
            (~(bg_other[i] ^ bg_other[j]) & low_first)));
        wire row_first = col_miss[i] ? (rank_first | ~col_miss[j]) : ~col_miss[j];
        assign col_beats[i*NB+j] = col_first;
        assign col_beats[j*NB+i] = ~col_first;
        assign row_beats[i*NB+j] = row_first;
        assign row_beats[j*NB+i] = ~row_first;
      end
    end
  endgenerate

  // Pick the column command's bank
  wire [NB-1:0] c_oh;
  reg [NB_IDX_W-1:0] c_bank;

  generate
    for (i = 0; i < NB; i = i + 1) begin : g_col_win
      assign c_oh[i] = pick_elig[i] & (&(col_beats[i*NB+:NB] | ~pick_elig));
    end
  endgenerate

  always @(*) begin
    c_bank = {NB_IDX_W{1'b0}};
    for (b = 0; b < NB; b = b + 1) begin
      c_bank = c_bank | ({NB_IDX_W{c_oh[b]}} & b[NB_IDX_W-1:0]);
    end
  end

  // Read the picked bank's fields through one-hot selects
  reg [CHN_ROW_W-1:0] c_row;
  reg [CHN_COL_W-1:0] c_col;
  reg c_bl16;
  reg c_half;
  reg c_multi_hit;
  reg [CHN_PORT_W-1:0] c_port;
  reg [WQ_IDX_W-1:0] c_wr_slot;
  reg [RQ_IDX_W-1:0] c_rd_slot;
  reg [CHN_ROB_SLOT_W-1:0] c_rd_tag;

  always @(*) begin
    c_row = {CHN_ROW_W{1'b0}};
    c_col = {CHN_COL_W{1'b0}};
    c_bl16 = 1'b0;
    c_half = 1'b0;
    c_multi_hit = 1'b0;
    c_port = {CHN_PORT_W{1'b0}};
    c_wr_slot = {WQ_IDX_W{1'b0}};
    c_rd_slot = {RQ_IDX_W{1'b0}};
    c_rd_tag = {CHN_ROB_SLOT_W{1'b0}};
    for (b = 0; b < NB; b = b + 1) begin
      c_row = c_row | ({CHN_ROW_W{c_oh[b]}} & (col_wr ? s1_wr_row[b*CHN_ROW_W+:CHN_ROW_W] :
          s1_rd_row[b*CHN_ROW_W+:CHN_ROW_W]));
      c_col = c_col | ({CHN_COL_W{c_oh[b]}} & (col_wr ? s1_wr_col[b*CHN_COL_W+:CHN_COL_W] :
          s1_rd_col[b*CHN_COL_W+:CHN_COL_W]));
      c_bl16 = c_bl16 | (c_oh[b] & (col_wr ? s1_wr_bl16[b] : s1_rd_bl16[b]));
      c_half = c_half | (c_oh[b] & (col_wr ? s1_wr_half[b] : s1_rd_half[b]));
      c_multi_hit = c_multi_hit | (c_oh[b] & s1_multi_hit[b]);
      c_port = c_port | ({CHN_PORT_W{c_oh[b]}} & (col_wr ?
          s1_wr_port[b*CHN_PORT_W+:CHN_PORT_W] : s1_rd_port[b*CHN_PORT_W+:CHN_PORT_W]));
      c_wr_slot = c_wr_slot | ({WQ_IDX_W{c_oh[b]}} & s1_wr_slot[b*WQ_IDX_W+:WQ_IDX_W]);
      c_rd_slot = c_rd_slot | ({RQ_IDX_W{c_oh[b]}} & s1_rd_slot[b*RQ_IDX_W+:RQ_IDX_W]);
      c_rd_tag = c_rd_tag | ({CHN_ROB_SLOT_W{c_oh[b]}} &
          s1_rd_tag[b*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W]);
    end
  end

  // Hold new column commands once a due maintenance MRR, of the oscillator or of MR4, has waited
  // OSC_WAIT cycles, until it has issued (both reads of an oscillator run). An MRR needs a cycle
  // without a column command and read timing in every bank group, which column traffic would
  // otherwise keep from it. The wait goes on under sequencer requests, whose commands go first,
  // because a run of them would otherwise restart it each time.
  localparam integer OSC_WAIT_W = 3;
  localparam [OSC_WAIT_W-1:0] OSC_WAIT = 7;
  reg [OSC_WAIT_W-1:0] osc_wait_q;
  wire osc_mrr_due = (osc_req_valid & (osc_req_cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_MRR)) |
      (ref_req_valid & (ref_req_cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_MRR));
  wire osc_col_hold = osc_mrr_due & (osc_wait_q == OSC_WAIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      osc_wait_q <= {OSC_WAIT_W{1'b0}};
    end else if (!osc_mrr_due) begin
      osc_wait_q <= {OSC_WAIT_W{1'b0}};
    end else if (!osc_col_hold) begin
      osc_wait_q <= osc_wait_q + {{(OSC_WAIT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Row candidates of the batch direction, and idle open banks
  reg [NB-1:0] want_act;
  reg [NB-1:0] want_pre;
  reg [NB-1:0] act0;
  reg [NB-1:0] row_c0;
  reg [NB-1:0] row_c1;
  reg [NB-1:0] row_ph1;
  reg [NB-1:0] row_any;

  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      want_act[b] = col_miss[b] & ~s1_col_open[b] & ~ref_block_act[b];
      want_pre[b] = (col_miss[b] & s1_col_open[b]) |
          (close_policy & tm_bank_open[b] & ~s1_bank_busy[b] & ~touched_q[b]);
      act0[b] = want_act[b] & tm_act_ok[b] & free[0];
      row_c0[b] = free[1] & ((want_act[b] & tm_act_ok[NB+b] & ~pair_next) |
          (want_pre[b] & tm_pre_ok[NB+b]));
      row_c1[b] = free[0] & want_pre[b] & tm_pre_ok[b];
      row_any[b] = act0[b] | row_c0[b] | row_c1[b];
      row_ph1[b] = ~(act0[b] | row_c1[b]);
    end
  end

  assign row_none = row_any & {NB{s1_fresh}};

  // Pick the row command's bank, once per placement of the column command
  wire rn_found = |row_any;
  wire r0_found = |row_c0;
  wire r1_found = |row_c1;
  wire [NB-1:0] rn_oh;
  wire [NB-1:0] r0_oh;
  wire [NB-1:0] r1_oh;

  generate
    for (i = 0; i < NB; i = i + 1) begin : g_row_win
      assign rn_oh[i] = row_any[i] & (&(row_beats[i*NB+:NB] | ~row_any));
      assign r0_oh[i] = row_c0[i] & (&(row_beats[i*NB+:NB] | ~row_c0));
      assign r1_oh[i] = row_c1[i] & (&(row_beats[i*NB+:NB] | ~row_c1));
    end
  endgenerate

  // Find for each bank whether its column command fires and on which phase, were it the
  // winner, beside the pick. The pick's one-hot then only selects these. A column command that
  // fits only on phase 1 gives way to an ACT on phase 0, because the ACT rate, not the column
  // slots, bounds bank-spread traffic. The pick gives way to a maintenance command on its bank,
  // or one that needs the cycle.
  wire [1:0] casws_ok = free & {cmd_ok1[CHN_CMD_CASWS], cmd_ok0[CHN_CMD_CASWS]};
  wire c_cas = ~tm_wck_synced;
  reg [NB-1:0] bank_ok0;
  reg [NB-1:0] bank_ok1;
  reg [NB-1:0] bank_fire;
  reg [NB-1:0] bank_late;

  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      bank_ok0[b] = (c_cas ? casws_ok[0] : col_ok0[b]) & ~m_phase_oh[0];
      bank_ok1[b] = (c_cas ? casws_ok[1] : col_ok1[b]) & ~m_phase_oh[1];
      bank_fire[b] = ~(m_fire & (~m_bank_type | (m_bank == b[NB_IDX_W-1:0]))) &
          (bank_ok0[b] | bank_ok1[b]);
      bank_late[b] = two_phase & ~c_cas & ~col_ok0[b] & col_ok1[b] & ~m_fire & ~seq_req_valid;
    end
  end

  wire act_first = (|(c_oh & bank_late)) & (|(rn_oh & act0));
  wire c_fire = go & s1_fresh & (|(c_oh & bank_fire)) & ~act_first & ~osc_col_hold;
  wire c_phase = ~(|(c_oh & bank_ok0));
  assign c_issue = c_fire & ~c_cas;

  // Find the row command for each placement of the column command ahead of the column
  // command's fire, which then only chooses among them. Hold new ACTs while the sequencer waits,
  // so that its PREA or MRW is not starved.
  wire m_idle = go & ~m_fire;
  wire row_go = m_idle & s1_fresh;
  wire rn_act = |(rn_oh & want_act);
  wire r0_act = |(r0_oh & want_act);
  wire r1_act = |(r1_oh & want_act);
  wire rn_fire = row_go & rn_found & ~(rn_act & seq_req_valid);
  wire r0_fire = row_go & r0_found & ~(r0_act & seq_req_valid);
  wire r1_fire = row_go & r1_found & ~(r1_act & seq_req_valid);
  wire rn_ph1 = |(rn_oh & row_ph1);

  // Open the row of the other direction's registered choice in a row slot that the batch
  // direction leaves empty. The bank must still be closed, untouched and without a candidate of
  // the batch direction, so that the pair rules hold as for the batch direction's own ACT.
  wire [NB-1:0] prep_bank_ok = prep_oh_q & ~tm_bank_open & ~ref_block_act & ~touched_q & ~col_v;
  wire prep_ok0 = free[0] & (|(prep_bank_ok & tm_act_ok[0+:NB]));
  wire prep_ok1 = free[1] & ~pair_next & (|(prep_bank_ok & tm_act_ok[NB+:NB]));
  wire prep_go = m_idle & ~seq_req_valid & prep_v_q & s1_fresh;
  wire prepn_fire = prep_go & ~rn_fire & (prep_ok0 | prep_ok1);
  wire prep0_fire = prep_go & ~r0_fire & prep_ok1;

  // Place the row command around the column command
  wire use_r0 = c_fire & ~c_phase;
  wire use_r1 = c_fire & c_phase;
  wire r_act = use_r0 ? r0_act : use_r1 ? r1_act : rn_act;
  wire r_fire = use_r0 ? r0_fire : use_r1 ? r1_fire : rn_fire;
  wire r_phase = use_r0 | (~use_r1 & rn_ph1);
  wire prep_fire = use_r0 ? prep0_fire : (~use_r1 & prepn_fire);
  wire prep_phase = c_fire | ~prep_ok0;
  assign spill_new = (r_fire & r_act & (r_phase | ~two_phase)) |
      (prep_fire & (prep_phase | ~two_phase));

  // Read the bank and row of each placement's row command
  reg [ NB_IDX_W-1:0] rn_bank;
  reg [ NB_IDX_W-1:0] r0_bank;
  reg [ NB_IDX_W-1:0] r1_bank;
  reg [CHN_ROW_W-1:0] rn_row;
  reg [CHN_ROW_W-1:0] r0_row;
  reg [CHN_ROW_W-1:0] r1_row;
  reg [CHN_ROW_W-1:0] row_b;

  always @(*) begin
    rn_bank = {NB_IDX_W{1'b0}};
    r0_bank = {NB_IDX_W{1'b0}};
    r1_bank = {NB_IDX_W{1'b0}};
    rn_row  = {CHN_ROW_W{1'b0}};
    r0_row  = {CHN_ROW_W{1'b0}};
    r1_row  = {CHN_ROW_W{1'b0}};
    row_b   = {CHN_ROW_W{1'b0}};
    for (b = 0; b < NB; b = b + 1) begin
      row_b   = col_wr ? s1_wr_row[b*CHN_ROW_W+:CHN_ROW_W] : s1_rd_row[b*CHN_ROW_W+:CHN_ROW_W];
      rn_bank = rn_bank | ({NB_IDX_W{rn_oh[b]}} & b[NB_IDX_W-1:0]);
      r0_bank = r0_bank | ({NB_IDX_W{r0_oh[b]}} & b[NB_IDX_W-1:0]);
      r1_bank = r1_bank | ({NB_IDX_W{r1_oh[b]}} & b[NB_IDX_W-1:0]);
      rn_row  = rn_row | ({CHN_ROW_W{rn_oh[b]}} & row_b);
      r0_row  = r0_row | ({CHN_ROW_W{r0_oh[b]}} & row_b);
      r1_row  = r1_row | ({CHN_ROW_W{r1_oh[b]}} & row_b);
    end
  end

  reg [NB_IDX_W-1:0] prep_bank;

  always @(*) begin
    prep_bank = {NB_IDX_W{1'b0}};
    for (b = 0; b < NB; b = b + 1) begin
      prep_bank = prep_bank | ({NB_IDX_W{prep_oh_q[b]}} & b[NB_IDX_W-1:0]);
    end
  end

  // Build a row command descriptor
  function [CHN_CD_W-1:0] row_desc;
    input is_act;
    input [NB_IDX_W-1:0] bank;
    input [CHN_ROW_W-1:0] row;
    begin
      row_desc = {CHN_CD_W{1'b0}};
      row_desc[CHN_CD_V] = 1'b1;
      row_desc[CHN_CD_CMD+:CHN_CMD_W] = is_act ? CHN_CMD_ACT : CHN_CMD_PRE;
      row_desc[CHN_CD_BANK+:CHN_BANK_W] = {{(CHN_BANK_W - NB_IDX_W) {1'b0}}, bank};
      row_desc[CHN_CD_ROW+:CHN_ROW_W] = row;
    end
  endfunction

  // Column command descriptor
  wire [CHN_BANK_W-1:0] c_bank_full = {{(CHN_BANK_W - NB_IDX_W) {1'b0}}, c_bank};
  assign c_bg = c_bank_full[CHN_BANK_W-1:CHN_BA_W];
  wire [CHN_TAG_W-1:0] c_tag = col_wr ?
      {{(CHN_TAG_W - WQ_IDX_W - 1) {1'b0}}, active_sel, c_wr_slot} :
      c_rd_tag;
  reg [CHN_CD_W-1:0] col_cd;

  always @(*) begin
    col_cd = {CHN_CD_W{1'b0}};
    col_cd[CHN_CD_V] = 1'b1;
    if (c_cas) begin
      col_cd[CHN_CD_CMD+:CHN_CMD_W] = CHN_CMD_CASWS;
      col_cd[CHN_CD_OP] = col_wr;
    end else begin
      col_cd[CHN_CD_CMD+:CHN_CMD_W] = col_wr ? CHN_CMD_WR : CHN_CMD_RD;
      col_cd[CHN_CD_BANK+:CHN_BANK_W] = c_bank_full;
      col_cd[CHN_CD_ROW+:CHN_ROW_W] = c_row;
      col_cd[CHN_CD_COL+:CHN_COL_W] = c_col;
      col_cd[CHN_CD_BL16] = c_bl16;
      col_cd[CHN_CD_HALF] = c_half;
      col_cd[CHN_CD_AP] = close_policy & ~c_multi_hit;
      col_cd[CHN_CD_PORT+:CHN_PORT_W] = c_port;
      col_cd[CHN_CD_TAG+:CHN_TAG_W] = c_tag;
    end
  end

  // Row and preparation commands of each placement, by phase
  wire [CHN_CD_W-1:0] prep_cd = row_desc(1'b1, prep_bank, prep_row_q);
  wire [CHN_CD_W-1:0] rn_cd = row_desc(rn_act, rn_bank, rn_row);
  wire [CHN_CD_W-1:0] r0_cd = row_desc(r0_act, r0_bank, r0_row);
  wire [CHN_CD_W-1:0] r1_cd = row_desc(r1_act, r1_bank, r1_row);
  wire [CHN_CD_W-1:0] none_cd0 = ({CHN_CD_W{rn_fire & ~rn_ph1}} & rn_cd) |
      ({CHN_CD_W{prepn_fire & prep_ok0}} & prep_cd);
  wire [CHN_CD_W-1:0] none_cd1 = ({CHN_CD_W{rn_fire & rn_ph1}} & rn_cd) |
      ({CHN_CD_W{prepn_fire & ~prep_ok0}} & prep_cd);
  wire [CHN_CD_W-1:0] first_cd1 = ({CHN_CD_W{r0_fire}} & r0_cd) |
      ({CHN_CD_W{prep0_fire}} & prep_cd);
  wire [CHN_CD_W-1:0] second_cd0 = {CHN_CD_W{r1_fire}} & r1_cd;

  // Merge the picks onto the phases. The placement rules above never put two picks on one
  // phase, so the merge is a plain OR of the selected descriptors rather than a priority chain.
  // The column command's fire and phase come last and choose among the placements.
  wire [CHN_CD_W-1:0] m_cd_v = m_cd | {{(CHN_CD_W - 1) {1'b0}}, 1'b1};
  wire [1:0] on_m = {m_fire & m_phase, m_fire & ~m_phase};

  always @(*) begin
    sch_cd[0+:CHN_CD_W] = ({CHN_CD_W{on_m[0]}} & m_cd_v) | ({CHN_CD_W{use_r0}} & col_cd) |
        ({CHN_CD_W{use_r1}} & second_cd0) | ({CHN_CD_W{~c_fire}} & none_cd0);
    sch_cd[CHN_CD_W+:CHN_CD_W] = ({CHN_CD_W{on_m[1]}} & m_cd_v) | ({CHN_CD_W{use_r1}} & col_cd) |
        ({CHN_CD_W{use_r0}} & first_cd1) | ({CHN_CD_W{~c_fire}} & none_cd1);
  end

  // Queue and regulator outputs
  assign iss_rd_en   = c_issue & ~col_wr;
  assign iss_wr_en   = c_issue & col_wr;
  assign iss_rd_slot = c_rd_slot & {RQ_IDX_W{s1_fresh}};
  assign iss_wr_slot = c_wr_slot & {WQ_IDX_W{s1_fresh}};

  generate
    for (g = 0; g < NUM_PORTS; g = g + 1) begin : g_take
      assign rd_issue[g] = iss_rd_en & (c_port == g);
      assign wr_issue[g] = iss_wr_en & (c_port == g);
    end
  endgenerate

  assign seq_req_ready = m_fire & seq_req_valid;
  assign ref_req_ready = m_fire & ~seq_req_valid & ref_first;
  assign osc_req_ready = m_fire & ~seq_req_valid & ~ref_first;

endmodule
