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
    wr_req_lr,
    sw_armed,
    sw_swap,
    active_sel_q,
    active_empty,
    rd_last,
    wr_last,
    copy_rd_count,
    copy_wr_count,
    copy_rd_port_count,
    copy_wr_port_count,
    copy_rd_valid,
    copy_rd_port,
    copy_rd_tag,
    copy_rd_bank,
    copy_rd_row,
    copy_rd_col,
    copy_rd_follow,
    copy_wr_valid,
    copy_wr_port,
    copy_wr_bank,
    copy_wr_row,
    copy_wr_col,
    copy_wr_follow,
    rd_gen,
    rd_link_v,
    rd_link_wr,
    rd_link_slot,
    rd_link_gen,
    rd_pend,
    rd_pend_slot,
    wr_gen,
    wr_link_v,
    wr_link_wr,
    wr_link_slot,
    wr_link_gen,
    wr_pend,
    wr_pend_slot,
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
  localparam int CNT_W = $clog2(RQ + 1);
  localparam int WCNT_W = $clog2(WQ + 1);
  localparam int SLOTS = 1 << CHN_ROB_SLOT_W;
  localparam int LINE_W = CHN_BANK_W + CHN_ROW_W + CHN_COL_W;
  localparam int SLOT_W = (RQ_IDX_W > WQ_IDX_W) ? RQ_IDX_W : WQ_IDX_W;

  input logic clk;
  input logic rst_n;
  input logic [NUM_PORTS-1:0] rd_req_valid;
  input logic [NUM_PORTS-1:0] rd_req_ready;
  input logic [NUM_PORTS*CHN_ROB_SLOT_W-1:0] rd_req_slot;
  input logic [NUM_PORTS-1:0] wr_req_valid;
  input logic [NUM_PORTS-1:0] wr_req_ready;
  input logic [NUM_PORTS*CHN_LR_W-1:0] wr_req_lr;
  input logic sw_armed;
  input logic sw_swap;
  input logic active_sel_q;
  input logic active_empty;
  input logic [CHN_PORT_W-1:0] rd_last;
  input logic [CHN_PORT_W-1:0] wr_last;
  input logic [2*CNT_W-1:0] copy_rd_count;
  input logic [2*WCNT_W-1:0] copy_wr_count;
  input logic [2*NUM_PORTS*CNT_W-1:0] copy_rd_port_count;
  input logic [2*NUM_PORTS*CNT_W-1:0] copy_wr_port_count;
  input logic [2*RQ-1:0] copy_rd_valid;
  input logic [2*RQ*CHN_PORT_W-1:0] copy_rd_port;
  input logic [2*RQ*CHN_ROB_SLOT_W-1:0] copy_rd_tag;
  input logic [2*RQ*CHN_BANK_W-1:0] copy_rd_bank;
  input logic [2*RQ*CHN_ROW_W-1:0] copy_rd_row;
  input logic [2*RQ*CHN_COL_W-1:0] copy_rd_col;
  input logic [2*RQ-1:0] copy_rd_follow;
  input logic [2*WQ-1:0] copy_wr_valid;
  input logic [2*WQ*CHN_PORT_W-1:0] copy_wr_port;
  input logic [2*WQ*CHN_BANK_W-1:0] copy_wr_bank;
  input logic [2*WQ*CHN_ROW_W-1:0] copy_wr_row;
  input logic [2*WQ*CHN_COL_W-1:0] copy_wr_col;
  input logic [2*WQ-1:0] copy_wr_follow;
  input logic [2*RQ-1:0] rd_gen;
  input logic [2*RQ-1:0] rd_link_v;
  input logic [2*RQ-1:0] rd_link_wr;
  input logic [2*RQ*SLOT_W-1:0] rd_link_slot;
  input logic [2*RQ-1:0] rd_link_gen;
  input logic [1:0] rd_pend;
  input logic [2*RQ_IDX_W-1:0] rd_pend_slot;
  input logic [2*WQ-1:0] wr_gen;
  input logic [2*WQ-1:0] wr_link_v;
  input logic [2*WQ-1:0] wr_link_wr;
  input logic [2*WQ*SLOT_W-1:0] wr_link_slot;
  input logic [2*WQ-1:0] wr_link_gen;
  input logic [1:0] wr_pend;
  input logic [2*WQ_IDX_W-1:0] wr_pend_slot;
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

  wire [CHN_PORT_W-1:0] rd_cd_port = rd_cd[CHN_CD_PORT+:CHN_PORT_W];
  wire [CHN_ROB_SLOT_W-1:0] rd_cd_slot = rd_cd[CHN_CD_TAG+:CHN_ROB_SLOT_W];
  wire [LINE_W-1:0] wr_cd_line = {
    wr_cd[CHN_CD_BANK+:CHN_BANK_W], wr_cd[CHN_CD_ROW+:CHN_ROW_W], wr_cd[CHN_CD_COL+:CHN_COL_W]
  };

  // Find the admitted requests of the cycle
  int unsigned rd_admitted;
  int unsigned wr_admitted;
  logic [LINE_W-1:0] wr_adm_line;
  always_comb begin
    rd_admitted = 0;
    wr_admitted = 0;
    wr_adm_line = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_admitted += (rd_req_valid[p] && rd_req_ready[p]) ? 1 : 0;
      if (wr_req_valid[p] && wr_req_ready[p]) begin
        wr_admitted++;
        wr_adm_line = wr_req_lr[p*CHN_LR_W+CHN_LR_COL+:LINE_W];
      end
    end
  end

  // Count outstanding reads per port and reorder slot, and writes per line
  int unsigned rd_pending[NUM_PORTS][SLOTS];
  int unsigned wr_pending[logic [LINE_W-1:0]];
  int unsigned rd_total;
  int unsigned wr_total;
  wire rd_cd_pending = (rd_cd_port < NUM_PORTS) && (rd_pending[rd_cd_port][rd_cd_slot] != 0);
  wire wr_cd_pending = wr_pending.exists(wr_cd_line) && (wr_pending[wr_cd_line] != 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_total <= 0;
      wr_total <= 0;
      wr_pending.delete();
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int s = 0; s < SLOTS; s++) rd_pending[p][s] <= 0;
      end
    end else begin
      rd_total <= rd_total + rd_admitted - (sch_iss_rd_en ? 1 : 0);
      wr_total <= wr_total + wr_admitted - (sch_iss_wr_en ? 1 : 0);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rd_req_valid[p] && rd_req_ready[p]) begin
          rd_pending[p][rd_req_slot[p*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W]] <=
              rd_pending[p][rd_req_slot[p*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W]] + 1 -
              ((rd_cols != 0 && rd_cd_port == p &&
                rd_cd_slot == rd_req_slot[p*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W]) ? 1 : 0);
        end
      end
      if (rd_cols != 0 && rd_cd_pending &&
          !(rd_req_valid[rd_cd_port] && rd_req_ready[rd_cd_port] &&
            rd_req_slot[rd_cd_port*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W] == rd_cd_slot)) begin
        rd_pending[rd_cd_port][rd_cd_slot] <= rd_pending[rd_cd_port][rd_cd_slot] - 1;
      end
      if (wr_admitted != 0 && !(wr_cols != 0 && wr_cd_line == wr_adm_line)) begin
        wr_pending[wr_adm_line] <= (wr_pending.exists(wr_adm_line) ? wr_pending[wr_adm_line] : 0) + 1;
      end
      if (wr_cols != 0 && wr_cd_pending && !(wr_admitted != 0 && wr_cd_line == wr_adm_line)) begin
        wr_pending[wr_cd_line] <= wr_pending[wr_cd_line] - 1;
      end
    end
  end

  // A read's reorder slot is admitted again only once its read has issued
  logic rd_readmitted;
  always_comb begin
    rd_readmitted = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rd_req_valid[p] && rd_req_ready[p] &&
          rd_pending[p][rd_req_slot[p*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W]] != 0 &&
          !(rd_cols != 0 && rd_cd_port == p &&
            rd_cd_slot == rd_req_slot[p*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W])) begin
        rd_readmitted = 1'b1;
      end
    end
  end

  // Compare the held reads with the outstanding ones. With at most one read outstanding per
  // reorder slot, every held read must be outstanding and no slot held twice.
  logic [NUM_PORTS*SLOTS-1:0] rd_seen;
  logic rd_stray;
  logic rd_twice;
  logic rd_in_active;
  always_comb begin
    rd_seen = '0;
    rd_stray = 1'b0;
    rd_twice = 1'b0;
    rd_in_active = 1'b0;
    for (int e = 0; e < 2 * RQ; e++) begin
      logic [CHN_PORT_W-1:0] port;
      logic [CHN_ROB_SLOT_W-1:0] slot;
      port = copy_rd_port[e*CHN_PORT_W+:CHN_PORT_W];
      slot = copy_rd_tag[e*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W];
      if (copy_rd_valid[e]) begin
        if (port >= NUM_PORTS || rd_pending[port][slot] == 0) begin
          rd_stray = 1'b1;
        end else begin
          rd_twice = rd_twice | rd_seen[port*SLOTS+slot];
          rd_seen[port*SLOTS+slot] = 1'b1;
        end
        if ((e / RQ) == active_sel_q && port == rd_cd_port && slot == rd_cd_slot) begin
          rd_in_active = 1'b1;
        end
      end
    end
  end

  // Compare the held writes with the outstanding ones, line by line
  logic wr_mismatch;
  logic wr_in_active;
  always_comb begin
    wr_mismatch  = 1'b0;
    wr_in_active = 1'b0;
    for (int e = 0; e < 2 * WQ; e++) begin
      logic [LINE_W-1:0] line;
      int unsigned same;
      line = {
        copy_wr_bank[e*CHN_BANK_W+:CHN_BANK_W],
        copy_wr_row[e*CHN_ROW_W+:CHN_ROW_W],
        copy_wr_col[e*CHN_COL_W+:CHN_COL_W]
      };
      if (copy_wr_valid[e]) begin
        same = 0;
        for (int f = 0; f < 2 * WQ; f++) begin
          if (copy_wr_valid[f] && {
                copy_wr_bank[f*CHN_BANK_W+:CHN_BANK_W],
                copy_wr_row[f*CHN_ROW_W+:CHN_ROW_W],
                copy_wr_col[f*CHN_COL_W+:CHN_COL_W]
              } == line) begin
            same++;
          end
        end
        if (!wr_pending.exists(line) || wr_pending[line] != same) begin
          wr_mismatch = 1'b1;
        end
        if ((e / WQ) == active_sel_q && line == wr_cd_line) begin
          wr_in_active = 1'b1;
        end
      end
    end
  end

  // Count valid entries per copy and port
  int unsigned rd_valid_count[2];
  int unsigned wr_valid_count[2];
  int unsigned rd_port_valid[2][NUM_PORTS];
  int unsigned wr_port_valid[2][NUM_PORTS];
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      rd_valid_count[c] = 0;
      wr_valid_count[c] = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        rd_port_valid[c][p] = 0;
        wr_port_valid[c][p] = 0;
      end
    end
    for (int e = 0; e < 2 * RQ; e++) begin
      if (copy_rd_valid[e]) begin
        rd_valid_count[e/RQ]++;
        if (copy_rd_port[e*CHN_PORT_W+:CHN_PORT_W] < NUM_PORTS) begin
          rd_port_valid[e/RQ][copy_rd_port[e*CHN_PORT_W+:CHN_PORT_W]]++;
        end
      end
    end
    for (int e = 0; e < 2 * WQ; e++) begin
      if (copy_wr_valid[e]) begin
        wr_valid_count[e/WQ]++;
        if (copy_wr_port[e*CHN_PORT_W+:CHN_PORT_W] < NUM_PORTS) begin
          wr_port_valid[e/WQ][copy_wr_port[e*CHN_PORT_W+:CHN_PORT_W]]++;
        end
      end
    end
  end

  // Entry views at the issued slots of the active copy
  wire [RQ_IDX_W:0] rd_at = {active_sel_q, sch_iss_rd_slot};
  wire [WQ_IDX_W:0] wr_at = {active_sel_q, sch_iss_wr_slot};
  wire [CHN_TAG_W-1:0] wr_tag = {{(CHN_TAG_W - WQ_IDX_W - 1) {1'b0}}, wr_at};

  // Track the issues of the last cycle, which the per-port counts still hold, and the arming
  logic [NUM_PORTS-1:0] rd_take_q[2];
  logic [NUM_PORTS-1:0] wr_take_q[2];
  logic armed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_take_q <= '{default: '0};
      wr_take_q <= '{default: '0};
      armed_q   <= 1'b0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          rd_take_q[c][p] <= sch_iss_rd_en && active_sel_q == c &&
              copy_rd_port[rd_at*CHN_PORT_W+:CHN_PORT_W] == p;
          wr_take_q[c][p] <= sch_iss_wr_en && active_sel_q == c &&
              copy_wr_port[wr_at*CHN_PORT_W+:CHN_PORT_W] == p;
        end
      end
      armed_q <= sw_armed & ~sw_swap;
    end
  end

  logic counts_ok;
  logic port_counts_ok;
  always_comb begin
    counts_ok = 1'b1;
    port_counts_ok = 1'b1;
    for (int c = 0; c < 2; c++) begin
      if (copy_rd_count[c*CNT_W+:CNT_W] != rd_valid_count[c] ||
          copy_wr_count[c*WCNT_W+:WCNT_W] != wr_valid_count[c]) begin
        counts_ok = 1'b0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (copy_rd_port_count[(c*NUM_PORTS+p)*CNT_W+:CNT_W] !=
                rd_port_valid[c][p] + rd_take_q[c][p] ||
            copy_wr_port_count[(c*NUM_PORTS+p)*CNT_W+:CNT_W] !=
                wr_port_valid[c][p] + wr_take_q[c][p]) begin
          port_counts_ok = 1'b0;
        end
      end
    end
  end

  wire shadow_empty = active_sel_q ? ((copy_rd_valid[0+:RQ] == '0) && (copy_wr_valid[0+:WQ] == '0)) :
      ((copy_rd_valid[RQ+:RQ] == '0) && (copy_wr_valid[WQ+:WQ] == '0));

  // Lines of every entry
  function automatic logic [LINE_W-1:0] rd_line(input int e);
    return {
      copy_rd_bank[e*CHN_BANK_W+:CHN_BANK_W],
      copy_rd_row[e*CHN_ROW_W+:CHN_ROW_W],
      copy_rd_col[e*CHN_COL_W+:CHN_COL_W]
    };
  endfunction

  function automatic logic [LINE_W-1:0] wr_line(input int e);
    return {
      copy_wr_bank[e*CHN_BANK_W+:CHN_BANK_W],
      copy_wr_row[e*CHN_ROW_W+:CHN_ROW_W],
      copy_wr_col[e*CHN_COL_W+:CHN_COL_W]
    };
  endfunction

  // Check each live hazard link against the entry it names, in the linking entry's copy
  function automatic logic link_ok(input int c, input bit self_wr, input int e, input bit to_wr,
                                   input int slot, input bit gen, input logic [LINE_W-1:0] line);
    int t;
    bit live;
    t = to_wr ? c * WQ + (slot % WQ) : c * RQ + (slot % RQ);
    live = to_wr ? (copy_wr_valid[t] && wr_gen[t] == gen) : (copy_rd_valid[t] && rd_gen[t] == gen);
    if (!live) return 1'b1;
    if ((to_wr ? wr_line(t) : rd_line(t)) != line) return 1'b0;
    return !(to_wr == self_wr && t == e);
  endfunction

  logic links_ok;
  logic tails_ok;
  always_comb begin
    links_ok = 1'b1;
    tails_ok = 1'b1;
    for (int e = 0; e < 2 * RQ; e++) begin
      if (copy_rd_valid[e] && rd_link_v[e] &&
          !(rd_pend[e/RQ] && rd_pend_slot[(e/RQ)*RQ_IDX_W+:RQ_IDX_W] == e % RQ) &&
          !link_ok(e / RQ, 1'b0, e, rd_link_wr[e], int'(rd_link_slot[e*SLOT_W+:SLOT_W]),
                   rd_link_gen[e], rd_line(e))) begin
        links_ok = 1'b0;
      end
    end
    for (int e = 0; e < 2 * WQ; e++) begin
      if (copy_wr_valid[e] && wr_link_v[e] &&
          !(wr_pend[e/WQ] && wr_pend_slot[(e/WQ)*WQ_IDX_W+:WQ_IDX_W] == e % WQ) &&
          !link_ok(e / WQ, 1'b1, e, wr_link_wr[e], int'(wr_link_slot[e*SLOT_W+:SLOT_W]),
                   wr_link_gen[e], wr_line(e))) begin
        links_ok = 1'b0;
      end
    end

    // At most one youngest entry per line and copy, over both directions
    for (int c = 0; c < 2; c++) begin
      for (int a = 0; a < RQ + WQ; a++) begin
        int ea;
        logic [LINE_W-1:0] la;
        ea = (a < RQ) ? c * RQ + a : c * WQ + a - RQ;
        if ((a < RQ) ? (copy_rd_valid[ea] && !copy_rd_follow[ea]) :
                       (copy_wr_valid[ea] && !copy_wr_follow[ea])) begin
          la = (a < RQ) ? rd_line(ea) : wr_line(ea);
          for (int b = a + 1; b < RQ + WQ; b++) begin
            int eb;
            eb = (b < RQ) ? c * RQ + b : c * WQ + b - RQ;
            if (((b < RQ) ? (copy_rd_valid[eb] && !copy_rd_follow[eb]) :
                            (copy_wr_valid[eb] && !copy_wr_follow[eb])) &&
                la == ((b < RQ) ? rd_line(eb) : wr_line(eb))) begin
              tails_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  // Each issue names an outstanding request held in the active copy
  a_rd_once :
  assert property (@(posedge clk) disable iff (!rst_n) rd_cols == 0 || rd_cd_pending)
  else
    $error(
        "queue: read of port %0d slot %0d issued without a pending admission",
        rd_cd_port,
        rd_cd_slot
    );

  a_rd_active :
  assert property (@(posedge clk) disable iff (!rst_n) rd_cols == 0 || rd_in_active)
  else $error("queue: read of port %0d slot %0d not held in the active copy", rd_cd_port, rd_cd_slot);

  a_wr_once :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cols == 0 || wr_cd_pending)
  else $error("queue: write of line %h issued without a pending admission", wr_cd_line);

  a_wr_active :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cols == 0 || wr_in_active)
  else $error("queue: write of line %h not held in the active copy", wr_cd_line);

  // The copies hold each outstanding request exactly once
  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rd_stray && !rd_twice && rd_total == $countones(copy_rd_valid))
  else
    $error(
        "queue: %0d reads outstanding, %0d held, stray %0d, twice %0d",
        rd_total,
        $countones(copy_rd_valid),
        rd_stray,
        rd_twice
    );

  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !wr_mismatch && wr_total == $countones(copy_wr_valid))
  else
    $error(
        "queue: %0d writes outstanding, %0d held, line mismatch %0d",
        wr_total,
        $countones(copy_wr_valid),
        wr_mismatch
    );

  // Every column command matches one valid entry of the active copy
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

  // The proof's strengthening invariants
  i_rd_readmit :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_readmitted)
  else $error("queue: a reorder slot admitted again before its read issued");

  i_count :
  assert property (@(posedge clk) disable iff (!rst_n) counts_ok)
  else $error("queue: a copy's entry count disagrees with its valid entries");

  i_port_count :
  assert property (@(posedge clk) disable iff (!rst_n) port_counts_ok)
  else $error("queue: a per-port count disagrees with its valid entries and last issue");

  i_shadow_empty :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q || shadow_empty)
  else $error("queue: the shadow copy holds entries with no switch armed");

  i_last :
  assert property (@(posedge clk) disable iff (!rst_n) rd_last < NUM_PORTS && wr_last < NUM_PORTS)
  else $error("queue: admission round robin points past the last port");

  i_link :
  assert property (@(posedge clk) disable iff (!rst_n) links_ok)
  else $error("queue: a live hazard link names another line or the entry itself");

  i_tail_once :
  assert property (@(posedge clk) disable iff (!rst_n) tails_ok)
  else $error("queue: two youngest entries of one line in one copy");

  // The swap waits for an empty active copy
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
    .wr_req_lr(wr_req_lr),
    .sw_armed(sw_armed),
    .sw_swap(sw_swap),
    .active_sel_q(active_sel_q),
    .active_empty(active_empty),
    .rd_last(u_admit.u_rd.last_q),
    .wr_last(u_admit.u_wr.last_q),
    .copy_rd_count(copy_rd_count),
    .copy_wr_count(copy_wr_count),
    .copy_rd_port_count(copy_rd_port_count),
    .copy_wr_port_count(copy_wr_port_count),
    .copy_rd_valid(copy_rd_valid),
    .copy_rd_port(copy_rd_port),
    .copy_rd_tag(copy_rd_tag),
    .copy_rd_bank(copy_rd_bank),
    .copy_rd_row(copy_rd_row),
    .copy_rd_col(copy_rd_col),
    .copy_rd_follow(copy_rd_follow),
    .copy_wr_valid(copy_wr_valid),
    .copy_wr_port(copy_wr_port),
    .copy_wr_bank(copy_wr_bank),
    .copy_wr_row(copy_wr_row),
    .copy_wr_col(copy_wr_col),
    .copy_wr_follow(copy_wr_follow),
    .rd_gen({g_copy[1].u_queue.u_rd.gen_q, g_copy[0].u_queue.u_rd.gen_q}),
    .rd_link_v({g_copy[1].u_queue.u_rd.link_v_q, g_copy[0].u_queue.u_rd.link_v_q}),
    .rd_link_wr({g_copy[1].u_queue.u_rd.link_wr_q, g_copy[0].u_queue.u_rd.link_wr_q}),
    .rd_link_slot({g_copy[1].u_queue.u_rd.link_slot_q, g_copy[0].u_queue.u_rd.link_slot_q}),
    .rd_link_gen({g_copy[1].u_queue.u_rd.link_gen_q, g_copy[0].u_queue.u_rd.link_gen_q}),
    .rd_pend({g_copy[1].u_queue.u_rd.pend_q, g_copy[0].u_queue.u_rd.pend_q}),
    .rd_pend_slot({g_copy[1].u_queue.u_rd.pend_slot_q, g_copy[0].u_queue.u_rd.pend_slot_q}),
    .wr_gen({g_copy[1].u_queue.u_wr.gen_q, g_copy[0].u_queue.u_wr.gen_q}),
    .wr_link_v({g_copy[1].u_queue.u_wr.link_v_q, g_copy[0].u_queue.u_wr.link_v_q}),
    .wr_link_wr({g_copy[1].u_queue.u_wr.link_wr_q, g_copy[0].u_queue.u_wr.link_wr_q}),
    .wr_link_slot({g_copy[1].u_queue.u_wr.link_slot_q, g_copy[0].u_queue.u_wr.link_slot_q}),
    .wr_link_gen({g_copy[1].u_queue.u_wr.link_gen_q, g_copy[0].u_queue.u_wr.link_gen_q}),
    .wr_pend({g_copy[1].u_queue.u_wr.pend_q, g_copy[0].u_queue.u_wr.pend_q}),
    .wr_pend_slot({g_copy[1].u_queue.u_wr.pend_slot_q, g_copy[0].u_queue.u_wr.pend_slot_q}),
    .sch_iss_rd_en(sch_iss_rd_en),
    .sch_iss_rd_slot(sch_iss_rd_slot),
    .sch_iss_wr_en(sch_iss_wr_en),
    .sch_iss_wr_slot(sch_iss_wr_slot),
    .sch_cd(sch_cd)
);
