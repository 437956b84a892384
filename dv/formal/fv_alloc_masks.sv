// =============================================================================
// fv_alloc_masks.sv : allocator result masks are disjoint
// =============================================================================

`include "hw_l2_defs.vh"

module fv_alloc_masks #(
    parameter int NUM_WAYS       = 4,
    parameter int NUM_PARTITIONS = 4,
    parameter int PART_W         = `HW_L2_PART_W,
    parameter int COUNT_W        = `HW_L2_COUNT_W,
    parameter int GROUPS         = `HW_L2_NUM_GROUPS,
    parameter int HIT_W          = 32
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               s_act_valid,
    input logic [                 PART_W-1:0] s_act_partition,
    input logic                               s_snap_valid,
    input logic [  GROUPS*NUM_WAYS*HIT_W-1:0] s_snap_hits,
    input logic [                 GROUPS-1:0] s_snap_enable,
    input logic [          GROUPS*PART_W-1:0] s_snap_partition,
    input logic [NUM_WAYS*NUM_PARTITIONS-1:0] cfg_part_mask,
    input logic [ COUNT_W*NUM_PARTITIONS-1:0] cfg_floor,
    input logic [ COUNT_W*NUM_PARTITIONS-1:0] cfg_ceiling,
    input logic                               cfg_alloc_enable,
    input logic                               cfg_alloc_mode,
    input logic [                       31:0] cfg_epoch_length,
    input logic                               s_epoch_restart,
    input logic                               m_apply_ready
);

  logic                               m_epoch_valid;
  logic                               m_run_start;
  logic                               m_run_done;
  logic                               m_run_infeasible;
  logic                               m_running;
  logic [NUM_WAYS*NUM_PARTITIONS-1:0] m_result_mask;
  logic                               m_apply_valid;

  hw_l2_alloc #(
      .NUM_WAYS      (NUM_WAYS),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .HIT_W         (HIT_W)
  ) u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_act_valid     (s_act_valid),
      .s_act_partition (s_act_partition),
      .m_epoch_valid   (m_epoch_valid),
      .s_snap_valid    (s_snap_valid),
      .s_snap_hits     (s_snap_hits),
      .s_snap_enable   (s_snap_enable),
      .s_snap_partition(s_snap_partition),
      .cfg_part_mask   (cfg_part_mask),
      .cfg_floor       (cfg_floor),
      .cfg_ceiling     (cfg_ceiling),
      .cfg_alloc_enable(cfg_alloc_enable),
      .cfg_alloc_mode  (cfg_alloc_mode),
      .cfg_epoch_length(cfg_epoch_length),
      .s_epoch_restart (s_epoch_restart),
      .m_run_start     (m_run_start),
      .m_run_done      (m_run_done),
      .m_run_infeasible(m_run_infeasible),
      .m_running       (m_running),
      .m_result_mask   (m_result_mask),
      .m_apply_valid   (m_apply_valid),
      .m_apply_ready   (m_apply_ready)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  logic live = 1'b0;
  always_ff @(posedge clk) live <= started && rst_n;

  // ===========================================================================
  // Property
  // ===========================================================================
  function automatic logic overlapping(logic [NUM_WAYS*NUM_PARTITIONS-1:0] masks);
    logic [NUM_WAYS-1:0] seen;
    seen = '0;
    overlapping = 1'b0;
    for (int part = 0; part < NUM_PARTITIONS; part++) begin
      if ((seen & masks[part*NUM_WAYS+:NUM_WAYS]) != '0) overlapping = 1'b1;
      seen |= masks[part*NUM_WAYS+:NUM_WAYS];
    end
  endfunction

  always_ff @(posedge clk)
    if (started && rst_n && m_run_done && !m_run_infeasible)
      a_result_disjoint : assert (!overlapping(m_result_mask));

  // Reach a result that splits the ways over every partition
  always_ff @(posedge clk)
    if (started && rst_n)
      c_result_split :
      cover (m_run_done && !m_run_infeasible && m_result_mask[0+:NUM_WAYS] != '0 &&
             m_result_mask[NUM_WAYS+:NUM_WAYS] != '0 &&
             m_result_mask[2*NUM_WAYS+:NUM_WAYS] != '0 &&
             m_result_mask[3*NUM_WAYS+:NUM_WAYS] != '0);

endmodule
