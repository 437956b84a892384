// =============================================================================
// hw_l2_miss_wbb_cov.sv : cover points of drains for a full WBB
// =============================================================================

module hw_l2_miss_wbb_cov #(
    parameter integer ENTRIES = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        1:0] drain_state,
    input logic [        1:0] drain_kind,
    input logic               drain_start,
    input logic [ENTRIES-1:0] pending,
    input logic [ENTRIES-1:0] candidates,
    input logic               walk_wait
);

  // Drain states and waiter kinds as the WBB codes them
  localparam logic [1:0] DRAIN_FORCE = 2'd1;
  localparam logic [1:0] WAITER_FILL = 2'd0;
  localparam logic [1:0] WAITER_WALK = 2'd1;
  localparam logic [1:0] WAITER_AROUND = 2'd2;

  cov_force_drain_fill :
  cover property (@(posedge clk) disable iff (!rst_n) drain_state == DRAIN_FORCE && drain_kind == WAITER_FILL);
  cov_force_drain_walk :
  cover property (@(posedge clk) disable iff (!rst_n) drain_state == DRAIN_FORCE && drain_kind == WAITER_WALK);
  cov_force_drain_around :
  cover property (@(posedge clk) disable iff (!rst_n) drain_state == DRAIN_FORCE && drain_kind == WAITER_AROUND);
  cov_walk_waits_for_wbb :
  cover property (@(posedge clk) disable iff (!rst_n) walk_wait);
  cov_force_drain_withheld_own :
  cover property (@(posedge clk) disable iff (!rst_n) drain_start && |(pending & ~candidates));

endmodule

bind hw_l2_miss_wbb hw_l2_miss_wbb_cov #(
    .ENTRIES(ENTRIES)
) u_wbb_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .drain_state(drain_state_reg),
    .drain_kind (drain_kind_reg),
    .drain_start(drain_start),
    .pending    (pending_vec),
    .candidates (drain_candidates),
    .walk_wait  (walk_wait_reg)
);
