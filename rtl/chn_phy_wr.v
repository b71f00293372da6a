// PHY interface write data path

module chn_phy_wr #(
    parameter integer WD_ROWS = 64,
    parameter integer POS_W = 8,
    parameter integer QUEUE_DEPTH = 32
) (
    clk,
    rst_n,
    pos,
    rate_mask,
    wr_hit,
    wr_row,
    wr_bl16,
    wr_half,
    wr_lat,
    wd_rd_en,
    wd_rd_row,
    wd_rd_data,
    wd_rd_be,
    wd_release,
    wd_release_row,
    dfi_wrdata,
    dfi_wrdata_be,
    dfi_wrdata_en,
    wr_idle,
    wr_late
);

  `include "chn_defs.vh"

  localparam integer WD_ROW_W = $clog2(WD_ROWS);
  localparam integer QA_W = $clog2(QUEUE_DEPTH);
  localparam integer RING = 16;
  localparam integer RING_W = 4;
  localparam integer LEAD = 3;

  input wire clk;
  input wire rst_n;
  input wire [POS_W-1:0] pos;
  input wire [1:0] rate_mask;
  input wire [1:0] wr_hit;
  input wire [2*WD_ROW_W-1:0] wr_row;
  input wire [1:0] wr_bl16;
  input wire [1:0] wr_half;
  // Latencies past the position counter's range are not supported
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CHN_TP_W-1:0] wr_lat;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg wd_rd_en;
  output reg [WD_ROW_W-1:0] wd_rd_row;
  input wire [CHN_LINE_W-1:0] wd_rd_data;
  input wire [CHN_LINE_BE_W-1:0] wd_rd_be;
  output reg wd_release;
  output reg [WD_ROW_W-1:0] wd_release_row;
  output reg [CHN_PHASES*CHN_PH_DATA_W-1:0] dfi_wrdata;
  output reg [CHN_PHASES*CHN_PH_BE_W-1:0] dfi_wrdata_be;
  output reg [CHN_PHASES-1:0] dfi_wrdata_en;
  output wire wr_idle;
  output reg wr_late;

  // Pending writes in slot order
  reg [WD_ROW_W-1:0] q_row[0:QUEUE_DEPTH-1];
  reg [POS_W-1:0] q_slot[0:QUEUE_DEPTH-1];
  reg q_bl16[0:QUEUE_DEPTH-1];
  reg q_half[0:QUEUE_DEPTH-1];
  reg [QA_W:0] q_wr_ptr;
  reg [QA_W:0] q_rd_ptr;
  wire q_empty;
  wire [QA_W-1:0] q_head;
  wire [POS_W-1:0] head_lead;
  wire head_due;

  // RAM read in flight
  reg fetch_v;
  reg [WD_ROW_W-1:0] fetch_row;
  reg [POS_W-1:0] fetch_slot;
  reg fetch_bl16;
  reg fetch_half;

  // Slot ring of data waiting for its DFI phase
  reg [CHN_PH_DATA_W-1:0] ring_data[0:RING-1];
  reg [CHN_PH_BE_W-1:0] ring_be[0:RING-1];
  reg [RING-1:0] ring_v;

  wire [POS_W-1:0] lat_pos = wr_lat[POS_W-1:0];
  wire [POS_W-1:0] slot_base = pos + lat_pos;
  wire [QA_W:0] push_ptr1 = q_wr_ptr + {{QA_W{1'b0}}, wr_hit[0]};
  wire [QA_W:0] push_ptr2 = push_ptr1 + {{QA_W{1'b0}}, wr_hit[1]};
  integer i;
  integer k;

  // Queue each write with its first DFI data slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_wr_ptr <= {(QA_W + 1) {1'b0}};
      for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
        q_row[i]  <= {WD_ROW_W{1'b0}};
        q_slot[i] <= {POS_W{1'b0}};
        q_bl16[i] <= 1'b0;
        q_half[i] <= 1'b0;
      end
    end else begin
      if (wr_hit[0]) begin
        q_row[q_wr_ptr[QA_W-1:0]]  <= wr_row[0+:WD_ROW_W];
        q_slot[q_wr_ptr[QA_W-1:0]] <= slot_base;
        q_bl16[q_wr_ptr[QA_W-1:0]] <= wr_bl16[0];
        q_half[q_wr_ptr[QA_W-1:0]] <= wr_half[0];
      end
      if (wr_hit[1]) begin
        q_row[push_ptr1[QA_W-1:0]]  <= wr_row[WD_ROW_W+:WD_ROW_W];
        q_slot[push_ptr1[QA_W-1:0]] <= slot_base + 1'b1;
        q_bl16[push_ptr1[QA_W-1:0]] <= wr_bl16[1];
        q_half[push_ptr1[QA_W-1:0]] <= wr_half[1];
      end
      q_wr_ptr <= push_ptr2;
    end
  end

  // Fetch the head from the RAM a few slots ahead of its data
  assign q_empty = (q_wr_ptr == q_rd_ptr);
  assign q_head = q_rd_ptr[QA_W-1:0];
  assign head_lead = q_slot[q_head] - pos;
  assign head_due = ~q_empty & (head_lead[POS_W-1] | (head_lead <= LEAD[POS_W-1:0]));

  always @(*) begin
    wd_rd_en  = head_due;
    wd_rd_row = q_row[q_head];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_rd_ptr <= {(QA_W + 1) {1'b0}};
      fetch_v <= 1'b0;
      fetch_row <= {WD_ROW_W{1'b0}};
      fetch_slot <= {POS_W{1'b0}};
      fetch_bl16 <= 1'b0;
      fetch_half <= 1'b0;
      wd_release <= 1'b0;
      wd_release_row <= {WD_ROW_W{1'b0}};
    end else begin
      fetch_v <= head_due;
      if (head_due) begin
        q_rd_ptr   <= q_rd_ptr + 1'b1;
        fetch_row  <= q_row[q_head];
        fetch_slot <= q_slot[q_head];
        fetch_bl16 <= q_bl16[q_head];
        fetch_half <= q_half[q_head];
      end
      wd_release <= fetch_v;
      wd_release_row <= fetch_row;
    end
  end

  // Place the fetched slices on their slots; the view includes this cycle's fetch
  reg [RING-1:0] fill;
  reg [2*RING-1:0] fill_part;
  reg [RING_W-1:0] fill_slot;
  reg [RING_W-1:0] fill_index;
  reg [RING-1:0] view_v;
  reg [CHN_PH_DATA_W-1:0] view_data[0:RING-1];
  reg [CHN_PH_BE_W-1:0] view_be[0:RING-1];
  reg [1:0] part;

  always @(*) begin
    fill = {RING{1'b0}};
    fill_part = {2 * RING{1'b0}};
    for (k = 0; k < 4; k = k + 1) begin
      part = k[1:0];
      if (fetch_bl16) begin
        part = {fetch_half, k[0]};
      end
      fill_slot  = fetch_slot[RING_W-1:0] + ((k >= 2) ? 4'd4 : 4'd0) + {3'b000, k[0]};
      fill_index = fill_slot;
      if (fetch_v && (!fetch_bl16 || k < 2)) begin
        fill[fill_index] = 1'b1;
        fill_part[2*fill_index+:2] = part;
      end
    end
    for (i = 0; i < RING; i = i + 1) begin
      view_v[i] = ring_v[i] | fill[i];
      view_data[i] = fill[i] ? wd_rd_data[fill_part[2*i+:2]*CHN_PH_DATA_W+:CHN_PH_DATA_W] :
          ring_data[i];
      view_be[i] = fill[i] ? wd_rd_be[fill_part[2*i+:2]*CHN_PH_BE_W+:CHN_PH_BE_W] : ring_be[i];
    end
  end

  // Drive the DFI phases of the next cycle from the slots at this cycle's position
  reg [RING_W-1:0] out_index[0:1];
  reg [  RING-1:0] take;

  always @(*) begin
    take = {RING{1'b0}};
    for (k = 0; k < 2; k = k + 1) begin
      out_index[k] = pos[RING_W-1:0] + k[RING_W-1:0];
      if (rate_mask[k]) begin
        take[out_index[k]] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_v <= {RING{1'b0}};
      for (i = 0; i < RING; i = i + 1) begin
        ring_data[i] <= {CHN_PH_DATA_W{1'b0}};
        ring_be[i]   <= {CHN_PH_BE_W{1'b0}};
      end
      dfi_wrdata <= {CHN_PHASES * CHN_PH_DATA_W{1'b0}};
      dfi_wrdata_be <= {CHN_PHASES * CHN_PH_BE_W{1'b0}};
      dfi_wrdata_en <= {CHN_PHASES{1'b0}};
    end else begin
      for (i = 0; i < RING; i = i + 1) begin
        if (fill[i]) begin
          ring_data[i] <= view_data[i];
          ring_be[i]   <= view_be[i];
        end
      end
      ring_v <= view_v & ~take;
      for (k = 0; k < 2; k = k + 1) begin
        dfi_wrdata_en[k] <= rate_mask[k] & view_v[out_index[k]];
        dfi_wrdata[k*CHN_PH_DATA_W+:CHN_PH_DATA_W] <= view_data[out_index[k]];
        dfi_wrdata_be[k*CHN_PH_BE_W+:CHN_PH_BE_W] <=
            view_v[out_index[k]] ? view_be[out_index[k]] : {CHN_PH_BE_W{1'b0}};
      end
    end
  end

  // A fetch that lands behind the current position lost its first slot
  wire [POS_W-1:0] fetch_lead = fetch_slot - pos;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_late <= 1'b0;
    end else begin
      wr_late <= fetch_v & fetch_lead[POS_W-1];
    end
  end

  assign wr_idle = q_empty & ~fetch_v & ~|ring_v;

endmodule
