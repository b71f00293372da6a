// Highest-key pick

module chn_sched_pick #(
    parameter integer N = 16,
    parameter integer KEY_W = 16,
    parameter integer IDX_W = 4,
    parameter integer FLAT = 0
) (
    valid,
    key,
    found,
    index,
    onehot,
    best_key
);

  localparam integer LEVELS = (N > 1) ? $clog2(N) : 1;
  localparam integer LEAVES = 1 << LEVELS;

  input wire [N-1:0] valid;
  input wire [N*KEY_W-1:0] key;
  output wire found;
  output wire [IDX_W-1:0] index;
  output wire [N-1:0] onehot;
  output wire [KEY_W-1:0] best_key;

  genvar i;
  genvar j;
  generate
    if (FLAT != 0) begin : g_flat
      // Compare every pair at once, so that the winner is one level of AND behind the compares
      wire [N*N-1:0] beats;
      wire [  N-1:0] win;
      for (i = 0; i < N; i = i + 1) begin : g_row
        assign beats[i*N+i] = 1'b1;
        for (j = i + 1; j < N; j = j + 1) begin : g_col
          wire left_wins = key[i*KEY_W+:KEY_W] >= key[j*KEY_W+:KEY_W];
          assign beats[i*N+j] = left_wins;
          assign beats[j*N+i] = ~left_wins;
        end
        assign win[i] = valid[i] & (&(beats[i*N+:N] | ~valid));
      end

      // Encode the one-hot winner
      reg [IDX_W-1:0] enc;
      reg [KEY_W-1:0] sel_key;
      integer k;
      always @(*) begin
        enc = {IDX_W{1'b0}};
        sel_key = {KEY_W{1'b0}};
        for (k = 0; k < N; k = k + 1) begin
          enc = enc | ({IDX_W{win[k]}} & k[IDX_W-1:0]);
          sel_key = sel_key | ({KEY_W{win[k]}} & key[k*KEY_W+:KEY_W]);
        end
      end

      assign found = |valid;
      assign index = enc;
      assign onehot = win;
      assign best_key = sel_key;
    end else begin : g_tree
      // Heap-ordered nodes, node 1 is the root
      wire [2*LEAVES-1:1] node_v;
      wire [2*LEAVES*KEY_W-1:KEY_W] node_key;
      wire [2*LEAVES*IDX_W-1:IDX_W] node_idx;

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

      for (i = 0; i < N; i = i + 1) begin : g_dec
        assign onehot[i] = node_v[1] & (node_idx[IDX_W+:IDX_W] == i);
      end

      assign found = node_v[1];
      assign index = node_idx[IDX_W+:IDX_W];
      assign best_key = node_key[KEY_W+:KEY_W];
    end
  endgenerate

endmodule
