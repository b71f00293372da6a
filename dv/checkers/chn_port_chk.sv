// Port front end assertions

module chn_port_chk (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic [30:0] capacity,

    // AXI address channels
    input logic s_axi_awready,
    input logic s_axi_arready,

    // Address channels leaving their slices
    input logic aw_take_valid,
    input logic aw_take_ready,
    input logic [35:0] ar_take_addr,
    input logic [7:0] ar_take_len,
    input logic [2:0] ar_take_size,
    input logic [1:0] ar_take_burst,
    input logic ar_take_valid,
    input logic ar_take_ready,
    input logic w_take,

    // AXI data and responses
    input logic s_axi_wvalid,
    input logic s_axi_wready,
    input logic s_axi_wlast,
    input logic [7:0] s_axi_bid,
    input logic [1:0] s_axi_bresp,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic [7:0] s_axi_rid,
    input logic [255:0] s_axi_rdata,
    input logic [1:0] s_axi_rresp,
    input logic s_axi_rlast,
    input logic s_axi_rvalid,
    input logic s_axi_rready,

    // Line requests
    input logic rd_req_valid,
    input logic rd_req_ready,
    input logic rd_req_ch,
    input logic [29:0] rd_req_lr,
    input logic [6:0] rd_req_slot,
    input logic wr_req_valid,
    input logic wr_req_ready,
    input logic wr_req_ch,
    input logic [29:0] wr_req_lr,
    input logic [511:0] wr_req_data,
    input logic [63:0] wr_req_be,
    input logic rob_wr_valid,
    input logic [6:0] rob_wr_slot,

    // Reorder buffer
    input logic [7:0] rsv_avail,
    input logic rsv_valid,
    input logic [6:0] rsv_lines,
    input logic free_pop,
    input logic [6:0] free_slot,
    input logic free_a_v,
    input logic [6:0] free_a,
    input logic free_b_v,
    input logic [6:0] free_b,
    input logic beat_issue,
    input logic beat_cur,
    input logic beat_err,
    input logic [6:0] beat_slot,
    input logic out_push,
    input logic out_room,

    // Read bursts leaving the splitter
    input logic rd_split_done,

    // Write buffer
    input logic b_push,
    input logic line_admit,
    input logic marker_pop,
    input logic head_last
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Failures, read by the testbench for its verdict
  int failures = 0;
  function automatic void flag(input string name);
    failures++;
    $error("chn_port_chk: %s failed", name);
  endfunction

  // AXI outputs hold until taken
  a_b_stable :
  assert property (s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ))
  else flag("a_b_stable");
  a_r_stable :
  assert property (s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ))
  else flag("a_r_stable");

  // Line requests hold until admitted
  a_rd_req_stable :
  assert property (rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      {rd_req_ch, rd_req_lr, rd_req_slot}
  ))
  else flag("a_rd_req_stable");
  a_wr_req_stable :
  assert property (wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      {wr_req_ch, wr_req_lr, wr_req_data, wr_req_be}
  ))
  else flag("a_wr_req_stable");

  // BL16 writes keep their enables in the selected half
  a_wr_bl16 :
  assert property (wr_req_valid && wr_req_lr[1] |->
                   (wr_req_lr[0] ? (wr_req_be[31:0] == '0) : (wr_req_be[63:32] == '0)))
  else flag("a_wr_bl16");

  // No acceptance before initialization
  a_ready_init :
  assert property (!$past(init_done) |-> !s_axi_awready && !s_axi_arready && !s_axi_wready)
  else flag("a_ready_init");

  always @(posedge clk) begin
    if (!rst_n) begin
      a_ready_reset :
      assert (!s_axi_awready && !s_axi_arready && !s_axi_wready)
      else flag("a_ready_reset");
    end
  end

  // Nothing leaves a slice that did not enter it
  a_slice_empty_before_init :
  assert property (!init_done |-> !aw_take_valid && !ar_take_valid)
  else flag("a_slice_empty_before_init");

  // Reservation never exceeds the buffer
  a_rsv_bound :
  assert property (rsv_avail <= 8'd128)
  else flag("a_rsv_bound");
  a_rsv_enough :
  assert property (rsv_valid |-> rsv_avail >= {1'b0, rsv_lines})
  else flag("a_rsv_enough");

  // Shadow of the allocated slots and of the lines present in them
  logic [127:0] allocated;
  logic [127:0] present;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated <= '0;
      present   <= '0;
    end else begin
      if (free_pop) allocated[free_slot] <= 1'b1;
      if (rob_wr_valid) present[rob_wr_slot] <= 1'b1;
      if (free_a_v) begin
        allocated[free_a] <= 1'b0;
        present[free_a]   <= 1'b0;
      end
      if (free_b_v) begin
        allocated[free_b] <= 1'b0;
        present[free_b]   <= 1'b0;
      end
    end
  end

  a_pop_free :
  assert property (free_pop |-> !allocated[free_slot])
  else flag("a_pop_free");
  a_release_allocated :
  assert property ((free_a_v |-> allocated[free_a]) and(free_b_v |-> allocated[free_b]))
  else flag("a_release_allocated");
  a_release_pair :
  assert property (free_a_v && free_b_v |-> free_a != free_b)
  else flag("a_release_pair");
  a_line_into_reserved :
  assert property (rob_wr_valid |-> allocated[rob_wr_slot])
  else flag("a_line_into_reserved");
  a_rd_req_reserved :
  assert property (rd_req_valid |-> allocated[rd_req_slot])
  else flag("a_rd_req_reserved");

  // R beats only from a reserved slot holding its line
  a_beat_reserved :
  assert property (beat_issue && !beat_err |-> allocated[beat_slot] && present[beat_slot])
  else flag("a_beat_reserved");

  // A started burst has every line present, so it never waits on the DRAM
  a_started_complete :
  assert property (beat_cur && !beat_err |-> present[beat_slot])
  else flag("a_started_complete");
  a_out_room :
  assert property (out_push |-> out_room)
  else flag("a_out_room");

  // Lines a read burst reserves, computed from the AXI burst rules
  localparam int AR_QUEUE = 3;
  localparam int MAX_BURST_LINES = 64;
  localparam int AW_QUEUE = 4;
  localparam int ROB_LINES = 128;

  function automatic int burst_lines(input logic [35:0] addr, input logic [7:0] len,
                                     input logic [2:0] size, input logic [1:0] burst,
                                     input logic [30:0] cap);
    longint nbytes = longint'(1) << size;
    longint total = nbytes * (longint'(len) + 1);
    longint aligned = (longint'(addr) / nbytes) * nbytes;
    longint first;
    longint last;
    if (burst == 2'd3 || size > 3'd5) return 1;
    if (burst == 2'd0) begin
      first = longint'(addr) >> 6;
      last  = first;
    end else if (burst == 2'd1) begin
      first = longint'(addr) >> 6;
      last  = (aligned + total - 1) >> 6;
      if (((aligned + total - 1) >> 12) != (longint'(addr) >> 12)) return 1;
    end else begin
      if (!(len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15)) return 1;
      first = ((aligned / total) * total) >> 6;
      last  = ((aligned / total) * total + total - 1) >> 6;
    end
    if (last >= longint'(cap)) return 1;
    return int'(last - first + 1);
  endfunction

  // Last-beat flags of the W beats in the W slice, oldest in place 0, taken from the AXI side
  logic [1:0] w_slice_last;
  int w_slice_count;
  logic w_take_last;
  assign w_take_last = w_slice_last[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_slice_last  <= '0;
      w_slice_count <= 0;
    end else begin
      w_slice_count <= w_slice_count + int'(s_axi_wvalid && s_axi_wready) - int'(w_take);
      if (w_take) begin
        w_slice_last[0] <= w_slice_last[1];
        if (s_axi_wvalid && s_axi_wready) w_slice_last[w_slice_count-1] <= s_axi_wlast;
      end else if (s_axi_wvalid && s_axi_wready) begin
        w_slice_last[w_slice_count] <= s_axi_wlast;
      end
    end
  end

  a_w_take_held :
  assert property (w_take |-> w_slice_count > 0)
  else flag("a_w_take_held");

  // Unreserved reorder lines and bursts the port has taken from its address slices
  int   rsv_free;
  logic ar_waited;
  int   ar_held;
  int   aw_open;
  int   ar_need;
  wire  ar_take = ar_take_valid && ar_take_ready;
  wire  aw_take = aw_take_valid && aw_take_ready;
  assign ar_need = burst_lines(ar_take_addr, ar_take_len, ar_take_size, ar_take_burst, capacity);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_free  <= ROB_LINES;
      ar_waited <= 1'b0;
      ar_held   <= 0;
      aw_open   <= 0;
    end else begin
      rsv_free  <= rsv_free - (ar_take ? ar_need : 0) + int'(free_a_v) + int'(free_b_v);
      ar_waited <= ar_take_valid && !ar_take_ready;
      ar_held   <= ar_held + int'(ar_take) - int'(rd_split_done);
      aw_open   <= aw_open + int'(aw_take) - int'(w_take && w_take_last);
    end
  end

  // AR is taken only with room for every line and a free place in the queue. In the first
  // cycle of an AR at the head of its slice the room must cover the largest burst.
  a_ar_room :
  assert property (ar_take |-> rsv_free >= ar_need && ar_held < AR_QUEUE &&
                   (ar_waited || rsv_free >= MAX_BURST_LINES))
  else flag("a_ar_room");

  // AR waits in its slice for no other reason
  a_ar_take_exact :
  assert property (ar_take_valid && !ar_take_ready |->
                   rsv_free < ar_need || ar_held >= AR_QUEUE ||
                   (!ar_waited && rsv_free < MAX_BURST_LINES))
  else flag("a_ar_take_exact");

  // AW waits in its slice exactly while the port holds four bursts short of their last W beat
  a_aw_room :
  assert property (aw_take |-> aw_open < AW_QUEUE)
  else flag("a_aw_room");
  a_aw_take_exact :
  assert property (aw_take_valid && !aw_take_ready |-> aw_open >= AW_QUEUE)
  else flag("a_aw_take_exact");

  // B only after the last line of its burst is admitted, or for an error burst
  a_b_after_lines :
  assert property (b_push |-> head_last && (line_admit || marker_pop))
  else flag("a_b_after_lines");

  // B never outruns the W bursts accepted
  int w_bursts;
  int b_sent;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_bursts <= 0;
      b_sent   <= 0;
    end else begin
      w_bursts <= w_bursts + int'(s_axi_wvalid && s_axi_wready && s_axi_wlast);
      b_sent   <= b_sent + int'(s_axi_bvalid && s_axi_bready);
    end
  end
  a_b_after_w :
  assert property (s_axi_bvalid |-> b_sent < w_bursts)
  else flag("a_b_after_w");

endmodule

bind chn_port chn_port_chk u_port_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .capacity(cfg_map[CHN_CM_CAPACITY+:CHN_CM_CAPACITY_W]),
    .s_axi_awready(s_axi_awready),
    .s_axi_arready(s_axi_arready),
    .aw_take_valid(u_wr.aw_valid),
    .aw_take_ready(u_wr.dec_in_ready),
    .ar_take_addr(u_rd.ar_addr),
    .ar_take_len(u_rd.ar_len),
    .ar_take_size(u_rd.ar_size),
    .ar_take_burst(u_rd.ar_burst),
    .ar_take_valid(u_rd.ar_valid),
    .ar_take_ready(u_rd.ar_ready),
    .w_take(u_wr.w_fire),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_wlast(s_axi_wlast),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .rd_req_valid(rd_req_valid),
    .rd_req_ready(rd_req_ready),
    .rd_req_ch(rd_req_ch),
    .rd_req_lr(rd_req_lr),
    .rd_req_slot(rd_req_slot),
    .wr_req_valid(wr_req_valid),
    .wr_req_ready(wr_req_ready),
    .wr_req_ch(wr_req_ch),
    .wr_req_lr(wr_req_lr),
    .wr_req_data(wr_req_data),
    .wr_req_be(wr_req_be),
    .rob_wr_valid(rob_wr_valid),
    .rob_wr_slot(rob_wr_slot),
    .rsv_avail(rsv_avail),
    .rsv_valid(rsv_valid),
    .rsv_lines(rsv_lines),
    .free_pop(free_pop),
    .free_slot(free_slot),
    .free_a_v(u_rob.free_a_v),
    .free_a(u_rob.free_a),
    .free_b_v(u_rob.free_b_v),
    .free_b(u_rob.free_b),
    .beat_issue(u_rob.issue),
    .beat_cur(u_rob.cur_v_q),
    .beat_err(u_rob.cur_err),
    .beat_slot(u_rob.cur_slot_q),
    .out_push(u_rob.beat_v_q),
    .out_room(u_rob.out_in_ready),
    .rd_split_done(u_rd.bq_pop),
    .b_push(u_wr.b_push),
    .line_admit(wr_req_valid && wr_req_ready),
    .marker_pop(u_wr.marker_pop),
    .head_last(u_wr.hd_last)
);
