// =============================================================================
// hw_l2_ctrl_cov.sv : cover points of maintenance, sweeps and applies
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_ctrl_cov (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         start_maint,
    input logic                         start_sweep,
    input logic [`HW_L2_MAINT_OP_W-1:0] op,
    input logic [   `HW_L2_SCOPE_W-1:0] scope,
    input logic                         idle,
    input logic                         job_sweep,
    input logic [                  2:0] job,
    input logic                         marks_clear,
    input logic                         sweep_wanted,
    input logic                         sweep_ask,
    input logic                         commit_switch,
    input logic                         removes_strict,
    input logic                         commit_write,
    input logic                         apply_valid
);

  // ---------------------------------------------------------------------------
  // Each operation on each scope
  // ---------------------------------------------------------------------------
  logic clean;
  logic inval;
  logic clean_inval;
  logic set_way;
  logic range;
  logic partition;

  assign clean = start_maint && op == `HW_L2_MAINT_CLEAN;
  assign inval = start_maint && op == `HW_L2_MAINT_INVAL;
  assign clean_inval = start_maint && op == `HW_L2_MAINT_CLEAN_INV;
  assign set_way = scope == `HW_L2_SCOPE_SET_WAY;
  assign range = scope == `HW_L2_SCOPE_RANGE;
  assign partition = scope == `HW_L2_SCOPE_PARTITION;

  cov_maint_clean_set_way :
  cover property (@(posedge clk) disable iff (!rst_n) clean && set_way);
  cov_maint_clean_range :
  cover property (@(posedge clk) disable iff (!rst_n) clean && range);
  cov_maint_clean_partition :
  cover property (@(posedge clk) disable iff (!rst_n) clean && partition);
  cov_maint_inval_set_way :
  cover property (@(posedge clk) disable iff (!rst_n) inval && set_way);
  cov_maint_inval_range :
  cover property (@(posedge clk) disable iff (!rst_n) inval && range);
  cov_maint_inval_partition :
  cover property (@(posedge clk) disable iff (!rst_n) inval && partition);
  cov_maint_clean_inval_set_way :
  cover property (@(posedge clk) disable iff (!rst_n) clean_inval && set_way);
  cov_maint_clean_inval_range :
  cover property (@(posedge clk) disable iff (!rst_n) clean_inval && range);
  cov_maint_clean_inval_partition :
  cover property (@(posedge clk) disable iff (!rst_n) clean_inval && partition);

  // ---------------------------------------------------------------------------
  // Completion held by marked records
  // ---------------------------------------------------------------------------
  // Drain state of the maintenance job, as the control unit codes it
  localparam logic [2:0] JOB_DRAIN = 3'd4;

  cov_completion_waits_mark :
  cover property (@(posedge clk) disable iff (!rst_n) job == JOB_DRAIN && !marks_clear);

  // ---------------------------------------------------------------------------
  // Sweeps against commits and maintenance
  // ---------------------------------------------------------------------------
  logic last_sweep;

  always_ff @(posedge clk) begin
    if (!rst_n) last_sweep <= 1'b0;
    else if (start_maint || start_sweep) last_sweep <= start_sweep;
  end

  cov_sweep_extended :
  cover property (@(posedge clk) disable iff (!rst_n) !idle && job_sweep && sweep_ask);
  cov_sweep_after_maint :
  cover property (@(posedge clk) disable iff (!rst_n) start_sweep && !last_sweep);
  cov_maint_after_sweep_pass_pending :
  cover property (@(posedge clk) disable iff (!rst_n) start_maint && last_sweep && sweep_wanted);
  cov_sweep_commit_no_pass :
  cover property (@(posedge clk) disable iff (!rst_n) !idle && job_sweep && commit_switch && !removes_strict);

  // ---------------------------------------------------------------------------
  // Shadow write while an automatic apply waits
  // ---------------------------------------------------------------------------
  cov_shadow_write_apply_ready :
  cover property (@(posedge clk) disable iff (!rst_n) commit_write && apply_valid);

endmodule

bind hw_l2_ctrl hw_l2_ctrl_cov u_ctrl_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .start_maint   (u_maint.start_maint),
    .start_sweep   (u_maint.start_sweep),
    .op            (u_maint.op_reg),
    .scope         (u_maint.scope_reg),
    .idle          (u_maint.idle),
    .job_sweep     (u_maint.job_sweep_reg),
    .job           (u_maint.job_reg),
    .marks_clear   (u_maint.marks_clear),
    .sweep_wanted  (u_maint.sweep_wanted_reg),
    .sweep_ask     (sweep_ask_reg),
    .commit_switch (commit_switch),
    .removes_strict(removes_strict),
    .commit_write  (commit_write),
    .apply_valid   (s_apply_valid)
);
