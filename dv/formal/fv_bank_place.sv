// =============================================================================
// fv_bank_place.sv : bank installs only in the owner's live mask
// =============================================================================

module fv_bank_place #(
    parameter int NUM_WAYS       = 4,
    parameter int NUM_PARTITIONS = 4,
    parameter int PART_W         = 6,
    parameter int ENT_W          = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [NUM_WAYS*NUM_PARTITIONS-1:0] cfg_part_mask,
    input logic                               commit_hold,
    input logic                               commit_drained,
    input logic [         NUM_WAYS*ENT_W-1:0] tag_new,
    input logic [         NUM_WAYS*ENT_W-1:0] tag_old,
    input logic                               occ_valid,
    input logic                               occ_old_valid,
    input logic                               occ_new_valid,
    input logic [                 PART_W-1:0] occ_new_owner
);

  // ===========================================================================
  // Reset and mask commits
  // ===========================================================================
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Masks switch only in the cycle after a drained hold, as the control unit
  // does it
  logic [NUM_WAYS*NUM_PARTITIONS-1:0] mask_reg;
  logic                               switch_reg;
  always_ff @(posedge clk) begin
    mask_reg   <= cfg_part_mask;
    switch_reg <= commit_hold && commit_drained;
  end
  always_comb if (started && !switch_reg) assume (cfg_part_mask == mask_reg);

  // ===========================================================================
  // Property
  // ===========================================================================
  logic install_in_mask;
  always_comb begin
    install_in_mask = 1'b1;
    for (int w = 0; w < NUM_WAYS; w++)
    if (tag_new[w*ENT_W+:ENT_W] != tag_old[w*ENT_W+:ENT_W] &&
          !cfg_part_mask[occ_new_owner*NUM_WAYS+w])
      install_in_mask = 1'b0;
  end

  always_ff @(posedge clk)
    if (started && rst_n && occ_valid && occ_new_valid && !occ_old_valid)
      a_install_in_mask : assert (install_in_mask && occ_new_owner < NUM_PARTITIONS);

  always_ff @(posedge clk)
    if (started && rst_n)
      c_install : cover (occ_valid && occ_new_valid && !occ_old_valid && occ_new_owner == 3);

endmodule

bind hw_l2_bank fv_bank_place #(
    .NUM_WAYS      (NUM_WAYS),
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .PART_W        (PART_W),
    .ENT_W         (TAG_W + 2 + ((NUM_PARTITIONS > 1) ? $clog2(NUM_PARTITIONS) : 1))
) u_fv_bank_place (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_part_mask (cfg_part_mask),
    .commit_hold   (s_commit_hold),
    .commit_drained(s_commit_drained),
    .tag_new       (u_front.u_tag_ram.wdata),
    .tag_old       (u_front.u_tag_ram.mem[u_front.u_tag_ram.addr]),
    .occ_valid     (m_occ_valid),
    .occ_old_valid (m_occ_old_valid),
    .occ_new_valid (m_occ_new_valid),
    .occ_new_owner (m_occ_new_owner)
);
