// =============================================================================
// hw_l2_bank_input_cov.sv : cover points of the bank input
// =============================================================================

module hw_l2_bank_input_cov #(
    parameter integer SET_W      = 10,
    parameter integer WINDOW_OPS = 5
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        op_valid,
    input logic                        op_urgent,
    input logic [           SET_W-1:0] op_set,
    input logic                        fill_valid,
    input logic [           SET_W-1:0] fill_set,
    input logic                        walk_valid,
    input logic [           SET_W-1:0] walk_set,
    input logic [      WINDOW_OPS-1:0] window_valid,
    input logic [WINDOW_OPS*SET_W-1:0] window_set,
    input logic                        fill_ok,
    input logic                        walk_ok,
    input logic                        fill_yields,
    input logic                        walk_yields,
    input logic                        fill_kept,
    input logic                        walk_kept,
    input logic                        slot_active,
    input logic                        walk_in_window,
    input logic                        commit_hold,
    input logic                        hold_first,
    input logic                        op_exempt,
    input logic                        pipe_busy,
    input logic                        take_op,
    input logic                        take_fill,
    input logic                        take_walk
);

  // ---------------------------------------------------------------------------
  // Same-set blocks by window slot
  // ---------------------------------------------------------------------------
  logic [WINDOW_OPS-1:0] fill_blocked;
  logic [WINDOW_OPS-1:0] walk_blocked;

  always_comb begin
    for (int slot = 0; slot < WINDOW_OPS; slot++) begin
      fill_blocked[slot] = fill_valid && window_valid[slot] && (window_set[slot*SET_W+:SET_W] == fill_set);
      walk_blocked[slot] = walk_valid && window_valid[slot] && (window_set[slot*SET_W+:SET_W] == walk_set);
    end
  end

  cov_same_set_fill_0 :
  cover property (@(posedge clk) disable iff (!rst_n) fill_blocked[0]);
  cov_same_set_fill_1 :
  cover property (@(posedge clk) disable iff (!rst_n) fill_blocked[1]);
  cov_same_set_fill_2 :
  cover property (@(posedge clk) disable iff (!rst_n) fill_blocked[2]);
  cov_same_set_fill_3 :
  cover property (@(posedge clk) disable iff (!rst_n) fill_blocked[3]);
  cov_same_set_fill_4 :
  cover property (@(posedge clk) disable iff (!rst_n) fill_blocked[4]);
  cov_same_set_walk_0 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_blocked[0]);
  cov_same_set_walk_1 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_blocked[1]);
  cov_same_set_walk_2 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_blocked[2]);
  cov_same_set_walk_3 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_blocked[3]);
  cov_same_set_walk_4 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_blocked[4]);

  // ---------------------------------------------------------------------------
  // Fill and walker op taken beside a lookup of their set
  // ---------------------------------------------------------------------------
  cov_same_set_pick_fill :
  cover property (@(posedge clk) disable iff (!rst_n) take_fill && op_valid && (op_set == fill_set));
  cov_same_set_pick_walk :
  cover property (@(posedge clk) disable iff (!rst_n) take_walk && op_valid && (op_set == walk_set));

  // ---------------------------------------------------------------------------
  // Urgent lookups
  // ---------------------------------------------------------------------------
  cov_urgent_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) op_valid && op_urgent && !take_op);
  cov_urgent_fill_yields :
  cover property (@(posedge clk) disable iff (!rst_n) fill_ok && fill_yields);
  cov_urgent_walk_yields :
  cover property (@(posedge clk) disable iff (!rst_n) walk_ok && walk_yields);
  cov_urgent_fill_after_yield :
  cover property (@(posedge clk) disable iff (!rst_n)
      take_fill && fill_kept && op_valid && op_urgent && (op_set == fill_set));
  cov_urgent_walk_after_yield :
  cover property (@(posedge clk) disable iff (!rst_n)
      take_walk && walk_kept && op_valid && op_urgent && (op_set == walk_set));
  cov_walk_slot_lapse :
  cover property (@(posedge clk) disable iff (!rst_n) slot_active && !take_walk && (walk_in_window || walk_yields));

  // ---------------------------------------------------------------------------
  // Mask commit hold
  // ---------------------------------------------------------------------------
  cov_commit_held_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) commit_hold && pipe_busy);
  cov_commit_held_urgent :
  cover property (@(posedge clk) disable iff (!rst_n) hold_first && op_exempt && !take_op);

endmodule

bind hw_l2_bank_input hw_l2_bank_input_cov #(
    .SET_W     (SET_W),
    .WINDOW_OPS(WINDOW_OPS)
) u_input_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .op_valid      (op_valid),
    .op_urgent     (op_urgent),
    .op_set        (op_set),
    .fill_valid    (fill_valid),
    .fill_set      (fill_set),
    .walk_valid    (walk_valid),
    .walk_set      (walk_set),
    .window_valid  (window_valid),
    .window_set    (window_set),
    .fill_ok       (fill_ok),
    .walk_ok       (walk_ok),
    .fill_yields   (fill_yields),
    .walk_yields   (walk_yields),
    .fill_kept     (fill_kept_reg),
    .walk_kept     (walk_kept_reg),
    .slot_active   (slot_active),
    .walk_in_window(walk_in_window),
    .commit_hold   (commit_hold),
    .hold_first    (hold_first),
    .op_exempt     (op_exempt),
    .pipe_busy     (pipe_busy),
    .take_op       (take_op),
    .take_fill     (take_fill),
    .take_walk     (take_walk)
);
