// Read reorder buffer

module chn_rob #(
    parameter integer STAMP_W = 19
) (
    clk,
    rst_n,
    now,
    rsv_valid,
    rsv_lines,
    rsv_avail,
    rsv_freed,
    free_slot,
    free_pop,
    start_valid,
    start_handle,
    start_id,
    start_len,
    start_size,
    start_addr,
    start_beat_mask,
    start_resp,
    start_stamp,
    start_lines,
    link_valid,
    link_prev,
    link_slot,
    rob_wr_valid,
    rob_wr_slot,
    rob_wr_data,
    r_id,
    r_data,
    r_resp,
    r_last,
    r_valid,
    r_ready,
    busy,
    stat_lat_valid,
    stat_lat_value
);

  `include "chn_defs.vh"

  localparam integer SLOTS = CHN_ROB_LINES;
  localparam integer PAGE_W = 12;
  localparam integer OFF_W = 6;
  localparam integer HALF_BIT = OFF_W - 1;
  localparam integer IDX_W = PAGE_W - OFF_W;
  localparam integer LINES_W = IDX_W + 1;
  localparam integer SLOT_W = CHN_ROB_SLOT_W;
  localparam integer IDS = 1 << CHN_AXI_ID_W;
  localparam integer HALF_W = CHN_LINE_W / 2;
  localparam integer AVAIL_W = SLOT_W + 1;
  localparam integer INFO_W = CHN_AXI_ID_W + CHN_AXI_LEN_W + 3 + PAGE_W + PAGE_W + 2 + STAMP_W;
  localparam integer OUT_W = CHN_AXI_DATA_W + CHN_AXI_ID_W + 2 + 1 + STAMP_W;
  localparam integer OUT_DEPTH = 4;

  input wire clk;
  input wire rst_n;
  input wire [STAMP_W-1:0] now;

  // Reservation at burst acceptance
  input wire rsv_valid;
  input wire [LINES_W-1:0] rsv_lines;
  output wire [AVAIL_W-1:0] rsv_avail;
  output wire [1:0] rsv_freed;

  // Free slot list
  output wire [SLOT_W-1:0] free_slot;
  input wire free_pop;

  // Burst start, handle is the slot of its first line
  input wire start_valid;
  input wire [SLOT_W-1:0] start_handle;
  input wire [CHN_AXI_ID_W-1:0] start_id;
  input wire [CHN_AXI_LEN_W-1:0] start_len;
  input wire [2:0] start_size;
  input wire [PAGE_W-1:0] start_addr;
  input wire [PAGE_W-1:0] start_beat_mask;
  input wire [1:0] start_resp;
  input wire [STAMP_W-1:0] start_stamp;
  input wire [LINES_W-1:0] start_lines;

  // Next line of a burst
  input wire link_valid;
  input wire [SLOT_W-1:0] link_prev;
  input wire [SLOT_W-1:0] link_slot;

  // Line data from the return crossbar
  input wire rob_wr_valid;
  input wire [SLOT_W-1:0] rob_wr_slot;
  input wire [CHN_LINE_W-1:0] rob_wr_data;

  // AXI read data
  output wire [CHN_AXI_ID_W-1:0] r_id;
  output wire [CHN_AXI_DATA_W-1:0] r_data;
  output wire [1:0] r_resp;
  output wire r_last;
  output wire r_valid;
  input wire r_ready;

  output wire busy;
  output reg stat_lat_valid;
  output reg [15:0] stat_lat_value;

  integer i;

  // Slot state
  reg [SLOTS-1:0] elig_q;
  reg [SLOTS-1:0] link_v_q;
  reg [SLOT_W-1:0] link_q[0:SLOTS-1];
  reg [SLOTS-1:0] next_v_q;
  reg [SLOT_W-1:0] next_q[0:SLOTS-1];
  reg [SLOTS-1:0] rel_q;

  // Burst of each line, and lines still missing per burst
  reg [SLOT_W-1:0] owner_q[0:SLOTS-1];
  reg [SLOT_W-1:0] split_h_q;
  reg [LINES_W-1:0] missing_q[0:SLOTS-1];
  reg [SLOTS-1:0] complete_q;

  // Youngest burst per ID
  reg [IDS-1:0] tail_v_q;
  reg [SLOT_W-1:0] tail_q[0:IDS-1];

  // Free list and reservation count
  reg [SLOT_W-1:0] fl_mem[0:SLOTS-1];
  reg [SLOT_W-1:0] fl_head_q;
  reg [SLOT_W-1:0] fl_tail_q;
  reg [AVAIL_W-1:0] avail_q;

  // Pick, next and current burst stages
  reg pick_v_q;
  reg [SLOT_W-1:0] pick_h_q;
  reg [SLOT_W-1:0] rr_q;
  reg next_v_stage_q;
  reg [SLOT_W-1:0] next_h_q;
  reg [INFO_W-1:0] next_info_q;

  reg cur_v_q;
  reg [SLOT_W-1:0] cur_h_q;
  reg [SLOT_W-1:0] cur_slot_q;
  reg [IDX_W-1:0] cur_line0_q;
  reg [PAGE_W-1:0] cur_addr_q;
  reg [2:0] cur_size_q;
  reg [PAGE_W-1:0] cur_mask_q;
  reg [CHN_AXI_LEN_W-1:0] cur_left_q;
  reg [CHN_AXI_ID_W-1:0] cur_id_q;
  reg [1:0] cur_resp_q;
  reg [STAMP_W-1:0] cur_stamp_q;

  // Read pipeline
  reg beat_v_q;
  reg beat_hi_q;
  reg beat_zero_q;
  reg [CHN_AXI_ID_W-1:0] beat_id_q;
  reg [1:0] beat_resp_q;
  reg beat_last_q;
  reg [STAMP_W-1:0] beat_stamp_q;

  wire [INFO_W-1:0] info_rd;
  wire [HALF_W-1:0] lo_rd;
  wire [HALF_W-1:0] hi_rd;
  wire [2:0] out_count;

  // Unpack the next burst
  wire [CHN_AXI_ID_W-1:0] nx_id;
  wire [CHN_AXI_LEN_W-1:0] nx_len;
  wire [2:0] nx_size;
  wire [PAGE_W-1:0] nx_addr;
  wire [PAGE_W-1:0] nx_mask;
  wire [1:0] nx_resp;
  wire [STAMP_W-1:0] nx_stamp;
  assign {nx_id, nx_len, nx_size, nx_addr, nx_mask, nx_resp, nx_stamp} = next_info_q;

  // Walk the beats of the current burst
  wire cur_err = (cur_resp_q != CHN_RESP_OKAY);
  wire cur_last = (cur_left_q == {CHN_AXI_LEN_W{1'b0}});
  wire [PAGE_W-1:0] step = {{(PAGE_W - 1) {1'b0}}, 1'b1} << cur_size_q;
  wire [PAGE_W-1:0] aligned = cur_addr_q & ~(step - 1'b1);
  wire [PAGE_W-1:0] incr = aligned + step;
  wire [PAGE_W-1:0] next_addr = (cur_addr_q & ~cur_mask_q) | (incr & cur_mask_q);
  wire line_end = (next_addr[PAGE_W-1:OFF_W] != cur_addr_q[PAGE_W-1:OFF_W]) & ~cur_err;
  wire credit = ({1'b0, out_count} + {3'd0, beat_v_q}) <= 4'd3;
  wire link_ok = link_v_q[cur_slot_q];
  wire [SLOT_W-1:0] link_next = link_q[cur_slot_q];

  // A wrapping burst that starts mid-line ends in its first line again, which is still held
  wire back_to_first = (next_addr[PAGE_W-1:OFF_W] == cur_line0_q);
  wire [SLOT_W-1:0] slot_next = back_to_first ? cur_h_q : link_next;

  // Every line of a started burst is present, so only the chain link is checked
  wire issue = cur_v_q & credit & (cur_last | ~line_end | back_to_first | link_ok);
  wire done = issue & cur_last;
  wire advance = issue & ~cur_last & line_end;

  // Release slots behind this beat
  wire not_handle = (cur_slot_q != cur_h_q);
  wire free_a_v = (done | advance) & not_handle;
  wire free_b_v = done;
  wire [SLOT_W-1:0] free_a = cur_slot_q;
  wire [SLOT_W-1:0] free_b = cur_h_q;
  wire [1:0] free_count = {1'b0, free_a_v} + {1'b0, free_b_v};

  // Move bursts between stages
  wire cur_load = next_v_stage_q & (~cur_v_q | done);
  wire next_load = pick_v_q & (~next_v_stage_q | cur_load);
  wire pick_free = ~pick_v_q | next_load;

  // Pick round-robin among eligible bursts with every line present
  wire [SLOTS-1:0] cand = elig_q & complete_q;
  reg [SLOTS-1:0] cand_hi;
  reg [SLOT_W-1:0] pick_lo_idx;
  reg [SLOT_W-1:0] pick_hi_idx;
  reg pick_hi_any;

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      cand_hi[i] = cand[i] & (i[SLOT_W:0] >= {1'b0, rr_q});
    end
    pick_lo_idx = {SLOT_W{1'b0}};
    pick_hi_idx = {SLOT_W{1'b0}};
    pick_hi_any = |cand_hi;
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (cand[i]) begin
        pick_lo_idx = i[SLOT_W-1:0];
      end
      if (cand_hi[i]) begin
        pick_hi_idx = i[SLOT_W-1:0];
      end
    end
  end

  wire pick_fire = (|cand) & pick_free;
  wire [SLOT_W-1:0] pick_idx = pick_hi_any ? pick_hi_idx : pick_lo_idx;

  // Per-ID order at burst start. The pick, next and current stages keep their order, so a
  // successor is released once its predecessor moves past the pick stage.
  wire [SLOT_W-1:0] start_pred = tail_q[start_id];
  wire pred_released = rel_q[start_pred] | (next_load & (pick_h_q == start_pred));
  wire start_linked = start_valid & tail_v_q[start_id] & ~pred_released;
  wire release_next = next_load & next_v_q[pick_h_q];
  wire [SLOT_W-1:0] release_slot = next_q[pick_h_q];

  // Build set and clear vectors
  reg [SLOTS-1:0] elig_set;
  reg [SLOTS-1:0] elig_clr;
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      elig_set[i] = (start_valid & ~start_linked & (start_handle == i[SLOT_W-1:0])) |
          (release_next & (release_slot == i[SLOT_W-1:0]));
      elig_clr[i] = pick_fire & (pick_idx == i[SLOT_W-1:0]);
    end
  end

  // Update slot flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elig_q <= {SLOTS{1'b0}};
    end else begin
      elig_q <= (elig_q | elig_set) & ~elig_clr;
    end
  end

  // Count down the missing lines of the burst that owns the arriving line
  wire start_err = (start_resp != CHN_RESP_OKAY);
  wire [SLOT_W-1:0] arrive_h = owner_q[rob_wr_slot];
  wire [LINES_W-1:0] arrive_missing = missing_q[arrive_h];
  wire arrive_last = rob_wr_valid & (arrive_missing == {{(LINES_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_h_q  <= {SLOT_W{1'b0}};
      complete_q <= {SLOTS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        owner_q[i]   <= {SLOT_W{1'b0}};
        missing_q[i] <= {LINES_W{1'b0}};
      end
    end else begin
      if (start_valid) begin
        split_h_q <= start_handle;
        owner_q[start_handle] <= start_handle;
        missing_q[start_handle] <= start_err ? {LINES_W{1'b0}} : start_lines;
        complete_q[start_handle] <= start_err;
      end
      if (link_valid) begin
        owner_q[link_slot] <= split_h_q;
      end
      if (rob_wr_valid) begin
        missing_q[arrive_h] <= arrive_missing - 1'b1;
      end
      if (arrive_last) begin
        complete_q[arrive_h] <= 1'b1;
      end
    end
  end

  // Chain lines and link successors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_v_q <= {SLOTS{1'b0}};
      next_v_q <= {SLOTS{1'b0}};
      rel_q <= {SLOTS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        link_q[i] <= {SLOT_W{1'b0}};
        next_q[i] <= {SLOT_W{1'b0}};
      end
    end else begin
      if (free_pop) begin
        link_v_q[free_slot] <= 1'b0;
      end
      if (link_valid) begin
        link_v_q[link_prev] <= 1'b1;
        link_q[link_prev]   <= link_slot;
      end
      if (next_load) begin
        rel_q[pick_h_q] <= 1'b1;
      end
      if (start_valid) begin
        next_v_q[start_handle] <= 1'b0;
        rel_q[start_handle] <= 1'b0;
      end
      if (start_linked) begin
        next_v_q[start_pred] <= 1'b1;
        next_q[start_pred]   <= start_handle;
      end
    end
  end

  // Track the youngest burst per ID
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_v_q <= {IDS{1'b0}};
      for (i = 0; i < IDS; i = i + 1) begin
        tail_q[i] <= {SLOT_W{1'b0}};
      end
    end else begin
      if (done && tail_v_q[cur_id_q] && (tail_q[cur_id_q] == cur_h_q)) begin
        tail_v_q[cur_id_q] <= 1'b0;
      end
      if (start_valid) begin
        tail_v_q[start_id] <= 1'b1;
        tail_q[start_id]   <= start_handle;
      end
    end
  end

  // Recycle slots, two releases per cycle
  assign free_slot = fl_mem[fl_head_q];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_head_q <= {SLOT_W{1'b0}};
      fl_tail_q <= {SLOT_W{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        fl_mem[i] <= i[SLOT_W-1:0];
      end
    end else begin
      if (free_pop) begin
        fl_head_q <= fl_head_q + 1'b1;
      end
      if (free_a_v) begin
        fl_mem[fl_tail_q] <= free_a;
      end
      if (free_b_v) begin
        fl_mem[free_a_v?fl_tail_q+1'b1 : fl_tail_q] <= free_b;
      end
      fl_tail_q <= fl_tail_q + {{(SLOT_W - 2) {1'b0}}, free_count};
    end
  end

  // Count unreserved lines
  assign rsv_avail = avail_q;
  assign rsv_freed = free_count;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q <= SLOTS[AVAIL_W-1:0];
    end else begin
      avail_q <= avail_q - (rsv_valid ? {1'b0, rsv_lines} : {AVAIL_W{1'b0}}) +
          {{(AVAIL_W - 2) {1'b0}}, free_count};
    end
  end

  // Hold burst information
  chn_ram_1r1w #(
      .WIDTH(INFO_W),
      .DEPTH(SLOTS)
  ) u_info (
      .clk(clk),
      .wr_en(start_valid),
      .wr_addr(start_handle),
      .wr_data({
        start_id, start_len, start_size, start_addr, start_beat_mask, start_resp, start_stamp
      }),
      .rd_en(pick_fire),
      .rd_addr(pick_idx),
      .rd_data(info_rd)
  );

  // Advance the pick and next stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_v_q <= 1'b0;
      pick_h_q <= {SLOT_W{1'b0}};
      rr_q <= {SLOT_W{1'b0}};
      next_v_stage_q <= 1'b0;
      next_h_q <= {SLOT_W{1'b0}};
      next_info_q <= {INFO_W{1'b0}};
    end else begin
      if (pick_fire) begin
        pick_v_q <= 1'b1;
        pick_h_q <= pick_idx;
        rr_q <= pick_idx + 1'b1;
      end else if (next_load) begin
        pick_v_q <= 1'b0;
      end
      if (next_load) begin
        next_v_stage_q <= 1'b1;
        next_h_q <= pick_h_q;
        next_info_q <= info_rd;
      end else if (cur_load) begin
        next_v_stage_q <= 1'b0;
      end
    end
  end

  // Stream the current burst
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_v_q <= 1'b0;
      cur_h_q <= {SLOT_W{1'b0}};
      cur_slot_q <= {SLOT_W{1'b0}};
      cur_line0_q <= {IDX_W{1'b0}};
      cur_addr_q <= {PAGE_W{1'b0}};
      cur_size_q <= 3'd0;
      cur_mask_q <= {PAGE_W{1'b0}};
      cur_left_q <= {CHN_AXI_LEN_W{1'b0}};
      cur_id_q <= {CHN_AXI_ID_W{1'b0}};
      cur_resp_q <= CHN_RESP_OKAY;
      cur_stamp_q <= {STAMP_W{1'b0}};
    end else if (cur_load) begin
      cur_v_q <= 1'b1;
      cur_h_q <= next_h_q;
      cur_slot_q <= next_h_q;
      cur_line0_q <= nx_addr[PAGE_W-1:OFF_W];
      cur_addr_q <= nx_addr;
      cur_size_q <= nx_size;
      cur_mask_q <= nx_mask;
      cur_left_q <= nx_len;
      cur_id_q <= nx_id;
      cur_resp_q <= nx_resp;
      cur_stamp_q <= nx_stamp;
    end else if (done) begin
      cur_v_q <= 1'b0;
    end else if (issue) begin
      cur_addr_q <= next_addr;
      cur_left_q <= cur_left_q - 1'b1;
      if (advance) begin
        cur_slot_q <= slot_next;
      end
    end
  end

  // Store line halves, written together
  chn_ram_1r1w #(
      .WIDTH(HALF_W),
      .DEPTH(SLOTS)
  ) u_data_lo (
      .clk(clk),
      .wr_en(rob_wr_valid),
      .wr_addr(rob_wr_slot),
      .wr_data(rob_wr_data[HALF_W-1:0]),
      .rd_en(issue & ~cur_err & ~cur_addr_q[HALF_BIT]),
      .rd_addr(cur_slot_q),
      .rd_data(lo_rd)
  );

  chn_ram_1r1w #(
      .WIDTH(HALF_W),
      .DEPTH(SLOTS)
  ) u_data_hi (
      .clk(clk),
      .wr_en(rob_wr_valid),
      .wr_addr(rob_wr_slot),
      .wr_data(rob_wr_data[CHN_LINE_W-1:HALF_W]),
      .rd_en(issue & ~cur_err & cur_addr_q[HALF_BIT]),
      .rd_addr(cur_slot_q),
      .rd_data(hi_rd)
  );

  // Carry the beat through the RAM read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_v_q <= 1'b0;
      beat_hi_q <= 1'b0;
      beat_zero_q <= 1'b0;
      beat_id_q <= {CHN_AXI_ID_W{1'b0}};
      beat_resp_q <= CHN_RESP_OKAY;
      beat_last_q <= 1'b0;
      beat_stamp_q <= {STAMP_W{1'b0}};
    end else begin
      beat_v_q <= issue;
      if (issue) begin
        beat_hi_q <= cur_addr_q[HALF_BIT];
        beat_zero_q <= cur_err;
        beat_id_q <= cur_id_q;
        beat_resp_q <= cur_resp_q;
        beat_last_q <= cur_last;
        beat_stamp_q <= cur_stamp_q;
      end
    end
  end

  // Queue beats for the R channel
  wire [CHN_AXI_DATA_W-1:0] beat_data = beat_zero_q ? {CHN_AXI_DATA_W{1'b0}} :
      beat_hi_q ? hi_rd : lo_rd;
  wire [OUT_W-1:0] out_head;
  // The issue credit guarantees room, and the bound checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [STAMP_W-1:0] r_stamp;

  chn_port_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH),
      .OUT_REG(1)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_v_q),
      .in_ready(out_in_ready),
      .in_data({beat_data, beat_id_q, beat_resp_q, beat_last_q, beat_stamp_q}),
      .out_valid(r_valid),
      .out_ready(r_ready),
      .out_data(out_head),
      .count(out_count)
  );

  assign {r_data, r_id, r_resp, r_last, r_stamp} = out_head;

  // Report burst latency, saturated
  wire [STAMP_W-1:0] lat_raw = now - r_stamp;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_lat_valid <= 1'b0;
      stat_lat_value <= 16'd0;
    end else begin
      stat_lat_valid <= r_valid & r_ready & r_last;
      if (r_valid && r_ready && r_last) begin
        stat_lat_value <= (|lat_raw[STAMP_W-1:16]) ? 16'hFFFF : lat_raw[15:0];
      end
    end
  end

  assign busy = (avail_q != SLOTS[AVAIL_W-1:0]) | beat_v_q | r_valid;

endmodule
