// =============================================================================
// hw_l2_ingress_oldest.v : balanced tree picking the largest valid key
// =============================================================================

module hw_l2_ingress_oldest #(
    parameter integer N       = 8,
    parameter integer KEY_W   = 8,
    parameter integer INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  wire [      N-1:0] valid,
    input  wire [N*KEY_W-1:0] key,
    output wire               best_valid,
    output wire [INDEX_W-1:0] best_index,
    output wire [  KEY_W-1:0] best_key
);

  // Heap numbering: node n has children 2n and 2n+1, leaves are N to 2N-1.
  // On equal keys the lower index wins.
  localparam integer NODES = 2 * N;

  wire [              NODES-1:1] node_valid;
  wire [    NODES*KEY_W-1:KEY_W] node_key;
  wire [NODES*INDEX_W-1:INDEX_W] node_index;

  genvar n;
  generate
    for (n = 0; n < N; n = n + 1) begin : g_leaf
      localparam [INDEX_W-1:0] LEAF_INDEX = n;

      assign node_valid[N+n]                    = valid[n];
      assign node_key[(N+n)*KEY_W+:KEY_W]       = key[n*KEY_W+:KEY_W];
      assign node_index[(N+n)*INDEX_W+:INDEX_W] = LEAF_INDEX;
    end

    for (n = 1; n < N; n = n + 1) begin : g_node
      wire             left_valid;
      wire             right_valid;
      wire [KEY_W-1:0] left_key;
      wire [KEY_W-1:0] right_key;
      wire             take_right;

      assign left_valid = node_valid[2*n];
      assign right_valid = node_valid[2*n+1];
      assign left_key = node_key[(2*n)*KEY_W+:KEY_W];
      assign right_key = node_key[(2*n+1)*KEY_W+:KEY_W];
      assign take_right = right_valid && (!left_valid || (right_key > left_key));

      assign node_valid[n] = left_valid || right_valid;
      assign node_key[n*KEY_W+:KEY_W] = take_right ? right_key : left_key;
      assign node_index[n*INDEX_W+:INDEX_W] =
          take_right ? node_index[(2*n+1)*INDEX_W+:INDEX_W] : node_index[(2*n)*INDEX_W+:INDEX_W];
    end
  endgenerate

  assign best_valid = node_valid[1];
  assign best_key   = node_key[KEY_W+:KEY_W];
  assign best_index = node_index[INDEX_W+:INDEX_W];

endmodule
