// =============================================================================
// hw_l2_ingress_top2.v : balanced tree picking the two largest keys
// =============================================================================

module hw_l2_ingress_top2 #(
    parameter integer N       = 8,
    parameter integer KEY_W   = 8,
    parameter integer INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  wire [      N-1:0] valid,
    input  wire [N*KEY_W-1:0] order,
    input  wire [N*KEY_W-1:0] key,
    output wire               first_valid,
    output wire [INDEX_W-1:0] first_index,
    output wire [  KEY_W-1:0] first_key,
    output wire               second_valid,
    output wire [INDEX_W-1:0] second_index,
    output wire [  KEY_W-1:0] second_key
);

  // Heap numbering as in hw_l2_ingress_oldest. Every node keeps its best and
  // runner-up, and on equal keys the lower index wins. The compares use the
  // order keys and the outputs carry the keys, which may arrive later.
  localparam integer NODES = 2 * N;

  wire [              NODES-1:1] node_valid1;
  // verilator lint_off UNUSEDSIGNAL
  // The root's order keys are compared no further
  wire [    NODES*KEY_W-1:KEY_W] node_key1;
  // verilator lint_on UNUSEDSIGNAL
  wire [NODES*INDEX_W-1:INDEX_W] node_index1;
  wire [              NODES-1:1] node_valid2;
  // verilator lint_off UNUSEDSIGNAL
  wire [    NODES*KEY_W-1:KEY_W] node_key2;
  // verilator lint_on UNUSEDSIGNAL
  wire [NODES*INDEX_W-1:INDEX_W] node_index2;
  wire [    NODES*KEY_W-1:KEY_W] node_pay1;
  wire [    NODES*KEY_W-1:KEY_W] node_pay2;

  genvar n;
  generate
    for (n = 0; n < N; n = n + 1) begin : g_leaf
      localparam [INDEX_W-1:0] LEAF_INDEX = n;

      assign node_valid1[N+n]                    = valid[n];
      assign node_key1[(N+n)*KEY_W+:KEY_W]       = order[n*KEY_W+:KEY_W];
      assign node_pay1[(N+n)*KEY_W+:KEY_W]       = key[n*KEY_W+:KEY_W];
      assign node_pay2[(N+n)*KEY_W+:KEY_W]       = {KEY_W{1'b0}};
      assign node_index1[(N+n)*INDEX_W+:INDEX_W] = LEAF_INDEX;
      assign node_valid2[N+n]                    = 1'b0;
      assign node_key2[(N+n)*KEY_W+:KEY_W]       = {KEY_W{1'b0}};
      assign node_index2[(N+n)*INDEX_W+:INDEX_W] = LEAF_INDEX;
    end

    for (n = 1; n < N; n = n + 1) begin : g_node
      wire               left_valid1;
      wire               left_valid2;
      wire               right_valid1;
      wire               right_valid2;
      wire [  KEY_W-1:0] left_key1;
      wire [  KEY_W-1:0] left_key2;
      wire [  KEY_W-1:0] right_key1;
      wire [  KEY_W-1:0] right_key2;
      wire [INDEX_W-1:0] left_index1;
      wire [INDEX_W-1:0] left_index2;
      wire [INDEX_W-1:0] right_index1;
      wire [INDEX_W-1:0] right_index2;
      wire [  KEY_W-1:0] left_pay1;
      wire [  KEY_W-1:0] left_pay2;
      wire [  KEY_W-1:0] right_pay1;
      wire [  KEY_W-1:0] right_pay2;
      wire               take_right;
      wire               second_right2;
      wire               second_right1;

      assign left_valid1 = node_valid1[2*n];
      assign left_valid2 = node_valid2[2*n];
      assign right_valid1 = node_valid1[2*n+1];
      assign right_valid2 = node_valid2[2*n+1];
      assign left_key1 = node_key1[(2*n)*KEY_W+:KEY_W];
      assign left_key2 = node_key2[(2*n)*KEY_W+:KEY_W];
      assign right_key1 = node_key1[(2*n+1)*KEY_W+:KEY_W];
      assign right_key2 = node_key2[(2*n+1)*KEY_W+:KEY_W];
      assign left_pay1 = node_pay1[(2*n)*KEY_W+:KEY_W];
      assign left_pay2 = node_pay2[(2*n)*KEY_W+:KEY_W];
      assign right_pay1 = node_pay1[(2*n+1)*KEY_W+:KEY_W];
      assign right_pay2 = node_pay2[(2*n+1)*KEY_W+:KEY_W];
      assign left_index1 = node_index1[(2*n)*INDEX_W+:INDEX_W];
      assign left_index2 = node_index2[(2*n)*INDEX_W+:INDEX_W];
      assign right_index1 = node_index1[(2*n+1)*INDEX_W+:INDEX_W];
      assign right_index2 = node_index2[(2*n+1)*INDEX_W+:INDEX_W];

      // The three compares run in parallel
      assign take_right = right_valid1 && (!left_valid1 || (right_key1 > left_key1));
      assign second_right2 = right_valid2 && (!left_valid1 || (right_key2 > left_key1));
      assign second_right1 = right_valid1 && (!left_valid2 || (right_key1 > left_key2));

      assign node_valid1[n] = left_valid1 || right_valid1;
      assign node_key1[n*KEY_W+:KEY_W] = take_right ? right_key1 : left_key1;
      assign node_index1[n*INDEX_W+:INDEX_W] = take_right ? right_index1 : left_index1;
      assign node_pay1[n*KEY_W+:KEY_W] = take_right ? right_pay1 : left_pay1;

      // Runner-up: the loser of the two bests against the winner's runner-up
      assign node_valid2[n] = take_right ? (left_valid1 || right_valid2) :
          (right_valid1 || left_valid2);
      assign node_key2[n*KEY_W+:KEY_W] = take_right ? (second_right2 ? right_key2 : left_key1) :
          (second_right1 ? right_key1 : left_key2);
      assign node_pay2[n*KEY_W+:KEY_W] = take_right ? (second_right2 ? right_pay2 : left_pay1) :
          (second_right1 ? right_pay1 : left_pay2);
      assign node_index2[n*INDEX_W+:INDEX_W] = take_right ?
          (second_right2 ? right_index2 : left_index1) : (second_right1 ? right_index1 : left_index2);
    end
  endgenerate

  assign first_valid  = node_valid1[1];
  assign first_key    = node_pay1[KEY_W+:KEY_W];
  assign first_index  = node_index1[INDEX_W+:INDEX_W];
  assign second_valid = node_valid2[1];
  assign second_key   = node_pay2[KEY_W+:KEY_W];
  assign second_index = node_index2[INDEX_W+:INDEX_W];

endmodule
