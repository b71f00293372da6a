// Port read address path and splitter

module chn_port_rd #(
    parameter integer NUM_CH  = 2,
    parameter integer STAMP_W = 19
) (
    clk,
    rst_n,
    cfg_map,
    accept_en,
    now,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arvalid,
    s_axi_arready,
    rd_req_valid,
    rd_req_ready,
    rd_req_ch,
    rd_req_lr,
    rd_req_slot,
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
    busy
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer SLOT_W = CHN_ROB_SLOT_W;
  localparam integer PAGE_W = 12;
  localparam integer OFF_W = 6;
  localparam integer IDX_W = PAGE_W - OFF_W;
  localparam integer LINES_W = IDX_W + 1;
  localparam integer MAX_BURST_LINES = 1 << IDX_W;
  localparam integer BURST_W = CHN_AXI_ID_W + CHN_AXI_LEN_W + 3 + PAGE_W + CHN_LADDR_W + LINES_W + IDX_W +
      PAGE_W + 1 + 1 + 2 + STAMP_W;
  localparam integer REQ_W = 1 + CHN_LR_W + SLOT_W;
  localparam integer AR_W = CHN_AXI_ID_W + CHN_AXI_ADDR_W + CHN_AXI_LEN_W + 3 + 2 + STAMP_W;

  input wire clk;
  input wire rst_n;
  input wire [CHN_CM_W-1:0] cfg_map;
  input wire accept_en;
  input wire [STAMP_W-1:0] now;

  input wire [CHN_AXI_ID_W-1:0] s_axi_arid;
  input wire [CHN_AXI_ADDR_W-1:0] s_axi_araddr;
  input wire [CHN_AXI_LEN_W-1:0] s_axi_arlen;
  input wire [2:0] s_axi_arsize;
  input wire [1:0] s_axi_arburst;
  input wire s_axi_arvalid;
  output wire s_axi_arready;

  output wire rd_req_valid;
  input wire rd_req_ready;
  output wire rd_req_ch;
  output wire [CHN_LR_W-1:0] rd_req_lr;
  output wire [SLOT_W-1:0] rd_req_slot;

  output wire rsv_valid;
  output wire [LINES_W-1:0] rsv_lines;
  input wire [SLOT_W:0] rsv_avail;
  input wire [1:0] rsv_freed;
  input wire [SLOT_W-1:0] free_slot;
  output wire free_pop;

  output wire start_valid;
  output wire [SLOT_W-1:0] start_handle;
  output wire [CHN_AXI_ID_W-1:0] start_id;
  output wire [CHN_AXI_LEN_W-1:0] start_len;
  output wire [2:0] start_size;
  output wire [PAGE_W-1:0] start_addr;
  output wire [PAGE_W-1:0] start_beat_mask;
  output wire [1:0] start_resp;
  output wire [STAMP_W-1:0] start_stamp;
  output wire [LINES_W-1:0] start_lines;

  output wire link_valid;
  output wire [SLOT_W-1:0] link_prev;
  output wire [SLOT_W-1:0] link_slot;

  output wire busy;

  // Take AR into its slice, with the stamp of the handshake for the latency count
  wire ar_valid;
  wire ar_ready;
  wire [CHN_AXI_ID_W-1:0] ar_id;
  wire [CHN_AXI_ADDR_W-1:0] ar_addr;
  wire [CHN_AXI_LEN_W-1:0] ar_len;
  wire [2:0] ar_size;
  wire [1:0] ar_burst;
  wire [STAMP_W-1:0] ar_stamp;

  chn_port_skid #(
      .WIDTH(AR_W)
  ) u_ar (
      .clk(clk),
      .rst_n(rst_n),
      .enable(accept_en),
      .in_valid(s_axi_arvalid),
      .in_ready(s_axi_arready),
      .in_data({s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, now}),
      .out_valid(ar_valid),
      .out_ready(ar_ready),
      .out_data({ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_stamp}),
      // Leave the handshake pulse open, which only the W slice's beat count takes
      /* verilator lint_off PINCONNECTEMPTY */
      .accepted()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Decode as the burst leaves the slice
  wire dec_in_ready;
  wire dec_valid;
  wire dec_ready;
  wire [CHN_AXI_ID_W-1:0] dec_id;
  wire [CHN_AXI_LEN_W-1:0] dec_len;
  wire [2:0] dec_size;
  wire [PAGE_W-1:0] dec_addr;
  wire [CHN_LADDR_W-1:0] dec_line;
  wire [LINES_W-1:0] dec_lines;
  wire [IDX_W-1:0] dec_line_mask;
  wire [PAGE_W-1:0] dec_beat_mask;
  wire dec_lo_first;
  wire dec_hi_last;
  wire [1:0] dec_resp;
  wire [STAMP_W-1:0] dec_stamp;
  wire [LINES_W-1:0] ar_lines;
  wire ar_fits;
  wire dec_in_valid;

  chn_port_dec #(
      .STAMP_W(STAMP_W)
  ) u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .capacity(cfg_map[CHN_CM_CAPACITY+:CHN_CM_CAPACITY_W]),
      .in_valid(dec_in_valid),
      .in_ready(dec_in_ready),
      .in_id(ar_id),
      .in_addr(ar_addr),
      .in_len(ar_len),
      .in_size(ar_size),
      .in_burst(ar_burst),
      .in_stamp(ar_stamp),
      .in_lines(ar_lines),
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
      // Reads request every line once in burst order, so the wrap-back flag is left open
      /* verilator lint_off PINCONNECTEMPTY */
      .out_wrap_back(),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_resp(dec_resp),
      .out_stamp(dec_stamp)
  );

  // Keep the line count of an AR that waits at the head of the slice
  reg peek_valid_q;
  reg [LINES_W-1:0] peek_lines_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peek_valid_q <= 1'b0;
      peek_lines_q <= {LINES_W{1'b0}};
    end else begin
      peek_valid_q <= ar_valid & ~ar_ready;
      peek_lines_q <= ar_lines;
    end
  end

  // Register the room left after the decoded burst, which reserves its lines as it leaves the
  // decode stage. A burst taken into the decode stage in this cycle is left out of the room and
  // counted in the next cycle from its registered line count, so that no sum follows the decode
  // of the AR fields.
  assign dec_in_valid = ar_valid & ar_fits;
  wire dec_take = dec_in_ready & dec_in_valid;
  wire [SLOT_W:0] dec_lines_w = {{(SLOT_W + 1 - LINES_W) {1'b0}}, dec_lines};
  wire [SLOT_W:0] rsv_sub = (dec_valid & dec_ready) ? dec_lines_w : {(SLOT_W + 1) {1'b0}};
  wire [SLOT_W:0] hold_sub = (dec_valid & ~dec_in_ready) ? dec_lines_w : {(SLOT_W + 1) {1'b0}};
  wire [SLOT_W:0] room_next = rsv_avail - rsv_sub - hold_sub + {{(SLOT_W - 1) {1'b0}}, rsv_freed};
  reg [SLOT_W:0] room_q;
  reg taken_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q  <= CHN_ROB_LINES[SLOT_W:0];
      taken_q <= 1'b0;
    end else begin
      room_q  <= room_next;
      taken_q <= dec_take;
    end
  end

  // Take a burst only with room for all its lines. The decision comes from registers alone, so
  // a burst in its first cycle at the head of the slice needs room for the largest burst. A
  // burst taken in the last cycle needs its lines and the largest burst's, a sum that a line
  // count of at most MAX_BURST_LINES forms without a carry.
  wire [SLOT_W:0] taken_need = {
    dec_lines[LINES_W-1], ~dec_lines[LINES_W-1], dec_lines[LINES_W-2:0]
  };
  wire [LINES_W-1:0] ar_need = peek_valid_q ? peek_lines_q : MAX_BURST_LINES[LINES_W-1:0];
  assign ar_fits  = (room_q >= (taken_q ? taken_need : {{(SLOT_W + 1 - LINES_W) {1'b0}}, ar_need}));
  assign ar_ready = dec_in_ready & ar_fits;

  // Reserve reorder lines for the whole burst
  wire bq_in_ready;
  assign dec_ready = bq_in_ready;
  assign rsv_valid = dec_valid & dec_ready;
  assign rsv_lines = dec_lines;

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
      .in_valid(rsv_valid),
      .in_ready(bq_in_ready),
      .in_data({
        dec_id,
        dec_len,
        dec_size,
        dec_addr,
        dec_line,
        dec_lines,
        dec_line_mask,
        dec_beat_mask,
        dec_lo_first,
        dec_hi_last,
        dec_resp,
        dec_stamp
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
  wire [CHN_LADDR_W-1:0] hd_line;
  wire [LINES_W-1:0] hd_lines;
  wire [IDX_W-1:0] hd_line_mask;
  wire [PAGE_W-1:0] hd_beat_mask;
  wire hd_lo_first;
  wire hd_hi_last;
  wire [1:0] hd_resp;
  wire [STAMP_W-1:0] hd_stamp;
  assign {hd_id, hd_len, hd_size, hd_addr, hd_line, hd_lines, hd_line_mask, hd_beat_mask,
          hd_lo_first, hd_hi_last, hd_resp, hd_stamp} = bq_data;

  // Split one line per cycle
  reg [IDX_W-1:0] sp_index_q;
  reg [CHN_LADDR_W-1:0] sp_line_q;
  reg [SLOT_W-1:0] sp_prev_q;

  reg s1_valid_q;
  reg [CHN_LADDR_W-1:0] s1_line_q;
  reg s1_lo_q;
  reg s1_hi_q;
  reg [SLOT_W-1:0] s1_slot_q;
  wire req_in_ready;
  wire s1_ready = ~s1_valid_q | req_in_ready;

  wire sp_first = (sp_index_q == {IDX_W{1'b0}});
  wire sp_err = (hd_resp != CHN_RESP_OKAY);
  wire sp_last = ({1'b0, sp_index_q} == hd_lines - 1'b1) | sp_err;
  wire [CHN_LADDR_W-1:0] sp_line = sp_first ? hd_line : sp_line_q;
  wire [IDX_W-1:0] sp_line_inc = sp_line[IDX_W-1:0] + 1'b1;
  wire [CHN_LADDR_W-1:0] sp_line_next = {
    sp_line[CHN_LADDR_W-1:IDX_W],
    (sp_line[IDX_W-1:0] & ~hd_line_mask) | (sp_line_inc & hd_line_mask)
  };
  wire sp_go = bq_valid & s1_ready;

  assign free_pop = sp_go;
  assign bq_pop = sp_go & sp_last;

  assign start_valid = sp_go & sp_first;
  assign start_handle = free_slot;
  assign start_id = hd_id;
  assign start_len = hd_len;
  assign start_size = hd_size;
  assign start_addr = hd_addr;
  assign start_beat_mask = hd_beat_mask;
  assign start_resp = hd_resp;
  assign start_stamp = hd_stamp;
  assign start_lines = hd_lines;

  assign link_valid = sp_go & ~sp_first;
  assign link_prev = sp_prev_q;
  assign link_slot = free_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_index_q <= {IDX_W{1'b0}};
      sp_line_q  <= {CHN_LADDR_W{1'b0}};
      sp_prev_q  <= {SLOT_W{1'b0}};
    end else if (sp_go) begin
      sp_index_q <= sp_last ? {IDX_W{1'b0}} : sp_index_q + 1'b1;
      sp_line_q  <= sp_line_next;
      sp_prev_q  <= free_slot;
    end
  end

  // Register the line ahead of the map
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_line_q <= {CHN_LADDR_W{1'b0}};
      s1_lo_q <= 1'b0;
      s1_hi_q <= 1'b0;
      s1_slot_q <= {SLOT_W{1'b0}};
    end else if (s1_ready) begin
      s1_valid_q <= sp_go & ~sp_err;
      if (sp_go) begin
        s1_line_q <= sp_line;
        s1_lo_q   <= sp_first ? hd_lo_first : 1'b1;
        s1_hi_q   <= sp_last ? hd_hi_last : 1'b1;
        s1_slot_q <= free_slot;
      end
    end
  end

  // Map the line
  wire map_ch;
  wire [CHN_BANK_W-1:0] map_bank;
  wire [CHN_ROW_W-1:0] map_row;
  wire [CHN_COL_W-1:0] map_col;

  chn_addr_map #(
      .NUM_CH(NUM_CH)
  ) u_map (
      .cfg_map(cfg_map[CHN_CM_CAPACITY-1:0]),
      .line_addr(s1_line_q),
      .ch(map_ch),
      .bank(map_bank),
      .row(map_row),
      .col(map_col)
  );

  // Use BL16 when one half of the line is needed
  wire s1_bl16 = ~(s1_lo_q & s1_hi_q);
  wire s1_half = s1_hi_q & ~s1_lo_q;
  wire [CHN_LR_W-1:0] s1_lr = {map_bank, map_row, map_col, s1_bl16, s1_half};

  // Register the request towards the channels
  wire [REQ_W-1:0] req_data;

  chn_port_skid #(
      .WIDTH(REQ_W)
  ) u_req (
      .clk(clk),
      .rst_n(rst_n),
      .enable(1'b1),
      .in_valid(s1_valid_q),
      .in_ready(req_in_ready),
      .in_data({map_ch, s1_lr, s1_slot_q}),
      .out_valid(rd_req_valid),
      .out_ready(rd_req_ready),
      .out_data(req_data),
      // Leave the handshake pulse open, which only the W slice's beat count takes
      /* verilator lint_off PINCONNECTEMPTY */
      .accepted()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign {rd_req_ch, rd_req_lr, rd_req_slot} = req_data;

  assign busy = ar_valid | dec_valid | (bq_count != 2'd0) | s1_valid_q | rd_req_valid;

endmodule
