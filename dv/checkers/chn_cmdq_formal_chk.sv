// Queue swap: nothing lost or duplicated

module chn_cmdq_formal_chk #(
    parameter int NUM_PORTS = 6,
    parameter int RQ_DEPTH  = 64,
    parameter int WQ_DEPTH  = 32
) (
    clk,
    rst_n,
    rd_req_valid,
    rd_req_ready,
    rd_req_slot,
    wr_req_valid,
    wr_req_ready,
    sw_swap,
    active_sel_q,
    active_empty,
    copy_rd_valid,
    copy_rd_port,
    copy_rd_tag,
    copy_wr_valid,
    copy_wr_bank,
    copy_wr_row,
    copy_wr_col,
    sch_iss_rd_en,
    sch_iss_rd_slot,
    sch_iss_wr_en,
    sch_iss_wr_slot,
    sch_cd
);

  `include "chn_defs.vh"

  localparam int RQ = RQ_DEPTH;
  localparam int WQ = WQ_DEPTH;
  localparam int RQ_IDX_W = $clog2(RQ);
  localparam int WQ_IDX_W = $clog2(WQ);
  localparam int SLOTS = 1 << CHN_ROB_SLOT_W;

  input logic clk;
  input logic rst_n;
  input logic [NUM_PORTS-1:0] rd_req_valid;
  input logic [NUM_PORTS-1:0] rd_req_ready;
  input logic [NUM_PORTS*CHN_ROB_SLOT_W-1:0] rd_req_slot;
  input logic [NUM_PORTS-1:0] wr_req_valid;
  input logic [NUM_PORTS-1:0] wr_req_ready;
  input logic sw_swap;
  input logic active_sel_q;
  input logic active_empty;
  input logic [2*RQ-1:0] copy_rd_valid;
  input logic [2*RQ*CHN_PORT_W-1:0] copy_rd_port;
  input logic [2*RQ*CHN_ROB_SLOT_W-1:0] copy_rd_tag;
  input logic [2*WQ-1:0] copy_wr_valid;
  input logic [2*WQ*CHN_BANK_W-1:0] copy_wr_bank;
  input logic [2*WQ*CHN_ROW_W-1:0] copy_wr_row;
  input logic [2*WQ*CHN_COL_W-1:0] copy_wr_col;
  input logic sch_iss_rd_en;
  input logic [RQ_IDX_W-1:0] sch_iss_rd_slot;
  input logic sch_iss_wr_en;
  input logic [WQ_IDX_W-1:0] sch_iss_wr_slot;
  input logic [2*CHN_CD_W-1:0] sch_cd;

  // Decode the column commands of the cycle
  logic [1:0] rd_cols;
  logic [1:0] wr_cols;
  logic [CHN_CD_W-1:0] rd_cd;
  logic [CHN_CD_W-1:0] wr_cd;
  always_comb begin
    rd_cols = 2'd0;
    wr_cols = 2'd0;
    rd_cd   = '0;
    wr_cd   = '0;
    for (int ph = 0; ph < 2; ph++) begin
      logic [CHN_CD_W-1:0] cd;
      cd = sch_cd[ph*CHN_CD_W+:CHN_CD_W];
      if (cd[CHN_CD_V] && cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_RD) begin
        rd_cols++;
        rd_cd = cd;
      end
      if (cd[CHN_CD_V] && cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_WR) begin
        wr_cols++;
        wr_cd = cd;
      end
    end
  end

  // Count admissions against issues per port and reorder slot
  int unsigned rd_admitted;
  int unsigned wr_admitted;
  always_comb begin
    rd_admitted = 0;
    wr_admitted = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_admitted += (rd_req_valid[p] && rd_req_ready[p]) ? 1 : 0;
      wr_admitted += (wr_req_valid[p] && wr_req_ready[p]) ? 1 : 0;
    end
  end

  int unsigned slot_pending[NUM_PORTS][SLOTS];
  int unsigned rd_total;
  int unsigned wr_total;
  wire [CHN_PORT_W-1:0] rd_cd_port = rd_cd[CHN_CD_PORT+:CHN_PORT_W];
  wire [CHN_ROB_SLOT_W-1:0] rd_cd_slot = rd_cd[CHN_CD_TAG+:CHN_ROB_SLOT_W];
  wire rd_pending = (rd_cd_port < NUM_PORTS) && (slot_pending[rd_cd_port][rd_cd_slot] != 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_total <= 0;
      wr_total <= 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int s = 0; s < SLOTS; s++) slot_pending[p][s] <= 0;
      end
    end else begin
      rd_total <= rd_total + rd_admitted - (sch_iss_rd_en ? 1 : 0);
      wr_total <= wr_total + wr_admitted - (sch_iss_wr_en ? 1 : 0);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rd_req_valid[p] && rd_req_ready[p]) begin
          slot_pending[p][rd_req_slot[p*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W]] <=
              slot_pending[p][rd_req_slot[p*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W]] + 1 -
              ((rd_cols != 0 && rd_cd_port == p &&
                rd_cd_slot == rd_req_slot[p*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W]) ? 1 : 0);
        end
      end
      if (rd_cols != 0 && rd_pending &&
          !(rd_req_valid[rd_cd_port] && rd_req_ready[rd_cd_port] &&
            rd_req_slot[rd_cd_port*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W] == rd_cd_slot)) begin
        slot_pending[rd_cd_port][rd_cd_slot] <= slot_pending[rd_cd_port][rd_cd_slot] - 1;
      end
    end
  end

  // Entry views at the issued slots of the active copy
  wire [RQ_IDX_W:0] rd_at = {active_sel_q, sch_iss_rd_slot};
  wire [WQ_IDX_W:0] wr_at = {active_sel_q, sch_iss_wr_slot};
  wire [CHN_TAG_W-1:0] wr_tag = {{(CHN_TAG_W - WQ_IDX_W - 1) {1'b0}}, wr_at};

  a_rd_once :
  assert property (@(posedge clk) disable iff (!rst_n) rd_cols == 0 || rd_pending)
  else
    $error(
        "queue: read of port %0d slot %0d issued without a pending admission",
        rd_cd_port,
        rd_cd_slot
    );

  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n) rd_total == $countones(copy_rd_valid))
  else
    $error(
        "queue: %0d reads admitted and not issued, %0d held", rd_total, $countones(copy_rd_valid)
    );

  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n) wr_total == $countones(copy_wr_valid))
  else
    $error(
        "queue: %0d writes admitted and not issued, %0d held", wr_total, $countones(copy_wr_valid)
    );

  a_rd_count :
  assert property (@(posedge clk) disable iff (!rst_n) rd_cols == {1'b0, sch_iss_rd_en})
  else $error("queue: read command and queue issue disagree");

  a_wr_count :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cols == {1'b0, sch_iss_wr_en})
  else $error("queue: write command and queue issue disagree");

  a_rd_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sch_iss_rd_en || (copy_rd_valid[rd_at] &&
      rd_cd[CHN_CD_TAG+:CHN_ROB_SLOT_W] == copy_rd_tag[rd_at*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W] &&
      rd_cd[CHN_CD_PORT+:CHN_PORT_W] == copy_rd_port[rd_at*CHN_PORT_W+:CHN_PORT_W]))
  else $error("queue: read issued from an empty or shadow slot");

  a_wr_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sch_iss_wr_en || (copy_wr_valid[wr_at] && wr_cd[CHN_CD_TAG+:CHN_TAG_W] == wr_tag &&
      wr_cd[CHN_CD_BANK+:CHN_BANK_W] == copy_wr_bank[wr_at*CHN_BANK_W+:CHN_BANK_W] &&
      wr_cd[CHN_CD_ROW+:CHN_ROW_W] == copy_wr_row[wr_at*CHN_ROW_W+:CHN_ROW_W] &&
      wr_cd[CHN_CD_COL+:CHN_COL_W] == copy_wr_col[wr_at*CHN_COL_W+:CHN_COL_W]))
  else $error("queue: write issued from an empty or shadow slot");

  a_swap_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !sw_swap || active_empty)
  else $error("queue: swap with entries left in the active copy");

endmodule

bind chn_cmdq chn_cmdq_formal_chk #(
    .NUM_PORTS(NUM_PORTS),
    .RQ_DEPTH (RQ_DEPTH),
    .WQ_DEPTH (WQ_DEPTH)
) u_cmdq_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rd_req_valid(rd_req_valid),
    .rd_req_ready(rd_req_ready),
    .rd_req_slot(rd_req_slot),
    .wr_req_valid(wr_req_valid),
    .wr_req_ready(wr_req_ready),
    .sw_swap(sw_swap),
    .active_sel_q(active_sel_q),
    .active_empty(active_empty),
    .copy_rd_valid(copy_rd_valid),
    .copy_rd_port(copy_rd_port),
    .copy_rd_tag(copy_rd_tag),
    .copy_wr_valid(copy_wr_valid),
    .copy_wr_bank(copy_wr_bank),
    .copy_wr_row(copy_wr_row),
    .copy_wr_col(copy_wr_col),
    .sch_iss_rd_en(sch_iss_rd_en),
    .sch_iss_rd_slot(sch_iss_rd_slot),
    .sch_iss_wr_en(sch_iss_wr_en),
    .sch_iss_wr_slot(sch_iss_wr_slot),
    .sch_cd(sch_cd)
);
