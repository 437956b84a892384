// =============================================================================
// hw_l2_bank_decide_cov.sv : cover points of the bank lookup decision
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_bank_decide_cov (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    is_lookup,
    input logic                    is_fill,
    input logic [ `HW_L2_OP_W-1:0] code,
    input logic                    mask_empty,
    input logic                    hit_valid,
    input logic                    hit_pending,
    input logic                    hit_in_mask,
    input logic                    victim_valid,
    input logic                    noinstall_valid,
    input logic                    wbb_valid,
    input logic                    wbb_full,
    input logic                    fill_has_way,
    input logic                    fill_install,
    input logic                    fill_dirty,
    input logic                    fill_clean,
    input logic                    fill_victim_push,
    input logic [`HW_L2_OUT_W-1:0] out_code,
    input logic                    alloc_valid,
    input logic                    alloc_bypass,
    input logic                    alloc_supersede,
    input logic [`HW_L2_SRC_W-1:0] alloc_source,
    input logic                    merge_valid,
    input logic                    around_push
);

  // ---------------------------------------------------------------------------
  // Decoded request and first match
  // ---------------------------------------------------------------------------
  logic lookup_read;
  logic lookup_write;
  logic move_read;
  logic move_write;
  logic at_way;
  logic at_pending;
  logic at_victim;
  logic at_noinstall;
  logic at_wbb;
  logic at_nowhere;

  assign lookup_read = is_lookup && code == `HW_L2_OP_READ;
  assign lookup_write = is_lookup && code == `HW_L2_OP_WRITE;
  assign move_read = is_lookup && code == `HW_L2_OP_MOVE_READ;
  assign move_write = is_lookup && code == `HW_L2_OP_MOVE_WRITE;
  assign at_way = hit_valid;
  assign at_pending = !hit_valid && hit_pending;
  assign at_victim = !hit_valid && !hit_pending && victim_valid;
  assign at_noinstall = !hit_valid && !hit_pending && !victim_valid && noinstall_valid;
  assign at_wbb = !hit_valid && !hit_pending && !victim_valid && !noinstall_valid && wbb_valid;
  assign at_nowhere = !hit_valid && !hit_pending && !victim_valid && !noinstall_valid && !wbb_valid;

  // ---------------------------------------------------------------------------
  // Lookup outcomes, reads and writes, in and outside the mask
  // ---------------------------------------------------------------------------
  cov_hit_read_in :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_read && out_code == `HW_L2_OUT_HIT && hit_in_mask);
  cov_hit_read_out :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_read && out_code == `HW_L2_OUT_HIT && !hit_in_mask);
  cov_hit_write_in :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_write && out_code == `HW_L2_OUT_HIT && hit_in_mask);
  cov_hit_write_out :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_write && out_code == `HW_L2_OUT_HIT && !hit_in_mask);
  cov_merge_read_in :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_read && out_code == `HW_L2_OUT_MERGE && hit_in_mask);
  cov_merge_read_out :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_read && out_code == `HW_L2_OUT_MERGE && !hit_in_mask);
  cov_merge_write_in :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_write && out_code == `HW_L2_OUT_MERGE && hit_in_mask);
  cov_merge_write_out :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_write && out_code == `HW_L2_OUT_MERGE && !hit_in_mask);
  cov_wait_read_in :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_read && out_code == `HW_L2_OUT_WAIT_MSHR && hit_in_mask);
  cov_wait_read_out :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_read && out_code == `HW_L2_OUT_WAIT_MSHR && !hit_in_mask);
  cov_wait_write_in :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_write && out_code == `HW_L2_OUT_WAIT_MSHR && hit_in_mask);
  cov_wait_write_out :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_write && out_code == `HW_L2_OUT_WAIT_MSHR && !hit_in_mask);
  cov_miss_read :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_read && alloc_valid && !mask_empty);
  cov_miss_write :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_write && alloc_valid && !mask_empty);
  cov_miss_read_empty_mask :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_read && alloc_valid && mask_empty);
  cov_miss_write_empty_mask :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_write && alloc_valid && mask_empty);
  cov_retry_read :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_read && out_code == `HW_L2_OUT_RETRY);
  cov_retry_write :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_write && out_code == `HW_L2_OUT_RETRY);

  // ---------------------------------------------------------------------------
  // Line match order, first match while a later place also holds the line
  // ---------------------------------------------------------------------------
  cov_order_way_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      is_lookup && at_way && (victim_valid || noinstall_valid || wbb_valid));
  cov_order_pending_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      is_lookup && at_pending && (victim_valid || noinstall_valid || wbb_valid));
  cov_order_victim_first :
  cover property (@(posedge clk) disable iff (!rst_n) is_lookup && at_victim && wbb_valid);
  cov_order_noinstall_first :
  cover property (@(posedge clk) disable iff (!rst_n) is_lookup && at_noinstall && wbb_valid);

  // ---------------------------------------------------------------------------
  // Write merged as a target
  // ---------------------------------------------------------------------------
  cov_write_merge_live :
  cover property (@(posedge clk) disable iff (!rst_n) (lookup_write || move_write) && at_pending && merge_valid);
  cov_write_merge_noinstall :
  cover property (@(posedge clk) disable iff (!rst_n) move_write && at_noinstall && merge_valid);

  // ---------------------------------------------------------------------------
  // Line sources of a new MSHR
  // ---------------------------------------------------------------------------
  cov_source_victim_copy :
  cover property (@(posedge clk) disable iff (!rst_n)
      (lookup_read || lookup_write) && alloc_valid && alloc_source == `HW_L2_SRC_VICTIM_COPY);
  cov_source_match_again :
  cover property (@(posedge clk) disable iff (!rst_n) (lookup_read || lookup_write) && alloc_valid && at_noinstall);
  cov_source_wbb :
  cover property (@(posedge clk) disable iff (!rst_n)
      (lookup_read || lookup_write) && alloc_valid && at_wbb && alloc_source == `HW_L2_SRC_RESOLVE);
  cov_source_memory :
  cover property (@(posedge clk) disable iff (!rst_n)
      (lookup_read || lookup_write) && alloc_valid && at_nowhere && alloc_source == `HW_L2_SRC_RESOLVE);
  cov_source_write_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup_write && alloc_valid && !alloc_bypass && alloc_source == `HW_L2_SRC_WRITE_DATA);
  cov_source_write_bypass :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup_write && alloc_valid && alloc_bypass && alloc_source == `HW_L2_SRC_WRITE_DATA);

  // ---------------------------------------------------------------------------
  // Supersede
  // ---------------------------------------------------------------------------
  cov_supersede_pending :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_valid && alloc_supersede);

  // ---------------------------------------------------------------------------
  // Released data movement, line found against read and write
  // ---------------------------------------------------------------------------
  cov_released_read_way :
  cover property (@(posedge clk) disable iff (!rst_n) move_read && at_way);
  cov_released_write_way :
  cover property (@(posedge clk) disable iff (!rst_n) move_write && at_way);
  cov_released_read_pending :
  cover property (@(posedge clk) disable iff (!rst_n) move_read && at_pending);
  cov_released_write_pending :
  cover property (@(posedge clk) disable iff (!rst_n) move_write && at_pending);
  cov_released_read_victim :
  cover property (@(posedge clk) disable iff (!rst_n) move_read && at_victim);
  cov_released_write_victim :
  cover property (@(posedge clk) disable iff (!rst_n) move_write && at_victim);
  cov_released_read_noinstall :
  cover property (@(posedge clk) disable iff (!rst_n) move_read && at_noinstall);
  cov_released_write_noinstall :
  cover property (@(posedge clk) disable iff (!rst_n) move_write && at_noinstall);
  cov_released_read_wbb_full :
  cover property (@(posedge clk) disable iff (!rst_n) move_read && at_wbb && wbb_full);
  cov_released_write_wbb_full :
  cover property (@(posedge clk) disable iff (!rst_n) move_write && at_wbb && wbb_full);
  cov_released_read_wbb_partial :
  cover property (@(posedge clk) disable iff (!rst_n) move_read && at_wbb && !wbb_full);
  cov_released_write_wbb_partial :
  cover property (@(posedge clk) disable iff (!rst_n) move_write && at_wbb && !wbb_full);
  cov_released_read_nowhere :
  cover property (@(posedge clk) disable iff (!rst_n) move_read && at_nowhere && alloc_valid);
  cov_released_write_around :
  cover property (@(posedge clk) disable iff (!rst_n) move_write && at_nowhere && around_push);

  // ---------------------------------------------------------------------------
  // Fill cases
  // ---------------------------------------------------------------------------
  cov_fill_install_clean :
  cover property (@(posedge clk) disable iff (!rst_n) is_fill && fill_install && !(fill_dirty && !fill_clean));
  cov_fill_install_dirty :
  cover property (@(posedge clk) disable iff (!rst_n) is_fill && fill_install && fill_dirty && !fill_clean);
  cov_fill_install_dirty_cleaned :
  cover property (@(posedge clk) disable iff (!rst_n) is_fill && fill_install && fill_dirty && fill_clean);
  cov_fill_noinstall_way :
  cover property (@(posedge clk) disable iff (!rst_n) is_fill && fill_has_way && !fill_install);
  cov_fill_noinstall_dirty :
  cover property (@(posedge clk) disable iff (!rst_n) is_fill && !fill_install && fill_dirty);
  cov_fill_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) is_fill && !fill_has_way);
  cov_fill_victim_push :
  cover property (@(posedge clk) disable iff (!rst_n) is_fill && fill_victim_push);

endmodule

bind hw_l2_bank_back hw_l2_bank_decide_cov u_decide_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .is_lookup       (u_decide.is_lookup),
    .is_fill         (u_decide.is_fill),
    .code            (u_decide.code),
    .mask_empty      (u_decide.mask_empty),
    .hit_valid       (u_decide.hit_valid),
    .hit_pending     (u_decide.hit_pending),
    .hit_in_mask     (u_decide.hit_in_mask),
    .victim_valid    (u_decide.victim_valid),
    .noinstall_valid (u_decide.noinstall_valid),
    .wbb_valid       (u_decide.wbb_valid),
    .wbb_full        (u_decide.wbb_full),
    .fill_has_way    (u_decide.fill_has_way),
    .fill_install    (u_decide.fill_install),
    .fill_dirty      (u_decide.fill_dirty),
    .fill_clean      (u_decide.fill_clean),
    .fill_victim_push(u_decide.fill_victim_push),
    .out_code        (u_decide.out_code),
    .alloc_valid     (u_decide.alloc_valid),
    .alloc_bypass    (u_decide.alloc_bypass),
    .alloc_supersede (u_decide.alloc_supersede),
    .alloc_source    (u_decide.alloc_source),
    .merge_valid     (u_decide.merge_valid),
    .around_push     (u_decide.around_push)
);
