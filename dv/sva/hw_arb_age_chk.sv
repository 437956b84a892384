// =============================================================================
// hw_arb_age_chk.sv : assertions for the age-matrix arbiter
// =============================================================================

module hw_arb_age_chk #(
    parameter int N           = 8,
    parameter int INDEX_WIDTH = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   alloc_valid,
    input logic [INDEX_WIDTH-1:0] alloc_index,
    input logic [          N-1:0] request,
    input logic [          N-1:0] grant,
    input logic [        N*N-1:0] older
);

  // Rules restart one cycle after a reset, because disable iff sees a reset
  // pulse released at the same edge only as its new value
  logic rst_n_q;
  logic rules_off;

  always_ff @(posedge clk) rst_n_q <= rst_n;
  assign rules_off = !rst_n || !rst_n_q;

  // Strict total order over the entries
  function automatic bit order_consistent(input logic [N*N-1:0] matrix);
    for (int i = 0; i < N; i++) begin
      if (matrix[i*N+i]) return 1'b0;
      for (int j = 0; j < N; j++) begin
        if (i != j && matrix[i*N+j] == matrix[j*N+i]) return 1'b0;
        for (int k = 0; k < N; k++) begin
          if (matrix[i*N+j] && matrix[j*N+k] && !matrix[i*N+k] && i != k) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Entries older than the given one
  function automatic logic [N-1:0] older_than(input logic [N*N-1:0] matrix, input int entry);
    logic [N-1:0] column;
    for (int i = 0; i < N; i++) column[i] = matrix[i*N+entry];
    return column;
  endfunction

  // Entries older than the one allocated in the previous cycle, and older
  // than the one granted now
  int           previous_index;
  logic [N-1:0] older_than_allocated;
  logic [N-1:0] older_than_granted;

  always_ff @(posedge clk) previous_index <= int'(alloc_index);

  assign older_than_allocated = older_than(older, previous_index);
  assign older_than_granted   = older_than(older, $clog2(grant));

  // Parameters
  initial begin
    if (N < 2 || INDEX_WIDTH != $clog2(N)) begin
      $fatal(1, "hw_arb_age: N %0d needs INDEX_WIDTH %0d, got %0d", N, $clog2(N), INDEX_WIDTH);
    end
  end

  // Grant shape
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (rules_off) $onehot0(grant))
  else $error("hw_arb_age: grant %b not one-hot", grant);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (rules_off) (grant & ~request) == '0)
  else $error("hw_arb_age: grant %b without request %b", grant, request);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (rules_off) (|request) |-> (|grant))
  else $error("hw_arb_age: request %b left without grant", request);

  // Age order
  a_alloc_index_in_range :
  assert property (@(posedge clk) disable iff (rules_off) alloc_valid |-> (int'(alloc_index) < N))
  else $error("hw_arb_age: allocation index %0d out of range", alloc_index);

  a_order_consistent :
  assert property (@(posedge clk) disable iff (rules_off) order_consistent(older))
  else $error("hw_arb_age: age matrix is not a total order");

  a_alloc_youngest :
  assert property (@(posedge clk) disable iff (rules_off)
      alloc_valid |=> older_than_allocated == ~(N'(1) << previous_index))
  else $error("hw_arb_age: allocated entry is not the youngest");

  a_grant_oldest :
  assert property (@(posedge clk) disable iff (rules_off)
      (|grant) |-> (request & older_than_granted) == '0)
  else $error("hw_arb_age: grant %b passes an older requester", grant);

  // Coverage
  c_all_request :
  cover property (@(posedge clk) disable iff (rules_off) &request);
  c_alloc_while_request :
  cover property (@(posedge clk) disable iff (rules_off) alloc_valid && request[alloc_index]);
  c_alloc_oldest_granted :
  cover property (@(posedge clk) disable iff (rules_off) alloc_valid && grant[alloc_index]);

endmodule

bind hw_arb_age hw_arb_age_chk #(
    .N          (N),
    .INDEX_WIDTH(INDEX_WIDTH)
) u_hw_arb_age_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_valid(alloc_valid),
    .alloc_index(alloc_index),
    .request    (request),
    .grant      (grant),
    .older      (older)
);
