// Command queue copy

module chn_queue #(
    parameter integer NUM_PORTS = 6,
    parameter integer RQ_DEPTH  = 64,
    parameter integer WQ_DEPTH  = 32,
    parameter integer NUM_BANKS = 16
) (
    clk,
    rst_n,
    cfg_port,
    starve_bound,
    port_rd_hi,
    port_wr_hi,
    port_rd_limited,
    port_wr_limited,
    wr_held,
    adm_rd_en,
    adm_rd_lr,
    adm_rd_tag,
    adm_rd_port,
    adm_wr_en,
    adm_wr_lr,
    adm_wr_port,
    iss_rd_en,
    iss_rd_slot,
    iss_rd_take,
    iss_wr_en,
    iss_wr_slot,
    iss_wr_take,
    iss_cd,
    tm_bank_open,
    tm_bank_row,
    rd_full,
    wr_free_slot,
    wr_full,
    rd_port_count,
    wr_port_count,
    rd_count,
    wr_count,
    count_settling,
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
    wr_hit
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer RQ = RQ_DEPTH;
  localparam integer WQ = WQ_DEPTH;
  localparam integer RQ_IDX_W = $clog2(RQ);
  localparam integer WQ_IDX_W = $clog2(WQ);
  localparam integer SLOT_W = (RQ_IDX_W > WQ_IDX_W) ? RQ_IDX_W : WQ_IDX_W;
  localparam integer CNT_W = $clog2(RQ + 1);
  localparam integer WCNT_W = $clog2(WQ + 1);
  localparam integer AGE_W = CHN_CP_AGE_W;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam integer LINE_W = CHN_BANK_W + CHN_ROW_W + CHN_COL_W;
  localparam integer NB_IDX_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;

  input wire clk;
  input wire rst_n;
  input wire [NUM_PORTS*CHN_CP_W-1:0] cfg_port;
  input wire [CHN_CP_AGE_W-1:0] starve_bound;
  input wire [NUM_PORTS-1:0] port_rd_hi;
  input wire [NUM_PORTS-1:0] port_wr_hi;
  input wire [NUM_PORTS-1:0] port_rd_limited;
  input wire [NUM_PORTS-1:0] port_wr_limited;
  input wire [WQ-1:0] wr_held;
  input wire adm_rd_en;
  input wire [CHN_LR_W-1:0] adm_rd_lr;
  input wire [CHN_ROB_SLOT_W-1:0] adm_rd_tag;
  input wire [CHN_PORT_W-1:0] adm_rd_port;
  input wire adm_wr_en;
  input wire [CHN_LR_W-1:0] adm_wr_lr;
  input wire [CHN_PORT_W-1:0] adm_wr_port;
  input wire iss_rd_en;
  input wire [RQ_IDX_W-1:0] iss_rd_slot;
  input wire [NUM_PORTS-1:0] iss_rd_take;
  input wire iss_wr_en;
  input wire [WQ_IDX_W-1:0] iss_wr_slot;
  input wire [NUM_PORTS-1:0] iss_wr_take;
  input wire [2*CHN_CD_W-1:0] iss_cd;
  input wire [NUM_BANKS-1:0] tm_bank_open;
  input wire [NUM_BANKS*CHN_ROW_W-1:0] tm_bank_row;
  output wire rd_full;
  output reg [WQ_IDX_W-1:0] wr_free_slot;
  output wire wr_full;
  output wire [NUM_PORTS*CNT_W-1:0] rd_port_count;
  output wire [NUM_PORTS*CNT_W-1:0] wr_port_count;
  output wire [CNT_W-1:0] rd_count;
  output wire count_settling;
  output wire [WCNT_W-1:0] wr_count;
  output wire [RQ-1:0] rd_valid;
  output wire [RQ-1:0] rd_linked;
  output wire [RQ-1:0] rd_follow;
  output wire [RQ*CHN_BANK_W-1:0] rd_bank;
  output wire [RQ*CHN_ROW_W-1:0] rd_row;
  output wire [RQ*CHN_COL_W-1:0] rd_col;
  output wire [RQ-1:0] rd_bl16;
  output wire [RQ-1:0] rd_half;
  output wire [RQ*CHN_PORT_W-1:0] rd_port;
  output wire [RQ*CHN_ROB_SLOT_W-1:0] rd_tag;
  output wire [RQ*AGE_W-1:0] rd_age;
  output wire [RQ-1:0] rd_starve;
  output wire [RQ-1:0] rd_urgent;
  output wire [RQ-1:0] rd_tier;
  output wire [RQ-1:0] rd_limited;
  output wire [RQ-1:0] rd_open;
  output wire [RQ-1:0] rd_hit;
  output wire [WQ-1:0] wr_valid;
  output wire [WQ-1:0] wr_linked;
  output wire [WQ-1:0] wr_follow;
  output wire [WQ*CHN_BANK_W-1:0] wr_bank;
  output wire [WQ*CHN_ROW_W-1:0] wr_row;
  output wire [WQ*CHN_COL_W-1:0] wr_col;
  output wire [WQ-1:0] wr_bl16;
  output wire [WQ-1:0] wr_half;
  output wire [WQ*CHN_PORT_W-1:0] wr_port;
  output wire [WQ*AGE_W-1:0] wr_age;
  output wire [WQ-1:0] wr_starve;
  output wire [WQ-1:0] wr_urgent;
  output wire [WQ-1:0] wr_tier;
  output wire [WQ-1:0] wr_limited;
  output wire [WQ-1:0] wr_open;
  output wire [WQ-1:0] wr_hit;

  integer i;
  integer p;

  // Read entries
  reg [RQ-1:0] rd_v_q;
  reg [RQ-1:0] rd_gen_q;
  reg [RQ-1:0] rd_tail_q;
  reg [RQ-1:0] rd_link_v_q;
  reg [RQ-1:0] rd_link_wr_q;
  reg [RQ*SLOT_W-1:0] rd_link_slot_q;
  reg [RQ-1:0] rd_link_gen_q;
  reg [RQ*AGE_W-1:0] rd_age_q;
  reg [RQ-1:0] rd_starve_q;
  reg [RQ-1:0] rd_urgent_q;
  reg [RQ-1:0] rd_tier_q;
  reg [RQ-1:0] rd_limited_q;
  reg [RQ-1:0] rd_open_q;
  reg [RQ-1:0] rd_hit_q;
  reg [RQ*CHN_LR_W-1:0] rd_lr_q;
  reg [RQ*CHN_PORT_W-1:0] rd_port_q;
  reg [RQ*CHN_ROB_SLOT_W-1:0] rd_tag_q;

  // Write entries
  reg [WQ-1:0] wr_v_q;
  reg [WQ-1:0] wr_gen_q;
  reg [WQ-1:0] wr_tail_q;
  reg [WQ-1:0] wr_link_v_q;
  reg [WQ-1:0] wr_link_wr_q;
  reg [WQ*SLOT_W-1:0] wr_link_slot_q;
  reg [WQ-1:0] wr_link_gen_q;
  reg [WQ*AGE_W-1:0] wr_age_q;
  reg [WQ-1:0] wr_starve_q;
  reg [WQ-1:0] wr_urgent_q;
  reg [WQ-1:0] wr_tier_q;
  reg [WQ-1:0] wr_limited_q;
  reg [WQ-1:0] wr_open_q;
  reg [WQ-1:0] wr_hit_q;
  reg [WQ*CHN_LR_W-1:0] wr_lr_q;
  reg [WQ*CHN_PORT_W-1:0] wr_port_q;

  // Counters
  reg [NUM_PORTS*CNT_W-1:0] rd_port_cnt_q;
  reg [NUM_PORTS*CNT_W-1:0] wr_port_cnt_q;
  reg [CNT_W-1:0] rd_cnt_q;
  reg [WCNT_W-1:0] wr_cnt_q;

  // Configuration views
  localparam integer PORT_SPAN = 1 << CHN_PORT_W;
  reg [PORT_SPAN-1:0] port_lat_crit;
  reg [PORT_SPAN*AGE_W-1:0] port_age_bound;
  reg [PORT_SPAN-1:0] rd_hi_all;
  reg [PORT_SPAN-1:0] wr_hi_all;
  reg [PORT_SPAN-1:0] rd_limited_all;
  reg [PORT_SPAN-1:0] wr_limited_all;

  always @(*) begin
    port_lat_crit = {PORT_SPAN{1'b0}};
    port_age_bound = {PORT_SPAN * AGE_W{1'b1}};
    rd_hi_all = {PORT_SPAN{1'b0}};
    wr_hi_all = {PORT_SPAN{1'b0}};
    rd_limited_all = {PORT_SPAN{1'b0}};
    wr_limited_all = {PORT_SPAN{1'b0}};
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      rd_hi_all[p] = port_rd_hi[p];
      wr_hi_all[p] = port_wr_hi[p];
      rd_limited_all[p] = port_rd_limited[p];
      wr_limited_all[p] = port_wr_limited[p];
      port_lat_crit[p] = cfg_port[p*CHN_CP_W+CHN_CP_LAT_CRIT];
      port_age_bound[p*AGE_W+:AGE_W] = cfg_port[p*CHN_CP_W+CHN_CP_AGE_BOUND+:AGE_W];
    end
  end

  // Pick the lowest free slots
  reg [RQ_IDX_W-1:0] rd_free_slot;
  wire [RQ-1:0] rd_free = ~rd_v_q;
  wire [WQ-1:0] wr_free = ~wr_v_q & ~wr_held;
  wire [RQ-1:0] rd_free_oh = rd_free & (~rd_free + {{(RQ - 1) {1'b0}}, 1'b1});
  wire [WQ-1:0] wr_free_oh = wr_free & (~wr_free + {{(WQ - 1) {1'b0}}, 1'b1});

  always @(*) begin
    rd_free_slot = {RQ_IDX_W{1'b0}};
    for (i = 0; i < RQ; i = i + 1) begin
      rd_free_slot = rd_free_slot | ({RQ_IDX_W{rd_free_oh[i]}} & i[RQ_IDX_W-1:0]);
    end
    wr_free_slot = {WQ_IDX_W{1'b0}};
    for (i = 0; i < WQ; i = i + 1) begin
      wr_free_slot = wr_free_slot | ({WQ_IDX_W{wr_free_oh[i]}} & i[WQ_IDX_W-1:0]);
    end
  end

  assign rd_full = ~|rd_free;
  assign wr_full = ~|wr_free;

  // Entries admitted in the previous cycle get their hazard link and bank tags now, from
  // registers, which keeps the port arbitration out of these paths
  wire [LINE_W-1:0] new_rd_line = adm_rd_lr[CHN_LR_COL+:LINE_W];
  wire [LINE_W-1:0] new_wr_line = adm_wr_lr[CHN_LR_COL+:LINE_W];
  reg pend_rd_q;
  reg pend_wr_q;
  reg [RQ_IDX_W-1:0] pend_rd_slot_q;
  reg [WQ_IDX_W-1:0] pend_wr_slot_q;
  reg [LINE_W-1:0] pend_rd_line_q;
  reg [LINE_W-1:0] pend_wr_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_rd_q <= 1'b0;
      pend_wr_q <= 1'b0;
    end else begin
      pend_rd_q <= adm_rd_en;
      pend_wr_q <= adm_wr_en;
    end
  end

  always @(posedge clk) begin
    pend_rd_slot_q <= rd_free_slot;
    pend_wr_slot_q <= wr_free_slot;
    pend_rd_line_q <= new_rd_line;
    pend_wr_line_q <= new_wr_line;
  end

  // A read and a write of one line admitted together, compared from the registered lines
  // to keep the port arbitration out of the compare
  wire pend_pair = pend_rd_q & pend_wr_q & (pend_rd_line_q == pend_wr_line_q);
  wire [RQ-1:0] pend_rd_oh = {{(RQ - 1) {1'b0}}, pend_rd_q} << pend_rd_slot_q;
  wire [WQ-1:0] pend_wr_oh = {{(WQ - 1) {1'b0}}, pend_wr_q} << pend_wr_slot_q;

  // Find the youngest entry of each pending line
  reg [RQ-1:0] rd_hit_by_rd;
  reg [RQ-1:0] rd_hit_by_wr;
  reg [WQ-1:0] wr_hit_by_rd;
  reg [WQ-1:0] wr_hit_by_wr;

  always @(*) begin
    for (i = 0; i < RQ; i = i + 1) begin
      rd_hit_by_rd[i] = pend_rd_q & rd_v_q[i] & rd_tail_q[i] &
          (rd_lr_q[i*CHN_LR_W+CHN_LR_COL+:LINE_W] == pend_rd_line_q);
      rd_hit_by_wr[i] = pend_wr_q & rd_v_q[i] & rd_tail_q[i] &
          (rd_lr_q[i*CHN_LR_W+CHN_LR_COL+:LINE_W] == pend_wr_line_q);
    end
    for (i = 0; i < WQ; i = i + 1) begin
      wr_hit_by_rd[i] = pend_rd_q & wr_v_q[i] & wr_tail_q[i] &
          (wr_lr_q[i*CHN_LR_W+CHN_LR_COL+:LINE_W] == pend_rd_line_q);
      wr_hit_by_wr[i] = pend_wr_q & wr_v_q[i] & wr_tail_q[i] &
          (wr_lr_q[i*CHN_LR_W+CHN_LR_COL+:LINE_W] == pend_wr_line_q);
    end
  end

  // Encode the predecessor of each pending entry
  reg [SLOT_W-1:0] rd_pred_slot;
  reg rd_pred_gen;
  reg rd_pred_wr;
  reg [SLOT_W-1:0] wr_pred_slot;
  reg wr_pred_gen;
  reg wr_pred_wr;

  always @(*) begin
    rd_pred_slot = {SLOT_W{1'b0}};
    rd_pred_gen  = 1'b0;
    wr_pred_slot = {SLOT_W{1'b0}};
    wr_pred_gen  = 1'b0;
    for (i = 0; i < RQ; i = i + 1) begin
      rd_pred_slot = rd_pred_slot | ({SLOT_W{rd_hit_by_rd[i]}} & i[SLOT_W-1:0]);
      rd_pred_gen  = rd_pred_gen | (rd_hit_by_rd[i] & rd_gen_q[i]);
      wr_pred_slot = wr_pred_slot | ({SLOT_W{rd_hit_by_wr[i]}} & i[SLOT_W-1:0]);
      wr_pred_gen  = wr_pred_gen | (rd_hit_by_wr[i] & rd_gen_q[i]);
    end
    for (i = 0; i < WQ; i = i + 1) begin
      rd_pred_slot = rd_pred_slot | ({SLOT_W{wr_hit_by_rd[i]}} & i[SLOT_W-1:0]);
      rd_pred_gen  = rd_pred_gen | (wr_hit_by_rd[i] & wr_gen_q[i]);
      wr_pred_slot = wr_pred_slot | ({SLOT_W{wr_hit_by_wr[i]}} & i[SLOT_W-1:0]);
      wr_pred_gen  = wr_pred_gen | (wr_hit_by_wr[i] & wr_gen_q[i]);
    end
    rd_pred_wr = |wr_hit_by_rd;
    wr_pred_wr = |wr_hit_by_wr;
  end

  // A read admitted with a write to its line is ordered behind that write
  wire new_rd_link_v = pend_pair | (|rd_hit_by_rd) | (|wr_hit_by_rd);
  wire new_rd_link_wr = pend_pair | rd_pred_wr;
  wire [SLOT_W-1:0] new_rd_link_slot = pend_pair ?
      {{(SLOT_W - WQ_IDX_W) {1'b0}}, pend_wr_slot_q} : rd_pred_slot;
  wire new_rd_link_gen = pend_pair ? wr_gen_q[pend_wr_slot_q] : rd_pred_gen;
  wire new_wr_link_v = (|rd_hit_by_wr) | (|wr_hit_by_wr);
  wire [RQ-1:0] rd_tail_clear = rd_hit_by_rd | rd_hit_by_wr;
  wire [WQ-1:0] wr_tail_clear = wr_hit_by_rd | wr_hit_by_wr;

  // Bank state of the pending entries, from the timing engine's view of last cycle
  wire [NB_IDX_W-1:0] pend_rd_bank = pend_rd_line_q[CHN_LR_BANK-CHN_LR_COL+:NB_IDX_W];
  wire [NB_IDX_W-1:0] pend_wr_bank = pend_wr_line_q[CHN_LR_BANK-CHN_LR_COL+:NB_IDX_W];
  wire pend_rd_open = tm_bank_open[pend_rd_bank];
  wire pend_wr_open = tm_bank_open[pend_wr_bank];
  wire pend_rd_hit = pend_rd_open & (tm_bank_row[pend_rd_bank*CHN_ROW_W+:CHN_ROW_W] ==
                                     pend_rd_line_q[CHN_LR_ROW-CHN_LR_COL+:CHN_ROW_W]);
  wire pend_wr_hit = pend_wr_open & (tm_bank_row[pend_wr_bank*CHN_ROW_W+:CHN_ROW_W] ==
                                     pend_wr_line_q[CHN_LR_ROW-CHN_LR_COL+:CHN_ROW_W]);

  // Tell whether a link's target has left or been reused
  function link_met;
    input link_wr;
    input [SLOT_W-1:0] slot;
    input link_gen;
    input [RQ-1:0] rd_v;
    input [RQ-1:0] rd_gen;
    input [WQ-1:0] wr_v;
    input [WQ-1:0] wr_gen;
    begin
      if (link_wr) begin
        link_met = ~wr_v[slot[WQ_IDX_W-1:0]] | (wr_gen[slot[WQ_IDX_W-1:0]] != link_gen);
      end else begin
        link_met = ~rd_v[slot[RQ_IDX_W-1:0]] | (rd_gen[slot[RQ_IDX_W-1:0]] != link_gen);
      end
    end
  endfunction

  // Clear links whose target has left or been reused
  reg [RQ-1:0] rd_link_done;
  reg [WQ-1:0] wr_link_done;

  always @(*) begin
    for (i = 0; i < RQ; i = i + 1) begin
      rd_link_done[i] = ~pend_rd_oh[i] & link_met(
        rd_link_wr_q[i],
        rd_link_slot_q[i*SLOT_W+:SLOT_W],
        rd_link_gen_q[i],
        rd_v_q,
        rd_gen_q,
        wr_v_q,
        wr_gen_q
      );
    end
    for (i = 0; i < WQ; i = i + 1) begin
      wr_link_done[i] = ~pend_wr_oh[i] & link_met(
        wr_link_wr_q[i],
        wr_link_slot_q[i*SLOT_W+:SLOT_W],
        wr_link_gen_q[i],
        rd_v_q,
        rd_gen_q,
        wr_v_q,
        wr_gen_q
      );
    end
  end

  // Track bank state per entry
  wire [RQ-1:0] rd_open_upd;
  wire [RQ-1:0] rd_hit_upd;
  wire [WQ-1:0] wr_open_upd;
  wire [WQ-1:0] wr_hit_upd;

  genvar g;
  generate
    for (g = 0; g < RQ; g = g + 1) begin : g_rd_tag
      chn_queue_tag u_tag (
          .open_in(pend_rd_oh[g] ? pend_rd_open : rd_open_q[g]),
          .hit_in(pend_rd_oh[g] ? pend_rd_hit : rd_hit_q[g]),
          .bank(rd_lr_q[g*CHN_LR_W+CHN_LR_BANK+:CHN_BANK_W]),
          .row(rd_lr_q[g*CHN_LR_W+CHN_LR_ROW+:CHN_ROW_W]),
          .iss_cd(iss_cd),
          .open_out(rd_open_upd[g]),
          .hit_out(rd_hit_upd[g])
      );
    end
    for (g = 0; g < WQ; g = g + 1) begin : g_wr_tag
      chn_queue_tag u_tag (
          .open_in(pend_wr_oh[g] ? pend_wr_open : wr_open_q[g]),
          .hit_in(pend_wr_oh[g] ? pend_wr_hit : wr_hit_q[g]),
          .bank(wr_lr_q[g*CHN_LR_W+CHN_LR_BANK+:CHN_BANK_W]),
          .row(wr_lr_q[g*CHN_LR_W+CHN_LR_ROW+:CHN_ROW_W]),
          .iss_cd(iss_cd),
          .open_out(wr_open_upd[g]),
          .hit_out(wr_hit_upd[g])
      );
    end
  endgenerate

  // Step an entry's age and flag it against the starvation and urgency bounds, as
  // {starve, urgent, age}
  function [AGE_W+1:0] age_next;
    input alloc;
    input [AGE_W-1:0] age;
    input [CHN_PORT_W-1:0] port;
    input [AGE_W-1:0] bound;
    input [PORT_SPAN-1:0] lat_crit;
    input [PORT_SPAN*AGE_W-1:0] age_bound;
    reg [AGE_W-1:0] stepped;
    begin
      stepped = (age == AGE_MAX) ? age : age + {{(AGE_W - 1) {1'b0}}, 1'b1};
      age_next = {
        ~alloc & (stepped > bound),
        ~alloc & lat_crit[port] & (stepped > age_bound[port*AGE_W+:AGE_W]),
        alloc ? {AGE_W{1'b0}} : stepped
      };
    end
  endfunction

  // Next ages and their flags. An entry allocated this cycle starts at age 0, which is never
  // past a bound, so the compares run on the old entries' ports and ages alone.
  wire [RQ-1:0] alloc_rd = rd_free_oh & {RQ{adm_rd_en}};
  wire [WQ-1:0] alloc_wr = wr_free_oh & {WQ{adm_wr_en}};
  reg [RQ*AGE_W-1:0] rd_age_d;
  reg [WQ*AGE_W-1:0] wr_age_d;
  reg [RQ-1:0] rd_starve_d;
  reg [RQ-1:0] rd_urgent_d;
  reg [WQ-1:0] wr_starve_d;
  reg [WQ-1:0] wr_urgent_d;
  reg [RQ-1:0] rd_tier_d;
  reg [RQ-1:0] rd_limited_d;
  reg [WQ-1:0] wr_tier_d;
  reg [WQ-1:0] wr_limited_d;

  always @(*) begin
    for (i = 0; i < RQ; i = i + 1) begin
      {rd_starve_d[i], rd_urgent_d[i], rd_age_d[i*AGE_W+:AGE_W]} = age_next(
        alloc_rd[i],
        rd_age_q[i*AGE_W+:AGE_W],
        rd_port_q[i*CHN_PORT_W+:CHN_PORT_W],
        starve_bound,
        port_lat_crit,
        port_age_bound
      );
      rd_tier_d[i] = rd_hi_all[rd_port_q[i*CHN_PORT_W+:CHN_PORT_W]];
      rd_limited_d[i] = rd_limited_all[rd_port_q[i*CHN_PORT_W+:CHN_PORT_W]];
    end
    for (i = 0; i < WQ; i = i + 1) begin
      {wr_starve_d[i], wr_urgent_d[i], wr_age_d[i*AGE_W+:AGE_W]} = age_next(
        alloc_wr[i],
        wr_age_q[i*AGE_W+:AGE_W],
        wr_port_q[i*CHN_PORT_W+:CHN_PORT_W],
        starve_bound,
        port_lat_crit,
        port_age_bound
      );
      wr_tier_d[i] = wr_hi_all[wr_port_q[i*CHN_PORT_W+:CHN_PORT_W]];
      wr_limited_d[i] = wr_limited_all[wr_port_q[i*CHN_PORT_W+:CHN_PORT_W]];
    end
  end

  // Next control bits of an entry, as {valid, generation, tail, link, open, hit}, from its
  // present {valid, generation, tail, link}
  localparam integer CTL_W = 6;
  localparam integer LINK_CTL_W = 4;
  function [CTL_W-1:0] entry_next;
    input alloc;
    input issue;
    input pend;
    input pend_tail;
    input pend_link;
    input tail_clear;
    input link_done;
    input open_upd;
    input hit_upd;
    input [LINK_CTL_W-1:0] ctl;
    begin
      if (alloc) begin
        entry_next = {1'b1, ~ctl[2], 1'b0, 1'b1, 1'b0, 1'b0};
      end else begin
        entry_next = {
          ctl[3] & ~issue,
          ctl[2],
          pend ? pend_tail : ctl[1] & ~tail_clear,
          pend ? pend_link : ctl[0] & ~link_done,
          open_upd,
          hit_upd
        };
      end
    end
  endfunction

  // Update read control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_v_q <= {RQ{1'b0}};
      rd_gen_q <= {RQ{1'b0}};
      rd_tail_q <= {RQ{1'b0}};
      rd_link_v_q <= {RQ{1'b0}};
      rd_age_q <= {RQ * AGE_W{1'b0}};
      rd_starve_q <= {RQ{1'b0}};
      rd_urgent_q <= {RQ{1'b0}};
      rd_tier_q <= {RQ{1'b0}};
      rd_limited_q <= {RQ{1'b0}};
      rd_open_q <= {RQ{1'b0}};
      rd_hit_q <= {RQ{1'b0}};
    end else begin
      rd_age_q <= rd_age_d;
      rd_starve_q <= rd_starve_d & (rd_v_q | rd_free_oh);
      rd_urgent_q <= rd_urgent_d & (rd_v_q | rd_free_oh);
      rd_tier_q <= rd_tier_d;
      rd_limited_q <= rd_limited_d;
      for (i = 0; i < RQ; i = i + 1) begin
        {rd_v_q[i], rd_gen_q[i], rd_tail_q[i], rd_link_v_q[i], rd_open_q[i], rd_hit_q[i]} <=
            entry_next(
            alloc_rd[i],
            iss_rd_en & (iss_rd_slot == i[RQ_IDX_W-1:0]),
            pend_rd_oh[i],
            1'b1,
            new_rd_link_v,
            rd_tail_clear[i],
            rd_link_done[i],
            rd_open_upd[i],
            rd_hit_upd[i],
            {
              rd_v_q[i], rd_gen_q[i], rd_tail_q[i], rd_link_v_q[i]
            }
        );
      end
    end
  end

  // Capture read payload at admission
  always @(posedge clk) begin
    for (i = 0; i < RQ; i = i + 1) begin
      if (adm_rd_en && rd_free_oh[i]) begin
        rd_lr_q[i*CHN_LR_W+:CHN_LR_W] <= adm_rd_lr;
        rd_port_q[i*CHN_PORT_W+:CHN_PORT_W] <= adm_rd_port;
        rd_tag_q[i*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W] <= adm_rd_tag;
        rd_link_wr_q[i] <= 1'b1;
      end else if (pend_rd_oh[i]) begin
        rd_link_wr_q[i] <= new_rd_link_wr;
        rd_link_slot_q[i*SLOT_W+:SLOT_W] <= new_rd_link_slot;
        rd_link_gen_q[i] <= new_rd_link_gen;
      end
    end
  end

  // Update write control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_v_q <= {WQ{1'b0}};
      wr_gen_q <= {WQ{1'b0}};
      wr_tail_q <= {WQ{1'b0}};
      wr_link_v_q <= {WQ{1'b0}};
      wr_age_q <= {WQ * AGE_W{1'b0}};
      wr_starve_q <= {WQ{1'b0}};
      wr_urgent_q <= {WQ{1'b0}};
      wr_tier_q <= {WQ{1'b0}};
      wr_limited_q <= {WQ{1'b0}};
      wr_open_q <= {WQ{1'b0}};
      wr_hit_q <= {WQ{1'b0}};
    end else begin
      wr_age_q <= wr_age_d;
      wr_starve_q <= wr_starve_d & (wr_v_q | wr_free_oh);
      wr_urgent_q <= wr_urgent_d & (wr_v_q | wr_free_oh);
      wr_tier_q <= wr_tier_d;
      wr_limited_q <= wr_limited_d;
      for (i = 0; i < WQ; i = i + 1) begin
        {wr_v_q[i], wr_gen_q[i], wr_tail_q[i], wr_link_v_q[i], wr_open_q[i], wr_hit_q[i]} <=
            entry_next(
            alloc_wr[i],
            iss_wr_en & (iss_wr_slot == i[WQ_IDX_W-1:0]),
            pend_wr_oh[i],
            ~pend_pair,
            new_wr_link_v,
            wr_tail_clear[i],
            wr_link_done[i],
            wr_open_upd[i],
            wr_hit_upd[i],
            {
              wr_v_q[i], wr_gen_q[i], wr_tail_q[i], wr_link_v_q[i]
            }
        );
      end
    end
  end

  // Capture write payload at admission
  always @(posedge clk) begin
    for (i = 0; i < WQ; i = i + 1) begin
      if (adm_wr_en && wr_free_oh[i]) begin
        wr_lr_q[i*CHN_LR_W+:CHN_LR_W] <= adm_wr_lr;
        wr_port_q[i*CHN_PORT_W+:CHN_PORT_W] <= adm_wr_port;
        wr_link_wr_q[i] <= 1'b0;
      end else if (pend_wr_oh[i]) begin
        wr_link_wr_q[i] <= wr_pred_wr;
        wr_link_slot_q[i*SLOT_W+:SLOT_W] <= wr_pred_slot;
        wr_link_gen_q[i] <= wr_pred_gen;
      end
    end
  end

  // Count entries per port and per direction
  // Per-port counts drop one cycle after the issue, which keeps them off the pick's path
  reg [NUM_PORTS-1:0] rd_take_q;
  reg [NUM_PORTS-1:0] wr_take_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_take_q <= {NUM_PORTS{1'b0}};
      wr_take_q <= {NUM_PORTS{1'b0}};
    end else begin
      rd_take_q <= iss_rd_take & {NUM_PORTS{iss_rd_en}};
      wr_take_q <= iss_wr_take & {NUM_PORTS{iss_wr_en}};
    end
  end

  // Step a count up and down by one
  function [CNT_W-1:0] count_step;
    input [CNT_W-1:0] count;
    input up;
    input down;
    begin
      count_step = count + {{(CNT_W - 1) {1'b0}}, up} - {{(CNT_W - 1) {1'b0}}, down};
    end
  endfunction

  reg [NUM_PORTS*CNT_W-1:0] rd_port_cnt_d;
  reg [NUM_PORTS*CNT_W-1:0] wr_port_cnt_d;

  always @(*) begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      rd_port_cnt_d[p*CNT_W+:CNT_W] = count_step(rd_port_cnt_q[p*CNT_W+:CNT_W], adm_rd_en &
                                                 (adm_rd_port == p[CHN_PORT_W-1:0]), rd_take_q[p]);
      wr_port_cnt_d[p*CNT_W+:CNT_W] = count_step(wr_port_cnt_q[p*CNT_W+:CNT_W], adm_wr_en &
                                                 (adm_wr_port == p[CHN_PORT_W-1:0]), wr_take_q[p]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_port_cnt_q <= {NUM_PORTS * CNT_W{1'b0}};
      wr_port_cnt_q <= {NUM_PORTS * CNT_W{1'b0}};
      rd_cnt_q <= {CNT_W{1'b0}};
      wr_cnt_q <= {WCNT_W{1'b0}};
    end else begin
      rd_port_cnt_q <= rd_port_cnt_d;
      wr_port_cnt_q <= wr_port_cnt_d;
      rd_cnt_q <= rd_cnt_q + {{(CNT_W - 1) {1'b0}}, adm_rd_en} - {{(CNT_W - 1) {1'b0}}, iss_rd_en};
      wr_cnt_q <= wr_cnt_q + {{(WCNT_W - 1) {1'b0}}, adm_wr_en} - {{(WCNT_W - 1) {1'b0}}, iss_wr_en};
    end
  end

  // Entry views
  assign rd_port_count = rd_port_cnt_q;
  assign wr_port_count = wr_port_cnt_q;
  assign rd_count = rd_cnt_q;
  assign count_settling = (|rd_take_q) | (|wr_take_q);
  assign wr_count = wr_cnt_q;
  assign rd_valid = rd_v_q;
  assign rd_linked = rd_link_v_q;
  assign rd_follow = ~rd_tail_q;
  assign rd_port = rd_port_q;
  assign rd_tag = rd_tag_q;
  assign rd_age = rd_age_q;
  assign rd_starve = rd_starve_q;
  assign rd_urgent = rd_urgent_q;
  assign rd_tier = rd_tier_q;
  assign rd_limited = rd_limited_q;
  assign rd_open = rd_open_q;
  assign rd_hit = rd_hit_q;
  assign wr_valid = wr_v_q;
  assign wr_linked = wr_link_v_q;
  assign wr_follow = ~wr_tail_q;
  assign wr_port = wr_port_q;
  assign wr_age = wr_age_q;
  assign wr_starve = wr_starve_q;
  assign wr_urgent = wr_urgent_q;
  assign wr_tier = wr_tier_q;
  assign wr_limited = wr_limited_q;
  assign wr_open = wr_open_q;
  assign wr_hit = wr_hit_q;

  generate
    for (g = 0; g < RQ; g = g + 1) begin : g_rd_view
      assign rd_bank[g*CHN_BANK_W+:CHN_BANK_W] = rd_lr_q[g*CHN_LR_W+CHN_LR_BANK+:CHN_BANK_W];
      assign rd_row[g*CHN_ROW_W+:CHN_ROW_W] = rd_lr_q[g*CHN_LR_W+CHN_LR_ROW+:CHN_ROW_W];
      assign rd_col[g*CHN_COL_W+:CHN_COL_W] = rd_lr_q[g*CHN_LR_W+CHN_LR_COL+:CHN_COL_W];
      assign rd_bl16[g] = rd_lr_q[g*CHN_LR_W+CHN_LR_BL16];
      assign rd_half[g] = rd_lr_q[g*CHN_LR_W+CHN_LR_HALF];
    end
    for (g = 0; g < WQ; g = g + 1) begin : g_wr_view
      assign wr_bank[g*CHN_BANK_W+:CHN_BANK_W] = wr_lr_q[g*CHN_LR_W+CHN_LR_BANK+:CHN_BANK_W];
      assign wr_row[g*CHN_ROW_W+:CHN_ROW_W] = wr_lr_q[g*CHN_LR_W+CHN_LR_ROW+:CHN_ROW_W];
      assign wr_col[g*CHN_COL_W+:CHN_COL_W] = wr_lr_q[g*CHN_LR_W+CHN_LR_COL+:CHN_COL_W];
      assign wr_bl16[g] = wr_lr_q[g*CHN_LR_W+CHN_LR_BL16];
      assign wr_half[g] = wr_lr_q[g*CHN_LR_W+CHN_LR_HALF];
    end
  endgenerate

endmodule
