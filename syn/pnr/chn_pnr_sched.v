// Layout harness of the scheduler's two stages

module chn_pnr_sched #(
    parameter integer NUM_PORTS = 6,
    parameter integer RQ_DEPTH  = 16,
    parameter integer WQ_DEPTH  = 8,
    parameter integer NUM_BANKS = 16
) (
    clk,
    rst_n,
    cfg_sched,
    sw_armed,
    active_sel,
    sched_en,
    s1_fresh,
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
    iss_busy,
    rd_valid,
    rd_linked,
    rd_follow,
    rd_bank,
    rd_row,
    rd_col,
    rd_bl16,
    rd_half,
    rd_port,
    rd_tag,
    rd_age,
    rd_starve,
    rd_urgent,
    rd_tier,
    rd_limited,
    rd_open,
    rd_hit,
    wr_valid,
    wr_linked,
    wr_follow,
    wr_bank,
    wr_row,
    wr_col,
    wr_bl16,
    wr_half,
    wr_port,
    wr_age,
    wr_starve,
    wr_urgent,
    wr_tier,
    wr_limited,
    wr_open,
    wr_hit,
    s1_oldest_age
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NB = NUM_BANKS;
  localparam integer RQ = RQ_DEPTH;
  localparam integer WQ = WQ_DEPTH;
  localparam integer RQ_IDX_W = $clog2(RQ);
  localparam integer WQ_IDX_W = $clog2(WQ);
  localparam integer AGE_W = CHN_CP_AGE_W;
  localparam integer KEY_W = AGE_W + 4;
  localparam integer RCNT_W = $clog2(RQ + 1);
  localparam integer WCNT_W = CHN_CS_WM_W + 1;
  localparam integer BUCKET_W = 4;
  localparam integer RANK_W = 3 + BUCKET_W;

  input wire clk;
  input wire rst_n;
  input wire [CHN_CS_W-1:0] cfg_sched;
  input wire sw_armed;
  input wire active_sel;
  input wire sched_en;
  input wire s1_fresh;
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
  output wire [2*CHN_CD_W-1:0] sch_cd;
  output wire iss_rd_en;
  output wire [RQ_IDX_W-1:0] iss_rd_slot;
  output wire iss_wr_en;
  output wire [WQ_IDX_W-1:0] iss_wr_slot;
  output wire [NUM_PORTS-1:0] rd_issue;
  output wire [NUM_PORTS-1:0] wr_issue;
  output wire iss_busy;
  input wire [RQ-1:0] rd_valid;
  input wire [RQ-1:0] rd_linked;
  input wire [RQ-1:0] rd_follow;
  input wire [RQ*CHN_BANK_W-1:0] rd_bank;
  input wire [RQ*CHN_ROW_W-1:0] rd_row;
  input wire [RQ*CHN_COL_W-1:0] rd_col;
  input wire [RQ-1:0] rd_bl16;
  input wire [RQ-1:0] rd_half;
  input wire [RQ*CHN_PORT_W-1:0] rd_port;
  input wire [RQ*CHN_ROB_SLOT_W-1:0] rd_tag;
  input wire [RQ*AGE_W-1:0] rd_age;
  input wire [RQ-1:0] rd_starve;
  input wire [RQ-1:0] rd_urgent;
  input wire [RQ-1:0] rd_tier;
  input wire [RQ-1:0] rd_limited;
  input wire [RQ-1:0] rd_open;
  input wire [RQ-1:0] rd_hit;
  input wire [WQ-1:0] wr_valid;
  input wire [WQ-1:0] wr_linked;
  input wire [WQ-1:0] wr_follow;
  input wire [WQ*CHN_BANK_W-1:0] wr_bank;
  input wire [WQ*CHN_ROW_W-1:0] wr_row;
  input wire [WQ*CHN_COL_W-1:0] wr_col;
  input wire [WQ-1:0] wr_bl16;
  input wire [WQ-1:0] wr_half;
  input wire [WQ*CHN_PORT_W-1:0] wr_port;
  input wire [WQ*AGE_W-1:0] wr_age;
  input wire [WQ-1:0] wr_starve;
  input wire [WQ-1:0] wr_urgent;
  input wire [WQ-1:0] wr_tier;
  input wire [WQ-1:0] wr_limited;
  input wire [WQ-1:0] wr_open;
  input wire [WQ-1:0] wr_hit;
  output wire [AGE_W-1:0] s1_oldest_age;

  // Stage 1 results
  wire [NB-1:0] s1_rd_v;
  wire [NB*RQ_IDX_W-1:0] s1_rd_slot;
  wire [NB*KEY_W-1:0] s1_rd_key;
  wire [NB*CHN_ROW_W-1:0] s1_rd_row;
  wire [NB*CHN_COL_W-1:0] s1_rd_col;
  wire [NB-1:0] s1_rd_bl16;
  wire [NB-1:0] s1_rd_half;
  wire [NB*CHN_PORT_W-1:0] s1_rd_port;
  wire [NB*CHN_ROB_SLOT_W-1:0] s1_rd_tag;
  wire [NB-1:0] s1_wr_v;
  wire [NB*WQ_IDX_W-1:0] s1_wr_slot;
  wire [NB*KEY_W-1:0] s1_wr_key;
  wire [NB*CHN_ROW_W-1:0] s1_wr_row;
  wire [NB*CHN_COL_W-1:0] s1_wr_col;
  wire [NB-1:0] s1_wr_bl16;
  wire [NB-1:0] s1_wr_half;
  wire [NB*CHN_PORT_W-1:0] s1_wr_port;
  wire [NB-1:0] s1_multi_hit;
  wire [NB-1:0] s1_bank_busy;
  wire [NB-1:0] s1_col_rd_hit;
  wire [NB-1:0] s1_col_wr_hit;
  wire [NB-1:0] s1_col_miss;
  wire [NB-1:0] s1_col_open;
  wire [NB*RANK_W-1:0] s1_col_rank;
  wire [NB-1:0] s1_prep_want;
  wire [NB*RANK_W-1:0] s1_prep_rank;
  wire batch_wr_next;
  wire [RCNT_W-1:0] s1_rd_elig;
  wire [WCNT_W-1:0] s1_wr_elig;
  wire s1_rd_pri;
  wire s1_wr_pri;

  // These registers stand for those of the units that drive the pick in the channel, so that
  // its paths start at a register here as they do there
  reg [CHN_CS_W-1:0] cfg_sched_q;
  reg sw_armed_q;
  reg active_sel_q;
  reg sched_en_q;
  reg s1_fresh_q;
  reg seq_req_valid_q;
  reg [CHN_CD_W-1:0] seq_req_cd_q;
  reg ref_req_valid_q;
  reg [CHN_CD_W-1:0] ref_req_cd_q;
  reg osc_req_valid_q;
  reg [CHN_CD_W-1:0] osc_req_cd_q;
  reg [NB-1:0] ref_block_act_q;
  reg [NB-1:0] ref_block_col_q;
  reg pwr_hold_q;
  reg upd_hold_q;
  reg [2*NB-1:0] tm_act_ok_q;
  reg [2*NB-1:0] tm_rd_ok_q;
  reg [2*NB-1:0] tm_wr_ok_q;
  reg [2*NB-1:0] tm_pre_ok_q;
  reg [2*NB-1:0] tm_refpb_ok_q;
  reg [2*NB-1:0] tm_rfm_ok_q;
  reg [2*CHN_NUM_CMDS-1:0] tm_cmd_ok_q;
  reg [NB-1:0] tm_bank_open_q;
  reg [1:0] tm_phase_mask_q;
  reg tm_wck_synced_q;
  reg rrb_avail_q;
  reg rrb_avail2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_sched_q <= {CHN_CS_W{1'b0}};
      sw_armed_q <= 1'b0;
      active_sel_q <= 1'b0;
      sched_en_q <= 1'b0;
      s1_fresh_q <= 1'b0;
      seq_req_valid_q <= 1'b0;
      seq_req_cd_q <= {CHN_CD_W{1'b0}};
      ref_req_valid_q <= 1'b0;
      ref_req_cd_q <= {CHN_CD_W{1'b0}};
      osc_req_valid_q <= 1'b0;
      osc_req_cd_q <= {CHN_CD_W{1'b0}};
      ref_block_act_q <= {NB{1'b0}};
      ref_block_col_q <= {NB{1'b0}};
      pwr_hold_q <= 1'b0;
      upd_hold_q <= 1'b0;
      tm_act_ok_q <= {2 * NB{1'b0}};
      tm_rd_ok_q <= {2 * NB{1'b0}};
      tm_wr_ok_q <= {2 * NB{1'b0}};
      tm_pre_ok_q <= {2 * NB{1'b0}};
      tm_refpb_ok_q <= {2 * NB{1'b0}};
      tm_rfm_ok_q <= {2 * NB{1'b0}};
      tm_cmd_ok_q <= {2 * CHN_NUM_CMDS{1'b0}};
      tm_bank_open_q <= {NB{1'b0}};
      tm_phase_mask_q <= 2'd0;
      tm_wck_synced_q <= 1'b0;
      rrb_avail_q <= 1'b0;
      rrb_avail2_q <= 1'b0;
    end else begin
      cfg_sched_q <= cfg_sched;
      sw_armed_q <= sw_armed;
      active_sel_q <= active_sel;
      sched_en_q <= sched_en;
      s1_fresh_q <= s1_fresh;
      seq_req_valid_q <= seq_req_valid;
      seq_req_cd_q <= seq_req_cd;
      ref_req_valid_q <= ref_req_valid;
      ref_req_cd_q <= ref_req_cd;
      osc_req_valid_q <= osc_req_valid;
      osc_req_cd_q <= osc_req_cd;
      ref_block_act_q <= ref_block_act;
      ref_block_col_q <= ref_block_col;
      pwr_hold_q <= pwr_hold;
      upd_hold_q <= upd_hold;
      tm_act_ok_q <= tm_act_ok;
      tm_rd_ok_q <= tm_rd_ok;
      tm_wr_ok_q <= tm_wr_ok;
      tm_pre_ok_q <= tm_pre_ok;
      tm_refpb_ok_q <= tm_refpb_ok;
      tm_rfm_ok_q <= tm_rfm_ok;
      tm_cmd_ok_q <= tm_cmd_ok;
      tm_bank_open_q <= tm_bank_open;
      tm_phase_mask_q <= tm_phase_mask;
      tm_wck_synced_q <= tm_wck_synced;
      rrb_avail_q <= rrb_avail;
      rrb_avail2_q <= rrb_avail2;
    end
  end

  // Entry registers of the two queue copies, read through the active copy's select as the
  // command queue reads them, so that stage 1's paths also start at a register here as they do
  // there. Each copy loads while it is the active one.
  localparam integer RD_ENTRY_W =
      RQ * (11 + CHN_BANK_W + CHN_ROW_W + CHN_COL_W + CHN_PORT_W + CHN_ROB_SLOT_W + AGE_W);
  localparam integer WR_ENTRY_W =
      WQ * (11 + CHN_BANK_W + CHN_ROW_W + CHN_COL_W + CHN_PORT_W + AGE_W);
  wire [RD_ENTRY_W-1:0] rd_entry_in = {
    rd_valid,
    rd_linked,
    rd_follow,
    rd_bank,
    rd_row,
    rd_col,
    rd_bl16,
    rd_half,
    rd_port,
    rd_tag,
    rd_age,
    rd_starve,
    rd_urgent,
    rd_tier,
    rd_limited,
    rd_open,
    rd_hit
  };
  wire [WR_ENTRY_W-1:0] wr_entry_in = {
    wr_valid,
    wr_linked,
    wr_follow,
    wr_bank,
    wr_row,
    wr_col,
    wr_bl16,
    wr_half,
    wr_port,
    wr_age,
    wr_starve,
    wr_urgent,
    wr_tier,
    wr_limited,
    wr_open,
    wr_hit
  };
  reg [RD_ENTRY_W-1:0] rd_copy0_q;
  reg [RD_ENTRY_W-1:0] rd_copy1_q;
  reg [WR_ENTRY_W-1:0] wr_copy0_q;
  reg [WR_ENTRY_W-1:0] wr_copy1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_copy0_q <= {RD_ENTRY_W{1'b0}};
      rd_copy1_q <= {RD_ENTRY_W{1'b0}};
      wr_copy0_q <= {WR_ENTRY_W{1'b0}};
      wr_copy1_q <= {WR_ENTRY_W{1'b0}};
    end else if (active_sel) begin
      rd_copy1_q <= rd_entry_in;
      wr_copy1_q <= wr_entry_in;
    end else begin
      rd_copy0_q <= rd_entry_in;
      wr_copy0_q <= wr_entry_in;
    end
  end

  wire [RD_ENTRY_W-1:0] rd_entry = active_sel_q ? rd_copy1_q : rd_copy0_q;
  wire [WR_ENTRY_W-1:0] wr_entry = active_sel_q ? wr_copy1_q : wr_copy0_q;

  wire [RQ-1:0] rd_valid_q;
  wire [RQ-1:0] rd_linked_q;
  wire [RQ-1:0] rd_follow_q;
  wire [RQ*CHN_BANK_W-1:0] rd_bank_q;
  wire [RQ*CHN_ROW_W-1:0] rd_row_q;
  wire [RQ*CHN_COL_W-1:0] rd_col_q;
  wire [RQ-1:0] rd_bl16_q;
  wire [RQ-1:0] rd_half_q;
  wire [RQ*CHN_PORT_W-1:0] rd_port_q;
  wire [RQ*CHN_ROB_SLOT_W-1:0] rd_tag_q;
  wire [RQ*AGE_W-1:0] rd_age_q;
  wire [RQ-1:0] rd_starve_q;
  wire [RQ-1:0] rd_urgent_q;
  wire [RQ-1:0] rd_tier_q;
  wire [RQ-1:0] rd_limited_q;
  wire [RQ-1:0] rd_open_q;
  wire [RQ-1:0] rd_hit_q;
  assign {
    rd_valid_q,
    rd_linked_q,
    rd_follow_q,
    rd_bank_q,
    rd_row_q,
    rd_col_q,
    rd_bl16_q,
    rd_half_q,
    rd_port_q,
    rd_tag_q,
    rd_age_q,
    rd_starve_q,
    rd_urgent_q,
    rd_tier_q,
    rd_limited_q,
    rd_open_q,
    rd_hit_q
  } = rd_entry;

  wire [WQ-1:0] wr_valid_q;
  wire [WQ-1:0] wr_linked_q;
  wire [WQ-1:0] wr_follow_q;
  wire [WQ*CHN_BANK_W-1:0] wr_bank_q;
  wire [WQ*CHN_ROW_W-1:0] wr_row_q;
  wire [WQ*CHN_COL_W-1:0] wr_col_q;
  wire [WQ-1:0] wr_bl16_q;
  wire [WQ-1:0] wr_half_q;
  wire [WQ*CHN_PORT_W-1:0] wr_port_q;
  wire [WQ*AGE_W-1:0] wr_age_q;
  wire [WQ-1:0] wr_starve_q;
  wire [WQ-1:0] wr_urgent_q;
  wire [WQ-1:0] wr_tier_q;
  wire [WQ-1:0] wr_limited_q;
  wire [WQ-1:0] wr_open_q;
  wire [WQ-1:0] wr_hit_q;
  assign {
    wr_valid_q,
    wr_linked_q,
    wr_follow_q,
    wr_bank_q,
    wr_row_q,
    wr_col_q,
    wr_bl16_q,
    wr_half_q,
    wr_port_q,
    wr_age_q,
    wr_starve_q,
    wr_urgent_q,
    wr_tier_q,
    wr_limited_q,
    wr_open_q,
    wr_hit_q
  } = wr_entry;

  // Stage 1
  chn_sched_stage1 #(
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .NUM_BANKS(NB)
  ) u_stage1 (
      .clk(clk),
      .rst_n(rst_n),
      .sw_armed(sw_armed_q),
      .batch_wr_next(batch_wr_next),
      .rd_valid(rd_valid_q),
      .rd_linked(rd_linked_q),
      .rd_follow(rd_follow_q),
      .rd_bank(rd_bank_q),
      .rd_row(rd_row_q),
      .rd_col(rd_col_q),
      .rd_bl16(rd_bl16_q),
      .rd_half(rd_half_q),
      .rd_port(rd_port_q),
      .rd_tag(rd_tag_q),
      .rd_age(rd_age_q),
      .rd_starve(rd_starve_q),
      .rd_urgent(rd_urgent_q),
      .rd_tier(rd_tier_q),
      .rd_limited(rd_limited_q),
      .rd_open(rd_open_q),
      .rd_hit(rd_hit_q),
      .wr_valid(wr_valid_q),
      .wr_linked(wr_linked_q),
      .wr_follow(wr_follow_q),
      .wr_bank(wr_bank_q),
      .wr_row(wr_row_q),
      .wr_col(wr_col_q),
      .wr_bl16(wr_bl16_q),
      .wr_half(wr_half_q),
      .wr_port(wr_port_q),
      .wr_age(wr_age_q),
      .wr_starve(wr_starve_q),
      .wr_urgent(wr_urgent_q),
      .wr_tier(wr_tier_q),
      .wr_limited(wr_limited_q),
      .wr_open(wr_open_q),
      .wr_hit(wr_hit_q),
      .s1_rd_v(s1_rd_v),
      .s1_rd_slot(s1_rd_slot),
      .s1_rd_key(s1_rd_key),
      .s1_rd_row(s1_rd_row),
      .s1_rd_col(s1_rd_col),
      .s1_rd_bl16(s1_rd_bl16),
      .s1_rd_half(s1_rd_half),
      .s1_rd_port(s1_rd_port),
      .s1_rd_tag(s1_rd_tag),
      .s1_wr_v(s1_wr_v),
      .s1_wr_slot(s1_wr_slot),
      .s1_wr_key(s1_wr_key),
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
      .s1_prep_want(s1_prep_want),
      .s1_prep_rank(s1_prep_rank),
      .s1_rd_elig(s1_rd_elig),
      .s1_wr_elig(s1_wr_elig),
      .s1_rd_pri(s1_rd_pri),
      .s1_wr_pri(s1_wr_pri),
      .s1_oldest_age(s1_oldest_age)
  );

  // Stage 2
  chn_sched #(
      .NUM_PORTS(NUM_PORTS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .NUM_BANKS(NB)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_sched(cfg_sched_q),
      .sw_armed(sw_armed_q),
      .active_sel(active_sel_q),
      .sched_en(sched_en_q),
      .s1_fresh(s1_fresh_q),
      .s1_rd_v(s1_rd_v),
      .s1_rd_slot(s1_rd_slot),
      .s1_rd_key(s1_rd_key),
      .s1_rd_row(s1_rd_row),
      .s1_rd_col(s1_rd_col),
      .s1_rd_bl16(s1_rd_bl16),
      .s1_rd_half(s1_rd_half),
      .s1_rd_port(s1_rd_port),
      .s1_rd_tag(s1_rd_tag),
      .s1_wr_v(s1_wr_v),
      .s1_wr_slot(s1_wr_slot),
      .s1_wr_key(s1_wr_key),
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
      .s1_prep_want(s1_prep_want),
      .s1_prep_rank(s1_prep_rank),
      .s1_rd_elig(s1_rd_elig),
      .s1_wr_elig(s1_wr_elig),
      .s1_rd_pri(s1_rd_pri),
      .s1_wr_pri(s1_wr_pri),
      .seq_req_valid(seq_req_valid_q),
      .seq_req_cd(seq_req_cd_q),
      .seq_req_ready(seq_req_ready),
      .ref_req_valid(ref_req_valid_q),
      .ref_req_cd(ref_req_cd_q),
      .ref_req_ready(ref_req_ready),
      .osc_req_valid(osc_req_valid_q),
      .osc_req_cd(osc_req_cd_q),
      .osc_req_ready(osc_req_ready),
      .ref_block_act(ref_block_act_q),
      .ref_block_col(ref_block_col_q),
      .pwr_hold(pwr_hold_q),
      .upd_hold(upd_hold_q),
      .tm_act_ok(tm_act_ok_q),
      .tm_rd_ok(tm_rd_ok_q),
      .tm_wr_ok(tm_wr_ok_q),
      .tm_pre_ok(tm_pre_ok_q),
      .tm_refpb_ok(tm_refpb_ok_q),
      .tm_rfm_ok(tm_rfm_ok_q),
      .tm_cmd_ok(tm_cmd_ok_q),
      .tm_bank_open(tm_bank_open_q),
      .tm_phase_mask(tm_phase_mask_q),
      .tm_wck_synced(tm_wck_synced_q),
      .rrb_avail(rrb_avail_q),
      .rrb_avail2(rrb_avail2_q),
      .sch_cd(sch_cd),
      .iss_rd_en(iss_rd_en),
      .iss_rd_slot(iss_rd_slot),
      .iss_wr_en(iss_wr_en),
      .iss_wr_slot(iss_wr_slot),
      .rd_issue(rd_issue),
      .wr_issue(wr_issue),
      .batch_wr_next(batch_wr_next),
      .iss_busy(iss_busy)
  );

endmodule
