// Small flop FIFO

module chn_port_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4,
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

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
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

  generate
    if (OUT_REG == 0) begin : g_plain
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [PTR_W-1:0] wr_ptr_q;
      reg [PTR_W-1:0] rd_ptr_q;

      assign out_data = mem[rd_ptr_q];

      // Move the pointers
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr_q <= {PTR_W{1'b0}};
          rd_ptr_q <= {PTR_W{1'b0}};
        end else begin
          if (push) begin
            wr_ptr_q <= (wr_ptr_q == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
          end
          if (pop) begin
            rd_ptr_q <= (rd_ptr_q == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
          end
        end
      end

      // Store the entry
      always @(posedge clk) begin
        if (push) begin
          mem[wr_ptr_q] <= in_data;
        end
      end
    end else begin : g_head
      // The head entry sits in its own register, which drives the output directly, and the
      // entries behind it in a ring of DEPTH - 1
      localparam integer TAIL = DEPTH - 1;
      localparam integer TPTR_W = (TAIL > 1) ? $clog2(TAIL) : 1;
      reg [WIDTH-1:0] head_q;
      reg [WIDTH-1:0] tail[0:TAIL-1];
      reg [TPTR_W-1:0] wr_ptr_q;
      reg [TPTR_W-1:0] rd_ptr_q;
      wire one_left = (count_q == {{(CNT_W - 1) {1'b0}}, 1'b1});
      wire to_head = push & ((count_q == {CNT_W{1'b0}}) | (pop & one_left));
      wire to_tail = push & ~to_head;
      wire from_tail = pop & ~one_left;

      assign out_data = head_q;

      // Move the tail pointers
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr_q <= {TPTR_W{1'b0}};
          rd_ptr_q <= {TPTR_W{1'b0}};
        end else begin
          if (to_tail) begin
            wr_ptr_q <= (wr_ptr_q == TAIL[TPTR_W-1:0] - 1'b1) ? {TPTR_W{1'b0}} : wr_ptr_q + 1'b1;
          end
          if (from_tail) begin
            rd_ptr_q <= (rd_ptr_q == TAIL[TPTR_W-1:0] - 1'b1) ? {TPTR_W{1'b0}} : rd_ptr_q + 1'b1;
          end
        end
      end

      // Store the entry and refill the head
      always @(posedge clk) begin
        if (to_tail) begin
          tail[wr_ptr_q] <= in_data;
        end
        if (to_head) begin
          head_q <= in_data;
        end else if (from_tail) begin
          head_q <= tail[rd_ptr_q];
        end
      end
    end
  endgenerate

endmodule
