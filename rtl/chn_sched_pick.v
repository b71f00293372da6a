// Highest-key pick tree

module chn_sched_pick #(
    parameter integer N = 16,
    parameter integer KEY_W = 16,
    parameter integer IDX_W = 4
) (
    valid,
    key,
    found,
    index,
    best_key
);

  localparam integer LEVELS = (N > 1) ? $clog2(N) : 1;
  localparam integer LEAVES = 1 << LEVELS;

  input wire [N-1:0] valid;
  input wire [N*KEY_W-1:0] key;
  output wire found;
  output wire [IDX_W-1:0] index;
  output wire [KEY_W-1:0] best_key;

  // Heap-ordered nodes, node 1 is the root
  wire [2*LEAVES-1:1] node_v;
  wire [2*LEAVES*KEY_W-1:KEY_W] node_key;
  wire [2*LEAVES*IDX_W-1:IDX_W] node_idx;

  genvar i;
  generate
    for (i = 0; i < LEAVES; i = i + 1) begin : g_leaf
      if (i < N) begin : g_used
        assign node_v[LEAVES+i] = valid[i];
        assign node_key[(LEAVES+i)*KEY_W+:KEY_W] = key[i*KEY_W+:KEY_W];
      end else begin : g_pad
        assign node_v[LEAVES+i] = 1'b0;
        assign node_key[(LEAVES+i)*KEY_W+:KEY_W] = {KEY_W{1'b0}};
      end
      localparam [IDX_W-1:0] LEAF_INDEX = i;
      assign node_idx[(LEAVES+i)*IDX_W+:IDX_W] = LEAF_INDEX;
    end

    // Ties go to the lower index
    for (i = 1; i < LEAVES; i = i + 1) begin : g_node
      wire left_v = node_v[2*i];
      wire right_v = node_v[2*i+1];
      wire [KEY_W-1:0] left_key = node_key[(2*i)*KEY_W+:KEY_W];
      wire [KEY_W-1:0] right_key = node_key[(2*i+1)*KEY_W+:KEY_W];
      wire take_right = right_v & (~left_v | (right_key > left_key));
      assign node_v[i] = left_v | right_v;
      assign node_key[i*KEY_W+:KEY_W] = take_right ? right_key : left_key;
      assign node_idx[i*IDX_W+:IDX_W] = take_right ? node_idx[(2*i+1)*IDX_W+:IDX_W] :
          node_idx[(2*i)*IDX_W+:IDX_W];
    end
  endgenerate

  assign found = node_v[1];
  assign index = node_idx[IDX_W+:IDX_W];
  assign best_key = node_key[KEY_W+:KEY_W];

endmodule
