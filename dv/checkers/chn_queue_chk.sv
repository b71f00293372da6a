// Queue copy checker

module chn_queue_chk #(
    parameter integer NUM_PORTS = 6,
    parameter integer RQ_DEPTH  = 64,
    parameter integer WQ_DEPTH  = 32
) (
    clk,
    rst_n,
    adm_rd_en,
    adm_wr_en,
    rd_free_slot,
    wr_free_slot,
    wr_held,
    iss_rd_en,
    iss_rd_slot,
    iss_wr_en,
    iss_wr_slot,
    rd_v_q,
    wr_v_q,
    rd_link_v_q,
    rd_link_wr_q,
    rd_link_slot_q,
    wr_link_v_q,
    wr_link_wr_q,
    wr_link_slot_q,
    rd_link_done,
    wr_link_done,
    rd_cnt_q,
    wr_cnt_q,
    rd_port_cnt_q,
    wr_port_cnt_q,
    rd_take_q,
    wr_take_q
);

  localparam integer RQ = RQ_DEPTH;
  localparam integer WQ = WQ_DEPTH;
  localparam integer RQ_IDX_W = $clog2(RQ);
  localparam integer WQ_IDX_W = $clog2(WQ);
  localparam integer SLOT_W = (RQ_IDX_W > WQ_IDX_W) ? RQ_IDX_W : WQ_IDX_W;
  localparam integer CNT_W = $clog2(RQ + 1);
  localparam integer WCNT_W = $clog2(WQ + 1);

  input wire clk;
  input wire rst_n;
  input wire adm_rd_en;
  input wire adm_wr_en;
  input wire [RQ_IDX_W-1:0] rd_free_slot;
  input wire [WQ_IDX_W-1:0] wr_free_slot;
  input wire [WQ-1:0] wr_held;
  input wire iss_rd_en;
  input wire [RQ_IDX_W-1:0] iss_rd_slot;
  input wire iss_wr_en;
  input wire [WQ_IDX_W-1:0] iss_wr_slot;
  input wire [RQ-1:0] rd_v_q;
  input wire [WQ-1:0] wr_v_q;
  input wire [RQ-1:0] rd_link_v_q;
  input wire [RQ-1:0] rd_link_wr_q;
  input wire [RQ*SLOT_W-1:0] rd_link_slot_q;
  input wire [WQ-1:0] wr_link_v_q;
  input wire [WQ-1:0] wr_link_wr_q;
  input wire [WQ*SLOT_W-1:0] wr_link_slot_q;
  input wire [RQ-1:0] rd_link_done;
  input wire [WQ-1:0] wr_link_done;
  input wire [CNT_W-1:0] rd_cnt_q;
  input wire [WCNT_W-1:0] wr_cnt_q;
  input wire [NUM_PORTS*CNT_W-1:0] rd_port_cnt_q;
  input wire [NUM_PORTS*CNT_W-1:0] wr_port_cnt_q;
  input wire [NUM_PORTS-1:0] rd_take_q;
  input wire [NUM_PORTS-1:0] wr_take_q;

  // Links that point at their own entry
  reg rd_self_link;
  reg wr_self_link;
  integer i;

  always @(*) begin
    rd_self_link = 1'b0;
    wr_self_link = 1'b0;
    for (i = 0; i < RQ; i = i + 1) begin
      if (rd_v_q[i] && rd_link_v_q[i] && !rd_link_wr_q[i] && rd_link_slot_q[i*SLOT_W+:SLOT_W] == i) begin
        rd_self_link = 1'b1;
      end
    end
    for (i = 0; i < WQ; i = i + 1) begin
      if (wr_v_q[i] && wr_link_v_q[i] && wr_link_wr_q[i] && wr_link_slot_q[i*SLOT_W+:SLOT_W] == i) begin
        wr_self_link = 1'b1;
      end
    end
  end

  // Sum the per-port counts
  reg [CNT_W+3:0] rd_port_sum;
  reg [CNT_W+3:0] wr_port_sum;

  always @(*) begin
    rd_port_sum = '0;
    wr_port_sum = '0;
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      rd_port_sum = rd_port_sum + rd_port_cnt_q[i*CNT_W+:CNT_W];
      wr_port_sum = wr_port_sum + wr_port_cnt_q[i*CNT_W+:CNT_W];
    end
  end

  a_rd_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) adm_rd_en |-> !rd_v_q[rd_free_slot])
  else $error("queue: read slot %0d allocated twice", rd_free_slot);

  a_wr_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) adm_wr_en |-> !wr_v_q[wr_free_slot])
  else $error("queue: write slot %0d allocated twice", wr_free_slot);

  a_wr_alloc_released :
  assert property (@(posedge clk) disable iff (!rst_n) adm_wr_en |-> !wr_held[wr_free_slot])
  else $error("queue: write slot %0d reused before its data row was released", wr_free_slot);

  a_rd_issue_valid :
  assert property (@(posedge clk) disable iff (!rst_n) iss_rd_en |-> rd_v_q[iss_rd_slot])
  else $error("queue: issue of empty read slot %0d", iss_rd_slot);

  a_wr_issue_valid :
  assert property (@(posedge clk) disable iff (!rst_n) iss_wr_en |-> wr_v_q[iss_wr_slot])
  else $error("queue: issue of empty write slot %0d", iss_wr_slot);

  a_rd_issue_unlinked :
  assert property (@(posedge clk) disable iff (!rst_n) iss_rd_en |-> !rd_link_v_q[iss_rd_slot])
  else $error("queue: read slot %0d issued with its hazard link set", iss_rd_slot);

  a_wr_issue_unlinked :
  assert property (@(posedge clk) disable iff (!rst_n) iss_wr_en |-> !wr_link_v_q[iss_wr_slot])
  else $error("queue: write slot %0d issued with its hazard link set", iss_wr_slot);

  a_no_self_link :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_self_link && !wr_self_link)
  else $error("queue: an entry is linked to itself");

  // A satisfied link is cleared for good, so a reused slot is never waited on again
  wire [RQ-1:0] rd_link_sat = rd_v_q & rd_link_v_q & rd_link_done;
  wire [WQ-1:0] wr_link_sat = wr_v_q & wr_link_v_q & wr_link_done;

  a_rd_link_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) rd_link_sat != '0 |=> ($past(
      rd_link_sat
  ) & rd_link_v_q) == '0)
  else $error("queue: a satisfied read link was not cleared");

  a_wr_link_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) wr_link_sat != '0 |=> ($past(
      wr_link_sat
  ) & wr_link_v_q) == '0)
  else $error("queue: a satisfied write link was not cleared");

  a_rd_count :
  assert property (@(posedge clk) disable iff (!rst_n) rd_cnt_q == $countones(rd_v_q))
  else $error("queue: read count %0d, %0d entries valid", rd_cnt_q, $countones(rd_v_q));

  a_wr_count :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cnt_q == $countones(wr_v_q))
  else $error("queue: write count %0d, %0d entries valid", wr_cnt_q, $countones(wr_v_q));

  a_port_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_port_sum == rd_cnt_q + (rd_take_q != '0) && wr_port_sum == wr_cnt_q + (wr_take_q != '0))
  else $error("queue: per-port counts do not add up");

endmodule

bind chn_queue chn_queue_chk #(
    .NUM_PORTS(NUM_PORTS),
    .RQ_DEPTH (RQ_DEPTH),
    .WQ_DEPTH (WQ_DEPTH)
) u_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .adm_rd_en(adm_rd_en),
    .adm_wr_en(adm_wr_en),
    .rd_free_slot(u_rd.free_slot),
    .wr_free_slot(wr_free_slot),
    .wr_held(wr_held),
    .iss_rd_en(iss_rd_en),
    .iss_rd_slot(iss_rd_slot),
    .iss_wr_en(iss_wr_en),
    .iss_wr_slot(iss_wr_slot),
    .rd_v_q(u_rd.v_q),
    .wr_v_q(u_wr.v_q),
    .rd_link_v_q(u_rd.link_v_q),
    .rd_link_wr_q(u_rd.link_wr_q),
    .rd_link_slot_q(u_rd.link_slot_q),
    .wr_link_v_q(u_wr.link_v_q),
    .wr_link_wr_q(u_wr.link_wr_q),
    .wr_link_slot_q(u_wr.link_slot_q),
    .rd_link_done(u_rd.link_done),
    .wr_link_done(u_wr.link_done),
    .rd_cnt_q(u_rd.cnt_q),
    .wr_cnt_q(u_wr.cnt_q),
    .rd_port_cnt_q(u_rd.port_cnt_q),
    .wr_port_cnt_q(u_wr.port_cnt_q),
    .rd_take_q(u_rd.take_q),
    .wr_take_q(u_wr.take_q)
);
