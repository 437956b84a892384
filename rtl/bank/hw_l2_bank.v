// =============================================================================
// hw_l2_bank.v : bank pipeline with tag, replacement and data arrays
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_bank #(
    parameter integer NUM_BANKS      = 4,
    parameter integer BANK_INDEX     = 0,
    parameter integer NUM_WAYS       = 16,
    parameter integer SETS_PER_BANK  = 1024,
    parameter integer NUM_PARTITIONS = 64,
    // verilator lint_off UNUSEDPARAM
    // Kept so that every unit takes the same build parameters
    parameter integer MSHRS_PER_BANK = 16,
    parameter integer MSHR_TARGETS   = 4,
    parameter integer WBB_ENTRIES    = 16,
    // verilator lint_on UNUSEDPARAM
    parameter integer REQ_ENTRIES    = 128,
    parameter integer ADDR_WIDTH     = 40,
    // Derived widths
    parameter integer LINE_W         = ADDR_WIDTH - `HW_L2_OFFSET_W,
    parameter integer BANK_BITS      = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0,
    parameter integer BANK_W         = (NUM_BANKS > 1) ? BANK_BITS : 1,
    parameter integer SET_W          = $clog2(SETS_PER_BANK),
    parameter integer TAG_W          = LINE_W - BANK_BITS - SET_W,
    parameter integer ENTRY_W        = $clog2(REQ_ENTRIES),
    parameter integer WAY_W          = $clog2(NUM_WAYS),
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer INDEX_W        = `HW_L2_M_INDEX_W,
    parameter integer WIN_SLOTS      = `HW_L2_WIN_SLOTS,
    parameter integer POISON_W       = `HW_L2_POISON_W
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // Dispatch from admission
    input  wire                               s_op_valid,
    output wire                               s_op_ready,
    input  wire [                ENTRY_W-1:0] s_op_entry,
    input  wire [            `HW_L2_OP_W-1:0] s_op_code,
    input  wire [                 PART_W-1:0] s_op_partition,
    input  wire [                  SET_W-1:0] s_op_set,
    input  wire [                  TAG_W-1:0] s_op_tag,
    input  wire                               s_op_grant,
    input  wire                               s_op_latency,
    input  wire                               s_op_urgent,
    input  wire [        `HW_L2_S_DATA_W-1:0] s_op_wdata,
    input  wire [        `HW_L2_S_STRB_W-1:0] s_op_wstrb,
    // Outcome to admission
    output wire                               m_out_valid,
    output wire [                ENTRY_W-1:0] m_out_entry,
    output wire [           `HW_L2_OUT_W-1:0] m_out_code,
    output wire [                INDEX_W-1:0] m_out_index,
    // Window export
    output wire [              WIN_SLOTS-1:0] m_window_valid,
    output wire [        WIN_SLOTS*SET_W-1:0] m_window_set,
    // CAM request and results
    output wire                               m_cam_valid,
    output wire [                  SET_W-1:0] m_cam_set,
    output wire [                  TAG_W-1:0] m_cam_tag,
    output wire [                 PART_W-1:0] m_cam_partition,
    output wire                               m_cam_wbb_need,
    output wire                               m_cam_mark,
    output wire                               m_cam_mark_clean,
    input  wire                               m_cam_live_valid,
    input  wire [                INDEX_W-1:0] m_cam_live_mshr,
    input  wire                               m_cam_live_target_free,
    input  wire                               m_cam_noinstall_valid,
    input  wire [                INDEX_W-1:0] m_cam_noinstall_mshr,
    input  wire                               m_cam_noinstall_target_free,
    input  wire                               m_cam_victim_valid,
    input  wire [                INDEX_W-1:0] m_cam_victim_mshr,
    input  wire [                  WAY_W-1:0] m_cam_victim_way,
    input  wire                               m_cam_wbb_valid,
    input  wire [                INDEX_W-1:0] m_cam_wbb_entry,
    input  wire                               m_cam_wbb_full,
    input  wire                               m_cam_wbb_granted,
    // Next free MSHR
    input  wire                               s_next_mshr_valid,
    input  wire [                INDEX_W-1:0] s_next_mshr,
    // Allocation
    output wire                               m_alloc_valid,
    output wire [                INDEX_W-1:0] m_alloc_mshr,
    output wire [                ENTRY_W-1:0] m_alloc_entry,
    output wire                               m_alloc_write,
    output wire                               m_alloc_latency,
    output wire [                 PART_W-1:0] m_alloc_partition,
    output wire [                  SET_W-1:0] m_alloc_set,
    output wire [                  TAG_W-1:0] m_alloc_tag,
    output wire                               m_alloc_bypass,
    output wire [                  WAY_W-1:0] m_alloc_way,
    output wire                               m_alloc_supersede,
    output wire                               m_alloc_victim_valid,
    output wire [                  TAG_W-1:0] m_alloc_victim_tag,
    output wire                               m_alloc_victim_dirty,
    output wire [           `HW_L2_SRC_W-1:0] m_alloc_source,
    output wire [                INDEX_W-1:0] m_alloc_copy_mshr,
    output wire [        `HW_L2_S_DATA_W-1:0] m_alloc_wdata,
    output wire [        `HW_L2_S_STRB_W-1:0] m_alloc_wstrb,
    // Merge, victim update and WBB wait notice
    output wire                               m_merge_valid,
    output wire [                INDEX_W-1:0] m_merge_mshr,
    output wire [                ENTRY_W-1:0] m_merge_entry,
    output wire                               m_merge_latency,
    output wire                               m_merge_write,
    output wire [        `HW_L2_S_DATA_W-1:0] m_merge_wdata,
    output wire [        `HW_L2_S_STRB_W-1:0] m_merge_wstrb,
    output wire                               m_victim_dirty_valid,
    output wire [                INDEX_W-1:0] m_victim_dirty_mshr,
    output wire                               m_wbb_wait_valid,
    output wire                               m_wbb_wait_retry,
    output wire [                INDEX_W-1:0] m_wbb_wait_entry,
    output wire [                 PART_W-1:0] m_wbb_wait_partition,
    // Victim copy data
    output wire                               m_copy_valid,
    output wire [                INDEX_W-1:0] m_copy_mshr,
    output wire [        `HW_L2_S_DATA_W-1:0] m_copy_data,
    output wire [               POISON_W-1:0] m_copy_poison,
    // Forwarding read
    output wire                               m_forward_valid,
    output wire [                INDEX_W-1:0] m_forward_entry,
    input  wire [        `HW_L2_S_DATA_W-1:0] m_forward_data,
    input  wire [               POISON_W-1:0] m_forward_poison,
    // Fill ops
    input  wire                               s_fill_op_valid,
    output wire                               s_fill_op_ready,
    input  wire [                INDEX_W-1:0] s_fill_op_mshr,
    input  wire [                  SET_W-1:0] s_fill_op_set,
    input  wire [                  TAG_W-1:0] s_fill_op_tag,
    input  wire [                 PART_W-1:0] s_fill_op_partition,
    input  wire                               s_fill_op_has_way,
    input  wire [                  WAY_W-1:0] s_fill_op_way,
    input  wire                               s_fill_op_error,
    input  wire                               s_fill_op_dirty,
    input  wire                               s_fill_op_clean,
    input  wire                               s_fill_op_victim_valid,
    input  wire [                  TAG_W-1:0] s_fill_op_victim_tag,
    input  wire                               s_fill_op_victim_dirty,
    input  wire [        `HW_L2_S_DATA_W-1:0] s_fill_op_data,
    input  wire [               POISON_W-1:0] s_fill_op_poison,
    // Fill completion
    output wire                               m_fill_done_valid,
    output wire [                INDEX_W-1:0] m_fill_done_mshr,
    output wire                               m_fill_done_installed,
    // WBB pushes
    output wire                               m_wbb_push_valid,
    output wire [          `HW_L2_PUSH_W-1:0] m_wbb_push_kind,
    output wire [                INDEX_W-1:0] m_wbb_push_mshr,
    output wire [                  SET_W-1:0] m_wbb_push_set,
    output wire [                  TAG_W-1:0] m_wbb_push_tag,
    output wire [                 PART_W-1:0] m_wbb_push_partition,
    output wire [        `HW_L2_S_DATA_W-1:0] m_wbb_push_data,
    output wire [        `HW_L2_S_STRB_W-1:0] m_wbb_push_strb,
    output wire [               POISON_W-1:0] m_wbb_push_poison,
    output wire [                        1:0] m_wbb_cancel,
    // Answers from the miss unit
    input  wire                               s_answer_valid,
    output wire                               s_answer_ready,
    input  wire [                ENTRY_W-1:0] s_answer_entry,
    input  wire [                        1:0] s_answer_resp,
    input  wire [        `HW_L2_S_DATA_W-1:0] s_answer_data,
    input  wire                               s_answer_latency,
    // Response port to ingress
    output wire                               m_rsp_valid,
    input  wire                               m_rsp_ready,
    output wire [                ENTRY_W-1:0] m_rsp_entry,
    output wire [                        1:0] m_rsp_resp,
    output wire [        `HW_L2_S_DATA_W-1:0] m_rsp_data,
    // Occupancy events and lookup counts
    output wire                               m_occ_valid,
    output wire                               m_occ_old_valid,
    output wire [                 PART_W-1:0] m_occ_old_owner,
    output wire                               m_occ_new_valid,
    output wire [                 PART_W-1:0] m_occ_new_owner,
    output wire                               m_count_valid,
    output wire [                 PART_W-1:0] m_count_partition,
    output wire                               m_count_miss,
    // Configuration and mask commit
    input  wire [NUM_WAYS*NUM_PARTITIONS-1:0] cfg_part_mask,
    input  wire [         NUM_PARTITIONS-1:0] cfg_strict,
    input  wire                               s_commit_hold,
    output wire                               s_commit_drained,
    // Walker set ops
    input  wire                               s_walk_valid,
    output wire                               s_walk_ready,
    input  wire [                  SET_W-1:0] s_walk_set,
    input  wire [      `HW_L2_MAINT_OP_W-1:0] s_walk_op,
    input  wire [         `HW_L2_SCOPE_W-1:0] s_walk_rule,
    input  wire [                  WAY_W-1:0] s_walk_way,
    input  wire [                 LINE_W-1:0] s_walk_base,
    input  wire [                 LINE_W-1:0] s_walk_limit,
    input  wire [                 PART_W-1:0] s_walk_partition,
    output wire                               s_walk_done_valid,
    output wire                               s_walk_done_again,
    // Data error reports
    output wire                               m_ecc_valid,
    output wire [                 LINE_W-1:0] m_ecc_line,
    output wire [                  SET_W-1:0] m_ecc_set,
    output wire [                  WAY_W-1:0] m_ecc_way,
    output wire                               m_ecc_corr_valid,
    // Initialization
    output wire                               m_bank_init_done
);

  // ===========================================================================
  // Local widths
  // ===========================================================================
  localparam integer STATE_W = `HW_L2_STATE_W;
  localparam integer RRPV_W = `HW_L2_RRPV_W;
  localparam integer ROW_W = `HW_L2_ECC_ROW_W;
  localparam integer OWNER_W = (NUM_PARTITIONS > 1) ? $clog2(NUM_PARTITIONS) : 1;
  localparam integer ENT_W = TAG_W + STATE_W + OWNER_W;
  localparam integer TAG_ROW_W = NUM_WAYS * ENT_W;
  localparam integer RRPV_ROW_W = NUM_WAYS * RRPV_W;
  localparam integer DATA_ROWS = SETS_PER_BANK * NUM_WAYS;
  localparam integer DATA_ADDR_W = $clog2(DATA_ROWS);
  localparam integer DATA_W = `HW_L2_S_DATA_W;
  localparam integer STRB_W = `HW_L2_S_STRB_W;

  // ===========================================================================
  // Front end to back end
  // ===========================================================================
  wire [ROW_W-1:0] install_row;
  wire s2_valid;
  wire [WAY_W-1:0] s2_read_way;
  wire [SET_W-1:0] s2_set;
  wire s3_choice_found;
  wire [RRPV_ROW_W-1:0] s3_choice_rrpv;
  wire [WAY_W-1:0] s3_choice_way;
  wire [`HW_L2_OP_W-1:0] s3_code;
  wire [RRPV_ROW_W-1:0] s3_current_rrpv;
  wire [ENTRY_W-1:0] s3_entry;
  wire s3_fill_clean;
  wire s3_fill_dirty;
  wire s3_fill_has_way;
  wire s3_fill_install;
  wire [INDEX_W-1:0] s3_fill_mshr;
  wire s3_fill_victim_push;
  wire [TAG_W-1:0] s3_fill_victim_tag;
  wire [WAY_W-1:0] s3_fill_way;
  wire s3_grant;
  wire s3_hit_dirty;
  wire s3_hit_in_mask;
  wire s3_hit_pending;
  wire s3_hit_valid;
  wire [1:0] s3_kind;
  wire s3_latency;
  wire s3_live_free;
  wire [INDEX_W-1:0] s3_live_mshr;
  wire s3_live_valid;
  wire s3_long;
  wire s3_mask_empty;
  wire s3_noinstall_free;
  wire [INDEX_W-1:0] s3_noinstall_mshr;
  wire s3_noinstall_valid;
  wire [PART_W-1:0] s3_part;
  wire s3_read;
  wire [TAG_W-1:0] s3_read_tag;
  wire [WAY_W-1:0] s3_read_way;
  wire [TAG_ROW_W-1:0] s3_row;
  wire [SET_W-1:0] s3_set;
  wire [TAG_W-1:0] s3_tag;
  wire s3_valid;
  wire [INDEX_W-1:0] s3_victim_mshr;
  wire s3_victim_valid;
  wire [WAY_W-1:0] s3_victim_way;
  wire s3_walk_again;
  wire s3_walk_clean_only;
  wire s3_walk_handle;
  wire s3_walk_push;
  wire [WAY_W-1:0] s3_way;
  wire [INDEX_W-1:0] s3_wbb_entry;
  wire s3_wbb_full;
  wire s3_wbb_granted;
  wire s3_wbb_valid;
  wire [DATA_W-1:0] s3_wdata;
  wire s3_write_full;
  wire [STRB_W-1:0] s3_wstrb;
  wire take_op;

  // ===========================================================================
  // Back end to front end
  // ===========================================================================
  wire s3_tag_we;
  wire s4_tag_we;
  wire [SET_W-1:0] s4_tag_set;
  wire [TAG_ROW_W-1:0] s4_tag_row;
  wire s4_rrpv_we;
  wire [RRPV_ROW_W-1:0] s4_rrpv_row;
  wire s4_valid;
  wire [SET_W-1:0] s4_set;
  wire s4_long;
  wire s5_valid;
  wire [SET_W-1:0] s5_set;
  wire s5_long;
  wire slot_free;
  wire slot_spare;
  wire data_en;
  wire data_we;
  wire [DATA_ADDR_W-1:0] data_addr;
  wire [ROW_W-1:0] data_wdata;
  wire [ROW_W-1:0] data_rdata;

  // ===========================================================================
  // Input, tag read, compare and victim choice
  // ===========================================================================

  hw_l2_bank_front #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_INDEX(BANK_INDEX),
      .NUM_WAYS(NUM_WAYS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .REQ_ENTRIES(REQ_ENTRIES),
      .ADDR_WIDTH(ADDR_WIDTH),
      .LINE_W(LINE_W),
      .BANK_BITS(BANK_BITS),
      .SET_W(SET_W),
      .TAG_W(TAG_W),
      .ENTRY_W(ENTRY_W),
      .WAY_W(WAY_W),
      .PART_W(PART_W),
      .INDEX_W(INDEX_W),
      .WIN_SLOTS(WIN_SLOTS),
      .POISON_W(POISON_W),
      .STATE_W(STATE_W),
      .RRPV_W(RRPV_W),
      .DATA_W(DATA_W),
      .STRB_W(STRB_W),
      .ROW_W(ROW_W),
      .OWNER_W(OWNER_W),
      .ENT_W(ENT_W),
      .TAG_ROW_W(TAG_ROW_W),
      .RRPV_ROW_W(RRPV_ROW_W)
  ) u_front (
      .clk(clk),
      .rst_n(rst_n),
      .s_op_valid(s_op_valid),
      .s_op_ready(s_op_ready),
      .s_op_entry(s_op_entry),
      .s_op_code(s_op_code),
      .s_op_partition(s_op_partition),
      .s_op_set(s_op_set),
      .s_op_tag(s_op_tag),
      .s_op_grant(s_op_grant),
      .s_op_latency(s_op_latency),
      .s_op_urgent(s_op_urgent),
      .s_op_wdata(s_op_wdata),
      .s_op_wstrb(s_op_wstrb),
      .m_window_valid(m_window_valid),
      .m_window_set(m_window_set),
      .m_cam_valid(m_cam_valid),
      .m_cam_set(m_cam_set),
      .m_cam_tag(m_cam_tag),
      .m_cam_partition(m_cam_partition),
      .m_cam_wbb_need(m_cam_wbb_need),
      .m_cam_mark(m_cam_mark),
      .m_cam_mark_clean(m_cam_mark_clean),
      .m_cam_live_valid(m_cam_live_valid),
      .m_cam_live_mshr(m_cam_live_mshr),
      .m_cam_live_target_free(m_cam_live_target_free),
      .m_cam_noinstall_valid(m_cam_noinstall_valid),
      .m_cam_noinstall_mshr(m_cam_noinstall_mshr),
      .m_cam_noinstall_target_free(m_cam_noinstall_target_free),
      .m_cam_victim_valid(m_cam_victim_valid),
      .m_cam_victim_mshr(m_cam_victim_mshr),
      .m_cam_victim_way(m_cam_victim_way),
      .m_cam_wbb_valid(m_cam_wbb_valid),
      .m_cam_wbb_entry(m_cam_wbb_entry),
      .m_cam_wbb_full(m_cam_wbb_full),
      .m_cam_wbb_granted(m_cam_wbb_granted),
      .m_forward_valid(m_forward_valid),
      .m_forward_entry(m_forward_entry),
      .s_fill_op_valid(s_fill_op_valid),
      .s_fill_op_ready(s_fill_op_ready),
      .s_fill_op_mshr(s_fill_op_mshr),
      .s_fill_op_set(s_fill_op_set),
      .s_fill_op_tag(s_fill_op_tag),
      .s_fill_op_partition(s_fill_op_partition),
      .s_fill_op_has_way(s_fill_op_has_way),
      .s_fill_op_way(s_fill_op_way),
      .s_fill_op_error(s_fill_op_error),
      .s_fill_op_dirty(s_fill_op_dirty),
      .s_fill_op_clean(s_fill_op_clean),
      .s_fill_op_victim_valid(s_fill_op_victim_valid),
      .s_fill_op_victim_tag(s_fill_op_victim_tag),
      .s_fill_op_victim_dirty(s_fill_op_victim_dirty),
      .s_fill_op_data(s_fill_op_data),
      .s_fill_op_poison(s_fill_op_poison),
      .cfg_part_mask(cfg_part_mask),
      .cfg_strict(cfg_strict),
      .s_commit_hold(s_commit_hold),
      .s_commit_drained(s_commit_drained),
      .s_walk_valid(s_walk_valid),
      .s_walk_ready(s_walk_ready),
      .s_walk_set(s_walk_set),
      .s_walk_op(s_walk_op),
      .s_walk_rule(s_walk_rule),
      .s_walk_way(s_walk_way),
      .s_walk_base(s_walk_base),
      .s_walk_limit(s_walk_limit),
      .s_walk_partition(s_walk_partition),
      .m_bank_init_done(m_bank_init_done),
      .fill_row_reg(install_row),
      .s2_valid_reg(s2_valid),
      .s2_read_way(s2_read_way),
      .s2_set_reg(s2_set),
      .s3_choice_found(s3_choice_found),
      .s3_choice_rrpv(s3_choice_rrpv),
      .s3_choice_way(s3_choice_way),
      .s3_code_reg(s3_code),
      .s3_current_rrpv(s3_current_rrpv),
      .s3_entry_reg(s3_entry),
      .s3_fill_clean_reg(s3_fill_clean),
      .s3_fill_dirty_reg(s3_fill_dirty),
      .s3_fill_has_way_reg(s3_fill_has_way),
      .s3_fill_install_reg(s3_fill_install),
      .s3_fill_mshr_reg(s3_fill_mshr),
      .s3_fill_victim_push_reg(s3_fill_victim_push),
      .s3_fill_victim_tag_reg(s3_fill_victim_tag),
      .s3_fill_way_reg(s3_fill_way),
      .s3_grant_reg(s3_grant),
      .s3_hit_dirty_reg(s3_hit_dirty),
      .s3_hit_in_mask_reg(s3_hit_in_mask),
      .s3_hit_pending_reg(s3_hit_pending),
      .s3_hit_valid_reg(s3_hit_valid),
      .s3_kind_reg(s3_kind),
      .s3_latency_reg(s3_latency),
      .s3_live_free_reg(s3_live_free),
      .s3_live_mshr_reg(s3_live_mshr),
      .s3_live_valid_reg(s3_live_valid),
      .s3_long_reg(s3_long),
      .s3_mask_empty_reg(s3_mask_empty),
      .s3_noinstall_free_reg(s3_noinstall_free),
      .s3_noinstall_mshr_reg(s3_noinstall_mshr),
      .s3_noinstall_valid_reg(s3_noinstall_valid),
      .s3_part_reg(s3_part),
      .s3_read_reg(s3_read),
      .s3_read_tag(s3_read_tag),
      .s3_read_way_reg(s3_read_way),
      .s3_row_reg(s3_row),
      .s3_set_reg(s3_set),
      .s3_tag_reg(s3_tag),
      .s3_valid_reg(s3_valid),
      .s3_victim_mshr_reg(s3_victim_mshr),
      .s3_victim_valid_reg(s3_victim_valid),
      .s3_victim_way_reg(s3_victim_way),
      .s3_walk_again_reg(s3_walk_again),
      .s3_walk_clean_only_reg(s3_walk_clean_only),
      .s3_walk_handle_reg(s3_walk_handle),
      .s3_walk_push_reg(s3_walk_push),
      .s3_way_reg(s3_way),
      .s3_wbb_entry_reg(s3_wbb_entry),
      .s3_wbb_full_reg(s3_wbb_full),
      .s3_wbb_granted_reg(s3_wbb_granted),
      .s3_wbb_valid_reg(s3_wbb_valid),
      .s3_wdata_reg(s3_wdata),
      .s3_write_full_reg(s3_write_full),
      .s3_wstrb_reg(s3_wstrb),
      .take_op(take_op),
      .s3_tag_we(s3_tag_we),
      .s4_tag_we(s4_tag_we),
      .s4_tag_set(s4_tag_set),
      .s4_tag_row(s4_tag_row),
      .s4_rrpv_we(s4_rrpv_we),
      .s4_rrpv_row(s4_rrpv_row),
      .s4_valid(s4_valid),
      .s4_set(s4_set),
      .s4_long(s4_long),
      .s5_valid(s5_valid),
      .s5_set(s5_set),
      .s5_long(s5_long),
      .slot_free(slot_free),
      .slot_spare(slot_spare)
  );

  // ===========================================================================
  // Outcomes, SECDED, responses and pushes
  // ===========================================================================

  hw_l2_bank_back #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_INDEX(BANK_INDEX),
      .NUM_WAYS(NUM_WAYS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .REQ_ENTRIES(REQ_ENTRIES),
      .ADDR_WIDTH(ADDR_WIDTH),
      .LINE_W(LINE_W),
      .BANK_BITS(BANK_BITS),
      .BANK_W(BANK_W),
      .SET_W(SET_W),
      .TAG_W(TAG_W),
      .ENTRY_W(ENTRY_W),
      .WAY_W(WAY_W),
      .PART_W(PART_W),
      .INDEX_W(INDEX_W),
      .POISON_W(POISON_W),
      .STATE_W(STATE_W),
      .RRPV_W(RRPV_W),
      .DATA_W(DATA_W),
      .STRB_W(STRB_W),
      .ROW_W(ROW_W),
      .OWNER_W(OWNER_W),
      .ENT_W(ENT_W),
      .TAG_ROW_W(TAG_ROW_W),
      .RRPV_ROW_W(RRPV_ROW_W),
      .DATA_ROWS(DATA_ROWS),
      .DATA_ADDR_W(DATA_ADDR_W)
  ) u_back (
      .clk(clk),
      .rst_n(rst_n),
      .m_out_valid(m_out_valid),
      .m_out_entry(m_out_entry),
      .m_out_code(m_out_code),
      .m_out_index(m_out_index),
      .s_next_mshr(s_next_mshr),
      .m_alloc_valid(m_alloc_valid),
      .m_alloc_mshr(m_alloc_mshr),
      .m_alloc_entry(m_alloc_entry),
      .m_alloc_write(m_alloc_write),
      .m_alloc_latency(m_alloc_latency),
      .m_alloc_partition(m_alloc_partition),
      .m_alloc_set(m_alloc_set),
      .m_alloc_tag(m_alloc_tag),
      .m_alloc_bypass(m_alloc_bypass),
      .m_alloc_way(m_alloc_way),
      .m_alloc_supersede(m_alloc_supersede),
      .m_alloc_victim_valid(m_alloc_victim_valid),
      .m_alloc_victim_tag(m_alloc_victim_tag),
      .m_alloc_victim_dirty(m_alloc_victim_dirty),
      .m_alloc_source(m_alloc_source),
      .m_alloc_copy_mshr(m_alloc_copy_mshr),
      .m_alloc_wdata(m_alloc_wdata),
      .m_alloc_wstrb(m_alloc_wstrb),
      .m_merge_valid(m_merge_valid),
      .m_merge_mshr(m_merge_mshr),
      .m_merge_entry(m_merge_entry),
      .m_merge_latency(m_merge_latency),
      .m_merge_write(m_merge_write),
      .m_merge_wdata(m_merge_wdata),
      .m_merge_wstrb(m_merge_wstrb),
      .m_victim_dirty_valid(m_victim_dirty_valid),
      .m_victim_dirty_mshr(m_victim_dirty_mshr),
      .m_wbb_wait_valid(m_wbb_wait_valid),
      .m_wbb_wait_retry(m_wbb_wait_retry),
      .m_wbb_wait_entry(m_wbb_wait_entry),
      .m_wbb_wait_partition(m_wbb_wait_partition),
      .m_copy_valid(m_copy_valid),
      .m_copy_mshr(m_copy_mshr),
      .m_copy_data(m_copy_data),
      .m_copy_poison(m_copy_poison),
      .m_forward_data(m_forward_data),
      .m_forward_poison(m_forward_poison),
      .m_fill_done_valid(m_fill_done_valid),
      .m_fill_done_mshr(m_fill_done_mshr),
      .m_fill_done_installed(m_fill_done_installed),
      .m_wbb_push_valid(m_wbb_push_valid),
      .m_wbb_push_kind(m_wbb_push_kind),
      .m_wbb_push_mshr(m_wbb_push_mshr),
      .m_wbb_push_set(m_wbb_push_set),
      .m_wbb_push_tag(m_wbb_push_tag),
      .m_wbb_push_partition(m_wbb_push_partition),
      .m_wbb_push_data(m_wbb_push_data),
      .m_wbb_push_strb(m_wbb_push_strb),
      .m_wbb_push_poison(m_wbb_push_poison),
      .m_wbb_cancel(m_wbb_cancel),
      .s_answer_valid(s_answer_valid),
      .s_answer_ready(s_answer_ready),
      .s_answer_entry(s_answer_entry),
      .s_answer_resp(s_answer_resp),
      .s_answer_data(s_answer_data),
      .s_answer_latency(s_answer_latency),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_ready(m_rsp_ready),
      .m_rsp_entry(m_rsp_entry),
      .m_rsp_resp(m_rsp_resp),
      .m_rsp_data(m_rsp_data),
      .m_occ_valid(m_occ_valid),
      .m_occ_old_valid(m_occ_old_valid),
      .m_occ_old_owner(m_occ_old_owner),
      .m_occ_new_valid(m_occ_new_valid),
      .m_occ_new_owner(m_occ_new_owner),
      .m_count_valid(m_count_valid),
      .m_count_partition(m_count_partition),
      .m_count_miss(m_count_miss),
      .s_walk_done_valid(s_walk_done_valid),
      .s_walk_done_again(s_walk_done_again),
      .m_ecc_valid(m_ecc_valid),
      .m_ecc_line(m_ecc_line),
      .m_ecc_set(m_ecc_set),
      .m_ecc_way(m_ecc_way),
      .m_ecc_corr_valid(m_ecc_corr_valid),
      .s3_tag_we(s3_tag_we),
      .s4_tag_we_reg(s4_tag_we),
      .s4_tag_set_reg(s4_tag_set),
      .s4_tag_row_reg(s4_tag_row),
      .s4_rrpv_we_reg(s4_rrpv_we),
      .s4_rrpv_row_reg(s4_rrpv_row),
      .s4_valid_reg(s4_valid),
      .s4_set_reg(s4_set),
      .s4_long_reg(s4_long),
      .s5_valid_reg(s5_valid),
      .s5_set_reg(s5_set),
      .s5_long_reg(s5_long),
      .slot_free(slot_free),
      .slot_spare(slot_spare),
      .install_row(install_row),
      .s2_valid(s2_valid),
      .s2_read_way(s2_read_way),
      .s2_set(s2_set),
      .s3_choice_found(s3_choice_found),
      .s3_choice_rrpv(s3_choice_rrpv),
      .s3_choice_way(s3_choice_way),
      .s3_code(s3_code),
      .s3_current_rrpv(s3_current_rrpv),
      .s3_entry(s3_entry),
      .s3_fill_clean(s3_fill_clean),
      .s3_fill_dirty(s3_fill_dirty),
      .s3_fill_has_way(s3_fill_has_way),
      .s3_fill_install(s3_fill_install),
      .s3_fill_mshr(s3_fill_mshr),
      .s3_fill_victim_push(s3_fill_victim_push),
      .s3_fill_victim_tag(s3_fill_victim_tag),
      .s3_fill_way(s3_fill_way),
      .s3_grant(s3_grant),
      .s3_hit_dirty(s3_hit_dirty),
      .s3_hit_in_mask(s3_hit_in_mask),
      .s3_hit_pending(s3_hit_pending),
      .s3_hit_valid(s3_hit_valid),
      .s3_kind(s3_kind),
      .s3_latency(s3_latency),
      .s3_live_free(s3_live_free),
      .s3_live_mshr(s3_live_mshr),
      .s3_live_valid(s3_live_valid),
      .s3_long(s3_long),
      .s3_mask_empty(s3_mask_empty),
      .s3_noinstall_free(s3_noinstall_free),
      .s3_noinstall_mshr(s3_noinstall_mshr),
      .s3_noinstall_valid(s3_noinstall_valid),
      .s3_part(s3_part),
      .s3_read(s3_read),
      .s3_read_tag(s3_read_tag),
      .s3_read_way(s3_read_way),
      .s3_row(s3_row),
      .s3_set(s3_set),
      .s3_tag(s3_tag),
      .s3_valid(s3_valid),
      .s3_victim_mshr(s3_victim_mshr),
      .s3_victim_valid(s3_victim_valid),
      .s3_victim_way(s3_victim_way),
      .s3_walk_again(s3_walk_again),
      .s3_walk_clean_only(s3_walk_clean_only),
      .s3_walk_handle(s3_walk_handle),
      .s3_walk_push(s3_walk_push),
      .s3_way(s3_way),
      .s3_wbb_entry(s3_wbb_entry),
      .s3_wbb_full(s3_wbb_full),
      .s3_wbb_granted(s3_wbb_granted),
      .s3_wbb_valid(s3_wbb_valid),
      .s3_wdata(s3_wdata),
      .s3_write_full(s3_write_full),
      .s3_wstrb(s3_wstrb),
      .take_op(take_op),
      .data_rdata(data_rdata),
      .data_en(data_en),
      .data_we(data_we),
      .data_addr(data_addr),
      .data_wdata(data_wdata)
  );

  // ===========================================================================
  // Data array
  // ===========================================================================
  // Kept at this level so the row of a set and way stays at u_data_ram.mem.
  hw_ram_1p #(
      .WIDTH(ROW_W),
      .DEPTH(DATA_ROWS)
  ) u_data_ram (
      .clk  (clk),
      .en   (data_en),
      .we   (data_we),
      .addr (data_addr),
      .wdata(data_wdata),
      .rdata(data_rdata)
  );

  wire unused_next_mshr_valid = s_next_mshr_valid;

endmodule
