// Command queues and scheduler

module chn_cmdq #(
    parameter integer NUM_PORTS = 6,
    parameter integer RQ_DEPTH  = 64,
    parameter integer WQ_DEPTH  = 32,
    parameter integer NUM_BANKS = 16
) (
    clk,
    rst_n,
    sched_clk_en,
    shadow_clk_en,
    rd_req_valid,
    rd_req_ready,
    rd_req_lr,
    rd_req_slot,
    wr_req_valid,
    wr_req_ready,
    wr_req_lr,
    wr_req_data,
    wr_req_be,
    port_rd_hi,
    port_wr_hi,
    port_rd_limited,
    port_wr_limited,
    rd_issue,
    wr_issue,
    cfg_port,
    cfg_sched,
    sw_armed,
    sw_swap,
    seq_req_valid,
    seq_req_cd,
    seq_req_ready,
    ref_req_valid,
    ref_req_cd,
    ref_req_ready,
    ref_wait,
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
    tm_bank_row,
    tm_phase_mask,
    tm_wck_synced,
    rrb_avail,
    rrb_avail2,
    wd_rd_en,
    wd_rd_row,
    wd_rd_data,
    wd_rd_be,
    wd_release,
    wd_release_row,
    iss_cd,
    sch_cd,
    active_empty,
    active_banks,
    q_empty,
    q_count,
    q_oldest_age,
    q_latcrit_pending,
    q_busy,
    iss_busy
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NB = NUM_BANKS;
  localparam integer WD_ROWS = 2 * WQ_DEPTH;
  localparam integer WD_ROW_W = $clog2(WD_ROWS);

  input wire clk;
  input wire rst_n;
  input wire sched_clk_en;
  input wire shadow_clk_en;
  input wire [NUM_PORTS-1:0] rd_req_valid;
  output wire [NUM_PORTS-1:0] rd_req_ready;
  input wire [NUM_PORTS*CHN_LR_W-1:0] rd_req_lr;
  input wire [NUM_PORTS*CHN_ROB_SLOT_W-1:0] rd_req_slot;
  input wire [NUM_PORTS-1:0] wr_req_valid;
  output wire [NUM_PORTS-1:0] wr_req_ready;
  input wire [NUM_PORTS*CHN_LR_W-1:0] wr_req_lr;
  input wire [NUM_PORTS*CHN_LINE_W-1:0] wr_req_data;
  input wire [NUM_PORTS*CHN_LINE_BE_W-1:0] wr_req_be;
  input wire [NUM_PORTS-1:0] port_rd_hi;
  input wire [NUM_PORTS-1:0] port_wr_hi;
  input wire [NUM_PORTS-1:0] port_rd_limited;
  input wire [NUM_PORTS-1:0] port_wr_limited;
  output wire [NUM_PORTS-1:0] rd_issue;
  output wire [NUM_PORTS-1:0] wr_issue;
  input wire [NUM_PORTS*CHN_CP_W-1:0] cfg_port;
  input wire [CHN_CS_W-1:0] cfg_sched;
  input wire sw_armed;
  input wire sw_swap;
  input wire seq_req_valid;
  input wire [CHN_CD_W-1:0] seq_req_cd;
  output wire seq_req_ready;
  input wire ref_req_valid;
  input wire [CHN_CD_W-1:0] ref_req_cd;
  output wire ref_req_ready;
  input wire ref_wait;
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
  input wire [NB*CHN_ROW_W-1:0] tm_bank_row;
  input wire [1:0] tm_phase_mask;
  input wire tm_wck_synced;
  input wire rrb_avail;
  input wire rrb_avail2;
  input wire wd_rd_en;
  input wire [WD_ROW_W-1:0] wd_rd_row;
  output wire [CHN_LINE_W-1:0] wd_rd_data;
  output wire [CHN_LINE_BE_W-1:0] wd_rd_be;
  input wire wd_release;
  input wire [WD_ROW_W-1:0] wd_release_row;
  input wire [2*CHN_CD_W-1:0] iss_cd;
  output wire [2*CHN_CD_W-1:0] sch_cd;
  output wire active_empty;
  output wire [NUM_BANKS-1:0] active_banks;
  output wire q_empty;
  output wire [7:0] q_count;
  output wire [11:0] q_oldest_age;
  output wire q_latcrit_pending;
  output wire q_busy;
  output wire iss_busy;

  localparam integer RQ_IDX_W = $clog2(RQ_DEPTH);
  localparam integer WQ_IDX_W = $clog2(WQ_DEPTH);
  localparam integer CNT_W = $clog2(RQ_DEPTH + 1);
  localparam integer WCNT_W = $clog2(WQ_DEPTH + 1);
  localparam integer ECNT_W = CHN_CS_WM_W + 1;
  localparam integer AGE_W = CHN_CP_AGE_W;
  localparam integer KEY_W = AGE_W + 4;
  localparam integer RANK_W = 7;
  localparam integer WD_W = CHN_LINE_W + CHN_LINE_BE_W;
  localparam integer RQ = RQ_DEPTH;
  localparam integer WQ = WQ_DEPTH;

  genvar c;

  // Queue roles
  wire active_sel_q;
  wire active_nonempty;
  wire adm_copy;

  // Per-copy views
  wire [1:0] copy_nonempty;
  wire [1:0] copy_settling;
  wire [2*CNT_W-1:0] copy_rd_count;
  wire [2*WCNT_W-1:0] copy_wr_count;
  wire [2*NUM_PORTS*CNT_W-1:0] copy_rd_port_count;
  wire [2*NUM_PORTS*CNT_W-1:0] copy_wr_port_count;
  wire [2*WQ_IDX_W-1:0] copy_wr_free_slot;
  wire [1:0] copy_rd_full;
  wire [1:0] copy_wr_full;
  wire [2*RQ-1:0] copy_rd_valid;
  wire [2*RQ-1:0] copy_rd_linked;
  wire [2*RQ-1:0] copy_rd_follow;
  wire [2*RQ*CHN_BANK_W-1:0] copy_rd_bank;
  wire [2*RQ*CHN_ROW_W-1:0] copy_rd_row;
  wire [2*RQ*CHN_COL_W-1:0] copy_rd_col;
  wire [2*RQ-1:0] copy_rd_bl16;
  wire [2*RQ-1:0] copy_rd_half;
  wire [2*RQ*CHN_PORT_W-1:0] copy_rd_port;
  wire [2*RQ*CHN_ROB_SLOT_W-1:0] copy_rd_tag;
  wire [2*RQ*AGE_W-1:0] copy_rd_age;
  wire [2*RQ-1:0] copy_rd_starve;
  wire [2*RQ-1:0] copy_rd_urgent;
  wire [2*RQ-1:0] copy_rd_tier;
  wire [2*RQ-1:0] copy_rd_limited;
  wire [2*RQ-1:0] copy_rd_open;
  wire [2*RQ-1:0] copy_rd_hit;
  wire [2*WQ-1:0] copy_wr_valid;
  wire [2*WQ-1:0] copy_wr_linked;
  wire [2*WQ-1:0] copy_wr_follow;
  wire [2*WQ*CHN_BANK_W-1:0] copy_wr_bank;
  wire [2*WQ*CHN_ROW_W-1:0] copy_wr_row;
  wire [2*WQ*CHN_COL_W-1:0] copy_wr_col;
  wire [2*WQ-1:0] copy_wr_bl16;
  wire [2*WQ-1:0] copy_wr_half;
  wire [2*WQ*CHN_PORT_W-1:0] copy_wr_port;
  wire [2*WQ*AGE_W-1:0] copy_wr_age;
  wire [2*WQ-1:0] copy_wr_starve;
  wire [2*WQ-1:0] copy_wr_urgent;
  wire [2*WQ-1:0] copy_wr_tier;
  wire [2*WQ-1:0] copy_wr_limited;
  wire [2*WQ-1:0] copy_wr_open;
  wire [2*WQ-1:0] copy_wr_hit;

  // Clock gates and stage-1 freshness
  wire sched_en;
  wire [1:0] copy_en;
  wire [1:0] copy_clk;
  wire sched_clk;
  wire s1_fresh;

  chn_cmdq_ctrl #(
      .NUM_PORTS(NUM_PORTS)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .sched_clk_en(sched_clk_en),
      .shadow_clk_en(shadow_clk_en),
      .sw_armed(sw_armed),
      .sw_swap(sw_swap),
      .rd_req_valid(rd_req_valid),
      .wr_req_valid(wr_req_valid),
      .pwr_hold(pwr_hold),
      .seq_req_valid(seq_req_valid),
      .ref_req_valid(ref_req_valid),
      .ref_wait(ref_wait),
      .osc_req_valid(osc_req_valid),
      .iss_busy(iss_busy),
      .copy_nonempty(copy_nonempty),
      .copy_settling(copy_settling),
      .active_sel(active_sel_q),
      .active_nonempty(active_nonempty),
      .adm_copy(adm_copy),
      .sched_en(sched_en),
      .copy_en(copy_en),
      .copy_clk(copy_clk),
      .sched_clk(sched_clk),
      .s1_fresh(s1_fresh)
  );

  // Stage-2 issue
  wire sch_iss_wr_en;
  wire [WQ_IDX_W-1:0] sch_iss_wr_slot;
  wire sch_iss_rd_en;
  wire [RQ_IDX_W-1:0] sch_iss_rd_slot;

  // Admission into the admission copy
  wire adm_rd_en;
  wire [CHN_PORT_W-1:0] adm_rd_port;
  wire [CHN_LR_W-1:0] adm_rd_lr;
  wire [CHN_ROB_SLOT_W-1:0] adm_rd_tag;
  wire adm_wr_en;
  wire [CHN_PORT_W-1:0] adm_wr_port;
  wire [CHN_LR_W-1:0] adm_wr_lr;
  wire [WD_W-1:0] adm_wr_line;
  wire [WQ_IDX_W-1:0] adm_wr_slot = copy_wr_free_slot[adm_copy*WQ_IDX_W+:WQ_IDX_W];

  chn_admit #(
      .NUM_PORTS(NUM_PORTS),
      .RQ_DEPTH (RQ_DEPTH)
  ) u_admit (
      .clk(clk),
      .rst_n(rst_n),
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
      .cfg_port(cfg_port),
      .adm_copy(adm_copy),
      .adm_open(copy_en),
      .rd_full(copy_rd_full),
      .wr_full(copy_wr_full),
      .rd_port_count(copy_rd_port_count),
      .wr_port_count(copy_wr_port_count),
      .adm_rd_en(adm_rd_en),
      .adm_rd_port(adm_rd_port),
      .adm_rd_lr(adm_rd_lr),
      .adm_rd_tag(adm_rd_tag),
      .adm_wr_en(adm_wr_en),
      .adm_wr_port(adm_wr_port),
      .adm_wr_lr(adm_wr_lr),
      .adm_wr_line(adm_wr_line)
  );

  // Write data and enables, one row per write slot of both copies
  wire [WD_ROWS-1:0] wd_held_q;

  chn_cmdq_wdata #(
      .WQ_DEPTH(WQ_DEPTH)
  ) u_wdata (
      .clk(clk),
      .rst_n(rst_n),
      .active_sel(active_sel_q),
      .adm_copy(adm_copy),
      .adm_wr_en(adm_wr_en),
      .adm_wr_slot(adm_wr_slot),
      .adm_wr_line(adm_wr_line),
      .iss_wr_en(sch_iss_wr_en),
      .iss_wr_slot(sch_iss_wr_slot),
      .wd_rd_en(wd_rd_en),
      .wd_rd_row(wd_rd_row),
      .wd_rd_data(wd_rd_data),
      .wd_rd_be(wd_rd_be),
      .wd_release(wd_release),
      .wd_release_row(wd_release_row),
      .wd_held(wd_held_q)
  );

  // Queue copies
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_copy
      wire [ CNT_W-1:0] rd_count;
      wire [WCNT_W-1:0] wr_count;

      chn_queue #(
          .NUM_PORTS(NUM_PORTS),
          .RQ_DEPTH (RQ_DEPTH),
          .WQ_DEPTH (WQ_DEPTH),
          .NUM_BANKS(NB)
      ) u_queue (
          .clk(copy_clk[c]),
          .rst_n(rst_n),
          .cfg_port(cfg_port),
          .starve_bound(cfg_sched[CHN_CS_STARVE+:CHN_CS_STARVE_W]),
          .port_rd_hi(port_rd_hi),
          .port_wr_hi(port_wr_hi),
          .port_rd_limited(port_rd_limited),
          .port_wr_limited(port_wr_limited),
          .wr_held(wd_held_q[c*WQ+:WQ]),
          .adm_rd_en(adm_rd_en & (adm_copy == c)),
          .adm_rd_lr(adm_rd_lr),
          .adm_rd_tag(adm_rd_tag),
          .adm_rd_port(adm_rd_port),
          .adm_wr_en(adm_wr_en & (adm_copy == c)),
          .adm_wr_lr(adm_wr_lr),
          .adm_wr_port(adm_wr_port),
          .iss_rd_en(sch_iss_rd_en & (active_sel_q == c)),
          .iss_rd_slot(sch_iss_rd_slot),
          .iss_rd_take(rd_issue),
          .iss_wr_en(sch_iss_wr_en & (active_sel_q == c)),
          .iss_wr_slot(sch_iss_wr_slot),
          .iss_wr_take(wr_issue),
          .iss_cd(iss_cd),
          .tm_bank_open(tm_bank_open),
          .tm_bank_row(tm_bank_row),
          .rd_full(copy_rd_full[c]),
          .wr_free_slot(copy_wr_free_slot[c*WQ_IDX_W+:WQ_IDX_W]),
          .wr_full(copy_wr_full[c]),
          .rd_port_count(copy_rd_port_count[c*NUM_PORTS*CNT_W+:NUM_PORTS*CNT_W]),
          .wr_port_count(copy_wr_port_count[c*NUM_PORTS*CNT_W+:NUM_PORTS*CNT_W]),
          .rd_count(rd_count),
          .wr_count(wr_count),
          .count_settling(copy_settling[c]),
          .rd_valid(copy_rd_valid[c*RQ+:RQ]),
          .rd_linked(copy_rd_linked[c*RQ+:RQ]),
          .rd_follow(copy_rd_follow[c*RQ+:RQ]),
          .rd_bank(copy_rd_bank[c*RQ*CHN_BANK_W+:RQ*CHN_BANK_W]),
          .rd_row(copy_rd_row[c*RQ*CHN_ROW_W+:RQ*CHN_ROW_W]),
          .rd_col(copy_rd_col[c*RQ*CHN_COL_W+:RQ*CHN_COL_W]),
          .rd_bl16(copy_rd_bl16[c*RQ+:RQ]),
          .rd_half(copy_rd_half[c*RQ+:RQ]),
          .rd_port(copy_rd_port[c*RQ*CHN_PORT_W+:RQ*CHN_PORT_W]),
          .rd_tag(copy_rd_tag[c*RQ*CHN_ROB_SLOT_W+:RQ*CHN_ROB_SLOT_W]),
          .rd_age(copy_rd_age[c*RQ*AGE_W+:RQ*AGE_W]),
          .rd_starve(copy_rd_starve[c*RQ+:RQ]),
          .rd_urgent(copy_rd_urgent[c*RQ+:RQ]),
          .rd_tier(copy_rd_tier[c*RQ+:RQ]),
          .rd_limited(copy_rd_limited[c*RQ+:RQ]),
          .rd_open(copy_rd_open[c*RQ+:RQ]),
          .rd_hit(copy_rd_hit[c*RQ+:RQ]),
          .wr_valid(copy_wr_valid[c*WQ+:WQ]),
          .wr_linked(copy_wr_linked[c*WQ+:WQ]),
          .wr_follow(copy_wr_follow[c*WQ+:WQ]),
          .wr_bank(copy_wr_bank[c*WQ*CHN_BANK_W+:WQ*CHN_BANK_W]),
          .wr_row(copy_wr_row[c*WQ*CHN_ROW_W+:WQ*CHN_ROW_W]),
          .wr_col(copy_wr_col[c*WQ*CHN_COL_W+:WQ*CHN_COL_W]),
          .wr_bl16(copy_wr_bl16[c*WQ+:WQ]),
          .wr_half(copy_wr_half[c*WQ+:WQ]),
          .wr_port(copy_wr_port[c*WQ*CHN_PORT_W+:WQ*CHN_PORT_W]),
          .wr_age(copy_wr_age[c*WQ*AGE_W+:WQ*AGE_W]),
          .wr_starve(copy_wr_starve[c*WQ+:WQ]),
          .wr_urgent(copy_wr_urgent[c*WQ+:WQ]),
          .wr_tier(copy_wr_tier[c*WQ+:WQ]),
          .wr_limited(copy_wr_limited[c*WQ+:WQ]),
          .wr_open(copy_wr_open[c*WQ+:WQ]),
          .wr_hit(copy_wr_hit[c*WQ+:WQ])
      );

      assign copy_rd_count[c*CNT_W+:CNT_W] = rd_count;
      assign copy_wr_count[c*WCNT_W+:WCNT_W] = wr_count;
      assign copy_nonempty[c] = (rd_count != {CNT_W{1'b0}}) | (wr_count != {WCNT_W{1'b0}});
    end
  endgenerate

  // Stage 1 reads the active copy only
  wire a = active_sel_q;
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
  wire [CNT_W-1:0] s1_rd_elig;
  wire [ECNT_W-1:0] s1_wr_elig;
  wire s1_rd_pri;
  wire s1_wr_pri;
  wire [AGE_W-1:0] s1_oldest_age;

  chn_sched_stage1 #(
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .NUM_BANKS(NB)
  ) u_stage1 (
      .clk(sched_clk),
      .rst_n(rst_n),
      .sw_armed(sw_armed),
      .batch_wr_next(batch_wr_next),
      .rd_valid(copy_rd_valid[a*RQ+:RQ]),
      .rd_linked(copy_rd_linked[a*RQ+:RQ]),
      .rd_follow(copy_rd_follow[a*RQ+:RQ]),
      .rd_bank(copy_rd_bank[a*RQ*CHN_BANK_W+:RQ*CHN_BANK_W]),
      .rd_row(copy_rd_row[a*RQ*CHN_ROW_W+:RQ*CHN_ROW_W]),
      .rd_col(copy_rd_col[a*RQ*CHN_COL_W+:RQ*CHN_COL_W]),
      .rd_bl16(copy_rd_bl16[a*RQ+:RQ]),
      .rd_half(copy_rd_half[a*RQ+:RQ]),
      .rd_port(copy_rd_port[a*RQ*CHN_PORT_W+:RQ*CHN_PORT_W]),
      .rd_tag(copy_rd_tag[a*RQ*CHN_ROB_SLOT_W+:RQ*CHN_ROB_SLOT_W]),
      .rd_age(copy_rd_age[a*RQ*AGE_W+:RQ*AGE_W]),
      .rd_starve(copy_rd_starve[a*RQ+:RQ]),
      .rd_urgent(copy_rd_urgent[a*RQ+:RQ]),
      .rd_tier(copy_rd_tier[a*RQ+:RQ]),
      .rd_limited(copy_rd_limited[a*RQ+:RQ]),
      .rd_open(copy_rd_open[a*RQ+:RQ]),
      .rd_hit(copy_rd_hit[a*RQ+:RQ]),
      .wr_valid(copy_wr_valid[a*WQ+:WQ]),
      .wr_linked(copy_wr_linked[a*WQ+:WQ]),
      .wr_follow(copy_wr_follow[a*WQ+:WQ]),
      .wr_bank(copy_wr_bank[a*WQ*CHN_BANK_W+:WQ*CHN_BANK_W]),
      .wr_row(copy_wr_row[a*WQ*CHN_ROW_W+:WQ*CHN_ROW_W]),
      .wr_col(copy_wr_col[a*WQ*CHN_COL_W+:WQ*CHN_COL_W]),
      .wr_bl16(copy_wr_bl16[a*WQ+:WQ]),
      .wr_half(copy_wr_half[a*WQ+:WQ]),
      .wr_port(copy_wr_port[a*WQ*CHN_PORT_W+:WQ*CHN_PORT_W]),
      .wr_age(copy_wr_age[a*WQ*AGE_W+:WQ*AGE_W]),
      .wr_starve(copy_wr_starve[a*WQ+:WQ]),
      .wr_urgent(copy_wr_urgent[a*WQ+:WQ]),
      .wr_tier(copy_wr_tier[a*WQ+:WQ]),
      .wr_limited(copy_wr_limited[a*WQ+:WQ]),
      .wr_open(copy_wr_open[a*WQ+:WQ]),
      .wr_hit(copy_wr_hit[a*WQ+:WQ]),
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
      .clk(sched_clk),
      .rst_n(rst_n),
      .cfg_sched(cfg_sched),
      .sw_armed(sw_armed),
      .active_sel(active_sel_q),
      .sched_en(sched_en),
      .s1_fresh(s1_fresh),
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
      .rrb_avail(rrb_avail),
      .rrb_avail2(rrb_avail2),
      .sch_cd(sch_cd),
      .iss_rd_en(sch_iss_rd_en),
      .iss_rd_slot(sch_iss_rd_slot),
      .iss_wr_en(sch_iss_wr_en),
      .iss_wr_slot(sch_iss_wr_slot),
      .rd_issue(rd_issue),
      .wr_issue(wr_issue),
      .batch_wr_next(batch_wr_next),
      .iss_busy(iss_busy)
  );

  // Status
  wire [CNT_W-1:0] active_rd_count = copy_rd_count[a*CNT_W+:CNT_W];
  wire [WCNT_W-1:0] active_wr_count = copy_wr_count[a*WCNT_W+:WCNT_W];
  wire [15:0] active_count = {{(16 - CNT_W) {1'b0}}, active_rd_count} +
      {{(16 - WCNT_W) {1'b0}}, active_wr_count};
  reg latcrit_pending;
  integer p;

  always @(*) begin
    latcrit_pending = 1'b0;
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      latcrit_pending = latcrit_pending | (cfg_port[p*CHN_CP_W+CHN_CP_LAT_CRIT] &
          ((copy_rd_port_count[p*CNT_W+:CNT_W] != {CNT_W{1'b0}}) |
           (copy_wr_port_count[p*CNT_W+:CNT_W] != {CNT_W{1'b0}}) |
           (copy_rd_port_count[(NUM_PORTS+p)*CNT_W+:CNT_W] != {CNT_W{1'b0}}) |
           (copy_wr_port_count[(NUM_PORTS+p)*CNT_W+:CNT_W] != {CNT_W{1'b0}})));
    end
  end

  assign active_empty = ~active_nonempty;
  assign active_banks = s1_bank_busy;
  // A held RD or WR keeps its entry until it leaves the issue register, so a held maintenance
  // command, which is no request, does not make the channel busy
  assign q_busy = (|copy_nonempty) | (|wd_held_q);
  assign q_empty = ~(|copy_nonempty) & ~(|rd_req_valid) & ~(|wr_req_valid);
  assign q_count = (|active_count[15:8]) ? 8'hFF : active_count[7:0];
  assign q_oldest_age = active_nonempty ? s1_oldest_age : {AGE_W{1'b0}};
  assign q_latcrit_pending = latcrit_pending;

endmodule
