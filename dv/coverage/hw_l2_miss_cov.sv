// =============================================================================
// hw_l2_miss_cov.sv : cover points of MSHRs, targets and the WBB
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_miss_cov #(
    parameter integer MSHRS      = 16,
    parameter integer TARGETS    = 4,
    parameter integer ENTRIES    = 16,
    parameter integer MSHR_BITS  = $clog2(MSHRS),
    parameter integer ENTRY_BITS = $clog2(ENTRIES)
) (
    input logic                     clk,
    input logic                     rst_n,
    // MSHR allocation and resolver
    input logic                     alloc_valid,
    input logic [    MSHR_BITS-1:0] alloc_mshr,
    input logic                     alloc_supersede,
    input logic [ `HW_L2_SRC_W-1:0] alloc_source,
    input logic [    MSHR_BITS-1:0] alloc_copy_mshr,
    input logic [        MSHRS-1:0] super_select,
    input logic [        MSHRS-1:0] target_free,
    input logic [        MSHRS-1:0] vic_dirty,
    input logic [        MSHRS-1:0] vic_mark,
    input logic                     super_hands_victim,
    input logic [    MSHR_BITS-1:0] super_index,
    input logic                     resolve_valid,
    input logic [        MSHRS-1:0] resolve_newest,
    input logic [        MSHRS-1:0] no_source,
    input logic [    MSHR_BITS-1:0] resolve_index,
    input logic                     resolve_hit,
    input logic                     resolve_full,
    input logic [   ENTRY_BITS-1:0] resolve_entry,
    // Targets
    input logic [MSHRS*TARGETS-1:0] slot_valid,
    input logic [MSHRS*TARGETS-1:0] slot_write,
    input logic [        MSHRS-1:0] error,
    input logic                     take_write,
    input logic [    MSHR_BITS-1:0] request_mshr,
    // Write-back buffer
    input logic [      2*MSHRS-1:0] fill_request,
    input logic                     fill_grant,
    input logic                     push_new,
    input logic [      ENTRIES-1:0] push_match,
    input logic                     cam_valid,
    input logic [      ENTRIES-1:0] cam_match,
    input logic                     wait_valid,
    input logic                     wait_retry,
    input logic [   ENTRY_BITS-1:0] wait_entry,
    input logic                     done_valid,
    input logic [   ENTRY_BITS-1:0] done_entry
);

  // ---------------------------------------------------------------------------
  // Supersede history
  // ---------------------------------------------------------------------------
  // An MSHR that took its way from a pending one is remembered until it is
  // allocated again, so a second supersede of the way can be seen.
  logic [MSHRS-1:0] superseder;
  logic             super_any;
  logic             super_of_superseder;
  logic             super_of_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      superseder <= '0;
    end else if (alloc_valid) begin
      superseder[alloc_mshr] <= alloc_supersede;
    end
  end

  assign super_any = |super_select;
  assign super_of_superseder = |(super_select & superseder);
  assign super_of_full = |(super_select & ~target_free);

  // ---------------------------------------------------------------------------
  // Target lists
  // ---------------------------------------------------------------------------
  logic [MSHRS-1:0] full_mixed;
  logic [MSHRS-1:0] error_with_write;

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      full_mixed[mshr] = (&slot_valid[mshr*TARGETS+:TARGETS]) &&
          (|(slot_valid[mshr*TARGETS+:TARGETS] & slot_write[mshr*TARGETS+:TARGETS])) &&
          (|(slot_valid[mshr*TARGETS+:TARGETS] & ~slot_write[mshr*TARGETS+:TARGETS]));
      error_with_write[mshr] = error[mshr] &&
          (|(slot_valid[mshr*TARGETS+:TARGETS] & slot_write[mshr*TARGETS+:TARGETS]));
    end
  end

  // ---------------------------------------------------------------------------
  // Line sources after the first match
  // ---------------------------------------------------------------------------
  logic resolve_found;

  assign resolve_found = resolve_valid && !(|resolve_newest) && !no_source[resolve_index];

  cov_source_rematch_noinstall :
  cover property (@(posedge clk) disable iff (!rst_n) resolve_valid && (|resolve_newest));
  cov_source_memory_after_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) resolve_found && resolve_hit && !resolve_full);
  cov_source_wbb_copy :
  cover property (@(posedge clk) disable iff (!rst_n) resolve_found && resolve_hit && resolve_full);

  // ---------------------------------------------------------------------------
  // Target lists full and failed reads
  // ---------------------------------------------------------------------------
  cov_targets_full_mixed :
  cover property (@(posedge clk) disable iff (!rst_n) |full_mixed);
  cov_write_target_failed_read :
  cover property (@(posedge clk) disable iff (!rst_n) take_write && error[request_mshr]);
  cov_memory_error_waiting_write :
  cover property (@(posedge clk) disable iff (!rst_n) |error_with_write);

  // ---------------------------------------------------------------------------
  // Supersede
  // ---------------------------------------------------------------------------
  cov_supersede_superseded_way :
  cover property (@(posedge clk) disable iff (!rst_n) super_of_superseder);
  cov_supersede_full_targets :
  cover property (@(posedge clk) disable iff (!rst_n) super_any && super_of_full);

  // ---------------------------------------------------------------------------
  // Victim copies
  // ---------------------------------------------------------------------------
  cov_victim_copy_clean :
  cover property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_source == `HW_L2_SRC_VICTIM_COPY && !vic_dirty[alloc_copy_mshr]);
  cov_victim_copy_dirty :
  cover property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_source == `HW_L2_SRC_VICTIM_COPY && vic_dirty[alloc_copy_mshr]);

  // ---------------------------------------------------------------------------
  // Completion marks handed to a new MSHR
  // ---------------------------------------------------------------------------
  cov_mark_moved_by_supersede :
  cover property (@(posedge clk) disable iff (!rst_n) super_hands_victim && vic_mark[super_index]);
  cov_mark_moved_by_copy :
  cover property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_source == `HW_L2_SRC_VICTIM_COPY && vic_mark[alloc_copy_mshr]);

  // ---------------------------------------------------------------------------
  // Write-back buffer
  // ---------------------------------------------------------------------------
  cov_fill_waits_for_wbb :
  cover property (@(posedge clk) disable iff (!rst_n) (|fill_request) && !fill_grant);
  cov_wbb_newer_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      push_new && |(push_match & ~(done_valid ? (ENTRIES'(1) << done_entry) : '0)));
  cov_wbb_b_at_match :
  cover property (@(posedge clk) disable iff (!rst_n) cam_valid && done_valid && cam_match[done_entry]);
  cov_wbb_b_at_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      wait_valid && !wait_retry && done_valid && (done_entry == wait_entry));
  cov_wbb_b_at_copy :
  cover property (@(posedge clk) disable iff (!rst_n)
      resolve_found && resolve_hit && resolve_full && done_valid && (done_entry == resolve_entry));
  cov_wbb_b_at_memory_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      resolve_found && resolve_hit && !resolve_full && done_valid && (done_entry == resolve_entry));

endmodule

bind hw_l2_miss hw_l2_miss_cov #(
    .MSHRS  (MSHRS),
    .TARGETS(MSHR_TARGETS),
    .ENTRIES(WBB_ENTRIES)
) u_miss_cov (
    .clk               (clk),
    .rst_n             (rst_n),
    .alloc_valid       (u_mshr.alloc_valid),
    .alloc_mshr        (u_mshr.alloc_mshr),
    .alloc_supersede   (u_mshr.alloc_supersede),
    .alloc_source      (u_mshr.alloc_source),
    .alloc_copy_mshr   (u_mshr.alloc_copy_mshr),
    .super_select      (u_mshr.super_select),
    .target_free       (u_mshr.target_free),
    .vic_dirty         (u_mshr.vic_dirty_reg),
    .vic_mark          (u_mshr.vic_mark_reg),
    .super_hands_victim(u_mshr.super_hands_victim),
    .super_index       (u_mshr.super_index),
    .resolve_valid     (u_mshr.resolve_valid),
    .resolve_newest    (u_mshr.resolve_newest),
    .no_source         (u_mshr.no_source_reg),
    .resolve_index     (u_mshr.resolve_index),
    .resolve_hit       (u_mshr.resolve_hit),
    .resolve_full      (u_mshr.resolve_full),
    .resolve_entry     (u_mshr.resolve_entry),
    .slot_valid        (u_target.valid_reg),
    .slot_write        (u_target.write_reg),
    .error             (u_target.error),
    .take_write        (u_target.take_write),
    .request_mshr      (u_target.request_mshr_reg),
    .fill_request      (u_wbb.fill_request),
    .fill_grant        (u_wbb.fill_grant),
    .push_new          (|u_wbb.push_onehot),
    .push_match        (u_wbb.push_match),
    .cam_valid         (u_wbb.cam_valid),
    .cam_match         (u_wbb.cam_match),
    .wait_valid        (u_wbb.wait_valid),
    .wait_retry        (u_wbb.wait_retry),
    .wait_entry        (u_wbb.wait_entry),
    .done_valid        (u_wbb.done_valid),
    .done_entry        (u_wbb.done_entry)
);
