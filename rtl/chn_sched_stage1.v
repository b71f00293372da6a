// Scheduler stage 1, per-bank candidates

module chn_sched_stage1 #(
    parameter integer RQ_DEPTH  = 64,
    parameter integer WQ_DEPTH  = 32,
    parameter integer NUM_BANKS = 16
) (
    clk,
    rst_n,
    sw_armed,
    batch_wr_next,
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
  input wire sw_armed;
  input wire batch_wr_next;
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
  output reg [NB-1:0] s1_rd_v;
  output reg [NB*RQ_IDX_W-1:0] s1_rd_slot;
  output reg [NB*KEY_W-1:0] s1_rd_key;
  output reg [NB*CHN_ROW_W-1:0] s1_rd_row;
  output reg [NB*CHN_COL_W-1:0] s1_rd_col;
  output reg [NB-1:0] s1_rd_bl16;
  output reg [NB-1:0] s1_rd_half;
  output reg [NB*CHN_PORT_W-1:0] s1_rd_port;
  output reg [NB*CHN_ROB_SLOT_W-1:0] s1_rd_tag;
  output reg [NB-1:0] s1_wr_v;
  output reg [NB*WQ_IDX_W-1:0] s1_wr_slot;
  output reg [NB*KEY_W-1:0] s1_wr_key;
  output reg [NB*CHN_ROW_W-1:0] s1_wr_row;
  output reg [NB*CHN_COL_W-1:0] s1_wr_col;
  output reg [NB-1:0] s1_wr_bl16;
  output reg [NB-1:0] s1_wr_half;
  output reg [NB*CHN_PORT_W-1:0] s1_wr_port;
  output reg [NB-1:0] s1_multi_hit;
  output reg [NB-1:0] s1_bank_busy;
  output reg [NB-1:0] s1_col_rd_hit;
  output reg [NB-1:0] s1_col_wr_hit;
  output reg [NB-1:0] s1_col_miss;
  output reg [NB-1:0] s1_col_open;
  output reg [NB*RANK_W-1:0] s1_col_rank;
  output reg [NB-1:0] s1_prep_want;
  output reg [NB*RANK_W-1:0] s1_prep_rank;
  output reg [RCNT_W-1:0] s1_rd_elig;
  output reg [WCNT_W-1:0] s1_wr_elig;
  output reg s1_rd_pri;
  output reg s1_wr_pri;
  output reg [AGE_W-1:0] s1_oldest_age;

  integer i;

  // Eligibility and keys
  reg [RQ-1:0] rd_elig;
  reg [WQ-1:0] wr_elig;
  reg [RQ-1:0] rd_class;
  reg [WQ-1:0] wr_class;
  reg [RQ*KEY_W-1:0] rd_key;
  reg [WQ*KEY_W-1:0] wr_key;

  // A hard limit is waived during a switch drain and for an entry with a follower
  always @(*) begin
    rd_elig  = rd_valid & ~rd_linked & ~(rd_limited & ~{RQ{sw_armed}} & ~rd_follow);
    wr_elig  = wr_valid & ~wr_linked & ~(wr_limited & ~{WQ{sw_armed}} & ~wr_follow);
    rd_class = rd_starve | rd_urgent | rd_tier;
    wr_class = wr_starve | wr_urgent | wr_tier;
    for (i = 0; i < RQ; i = i + 1) begin
      rd_key[i*KEY_W+:KEY_W] = {
        rd_starve[i], rd_urgent[i], rd_tier[i], rd_hit[i], rd_age[i*AGE_W+:AGE_W]
      };
    end
    for (i = 0; i < WQ; i = i + 1) begin
      wr_key[i*KEY_W+:KEY_W] = {
        wr_starve[i], wr_urgent[i], wr_tier[i], wr_hit[i], wr_age[i*AGE_W+:AGE_W]
      };
    end
  end

  // Stage 1 is split in two cycles: 1a picks per bank within groups of entries, 1b picks
  // among the group winners and reads the winner's fields and tags again, so that an entry
  // that issued or changed state during 1a is seen as it is now
  localparam integer RGROUP = (RQ < 8) ? RQ : 8;
  localparam integer RGROUPS = RQ / RGROUP;
  localparam integer RL_IDX_W = $clog2(RGROUP);
  localparam integer RG_IDX_W = (RGROUPS > 1) ? $clog2(RGROUPS) : 1;
  localparam integer WGROUP = (WQ < 8) ? WQ : 8;
  localparam integer WGROUPS = WQ / WGROUP;
  localparam integer WL_IDX_W = $clog2(WGROUP);
  localparam integer WG_IDX_W = (WGROUPS > 1) ? $clog2(WGROUPS) : 1;

  wire [NB*RGROUPS-1:0] rd_grp_found;
  wire [NB*RGROUPS*RQ_IDX_W-1:0] rd_grp_slot;
  wire [NB*RGROUPS*KEY_W-1:0] rd_grp_key;
  wire [NB*WGROUPS-1:0] wr_grp_found;
  wire [NB*WGROUPS*WQ_IDX_W-1:0] wr_grp_slot;
  wire [NB*WGROUPS*KEY_W-1:0] wr_grp_key;
  wire [NB-1:0] multi_hit;

  // Page hits are counted to two in groups of entries, then over the groups
  localparam integer HGROUP = ((RQ + WQ) % 8 == 0) ? 8 : (RQ + WQ);
  localparam integer HGROUPS = (RQ + WQ) / HGROUP;
  localparam [HGROUP-1:0] GROUP_ONE = 1;
  localparam [HGROUPS-1:0] GROUPS_ONE = 1;
  wire [NB-1:0] bank_busy;

  genvar b;
  genvar e;
  genvar g;

  // Order the entries of each group pairwise once for all banks, so that a bank's group
  // winner is one AND level behind the compares. Ties go to the lower slot.
  wire [RQ*RGROUP-1:0] rd_beats;
  wire [WQ*WGROUP-1:0] wr_beats;

  generate
    for (g = 0; g < RGROUPS; g = g + 1) begin : g_rd_order
      for (e = 0; e < RGROUP; e = e + 1) begin : g_row
        localparam integer I = g * RGROUP + e;
        assign rd_beats[I*RGROUP+e] = 1'b1;
        for (b = e + 1; b < RGROUP; b = b + 1) begin : g_pair
          localparam integer J = g * RGROUP + b;
          wire first_wins = rd_key[I*KEY_W+:KEY_W] >= rd_key[J*KEY_W+:KEY_W];
          assign rd_beats[I*RGROUP+b] = first_wins;
          assign rd_beats[J*RGROUP+e] = ~first_wins;
        end
      end
    end
    for (g = 0; g < WGROUPS; g = g + 1) begin : g_wr_order
      for (e = 0; e < WGROUP; e = e + 1) begin : g_row
        localparam integer I = g * WGROUP + e;
        assign wr_beats[I*WGROUP+e] = 1'b1;
        for (b = e + 1; b < WGROUP; b = b + 1) begin : g_pair
          localparam integer J = g * WGROUP + b;
          wire first_wins = wr_key[I*KEY_W+:KEY_W] >= wr_key[J*KEY_W+:KEY_W];
          assign wr_beats[I*WGROUP+b] = first_wins;
          assign wr_beats[J*WGROUP+e] = ~first_wins;
        end
      end
    end
  endgenerate

  generate
    for (b = 0; b < NB; b = b + 1) begin : g_bank
      wire [RQ-1:0] rd_in_bank;
      wire [WQ-1:0] wr_in_bank;
      for (e = 0; e < RQ; e = e + 1) begin : g_rd
        assign rd_in_bank[e] = (rd_bank[e*CHN_BANK_W+:CHN_BANK_W] == b);
      end
      for (e = 0; e < WQ; e = e + 1) begin : g_wr
        assign wr_in_bank[e] = (wr_bank[e*CHN_BANK_W+:CHN_BANK_W] == b);
      end
      wire [RQ-1:0] rd_cand = rd_elig & rd_in_bank;
      wire [WQ-1:0] wr_cand = wr_elig & wr_in_bank;

      for (g = 0; g < RGROUPS; g = g + 1) begin : g_rd_grp
        localparam integer GI = b * RGROUPS + g;
        localparam integer BASE = g * RGROUP;
        wire [RGROUP-1:0] cand = rd_cand[BASE+:RGROUP];
        wire [RGROUP-1:0] win;
        reg [RL_IDX_W-1:0] local_idx;
        reg [KEY_W-1:0] win_key;
        integer k;
        for (e = 0; e < RGROUP; e = e + 1) begin : g_win
          assign win[e] = cand[e] & (&(rd_beats[(BASE+e)*RGROUP+:RGROUP] | ~cand));
        end
        always @(*) begin
          local_idx = {RL_IDX_W{1'b0}};
          win_key   = {KEY_W{1'b0}};
          for (k = 0; k < RGROUP; k = k + 1) begin
            local_idx = local_idx | ({RL_IDX_W{win[k]}} & k[RL_IDX_W-1:0]);
            win_key   = win_key | ({KEY_W{win[k]}} & rd_key[(BASE+k)*KEY_W+:KEY_W]);
          end
        end
        assign rd_grp_found[GI] = |cand;
        assign rd_grp_key[GI*KEY_W+:KEY_W] = win_key;
        assign rd_grp_slot[GI*RQ_IDX_W+:RQ_IDX_W] = BASE[RQ_IDX_W-1:0] |
            {{(RQ_IDX_W - RL_IDX_W) {1'b0}}, local_idx};
      end

      for (g = 0; g < WGROUPS; g = g + 1) begin : g_wr_grp
        localparam integer GI = b * WGROUPS + g;
        localparam integer BASE = g * WGROUP;
        wire [WGROUP-1:0] cand = wr_cand[BASE+:WGROUP];
        wire [WGROUP-1:0] win;
        reg [WL_IDX_W-1:0] local_idx;
        reg [KEY_W-1:0] win_key;
        integer k;
        for (e = 0; e < WGROUP; e = e + 1) begin : g_win
          assign win[e] = cand[e] & (&(wr_beats[(BASE+e)*WGROUP+:WGROUP] | ~cand));
        end
        always @(*) begin
          local_idx = {WL_IDX_W{1'b0}};
          win_key   = {KEY_W{1'b0}};
          for (k = 0; k < WGROUP; k = k + 1) begin
            local_idx = local_idx | ({WL_IDX_W{win[k]}} & k[WL_IDX_W-1:0]);
            win_key   = win_key | ({KEY_W{win[k]}} & wr_key[(BASE+k)*KEY_W+:KEY_W]);
          end
        end
        assign wr_grp_found[GI] = |cand;
        assign wr_grp_key[GI*KEY_W+:KEY_W] = win_key;
        assign wr_grp_slot[GI*WQ_IDX_W+:WQ_IDX_W] = BASE[WQ_IDX_W-1:0] |
            {{(WQ_IDX_W - WL_IDX_W) {1'b0}}, local_idx};
      end

      // Two or more page hits queued in this bank
      wire [  RQ+WQ-1:0] hits = {wr_valid & wr_hit & wr_in_bank, rd_valid & rd_hit & rd_in_bank};
      wire [HGROUPS-1:0] hit_any;
      wire [HGROUPS-1:0] hit_two;
      for (g = 0; g < HGROUPS; g = g + 1) begin : g_hit_grp
        wire [HGROUP-1:0] part = hits[g*HGROUP+:HGROUP];
        assign hit_any[g] = |part;
        assign hit_two[g] = |(part & (part - GROUP_ONE));
      end
      assign multi_hit[b] = (|hit_two) | (|(hit_any & (hit_any - GROUPS_ONE)));
      assign bank_busy[b] = |(rd_valid & rd_in_bank) | (|(wr_valid & wr_in_bank));
    end
  endgenerate

  // Register the group winners
  reg [NB*RGROUPS-1:0] s1a_rd_v;
  reg [NB*RGROUPS*RQ_IDX_W-1:0] s1a_rd_slot;
  reg [NB*RGROUPS*KEY_W-1:0] s1a_rd_key;
  reg [NB*WGROUPS-1:0] s1a_wr_v;
  reg [NB*WGROUPS*WQ_IDX_W-1:0] s1a_wr_slot;
  reg [NB*WGROUPS*KEY_W-1:0] s1a_wr_key;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1a_rd_v <= {NB * RGROUPS{1'b0}};
      s1a_wr_v <= {NB * WGROUPS{1'b0}};
    end else begin
      s1a_rd_v <= rd_grp_found;
      s1a_wr_v <= wr_grp_found;
    end
  end

  always @(posedge clk) begin
    s1a_rd_slot <= rd_grp_slot;
    s1a_rd_key  <= rd_grp_key;
    s1a_wr_slot <= wr_grp_slot;
    s1a_wr_key  <= wr_grp_key;
  end

  // Pick among the group winners of each bank
  wire [NB-1:0] rd_found;
  wire [NB*RQ_IDX_W-1:0] rd_pick;
  wire [NB*KEY_W-1:0] rd_pick_key;
  wire [NB-1:0] wr_found;
  wire [NB*WQ_IDX_W-1:0] wr_pick;
  wire [NB*KEY_W-1:0] wr_pick_key;

  /* verilator lint_off PINCONNECTEMPTY */
  generate
    for (b = 0; b < NB; b = b + 1) begin : g_bank_1b
      wire [RG_IDX_W-1:0] rd_grp;
      wire [WG_IDX_W-1:0] wr_grp;
      chn_sched_pick #(
          .N(RGROUPS),
          .KEY_W(KEY_W),
          .IDX_W(RG_IDX_W),
          .FLAT(1)
      ) u_rd_pick (
          .valid(s1a_rd_v[b*RGROUPS+:RGROUPS]),
          .key(s1a_rd_key[b*RGROUPS*KEY_W+:RGROUPS*KEY_W]),
          .found(rd_found[b]),
          .index(rd_grp),
          .onehot(),
          .best_key(rd_pick_key[b*KEY_W+:KEY_W])
      );
      chn_sched_pick #(
          .N(WGROUPS),
          .KEY_W(KEY_W),
          .IDX_W(WG_IDX_W),
          .FLAT(1)
      ) u_wr_pick (
          .valid(s1a_wr_v[b*WGROUPS+:WGROUPS]),
          .key(s1a_wr_key[b*WGROUPS*KEY_W+:WGROUPS*KEY_W]),
          .found(wr_found[b]),
          .index(wr_grp),
          .onehot(),
          .best_key(wr_pick_key[b*KEY_W+:KEY_W])
      );
      wire [RQ_IDX_W-1:0] rd_slots[0:RGROUPS-1];
      wire [WQ_IDX_W-1:0] wr_slots[0:WGROUPS-1];
      for (g = 0; g < RGROUPS; g = g + 1) begin : g_rs
        assign rd_slots[g] = s1a_rd_slot[(b*RGROUPS+g)*RQ_IDX_W+:RQ_IDX_W];
      end
      for (g = 0; g < WGROUPS; g = g + 1) begin : g_ws
        assign wr_slots[g] = s1a_wr_slot[(b*WGROUPS+g)*WQ_IDX_W+:WQ_IDX_W];
      end
      assign rd_pick[b*RQ_IDX_W+:RQ_IDX_W] = rd_slots[rd_grp];
      assign wr_pick[b*WQ_IDX_W+:WQ_IDX_W] = wr_slots[wr_grp];
    end
  endgenerate
  /* verilator lint_on PINCONNECTEMPTY */

  // Oldest entry of the copy, in two steps like the candidates
  localparam integer ALL = RQ + WQ;
  localparam integer OGROUP = (ALL < 8) ? ALL : 8;
  localparam integer OGROUPS = ALL / OGROUP;
  localparam integer OL_IDX_W = $clog2(OGROUP);
  localparam integer OG_IDX_W = (OGROUPS > 1) ? $clog2(OGROUPS) : 1;
  wire [ALL-1:0] all_valid = {wr_valid, rd_valid};
  wire [ALL*AGE_W-1:0] all_age = {wr_age, rd_age};
  wire [OGROUPS-1:0] old_grp_found;
  wire [OGROUPS*AGE_W-1:0] old_grp_age;
  reg [OGROUPS-1:0] s1a_old_v;
  reg [OGROUPS*AGE_W-1:0] s1a_old_age;

  // Only the ages are needed, not the indexes
  /* verilator lint_off PINCONNECTEMPTY */
  generate
    for (g = 0; g < OGROUPS; g = g + 1) begin : g_old
      chn_sched_pick #(
          .N(OGROUP),
          .KEY_W(AGE_W),
          .IDX_W(OL_IDX_W),
          .FLAT(1)
      ) u_pick (
          .valid(all_valid[g*OGROUP+:OGROUP]),
          .key(all_age[g*OGROUP*AGE_W+:OGROUP*AGE_W]),
          .found(old_grp_found[g]),
          .index(),
          .onehot(),
          .best_key(old_grp_age[g*AGE_W+:AGE_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1a_old_v   <= {OGROUPS{1'b0}};
      s1a_old_age <= {OGROUPS * AGE_W{1'b0}};
    end else begin
      s1a_old_v   <= old_grp_found;
      s1a_old_age <= old_grp_age;
    end
  end

  wire oldest_found;
  wire [AGE_W-1:0] oldest_age;

  chn_sched_pick #(
      .N(OGROUPS),
      .KEY_W(AGE_W),
      .IDX_W(OG_IDX_W),
      .FLAT(1)
  ) u_oldest (
      .valid(s1a_old_v),
      .key(s1a_old_age),
      .found(oldest_found),
      .index(),
      .onehot(),
      .best_key(oldest_age)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Count eligible entries
  reg [RCNT_W-1:0] rd_elig_cnt;
  reg [WCNT_W-1:0] wr_elig_cnt;

  always @(*) begin
    rd_elig_cnt = {RCNT_W{1'b0}};
    for (i = 0; i < RQ; i = i + 1) begin
      rd_elig_cnt = rd_elig_cnt + {{(RCNT_W - 1) {1'b0}}, rd_elig[i]};
    end
    wr_elig_cnt = {WCNT_W{1'b0}};
    for (i = 0; i < WQ; i = i + 1) begin
      wr_elig_cnt = wr_elig_cnt + {{(WCNT_W - 1) {1'b0}}, wr_elig[i]};
    end
  end

  // Gather the fields of each bank's picks
  integer bk;
  reg [RQ_IDX_W-1:0] rs;
  reg [WQ_IDX_W-1:0] ws;
  reg [NB-1:0] rd_live_d;
  reg [NB-1:0] rd_hit_d;
  reg [NB-1:0] wr_live_d;
  reg [NB-1:0] wr_hit_d;
  reg [NB-1:0] rd_open_d;
  reg [NB*CHN_ROW_W-1:0] rd_row_d;
  reg [NB*CHN_COL_W-1:0] rd_col_d;
  reg [NB-1:0] rd_bl16_d;
  reg [NB-1:0] rd_half_d;
  reg [NB*CHN_PORT_W-1:0] rd_port_d;
  reg [NB*CHN_ROB_SLOT_W-1:0] rd_tag_d;
  reg [NB-1:0] wr_open_d;
  reg [NB*CHN_ROW_W-1:0] wr_row_d;
  reg [NB*CHN_COL_W-1:0] wr_col_d;
  reg [NB-1:0] wr_bl16_d;
  reg [NB-1:0] wr_half_d;
  reg [NB*CHN_PORT_W-1:0] wr_port_d;

  always @(*) begin
    rs = {RQ_IDX_W{1'b0}};
    ws = {WQ_IDX_W{1'b0}};
    for (bk = 0; bk < NB; bk = bk + 1) begin
      rs = rd_pick[bk*RQ_IDX_W+:RQ_IDX_W];
      ws = wr_pick[bk*WQ_IDX_W+:WQ_IDX_W];
      rd_live_d[bk] = rd_valid[rs];
      rd_hit_d[bk] = rd_hit[rs];
      wr_live_d[bk] = wr_valid[ws];
      wr_hit_d[bk] = wr_hit[ws];
      rd_open_d[bk] = rd_open[rs];
      rd_row_d[bk*CHN_ROW_W+:CHN_ROW_W] = rd_row[rs*CHN_ROW_W+:CHN_ROW_W];
      rd_col_d[bk*CHN_COL_W+:CHN_COL_W] = rd_col[rs*CHN_COL_W+:CHN_COL_W];
      rd_bl16_d[bk] = rd_bl16[rs];
      rd_half_d[bk] = rd_half[rs];
      rd_port_d[bk*CHN_PORT_W+:CHN_PORT_W] = rd_port[rs*CHN_PORT_W+:CHN_PORT_W];
      rd_tag_d[bk*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W] = rd_tag[rs*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W];
      wr_open_d[bk] = wr_open[ws];
      wr_row_d[bk*CHN_ROW_W+:CHN_ROW_W] = wr_row[ws*CHN_ROW_W+:CHN_ROW_W];
      wr_col_d[bk*CHN_COL_W+:CHN_COL_W] = wr_col[ws*CHN_COL_W+:CHN_COL_W];
      wr_bl16_d[bk] = wr_bl16[ws];
      wr_half_d[bk] = wr_half[ws];
      wr_port_d[bk*CHN_PORT_W+:CHN_PORT_W] = wr_port[ws*CHN_PORT_W+:CHN_PORT_W];
    end
  end

  // Rank for the global pick: class bits and the age on a log scale, so that stage 2
  // compares short keys
  function automatic [BUCKET_W-1:0] age_bucket(input [AGE_W-1:0] age);
    integer k;
    begin
      age_bucket = {BUCKET_W{1'b0}};
      for (k = 0; k < AGE_W; k = k + 1) begin
        if (age[k]) begin
          age_bucket = k[BUCKET_W-1:0] + {{(BUCKET_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  endfunction

  reg [NB*RANK_W-1:0] rd_rank_d;
  reg [NB*RANK_W-1:0] wr_rank_d;

  always @(*) begin
    for (bk = 0; bk < NB; bk = bk + 1) begin
      rd_rank_d[bk*RANK_W+:RANK_W] = {
        rd_pick_key[bk*KEY_W+AGE_W+1+:3], age_bucket(rd_pick_key[bk*KEY_W+:AGE_W])
      };
      wr_rank_d[bk*RANK_W+:RANK_W] = {
        wr_pick_key[bk*KEY_W+AGE_W+1+:3], age_bucket(wr_pick_key[bk*KEY_W+:AGE_W])
      };
    end
  end

  // Candidates of the next cycle's batch direction, and the other direction's banks to prepare.
  // Stage 2 picks from these, so that its direction register selects nothing ahead of the picks.
  // Page hits are kept apart by direction, so that each bank's hit selects its own readiness.
  // A bank is prepared for the other direction only without a candidate of the batch direction.
  wire [NB-1:0] rd_cand_d = rd_found & rd_live_d;
  wire [NB-1:0] wr_cand_d = wr_found & wr_live_d;
  wire [NB-1:0] rd_prep_d = rd_cand_d & ~rd_hit_d & ~rd_open_d & ~wr_cand_d;
  wire [NB-1:0] wr_prep_d = wr_cand_d & ~wr_hit_d & ~wr_open_d & ~rd_cand_d;

  // Register the candidates
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_rd_v <= {NB{1'b0}};
      s1_wr_v <= {NB{1'b0}};
      s1_multi_hit <= {NB{1'b0}};
      s1_bank_busy <= {NB{1'b0}};
      s1_col_rd_hit <= {NB{1'b0}};
      s1_col_wr_hit <= {NB{1'b0}};
      s1_col_miss <= {NB{1'b0}};
      s1_prep_want <= {NB{1'b0}};
      s1_rd_elig <= {RCNT_W{1'b0}};
      s1_wr_elig <= {WCNT_W{1'b0}};
      s1_rd_pri <= 1'b0;
      s1_wr_pri <= 1'b0;
      s1_oldest_age <= {AGE_W{1'b0}};
    end else begin
      s1_rd_v <= rd_cand_d;
      s1_wr_v <= wr_cand_d;
      s1_multi_hit <= multi_hit;
      s1_bank_busy <= bank_busy;
      s1_col_rd_hit <= {NB{~batch_wr_next}} & rd_cand_d & rd_hit_d;
      s1_col_wr_hit <= {NB{batch_wr_next}} & wr_cand_d & wr_hit_d;
      s1_col_miss <= batch_wr_next ? (wr_cand_d & ~wr_hit_d) : (rd_cand_d & ~rd_hit_d);
      s1_prep_want <= batch_wr_next ? rd_prep_d : wr_prep_d;
      s1_rd_elig <= rd_elig_cnt;
      s1_wr_elig <= wr_elig_cnt;
      s1_rd_pri <= |(rd_elig & rd_class);
      s1_wr_pri <= |(wr_elig & wr_class);
      s1_oldest_age <= oldest_found ? oldest_age : {AGE_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    s1_rd_slot <= rd_pick;
    for (bk = 0; bk < NB; bk = bk + 1) begin
      s1_rd_key[bk*KEY_W+:KEY_W] <= {
        rd_pick_key[bk*KEY_W+AGE_W+1+:3], rd_hit_d[bk], rd_pick_key[bk*KEY_W+:AGE_W]
      };
      s1_wr_key[bk*KEY_W+:KEY_W] <= {
        wr_pick_key[bk*KEY_W+AGE_W+1+:3], wr_hit_d[bk], wr_pick_key[bk*KEY_W+:AGE_W]
      };
    end
    s1_rd_row <= rd_row_d;
    s1_rd_col <= rd_col_d;
    s1_rd_bl16 <= rd_bl16_d;
    s1_rd_half <= rd_half_d;
    s1_rd_port <= rd_port_d;
    s1_rd_tag <= rd_tag_d;
    s1_wr_slot <= wr_pick;
    s1_wr_row <= wr_row_d;
    s1_wr_col <= wr_col_d;
    s1_wr_bl16 <= wr_bl16_d;
    s1_wr_half <= wr_half_d;
    s1_wr_port <= wr_port_d;
    s1_col_open <= batch_wr_next ? wr_open_d : rd_open_d;
    s1_col_rank <= batch_wr_next ? wr_rank_d : rd_rank_d;
    s1_prep_rank <= batch_wr_next ? rd_rank_d : wr_rank_d;
  end

endmodule
