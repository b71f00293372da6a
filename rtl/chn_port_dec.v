// AXI burst decode stage

module chn_port_dec #(
    parameter integer STAMP_W = 19
) (
    clk,
    rst_n,
    capacity,
    in_valid,
    in_ready,
    in_id,
    in_addr,
    in_len,
    in_size,
    in_burst,
    in_stamp,
    in_lines,
    out_valid,
    out_ready,
    out_id,
    out_len,
    out_size,
    out_addr,
    out_line,
    out_lines,
    out_line_mask,
    out_beat_mask,
    out_lo_first,
    out_hi_last,
    out_wrap_back,
    out_resp,
    out_stamp
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer PAGE_W = 12;
  localparam integer OFF_W = 6;
  localparam integer HALF_BIT = OFF_W - 1;
  localparam integer IDX_W = PAGE_W - OFF_W;
  localparam integer LINES_W = IDX_W + 1;
  localparam integer BYTES_W = PAGE_W + 2;
  localparam [2:0] SIZE_MAX = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire [CHN_CM_CAPACITY_W-1:0] capacity;

  input wire in_valid;
  output wire in_ready;
  input wire [CHN_AXI_ID_W-1:0] in_id;
  input wire [CHN_AXI_ADDR_W-1:0] in_addr;
  input wire [CHN_AXI_LEN_W-1:0] in_len;
  input wire [2:0] in_size;
  input wire [1:0] in_burst;
  input wire [STAMP_W-1:0] in_stamp;
  output wire [LINES_W-1:0] in_lines;

  output wire out_valid;
  input wire out_ready;
  output reg [CHN_AXI_ID_W-1:0] out_id;
  output reg [CHN_AXI_LEN_W-1:0] out_len;
  output reg [2:0] out_size;
  output reg [PAGE_W-1:0] out_addr;
  output reg [CHN_LADDR_W-1:0] out_line;
  output reg [LINES_W-1:0] out_lines;
  output reg [IDX_W-1:0] out_line_mask;
  output reg [PAGE_W-1:0] out_beat_mask;
  output reg out_lo_first;
  output reg out_hi_last;
  output reg out_wrap_back;
  output reg [1:0] out_resp;
  output reg [STAMP_W-1:0] out_stamp;

  reg out_valid_q;

  // Size the beats
  wire size_bad = (in_size > SIZE_MAX);
  wire [2:0] size_eff = size_bad ? SIZE_MAX : in_size;
  wire [PAGE_W-1:0] size_mask = ~({PAGE_W{1'b1}} << size_eff);
  wire [PAGE_W-1:0] addr_aligned = in_addr[PAGE_W-1:0] & ~size_mask;
  wire [BYTES_W-1:0] beats = {{(BYTES_W - CHN_AXI_LEN_W) {1'b0}}, in_len} + 1'b1;

  // Burst size minus one byte, which needs no carry because len << size has zero low bits
  wire [BYTES_W-1:0] span = ({{(BYTES_W - CHN_AXI_LEN_W) {1'b0}}, in_len} << size_eff) |
      {2'b00, size_mask};

  // Bound an incrementing burst, one add deep from the burst fields. Only the bits at and
  // above a line or half line are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BYTES_W-1:0] total_bytes = beats << size_eff;
  wire [BYTES_W-1:0] incr_last_byte = {2'b00, addr_aligned} + span;
  // The line count folds its increment into the same sum
  wire [OFF_W+LINES_W-1:0] incr_span_end = {{LINES_W{1'b0}}, addr_aligned[OFF_W-1:0]} +
      span[OFF_W+LINES_W-1:0] + {{(LINES_W - 1) {1'b0}}, 1'b1, {OFF_W{1'b0}}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire incr_cross = |incr_last_byte[BYTES_W-1:PAGE_W];
  wire [PAGE_W-1:HALF_BIT] incr_last = incr_last_byte[PAGE_W-1:HALF_BIT];
  wire [LINES_W-1:0] incr_lines = incr_span_end[OFF_W+LINES_W-1:OFF_W];

  // Bound a wrapping burst
  wire wrap_len_ok = (in_len == 8'd1) | (in_len == 8'd3) | (in_len == 8'd7) | (in_len == 8'd15);
  wire [PAGE_W-1:0] wrap_mask = span[PAGE_W-1:0];
  wire [PAGE_W-1:HALF_BIT] wrap_base = addr_aligned[PAGE_W-1:HALF_BIT] &
      ~wrap_mask[PAGE_W-1:HALF_BIT];
  wire [PAGE_W-1:HALF_BIT] wrap_top = wrap_base | wrap_mask[PAGE_W-1:HALF_BIT];
  wire wrap_short = (total_bytes[BYTES_W-1:OFF_W] == {(BYTES_W - OFF_W) {1'b0}});
  wire [LINES_W-1:0] wrap_lines = wrap_short ? {{(LINES_W - 1) {1'b0}}, 1'b1} :
      total_bytes[OFF_W+LINES_W-1:OFF_W];

  // Flag a wrap over several lines that starts inside a line, whose beats come back to it
  wire wrap_multi = |total_bytes[BYTES_W-1:OFF_W+1];
  wire wrap_back_c = (in_burst == CHN_BURST_WRAP) & wrap_multi & (|addr_aligned[OFF_W-1:0]);

  // Summarize the burst by type
  reg [LINES_W-1:0] lines_c;
  reg [IDX_W-1:0] line_mask_c;
  reg [PAGE_W-1:0] beat_mask_c;
  reg [IDX_W-1:0] high_off_c;
  reg lo_first_c;
  reg hi_last_c;
  reg slverr_c;

  always @(*) begin
    lines_c = {{(LINES_W - 1) {1'b0}}, 1'b1};
    line_mask_c = {IDX_W{1'b0}};
    beat_mask_c = {PAGE_W{1'b0}};
    high_off_c = in_addr[PAGE_W-1:OFF_W];
    lo_first_c = ~addr_aligned[HALF_BIT];
    hi_last_c = addr_aligned[HALF_BIT];
    slverr_c = size_bad;
    case (in_burst)
      CHN_BURST_INCR: begin
        lines_c = incr_lines;
        line_mask_c = {IDX_W{1'b1}};
        beat_mask_c = {PAGE_W{1'b1}};
        high_off_c = incr_last[PAGE_W-1:OFF_W];
        lo_first_c = ~in_addr[HALF_BIT];
        hi_last_c = incr_last[HALF_BIT];
        slverr_c = size_bad | incr_cross;
      end
      CHN_BURST_WRAP: begin
        lines_c = wrap_lines;
        line_mask_c = wrap_lines[IDX_W-1:0] - 1'b1;
        beat_mask_c = wrap_mask;
        high_off_c = wrap_top[PAGE_W-1:OFF_W];
        lo_first_c = ~wrap_base[HALF_BIT];
        hi_last_c = wrap_top[HALF_BIT];
        slverr_c = size_bad | ~wrap_len_ok;
      end
      CHN_BURST_FIXED: begin
        slverr_c = size_bad;
      end
      default: begin
        slverr_c = 1'b1;
      end
    endcase
  end

  // Check the highest line against capacity. The page compares straight from the address, so
  // that only the line within the page follows the burst sums.
  wire [CHN_CM_CAPACITY_W-IDX_W-1:0] page_w = {1'b0, in_addr[CHN_AXI_ADDR_W-1:PAGE_W]};
  wire [CHN_CM_CAPACITY_W-IDX_W-1:0] cap_page = capacity[CHN_CM_CAPACITY_W-1:IDX_W];
  wire decerr_c = (page_w > cap_page) |
      ((page_w == cap_page) & (high_off_c >= capacity[IDX_W-1:0]));
  wire [1:0] resp_c = slverr_c ? CHN_RESP_SLVERR : decerr_c ? CHN_RESP_DECERR : CHN_RESP_OKAY;

  // Count the lines to reserve, one for an error burst
  assign in_lines  = (slverr_c | decerr_c) ? {{(LINES_W - 1) {1'b0}}, 1'b1} : lines_c;

  assign in_ready  = ~out_valid_q | out_ready;
  assign out_valid = out_valid_q;

  // Advance the stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (in_ready) begin
      out_valid_q <= in_valid;
    end
  end

  // Capture the decoded burst
  always @(posedge clk) begin
    if (in_ready && in_valid) begin
      out_id <= in_id;
      out_len <= in_len;
      out_size <= size_eff;
      out_addr <= in_addr[PAGE_W-1:0];
      out_line <= in_addr[CHN_AXI_ADDR_W-1:OFF_W];
      out_lines <= in_lines;
      out_line_mask <= line_mask_c;
      out_beat_mask <= beat_mask_c;
      out_lo_first <= lo_first_c;
      out_hi_last <= hi_last_c;
      out_wrap_back <= wrap_back_c;
      out_resp <= resp_c;
      out_stamp <= in_stamp;
    end
  end

endmodule
