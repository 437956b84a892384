// =============================================================================
// hw_l2_alloc_chk.sv : allocation engine run, apply and layout rules
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_alloc_chk #(
    parameter int NUM_WAYS       = 16,
    parameter int NUM_PARTITIONS = 64,
    parameter int COUNT_W        = `HW_L2_COUNT_W,
    parameter int PART_W         = `HW_L2_PART_W
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               s_epoch_restart,
    input logic                               m_epoch_valid,
    input logic                               m_run_start,
    input logic                               m_run_done,
    input logic                               m_run_infeasible,
    input logic                               m_running,
    input logic [NUM_WAYS*NUM_PARTITIONS-1:0] m_result_mask,
    input logic                               m_apply_valid,
    input logic                               m_apply_ready,
    input logic [                        7:0] state_reg,
    input logic [                        3:0] step_reg,
    input logic                               winner_valid,
    input logic [                 PART_W-1:0] winner_part,
    input logic [ COUNT_W*NUM_PARTITIONS-1:0] count_rows_reg,
    input logic [ COUNT_W*NUM_PARTITIONS-1:0] ceiling_rows_reg,
    input logic                               high_active,
    input logic [                COUNT_W-1:0] shortfall
);

  localparam int S_GREEDY = 4;
  localparam int S_FILL = 6;
  localparam int STEP_GIVE = 3;
  localparam int RUN_LIMIT = 256;

  // Cycles after the first one out of reset, so $past sees no reset value
  logic live;
  always_ff @(posedge clk) live <= rst_n;

  function automatic bit overlapping(logic [NUM_WAYS*NUM_PARTITIONS-1:0] masks);
    logic [NUM_WAYS-1:0] seen;
    seen = '0;
    overlapping = 1'b0;
    for (int part = 0; part < NUM_PARTITIONS; part++) begin
      if ((seen & masks[part*NUM_WAYS+:NUM_WAYS]) != '0) overlapping = 1'b1;
      seen |= masks[part*NUM_WAYS+:NUM_WAYS];
    end
  endfunction

  function automatic bit below_ceiling(logic [COUNT_W*NUM_PARTITIONS-1:0] counts,
                                       logic [COUNT_W*NUM_PARTITIONS-1:0] ceilings,
                                       logic [PART_W-1:0] part);
    below_ceiling = (int'(part) < NUM_PARTITIONS) &&
        (counts[part*COUNT_W+:COUNT_W] < ceilings[part*COUNT_W+:COUNT_W]) &&
        (counts[part*COUNT_W+:COUNT_W] != '0);
  endfunction

  // ===========================================================================
  // Epochs
  // ===========================================================================
  int unsigned since_epoch;
  always_ff @(posedge clk) begin
    if (!rst_n) since_epoch <= 0;
    else if (m_epoch_valid) since_epoch <= 0;
    else if (since_epoch < RUN_LIMIT + 2) since_epoch <= since_epoch + 1;
  end

  a_restart_moves_end :
  assert property (@(posedge clk) disable iff (!rst_n) s_epoch_restart |-> !m_epoch_valid);

  a_run_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) m_run_done |-> since_epoch < RUN_LIMIT);

  // ===========================================================================
  // Run framing
  // ===========================================================================
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) live && m_run_start |-> !$past(
      m_running
  ) || $past(
      m_run_done
  ));

  a_running_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) m_running && !m_run_done |=> m_running);

  a_done_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) m_run_done |-> m_running && !m_run_start);

  a_start_sets_running :
  assert property (@(posedge clk) disable iff (!rst_n) m_run_start |-> m_running);

  // ===========================================================================
  // Results and apply
  // ===========================================================================
  a_result_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) m_run_done && !m_run_infeasible |->
                   !overlapping(
      m_result_mask
  ));

  a_result_only_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) live && !(m_run_done && !m_run_infeasible)
                   |-> $stable(
      m_result_mask
  ));

  // A software-mode run that ends while an automatic apply waits withdraws it
  a_apply_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_apply_valid && !m_apply_ready |=>
                   m_apply_valid || (m_run_done && !m_run_infeasible));

  a_apply_from_done :
  assert property (@(posedge clk) disable iff (!rst_n) live && m_apply_valid && !$past(
      m_apply_valid
  ) |-> m_run_done && !m_run_infeasible);

  a_state_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) live |-> $onehot(
      state_reg
  ) && $onehot(
      step_reg
  ));

  // ===========================================================================
  // Greedy and layout
  // ===========================================================================
  a_give_below_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_reg[S_GREEDY] && step_reg[STEP_GIVE] && winner_valid |->
                   below_ceiling(
      count_rows_reg, ceiling_rows_reg, winner_part
  ));

  a_fill_complete :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg[S_FILL] && high_active
                   |-> shortfall == '0);

  // ===========================================================================
  // Cover points
  // ===========================================================================
  c_infeasible :
  cover property (@(posedge clk) disable iff (!rst_n) m_run_done && m_run_infeasible);

  c_apply_waits :
  cover property (@(posedge clk) disable iff (!rst_n) m_apply_valid && !m_apply_ready);

  c_restart_at_end :
  cover property (@(posedge clk) disable iff (!rst_n) s_epoch_restart && $past(
      since_epoch
  ) > 0 && $past(
      m_epoch_valid, 1
  ) == 1'b0);

endmodule

bind hw_l2_alloc hw_l2_alloc_chk #(
    .NUM_WAYS      (NUM_WAYS),
    .NUM_PARTITIONS(NUM_PARTITIONS)
) u_alloc_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_epoch_restart (s_epoch_restart),
    .m_epoch_valid   (m_epoch_valid),
    .m_run_start     (m_run_start),
    .m_run_done      (m_run_done),
    .m_run_infeasible(m_run_infeasible),
    .m_running       (m_running),
    .m_result_mask   (m_result_mask),
    .m_apply_valid   (m_apply_valid),
    .m_apply_ready   (m_apply_ready),
    .state_reg       (state_reg),
    .step_reg        (step_reg),
    .winner_valid    (winner_valid),
    .winner_part     (winner_part),
    .count_rows_reg  (count_rows_reg),
    .ceiling_rows_reg(ceiling_rows_reg),
    .high_active     (high_active),
    .shortfall       (shortfall)
);
