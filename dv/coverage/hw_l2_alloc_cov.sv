// =============================================================================
// hw_l2_alloc_cov.sv : cover points of allocator runs and applies
// =============================================================================

module hw_l2_alloc_cov #(
    parameter integer NUM_WAYS       = 16,
    parameter integer NUM_PARTITIONS = 64
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               load,
    input logic                               copy,
    input logic [NUM_WAYS*NUM_PARTITIONS-1:0] old_masks,
    input logic [NUM_WAYS*NUM_PARTITIONS-1:0] new_masks,
    input logic                               apply_valid,
    input logic                               apply_ready
);

  // ---------------------------------------------------------------------------
  // Old masks sharing a way, and ways left to no one
  // ---------------------------------------------------------------------------
  logic [NUM_WAYS-1:0] old_seen;
  logic [NUM_WAYS-1:0] old_shared;
  logic [NUM_WAYS-1:0] given;

  always_comb begin
    old_seen   = '0;
    old_shared = '0;
    given      = '0;
    for (int part = 0; part < NUM_PARTITIONS; part++) begin
      old_shared |= old_seen & old_masks[part*NUM_WAYS+:NUM_WAYS];
      old_seen |= old_masks[part*NUM_WAYS+:NUM_WAYS];
      given |= new_masks[part*NUM_WAYS+:NUM_WAYS];
    end
  end

  cov_alloc_old_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) load && (|old_shared));
  cov_alloc_way_unassigned :
  cover property (@(posedge clk) disable iff (!rst_n) copy && !(&given));

  // ---------------------------------------------------------------------------
  // Waiting apply replaced by the result of a newer run
  // ---------------------------------------------------------------------------
  cov_alloc_apply_replaced :
  cover property (@(posedge clk) disable iff (!rst_n) copy && apply_valid && !apply_ready);

endmodule

bind hw_l2_alloc hw_l2_alloc_cov #(
    .NUM_WAYS      (NUM_WAYS),
    .NUM_PARTITIONS(NUM_PARTITIONS)
) u_alloc_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .load       (state_reg[S_LOAD]),
    .copy       (state_reg[S_COPY]),
    .old_masks  (cfg_part_mask),
    .new_masks  (mask_rows_reg),
    .apply_valid(m_apply_valid),
    .apply_ready(m_apply_ready)
);
