// PHY interface read path

module chn_phy_rd #(
    parameter integer LINE_W = 5,
    parameter integer POS_W = 8,
    parameter integer FIFO_DEPTH = 64
) (
    clk,
    rst_n,
    pos,
    rate_mask,
    rd_hit,
    mrr_hit,
    rd_bl16,
    rd_half,
    rd_line,
    mrr_tag_in,
    rd_lat,
    dfi_rddata_en,
    dfi_rddata,
    dfi_rddata_valid,
    beat_v,
    beat_line,
    beat_part,
    beat_data,
    mrr_valid,
    mrr_tag,
    mrr_data,
    rd_idle,
    rd_error
);

  `include "chn_defs.vh"

  localparam integer RING = 64;
  localparam integer RING_W = 6;
  localparam integer FA_W = $clog2(FIFO_DEPTH);
  localparam integer ID_W = (LINE_W > CHN_TAG_W) ? LINE_W : CHN_TAG_W;
  // Descriptor: id, part, first, mrr
  localparam integer D_MRR = 0;
  localparam integer D_FIRST = 1;
  localparam integer D_PART = 2;
  localparam integer D_ID = 4;
  localparam integer D_W = D_ID + ID_W;

  input wire clk;
  input wire rst_n;
  // The slot ring uses the low bits of the position
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [POS_W-1:0] pos;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] rate_mask;
  input wire [1:0] rd_hit;
  input wire [1:0] mrr_hit;
  input wire [1:0] rd_bl16;
  input wire [1:0] rd_half;
  input wire [LINE_W-1:0] rd_line;
  input wire [2*CHN_TAG_W-1:0] mrr_tag_in;
  // Latencies past the ring are not supported
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CHN_TP_W-1:0] rd_lat;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [CHN_PHASES-1:0] dfi_rddata_en;
  input wire [CHN_PHASES*CHN_PH_DATA_W-1:0] dfi_rddata;
  input wire [CHN_PHASES-1:0] dfi_rddata_valid;
  output reg [1:0] beat_v;
  output reg [2*LINE_W-1:0] beat_line;
  output reg [3:0] beat_part;
  output reg [2*CHN_PH_DATA_W-1:0] beat_data;
  output reg mrr_valid;
  output reg [CHN_TAG_W-1:0] mrr_tag;
  output reg [CHN_OP_W-1:0] mrr_data;
  output wire rd_idle;
  output reg rd_error;

  // Enabled slots ahead of the position, with their descriptors
  reg [RING-1:0] en_v;
  reg [D_W-1:0] en_desc[0:RING-1];
  reg [RING-1:0] set_v;
  reg [D_W-1:0] set_desc[0:RING-1];
  reg [RING_W-1:0] set_index;
  reg [ID_W-1:0] id;
  reg [1:0] part;
  reg [RING_W-1:0] out_index[0:1];
  reg [RING-1:0] take;
  wire [RING_W-1:0] slot_base = pos[RING_W-1:0] + rd_lat[RING_W-1:0];
  integer i;
  integer k;
  integer q;

  // Mark the slots of each read or MRR burst
  always @(*) begin
    set_v = {RING{1'b0}};
    for (i = 0; i < RING; i = i + 1) begin
      set_desc[i] = {D_W{1'b0}};
    end
    for (q = 0; q < 2; q = q + 1) begin
      id = mrr_hit[q] ? mrr_tag_in[q*CHN_TAG_W+:CHN_TAG_W] : {{(ID_W - LINE_W) {1'b0}}, rd_line};
      for (k = 0; k < 4; k = k + 1) begin
        part = k[1:0];
        if (rd_bl16[q] || mrr_hit[q]) begin
          part = {rd_half[q] & ~mrr_hit[q], k[0]};
        end
        set_index = slot_base + q[RING_W-1:0] + ((k >= 2) ? 6'd4 : 6'd0) + {5'd0, k[0]};
        if ((rd_hit[q] && (!rd_bl16[q] || k < 2)) || (mrr_hit[q] && k < 2)) begin
          set_v[set_index] = 1'b1;
          set_desc[set_index] = {id, part, (k == 0), mrr_hit[q]};
        end
      end
    end
    take = {RING{1'b0}};
    for (k = 0; k < 2; k = k + 1) begin
      out_index[k] = pos[RING_W-1:0] + k[RING_W-1:0];
      if (rate_mask[k]) begin
        take[out_index[k]] = 1'b1;
      end
    end
  end

  // Slot-order queue of enabled beats awaiting data
  reg [D_W-1:0] fifo[0:FIFO_DEPTH-1];
  reg [FA_W:0] fifo_wr;
  reg [FA_W:0] fifo_rd;
  wire [1:0] push = take[out_index[1]] & en_v[out_index[1]] ?
      {1'b1, take[out_index[0]] & en_v[out_index[0]]} :
      {1'b0, take[out_index[0]] & en_v[out_index[0]]};
  wire [D_W-1:0] push_desc0 = (take[out_index[0]] & en_v[out_index[0]]) ?
      en_desc[out_index[0]] : en_desc[out_index[1]];
  wire [D_W-1:0] push_desc1 = en_desc[out_index[1]];
  wire push_two = push[1] & (take[out_index[0]] & en_v[out_index[0]]);
  wire [FA_W:0] fifo_count = fifo_wr - fifo_rd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_v <= {RING{1'b0}};
      dfi_rddata_en <= {CHN_PHASES{1'b0}};
      for (i = 0; i < RING; i = i + 1) begin
        en_desc[i] <= {D_W{1'b0}};
      end
    end else begin
      en_v <= (en_v & ~take) | set_v;
      for (i = 0; i < RING; i = i + 1) begin
        if (set_v[i]) begin
          en_desc[i] <= set_desc[i];
        end
      end
      for (k = 0; k < 2; k = k + 1) begin
        dfi_rddata_en[k] <= take[out_index[k]] & en_v[out_index[k]];
      end
    end
  end

  // Register the returned beats before matching them
  reg [1:0] rv_q;
  reg [2*CHN_PH_DATA_W-1:0] rd_q;
  wire [FA_W-1:0] head0 = fifo_rd[FA_W-1:0];
  wire [FA_W-1:0] head1 = fifo_rd[FA_W-1:0] + 1'b1;
  wire [D_W-1:0] desc_a = fifo[head0];
  wire [D_W-1:0] desc_b = fifo[head1];
  wire [1:0] pops = {1'b0, rv_q[0]} + {1'b0, rv_q[1]};
  wire [D_W-1:0] desc0 = desc_a;
  wire [D_W-1:0] desc1 = rv_q[0] ? desc_b : desc_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rv_q <= 2'b00;
      rd_q <= {2 * CHN_PH_DATA_W{1'b0}};
      fifo_wr <= {(FA_W + 1) {1'b0}};
      fifo_rd <= {(FA_W + 1) {1'b0}};
      for (i = 0; i < FIFO_DEPTH; i = i + 1) begin
        fifo[i] <= {D_W{1'b0}};
      end
      beat_v <= 2'b00;
      beat_line <= {2 * LINE_W{1'b0}};
      beat_part <= 4'd0;
      beat_data <= {2 * CHN_PH_DATA_W{1'b0}};
      mrr_valid <= 1'b0;
      mrr_tag <= {CHN_TAG_W{1'b0}};
      mrr_data <= {CHN_OP_W{1'b0}};
      rd_error <= 1'b0;
    end else begin
      rv_q <= dfi_rddata_valid;
      rd_q <= dfi_rddata;
      if (|push) begin
        fifo[fifo_wr[FA_W-1:0]] <= push_desc0;
      end
      if (push_two) begin
        fifo[fifo_wr[FA_W-1:0]+1'b1] <= push_desc1;
      end
      fifo_wr <= fifo_wr + {{FA_W{1'b0}}, |push} + {{FA_W{1'b0}}, push_two};
      fifo_rd <= fifo_rd + {{(FA_W - 1) {1'b0}}, pops};
      rd_error <= rd_error | ({{(FA_W - 1) {1'b0}}, pops} > fifo_count);

      // Data beats go to the return buffer, MRR bytes out on their own
      beat_v[0] <= rv_q[0] & ~desc0[D_MRR];
      beat_v[1] <= rv_q[1] & ~desc1[D_MRR];
      beat_line <= {desc1[D_ID+:LINE_W], desc0[D_ID+:LINE_W]};
      beat_part <= {desc1[D_PART+:2], desc0[D_PART+:2]};
      beat_data <= rd_q;
      mrr_valid <= (rv_q[0] & desc0[D_MRR] & desc0[D_FIRST]) |
          (rv_q[1] & desc1[D_MRR] & desc1[D_FIRST]);
      if (rv_q[0] & desc0[D_MRR] & desc0[D_FIRST]) begin
        mrr_tag  <= desc0[D_ID+:CHN_TAG_W];
        mrr_data <= rd_q[0+:CHN_OP_W];
      end else begin
        mrr_tag  <= desc1[D_ID+:CHN_TAG_W];
        mrr_data <= rd_q[CHN_PH_DATA_W+:CHN_OP_W];
      end
    end
  end

  assign rd_idle = ~|en_v & (fifo_count == {(FA_W + 1) {1'b0}}) & ~|rv_q & ~|dfi_rddata_en;

endmodule
