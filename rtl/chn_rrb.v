// Read return buffer

module chn_rrb #(
    parameter integer LINES = 32
) (
    clk,
    rst_n,
    alloc_en,
    alloc_port,
    alloc_slot,
    alloc_mask,
    alloc_line,
    avail,
    avail2,
    beat_v,
    beat_line,
    beat_part,
    beat_data,
    ret_valid,
    ret_ready,
    ret_port,
    ret_slot,
    ret_data,
    empty,
    overflow
);

  `include "chn_defs.vh"

  localparam integer LINE_W = (LINES > 1) ? $clog2(LINES) : 1;
  localparam integer PARTS = 4;

  input wire clk;
  input wire rst_n;
  input wire alloc_en;
  input wire [CHN_PORT_W-1:0] alloc_port;
  input wire [CHN_ROB_SLOT_W-1:0] alloc_slot;
  input wire [PARTS-1:0] alloc_mask;
  output wire [LINE_W-1:0] alloc_line;
  output reg avail;
  output reg avail2;
  input wire [1:0] beat_v;
  input wire [2*LINE_W-1:0] beat_line;
  input wire [3:0] beat_part;
  input wire [2*CHN_PH_DATA_W-1:0] beat_data;
  output reg ret_valid;
  input wire ret_ready;
  output reg [CHN_PORT_W-1:0] ret_port;
  output reg [CHN_ROB_SLOT_W-1:0] ret_slot;
  output wire [CHN_LINE_W-1:0] ret_data;
  output wire empty;
  output reg overflow;

  // Line state
  reg [CHN_PORT_W-1:0] line_port[0:LINES-1];
  reg [CHN_ROB_SLOT_W-1:0] line_slot[0:LINES-1];
  reg [PARTS-1:0] line_need[0:LINES-1];
  reg [PARTS-1:0] line_got[0:LINES-1];
  reg [LINE_W-1:0] head;
  reg [LINE_W-1:0] tail;
  reg [LINE_W:0] count;
  reg second;
  reg [2*CHN_PH_DATA_W-1:0] low_half;
  wire head_done;
  wire start;
  wire pop;
  wire [LINE_W:0] count_after_pop;
  wire [CHN_PH_DATA_W-1:0] even_out;
  wire [CHN_PH_DATA_W-1:0] odd_out;
  wire [2*CHN_PH_DATA_W-1:0] parity_out;
  integer i;
  genvar p;

  assign alloc_line = tail;
  assign empty = (count == {(LINE_W + 1) {1'b0}});

  // Read a finished head line in two steps, low half then high half
  assign head_done = ~empty & (line_got[head] == line_need[head]);
  assign start = ~second & head_done & (~ret_valid | ret_ready);
  assign pop = second;
  assign count_after_pop = count - {{LINE_W{1'b0}}, pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= {LINE_W{1'b0}};
      tail <= {LINE_W{1'b0}};
      count <= {(LINE_W + 1) {1'b0}};
      second <= 1'b0;
      avail <= 1'b0;
      avail2 <= 1'b0;
      overflow <= 1'b0;
      ret_valid <= 1'b0;
      ret_port <= {CHN_PORT_W{1'b0}};
      ret_slot <= {CHN_ROB_SLOT_W{1'b0}};
      low_half <= {2 * CHN_PH_DATA_W{1'b0}};
    end else begin
      second <= start;
      if (alloc_en) begin
        tail <= (tail == LINES[LINE_W-1:0] - 1'b1) ? {LINE_W{1'b0}} : tail + 1'b1;
      end
      if (pop) begin
        head <= (head == LINES[LINE_W-1:0] - 1'b1) ? {LINE_W{1'b0}} : head + 1'b1;
        ret_port <= line_port[head];
        ret_slot <= line_slot[head];
        low_half <= {odd_out, even_out};
      end
      count <= count_after_pop + {{LINE_W{1'b0}}, alloc_en};
      overflow <= overflow | (alloc_en & (count_after_pop == LINES[LINE_W:0]));
      avail <= alloc_en ? (count_after_pop < LINES[LINE_W:0] - 1'b1) :
          (count_after_pop < LINES[LINE_W:0]);
      avail2 <= alloc_en ? (count_after_pop < LINES[LINE_W:0] - {{(LINE_W - 1) {1'b0}}, 2'd2}) :
          (count_after_pop < LINES[LINE_W:0] - 1'b1);
      ret_valid <= pop | (ret_valid & ~ret_ready);
    end
  end

  assign even_out = parity_out[0+:CHN_PH_DATA_W];
  assign odd_out  = parity_out[CHN_PH_DATA_W+:CHN_PH_DATA_W];
  assign ret_data = {odd_out, even_out, low_half};

  // Track each line's owner and arrived parts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < LINES; i = i + 1) begin
        line_port[i] <= {CHN_PORT_W{1'b0}};
        line_slot[i] <= {CHN_ROB_SLOT_W{1'b0}};
        line_need[i] <= {PARTS{1'b0}};
        line_got[i]  <= {PARTS{1'b0}};
      end
    end else begin
      for (i = 0; i < LINES; i = i + 1) begin
        if (alloc_en && (tail == i[LINE_W-1:0])) begin
          line_port[i] <= alloc_port;
          line_slot[i] <= alloc_slot;
          line_need[i] <= alloc_mask;
          line_got[i]  <= {PARTS{1'b0}};
        end else begin
          if (beat_v[0] && (beat_line[0+:LINE_W] == i[LINE_W-1:0])) begin
            line_got[i][beat_part[1:0]] <= 1'b1;
          end
          if (beat_v[1] && (beat_line[LINE_W+:LINE_W] == i[LINE_W-1:0])) begin
            line_got[i][beat_part[3:2]] <= 1'b1;
          end
        end
      end
    end
  end

  // Even parts in one RAM and odd parts in the other, row {line, part bit 1}.
  // Consecutive beats alternate in part parity, so each RAM takes one write a cycle.
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_parity
      wire take0 = beat_v[0] & (beat_part[0] == p[0]);
      wire take1 = beat_v[1] & (beat_part[2] == p[0]);
      wire [LINE_W:0] wr_row = take1 ? {beat_line[LINE_W+:LINE_W], beat_part[3]} :
          {beat_line[0+:LINE_W], beat_part[1]};

      chn_ram_1r1w #(
          .WIDTH(CHN_PH_DATA_W),
          .DEPTH(2 * LINES)
      ) u_ram (
          .clk(clk),
          .wr_en(take0 | take1),
          .wr_addr(wr_row),
          .wr_data(take1 ? beat_data[CHN_PH_DATA_W+:CHN_PH_DATA_W] : beat_data[0+:CHN_PH_DATA_W]),
          .rd_en(start | second),
          .rd_addr({head, second}),
          .rd_data(parity_out[p*CHN_PH_DATA_W+:CHN_PH_DATA_W])
      );
    end
  endgenerate

endmodule
