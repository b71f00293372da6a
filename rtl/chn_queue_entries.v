// Command queue entries of one direction

module chn_queue_entries #(
    parameter integer NUM_PORTS  = 6,
    parameter integer RQ_DEPTH   = 64,
    parameter integer WQ_DEPTH   = 32,
    parameter integer NUM_BANKS  = 16,
    parameter integer WRITE_SIDE = 0
) (
    clk,
    rst_n,
    starve_bound,
    port_lat_crit,
    port_age_bound,
    port_hi,
    port_limited,
    held,
    adm_en,
    adm_lr,
    adm_tag,
    adm_port,
    iss_en,
    iss_slot,
    iss_take,
    iss_cd,
    tm_bank_open,
    tm_bank_row,
    pend_rd,
    pend_rd_line,
    pend_wr,
    pend_wr_line,
    pend_tail,
    pend_link_v,
    pend_link_wr,
    pend_link_slot,
    pend_link_gen,
    link_rd_valid,
    link_rd_gen,
    link_wr_valid,
    link_wr_gen,
    free_slot,
    full,
    pend,
    pend_slot,
    pend_line,
    by_rd_found,
    by_rd_slot,
    by_rd_gen,
    by_wr_found,
    by_wr_slot,
    by_wr_gen,
    port_count,
    count,
    take,
    valid,
    gen,
    linked,
    follow,
    bank,
    row,
    col,
    bl16,
    half,
    port,
    tag,
    age,
    starve,
    urgent,
    tier,
    limited,
    open,
    hit
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer DEPTH = (WRITE_SIDE != 0) ? WQ_DEPTH : RQ_DEPTH;
  localparam integer IDX_W = $clog2(DEPTH);
  localparam integer RQ_IDX_W = $clog2(RQ_DEPTH);
  localparam integer WQ_IDX_W = $clog2(WQ_DEPTH);
  localparam integer SLOT_W = (RQ_IDX_W > WQ_IDX_W) ? RQ_IDX_W : WQ_IDX_W;
  localparam integer PORT_CNT_W = $clog2(RQ_DEPTH + 1);
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam integer AGE_W = CHN_CP_AGE_W;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam integer LINE_W = CHN_BANK_W + CHN_ROW_W + CHN_COL_W;
  localparam integer PORT_SPAN = 1 << CHN_PORT_W;
  localparam integer NB_IDX_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;

  // A read links to a write until its predecessor is known
  localparam ALLOC_LINK_WR = (WRITE_SIDE != 0) ? 1'b0 : 1'b1;

  input wire clk;
  input wire rst_n;
  input wire [AGE_W-1:0] starve_bound;
  input wire [PORT_SPAN-1:0] port_lat_crit;
  input wire [PORT_SPAN*AGE_W-1:0] port_age_bound;
  input wire [PORT_SPAN-1:0] port_hi;
  input wire [PORT_SPAN-1:0] port_limited;
  input wire [DEPTH-1:0] held;
  input wire adm_en;
  input wire [CHN_LR_W-1:0] adm_lr;
  // Writes carry no reorder slot
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CHN_ROB_SLOT_W-1:0] adm_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CHN_PORT_W-1:0] adm_port;
  input wire iss_en;
  input wire [IDX_W-1:0] iss_slot;
  input wire [NUM_PORTS-1:0] iss_take;
  input wire [2*CHN_CD_W-1:0] iss_cd;
  input wire [NUM_BANKS-1:0] tm_bank_open;
  input wire [NUM_BANKS*CHN_ROW_W-1:0] tm_bank_row;
  input wire pend_rd;
  input wire [LINE_W-1:0] pend_rd_line;
  input wire pend_wr;
  input wire [LINE_W-1:0] pend_wr_line;
  input wire pend_tail;
  input wire pend_link_v;
  input wire pend_link_wr;
  input wire [SLOT_W-1:0] pend_link_slot;
  input wire pend_link_gen;
  input wire [RQ_DEPTH-1:0] link_rd_valid;
  input wire [RQ_DEPTH-1:0] link_rd_gen;
  input wire [WQ_DEPTH-1:0] link_wr_valid;
  input wire [WQ_DEPTH-1:0] link_wr_gen;
  output reg [IDX_W-1:0] free_slot;
  output wire full;
  output wire pend;
  output wire [IDX_W-1:0] pend_slot;
  output wire [LINE_W-1:0] pend_line;
  output wire by_rd_found;
  output reg [SLOT_W-1:0] by_rd_slot;
  output reg by_rd_gen;
  output wire by_wr_found;
  output reg [SLOT_W-1:0] by_wr_slot;
  output reg by_wr_gen;
  output wire [NUM_PORTS*PORT_CNT_W-1:0] port_count;
  output wire [CNT_W-1:0] count;
  output wire take;
  output wire [DEPTH-1:0] valid;
  output wire [DEPTH-1:0] gen;
  output wire [DEPTH-1:0] linked;
  output wire [DEPTH-1:0] follow;
  output wire [DEPTH*CHN_BANK_W-1:0] bank;
  output wire [DEPTH*CHN_ROW_W-1:0] row;
  output wire [DEPTH*CHN_COL_W-1:0] col;
  output wire [DEPTH-1:0] bl16;
  output wire [DEPTH-1:0] half;
  output wire [DEPTH*CHN_PORT_W-1:0] port;
  output wire [DEPTH*CHN_ROB_SLOT_W-1:0] tag;
  output wire [DEPTH*AGE_W-1:0] age;
  output wire [DEPTH-1:0] starve;
  output wire [DEPTH-1:0] urgent;
  output wire [DEPTH-1:0] tier;
  output wire [DEPTH-1:0] limited;
  output wire [DEPTH-1:0] open;
  output wire [DEPTH-1:0] hit;

  integer i;
  integer p;

  // Entries
  reg [DEPTH-1:0] v_q;
  reg [DEPTH-1:0] gen_q;
  reg [DEPTH-1:0] tail_q;
  reg [DEPTH-1:0] link_v_q;
  reg [DEPTH-1:0] link_wr_q;
  reg [DEPTH*SLOT_W-1:0] link_slot_q;
  reg [DEPTH-1:0] link_gen_q;
  reg [DEPTH*AGE_W-1:0] age_q;
  reg [DEPTH-1:0] starve_q;
  reg [DEPTH-1:0] urgent_q;
  reg [DEPTH-1:0] tier_q;
  reg [DEPTH-1:0] limited_q;
  reg [DEPTH-1:0] open_q;
  reg [DEPTH-1:0] hit_q;
  reg [DEPTH*CHN_LR_W-1:0] lr_q;
  reg [DEPTH*CHN_PORT_W-1:0] port_q;

  // Counters
  reg [NUM_PORTS*PORT_CNT_W-1:0] port_cnt_q;
  reg [CNT_W-1:0] cnt_q;

  // Pick the lowest free slot
  wire [DEPTH-1:0] free = ~v_q & ~held;
  wire [DEPTH-1:0] free_oh = free & (~free + {{(DEPTH - 1) {1'b0}}, 1'b1});

  always @(*) begin
    free_slot = {IDX_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      free_slot = free_slot | ({IDX_W{free_oh[i]}} & i[IDX_W-1:0]);
    end
  end

  assign full = ~|free;

  // The entry admitted in the previous cycle gets its hazard link and bank tags now, from
  // registers, which keeps the port arbitration out of these paths
  reg pend_q;
  reg [IDX_W-1:0] pend_slot_q;
  reg [LINE_W-1:0] pend_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
    end else begin
      pend_q <= adm_en;
    end
  end

  always @(posedge clk) begin
    pend_slot_q <= free_slot;
    pend_line_q <= adm_lr[CHN_LR_COL+:LINE_W];
  end

  wire [DEPTH-1:0] pend_oh = {{(DEPTH - 1) {1'b0}}, pend_q} << pend_slot_q;

  // Find the youngest entry of each pending line
  reg  [DEPTH-1:0] hit_by_rd;
  reg  [DEPTH-1:0] hit_by_wr;

  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      hit_by_rd[i] = pend_rd & v_q[i] & tail_q[i] &
          (lr_q[i*CHN_LR_W+CHN_LR_COL+:LINE_W] == pend_rd_line);
      hit_by_wr[i] = pend_wr & v_q[i] & tail_q[i] &
          (lr_q[i*CHN_LR_W+CHN_LR_COL+:LINE_W] == pend_wr_line);
    end
  end

  // Encode the predecessors found here
  always @(*) begin
    by_rd_slot = {SLOT_W{1'b0}};
    by_rd_gen  = 1'b0;
    by_wr_slot = {SLOT_W{1'b0}};
    by_wr_gen  = 1'b0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      by_rd_slot = by_rd_slot | ({SLOT_W{hit_by_rd[i]}} & i[SLOT_W-1:0]);
      by_rd_gen  = by_rd_gen | (hit_by_rd[i] & gen_q[i]);
      by_wr_slot = by_wr_slot | ({SLOT_W{hit_by_wr[i]}} & i[SLOT_W-1:0]);
      by_wr_gen  = by_wr_gen | (hit_by_wr[i] & gen_q[i]);
    end
  end

  assign by_rd_found = |hit_by_rd;
  assign by_wr_found = |hit_by_wr;
  wire [DEPTH-1:0] tail_clear = hit_by_rd | hit_by_wr;

  // Bank state of the pending entry, from the timing engine's view of last cycle
  wire [NB_IDX_W-1:0] pend_bank = pend_line_q[CHN_LR_BANK-CHN_LR_COL+:NB_IDX_W];
  wire pend_bank_open = tm_bank_open[pend_bank];
  wire pend_bank_hit = pend_bank_open & (tm_bank_row[pend_bank*CHN_ROW_W+:CHN_ROW_W] ==
                                         pend_line_q[CHN_LR_ROW-CHN_LR_COL+:CHN_ROW_W]);

  // Tell whether a link's target has left or been reused
  function link_met;
    input link_wr;
    input [SLOT_W-1:0] slot;
    input link_gen;
    input [RQ_DEPTH-1:0] read_valid;
    input [RQ_DEPTH-1:0] read_gen;
    input [WQ_DEPTH-1:0] write_valid;
    input [WQ_DEPTH-1:0] write_gen;
    begin
      if (link_wr) begin
        link_met = ~write_valid[slot[WQ_IDX_W-1:0]] | (write_gen[slot[WQ_IDX_W-1:0]] != link_gen);
      end else begin
        link_met = ~read_valid[slot[RQ_IDX_W-1:0]] | (read_gen[slot[RQ_IDX_W-1:0]] != link_gen);
      end
    end
  endfunction

  // Clear links whose target has left or been reused
  reg [DEPTH-1:0] link_done;

  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      link_done[i] = ~pend_oh[i] & link_met(
        link_wr_q[i],
        link_slot_q[i*SLOT_W+:SLOT_W],
        link_gen_q[i],
        link_rd_valid,
        link_rd_gen,
        link_wr_valid,
        link_wr_gen
      );
    end
  end

  // Track bank state per entry
  wire [DEPTH-1:0] open_upd;
  wire [DEPTH-1:0] hit_upd;

  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_tag
      chn_queue_tag u_tag (
          .open_in(pend_oh[g] ? pend_bank_open : open_q[g]),
          .hit_in(pend_oh[g] ? pend_bank_hit : hit_q[g]),
          .bank(lr_q[g*CHN_LR_W+CHN_LR_BANK+:CHN_BANK_W]),
          .row(lr_q[g*CHN_LR_W+CHN_LR_ROW+:CHN_ROW_W]),
          .iss_cd(iss_cd),
          .open_out(open_upd[g]),
          .hit_out(hit_upd[g])
      );
    end
  endgenerate

  // Step an entry's age and flag it against the starvation and urgency bounds, as
  // {starve, urgent, age}
  function [AGE_W+1:0] age_next;
    input is_alloc;
    input [AGE_W-1:0] age_now;
    input [CHN_PORT_W-1:0] owner;
    input [AGE_W-1:0] bound;
    input [PORT_SPAN-1:0] lat_crit;
    input [PORT_SPAN*AGE_W-1:0] age_bound;
    reg [AGE_W-1:0] stepped;
    begin
      stepped = (age_now == AGE_MAX) ? age_now : age_now + {{(AGE_W - 1) {1'b0}}, 1'b1};
      age_next = {
        ~is_alloc & (stepped > bound),
        ~is_alloc & lat_crit[owner] & (stepped > age_bound[owner*AGE_W+:AGE_W]),
        is_alloc ? {AGE_W{1'b0}} : stepped
      };
    end
  endfunction

  // Next ages and their flags. An entry allocated this cycle starts at age 0, which is never
  // past a bound, so the compares run on the old entries' ports and ages alone.
  wire [DEPTH-1:0] alloc = free_oh & {DEPTH{adm_en}};
  reg [DEPTH*AGE_W-1:0] age_d;
  reg [DEPTH-1:0] starve_d;
  reg [DEPTH-1:0] urgent_d;
  reg [DEPTH-1:0] tier_d;
  reg [DEPTH-1:0] limited_d;

  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      {starve_d[i], urgent_d[i], age_d[i*AGE_W+:AGE_W]} = age_next(
        alloc[i],
        age_q[i*AGE_W+:AGE_W],
        port_q[i*CHN_PORT_W+:CHN_PORT_W],
        starve_bound,
        port_lat_crit,
        port_age_bound
      );
      tier_d[i] = port_hi[port_q[i*CHN_PORT_W+:CHN_PORT_W]];
      limited_d[i] = port_limited[port_q[i*CHN_PORT_W+:CHN_PORT_W]];
    end
  end

  // Next control bits of an entry, as {valid, generation, tail, link, open, hit}, from its
  // present {valid, generation, tail, link}
  localparam integer CTL_W = 6;
  localparam integer LINK_CTL_W = 4;
  function [CTL_W-1:0] entry_next;
    input is_alloc;
    input is_issue;
    input is_pend;
    input new_tail;
    input new_link;
    input clear_tail;
    input clear_link;
    input next_open;
    input next_hit;
    input [LINK_CTL_W-1:0] ctl;
    begin
      if (is_alloc) begin
        entry_next = {1'b1, ~ctl[2], 1'b0, 1'b1, 1'b0, 1'b0};
      end else begin
        entry_next = {
          ctl[3] & ~is_issue,
          ctl[2],
          is_pend ? new_tail : ctl[1] & ~clear_tail,
          is_pend ? new_link : ctl[0] & ~clear_link,
          next_open,
          next_hit
        };
      end
    end
  endfunction

  // Update control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_q <= {DEPTH{1'b0}};
      gen_q <= {DEPTH{1'b0}};
      tail_q <= {DEPTH{1'b0}};
      link_v_q <= {DEPTH{1'b0}};
      age_q <= {DEPTH * AGE_W{1'b0}};
      starve_q <= {DEPTH{1'b0}};
      urgent_q <= {DEPTH{1'b0}};
      tier_q <= {DEPTH{1'b0}};
      limited_q <= {DEPTH{1'b0}};
      open_q <= {DEPTH{1'b0}};
      hit_q <= {DEPTH{1'b0}};
    end else begin
      age_q <= age_d;
      starve_q <= starve_d & (v_q | free_oh);
      urgent_q <= urgent_d & (v_q | free_oh);
      tier_q <= tier_d;
      limited_q <= limited_d;
      for (i = 0; i < DEPTH; i = i + 1) begin
        {v_q[i], gen_q[i], tail_q[i], link_v_q[i], open_q[i], hit_q[i]} <= entry_next(
            alloc[i],
            iss_en & (iss_slot == i[IDX_W-1:0]),
            pend_oh[i],
            pend_tail,
            pend_link_v,
            tail_clear[i],
            link_done[i],
            open_upd[i],
            hit_upd[i],
            {
              v_q[i], gen_q[i], tail_q[i], link_v_q[i]
            }
        );
      end
    end
  end

  // Capture the payload at admission and the link one cycle later
  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (adm_en && free_oh[i]) begin
        lr_q[i*CHN_LR_W+:CHN_LR_W] <= adm_lr;
        port_q[i*CHN_PORT_W+:CHN_PORT_W] <= adm_port;
        link_wr_q[i] <= ALLOC_LINK_WR;
      end else if (pend_oh[i]) begin
        link_wr_q[i] <= pend_link_wr;
        link_slot_q[i*SLOT_W+:SLOT_W] <= pend_link_slot;
        link_gen_q[i] <= pend_link_gen;
      end
    end
  end

  // Reorder slots of reads
  generate
    if (WRITE_SIDE == 0) begin : g_tag_field
      reg [DEPTH*CHN_ROB_SLOT_W-1:0] tag_q;

      always @(posedge clk) begin
        for (i = 0; i < DEPTH; i = i + 1) begin
          if (adm_en && free_oh[i]) begin
            tag_q[i*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W] <= adm_tag;
          end
        end
      end

      assign tag = tag_q;
    end else begin : g_no_tag_field
      assign tag = {DEPTH * CHN_ROB_SLOT_W{1'b0}};
    end
  endgenerate

  // Count entries per port. Per-port counts drop one cycle after the issue, which keeps them
  // off the pick's path.
  reg [NUM_PORTS-1:0] take_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= {NUM_PORTS{1'b0}};
    end else begin
      take_q <= iss_take & {NUM_PORTS{iss_en}};
    end
  end

  reg [NUM_PORTS*PORT_CNT_W-1:0] port_cnt_d;

  always @(*) begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      port_cnt_d[p*PORT_CNT_W+:PORT_CNT_W] = port_cnt_q[p*PORT_CNT_W+:PORT_CNT_W] +
          {{(PORT_CNT_W - 1) {1'b0}}, adm_en & (adm_port == p[CHN_PORT_W-1:0])} -
          {{(PORT_CNT_W - 1) {1'b0}}, take_q[p]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_cnt_q <= {NUM_PORTS * PORT_CNT_W{1'b0}};
      cnt_q <= {CNT_W{1'b0}};
    end else begin
      port_cnt_q <= port_cnt_d;
      cnt_q <= cnt_q + {{(CNT_W - 1) {1'b0}}, adm_en} - {{(CNT_W - 1) {1'b0}}, iss_en};
    end
  end

  // Entry views
  assign pend = pend_q;
  assign pend_slot = pend_slot_q;
  assign pend_line = pend_line_q;
  assign port_count = port_cnt_q;
  assign count = cnt_q;
  assign take = |take_q;
  assign valid = v_q;
  assign gen = gen_q;
  assign linked = link_v_q;
  assign follow = ~tail_q;
  assign port = port_q;
  assign age = age_q;
  assign starve = starve_q;
  assign urgent = urgent_q;
  assign tier = tier_q;
  assign limited = limited_q;
  assign open = open_q;
  assign hit = hit_q;

  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_view
      assign bank[g*CHN_BANK_W+:CHN_BANK_W] = lr_q[g*CHN_LR_W+CHN_LR_BANK+:CHN_BANK_W];
      assign row[g*CHN_ROW_W+:CHN_ROW_W] = lr_q[g*CHN_LR_W+CHN_LR_ROW+:CHN_ROW_W];
      assign col[g*CHN_COL_W+:CHN_COL_W] = lr_q[g*CHN_LR_W+CHN_LR_COL+:CHN_COL_W];
      assign bl16[g] = lr_q[g*CHN_LR_W+CHN_LR_BL16];
      assign half[g] = lr_q[g*CHN_LR_W+CHN_LR_HALF];
    end
  endgenerate

endmodule
