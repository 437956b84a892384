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
  // Local widths and codes
  // ===========================================================================
  localparam integer STATE_W = `HW_L2_STATE_W;
  localparam integer RRPV_W = `HW_L2_RRPV_W;
  localparam integer DATA_W = `HW_L2_S_DATA_W;
  localparam integer STRB_W = `HW_L2_S_STRB_W;
  localparam integer ROW_W = `HW_L2_ECC_ROW_W;
  localparam integer OWNER_W = (NUM_PARTITIONS > 1) ? $clog2(NUM_PARTITIONS) : 1;
  localparam integer ENT_W = TAG_W + STATE_W + OWNER_W;
  localparam integer TAG_ROW_W = NUM_WAYS * ENT_W;
  localparam integer RRPV_ROW_W = NUM_WAYS * RRPV_W;
  localparam integer DATA_ROWS = SETS_PER_BANK * NUM_WAYS;
  localparam integer DATA_ADDR_W = $clog2(DATA_ROWS);
  localparam integer WINDOW_OPS = 5;
  localparam integer RSP_SLOTS = 7;

  localparam [1:0] KIND_LOOKUP = 2'd0;
  localparam [1:0] KIND_FILL = 2'd1;
  localparam [1:0] KIND_WALK = 2'd2;

  localparam [SET_W-1:0] LAST_SET = SETS_PER_BANK[SET_W-1:0] - 1'b1;
  localparam [BANK_W-1:0] BANK_ID = BANK_INDEX[BANK_W-1:0];
  localparam [RRPV_ROW_W-1:0] RRPV_ROW_INIT = {NUM_WAYS{`HW_L2_RRPV_MAX}};

  // Data row of a set and way
  function automatic [DATA_ADDR_W-1:0] data_row;
    input [SET_W-1:0] set;
    input [WAY_W-1:0] way;
    begin
      data_row = set * NUM_WAYS[DATA_ADDR_W-1:0] + {{(DATA_ADDR_W - WAY_W) {1'b0}}, way};
    end
  endfunction

  // Mask of one partition
  function automatic [NUM_WAYS-1:0] mask_of;
    input [NUM_WAYS*NUM_PARTITIONS-1:0] masks;
    input [PART_W-1:0] partition;
    integer part;
    begin
      mask_of = {NUM_WAYS{1'b0}};
      for (part = 0; part < NUM_PARTITIONS; part = part + 1) begin
        if (partition == part[PART_W-1:0]) begin
          mask_of = masks[part*NUM_WAYS+:NUM_WAYS];
        end
      end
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
  // Initialization walk
  // ===========================================================================
  reg             init_busy_reg;
  reg             init_done_reg;
  reg [SET_W-1:0] init_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_busy_reg <= 1'b1;
      init_done_reg <= 1'b0;
      init_set_reg  <= {SET_W{1'b0}};
    end else if (init_busy_reg) begin
      init_set_reg <= init_set_reg + 1'b1;
      if (init_set_reg == LAST_SET) begin
        init_busy_reg <= 1'b0;
        init_done_reg <= 1'b1;
      end
    end
  end

  assign m_bank_init_done = init_done_reg;

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================
  // Stage k holds the op taken k cycles ago. The pipeline never stalls, and
  // the input books every later array access and push when it takes an op.
  reg                          s1_valid_reg;
  reg  [                  1:0] s1_kind_reg;
  reg  [            SET_W-1:0] s1_set_reg;
  reg  [            TAG_W-1:0] s1_tag_reg;
  reg  [           PART_W-1:0] s1_part_reg;
  reg  [          ENTRY_W-1:0] s1_entry_reg;
  reg  [      `HW_L2_OP_W-1:0] s1_code_reg;
  reg                          s1_grant_reg;
  reg                          s1_latency_reg;
  reg  [         NUM_WAYS-1:0] s1_mask_reg;
  reg                          s1_long_reg;

  reg                          s2_valid_reg;
  reg  [                  1:0] s2_kind_reg;
  reg  [            SET_W-1:0] s2_set_reg;
  reg  [            TAG_W-1:0] s2_tag_reg;
  reg  [           PART_W-1:0] s2_part_reg;
  reg  [          ENTRY_W-1:0] s2_entry_reg;
  reg  [      `HW_L2_OP_W-1:0] s2_code_reg;
  reg                          s2_grant_reg;
  reg                          s2_latency_reg;
  reg  [         NUM_WAYS-1:0] s2_mask_reg;
  reg                          s2_long_reg;
  reg  [        TAG_ROW_W-1:0] s2_row_reg;

  reg                          s3_valid_reg;
  reg  [                  1:0] s3_kind_reg;
  reg  [            SET_W-1:0] s3_set_reg;
  reg  [            TAG_W-1:0] s3_tag_reg;
  reg  [           PART_W-1:0] s3_part_reg;
  reg  [          ENTRY_W-1:0] s3_entry_reg;
  reg  [      `HW_L2_OP_W-1:0] s3_code_reg;
  reg                          s3_grant_reg;
  reg                          s3_latency_reg;
  reg                          s3_mask_empty_reg;
  reg                          s3_long_reg;
  reg  [        TAG_ROW_W-1:0] s3_row_reg;

  reg                          s4_valid_reg;
  reg  [            SET_W-1:0] s4_set_reg;
  reg  [            TAG_W-1:0] s4_tag_reg;
  reg  [           PART_W-1:0] s4_part_reg;
  reg  [          ENTRY_W-1:0] s4_entry_reg;
  reg                          s4_write_reg;
  reg                          s4_latency_reg;
  reg                          s4_long_reg;

  wire [            ROW_W-1:0] data_rdata;

  reg                          s5_valid_reg;
  reg  [            SET_W-1:0] s5_set_reg;
  reg                          s5_long_reg;

  // Fill fields, stages 1 to 3
  reg  [          INDEX_W-1:0] s1_fill_mshr_reg;
  reg                          s1_fill_has_way_reg;
  reg  [            WAY_W-1:0] s1_fill_way_reg;
  reg                          s1_fill_install_reg;
  reg                          s1_fill_dirty_reg;
  reg                          s1_fill_clean_reg;
  reg                          s1_fill_victim_push_reg;
  reg  [            TAG_W-1:0] s1_fill_victim_tag_reg;
  reg  [          INDEX_W-1:0] s2_fill_mshr_reg;
  reg                          s2_fill_has_way_reg;
  reg  [            WAY_W-1:0] s2_fill_way_reg;
  reg                          s2_fill_install_reg;
  reg                          s2_fill_dirty_reg;
  reg                          s2_fill_clean_reg;
  reg                          s2_fill_victim_push_reg;
  reg  [            TAG_W-1:0] s2_fill_victim_tag_reg;
  reg  [          INDEX_W-1:0] s3_fill_mshr_reg;
  reg                          s3_fill_has_way_reg;
  reg  [            WAY_W-1:0] s3_fill_way_reg;
  reg                          s3_fill_install_reg;
  reg                          s3_fill_dirty_reg;
  reg                          s3_fill_clean_reg;
  reg                          s3_fill_victim_push_reg;
  reg  [            TAG_W-1:0] s3_fill_victim_tag_reg;
  reg  [            ROW_W-1:0] fill_row_reg;

  // Walker operands, stages 1 and 2
  reg  [`HW_L2_MAINT_OP_W-1:0] s1_walk_op_reg;
  reg  [   `HW_L2_SCOPE_W-1:0] s1_walk_rule_reg;
  reg  [            WAY_W-1:0] s1_walk_way_reg;
  reg  [           PART_W-1:0] s1_walk_part_reg;
  reg  [           LINE_W-1:0] s1_walk_base_reg;
  reg  [           LINE_W-1:0] s1_walk_limit_reg;
  reg  [`HW_L2_MAINT_OP_W-1:0] s2_walk_op_reg;
  reg  [   `HW_L2_SCOPE_W-1:0] s2_walk_rule_reg;
  reg  [            WAY_W-1:0] s2_walk_way_reg;
  reg  [           PART_W-1:0] s2_walk_part_reg;
  reg  [           LINE_W-1:0] s2_walk_base_reg;
  reg  [           LINE_W-1:0] s2_walk_limit_reg;

  // ===========================================================================
  // Input arbitration
  // ===========================================================================
  reg                          s4_tag_we_reg;
  wire                         slot_free;
  wire                         take_op;
  wire                         take_fill;
  wire                         take_walk;
  wire [       WINDOW_OPS-1:0] window_valid;
  wire [ WINDOW_OPS*SET_W-1:0] window_set;

  assign window_valid = {
    s5_valid_reg && s5_long_reg, s4_valid_reg, s3_valid_reg, s2_valid_reg, s1_valid_reg
  };
  assign window_set = {s5_set_reg, s4_set_reg, s3_set_reg, s2_set_reg, s1_set_reg};

  wire [NUM_WAYS-1:0] fill_mask = mask_of(cfg_part_mask, s_fill_op_partition);
  wire fill_install_now = s_fill_op_has_way && !s_fill_op_error && fill_mask[s_fill_op_way];
  wire fill_victim_push_now = s_fill_op_has_way && s_fill_op_victim_valid && s_fill_op_victim_dirty;
  wire walk_cleaning_now = (s_walk_op == `HW_L2_MAINT_CLEAN) ||
      (s_walk_op == `HW_L2_MAINT_CLEAN_INV);

  hw_l2_bank_input #(
      .REQ_ENTRIES  (REQ_ENTRIES),
      .SETS_PER_BANK(SETS_PER_BANK),
      .WINDOW_OPS   (WINDOW_OPS)
  ) u_input (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_busy       (init_busy_reg),
      .tag_write_busy  (s4_tag_we_reg),
      .slot_free       (slot_free),
      .pipe_busy       (s1_valid_reg || s2_valid_reg || s3_valid_reg),
      .window_valid    (window_valid),
      .window_set      (window_set),
      .op_valid        (s_op_valid),
      .op_entry        (s_op_entry),
      .op_code         (s_op_code),
      .op_set          (s_op_set),
      .op_urgent       (s_op_urgent),
      .fill_valid      (s_fill_op_valid),
      .fill_set        (s_fill_op_set),
      .fill_has_way    (s_fill_op_has_way),
      .fill_line_push  (s_fill_op_dirty),
      .fill_victim_push(fill_victim_push_now),
      .walk_valid      (s_walk_valid),
      .walk_set        (s_walk_set),
      .walk_cleaning   (walk_cleaning_now),
      .commit_hold     (s_commit_hold),
      .commit_drained  (s_commit_drained),
      .take_op         (take_op),
      .take_fill       (take_fill),
      .take_walk       (take_walk)
  );

  assign s_op_ready      = take_op;
  assign s_fill_op_ready = take_fill;
  assign s_walk_ready    = take_walk;

  wire             take = take_op || take_fill || take_walk;

  // ===========================================================================
  // Stage 0: take, tag and replacement read
  // ===========================================================================
  reg  [      1:0] s0_kind;
  reg  [SET_W-1:0] s0_set;

  always @* begin
    if (take_fill) begin
      s0_kind = KIND_FILL;
      s0_set  = s_fill_op_set;
    end else if (take_walk) begin
      s0_kind = KIND_WALK;
      s0_set  = s_walk_set;
    end else begin
      s0_kind = KIND_LOOKUP;
      s0_set  = s_op_set;
    end
  end

  wire s0_write = (s_op_code == `HW_L2_OP_WRITE) || (s_op_code == `HW_L2_OP_MOVE_WRITE);

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= take;
    end
  end

  always @(posedge clk) begin
    s1_kind_reg             <= s0_kind;
    s1_set_reg              <= s0_set;
    s1_tag_reg              <= take_fill ? s_fill_op_tag : s_op_tag;
    s1_part_reg             <= take_fill ? s_fill_op_partition : s_op_partition;
    s1_entry_reg            <= s_op_entry;
    s1_code_reg             <= s_op_code;
    s1_grant_reg            <= s_op_grant;
    s1_latency_reg          <= s_op_latency;
    s1_mask_reg             <= mask_of(cfg_part_mask, s_op_partition);
    s1_long_reg             <= take_fill || take_walk || s0_write;

    s1_fill_mshr_reg        <= s_fill_op_mshr;
    s1_fill_has_way_reg     <= s_fill_op_has_way;
    s1_fill_way_reg         <= s_fill_op_way;
    s1_fill_install_reg     <= fill_install_now;
    s1_fill_dirty_reg       <= s_fill_op_dirty;
    s1_fill_clean_reg       <= s_fill_op_clean;
    s1_fill_victim_push_reg <= fill_victim_push_now;
    s1_fill_victim_tag_reg  <= s_fill_op_victim_tag;

    s1_walk_op_reg          <= s_walk_op;
    s1_walk_rule_reg        <= s_walk_rule;
    s1_walk_way_reg         <= s_walk_way;
    s1_walk_part_reg        <= s_walk_partition;
    s1_walk_base_reg        <= s_walk_base;
    s1_walk_limit_reg       <= s_walk_limit;
  end

  // ===========================================================================
  // Tag and replacement arrays
  // ===========================================================================
  reg  [     SET_W-1:0] s4_tag_set_reg;
  reg  [ TAG_ROW_W-1:0] s4_tag_row_reg;
  reg                   s4_rrpv_we_reg;
  reg  [RRPV_ROW_W-1:0] s4_rrpv_row_reg;
  wire [ TAG_ROW_W-1:0] tag_rdata;
  wire [RRPV_ROW_W-1:0] rrpv_rdata;

  hw_ram_1p #(
      .WIDTH(TAG_ROW_W),
      .DEPTH(SETS_PER_BANK)
  ) u_tag_ram (
      .clk  (clk),
      .en   (init_busy_reg || s4_tag_we_reg || take),
      .we   (init_busy_reg || s4_tag_we_reg),
      .addr (init_busy_reg ? init_set_reg : s4_tag_we_reg ? s4_tag_set_reg : s0_set),
      .wdata(init_busy_reg ? {TAG_ROW_W{1'b0}} : s4_tag_row_reg),
      .rdata(tag_rdata)
  );

  hw_ram_1r1w #(
      .WIDTH(RRPV_ROW_W),
      .DEPTH(SETS_PER_BANK)
  ) u_rrpv_ram (
      .clk    (clk),
      .rd_en  (take),
      .rd_addr(s0_set),
      .rd_data(rrpv_rdata),
      .wr_en  (init_busy_reg || s4_rrpv_we_reg),
      .wr_addr(init_busy_reg ? init_set_reg : s4_tag_set_reg),
      .wr_data(init_busy_reg ? RRPV_ROW_INIT : s4_rrpv_row_reg)
  );

  // ===========================================================================
  // Stage 1: CAM request, fill data encode
  // ===========================================================================
  wire s1_lookup = s1_valid_reg && (s1_kind_reg == KIND_LOOKUP);
  wire s1_fill = s1_valid_reg && (s1_kind_reg == KIND_FILL);
  wire s1_walk = s1_valid_reg && (s1_kind_reg == KIND_WALK);
  wire s1_walk_cleaning = (s1_walk_op_reg == `HW_L2_MAINT_CLEAN) ||
      (s1_walk_op_reg == `HW_L2_MAINT_CLEAN_INV);

  assign m_cam_valid = s1_lookup || s1_walk;
  assign m_cam_set = s1_set_reg;
  assign m_cam_tag = s1_tag_reg;
  assign m_cam_partition = s1_part_reg;
  assign m_cam_wbb_need   = (s1_lookup && (s1_code_reg == `HW_L2_OP_MOVE_WRITE)) ||
                            (s1_walk && s1_walk_cleaning);
  assign m_cam_mark = s1_walk;
  assign m_cam_mark_clean = s1_walk && s1_walk_cleaning;

  wire [ROW_W-1:0] fill_row;

  hw_l2_bank_ecc_enc u_fill_enc (
      .base_data  (s_fill_op_data),
      .base_poison(s_fill_op_poison),
      .new_data   ({DATA_W{1'b0}}),
      .new_strb   ({STRB_W{1'b0}}),
      .row        (fill_row)
  );

  // Loaded only for a line to be installed, so a fill without one taken
  // behind it cannot overwrite the row before its write at stage 3
  always @(posedge clk) begin
    if (s1_fill && s1_fill_install_reg) begin
      fill_row_reg <= fill_row;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_kind_reg             <= s1_kind_reg;
    s2_set_reg              <= s1_set_reg;
    s2_tag_reg              <= s1_tag_reg;
    s2_part_reg             <= s1_part_reg;
    s2_entry_reg            <= s1_entry_reg;
    s2_code_reg             <= s1_code_reg;
    s2_grant_reg            <= s1_grant_reg;
    s2_latency_reg          <= s1_latency_reg;
    s2_mask_reg             <= s1_mask_reg;
    s2_long_reg             <= s1_long_reg;
    s2_row_reg              <= tag_rdata;

    s2_fill_mshr_reg        <= s1_fill_mshr_reg;
    s2_fill_has_way_reg     <= s1_fill_has_way_reg;
    s2_fill_way_reg         <= s1_fill_way_reg;
    s2_fill_install_reg     <= s1_fill_install_reg;
    s2_fill_dirty_reg       <= s1_fill_dirty_reg;
    s2_fill_clean_reg       <= s1_fill_clean_reg;
    s2_fill_victim_push_reg <= s1_fill_victim_push_reg;
    s2_fill_victim_tag_reg  <= s1_fill_victim_tag_reg;

    s2_walk_op_reg          <= s1_walk_op_reg;
    s2_walk_rule_reg        <= s1_walk_rule_reg;
    s2_walk_way_reg         <= s1_walk_way_reg;
    s2_walk_part_reg        <= s1_walk_part_reg;
    s2_walk_base_reg        <= s1_walk_base_reg;
    s2_walk_limit_reg       <= s1_walk_limit_reg;
  end

  // ===========================================================================
  // Stage 2: way compare, first victim stage, walker choice, data read
  // ===========================================================================
  wire s2_lookup = s2_valid_reg && (s2_kind_reg == KIND_LOOKUP);
  wire s2_fill = s2_valid_reg && (s2_kind_reg == KIND_FILL);
  wire s2_walk = s2_valid_reg && (s2_kind_reg == KIND_WALK);

  wire [NUM_WAYS*TAG_W-1:0] s2_tags;
  wire [NUM_WAYS*STATE_W-1:0] s2_states;
  wire [NUM_WAYS*PART_W-1:0] s2_owners;
  wire [NUM_WAYS-1:0] s2_hit_valid_ways;
  wire [NUM_WAYS-1:0] s2_hit_pending_ways;

  genvar way;
  generate
    for (way = 0; way < NUM_WAYS; way = way + 1) begin : g_compare
      wire [  ENT_W-1:0] entry = s2_row_reg[way*ENT_W+:ENT_W];
      wire [STATE_W-1:0] state = entry[TAG_W+:STATE_W];
      wire               match = (entry[TAG_W-1:0] == s2_tag_reg);

      assign s2_tags[way*TAG_W+:TAG_W] = entry[TAG_W-1:0];
      assign s2_states[way*STATE_W+:STATE_W] = state;
      assign s2_owners[way*PART_W+:PART_W] = widen_owner(entry[TAG_W+STATE_W+:OWNER_W]);
      assign s2_hit_valid_ways[way] = match &&
          ((state == `HW_L2_STATE_CLEAN) || (state == `HW_L2_STATE_DIRTY));
      assign s2_hit_pending_ways[way] = match && (state == `HW_L2_STATE_PENDING);
    end
  endgenerate

  // One way at most holds a line, valid or pending
  reg     [WAY_W-1:0] s2_hit_way;
  integer             hit_index;

  always @* begin
    s2_hit_way = {WAY_W{1'b0}};
    for (hit_index = 0; hit_index < NUM_WAYS; hit_index = hit_index + 1) begin
      if (s2_hit_valid_ways[hit_index] || s2_hit_pending_ways[hit_index]) begin
        s2_hit_way = s2_hit_way | hit_index[WAY_W-1:0];
      end
    end
  end

  wire s2_hit_valid = |s2_hit_valid_ways;
  wire s2_hit_pending = |s2_hit_pending_ways;
  wire s2_first_pass = (s2_code_reg == `HW_L2_OP_READ) || (s2_code_reg == `HW_L2_OP_WRITE);
  wire s2_move_read = (s2_code_reg == `HW_L2_OP_MOVE_READ);

  // Replacement choice
  wire s3_choice_found;
  wire [WAY_W-1:0] s3_choice_way;
  wire [RRPV_ROW_W-1:0] s3_choice_rrpv;
  wire [RRPV_ROW_W-1:0] s3_current_rrpv;

  hw_l2_bank_victim #(
      .NUM_WAYS(NUM_WAYS)
  ) u_victim (
      .clk      (clk),
      .mask     (s2_mask_reg),
      .state    (s2_states),
      .rrpv     (rrpv_rdata),
      .m_found  (s3_choice_found),
      .m_way    (s3_choice_way),
      .m_rrpv   (s3_choice_rrpv),
      .m_current(s3_current_rrpv)
  );

  // Walker choice
  wire             s2_walk_handle;
  wire [WAY_W-1:0] s2_walk_way;
  wire             s2_walk_push;
  wire             s2_walk_again;

  hw_l2_bank_walk #(
      .NUM_BANKS     (NUM_BANKS),
      .BANK_INDEX    (BANK_INDEX),
      .NUM_WAYS      (NUM_WAYS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .ADDR_WIDTH    (ADDR_WIDTH)
  ) u_walk (
      .set              (s2_set_reg),
      .tags             (s2_tags),
      .states           (s2_states),
      .owners           (s2_owners),
      .op               (s2_walk_op_reg),
      .rule             (s2_walk_rule_reg),
      .way_operand      (s2_walk_way_reg),
      .partition_operand(s2_walk_part_reg),
      .base             (s2_walk_base_reg),
      .limit            (s2_walk_limit_reg),
      .cfg_strict       (cfg_strict),
      .cfg_part_mask    (cfg_part_mask),
      .granted          (m_cam_wbb_granted),
      .handle           (s2_walk_handle),
      .handle_way       (s2_walk_way),
      .handle_push      (s2_walk_push),
      .again            (s2_walk_again)
  );

  // Data read of the first stage: hit, victim slot, fill victim or walked line
  reg             s2_read;
  reg [WAY_W-1:0] s2_read_way;
  reg [TAG_W-1:0] s2_read_tag;

  always @* begin
    s2_read     = 1'b0;
    s2_read_way = s2_hit_way;
    s2_read_tag = s2_tag_reg;
    if (s2_lookup) begin
      if (s2_hit_valid) begin
        s2_read = 1'b1;
      end else if (!s2_hit_pending && m_cam_victim_valid) begin
        s2_read     = !s2_first_pass || s2_grant_reg;
        s2_read_way = m_cam_victim_way;
      end
    end else if (s2_fill) begin
      s2_read     = s2_fill_victim_push_reg;
      s2_read_way = s2_fill_way_reg;
      s2_read_tag = s2_fill_victim_tag_reg;
    end else if (s2_walk) begin
      s2_read     = s2_walk_push;
      s2_read_way = s2_walk_way;
      s2_read_tag = s2_tags[s2_walk_way*TAG_W+:TAG_W];
    end
  end

  wire s2_forward = s2_lookup && s2_move_read && !s2_hit_valid && !s2_hit_pending &&
      !m_cam_victim_valid && !m_cam_noinstall_valid && m_cam_wbb_valid && m_cam_wbb_full;

  // Stage 3 registers of lookups, fills and walker ops
  reg s3_hit_valid_reg;
  reg s3_hit_pending_reg;
  reg [WAY_W-1:0] s3_way_reg;
  reg s3_hit_dirty_reg;
  reg s3_hit_in_mask_reg;
  reg s3_write_full_reg;
  reg s3_live_valid_reg;
  reg [INDEX_W-1:0] s3_live_mshr_reg;
  reg s3_live_free_reg;
  reg s3_noinstall_valid_reg;
  reg [INDEX_W-1:0] s3_noinstall_mshr_reg;
  reg s3_noinstall_free_reg;
  reg s3_victim_valid_reg;
  reg [INDEX_W-1:0] s3_victim_mshr_reg;
  reg [WAY_W-1:0] s3_victim_way_reg;
  reg s3_wbb_valid_reg;
  reg [INDEX_W-1:0] s3_wbb_entry_reg;
  reg s3_wbb_full_reg;
  reg s3_wbb_granted_reg;
  reg s3_walk_handle_reg;
  reg s3_walk_push_reg;
  reg s3_walk_again_reg;
  reg s3_walk_clean_only_reg;
  reg s3_read_reg;
  reg [WAY_W-1:0] s3_read_way_reg;
  reg [TAG_W-1:0] s3_read_tag_reg;
  reg s3_forward_reg;
  reg [DATA_W-1:0] s3_wdata_reg;
  reg [STRB_W-1:0] s3_wstrb_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg   <= 1'b0;
      s3_forward_reg <= 1'b0;
    end else begin
      s3_valid_reg   <= s2_valid_reg;
      s3_forward_reg <= s2_forward;
    end
  end

  always @(posedge clk) begin
    s3_kind_reg            <= s2_kind_reg;
    s3_set_reg             <= s2_set_reg;
    s3_tag_reg             <= s2_tag_reg;
    s3_part_reg            <= s2_part_reg;
    s3_entry_reg           <= s2_entry_reg;
    s3_code_reg            <= s2_code_reg;
    s3_grant_reg           <= s2_grant_reg;
    s3_latency_reg         <= s2_latency_reg;
    s3_mask_empty_reg      <= !(|s2_mask_reg);
    s3_long_reg            <= s2_long_reg;
    s3_row_reg             <= s2_row_reg;

    s3_hit_valid_reg       <= s2_hit_valid;
    s3_hit_pending_reg     <= s2_hit_pending;
    s3_way_reg             <= s2_fill ? s2_fill_way_reg : s2_hit_way;
    s3_hit_dirty_reg       <= (s2_states[s2_hit_way*STATE_W+:STATE_W] == `HW_L2_STATE_DIRTY);
    s3_hit_in_mask_reg     <= s2_mask_reg[s2_hit_way];
    s3_write_full_reg      <= &s_op_wstrb;

    s3_live_valid_reg      <= m_cam_live_valid;
    s3_live_mshr_reg       <= m_cam_live_mshr;
    s3_live_free_reg       <= m_cam_live_target_free;
    s3_noinstall_valid_reg <= m_cam_noinstall_valid;
    s3_noinstall_mshr_reg  <= m_cam_noinstall_mshr;
    s3_noinstall_free_reg  <= m_cam_noinstall_target_free;
    s3_victim_valid_reg    <= m_cam_victim_valid;
    s3_victim_mshr_reg     <= m_cam_victim_mshr;
    s3_victim_way_reg      <= m_cam_victim_way;
    s3_wbb_valid_reg       <= m_cam_wbb_valid;
    s3_wbb_entry_reg       <= m_cam_wbb_entry;
    s3_wbb_full_reg        <= m_cam_wbb_full;
    s3_wbb_granted_reg     <= m_cam_wbb_granted;

    s3_walk_handle_reg     <= s2_walk_handle;
    s3_walk_push_reg       <= s2_walk_push;
    s3_walk_again_reg      <= s2_walk_again;
    s3_walk_clean_only_reg <= (s2_walk_op_reg == `HW_L2_MAINT_CLEAN);
    if (s2_walk) begin
      s3_way_reg  <= s2_walk_way;
      s3_part_reg <= s2_owners[s2_walk_way*PART_W+:PART_W];
    end

    s3_read_reg             <= s2_read;
    s3_read_way_reg         <= s2_read_way;
    s3_read_tag_reg         <= s2_read_tag;

    s3_fill_mshr_reg        <= s2_fill_mshr_reg;
    s3_fill_has_way_reg     <= s2_fill_has_way_reg;
    s3_fill_way_reg         <= s2_fill_way_reg;
    s3_fill_install_reg     <= s2_fill_install_reg;
    s3_fill_dirty_reg       <= s2_fill_dirty_reg;
    s3_fill_clean_reg       <= s2_fill_clean_reg;
    s3_fill_victim_push_reg <= s2_fill_victim_push_reg;
    s3_fill_victim_tag_reg  <= s2_fill_victim_tag_reg;

    if (s2_lookup) begin
      s3_wdata_reg <= s_op_wdata;
      s3_wstrb_reg <= s_op_wstrb;
    end
  end

  assign m_forward_valid = s3_forward_reg;
  assign m_forward_entry = s3_wbb_entry_reg;

  // ===========================================================================
  // Stage 3: second victim stage, outcome, fill line write
  // ===========================================================================
  wire                    s3_lookup = s3_valid_reg && (s3_kind_reg == KIND_LOOKUP);
  wire                    s3_fill = s3_valid_reg && (s3_kind_reg == KIND_FILL);
  wire                    s3_walk = s3_valid_reg && (s3_kind_reg == KIND_WALK);

  wire [       ENT_W-1:0] s3_choice_entry = s3_row_reg[s3_choice_way*ENT_W+:ENT_W];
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
      .code              (s3_code_reg),
      .grant             (s3_grant_reg),
      .mask_empty        (s3_mask_empty_reg),
      .write_full        (s3_write_full_reg),
      .hit_valid         (s3_hit_valid_reg),
      .hit_pending       (s3_hit_pending_reg),
      .hit_way           (s3_way_reg),
      .hit_dirty         (s3_hit_dirty_reg),
      .hit_in_mask       (s3_hit_in_mask_reg),
      .live_valid        (s3_live_valid_reg),
      .live_mshr         (s3_live_mshr_reg),
      .live_free         (s3_live_free_reg),
      .noinstall_valid   (s3_noinstall_valid_reg),
      .noinstall_mshr    (s3_noinstall_mshr_reg),
      .noinstall_free    (s3_noinstall_free_reg),
      .victim_valid      (s3_victim_valid_reg),
      .victim_way        (s3_victim_way_reg),
      .wbb_valid         (s3_wbb_valid_reg),
      .wbb_entry         (s3_wbb_entry_reg),
      .wbb_full          (s3_wbb_full_reg),
      .wbb_granted       (s3_wbb_granted_reg),
      .choice_found      (s3_choice_found),
      .choice_way        (s3_choice_way),
      .choice_state      (s3_choice_state),
      .fill_has_way      (s3_fill_has_way_reg),
      .fill_install      (s3_fill_install_reg),
      .fill_dirty        (s3_fill_dirty_reg),
      .fill_clean        (s3_fill_clean_reg),
      .fill_victim_push  (s3_fill_victim_push_reg),
      .walk_handle       (s3_walk_handle_reg),
      .walk_way          (s3_way_reg),
      .walk_push         (s3_walk_push_reg),
      .walk_clean_only   (s3_walk_clean_only_reg),
      .walk_granted      (s3_wbb_granted_reg),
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
  wire [ENT_W-1:0] s3_old_entry = s3_row_reg[d_tag_way*ENT_W+:ENT_W];
  wire [STATE_W-1:0] s3_old_state = s3_old_entry[TAG_W+:STATE_W];
  wire [OWNER_W-1:0] s3_new_owner = s3_part_reg[OWNER_W-1:0];
  reg [ENT_W-1:0] s3_new_entry;
  reg [TAG_ROW_W-1:0] s3_new_row;
  reg [RRPV_ROW_W-1:0] s3_new_rrpv;

  always @* begin
    s3_new_entry = s3_old_entry;
    s3_new_entry[TAG_W+:STATE_W] = d_tag_state;
    if (d_tag_new_line) begin
      s3_new_entry[TAG_W-1:0] = s3_tag_reg;
      s3_new_entry[TAG_W+STATE_W+:OWNER_W] = s3_new_owner;
    end
    s3_new_row = s3_row_reg;
    s3_new_row[d_tag_way*ENT_W+:ENT_W] = s3_new_entry;

    s3_new_rrpv = d_rrpv_alloc ? s3_choice_rrpv : s3_current_rrpv;
    if (d_rrpv_hit) begin
      s3_new_rrpv[s3_way_reg*RRPV_W+:RRPV_W] = `HW_L2_RRPV_HIT;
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
    end else begin
      s4_valid_reg              <= s3_valid_reg;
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
      s4_read_reg               <= s3_read_reg;
    end
  end

  always @(posedge clk) begin
    s4_set_reg <= s3_set_reg;
    s4_tag_reg <= s3_tag_reg;
    s4_part_reg <= s3_part_reg;
    s4_entry_reg <= s3_entry_reg;
    s4_write_reg <= (s3_code_reg == `HW_L2_OP_WRITE) || (s3_code_reg == `HW_L2_OP_MOVE_WRITE);
    s4_latency_reg <= s3_latency_reg;
    s4_long_reg <= s3_long_reg || (d_alloc_valid && (d_alloc_source == `HW_L2_SRC_VICTIM_COPY));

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
    s4_victim_mshr_reg <= s3_victim_mshr_reg;
    s4_wbb_wait_retry_reg <= d_wbb_wait_retry;
    s4_wbb_entry_reg <= s3_wbb_entry_reg;

    s4_tag_set_reg <= s3_set_reg;
    s4_tag_row_reg <= s3_new_row;
    s4_rrpv_row_reg <= s3_new_rrpv;
    s4_occ_old_valid_reg <= s3_old_valid;
    s4_occ_old_owner_reg <= widen_owner(s3_old_entry[TAG_W+STATE_W+:OWNER_W]);
    s4_occ_new_valid_reg <= s3_new_valid;
    s4_occ_new_owner_reg <= widen_owner(s3_new_entry[TAG_W+STATE_W+:OWNER_W]);

    s4_rsp_forward_reg <= d_rsp_forward;
    s4_rsp_read_reg <= d_rsp_read;

    // Data pushes: a victim carries the fill's requester, a walked line its owner
    s4_push_kind_reg <= d_victim_push ? `HW_L2_PUSH_VICTIM :
        d_walk_push ? `HW_L2_PUSH_WALK : `HW_L2_PUSH_AROUND;
    s4_push_tag_reg <= d_victim_push ? s3_fill_victim_tag_reg : d_walk_push ? s3_read_tag_reg :
        s3_tag_reg;

    s4_fill_installed_reg <= s3_fill_install_reg;
    s4_fill_mshr_reg <= s3_fill_mshr_reg;
    s4_walk_again_reg <= s3_walk_again_reg;
    s4_merge_way_reg <= d_merge_way;
    s4_read_way_reg <= s3_read_way_reg;
    s4_read_tag_reg <= s3_read_tag_reg;
    s4_wdata_reg <= s3_wdata_reg;
    s4_wstrb_reg <= s3_wstrb_reg;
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

  assign m_ecc_valid      = s5_read_reg && s5_uncorrectable_reg;
  assign m_ecc_corr_valid = s5_read_reg && s5_corrected_reg;
  assign m_ecc_line       = ecc_line;
  assign m_ecc_set        = s5_set_reg;
  assign m_ecc_way        = s5_read_way_reg;

  // ===========================================================================
  // Data array
  // ===========================================================================
  // Reads at stage 2, fill writes at stage 3 and merge writes at stage 5 use
  // the one port in the cycles the input booked for them.
  wire                   s3_fill_write = s3_fill && s3_fill_install_reg;
  reg                    data_en;
  reg                    data_we;
  reg  [DATA_ADDR_W-1:0] data_addr;
  reg  [      ROW_W-1:0] data_wdata;

  always @* begin
    data_en    = 1'b0;
    data_we    = 1'b0;
    data_addr  = data_row(s2_set_reg, s2_read_way);
    data_wdata = merge_row;
    if (s5_merge_write_reg) begin
      data_en   = 1'b1;
      data_we   = 1'b1;
      data_addr = data_row(s5_set_reg, s5_merge_way_reg);
    end else if (s3_fill_write) begin
      data_en    = 1'b1;
      data_we    = 1'b1;
      data_addr  = data_row(s3_set_reg, s3_fill_way_reg);
      data_wdata = fill_row_reg;
    end else if (s2_read) begin
      data_en = 1'b1;
    end
  end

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

  // ===========================================================================
  // Window export
  // ===========================================================================
  // Ops taken before this cycle whose window ends next cycle or later: the
  // three stages behind the input, and stage 4 for an op with a late write.
  assign m_window_valid = {
    {(WIN_SLOTS - 4) {1'b0}}, s4_valid_reg && s4_long_reg, s3_valid_reg, s2_valid_reg, s1_valid_reg
  };
  assign m_window_set = {
    {((WIN_SLOTS - 4) * SET_W) {1'b0}}, s4_set_reg, s3_set_reg, s2_set_reg, s1_set_reg
  };

  wire unused_inputs = ^{s_next_mshr_valid, s3_choice_entry[ENT_W-1:TAG_W+STATE_W], s2_fill_clean_reg, s2_fill_dirty_reg,
                         s2_fill_install_reg, s2_fill_has_way_reg, s2_fill_mshr_reg,
                         s2_part_reg, s2_entry_reg, s2_latency_reg, s2_long_reg};

endmodule
