// Port write path and write data buffer

module chn_port_wr #(
    parameter integer NUM_CH   = 2,
    parameter integer WB_LINES = 4
) (
    clk,
    rst_n,
    cfg_map,
    accept_en,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    wr_req_valid,
    wr_req_ready,
    wr_req_ch,
    wr_req_lr,
    wr_req_data,
    wr_req_be,
    w_beat,
    busy
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer PAGE_W = 12;
  localparam integer OFF_W = 6;
  localparam integer HALF_BIT = OFF_W - 1;
  localparam integer IDX_W = PAGE_W - OFF_W;
  localparam integer LINES_W = IDX_W + 1;
  localparam integer BURST_W = CHN_AXI_ID_W + CHN_AXI_LEN_W + 3 + PAGE_W + (CHN_LADDR_W - IDX_W) + PAGE_W + 1 +
      2;
  localparam integer PTR_W = (WB_LINES > 1) ? $clog2(WB_LINES) : 1;
  localparam integer CNT_W = $clog2(WB_LINES + 1);
  localparam integer TOP_W = CHN_LADDR_W - IDX_W;
  localparam integer B_W = CHN_AXI_ID_W + 2;
  localparam integer STAMP_W = 1;
  localparam integer AW_W = CHN_AXI_ID_W + CHN_AXI_ADDR_W + CHN_AXI_LEN_W + 3 + 2;
  localparam integer W_W = CHN_AXI_DATA_W + CHN_AXI_STRB_W;

  input wire clk;
  input wire rst_n;
  input wire [CHN_CM_W-1:0] cfg_map;
  input wire accept_en;

  input wire [CHN_AXI_ID_W-1:0] s_axi_awid;
  input wire [CHN_AXI_ADDR_W-1:0] s_axi_awaddr;
  input wire [CHN_AXI_LEN_W-1:0] s_axi_awlen;
  input wire [2:0] s_axi_awsize;
  input wire [1:0] s_axi_awburst;
  input wire s_axi_awvalid;
  output wire s_axi_awready;

  input wire [CHN_AXI_DATA_W-1:0] s_axi_wdata;
  input wire [CHN_AXI_STRB_W-1:0] s_axi_wstrb;
  input wire s_axi_wvalid;
  output wire s_axi_wready;

  output wire [CHN_AXI_ID_W-1:0] s_axi_bid;
  output wire [1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  input wire s_axi_bready;

  output wire wr_req_valid;
  input wire wr_req_ready;
  output wire wr_req_ch;
  output wire [CHN_LR_W-1:0] wr_req_lr;
  output wire [CHN_LINE_W-1:0] wr_req_data;
  output wire [CHN_LINE_BE_W-1:0] wr_req_be;

  output wire w_beat;
  output wire busy;

  integer i;

  // Take AW and W into their slices
  wire aw_valid;
  wire [CHN_AXI_ID_W-1:0] aw_id;
  wire [CHN_AXI_ADDR_W-1:0] aw_addr;
  wire [CHN_AXI_LEN_W-1:0] aw_len;
  wire [2:0] aw_size;
  wire [1:0] aw_burst;
  wire beat_valid;
  wire beat_ready;
  wire [CHN_AXI_DATA_W-1:0] beat_data;
  wire [CHN_AXI_STRB_W-1:0] beat_strb;
  wire dec_in_ready;

  chn_port_skid #(
      .WIDTH(AW_W)
  ) u_aw (
      .clk(clk),
      .rst_n(rst_n),
      .enable(accept_en),
      .in_valid(s_axi_awvalid),
      .in_ready(s_axi_awready),
      .in_data({s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}),
      .out_valid(aw_valid),
      .out_ready(dec_in_ready),
      .out_data({aw_id, aw_addr, aw_len, aw_size, aw_burst}),
      // Leave the handshake pulse open, which only the W slice's beat count takes
      /* verilator lint_off PINCONNECTEMPTY */
      .accepted()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  chn_port_skid #(
      .WIDTH(W_W)
  ) u_w (
      .clk(clk),
      .rst_n(rst_n),
      .enable(accept_en),
      .in_valid(s_axi_wvalid),
      .in_ready(s_axi_wready),
      .in_data({s_axi_wdata, s_axi_wstrb}),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data({beat_data, beat_strb}),
      .accepted(w_beat)
  );

  // Decode as the burst leaves the slice
  wire dec_valid;
  wire dec_ready;
  wire [CHN_AXI_ID_W-1:0] dec_id;
  wire [CHN_AXI_LEN_W-1:0] dec_len;
  wire [2:0] dec_size;
  wire [PAGE_W-1:0] dec_addr;
  wire [PAGE_W-1:0] dec_beat_mask;
  wire dec_wrap_back;
  wire [1:0] dec_resp;

  // Line count and half flags are rebuilt from the strobes, and the line offset comes from
  // the beat address
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHN_LADDR_W-1:0] dec_line;
  wire [LINES_W-1:0] dec_lines;
  wire [IDX_W-1:0] dec_line_mask;
  wire dec_lo_first;
  wire dec_hi_last;
  wire [STAMP_W-1:0] dec_stamp;
  wire [LINES_W-1:0] aw_lines;
  /* verilator lint_on UNUSEDSIGNAL */

  chn_port_dec #(
      .STAMP_W(STAMP_W)
  ) u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .capacity(cfg_map[CHN_CM_CAPACITY+:CHN_CM_CAPACITY_W]),
      .in_valid(aw_valid),
      .in_ready(dec_in_ready),
      .in_id(aw_id),
      .in_addr(aw_addr),
      .in_len(aw_len),
      .in_size(aw_size),
      .in_burst(aw_burst),
      .in_stamp(1'b0),
      .in_lines(aw_lines),
      .out_valid(dec_valid),
      .out_ready(dec_ready),
      .out_id(dec_id),
      .out_len(dec_len),
      .out_size(dec_size),
      .out_addr(dec_addr),
      .out_line(dec_line),
      .out_lines(dec_lines),
      .out_line_mask(dec_line_mask),
      .out_beat_mask(dec_beat_mask),
      .out_lo_first(dec_lo_first),
      .out_hi_last(dec_hi_last),
      .out_wrap_back(dec_wrap_back),
      .out_resp(dec_resp),
      .out_stamp(dec_stamp)
  );

  // Queue decoded bursts
  wire bq_valid;
  wire bq_pop;
  wire [BURST_W-1:0] bq_data;
  wire [1:0] bq_count;

  chn_port_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(2)
  ) u_bq (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dec_valid),
      .in_ready(dec_ready),
      .in_data({
        dec_id,
        dec_len,
        dec_size,
        dec_addr,
        dec_line[CHN_LADDR_W-1:IDX_W],
        dec_beat_mask,
        dec_wrap_back,
        dec_resp
      }),
      .out_valid(bq_valid),
      .out_ready(bq_pop),
      .out_data(bq_data),
      .count(bq_count)
  );

  wire [CHN_AXI_ID_W-1:0] hd_id;
  wire [CHN_AXI_LEN_W-1:0] hd_len;
  wire [2:0] hd_size;
  wire [PAGE_W-1:0] hd_addr;
  wire [TOP_W-1:0] hd_top;
  wire [PAGE_W-1:0] hd_beat_mask;
  wire hd_wrap_back;
  wire [1:0] hd_resp;
  assign {hd_id, hd_len, hd_size, hd_addr, hd_top, hd_beat_mask, hd_wrap_back, hd_resp} = bq_data;

  // Current burst on the W channel
  reg w_valid_q;
  reg [CHN_AXI_ID_W-1:0] w_id_q;
  reg [CHN_AXI_LEN_W-1:0] w_left_q;
  reg [2:0] w_size_q;
  reg [PAGE_W-1:0] w_addr_q;
  reg [TOP_W-1:0] w_top_q;
  reg [PAGE_W-1:0] w_mask_q;
  reg [1:0] w_resp_q;
  reg w_open_q;
  reg w_last_q;
  reg w_err_q;

  // First line of a wrap that comes back to it, held apart until its last beats arrive
  reg w_back_q;
  reg w_hold_q;
  reg [IDX_W-1:0] w_first_q;
  reg [CHN_LINE_W-1:0] hold_data_q;
  reg [CHN_LINE_BE_W-1:0] hold_be_q;

  // Line buffer
  reg [CHN_LINE_W-1:0] lb_data[0:WB_LINES-1];
  reg [CHN_LINE_BE_W-1:0] lb_be[0:WB_LINES-1];
  reg [WB_LINES-1:0] lb_ch;
  reg [CHN_BANK_W-1:0] lb_bank[0:WB_LINES-1];
  reg [CHN_ROW_W-1:0] lb_row[0:WB_LINES-1];
  reg [CHN_COL_W-1:0] lb_col[0:WB_LINES-1];
  reg [WB_LINES-1:0] lb_lo;
  reg [WB_LINES-1:0] lb_hi;
  reg [WB_LINES-1:0] lb_done;
  reg [WB_LINES-1:0] lb_last;
  reg [WB_LINES-1:0] lb_marker;
  reg [CHN_AXI_ID_W-1:0] lb_id[0:WB_LINES-1];
  reg [1:0] lb_resp[0:WB_LINES-1];
  reg [PTR_W-1:0] lb_head_q;
  reg [PTR_W-1:0] lb_tail_q;
  reg [CNT_W-1:0] lb_count_q;

  wire lb_full = (lb_count_q == WB_LINES[CNT_W-1:0]);

  // Walk the beat addresses. The last-beat and error flags are kept in registers of their own,
  // so that the slice's ready logic sees no beat-address sum.
  wire w_err = w_err_q;
  wire w_last = w_last_q;
  wire [PAGE_W-1:0] step = {{(PAGE_W - 1) {1'b0}}, 1'b1} << w_size_q;
  wire [PAGE_W-1:0] aligned = w_addr_q & ~(step - 1'b1);
  wire [PAGE_W-1:0] incr = aligned + step;
  wire [PAGE_W-1:0] next_addr = (w_addr_q & ~w_mask_q) | (incr & w_mask_q);
  wire line_end = (next_addr[PAGE_W-1:OFF_W] != w_addr_q[PAGE_W-1:OFF_W]);

  assign beat_ready = w_valid_q & (w_err ? (~w_last | ~lb_full) : (w_open_q | ~lb_full));
  wire w_fire = beat_valid & beat_ready;
  wire w_done = w_fire & w_last;
  wire w_load = bq_valid & (~w_valid_q | w_done);
  assign bq_pop = w_load;

  // Good beats fill the tail line, error bursts leave a marker on their last beat. The beats
  // that open a wrap in its first line go to the hold line instead, and the line takes a buffer
  // line only when the wrap comes back to it, so that it makes one request with every enable.
  wire w_good = w_fire & ~w_err;
  wire w_fill = w_good & ~w_hold_q;
  wire w_alloc = (w_fill & ~w_open_q) | (w_done & w_err);
  wire w_close = (w_fill & (w_last | line_end)) | (w_done & w_err);
  wire w_return = w_back_q & ~w_hold_q & (w_addr_q[PAGE_W-1:OFF_W] == w_first_q);

  // Map the line being opened
  wire map_ch;
  wire [CHN_BANK_W-1:0] map_bank;
  wire [CHN_ROW_W-1:0] map_row;
  wire [CHN_COL_W-1:0] map_col;

  chn_addr_map #(
      .NUM_CH(NUM_CH)
  ) u_map (
      .cfg_map(cfg_map[CHN_CM_CAPACITY-1:0]),
      .line_addr({w_top_q, w_addr_q[PAGE_W-1:OFF_W]}),
      .ch(map_ch),
      .bank(map_bank),
      .row(map_row),
      .col(map_col)
  );

  // Merge the beat into its half of the line
  wire [CHN_LINE_BE_W-1:0] beat_be = w_addr_q[HALF_BIT] ? {beat_strb, {CHN_AXI_STRB_W{1'b0}}} :
      {{CHN_AXI_STRB_W{1'b0}}, beat_strb};
  reg [CHN_LINE_W-1:0] beat_mask;
  always @(*) begin
    for (i = 0; i < CHN_LINE_BE_W; i = i + 1) begin
      beat_mask[8*i+:8] = {8{beat_be[i]}};
    end
  end
  wire take_hold = w_open_q ? w_hold_q : w_return;
  wire [CHN_LINE_W-1:0] old_data = take_hold ? hold_data_q :
      w_open_q ? lb_data[lb_tail_q] : {CHN_LINE_W{1'b0}};
  wire [CHN_LINE_BE_W-1:0] old_be = take_hold ? hold_be_q :
      w_open_q ? lb_be[lb_tail_q] : {CHN_LINE_BE_W{1'b0}};
  wire [CHN_LINE_W-1:0] new_data = (old_data & ~beat_mask) | ({beat_data, beat_data} & beat_mask);
  wire [CHN_LINE_BE_W-1:0] new_be = old_be | beat_be;

  // Offer the oldest line
  wire b_in_ready;
  wire hd_done = lb_done[lb_head_q];
  wire hd_marker = lb_marker[lb_head_q];
  wire hd_last = lb_last[lb_head_q];
  assign wr_req_valid = hd_done & ~hd_marker & (~hd_last | b_in_ready);
  wire marker_pop = hd_done & hd_marker & b_in_ready;
  wire lb_pop = (wr_req_valid & wr_req_ready) | marker_pop;
  wire b_push = lb_pop & hd_last;

  assign wr_req_ch = lb_ch[lb_head_q];
  assign wr_req_lr = {
    lb_bank[lb_head_q],
    lb_row[lb_head_q],
    lb_col[lb_head_q],
    ~(lb_lo[lb_head_q] & lb_hi[lb_head_q]),
    lb_hi[lb_head_q] & ~lb_lo[lb_head_q]
  };
  assign wr_req_data = lb_data[lb_head_q];
  assign wr_req_be = lb_be[lb_head_q];

  // Track the current burst
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_id_q <= {CHN_AXI_ID_W{1'b0}};
      w_left_q <= {CHN_AXI_LEN_W{1'b0}};
      w_size_q <= 3'd0;
      w_addr_q <= {PAGE_W{1'b0}};
      w_top_q <= {TOP_W{1'b0}};
      w_mask_q <= {PAGE_W{1'b0}};
      w_resp_q <= CHN_RESP_OKAY;
      w_open_q <= 1'b0;
      w_last_q <= 1'b1;
      w_err_q <= 1'b0;
      w_back_q <= 1'b0;
      w_hold_q <= 1'b0;
      w_first_q <= {IDX_W{1'b0}};
    end else begin
      if (w_load) begin
        w_valid_q <= 1'b1;
        w_id_q <= hd_id;
        w_left_q <= hd_len;
        w_last_q <= (hd_len == {CHN_AXI_LEN_W{1'b0}});
        w_err_q <= (hd_resp != CHN_RESP_OKAY);
        w_size_q <= hd_size;
        w_addr_q <= hd_addr;
        w_top_q <= hd_top;
        w_mask_q <= hd_beat_mask;
        w_resp_q <= hd_resp;
        w_back_q <= hd_wrap_back & (hd_resp == CHN_RESP_OKAY);
        w_hold_q <= hd_wrap_back & (hd_resp == CHN_RESP_OKAY);
        w_first_q <= hd_addr[PAGE_W-1:OFF_W];
      end else if (w_done) begin
        w_valid_q <= 1'b0;
      end else if (w_fire) begin
        w_left_q <= w_left_q - 1'b1;
        w_last_q <= (w_left_q == {{(CHN_AXI_LEN_W - 1) {1'b0}}, 1'b1});
        w_addr_q <= next_addr;
      end
      if (w_good) begin
        w_open_q <= ~(w_last | line_end);
      end
      // Leave the hold line at the first line change
      if (w_good && line_end && !w_load) begin
        w_hold_q <= 1'b0;
      end
    end
  end

  // Allocate, close and free lines
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_head_q <= {PTR_W{1'b0}};
      lb_tail_q <= {PTR_W{1'b0}};
      lb_count_q <= {CNT_W{1'b0}};
      lb_done <= {WB_LINES{1'b0}};
      lb_last <= {WB_LINES{1'b0}};
      lb_marker <= {WB_LINES{1'b0}};
      lb_lo <= {WB_LINES{1'b0}};
      lb_hi <= {WB_LINES{1'b0}};
      lb_ch <= {WB_LINES{1'b0}};
      for (i = 0; i < WB_LINES; i = i + 1) begin
        lb_bank[i] <= {CHN_BANK_W{1'b0}};
        lb_row[i]  <= {CHN_ROW_W{1'b0}};
        lb_col[i]  <= {CHN_COL_W{1'b0}};
        lb_id[i]   <= {CHN_AXI_ID_W{1'b0}};
        lb_resp[i] <= CHN_RESP_OKAY;
      end
    end else begin
      if (lb_pop) begin
        lb_done[lb_head_q] <= 1'b0;
        lb_head_q <= (lb_head_q == WB_LINES[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : lb_head_q + 1'b1;
      end
      if (w_alloc) begin
        lb_marker[lb_tail_q] <= w_err;
        lb_ch[lb_tail_q] <= map_ch;
        lb_bank[lb_tail_q] <= map_bank;
        lb_row[lb_tail_q] <= map_row;
        lb_col[lb_tail_q] <= map_col;
      end
      if (w_fill) begin
        lb_lo[lb_tail_q] <= |new_be[CHN_AXI_STRB_W-1:0];
        lb_hi[lb_tail_q] <= |new_be[CHN_LINE_BE_W-1:CHN_AXI_STRB_W];
      end
      if (w_close) begin
        lb_done[lb_tail_q] <= 1'b1;
        lb_last[lb_tail_q] <= w_last;
        lb_id[lb_tail_q] <= w_id_q;
        lb_resp[lb_tail_q] <= w_resp_q;
        lb_tail_q <= (lb_tail_q == WB_LINES[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : lb_tail_q + 1'b1;
      end
      if (w_alloc && !lb_pop) begin
        lb_count_q <= lb_count_q + 1'b1;
      end else if (lb_pop && !w_alloc) begin
        lb_count_q <= lb_count_q - 1'b1;
      end
    end
  end

  // Write the merged line
  always @(posedge clk) begin
    if (w_fill) begin
      lb_data[lb_tail_q] <= new_data;
      lb_be[lb_tail_q]   <= new_be;
    end
  end

  // Merge the opening beats of a wrap into the hold line
  always @(posedge clk) begin
    if (w_good && w_hold_q) begin
      hold_data_q <= new_data;
      hold_be_q   <= new_be;
    end
  end

  // Return write responses in burst order
  wire [B_W-1:0] b_data;
  wire [2:0] b_count;

  chn_port_fifo #(
      .WIDTH(B_W),
      .DEPTH(4)
  ) u_b (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(b_push),
      .in_ready(b_in_ready),
      .in_data({lb_id[lb_head_q], lb_resp[lb_head_q]}),
      .out_valid(s_axi_bvalid),
      .out_ready(s_axi_bready),
      .out_data(b_data),
      .count(b_count)
  );

  assign {s_axi_bid, s_axi_bresp} = b_data;

  assign busy = aw_valid | beat_valid | dec_valid | (bq_count != 2'd0) | w_valid_q |
      (lb_count_q != {CNT_W{1'b0}}) | (b_count != 3'd0);

endmodule
