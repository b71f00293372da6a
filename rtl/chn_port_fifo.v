// Small flop FIFO

module chn_port_fifo #(
    parameter integer WIDTH   = 8,
    parameter integer DEPTH   = 4,
    parameter integer OUT_REG = 0
) (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    count
);

  // With OUT_REG the head entry sits in its own register, which drives the output directly, and
  // the entries behind it in a ring of DEPTH - 1
  localparam integer RING = (OUT_REG != 0) ? DEPTH - 1 : DEPTH;
  localparam integer PTR_W = (RING > 1) ? $clog2(RING) : 1;
  localparam integer CNT_W = $clog2(DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output wire [CNT_W-1:0] count;

  integer i;

  reg [CNT_W-1:0] count_q;

  wire push = in_valid & (count_q != DEPTH[CNT_W-1:0]);
  wire pop = out_ready & (count_q != {CNT_W{1'b0}});

  assign in_ready = (count_q != DEPTH[CNT_W-1:0]);
  assign out_valid = (count_q != {CNT_W{1'b0}});
  assign count = count_q;

  // Move the count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {CNT_W{1'b0}};
    end else begin
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Choose which moves go through the ring
  wire ring_push;
  wire ring_pop;
  reg [WIDTH-1:0] ring_out;

  generate
    if (OUT_REG == 0) begin : g_plain
      assign ring_push = push;
      assign ring_pop  = pop;
      assign out_data  = ring_out;
    end else begin : g_head
      reg [WIDTH-1:0] head_q;
      wire one_left = (count_q == {{(CNT_W - 1) {1'b0}}, 1'b1});
      wire to_head = push & ((count_q == {CNT_W{1'b0}}) | (pop & one_left));

      assign ring_push = push & ~to_head;
      assign ring_pop  = pop & ~one_left;
      assign out_data  = head_q;

      // Refill the head
      always @(posedge clk) begin
        if (to_head) begin
          head_q <= in_data;
        end else if (ring_pop) begin
          head_q <= ring_out;
        end
      end
    end
  endgenerate

  // Ring of entries
  reg [WIDTH-1:0] ring[0:RING-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;

  // Wrap at the last entry, also from a pointer value past it
  function automatic [PTR_W-1:0] ring_next;
    input [PTR_W-1:0] ptr;
    begin
      if ({{(32 - PTR_W) {1'b0}}, ptr} >= RING - 1) begin
        ring_next = {PTR_W{1'b0}};
      end else begin
        ring_next = ptr + 1'b1;
      end
    end
  endfunction

  // Move the pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
    end else begin
      if (ring_push) begin
        wr_ptr_q <= ring_next(wr_ptr_q);
      end
      if (ring_pop) begin
        rd_ptr_q <= ring_next(rd_ptr_q);
      end
    end
  end

  // Store the entry
  always @(posedge clk) begin
    if (ring_push) begin
      ring[wr_ptr_q] <= in_data;
    end
  end

  // Read by compare, so that a pointer value past the last entry reads entry 0, not an unknown
  always @(*) begin
    ring_out = ring[0];
    for (i = 1; i < RING; i = i + 1) begin
      if ({{(32 - PTR_W) {1'b0}}, rd_ptr_q} == i) begin
        ring_out = ring[i];
      end
    end
  end

endmodule
