// =============================================================================
// hw_l2_bank_back.v : bank outcomes, data array access, SECDED and pushes
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_bank_back #(
    parameter integer NUM_BANKS = 4,
    parameter integer BANK_INDEX = 0,
    parameter integer NUM_WAYS = 16,
    parameter integer SETS_PER_BANK = 1024,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer REQ_ENTRIES = 128,
    parameter integer ADDR_WIDTH = 40,
    parameter integer LINE_W = ADDR_WIDTH - `HW_L2_OFFSET_W,
    parameter integer BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0,
    parameter integer BANK_W = (NUM_BANKS > 1) ? BANK_BITS : 1,
    parameter integer SET_W = $clog2(SETS_PER_BANK),
    parameter integer TAG_W = LINE_W - BANK_BITS - SET_W,
    parameter integer ENTRY_W = $clog2(REQ_ENTRIES),
    parameter integer WAY_W = $clog2(NUM_WAYS),
    parameter integer PART_W = `HW_L2_PART_W,
    parameter integer INDEX_W = `HW_L2_M_INDEX_W,
    parameter integer POISON_W = `HW_L2_POISON_W,
    parameter integer STATE_W = `HW_L2_STATE_W,
    parameter integer RRPV_W = `HW_L2_RRPV_W,
    parameter integer DATA_W = `HW_L2_S_DATA_W,
    parameter integer STRB_W = `HW_L2_S_STRB_W,
    parameter integer ROW_W = `HW_L2_ECC_ROW_W,
    parameter integer OWNER_W = (NUM_PARTITIONS > 1) ? $clog2(NUM_PARTITIONS) : 1,
    parameter integer ENT_W = TAG_W + STATE_W + OWNER_W,
    parameter integer TAG_ROW_W = NUM_WAYS * ENT_W,
    parameter integer RRPV_ROW_W = NUM_WAYS * RRPV_W,
    parameter integer DATA_ROWS = SETS_PER_BANK * NUM_WAYS,
    parameter integer DATA_ADDR_W = $clog2(DATA_ROWS)
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Outcome to admission
    output wire                       m_out_valid,
    output wire [        ENTRY_W-1:0] m_out_entry,
    output wire [   `HW_L2_OUT_W-1:0] m_out_code,
    output wire [        INDEX_W-1:0] m_out_index,
    // Next free MSHR
    input  wire [        INDEX_W-1:0] s_next_mshr,
    // Allocation
    output wire                       m_alloc_valid,
    output wire [        INDEX_W-1:0] m_alloc_mshr,
    output wire [        ENTRY_W-1:0] m_alloc_entry,
    output wire                       m_alloc_write,
    output wire                       m_alloc_latency,
    output wire [         PART_W-1:0] m_alloc_partition,
    output wire [          SET_W-1:0] m_alloc_set,
    output wire [          TAG_W-1:0] m_alloc_tag,
    output wire                       m_alloc_bypass,
    output wire [          WAY_W-1:0] m_alloc_way,
    output wire                       m_alloc_supersede,
    output wire                       m_alloc_victim_valid,
    output wire [          TAG_W-1:0] m_alloc_victim_tag,
    output wire                       m_alloc_victim_dirty,
    output wire [   `HW_L2_SRC_W-1:0] m_alloc_source,
    output wire [        INDEX_W-1:0] m_alloc_copy_mshr,
    output wire [`HW_L2_S_DATA_W-1:0] m_alloc_wdata,
    output wire [`HW_L2_S_STRB_W-1:0] m_alloc_wstrb,
    // Merge, victim update and WBB wait notice
    output wire                       m_merge_valid,
    output wire [        INDEX_W-1:0] m_merge_mshr,
    output wire [        ENTRY_W-1:0] m_merge_entry,
    output wire                       m_merge_latency,
    output wire                       m_merge_write,
    output wire [`HW_L2_S_DATA_W-1:0] m_merge_wdata,
    output wire [`HW_L2_S_STRB_W-1:0] m_merge_wstrb,
    output wire                       m_victim_dirty_valid,
    output wire [        INDEX_W-1:0] m_victim_dirty_mshr,
    output wire                       m_wbb_wait_valid,
    output wire                       m_wbb_wait_retry,
    output wire [        INDEX_W-1:0] m_wbb_wait_entry,
    output wire [         PART_W-1:0] m_wbb_wait_partition,
    // Victim copy data
    output wire                       m_copy_valid,
    output wire [        INDEX_W-1:0] m_copy_mshr,
    output wire [`HW_L2_S_DATA_W-1:0] m_copy_data,
    output wire [       POISON_W-1:0] m_copy_poison,
    // Forwarding data
    input  wire [`HW_L2_S_DATA_W-1:0] m_forward_data,
    input  wire [       POISON_W-1:0] m_forward_poison,
    // Fill completion
    output wire                       m_fill_done_valid,
    output wire [        INDEX_W-1:0] m_fill_done_mshr,
    output wire                       m_fill_done_installed,
    // WBB pushes
    output wire                       m_wbb_push_valid,
    output wire [  `HW_L2_PUSH_W-1:0] m_wbb_push_kind,
    output wire [        INDEX_W-1:0] m_wbb_push_mshr,
    output wire [          SET_W-1:0] m_wbb_push_set,
    output wire [          TAG_W-1:0] m_wbb_push_tag,
    output wire [         PART_W-1:0] m_wbb_push_partition,
    output wire [`HW_L2_S_DATA_W-1:0] m_wbb_push_data,
    output wire [`HW_L2_S_STRB_W-1:0] m_wbb_push_strb,
    output wire [       POISON_W-1:0] m_wbb_push_poison,
    output wire [                1:0] m_wbb_cancel,
    // Answers from the miss unit
    input  wire                       s_answer_valid,
    output wire                       s_answer_ready,
    input  wire [        ENTRY_W-1:0] s_answer_entry,
    input  wire [                1:0] s_answer_resp,
    input  wire [`HW_L2_S_DATA_W-1:0] s_answer_data,
    input  wire                       s_answer_latency,
    // Response port to ingress
    output wire                       m_rsp_valid,
    input  wire                       m_rsp_ready,
    output wire [        ENTRY_W-1:0] m_rsp_entry,
    output wire [                1:0] m_rsp_resp,
    output wire [`HW_L2_S_DATA_W-1:0] m_rsp_data,
    // Occupancy events and lookup counts
    output wire                       m_occ_valid,
    output wire                       m_occ_old_valid,
    output wire [         PART_W-1:0] m_occ_old_owner,
    output wire                       m_occ_new_valid,
    output wire [         PART_W-1:0] m_occ_new_owner,
    output wire                       m_count_valid,
    output wire [         PART_W-1:0] m_count_partition,
    output wire                       m_count_miss,
    // Walker op ends
    output wire                       s_walk_done_valid,
    output wire                       s_walk_done_again,
    // Data error reports
    output wire                       m_ecc_valid,
    output wire [         LINE_W-1:0] m_ecc_line,
    output wire [          SET_W-1:0] m_ecc_set,
    output wire [          WAY_W-1:0] m_ecc_way,
    output wire                       m_ecc_corr_valid,
    // Array writes and window to the front end
    output wire                       s3_tag_we,
    output reg                        s4_tag_we_reg,
    output reg  [          SET_W-1:0] s4_tag_set_reg,
    output reg  [      TAG_ROW_W-1:0] s4_tag_row_reg,
    output reg                        s4_rrpv_we_reg,
    output reg  [     RRPV_ROW_W-1:0] s4_rrpv_row_reg,
    output reg                        s4_valid_reg,
    output reg  [          SET_W-1:0] s4_set_reg,
    output reg                        s4_long_reg,
    output reg                        s5_valid_reg,
    output reg  [          SET_W-1:0] s5_set_reg,
    output reg                        s5_long_reg,
    output wire                       slot_free,
    output wire                       slot_spare,
    // Stage 2 and 3 state of the front end
    input  wire [          ROW_W-1:0] install_row,
    input  wire                       s2_valid,
    input  wire [          WAY_W-1:0] s2_read_way,
    input  wire [          SET_W-1:0] s2_set,
    input  wire                       s3_choice_found,
    input  wire [     RRPV_ROW_W-1:0] s3_choice_rrpv,
    input  wire [          WAY_W-1:0] s3_choice_way,
    input  wire [    `HW_L2_OP_W-1:0] s3_code,
    input  wire [     RRPV_ROW_W-1:0] s3_current_rrpv,
    input  wire [        ENTRY_W-1:0] s3_entry,
    input  wire                       s3_fill_clean,
    input  wire                       s3_fill_dirty,
    input  wire                       s3_fill_has_way,
    input  wire                       s3_fill_install,
    input  wire [        INDEX_W-1:0] s3_fill_mshr,
    input  wire                       s3_fill_victim_push,
    input  wire [          TAG_W-1:0] s3_fill_victim_tag,
    input  wire [          WAY_W-1:0] s3_fill_way,
    input  wire                       s3_grant,
    input  wire                       s3_hit_dirty,
    input  wire                       s3_hit_in_mask,
    input  wire                       s3_hit_pending,
    input  wire                       s3_hit_valid,
    input  wire [                1:0] s3_kind,
    input  wire                       s3_latency,
    input  wire                       s3_live_free,
    input  wire [        INDEX_W-1:0] s3_live_mshr,
    input  wire                       s3_live_valid,
    input  wire                       s3_long,
    input  wire                       s3_mask_empty,
    input  wire                       s3_noinstall_free,
    input  wire [        INDEX_W-1:0] s3_noinstall_mshr,
    input  wire                       s3_noinstall_valid,
    input  wire [         PART_W-1:0] s3_part,
    input  wire                       s3_read,
    input  wire [          TAG_W-1:0] s3_read_tag,
    input  wire [          WAY_W-1:0] s3_read_way,
    input  wire [      TAG_ROW_W-1:0] s3_row,
    input  wire [          SET_W-1:0] s3_set,
    input  wire [          TAG_W-1:0] s3_tag,
    input  wire                       s3_valid,
    input  wire [        INDEX_W-1:0] s3_victim_mshr,
    input  wire                       s3_victim_valid,
    input  wire [          WAY_W-1:0] s3_victim_way,
    input  wire                       s3_walk_again,
    input  wire                       s3_walk_clean_only,
    input  wire                       s3_walk_handle,
    input  wire                       s3_walk_push,
    input  wire [          WAY_W-1:0] s3_way,
    input  wire [        INDEX_W-1:0] s3_wbb_entry,
    input  wire                       s3_wbb_full,
    input  wire                       s3_wbb_granted,
    input  wire                       s3_wbb_valid,
    input  wire [         DATA_W-1:0] s3_wdata,
    input  wire                       s3_write_full,
    input  wire [         STRB_W-1:0] s3_wstrb,
    input  wire                       take_op,
    // Data array port
    input  wire [          ROW_W-1:0] data_rdata,
    output reg                        data_en,
    output reg                        data_we,
    output reg  [    DATA_ADDR_W-1:0] data_addr,
    output reg  [          ROW_W-1:0] data_wdata
);

  // ===========================================================================
  // Local codes
  // ===========================================================================
  localparam integer RSP_SLOTS = 7;
  localparam [1:0] KIND_LOOKUP = 2'd0;
  localparam [1:0] KIND_FILL = 2'd1;
  localparam [1:0] KIND_WALK = 2'd2;
  localparam [BANK_W-1:0] BANK_ID = BANK_INDEX[BANK_W-1:0];

  // Data row of a set and way
  function automatic [DATA_ADDR_W-1:0] data_row;
    input [SET_W-1:0] set;
    input [WAY_W-1:0] way;
    begin
      data_row = set * NUM_WAYS[DATA_ADDR_W-1:0] + {{(DATA_ADDR_W - WAY_W) {1'b0}}, way};
    end
  endfunction

  function automatic [PART_W-1:0] widen_owner;
    input [OWNER_W-1:0] owner;
    begin
      widen_owner = {PART_W{1'b0}};
      widen_owner[OWNER_W-1:0] = owner;
    end
  endfunction

  // ===========================================================================
  // Stage 4 operands
  // ===========================================================================
  reg  [       TAG_W-1:0] s4_tag_reg;
  reg  [      PART_W-1:0] s4_part_reg;
  reg  [     ENTRY_W-1:0] s4_entry_reg;
  reg                     s4_write_reg;
  reg                     s4_latency_reg;

  // ===========================================================================
  // Stage 3: second victim stage, outcome, fill line write
  // ===========================================================================
  wire                    s3_lookup = s3_valid && (s3_kind == KIND_LOOKUP);
  wire                    s3_fill = s3_valid && (s3_kind == KIND_FILL);
  wire                    s3_walk = s3_valid && (s3_kind == KIND_WALK);

  wire [       ENT_W-1:0] s3_choice_entry = s3_row[s3_choice_way*ENT_W+:ENT_W];
  wire [     STATE_W-1:0] s3_choice_state = s3_choice_entry[TAG_W+:STATE_W];

  wire                    d_out_valid;
  wire [`HW_L2_OUT_W-1:0] d_out_code;
  wire [     INDEX_W-1:0] d_out_index;
  wire                    d_count_valid;
  wire                    d_count_miss;
  wire                    d_alloc_valid;
  wire                    d_alloc_bypass;
  wire                    d_alloc_supersede;
  wire                    d_alloc_victim;
  wire [`HW_L2_SRC_W-1:0] d_alloc_source;
  wire                    d_merge_valid;
  wire [     INDEX_W-1:0] d_merge_mshr;
  wire                    d_victim_dirty_valid;
  wire                    d_wbb_wait_valid;
  wire                    d_wbb_wait_retry;
  wire                    d_cancel;
  wire                    d_tag_write;
  wire [       WAY_W-1:0] d_tag_way;
  wire [     STATE_W-1:0] d_tag_state;
  wire                    d_tag_new_line;
  wire                    d_rrpv_hit;
  wire                    d_rrpv_alloc;
  wire                    d_merge_write;
  wire [       WAY_W-1:0] d_merge_way;
  wire                    d_rsp_valid;
  wire                    d_rsp_forward;
  wire                    d_rsp_read;
  wire                    d_release_none;
  wire                    d_line_push;
  wire                    d_victim_push;
  wire                    d_walk_push;
  wire                    d_around_push;
  wire                    d_fill_done;
  wire                    d_walk_done;

  hw_l2_bank_decide #(
      .NUM_WAYS(NUM_WAYS)
  ) u_decide (
      .is_lookup         (s3_lookup),
      .is_fill           (s3_fill),
      .is_walk           (s3_walk),
      .code              (s3_code),
      .grant             (s3_grant),
      .mask_empty        (s3_mask_empty),
      .write_full        (s3_write_full),
      .hit_valid         (s3_hit_valid),
      .hit_pending       (s3_hit_pending),
      .hit_way           (s3_way),
      .hit_dirty         (s3_hit_dirty),
      .hit_in_mask       (s3_hit_in_mask),
      .live_valid        (s3_live_valid),
      .live_mshr         (s3_live_mshr),
      .live_free         (s3_live_free),
      .noinstall_valid   (s3_noinstall_valid),
      .noinstall_mshr    (s3_noinstall_mshr),
      .noinstall_free    (s3_noinstall_free),
      .victim_valid      (s3_victim_valid),
      .victim_way        (s3_victim_way),
      .wbb_valid         (s3_wbb_valid),
      .wbb_entry         (s3_wbb_entry),
      .wbb_full          (s3_wbb_full),
      .wbb_granted       (s3_wbb_granted),
      .choice_found      (s3_choice_found),
      .choice_way        (s3_choice_way),
      .choice_state      (s3_choice_state),
      .fill_has_way      (s3_fill_has_way),
      .fill_install      (s3_fill_install),
      .fill_dirty        (s3_fill_dirty),
      .fill_clean        (s3_fill_clean),
      .fill_victim_push  (s3_fill_victim_push),
      .walk_handle       (s3_walk_handle),
      .walk_way          (s3_way),
      .walk_push         (s3_walk_push),
      .walk_clean_only   (s3_walk_clean_only),
      .walk_granted      (s3_wbb_granted),
      .out_valid         (d_out_valid),
      .out_code          (d_out_code),
      .out_index         (d_out_index),
      .count_valid       (d_count_valid),
      .count_miss        (d_count_miss),
      .alloc_valid       (d_alloc_valid),
      .alloc_bypass      (d_alloc_bypass),
      .alloc_supersede   (d_alloc_supersede),
      .alloc_victim      (d_alloc_victim),
      .alloc_source      (d_alloc_source),
      .merge_valid       (d_merge_valid),
      .merge_mshr        (d_merge_mshr),
      .victim_dirty_valid(d_victim_dirty_valid),
      .wbb_wait_valid    (d_wbb_wait_valid),
      .wbb_wait_retry    (d_wbb_wait_retry),
      .cancel            (d_cancel),
      .tag_write         (d_tag_write),
      .tag_way           (d_tag_way),
      .tag_state         (d_tag_state),
      .tag_new_line      (d_tag_new_line),
      .rrpv_hit          (d_rrpv_hit),
      .rrpv_alloc        (d_rrpv_alloc),
      .merge_write       (d_merge_write),
      .merge_way         (d_merge_way),
      .rsp_valid         (d_rsp_valid),
      .rsp_forward       (d_rsp_forward),
      .rsp_read          (d_rsp_read),
      .release_none      (d_release_none),
      .line_push         (d_line_push),
      .victim_push       (d_victim_push),
      .walk_push_out     (d_walk_push),
      .around_push       (d_around_push),
      .fill_done         (d_fill_done),
      .walk_done         (d_walk_done)
  );

  // New tag entry of the written way
  wire [STATE_W-1:0] s3_old_state = s3_row[d_tag_way*ENT_W+TAG_W+:STATE_W];
  wire [OWNER_W-1:0] s3_old_owner = s3_row[d_tag_way*ENT_W+TAG_W+STATE_W+:OWNER_W];
  wire [OWNER_W-1:0] s3_new_owner = s3_part[OWNER_W-1:0];
  reg [TAG_ROW_W-1:0] s3_new_row;
  reg [RRPV_ROW_W-1:0] s3_new_rrpv;
  integer new_way;

  // Each way's entry is updated in place, so the late way choice only steers
  // a two-way select per way rather than a read of the old entry.
  always @* begin
    s3_new_row = s3_row;
    for (new_way = 0; new_way < NUM_WAYS; new_way = new_way + 1) begin
      if (d_tag_way == new_way[WAY_W-1:0]) begin
        s3_new_row[new_way*ENT_W+TAG_W+:STATE_W] = d_tag_state;
        if (d_tag_new_line) begin
          s3_new_row[new_way*ENT_W+:TAG_W] = s3_tag;
          s3_new_row[new_way*ENT_W+TAG_W+STATE_W+:OWNER_W] = s3_new_owner;
        end
      end
    end

    s3_new_rrpv = d_rrpv_alloc ? s3_choice_rrpv : s3_current_rrpv;
    if (d_rrpv_hit) begin
      s3_new_rrpv[s3_way*RRPV_W+:RRPV_W] = `HW_L2_RRPV_HIT;
    end
  end

  wire s3_old_valid = (s3_old_state == `HW_L2_STATE_CLEAN) || (s3_old_state == `HW_L2_STATE_DIRTY);
  wire s3_new_valid = (d_tag_state == `HW_L2_STATE_CLEAN) || (d_tag_state == `HW_L2_STATE_DIRTY);

  // Stage 4 registers
  reg s4_out_valid_reg;
  reg [`HW_L2_OUT_W-1:0] s4_out_code_reg;
  reg [INDEX_W-1:0] s4_out_index_reg;
  reg s4_count_valid_reg;
  reg s4_count_miss_reg;
  reg s4_alloc_valid_reg;
  reg s4_alloc_bypass_reg;
  reg [WAY_W-1:0] s4_alloc_way_reg;
  reg s4_alloc_supersede_reg;
  reg s4_alloc_victim_reg;
  reg [TAG_W-1:0] s4_alloc_victim_tag_reg;
  reg s4_alloc_victim_dirty_reg;
  reg [`HW_L2_SRC_W-1:0] s4_alloc_source_reg;
  reg s4_merge_valid_reg;
  reg [INDEX_W-1:0] s4_merge_mshr_reg;
  reg s4_victim_dirty_valid_reg;
  reg [INDEX_W-1:0] s4_victim_mshr_reg;
  reg s4_wbb_wait_valid_reg;
  reg s4_wbb_wait_retry_reg;
  reg [INDEX_W-1:0] s4_wbb_entry_reg;
  reg s4_cancel_reg;
  reg s4_occ_old_valid_reg;
  reg [PART_W-1:0] s4_occ_old_owner_reg;
  reg s4_occ_new_valid_reg;
  reg [PART_W-1:0] s4_occ_new_owner_reg;
  reg s4_rsp_valid_reg;
  reg s4_rsp_forward_reg;
  reg s4_rsp_read_reg;
  reg s4_release_none_reg;
  reg s4_line_push_reg;
  reg s4_data_push_reg;
  reg [`HW_L2_PUSH_W-1:0] s4_push_kind_reg;
  reg [TAG_W-1:0] s4_push_tag_reg;
  reg s4_fill_done_reg;
  reg s4_fill_installed_reg;
  reg [INDEX_W-1:0] s4_fill_mshr_reg;
  reg s4_walk_done_reg;
  reg s4_walk_again_reg;
  reg s4_merge_write_reg;
  reg [WAY_W-1:0] s4_merge_way_reg;
  reg s4_read_reg;
  reg [WAY_W-1:0] s4_read_way_reg;
  reg [TAG_W-1:0] s4_read_tag_reg;
  reg [DATA_W-1:0] s4_wdata_reg;
  reg [STRB_W-1:0] s4_wstrb_reg;
  reg [ROW_W-1:0] s4_raw_reg;

  // The late-write flag is qualified by the stage valid, since it leaves the
  // unit as a window bit
  wire s4_long_next = s3_valid &&
      (s3_long || (d_alloc_valid && (d_alloc_source == `HW_L2_SRC_VICTIM_COPY)));

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg              <= 1'b0;
      s4_out_valid_reg          <= 1'b0;
      s4_count_valid_reg        <= 1'b0;
      s4_alloc_valid_reg        <= 1'b0;
      s4_merge_valid_reg        <= 1'b0;
      s4_victim_dirty_valid_reg <= 1'b0;
      s4_wbb_wait_valid_reg     <= 1'b0;
      s4_cancel_reg             <= 1'b0;
      s4_tag_we_reg             <= 1'b0;
      s4_rrpv_we_reg            <= 1'b0;
      s4_rsp_valid_reg          <= 1'b0;
      s4_release_none_reg       <= 1'b0;
      s4_line_push_reg          <= 1'b0;
      s4_data_push_reg          <= 1'b0;
      s4_fill_done_reg          <= 1'b0;
      s4_walk_done_reg          <= 1'b0;
      s4_merge_write_reg        <= 1'b0;
      s4_read_reg               <= 1'b0;
      s4_long_reg               <= 1'b0;
    end else begin
      s4_valid_reg              <= s3_valid;
      s4_out_valid_reg          <= d_out_valid;
      s4_count_valid_reg        <= d_count_valid;
      s4_alloc_valid_reg        <= d_alloc_valid;
      s4_merge_valid_reg        <= d_merge_valid;
      s4_victim_dirty_valid_reg <= d_victim_dirty_valid;
      s4_wbb_wait_valid_reg     <= d_wbb_wait_valid;
      s4_cancel_reg             <= d_cancel;
      s4_tag_we_reg             <= d_tag_write;
      s4_rrpv_we_reg            <= d_rrpv_hit || d_rrpv_alloc;
      s4_rsp_valid_reg          <= d_rsp_valid;
      s4_release_none_reg       <= s3_lookup && d_release_none;
      s4_line_push_reg          <= d_line_push;
      s4_data_push_reg          <= d_victim_push || d_walk_push || d_around_push;
      s4_fill_done_reg          <= d_fill_done;
      s4_walk_done_reg          <= d_walk_done;
      s4_merge_write_reg        <= d_merge_write;
      s4_read_reg               <= s3_read;
      s4_long_reg               <= s4_long_next;
    end
  end

  always @(posedge clk) begin
    s4_set_reg <= s3_set;
    s4_tag_reg <= s3_tag;
    s4_part_reg <= s3_part;
    s4_entry_reg <= s3_entry;
    s4_write_reg <= (s3_code == `HW_L2_OP_WRITE) || (s3_code == `HW_L2_OP_MOVE_WRITE);
    s4_latency_reg <= s3_latency;

    s4_out_code_reg <= d_out_code;
    s4_out_index_reg <= d_out_index;
    s4_count_miss_reg <= d_count_miss;
    s4_alloc_bypass_reg <= d_alloc_bypass;
    s4_alloc_way_reg <= s3_choice_way;
    s4_alloc_supersede_reg <= d_alloc_supersede;
    s4_alloc_victim_reg <= d_alloc_victim;
    s4_alloc_victim_tag_reg <= s3_choice_entry[TAG_W-1:0];
    s4_alloc_victim_dirty_reg <= d_alloc_victim && (s3_choice_state == `HW_L2_STATE_DIRTY);
    s4_alloc_source_reg <= d_alloc_source;
    s4_merge_mshr_reg <= d_merge_mshr;
    s4_victim_mshr_reg <= s3_victim_mshr;
    s4_wbb_wait_retry_reg <= d_wbb_wait_retry;
    s4_wbb_entry_reg <= s3_wbb_entry;

    s4_tag_set_reg <= s3_set;
    s4_tag_row_reg <= s3_new_row;
    s4_rrpv_row_reg <= s3_new_rrpv;
    s4_occ_old_valid_reg <= s3_old_valid;
    s4_occ_old_owner_reg <= widen_owner(s3_old_owner);
    s4_occ_new_valid_reg <= s3_new_valid;
    s4_occ_new_owner_reg <= widen_owner(d_tag_new_line ? s3_new_owner : s3_old_owner);

    s4_rsp_forward_reg <= d_rsp_forward;
    s4_rsp_read_reg <= d_rsp_read;

    // Data pushes: a victim carries the fill's requester, a walked line its owner
    s4_push_kind_reg <= d_victim_push ? `HW_L2_PUSH_VICTIM :
        d_walk_push ? `HW_L2_PUSH_WALK : `HW_L2_PUSH_AROUND;
    s4_push_tag_reg <= d_victim_push ? s3_fill_victim_tag : d_walk_push ? s3_read_tag : s3_tag;

    s4_fill_installed_reg <= s3_fill_install;
    s4_fill_mshr_reg <= s3_fill_mshr;
    s4_walk_again_reg <= s3_walk_again;
    s4_merge_way_reg <= d_merge_way;
    s4_read_way_reg <= s3_read_way;
    s4_read_tag_reg <= s3_read_tag;
    s4_wdata_reg <= s3_wdata;
    s4_wstrb_reg <= s3_wstrb;
    s4_raw_reg <= data_rdata;
  end

  // ===========================================================================
  // Stage 4: SECDED, outcome, tag and replacement write, fresh response
  // ===========================================================================
  wire [  DATA_W-1:0] dec_data;
  wire [POISON_W-1:0] dec_poison;
  wire                dec_corrected;
  wire                dec_uncorrectable;

  hw_l2_bank_ecc_dec u_read_dec (
      .row          (s4_raw_reg),
      .data         (dec_data),
      .poison       (dec_poison),
      .corrected    (dec_corrected),
      .uncorrectable(dec_uncorrectable)
  );

  // Outcome
  wire s4_alloc_out = s4_out_valid_reg && (s4_out_code_reg == `HW_L2_OUT_ALLOC);

  assign m_out_valid           = s4_out_valid_reg;
  assign m_out_entry           = s4_entry_reg;
  assign m_out_code            = s4_out_code_reg;
  // An allocation takes the MSHR presented in its own cycle, because the
  // miss unit moves to another one only after it sees the allocation.
  assign m_out_index           = s4_alloc_out ? s_next_mshr : s4_out_index_reg;

  // Allocation
  assign m_alloc_valid         = s4_alloc_valid_reg;
  assign m_alloc_mshr          = s_next_mshr;
  assign m_alloc_entry         = s4_entry_reg;
  assign m_alloc_write         = s4_write_reg;
  assign m_alloc_latency       = s4_latency_reg;
  assign m_alloc_partition     = s4_part_reg;
  assign m_alloc_set           = s4_set_reg;
  assign m_alloc_tag           = s4_tag_reg;
  assign m_alloc_bypass        = s4_alloc_bypass_reg;
  assign m_alloc_way           = s4_alloc_way_reg;
  assign m_alloc_supersede     = s4_alloc_supersede_reg;
  assign m_alloc_victim_valid  = s4_alloc_victim_reg;
  assign m_alloc_victim_tag    = s4_alloc_victim_tag_reg;
  assign m_alloc_victim_dirty  = s4_alloc_victim_dirty_reg;
  assign m_alloc_source        = s4_alloc_source_reg;
  assign m_alloc_copy_mshr     = s4_victim_mshr_reg;
  assign m_alloc_wdata         = s4_wdata_reg;
  assign m_alloc_wstrb         = s4_wstrb_reg;

  // Merge, victim update, WBB wait
  assign m_merge_valid         = s4_merge_valid_reg;
  assign m_merge_mshr          = s4_merge_mshr_reg;
  assign m_merge_entry         = s4_entry_reg;
  assign m_merge_latency       = s4_latency_reg;
  assign m_merge_write         = s4_write_reg;
  assign m_merge_wdata         = s4_wdata_reg;
  assign m_merge_wstrb         = s4_wstrb_reg;
  assign m_victim_dirty_valid  = s4_victim_dirty_valid_reg;
  assign m_victim_dirty_mshr   = s4_victim_mshr_reg;
  assign m_wbb_wait_valid      = s4_wbb_wait_valid_reg;
  assign m_wbb_wait_retry      = s4_wbb_wait_retry_reg;
  assign m_wbb_wait_entry      = s4_wbb_entry_reg;
  assign m_wbb_wait_partition  = s4_part_reg;

  // Counts and occupancy
  assign m_count_valid         = s4_count_valid_reg;
  assign m_count_partition     = s4_part_reg;
  assign m_count_miss          = s4_count_miss_reg;
  assign s3_tag_we             = d_tag_write;
  assign m_occ_valid           = s4_tag_we_reg;
  assign m_occ_old_valid       = s4_occ_old_valid_reg;
  assign m_occ_old_owner       = s4_occ_old_owner_reg;
  assign m_occ_new_valid       = s4_occ_new_valid_reg;
  assign m_occ_new_owner       = s4_occ_new_owner_reg;

  // Fill and walker ends
  assign m_fill_done_valid     = s4_fill_done_reg;
  assign m_fill_done_mshr      = s4_fill_mshr_reg;
  assign m_fill_done_installed = s4_fill_installed_reg;
  assign s_walk_done_valid     = s4_walk_done_reg;
  assign s_walk_done_again     = s4_walk_again_reg;
  assign m_wbb_cancel          = {1'b0, s4_cancel_reg};

  // Fresh response
  wire [DATA_W-1:0] s4_rsp_data = s4_rsp_forward_reg ? m_forward_data : dec_data;
  wire s4_rsp_error = (s4_rsp_read_reg && dec_uncorrectable) ||
      (s4_rsp_forward_reg && |m_forward_poison);

  hw_l2_bank_resp #(
      .REQ_ENTRIES(REQ_ENTRIES),
      .RSP_SLOTS  (RSP_SLOTS)
  ) u_resp (
      .clk             (clk),
      .rst_n           (rst_n),
      .take            (take_op),
      .release_none    (s4_release_none_reg),
      .slot_free       (slot_free),
      .slot_spare      (slot_spare),
      .pipe_valid      (s4_rsp_valid_reg),
      .pipe_entry      (s4_entry_reg),
      .pipe_resp       (s4_rsp_error ? `HW_L2_RESP_SLVERR : `HW_L2_RESP_OKAY),
      .pipe_data       (s4_rsp_data),
      .pipe_latency    (s4_latency_reg),
      .s_answer_valid  (s_answer_valid),
      .s_answer_ready  (s_answer_ready),
      .s_answer_entry  (s_answer_entry),
      .s_answer_resp   (s_answer_resp),
      .s_answer_data   (s_answer_data),
      .s_answer_latency(s_answer_latency),
      .m_rsp_valid     (m_rsp_valid),
      .m_rsp_ready     (m_rsp_ready),
      .m_rsp_entry     (m_rsp_entry),
      .m_rsp_resp      (m_rsp_resp),
      .m_rsp_data      (m_rsp_data)
  );

  // Stage 5 registers
  reg                     s5_copy_reg;
  reg [      INDEX_W-1:0] s5_copy_mshr_reg;
  reg                     s5_data_push_reg;
  reg [`HW_L2_PUSH_W-1:0] s5_push_kind_reg;
  reg [        TAG_W-1:0] s5_push_tag_reg;
  reg [       PART_W-1:0] s5_part_reg;
  reg [      INDEX_W-1:0] s5_fill_mshr_reg;
  reg                     s5_merge_write_reg;
  reg [        WAY_W-1:0] s5_merge_way_reg;
  reg                     s5_read_reg;
  reg [        WAY_W-1:0] s5_read_way_reg;
  reg [        TAG_W-1:0] s5_read_tag_reg;
  reg                     s5_corrected_reg;
  reg                     s5_uncorrectable_reg;
  reg [       DATA_W-1:0] s5_data_reg;
  reg [     POISON_W-1:0] s5_poison_reg;
  reg [       DATA_W-1:0] s5_wdata_reg;
  reg [       STRB_W-1:0] s5_wstrb_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s5_valid_reg       <= 1'b0;
      s5_copy_reg        <= 1'b0;
      s5_data_push_reg   <= 1'b0;
      s5_merge_write_reg <= 1'b0;
      s5_read_reg        <= 1'b0;
    end else begin
      s5_valid_reg       <= s4_valid_reg;
      s5_copy_reg        <= s4_alloc_valid_reg && (s4_alloc_source_reg == `HW_L2_SRC_VICTIM_COPY);
      s5_data_push_reg   <= s4_data_push_reg;
      s5_merge_write_reg <= s4_merge_write_reg;
      s5_read_reg        <= s4_read_reg;
    end
  end

  always @(posedge clk) begin
    s5_set_reg           <= s4_set_reg;
    s5_long_reg          <= s4_long_reg;
    s5_copy_mshr_reg     <= s_next_mshr;
    s5_push_kind_reg     <= s4_push_kind_reg;
    s5_push_tag_reg      <= s4_push_tag_reg;
    s5_part_reg          <= s4_part_reg;
    s5_fill_mshr_reg     <= s4_fill_mshr_reg;
    s5_merge_way_reg     <= s4_merge_way_reg;
    s5_read_way_reg      <= s4_read_way_reg;
    s5_read_tag_reg      <= s4_read_tag_reg;
    s5_corrected_reg     <= dec_corrected;
    s5_uncorrectable_reg <= dec_uncorrectable;
    s5_data_reg          <= dec_data;
    s5_poison_reg        <= dec_poison;
    s5_wdata_reg         <= s4_wdata_reg;
    s5_wstrb_reg         <= s4_wstrb_reg;
  end

  // ===========================================================================
  // Stage 5: merge write, data pushes, copy, error report
  // ===========================================================================
  wire [ROW_W-1:0] merge_row;

  hw_l2_bank_ecc_enc u_merge_enc (
      .base_data  (s5_data_reg),
      .base_poison(s5_poison_reg),
      .new_data   (s5_wdata_reg),
      .new_strb   (s5_wstrb_reg),
      .row        (merge_row)
  );

  assign m_copy_valid  = s5_copy_reg;
  assign m_copy_mshr   = s5_copy_mshr_reg;
  assign m_copy_data   = s5_data_reg;
  assign m_copy_poison = s5_poison_reg;

  // Line pushes go out at stage 4 and data pushes at stage 5, and the input
  // never books both for one cycle.
  wire s5_around = (s5_push_kind_reg == `HW_L2_PUSH_AROUND);

  assign m_wbb_push_valid     = s4_line_push_reg || s5_data_push_reg;
  assign m_wbb_push_kind      = s4_line_push_reg ? `HW_L2_PUSH_LINE : s5_push_kind_reg;
  assign m_wbb_push_mshr      = s4_line_push_reg ? s4_fill_mshr_reg : s5_fill_mshr_reg;
  assign m_wbb_push_set       = s4_line_push_reg ? s4_set_reg : s5_set_reg;
  assign m_wbb_push_tag       = s4_line_push_reg ? s4_tag_reg : s5_push_tag_reg;
  assign m_wbb_push_partition = s4_line_push_reg ? s4_part_reg : s5_part_reg;
  assign m_wbb_push_data      = s5_around ? s5_wdata_reg : s5_data_reg;
  assign m_wbb_push_strb      = (s5_around && !s4_line_push_reg) ? s5_wstrb_reg : {STRB_W{1'b1}};
  assign m_wbb_push_poison    = (s5_around || s4_line_push_reg) ? {POISON_W{1'b0}} : s5_poison_reg;

  // Error report
  wire [LINE_W-1:0] ecc_line;

  hw_l2_addr_build #(
      .NUM_BANKS    (NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .ADDR_WIDTH   (ADDR_WIDTH)
  ) u_ecc_line (
      .bank(BANK_ID),
      .set (s5_set_reg),
      .tag (s5_read_tag_reg),
      .line(ecc_line)
  );

  // The report leaves a cycle after the read, from its own registers, since
  // the error log is in another unit.
  reg               ecc_valid_reg;
  reg               ecc_corr_valid_reg;
  reg  [LINE_W-1:0] ecc_line_reg;
  reg  [ SET_W-1:0] ecc_set_reg;
  reg  [ WAY_W-1:0] ecc_way_reg;

  // A write hit that sets every byte replaces the whole row, so the words it
  // read for the merge are not checked and nothing is reported.
  wire              ecc_checked = s5_read_reg && !(s5_merge_write_reg && (&s5_wstrb_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_valid_reg      <= 1'b0;
      ecc_corr_valid_reg <= 1'b0;
    end else begin
      ecc_valid_reg      <= ecc_checked && s5_uncorrectable_reg;
      ecc_corr_valid_reg <= ecc_checked && s5_corrected_reg;
    end
  end

  always @(posedge clk) begin
    ecc_line_reg <= ecc_line;
    ecc_set_reg  <= s5_set_reg;
    ecc_way_reg  <= s5_read_way_reg;
  end

  assign m_ecc_valid      = ecc_valid_reg;
  assign m_ecc_corr_valid = ecc_corr_valid_reg;
  assign m_ecc_line       = ecc_line_reg;
  assign m_ecc_set        = ecc_set_reg;
  assign m_ecc_way        = ecc_way_reg;

  // ===========================================================================
  // Data array
  // ===========================================================================
  // Reads at stage 2, fill writes at stage 3 and merge writes at stage 5 use
  // the one port in the cycles the input booked for them. Every op reads at
  // stage 2, needed or not, to keep the hit and walker decisions off the macro
  // enables. The row is used only in the next cycle, so the extra reads are
  // harmless.
  wire s3_fill_write = s3_fill && s3_fill_install;

  always @* begin
    data_en    = 1'b0;
    data_we    = 1'b0;
    data_addr  = data_row(s2_set, s2_read_way);
    data_wdata = merge_row;
    if (s5_merge_write_reg) begin
      data_en   = 1'b1;
      data_we   = 1'b1;
      data_addr = data_row(s5_set_reg, s5_merge_way_reg);
    end else if (s3_fill_write) begin
      data_en    = 1'b1;
      data_we    = 1'b1;
      data_addr  = data_row(s3_set, s3_fill_way);
      data_wdata = install_row;
    end else if (s2_valid) begin
      data_en = 1'b1;
    end
  end

  wire unused_choice_owner = ^s3_choice_entry[ENT_W-1:TAG_W+STATE_W];

endmodule
