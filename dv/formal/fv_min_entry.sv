// =============================================================================
// fv_min_entry.sv : reserved-minimum bound over admission and one bank
// =============================================================================

`include "hw_l2_defs.vh"

module fv_min_entry #(
    parameter int NUM_WAYS       = 4,
    parameter int SETS_PER_BANK  = 4,
    parameter int NUM_PARTITIONS = 4,
    parameter int MSHRS_PER_BANK = 4,
    parameter int MSHR_TARGETS   = 2,
    parameter int WBB_ENTRIES    = 4,
    parameter int REQ_ENTRIES    = 8,
    parameter int ADDR_WIDTH     = 40,
    // Derived widths
    parameter int LINE_W         = ADDR_WIDTH - `HW_L2_OFFSET_W,
    parameter int SET_W          = $clog2(SETS_PER_BANK),
    parameter int TAG_W          = LINE_W - SET_W,
    parameter int ENTRY_W        = $clog2(REQ_ENTRIES),
    parameter int WAY_W          = $clog2(NUM_WAYS),
    parameter int PART_W         = `HW_L2_PART_W,
    parameter int INDEX_W        = `HW_L2_M_INDEX_W,
    parameter int COUNT_W        = `HW_L2_COUNT_W,
    parameter int WIN_SLOTS      = `HW_L2_WIN_SLOTS,
    parameter int DATA_W         = `HW_L2_S_DATA_W,
    parameter int STRB_W         = `HW_L2_S_STRB_W,
    parameter int ID_W           = `HW_L2_S_ID_W,
    parameter int INDEX_BITS     = $clog2(NUM_PARTITIONS)
) (
    input logic                               clk,
    // Requests and completions of ingress
    input logic                               req_valid,
    input logic [                ENTRY_W-1:0] req_entry,
    input logic                               req_write,
    input logic [                 PART_W-1:0] req_partition,
    input logic [                   ID_W-1:0] req_id,
    input logic [                  SET_W-1:0] req_set,
    input logic [                  TAG_W-1:0] req_tag,
    input logic                               wdata_valid,
    input logic [                ENTRY_W-1:0] wdata_entry,
    input logic [                 DATA_W-1:0] wdb_rd_data,
    input logic [                 STRB_W-1:0] wdb_rd_strb,
    input logic                               rsp_ready,
    // Configuration, held after reset
    input logic [         NUM_PARTITIONS-1:0] cfg_latency_class,
    input logic [       NUM_PARTITIONS*4-1:0] cfg_weight,
    input logic [ NUM_PARTITIONS*COUNT_W-1:0] cfg_mshr_min,
    input logic [ NUM_PARTITIONS*COUNT_W-1:0] cfg_mshr_max,
    input logic [NUM_WAYS*NUM_PARTITIONS-1:0] cfg_part_mask,
    input logic [         NUM_PARTITIONS-1:0] cfg_strict,
    input logic [         NUM_PARTITIONS-1:0] share_hold,
    // Walker and mask commit
    input logic                               walk_valid,
    input logic [                  SET_W-1:0] walk_set,
    input logic [      `HW_L2_MAINT_OP_W-1:0] walk_op,
    input logic [         `HW_L2_SCOPE_W-1:0] walk_rule,
    input logic [                  WAY_W-1:0] walk_way,
    input logic [                 LINE_W-1:0] walk_base,
    input logic [                 LINE_W-1:0] walk_limit,
    input logic [                 PART_W-1:0] walk_partition,
    input logic                               commit_hold,
    // Memory port
    input logic                               rd_issue_valid,
    input logic [                INDEX_W-1:0] rd_issue_mshr,
    input logic                               wr_issue_valid,
    input logic [                INDEX_W-1:0] wr_issue_entry,
    input logic                               fill_valid,
    input logic [                INDEX_W-1:0] fill_mshr,
    input logic                               fill_beat,
    input logic [        `HW_L2_M_DATA_W-1:0] fill_data,
    input logic [                        1:0] fill_resp,
    input logic                               wr_done_valid,
    input logic [                INDEX_W-1:0] wr_done_entry,
    input logic [                        1:0] wr_done_resp,
    // Choice of the watched request
    input logic                               watch_pick
);

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic started = 1'b0;
  logic rst_n = 1'b0;
  always_ff @(posedge clk) begin
    started <= 1'b1;
    rst_n   <= started;
  end

  // ===========================================================================
  // Units
  // ===========================================================================
  localparam int OP_W = `HW_L2_OP_W;
  localparam int OUT_W = `HW_L2_OUT_W;

  logic                       op_valid;
  logic                       op_ready;
  logic [        ENTRY_W-1:0] op_entry;
  logic [           OP_W-1:0] op_code;
  logic [         PART_W-1:0] op_partition;
  logic [          SET_W-1:0] op_set;
  logic [          TAG_W-1:0] op_tag;
  logic                       op_grant;
  logic                       op_latency;
  logic                       op_urgent;
  logic                       out_valid;
  logic [        ENTRY_W-1:0] out_entry;
  logic [          OUT_W-1:0] out_code;
  logic [        INDEX_W-1:0] out_index;
  logic [      WIN_SLOTS-1:0] window_valid;
  logic [WIN_SLOTS*SET_W-1:0] window_set;
  logic                       free_valid;
  logic [         PART_W-1:0] free_partition;
  logic [        INDEX_W-1:0] free_mshr;
  logic [ NUM_PARTITIONS-1:0] port_waiting;
  logic                       wbb_free;
  logic                       wake_valid;
  logic [         PART_W-1:0] wake_partition;
  logic                       release_mshr_valid;
  logic [        INDEX_W-1:0] release_mshr;
  logic                       release_wbb_valid;
  logic [        INDEX_W-1:0] release_wbb;
  logic                       wdb_rd_en;
  logic [        ENTRY_W-1:0] wdb_rd_entry;
  logic                       done_valid;
  logic [        ENTRY_W-1:0] done_entry;
  logic                       bank_init_done;
  logic                       rsp_valid;
  logic [        ENTRY_W-1:0] rsp_entry;
  logic                       alloc_valid;
  logic [        ENTRY_W-1:0] alloc_entry;
  logic                       walk_ready;
  logic                       walk_done_valid;
  logic                       commit_drained;
  logic [ MSHRS_PER_BANK-1:0] rd_pending;
  logic [    WBB_ENTRIES-1:0] wr_pending;

  hw_l2_admit #(
      .NUM_BANKS     (1),
      .NUM_WAYS      (NUM_WAYS),
      .WBB_ENTRIES   (WBB_ENTRIES),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .REQ_ENTRIES   (REQ_ENTRIES),
      .ADDR_WIDTH    (ADDR_WIDTH)
  ) u_admit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_req_valid         (req_valid),
      .s_req_entry         (req_entry),
      .s_req_write         (req_write),
      .s_req_partition     (req_partition),
      .s_req_id            (req_id),
      .s_req_line          ({req_tag, req_set}),
      .s_req_bank          (1'b0),
      .s_req_set           (req_set),
      .s_req_tag           (req_tag),
      .s_wdata_valid       (wdata_valid),
      .s_wdata_entry       (wdata_entry),
      .m_wdb_rd_en         (wdb_rd_en),
      .m_wdb_rd_entry      (wdb_rd_entry),
      .s_done_valid        (done_valid),
      .s_done_entry        (done_entry),
      .m_op_valid          (op_valid),
      .m_op_ready          (op_ready),
      .m_op_entry          (op_entry),
      .m_op_code           (op_code),
      .m_op_partition      (op_partition),
      .m_op_set            (op_set),
      .m_op_tag            (op_tag),
      .m_op_grant          (op_grant),
      .m_op_latency        (op_latency),
      .m_op_urgent         (op_urgent),
      .s_out_valid         (out_valid),
      .s_out_entry         (out_entry),
      .s_out_code          (out_code),
      .s_out_index         (out_index),
      .s_window_valid      (window_valid),
      .s_window_set        (window_set),
      .s_free_valid        (free_valid),
      .s_free_partition    (free_partition),
      .s_free_mshr         (free_mshr),
      .s_port_waiting      (port_waiting),
      .s_wbb_free          (wbb_free),
      .s_wake_valid        (wake_valid),
      .s_wake_partition    (wake_partition),
      .s_release_mshr_valid(release_mshr_valid),
      .s_release_mshr      (release_mshr),
      .s_release_wbb_valid (release_wbb_valid),
      .s_release_wbb       (release_wbb),
      .cfg_latency_class   (cfg_latency_class),
      .cfg_weight          (cfg_weight),
      .cfg_mshr_min        (cfg_mshr_min),
      .cfg_mshr_max        (cfg_mshr_max),
      .cfg_init_done       (bank_init_done)
  );

  // Bank and miss unit, wired as in the top
  logic                       cam_valid;
  logic [          SET_W-1:0] cam_set;
  logic [          TAG_W-1:0] cam_tag;
  logic [         PART_W-1:0] cam_partition;
  logic                       cam_wbb_need;
  logic                       cam_mark;
  logic                       cam_mark_clean;
  logic                       cam_live_valid;
  logic [        INDEX_W-1:0] cam_live_mshr;
  logic                       cam_live_target_free;
  logic                       cam_noinstall_valid;
  logic [        INDEX_W-1:0] cam_noinstall_mshr;
  logic                       cam_noinstall_target_free;
  logic                       cam_victim_valid;
  logic [        INDEX_W-1:0] cam_victim_mshr;
  logic [          WAY_W-1:0] cam_victim_way;
  logic                       cam_wbb_valid;
  logic [        INDEX_W-1:0] cam_wbb_entry;
  logic                       cam_wbb_full;
  logic                       cam_wbb_granted;
  logic                       next_mshr_valid;
  logic [        INDEX_W-1:0] next_mshr;
  logic [        INDEX_W-1:0] alloc_mshr;
  logic                       alloc_write;
  logic                       alloc_latency;
  logic [         PART_W-1:0] alloc_partition;
  logic [          SET_W-1:0] alloc_set;
  logic [          TAG_W-1:0] alloc_tag;
  logic                       alloc_bypass;
  logic [          WAY_W-1:0] alloc_way;
  logic                       alloc_supersede;
  logic                       alloc_victim_valid;
  logic [          TAG_W-1:0] alloc_victim_tag;
  logic                       alloc_victim_dirty;
  logic [   `HW_L2_SRC_W-1:0] alloc_source;
  logic [        INDEX_W-1:0] alloc_copy_mshr;
  logic [         DATA_W-1:0] alloc_wdata;
  logic [         STRB_W-1:0] alloc_wstrb;
  logic                       merge_valid;
  logic [        INDEX_W-1:0] merge_mshr;
  logic [        ENTRY_W-1:0] merge_entry;
  logic                       merge_latency;
  logic                       merge_write;
  logic [         DATA_W-1:0] merge_wdata;
  logic [         STRB_W-1:0] merge_wstrb;
  logic                       victim_dirty_valid;
  logic [        INDEX_W-1:0] victim_dirty_mshr;
  logic                       wbb_wait_valid;
  logic                       wbb_wait_retry;
  logic [        INDEX_W-1:0] wbb_wait_entry;
  logic [         PART_W-1:0] wbb_wait_partition;
  logic                       copy_valid;
  logic [        INDEX_W-1:0] copy_mshr;
  logic [         DATA_W-1:0] copy_data;
  logic [`HW_L2_POISON_W-1:0] copy_poison;
  logic                       forward_valid;
  logic [        INDEX_W-1:0] forward_entry;
  logic [         DATA_W-1:0] forward_data;
  logic [`HW_L2_POISON_W-1:0] forward_poison;
  logic                       fill_op_valid;
  logic                       fill_op_ready;
  logic [        INDEX_W-1:0] fill_op_mshr;
  logic [          SET_W-1:0] fill_op_set;
  logic [          TAG_W-1:0] fill_op_tag;
  logic [         PART_W-1:0] fill_op_partition;
  logic                       fill_op_has_way;
  logic [          WAY_W-1:0] fill_op_way;
  logic                       fill_op_error;
  logic                       fill_op_dirty;
  logic                       fill_op_clean;
  logic                       fill_op_victim_valid;
  logic [          TAG_W-1:0] fill_op_victim_tag;
  logic                       fill_op_victim_dirty;
  logic [         DATA_W-1:0] fill_op_data;
  logic [`HW_L2_POISON_W-1:0] fill_op_poison;
  logic                       fill_done_valid;
  logic [        INDEX_W-1:0] fill_done_mshr;
  logic                       fill_done_installed;
  logic                       wbb_push_valid;
  logic [  `HW_L2_PUSH_W-1:0] wbb_push_kind;
  logic [        INDEX_W-1:0] wbb_push_mshr;
  logic [          SET_W-1:0] wbb_push_set;
  logic [          TAG_W-1:0] wbb_push_tag;
  logic [         PART_W-1:0] wbb_push_partition;
  logic [         DATA_W-1:0] wbb_push_data;
  logic [         STRB_W-1:0] wbb_push_strb;
  logic [`HW_L2_POISON_W-1:0] wbb_push_poison;
  logic [                1:0] wbb_cancel;
  logic                       answer_valid;
  logic                       answer_ready;
  logic [        ENTRY_W-1:0] answer_entry;
  logic [                1:0] answer_resp;
  logic [         DATA_W-1:0] answer_data;
  logic                       answer_latency;

  /* verilator lint_off PINCONNECTEMPTY */
  hw_l2_bank #(
      .NUM_BANKS     (1),
      .BANK_INDEX    (0),
      .NUM_WAYS      (NUM_WAYS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .MSHR_TARGETS  (MSHR_TARGETS),
      .WBB_ENTRIES   (WBB_ENTRIES),
      .REQ_ENTRIES   (REQ_ENTRIES),
      .ADDR_WIDTH    (ADDR_WIDTH)
  ) u_bank (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .s_op_valid                 (op_valid),
      .s_op_ready                 (op_ready),
      .s_op_entry                 (op_entry),
      .s_op_code                  (op_code),
      .s_op_partition             (op_partition),
      .s_op_set                   (op_set),
      .s_op_tag                   (op_tag),
      .s_op_grant                 (op_grant),
      .s_op_latency               (op_latency),
      .s_op_urgent                (op_urgent),
      .s_op_wdata                 (wdb_rd_data),
      .s_op_wstrb                 (wdb_rd_strb),
      .m_out_valid                (out_valid),
      .m_out_entry                (out_entry),
      .m_out_code                 (out_code),
      .m_out_index                (out_index),
      .m_window_valid             (window_valid),
      .m_window_set               (window_set),
      .m_rsp_valid                (rsp_valid),
      .m_rsp_ready                (rsp_ready),
      .m_rsp_entry                (rsp_entry),
      .m_rsp_resp                 (),
      .m_rsp_data                 (),
      .m_cam_valid                (cam_valid),
      .m_cam_set                  (cam_set),
      .m_cam_tag                  (cam_tag),
      .m_cam_partition            (cam_partition),
      .m_cam_wbb_need             (cam_wbb_need),
      .m_cam_mark                 (cam_mark),
      .m_cam_mark_clean           (cam_mark_clean),
      .m_cam_live_valid           (cam_live_valid),
      .m_cam_live_mshr            (cam_live_mshr),
      .m_cam_live_target_free     (cam_live_target_free),
      .m_cam_noinstall_valid      (cam_noinstall_valid),
      .m_cam_noinstall_mshr       (cam_noinstall_mshr),
      .m_cam_noinstall_target_free(cam_noinstall_target_free),
      .m_cam_victim_valid         (cam_victim_valid),
      .m_cam_victim_mshr          (cam_victim_mshr),
      .m_cam_victim_way           (cam_victim_way),
      .m_cam_wbb_valid            (cam_wbb_valid),
      .m_cam_wbb_entry            (cam_wbb_entry),
      .m_cam_wbb_full             (cam_wbb_full),
      .m_cam_wbb_granted          (cam_wbb_granted),
      .s_next_mshr_valid          (next_mshr_valid),
      .s_next_mshr                (next_mshr),
      .m_alloc_valid              (alloc_valid),
      .m_alloc_mshr               (alloc_mshr),
      .m_alloc_entry              (alloc_entry),
      .m_alloc_write              (alloc_write),
      .m_alloc_latency            (alloc_latency),
      .m_alloc_partition          (alloc_partition),
      .m_alloc_set                (alloc_set),
      .m_alloc_tag                (alloc_tag),
      .m_alloc_bypass             (alloc_bypass),
      .m_alloc_way                (alloc_way),
      .m_alloc_supersede          (alloc_supersede),
      .m_alloc_victim_valid       (alloc_victim_valid),
      .m_alloc_victim_tag         (alloc_victim_tag),
      .m_alloc_victim_dirty       (alloc_victim_dirty),
      .m_alloc_source             (alloc_source),
      .m_alloc_copy_mshr          (alloc_copy_mshr),
      .m_alloc_wdata              (alloc_wdata),
      .m_alloc_wstrb              (alloc_wstrb),
      .m_merge_valid              (merge_valid),
      .m_merge_mshr               (merge_mshr),
      .m_merge_entry              (merge_entry),
      .m_merge_latency            (merge_latency),
      .m_merge_write              (merge_write),
      .m_merge_wdata              (merge_wdata),
      .m_merge_wstrb              (merge_wstrb),
      .m_victim_dirty_valid       (victim_dirty_valid),
      .m_victim_dirty_mshr        (victim_dirty_mshr),
      .m_wbb_wait_valid           (wbb_wait_valid),
      .m_wbb_wait_retry           (wbb_wait_retry),
      .m_wbb_wait_entry           (wbb_wait_entry),
      .m_wbb_wait_partition       (wbb_wait_partition),
      .m_copy_valid               (copy_valid),
      .m_copy_mshr                (copy_mshr),
      .m_copy_data                (copy_data),
      .m_copy_poison              (copy_poison),
      .m_forward_valid            (forward_valid),
      .m_forward_entry            (forward_entry),
      .m_forward_data             (forward_data),
      .m_forward_poison           (forward_poison),
      .s_fill_op_valid            (fill_op_valid),
      .s_fill_op_ready            (fill_op_ready),
      .s_fill_op_mshr             (fill_op_mshr),
      .s_fill_op_set              (fill_op_set),
      .s_fill_op_tag              (fill_op_tag),
      .s_fill_op_partition        (fill_op_partition),
      .s_fill_op_has_way          (fill_op_has_way),
      .s_fill_op_way              (fill_op_way),
      .s_fill_op_error            (fill_op_error),
      .s_fill_op_dirty            (fill_op_dirty),
      .s_fill_op_clean            (fill_op_clean),
      .s_fill_op_victim_valid     (fill_op_victim_valid),
      .s_fill_op_victim_tag       (fill_op_victim_tag),
      .s_fill_op_victim_dirty     (fill_op_victim_dirty),
      .s_fill_op_data             (fill_op_data),
      .s_fill_op_poison           (fill_op_poison),
      .m_fill_done_valid          (fill_done_valid),
      .m_fill_done_mshr           (fill_done_mshr),
      .m_fill_done_installed      (fill_done_installed),
      .m_wbb_push_valid           (wbb_push_valid),
      .m_wbb_push_kind            (wbb_push_kind),
      .m_wbb_push_mshr            (wbb_push_mshr),
      .m_wbb_push_set             (wbb_push_set),
      .m_wbb_push_tag             (wbb_push_tag),
      .m_wbb_push_partition       (wbb_push_partition),
      .m_wbb_push_data            (wbb_push_data),
      .m_wbb_push_strb            (wbb_push_strb),
      .m_wbb_push_poison          (wbb_push_poison),
      .m_wbb_cancel               (wbb_cancel),
      .s_answer_valid             (answer_valid),
      .s_answer_ready             (answer_ready),
      .s_answer_entry             (answer_entry),
      .s_answer_resp              (answer_resp),
      .s_answer_data              (answer_data),
      .s_answer_latency           (answer_latency),
      .m_occ_valid                (),
      .m_occ_old_valid            (),
      .m_occ_old_owner            (),
      .m_occ_new_valid            (),
      .m_occ_new_owner            (),
      .m_count_valid              (),
      .m_count_partition          (),
      .m_count_miss               (),
      .s_walk_valid               (walk_valid),
      .s_walk_ready               (walk_ready),
      .s_walk_set                 (walk_set),
      .s_walk_op                  (walk_op),
      .s_walk_rule                (walk_rule),
      .s_walk_way                 (walk_way),
      .s_walk_base                (walk_base),
      .s_walk_limit               (walk_limit),
      .s_walk_partition           (walk_partition),
      .s_walk_done_valid          (walk_done_valid),
      .s_walk_done_again          (),
      .s_commit_hold              (commit_hold),
      .s_commit_drained           (commit_drained),
      .cfg_part_mask              (cfg_part_mask),
      .cfg_strict                 (cfg_strict),
      .m_ecc_valid                (),
      .m_ecc_line                 (),
      .m_ecc_set                  (),
      .m_ecc_way                  (),
      .m_ecc_corr_valid           (),
      .m_bank_init_done           (bank_init_done)
  );

  hw_l2_miss #(
      .NUM_BANKS     (1),
      .BANK_INDEX    (0),
      .NUM_WAYS      (NUM_WAYS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .MSHR_TARGETS  (MSHR_TARGETS),
      .WBB_ENTRIES   (WBB_ENTRIES),
      .REQ_ENTRIES   (REQ_ENTRIES),
      .ADDR_WIDTH    (ADDR_WIDTH)
  ) u_miss (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .s_cam_valid                (cam_valid),
      .s_cam_set                  (cam_set),
      .s_cam_tag                  (cam_tag),
      .s_cam_partition            (cam_partition),
      .s_cam_wbb_need             (cam_wbb_need),
      .s_cam_mark                 (cam_mark),
      .s_cam_mark_clean           (cam_mark_clean),
      .s_cam_live_valid           (cam_live_valid),
      .s_cam_live_mshr            (cam_live_mshr),
      .s_cam_live_target_free     (cam_live_target_free),
      .s_cam_noinstall_valid      (cam_noinstall_valid),
      .s_cam_noinstall_mshr       (cam_noinstall_mshr),
      .s_cam_noinstall_target_free(cam_noinstall_target_free),
      .s_cam_victim_valid         (cam_victim_valid),
      .s_cam_victim_mshr          (cam_victim_mshr),
      .s_cam_victim_way           (cam_victim_way),
      .s_cam_wbb_valid            (cam_wbb_valid),
      .s_cam_wbb_entry            (cam_wbb_entry),
      .s_cam_wbb_full             (cam_wbb_full),
      .s_cam_wbb_granted          (cam_wbb_granted),
      .m_next_mshr_valid          (next_mshr_valid),
      .m_next_mshr                (next_mshr),
      .s_alloc_valid              (alloc_valid),
      .s_alloc_mshr               (alloc_mshr),
      .s_alloc_entry              (alloc_entry),
      .s_alloc_write              (alloc_write),
      .s_alloc_latency            (alloc_latency),
      .s_alloc_partition          (alloc_partition),
      .s_alloc_set                (alloc_set),
      .s_alloc_tag                (alloc_tag),
      .s_alloc_bypass             (alloc_bypass),
      .s_alloc_way                (alloc_way),
      .s_alloc_supersede          (alloc_supersede),
      .s_alloc_victim_valid       (alloc_victim_valid),
      .s_alloc_victim_tag         (alloc_victim_tag),
      .s_alloc_victim_dirty       (alloc_victim_dirty),
      .s_alloc_source             (alloc_source),
      .s_alloc_copy_mshr          (alloc_copy_mshr),
      .s_alloc_wdata              (alloc_wdata),
      .s_alloc_wstrb              (alloc_wstrb),
      .s_merge_valid              (merge_valid),
      .s_merge_mshr               (merge_mshr),
      .s_merge_entry              (merge_entry),
      .s_merge_latency            (merge_latency),
      .s_merge_write              (merge_write),
      .s_merge_wdata              (merge_wdata),
      .s_merge_wstrb              (merge_wstrb),
      .s_victim_dirty_valid       (victim_dirty_valid),
      .s_victim_dirty_mshr        (victim_dirty_mshr),
      .s_wbb_wait_valid           (wbb_wait_valid),
      .s_wbb_wait_retry           (wbb_wait_retry),
      .s_wbb_wait_entry           (wbb_wait_entry),
      .s_wbb_wait_partition       (wbb_wait_partition),
      .s_copy_valid               (copy_valid),
      .s_copy_mshr                (copy_mshr),
      .s_copy_data                (copy_data),
      .s_copy_poison              (copy_poison),
      .s_forward_valid            (forward_valid),
      .s_forward_entry            (forward_entry),
      .s_forward_data             (forward_data),
      .s_forward_poison           (forward_poison),
      .m_fill_op_valid            (fill_op_valid),
      .m_fill_op_ready            (fill_op_ready),
      .m_fill_op_mshr             (fill_op_mshr),
      .m_fill_op_set              (fill_op_set),
      .m_fill_op_tag              (fill_op_tag),
      .m_fill_op_partition        (fill_op_partition),
      .m_fill_op_has_way          (fill_op_has_way),
      .m_fill_op_way              (fill_op_way),
      .m_fill_op_error            (fill_op_error),
      .m_fill_op_dirty            (fill_op_dirty),
      .m_fill_op_clean            (fill_op_clean),
      .m_fill_op_victim_valid     (fill_op_victim_valid),
      .m_fill_op_victim_tag       (fill_op_victim_tag),
      .m_fill_op_victim_dirty     (fill_op_victim_dirty),
      .m_fill_op_data             (fill_op_data),
      .m_fill_op_poison           (fill_op_poison),
      .s_fill_done_valid          (fill_done_valid),
      .s_fill_done_mshr           (fill_done_mshr),
      .s_fill_done_installed      (fill_done_installed),
      .s_wbb_push_valid           (wbb_push_valid),
      .s_wbb_push_kind            (wbb_push_kind),
      .s_wbb_push_mshr            (wbb_push_mshr),
      .s_wbb_push_set             (wbb_push_set),
      .s_wbb_push_tag             (wbb_push_tag),
      .s_wbb_push_partition       (wbb_push_partition),
      .s_wbb_push_data            (wbb_push_data),
      .s_wbb_push_strb            (wbb_push_strb),
      .s_wbb_push_poison          (wbb_push_poison),
      .s_wbb_cancel               (wbb_cancel),
      .m_answer_valid             (answer_valid),
      .m_answer_ready             (answer_ready),
      .m_answer_entry             (answer_entry),
      .m_answer_resp              (answer_resp),
      .m_answer_data              (answer_data),
      .m_answer_latency           (answer_latency),
      .m_free_valid               (free_valid),
      .m_free_partition           (free_partition),
      .m_free_mshr                (free_mshr),
      .m_port_waiting             (port_waiting),
      .m_wbb_free                 (wbb_free),
      .m_wait_count               (),
      .s_share_hold               (share_hold),
      .s_share_owed               ('0),
      .m_wake_valid               (wake_valid),
      .m_wake_partition           (wake_partition),
      .m_release_mshr_valid       (release_mshr_valid),
      .m_release_mshr             (release_mshr),
      .m_release_wbb_valid        (release_wbb_valid),
      .m_release_wbb              (release_wbb),
      .m_rd_pending               (rd_pending),
      .m_rd_partition             (),
      .m_rd_line                  (),
      .s_rd_issue_valid           (rd_issue_valid),
      .s_rd_issue_bank            (1'b0),
      .s_rd_issue_mshr            (rd_issue_mshr),
      .m_wr_pending               (wr_pending),
      .m_wr_partition             (),
      .m_wr_charge                (),
      .m_wr_line                  (),
      .m_wr_forced                (),
      .m_wr_force                 (),
      .m_wr_force_entry           (),
      .s_wr_issue_valid           (wr_issue_valid),
      .s_wr_issue_bank            (1'b0),
      .s_wr_issue_entry           (wr_issue_entry),
      .s_wdat_req_valid           (1'b0),
      .s_wdat_req_ready           (),
      .s_wdat_req_entry           ('0),
      .m_wdat_valid               (),
      .m_wdat_data                (),
      .m_wdat_strb                (),
      .s_fill_valid               (fill_valid),
      .s_fill_mshr                (fill_mshr),
      .s_fill_beat                (fill_beat),
      .s_fill_data                (fill_data),
      .s_fill_resp                (fill_resp),
      .s_wr_done_valid            (wr_done_valid),
      .s_wr_done_entry            (wr_done_entry),
      .s_wr_done_resp             (wr_done_resp),
      .s_mark_valid               (1'b0),
      .s_mark_clean               (1'b0),
      .m_mark_busy                ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Ingress
  // ===========================================================================
  // Entries are written only while free and completed one cycle after the
  // bank response is taken. A write is watched only when its W beat came by
  // its AW handshake, so its data is reported with the request.
  logic [REQ_ENTRIES-1:0] busy_reg;
  logic [REQ_ENTRIES-1:0] data_due_reg;
  logic [REQ_ENTRIES-1:0][PART_W-1:0] part_reg;
  logic [REQ_ENTRIES-1:0][SET_W-1:0] set_reg;
  logic [REQ_ENTRIES-1:0][TAG_W-1:0] tag_reg;
  logic [REQ_ENTRIES-1:0][ID_W-1:0] id_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_reg     <= '0;
      data_due_reg <= '0;
      done_valid   <= 1'b0;
    end else begin
      done_valid <= rsp_valid && rsp_ready;
      done_entry <= rsp_entry;
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        if (done_valid && done_entry == e) busy_reg[e] <= 1'b0;
        if (wdata_valid && wdata_entry == e) data_due_reg[e] <= 1'b0;
        if (req_valid && req_entry == e) begin
          busy_reg[e]     <= 1'b1;
          data_due_reg[e] <= req_write && !wdata_valid;
          part_reg[e]     <= req_partition;
          set_reg[e]      <= req_set;
          tag_reg[e]      <= req_tag;
          id_reg[e]       <= req_id;
        end
      end
    end
  end

  always_comb begin
    if (!rst_n || !bank_init_done) assume (!req_valid && !wdata_valid);
    if (req_valid) begin
      assume (!busy_reg[req_entry]);
      assume (req_partition < NUM_PARTITIONS);
    end
    if (wdata_valid)
      assume ((busy_reg[wdata_entry] && data_due_reg[wdata_entry]) ||
              (req_valid && req_write && req_entry == wdata_entry));
  end

  // ===========================================================================
  // Configuration, walker, commit hold and memory port
  // ===========================================================================
  // Settings are fixed from reset and keep the register file's ranges, with
  // the minima summing to at most the MSHRs. One walker op is out at a time and a
  // commit hold stays up until the bank has drained.
  logic [NUM_PARTITIONS*COUNT_W-1:0] min_held;
  logic [NUM_PARTITIONS*COUNT_W-1:0] max_held;
  logic [NUM_PARTITIONS-1:0] latency_held;
  logic [NUM_PARTITIONS*4-1:0] weight_held;
  logic [NUM_WAYS*NUM_PARTITIONS-1:0] mask_held;
  logic [NUM_PARTITIONS-1:0] strict_held;
  always_ff @(posedge clk) begin
    min_held     <= cfg_mshr_min;
    max_held     <= cfg_mshr_max;
    latency_held <= cfg_latency_class;
    weight_held  <= cfg_weight;
    mask_held    <= cfg_part_mask;
    strict_held  <= cfg_strict;
  end

  logic [COUNT_W+2:0] min_sum;
  always_comb begin
    min_sum = '0;
    for (int p = 0; p < NUM_PARTITIONS; p++)
    min_sum += (COUNT_W + 3)'(cfg_mshr_min[p*COUNT_W+:COUNT_W]);
  end

  logic walk_busy_reg;
  logic hold_reg;
  logic drained_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) walk_busy_reg <= 1'b0;
    else if (walk_valid && walk_ready) walk_busy_reg <= 1'b1;
    else if (walk_done_valid) walk_busy_reg <= 1'b0;
    hold_reg    <= rst_n && commit_hold;
    drained_reg <= rst_n && commit_hold && commit_drained;
  end

  // Reads are issued once while pending and answered with two beats in
  // order. A B may come for any issued write, also before its data is read.
  logic [MSHRS_PER_BANK-1:0] rd_issued_reg;
  logic [MSHRS_PER_BANK-1:0] rd_open_reg;
  logic [MSHRS_PER_BANK-1:0] rd_beat_reg;
  logic [WBB_ENTRIES-1:0] wr_issued_reg;
  logic [WBB_ENTRIES-1:0] wr_open_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_issued_reg <= '0;
      rd_open_reg   <= '0;
      rd_beat_reg   <= '0;
      wr_issued_reg <= '0;
      wr_open_reg   <= '0;
    end else begin
      for (int m = 0; m < MSHRS_PER_BANK; m++) begin
        if (!rd_pending[m]) rd_issued_reg[m] <= 1'b0;
        if (rd_issue_valid && rd_issue_mshr == m) begin
          rd_issued_reg[m] <= 1'b1;
          rd_open_reg[m]   <= 1'b1;
          rd_beat_reg[m]   <= 1'b0;
        end
        if (fill_valid && fill_mshr == m) begin
          rd_beat_reg[m] <= 1'b1;
          if (fill_beat) rd_open_reg[m] <= 1'b0;
        end
      end
      for (int w = 0; w < WBB_ENTRIES; w++) begin
        if (!wr_pending[w]) wr_issued_reg[w] <= 1'b0;
        if (wr_issue_valid && wr_issue_entry == w) begin
          wr_issued_reg[w] <= 1'b1;
          wr_open_reg[w]   <= 1'b1;
        end
        if (wr_done_valid && wr_done_entry == w) wr_open_reg[w] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assume (cfg_mshr_min == min_held && cfg_mshr_max == max_held);
      assume (cfg_latency_class == latency_held && cfg_weight == weight_held);
      assume (cfg_part_mask == mask_held && cfg_strict == strict_held);
    end
    assume (min_sum <= MSHRS_PER_BANK);
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      assume (cfg_mshr_max[p*COUNT_W+:COUNT_W] >= 1 && cfg_mshr_max[p*COUNT_W+:COUNT_W] <= MSHRS_PER_BANK);
      assume (cfg_mshr_min[p*COUNT_W+:COUNT_W] <= cfg_mshr_max[p*COUNT_W+:COUNT_W]);
      assume (cfg_weight[p*4+:4] != 4'd0);
    end
    if (!rst_n || walk_busy_reg) assume (!walk_valid);
    if (walk_valid) assume (walk_op != '0);
    if (!rst_n) assume (!commit_hold);
    if (started && hold_reg && !drained_reg) assume (commit_hold);
    if (!rst_n) assume (!rd_issue_valid && !wr_issue_valid && !fill_valid && !wr_done_valid);
    if (rd_issue_valid)
      assume (rd_issue_mshr < MSHRS_PER_BANK && rd_pending[rd_issue_mshr] && !rd_issued_reg[rd_issue_mshr] &&
              !rd_open_reg[rd_issue_mshr]);
    if (fill_valid)
      assume (fill_mshr < MSHRS_PER_BANK && rd_open_reg[fill_mshr] && fill_beat == rd_beat_reg[fill_mshr]);
    if (wr_issue_valid)
      assume (wr_issue_entry < WBB_ENTRIES && wr_pending[wr_issue_entry] && !wr_issued_reg[wr_issue_entry] &&
              !wr_open_reg[wr_issue_entry]);
    if (wr_done_valid) assume (wr_done_entry < WBB_ENTRIES && wr_open_reg[wr_done_entry]);
  end

  // ===========================================================================
  // Watched request and the conditions of the bound
  // ===========================================================================
  // Cycles are numbered from the handshake, so the request table write is
  // cycle 1.
  localparam int BOUND = 16;
  localparam int QUIET = 24;
  localparam int AGE_W = 6;
  localparam int SINCE_MAX = (1 << AGE_W) - 1;

  logic                      watch_reg;
  logic                      watched_reg;
  logic [         AGE_W-1:0] age_reg;
  logic [       ENTRY_W-1:0] l_entry;
  logic [        PART_W-1:0] l_part;
  logic [         SET_W-1:0] l_set;
  logic                      l_taken_reg;
  logic                      l_entered_reg;
  logic                      l_resolved_reg;
  logic                      qualify_reg;
  logic [   REQ_ENTRIES-1:0] older_reg;
  logic [   REQ_ENTRIES-1:0] lookup_due_reg;

  // Reserved room of every partition in the previous cycle
  logic [NUM_PARTITIONS-1:0] room;
  logic [NUM_PARTITIONS-1:0] room_reg;
  always_comb begin
    for (int p = 0; p < NUM_PARTITIONS; p++)
    room[p] = (u_admit.g_bank[0].u_quota.held_reg[p*COUNT_W+:COUNT_W] +
               u_admit.g_bank[0].u_quota.granted_reg[p*COUNT_W+:COUNT_W]) <
        u_admit.min_applied_reg[p*COUNT_W+:COUNT_W] && u_admit.g_bank[0].u_quota.pool_reg >= 0;
  end
  always_ff @(posedge clk) room_reg <= room;

  // Urgent lookups taken by set, and cycles since the last one
  wire take = op_valid && op_ready;
  wire take_lookup = take && (op_code == `HW_L2_OP_READ || op_code == `HW_L2_OP_WRITE);
  logic [SETS_PER_BANK-1:0][AGE_W-1:0] since_urgent_reg;
  always_ff @(posedge clk) begin
    for (int s = 0; s < SETS_PER_BANK; s++) begin
      if (!rst_n) since_urgent_reg[s] <= AGE_W'(SINCE_MAX);
      else if (take_lookup && op_urgent && op_set == s) since_urgent_reg[s] <= '0;
      else if (since_urgent_reg[s] != AGE_W'(SINCE_MAX))
        since_urgent_reg[s] <= since_urgent_reg[s] + 1'b1;
    end
  end

  // Lookups of each entry not yet taken, again after a retry
  wire out_retry = out_valid && (out_code == `HW_L2_OUT_RETRY || out_code == `HW_L2_OUT_RETRY_WBB);
  always_ff @(posedge clk) begin
    for (int e = 0; e < REQ_ENTRIES; e++) begin
      if (!rst_n) lookup_due_reg[e] <= 1'b0;
      else if (req_valid && req_entry == e) lookup_due_reg[e] <= 1'b1;
      else if (take_lookup && op_entry == e) lookup_due_reg[e] <= 1'b0;
      else if (out_retry && out_entry == e) lookup_due_reg[e] <= 1'b1;
    end
  end

  wire [INDEX_BITS-1:0] l_index = l_part[INDEX_BITS-1:0];
  wire [INDEX_BITS-1:0] req_index = req_partition[INDEX_BITS-1:0];
  wire capture = rst_n && !watched_reg && req_valid && watch_pick && (!req_write || (wdata_valid && wdata_entry == req_entry));

  // Conditions at the table write
  logic clear_start;
  always_comb begin
    clear_start = room_reg[req_index] && room[req_index] && bank_init_done &&
        since_urgent_reg[req_set] > AGE_W'(QUIET + 1) && !(take_lookup && op_urgent && op_set == req_set);
    for (int e = 0; e < REQ_ENTRIES; e++) begin
      if (busy_reg[e] && !(done_valid && done_entry == e) && part_reg[e] == req_partition &&
          set_reg[e] == req_set)
        clear_start = 1'b0;
      if (busy_reg[e] && !(done_valid && done_entry == e) && set_reg[e] == req_set &&
          tag_reg[e] == req_tag && id_reg[e] == req_id)
        clear_start = 1'b0;
    end
  end

  // Conditions while the request waits
  wire  l_take = watch_reg && take_lookup && op_entry == l_entry;
  logic urgent_older_due;
  always_comb begin
    urgent_older_due = 1'b0;
    for (int e = 0; e < REQ_ENTRIES; e++)
    if (older_reg[e] && lookup_due_reg[e] &&
        u_admit.g_bank[0].u_quota.urgent[part_reg[e][INDEX_BITS-1:0]])
      urgent_older_due = 1'b1;
  end

  wire other_urgent_of_set = take_lookup && op_urgent && op_set == l_set && op_entry != l_entry;
  wire held_early = age_reg == AGE_W'(3) && commit_hold && hold_reg;
  wire clear_wait = (l_taken_reg || room[l_index]) &&
      !(!l_taken_reg && age_reg >= AGE_W'(3) && urgent_older_due) &&
      !(!l_taken_reg && other_urgent_of_set) && !held_early;

  // Outcome of the watched lookup
  wire l_alloc = watch_reg && alloc_valid && alloc_entry == l_entry;
  wire l_out = watch_reg && l_taken_reg && out_valid && out_entry == l_entry;
  wire l_hit = l_out && !out_retry && out_code != `HW_L2_OUT_ALLOC;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_reg   <= 1'b0;
      watched_reg <= 1'b0;
    end else if (capture) begin
      watch_reg      <= 1'b1;
      watched_reg    <= 1'b1;
      age_reg        <= AGE_W'(2);
      l_entry        <= req_entry;
      l_part         <= req_partition;
      l_set          <= req_set;
      l_taken_reg    <= 1'b0;
      l_entered_reg  <= 1'b0;
      l_resolved_reg <= 1'b0;
      qualify_reg    <= clear_start;
      older_reg      <= busy_reg & ~({{(REQ_ENTRIES - 1) {1'b0}}, done_valid} << done_entry);
    end else if (watch_reg) begin
      if (age_reg != AGE_W'(SINCE_MAX)) age_reg <= age_reg + 1'b1;
      if (l_take) l_taken_reg <= 1'b1;
      if (l_alloc) l_entered_reg <= 1'b1;
      if (l_alloc || l_hit) l_resolved_reg <= 1'b1;
      if (!clear_wait) qualify_reg <= 1'b0;
    end
  end

  // ===========================================================================
  // Property
  // ===========================================================================
  // The watched miss has entered an MSHR by cycle 16 unless it hit or a
  // condition failed
  wire due = watch_reg && age_reg == AGE_W'(BOUND) && qualify_reg && clear_wait;
  wire entered_ok = !due || l_resolved_reg || l_alloc || l_hit;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_min_entry : assert (entered_ok);
      c_min_entry_due : cover (due);
      c_min_entry_alloc : cover (watch_reg && qualify_reg && l_alloc && age_reg >= AGE_W'(8));
    end
  end

endmodule
