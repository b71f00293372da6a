// Layout harness of the admission and one queue copy

module chn_pnr_admit #(
    parameter integer NUM_PORTS = 6,
    parameter integer RQ_DEPTH  = 32,
    parameter integer WQ_DEPTH  = 16,
    parameter integer NUM_BANKS = 16
) (
    clk,
    rst_n,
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
    cfg_port,
    adm_copy,
    adm_open,
    copy1_rd_full,
    copy1_wr_full,
    copy1_rd_port_count,
    copy1_wr_port_count,
    copy1_wr_free_slot,
    starve_bound,
    port_rd_limited,
    port_wr_limited,
    wr_held,
    iss_rd_en,
    iss_rd_slot,
    iss_rd_take,
    iss_wr_en,
    iss_wr_slot,
    iss_wr_take,
    iss_cd,
    tm_bank_open,
    tm_bank_row,
    wr_free_slot,
    rd_count,
    count_settling,
    wr_count,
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
    line_wr_en,
    line_wr_row,
    line_wr_data
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NB = NUM_BANKS;
  localparam integer RQ = RQ_DEPTH;
  localparam integer WQ = WQ_DEPTH;
  localparam integer RQ_IDX_W = $clog2(RQ);
  localparam integer WQ_IDX_W = $clog2(WQ);
  localparam integer CNT_W = $clog2(RQ + 1);
  localparam integer WCNT_W = $clog2(WQ + 1);
  localparam integer AGE_W = CHN_CP_AGE_W;
  localparam integer WD_W = CHN_LINE_W + CHN_LINE_BE_W;
  localparam integer WD_ROW_W = WQ_IDX_W + 1;

  input wire clk;
  input wire rst_n;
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
  input wire [NUM_PORTS*CHN_CP_W-1:0] cfg_port;
  input wire adm_copy;
  input wire [1:0] adm_open;
  input wire copy1_rd_full;
  input wire copy1_wr_full;
  input wire [NUM_PORTS*CNT_W-1:0] copy1_rd_port_count;
  input wire [NUM_PORTS*CNT_W-1:0] copy1_wr_port_count;
  input wire [WQ_IDX_W-1:0] copy1_wr_free_slot;
  input wire [CHN_CP_AGE_W-1:0] starve_bound;
  input wire [NUM_PORTS-1:0] port_rd_limited;
  input wire [NUM_PORTS-1:0] port_wr_limited;
  input wire [WQ-1:0] wr_held;
  input wire iss_rd_en;
  input wire [RQ_IDX_W-1:0] iss_rd_slot;
  input wire [NUM_PORTS-1:0] iss_rd_take;
  input wire iss_wr_en;
  input wire [WQ_IDX_W-1:0] iss_wr_slot;
  input wire [NUM_PORTS-1:0] iss_wr_take;
  input wire [2*CHN_CD_W-1:0] iss_cd;
  input wire [NB-1:0] tm_bank_open;
  input wire [NB*CHN_ROW_W-1:0] tm_bank_row;
  output wire [WQ_IDX_W-1:0] wr_free_slot;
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
  output reg line_wr_en;
  output reg [WD_ROW_W-1:0] line_wr_row;
  output reg [WD_W-1:0] line_wr_data;

  // These registers stand for those of the ports, the register file, the switch sequencer, the
  // write data rows and queue copy 1, so that the admission's paths start at a register here as
  // they do in the command queue
  reg [NUM_PORTS-1:0] rd_req_valid_q;
  reg [NUM_PORTS-1:0] wr_req_valid_q;
  reg [NUM_PORTS-1:0] port_rd_hi_q;
  reg [NUM_PORTS-1:0] port_wr_hi_q;
  reg [NUM_PORTS*CHN_CP_W-1:0] cfg_port_q;
  reg adm_copy_q;
  reg [1:0] adm_open_q;
  reg copy1_rd_full_q;
  reg copy1_wr_full_q;
  reg [NUM_PORTS*CNT_W-1:0] copy1_rd_port_count_q;
  reg [NUM_PORTS*CNT_W-1:0] copy1_wr_port_count_q;
  reg [WQ-1:0] wr_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_valid_q <= {NUM_PORTS{1'b0}};
      wr_req_valid_q <= {NUM_PORTS{1'b0}};
      port_rd_hi_q <= {NUM_PORTS{1'b0}};
      port_wr_hi_q <= {NUM_PORTS{1'b0}};
      cfg_port_q <= {NUM_PORTS * CHN_CP_W{1'b0}};
      adm_copy_q <= 1'b0;
      adm_open_q <= 2'd0;
      copy1_rd_full_q <= 1'b0;
      copy1_wr_full_q <= 1'b0;
      copy1_rd_port_count_q <= {NUM_PORTS * CNT_W{1'b0}};
      copy1_wr_port_count_q <= {NUM_PORTS * CNT_W{1'b0}};
      wr_held_q <= {WQ{1'b0}};
    end else begin
      rd_req_valid_q <= rd_req_valid;
      wr_req_valid_q <= wr_req_valid;
      port_rd_hi_q <= port_rd_hi;
      port_wr_hi_q <= port_wr_hi;
      cfg_port_q <= cfg_port;
      adm_copy_q <= adm_copy;
      adm_open_q <= adm_open;
      copy1_rd_full_q <= copy1_rd_full;
      copy1_wr_full_q <= copy1_wr_full;
      copy1_rd_port_count_q <= copy1_rd_port_count;
      copy1_wr_port_count_q <= copy1_wr_port_count;
      wr_held_q <= wr_held;
    end
  end

  // Admitted request
  wire adm_rd_en;
  wire [CHN_PORT_W-1:0] adm_rd_port;
  wire [CHN_LR_W-1:0] adm_rd_lr;
  wire [CHN_ROB_SLOT_W-1:0] adm_rd_tag;
  wire adm_wr_en;
  wire [CHN_PORT_W-1:0] adm_wr_port;
  wire [CHN_LR_W-1:0] adm_wr_lr;
  wire [WD_W-1:0] adm_wr_line;

  // Flags of copy 0
  wire copy0_rd_full;
  wire copy0_wr_full;
  wire [NUM_PORTS*CNT_W-1:0] copy0_rd_port_count;
  wire [NUM_PORTS*CNT_W-1:0] copy0_wr_port_count;
  wire [WQ_IDX_W-1:0] admit_wr_slot = adm_copy_q ? copy1_wr_free_slot : wr_free_slot;

  chn_admit #(
      .NUM_PORTS(NUM_PORTS),
      .RQ_DEPTH (RQ_DEPTH)
  ) u_admit (
      .clk(clk),
      .rst_n(rst_n),
      .rd_req_valid(rd_req_valid_q),
      .rd_req_ready(rd_req_ready),
      .rd_req_lr(rd_req_lr),
      .rd_req_slot(rd_req_slot),
      .wr_req_valid(wr_req_valid_q),
      .wr_req_ready(wr_req_ready),
      .wr_req_lr(wr_req_lr),
      .wr_req_data(wr_req_data),
      .wr_req_be(wr_req_be),
      .port_rd_hi(port_rd_hi_q),
      .port_wr_hi(port_wr_hi_q),
      .cfg_port(cfg_port_q),
      .adm_copy(adm_copy_q),
      .adm_open(adm_open_q),
      .rd_full({copy1_rd_full_q, copy0_rd_full}),
      .wr_full({copy1_wr_full_q, copy0_wr_full}),
      .rd_port_count({copy1_rd_port_count_q, copy0_rd_port_count}),
      .wr_port_count({copy1_wr_port_count_q, copy0_wr_port_count}),
      .adm_rd_en(adm_rd_en),
      .adm_rd_port(adm_rd_port),
      .adm_rd_lr(adm_rd_lr),
      .adm_rd_tag(adm_rd_tag),
      .adm_wr_en(adm_wr_en),
      .adm_wr_port(adm_wr_port),
      .adm_wr_lr(adm_wr_lr),
      .adm_wr_line(adm_wr_line)
  );

  // Write line capture, as the command queue takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_wr_en <= 1'b0;
    end else begin
      line_wr_en <= adm_wr_en;
    end
  end

  always @(posedge clk) begin
    if (adm_wr_en) begin
      line_wr_row  <= {adm_copy_q, admit_wr_slot};
      line_wr_data <= adm_wr_line;
    end
  end

  // Queue copy 0
  chn_queue #(
      .NUM_PORTS(NUM_PORTS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .NUM_BANKS(NB)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_port(cfg_port_q),
      .starve_bound(starve_bound),
      .port_rd_hi(port_rd_hi_q),
      .port_wr_hi(port_wr_hi_q),
      .port_rd_limited(port_rd_limited),
      .port_wr_limited(port_wr_limited),
      .wr_held(wr_held_q),
      .adm_rd_en(adm_rd_en & ~adm_copy_q),
      .adm_rd_lr(adm_rd_lr),
      .adm_rd_tag(adm_rd_tag),
      .adm_rd_port(adm_rd_port),
      .adm_wr_en(adm_wr_en & ~adm_copy_q),
      .adm_wr_lr(adm_wr_lr),
      .adm_wr_port(adm_wr_port),
      .iss_rd_en(iss_rd_en),
      .iss_rd_slot(iss_rd_slot),
      .iss_rd_take(iss_rd_take),
      .iss_wr_en(iss_wr_en),
      .iss_wr_slot(iss_wr_slot),
      .iss_wr_take(iss_wr_take),
      .iss_cd(iss_cd),
      .tm_bank_open(tm_bank_open),
      .tm_bank_row(tm_bank_row),
      .rd_full(copy0_rd_full),
      .wr_free_slot(wr_free_slot),
      .wr_full(copy0_wr_full),
      .rd_port_count(copy0_rd_port_count),
      .wr_port_count(copy0_wr_port_count),
      .rd_count(rd_count),
      .count_settling(count_settling),
      .wr_count(wr_count),
      .rd_valid(rd_valid),
      .rd_linked(rd_linked),
      .rd_follow(rd_follow),
      .rd_bank(rd_bank),
      .rd_row(rd_row),
      .rd_col(rd_col),
      .rd_bl16(rd_bl16),
      .rd_half(rd_half),
      .rd_port(rd_port),
      .rd_tag(rd_tag),
      .rd_age(rd_age),
      .rd_starve(rd_starve),
      .rd_urgent(rd_urgent),
      .rd_tier(rd_tier),
      .rd_limited(rd_limited),
      .rd_open(rd_open),
      .rd_hit(rd_hit),
      .wr_valid(wr_valid),
      .wr_linked(wr_linked),
      .wr_follow(wr_follow),
      .wr_bank(wr_bank),
      .wr_row(wr_row),
      .wr_col(wr_col),
      .wr_bl16(wr_bl16),
      .wr_half(wr_half),
      .wr_port(wr_port),
      .wr_age(wr_age),
      .wr_starve(wr_starve),
      .wr_urgent(wr_urgent),
      .wr_tier(wr_tier),
      .wr_limited(wr_limited),
      .wr_open(wr_open),
      .wr_hit(wr_hit)
  );

endmodule
