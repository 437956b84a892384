// =============================================================================
// hw_arb_rr_chk.sv : assertions for the round-robin arbiter
// =============================================================================

module hw_arb_rr_chk #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         accept,
    input logic [N-1:0] grant
);

  // Rules restart one cycle after a reset, because disable iff sees a reset
  // pulse released at the same edge only as its new value
  logic rst_n_q;
  logic rules_off;

  always_ff @(posedge clk) rst_n_q <= rst_n;
  assign rules_off = !rst_n || !rst_n_q;

  // Grant shape
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (rules_off) $onehot0(grant))
  else $error("hw_arb_rr: grant %b not one-hot", grant);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (rules_off) (grant & ~request) == '0)
  else $error("hw_arb_rr: grant %b without request %b", grant, request);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (rules_off) (|request) |-> (|grant))
  else $error("hw_arb_rr: request %b left without grant", request);

  // An accepted requester goes behind every other one still requesting
  logic [N-1:0] previous_grant;

  always_ff @(posedge clk) previous_grant <= grant;

  a_rotates :
  assert property (@(posedge clk) disable iff (rules_off)
      accept |=> ((request & ~previous_grant) == '0) || ((grant & previous_grant) == '0))
  else $error("hw_arb_rr: requester %b granted twice while others wait", grant);

  // Coverage
  c_all_request :
  cover property (@(posedge clk) disable iff (rules_off) (&request) && accept);
  c_hold :
  cover property (@(posedge clk) disable iff (rules_off) (|grant) && !accept);
  c_idle_accept :
  cover property (@(posedge clk) disable iff (rules_off) accept && !(|request));
  c_wrap :
  cover property (@(posedge clk) disable iff (rules_off) accept && grant[N-1] ##1 accept);

endmodule

bind hw_arb_rr hw_arb_rr_chk #(
    .N(N)
) u_hw_arb_rr_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .accept (accept),
    .grant  (grant)
);
