// =============================================================================
// tb_top_bind.sv : bank checkers bound into every bank
// =============================================================================

// Set, tag and way fields are widened to the checkers' fixed port widths
bind hw_l2_bank hw_l2_placement_chk #(
    .BANK_INDEX    (BANK_INDEX),
    .NUM_WAYS      (NUM_WAYS),
    .SETS_PER_BANK (SETS_PER_BANK),
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .MSHRS_PER_BANK(MSHRS_PER_BANK)
) u_placement_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg_part_mask        (cfg_part_mask),
    .m_alloc_valid        (m_alloc_valid),
    .m_alloc_mshr         (m_alloc_mshr),
    .m_alloc_partition    (m_alloc_partition),
    .m_alloc_set          (16'(m_alloc_set)),
    .m_alloc_tag          (48'(m_alloc_tag)),
    .m_alloc_bypass       (m_alloc_bypass),
    .m_alloc_way          (5'(m_alloc_way)),
    .m_alloc_supersede    (m_alloc_supersede),
    .m_alloc_victim_valid (m_alloc_victim_valid),
    .m_alloc_victim_tag   (48'(m_alloc_victim_tag)),
    .s_fill_op_valid      (s_fill_op_valid),
    .s_fill_op_ready      (s_fill_op_ready),
    .s_fill_op_mshr       (s_fill_op_mshr),
    .s_fill_op_set        (16'(s_fill_op_set)),
    .s_fill_op_tag        (48'(s_fill_op_tag)),
    .s_fill_op_partition  (s_fill_op_partition),
    .s_fill_op_has_way    (s_fill_op_has_way),
    .s_fill_op_way        (5'(s_fill_op_way)),
    .s_fill_op_error      (s_fill_op_error),
    .m_fill_done_valid    (m_fill_done_valid),
    .m_fill_done_mshr     (m_fill_done_mshr),
    .m_fill_done_installed(m_fill_done_installed),
    .m_occ_valid          (m_occ_valid),
    .m_occ_old_valid      (m_occ_old_valid),
    .m_occ_old_owner      (m_occ_old_owner),
    .m_occ_new_valid      (m_occ_new_valid)
);

bind hw_l2_bank hw_l2_occupancy_chk #(
    .NUM_WAYS      (NUM_WAYS),
    .SETS_PER_BANK (SETS_PER_BANK),
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .MSHRS_PER_BANK(MSHRS_PER_BANK)
) u_occupancy_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .m_alloc_valid        (m_alloc_valid),
    .m_alloc_mshr         (m_alloc_mshr),
    .m_alloc_partition    (m_alloc_partition),
    .m_alloc_set          (16'(m_alloc_set)),
    .m_alloc_bypass       (m_alloc_bypass),
    .m_alloc_way          (5'(m_alloc_way)),
    .m_fill_done_valid    (m_fill_done_valid),
    .m_fill_done_mshr     (m_fill_done_mshr),
    .m_fill_done_installed(m_fill_done_installed),
    .m_occ_valid          (m_occ_valid),
    .m_occ_old_valid      (m_occ_old_valid),
    .m_occ_old_owner      (m_occ_old_owner),
    .m_occ_new_valid      (m_occ_new_valid),
    .m_occ_new_owner      (m_occ_new_owner)
);

bind hw_l2_bank tb_top_inject #(.BANK_INDEX(BANK_INDEX)) u_inject (.clk(clk));
