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
  localparam integer LINE_W = CHN_BANK_W + CHN_ROW_W + CHN_COL_W;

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
  output wire [WQ_IDX_W-1:0] wr_free_slot;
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

  integer p;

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

  // Entries admitted in the previous cycle, and their predecessors, named by the side that
  // holds them and then the pending entry they precede
  wire pend_rd;
  wire pend_wr;
  wire [WQ_IDX_W-1:0] pend_wr_slot;
  wire [LINE_W-1:0] pend_rd_line;
  wire [LINE_W-1:0] pend_wr_line;
  wire [RQ-1:0] rd_gen;
  wire [WQ-1:0] wr_gen;
  wire rd_by_rd_found;
  wire [SLOT_W-1:0] rd_by_rd_slot;
  wire rd_by_rd_gen;
  wire rd_by_wr_found;
  wire [SLOT_W-1:0] rd_by_wr_slot;
  wire rd_by_wr_gen;
  wire wr_by_rd_found;
  wire [SLOT_W-1:0] wr_by_rd_slot;
  wire wr_by_rd_gen;
  wire wr_by_wr_found;
  wire [SLOT_W-1:0] wr_by_wr_slot;
  wire wr_by_wr_gen;

  // A read and a write of one line admitted together, compared from the registered lines
  // to keep the port arbitration out of the compare
  wire pend_pair = pend_rd & pend_wr & (pend_rd_line == pend_wr_line);

  // A read admitted with a write to its line is ordered behind that write
  wire new_rd_link_v = pend_pair | rd_by_rd_found | wr_by_rd_found;
  wire new_rd_link_wr = pend_pair | wr_by_rd_found;
  wire [SLOT_W-1:0] new_rd_link_slot = pend_pair ?
      {{(SLOT_W - WQ_IDX_W) {1'b0}}, pend_wr_slot} : (rd_by_rd_slot | wr_by_rd_slot);
  wire new_rd_link_gen = pend_pair ? wr_gen[pend_wr_slot] : (rd_by_rd_gen | wr_by_rd_gen);
  wire new_wr_link_v = rd_by_wr_found | wr_by_wr_found;
  wire [SLOT_W-1:0] new_wr_link_slot = rd_by_wr_slot | wr_by_wr_slot;
  wire new_wr_link_gen = rd_by_wr_gen | wr_by_wr_gen;

  wire rd_take;
  wire wr_take;
  /* verilator lint_off PINCONNECTEMPTY */

  // Read entries
  chn_queue_entries #(
      .NUM_PORTS (NUM_PORTS),
      .RQ_DEPTH  (RQ_DEPTH),
      .WQ_DEPTH  (WQ_DEPTH),
      .NUM_BANKS (NUM_BANKS),
      .WRITE_SIDE(0)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .starve_bound(starve_bound),
      .port_lat_crit(port_lat_crit),
      .port_age_bound(port_age_bound),
      .port_hi(rd_hi_all),
      .port_limited(rd_limited_all),
      .held({RQ{1'b0}}),
      .adm_en(adm_rd_en),
      .adm_lr(adm_rd_lr),
      .adm_tag(adm_rd_tag),
      .adm_port(adm_rd_port),
      .iss_en(iss_rd_en),
      .iss_slot(iss_rd_slot),
      .iss_take(iss_rd_take),
      .iss_cd(iss_cd),
      .tm_bank_open(tm_bank_open),
      .tm_bank_row(tm_bank_row),
      .pend_rd(pend_rd),
      .pend_rd_line(pend_rd_line),
      .pend_wr(pend_wr),
      .pend_wr_line(pend_wr_line),
      .pend_tail(1'b1),
      .pend_link_v(new_rd_link_v),
      .pend_link_wr(new_rd_link_wr),
      .pend_link_slot(new_rd_link_slot),
      .pend_link_gen(new_rd_link_gen),
      .link_rd_valid(rd_valid),
      .link_rd_gen(rd_gen),
      .link_wr_valid(wr_valid),
      .link_wr_gen(wr_gen),
      .free_slot(),
      .full(rd_full),
      .pend(pend_rd),
      .pend_slot(),
      .pend_line(pend_rd_line),
      .by_rd_found(rd_by_rd_found),
      .by_rd_slot(rd_by_rd_slot),
      .by_rd_gen(rd_by_rd_gen),
      .by_wr_found(rd_by_wr_found),
      .by_wr_slot(rd_by_wr_slot),
      .by_wr_gen(rd_by_wr_gen),
      .port_count(rd_port_count),
      .count(rd_count),
      .take(rd_take),
      .valid(rd_valid),
      .gen(rd_gen),
      .linked(rd_linked),
      .follow(rd_follow),
      .bank(rd_bank),
      .row(rd_row),
      .col(rd_col),
      .bl16(rd_bl16),
      .half(rd_half),
      .port(rd_port),
      .tag(rd_tag),
      .age(rd_age),
      .starve(rd_starve),
      .urgent(rd_urgent),
      .tier(rd_tier),
      .limited(rd_limited),
      .open(rd_open),
      .hit(rd_hit)
  );

  // Write entries
  chn_queue_entries #(
      .NUM_PORTS (NUM_PORTS),
      .RQ_DEPTH  (RQ_DEPTH),
      .WQ_DEPTH  (WQ_DEPTH),
      .NUM_BANKS (NUM_BANKS),
      .WRITE_SIDE(1)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .starve_bound(starve_bound),
      .port_lat_crit(port_lat_crit),
      .port_age_bound(port_age_bound),
      .port_hi(wr_hi_all),
      .port_limited(wr_limited_all),
      .held(wr_held),
      .adm_en(adm_wr_en),
      .adm_lr(adm_wr_lr),
      .adm_tag({CHN_ROB_SLOT_W{1'b0}}),
      .adm_port(adm_wr_port),
      .iss_en(iss_wr_en),
      .iss_slot(iss_wr_slot),
      .iss_take(iss_wr_take),
      .iss_cd(iss_cd),
      .tm_bank_open(tm_bank_open),
      .tm_bank_row(tm_bank_row),
      .pend_rd(pend_rd),
      .pend_rd_line(pend_rd_line),
      .pend_wr(pend_wr),
      .pend_wr_line(pend_wr_line),
      .pend_tail(~pend_pair),
      .pend_link_v(new_wr_link_v),
      .pend_link_wr(wr_by_wr_found),
      .pend_link_slot(new_wr_link_slot),
      .pend_link_gen(new_wr_link_gen),
      .link_rd_valid(rd_valid),
      .link_rd_gen(rd_gen),
      .link_wr_valid(wr_valid),
      .link_wr_gen(wr_gen),
      .free_slot(wr_free_slot),
      .full(wr_full),
      .pend(pend_wr),
      .pend_slot(pend_wr_slot),
      .pend_line(pend_wr_line),
      .by_rd_found(wr_by_rd_found),
      .by_rd_slot(wr_by_rd_slot),
      .by_rd_gen(wr_by_rd_gen),
      .by_wr_found(wr_by_wr_found),
      .by_wr_slot(wr_by_wr_slot),
      .by_wr_gen(wr_by_wr_gen),
      .port_count(wr_port_count),
      .count(wr_count),
      .take(wr_take),
      .valid(wr_valid),
      .gen(wr_gen),
      .linked(wr_linked),
      .follow(wr_follow),
      .bank(wr_bank),
      .row(wr_row),
      .col(wr_col),
      .bl16(wr_bl16),
      .half(wr_half),
      .port(wr_port),
      .tag(),
      .age(wr_age),
      .starve(wr_starve),
      .urgent(wr_urgent),
      .tier(wr_tier),
      .limited(wr_limited),
      .open(wr_open),
      .hit(wr_hit)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign count_settling = rd_take | wr_take;

endmodule
