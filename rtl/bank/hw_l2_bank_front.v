// =============================================================================
// hw_l2_bank_front.v : bank input, tag read, compare and victim choice
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_bank_front #(
    parameter integer NUM_BANKS = 4,
    parameter integer BANK_INDEX = 0,
    parameter integer NUM_WAYS = 16,
    parameter integer SETS_PER_BANK = 1024,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer REQ_ENTRIES = 128,
    parameter integer ADDR_WIDTH = 40,
    parameter integer LINE_W = ADDR_WIDTH - `HW_L2_OFFSET_W,
    parameter integer BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0,
    parameter integer SET_W = $clog2(SETS_PER_BANK),
    parameter integer TAG_W = LINE_W - BANK_BITS - SET_W,
    parameter integer ENTRY_W = $clog2(REQ_ENTRIES),
    parameter integer WAY_W = $clog2(NUM_WAYS),
    parameter integer PART_W = `HW_L2_PART_W,
    parameter integer INDEX_W = `HW_L2_M_INDEX_W,
    parameter integer WIN_SLOTS = `HW_L2_WIN_SLOTS,
    parameter integer POISON_W = `HW_L2_POISON_W,
    parameter integer STATE_W = `HW_L2_STATE_W,
    parameter integer RRPV_W = `HW_L2_RRPV_W,
    parameter integer DATA_W = `HW_L2_S_DATA_W,
    parameter integer STRB_W = `HW_L2_S_STRB_W,
    parameter integer ROW_W = `HW_L2_ECC_ROW_W,
    parameter integer OWNER_W = (NUM_PARTITIONS > 1) ? $clog2(NUM_PARTITIONS) : 1,
    parameter integer ENT_W = TAG_W + STATE_W + OWNER_W,
    parameter integer TAG_ROW_W = NUM_WAYS * ENT_W,
    parameter integer RRPV_ROW_W = NUM_WAYS * RRPV_W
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
    // Forwarding read
    output wire                               m_forward_valid,
    output wire [                INDEX_W-1:0] m_forward_entry,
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
    // Initialization
    output wire                               m_bank_init_done,
    // Stage 2 and 3 state to the back end
    output reg  [                  ROW_W-1:0] fill_row_reg,
    output reg                                s2_valid_reg,
    output reg  [                  WAY_W-1:0] s2_read_way,
    output reg  [                  SET_W-1:0] s2_set_reg,
    output wire                               s3_choice_found,
    output wire [             RRPV_ROW_W-1:0] s3_choice_rrpv,
    output wire [                  WAY_W-1:0] s3_choice_way,
    output reg  [            `HW_L2_OP_W-1:0] s3_code_reg,
    output wire [             RRPV_ROW_W-1:0] s3_current_rrpv,
    output reg  [                ENTRY_W-1:0] s3_entry_reg,
    output reg                                s3_fill_clean_reg,
    output reg                                s3_fill_dirty_reg,
    output reg                                s3_fill_has_way_reg,
    output reg                                s3_fill_install_reg,
    output reg  [                INDEX_W-1:0] s3_fill_mshr_reg,
    output reg                                s3_fill_victim_push_reg,
    output reg  [                  TAG_W-1:0] s3_fill_victim_tag_reg,
    output reg  [                  WAY_W-1:0] s3_fill_way_reg,
    output reg                                s3_grant_reg,
    output reg                                s3_hit_dirty_reg,
    output reg                                s3_hit_in_mask_reg,
    output reg                                s3_hit_pending_reg,
    output reg                                s3_hit_valid_reg,
    output reg  [                        1:0] s3_kind_reg,
    output reg                                s3_latency_reg,
    output reg                                s3_live_free_reg,
    output reg  [                INDEX_W-1:0] s3_live_mshr_reg,
    output reg                                s3_live_valid_reg,
    output reg                                s3_long_reg,
    output reg                                s3_mask_empty_reg,
    output reg                                s3_noinstall_free_reg,
    output reg  [                INDEX_W-1:0] s3_noinstall_mshr_reg,
    output reg                                s3_noinstall_valid_reg,
    output reg  [                 PART_W-1:0] s3_part_reg,
    output reg                                s3_read_reg,
    output wire [                  TAG_W-1:0] s3_read_tag,
    output reg  [                  WAY_W-1:0] s3_read_way_reg,
    output reg  [              TAG_ROW_W-1:0] s3_row_reg,
    output reg  [                  SET_W-1:0] s3_set_reg,
    output reg  [                  TAG_W-1:0] s3_tag_reg,
    output reg                                s3_valid_reg,
    output reg  [                INDEX_W-1:0] s3_victim_mshr_reg,
    output reg                                s3_victim_valid_reg,
    output reg  [                  WAY_W-1:0] s3_victim_way_reg,
    output reg                                s3_walk_again_reg,
    output reg                                s3_walk_clean_only_reg,
    output reg                                s3_walk_handle_reg,
    output reg                                s3_walk_push_reg,
    output reg  [                  WAY_W-1:0] s3_way_reg,
    output reg  [                INDEX_W-1:0] s3_wbb_entry_reg,
    output reg                                s3_wbb_full_reg,
    output reg                                s3_wbb_granted_reg,
    output reg                                s3_wbb_valid_reg,
    output reg  [                 DATA_W-1:0] s3_wdata_reg,
    output reg                                s3_write_full_reg,
    output reg  [                 STRB_W-1:0] s3_wstrb_reg,
    output wire                               take_op,
    // Array writes and window of the back end
    input  wire                               s3_tag_we,
    input  wire                               s4_tag_we,
    input  wire [                  SET_W-1:0] s4_tag_set,
    input  wire [              TAG_ROW_W-1:0] s4_tag_row,
    input  wire                               s4_rrpv_we,
    input  wire [             RRPV_ROW_W-1:0] s4_rrpv_row,
    input  wire                               s4_valid,
    input  wire [                  SET_W-1:0] s4_set,
    input  wire                               s4_long,
    input  wire                               s5_valid,
    input  wire [                  SET_W-1:0] s5_set,
    input  wire                               s5_long,
    input  wire                               slot_free,
    input  wire                               slot_spare
);

  // ===========================================================================
  // Local codes
  // ===========================================================================
  localparam integer WINDOW_OPS = 5;
  localparam [1:0] KIND_LOOKUP = 2'd0;
  localparam [1:0] KIND_FILL = 2'd1;
  localparam [1:0] KIND_WALK = 2'd2;
  localparam [SET_W-1:0] LAST_SET = SETS_PER_BANK[SET_W-1:0] - 1'b1;
  localparam [RRPV_ROW_W-1:0] RRPV_ROW_INIT = {NUM_WAYS{`HW_L2_RRPV_MAX}};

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

  // The input is held while the arrays are cleared or written back. It has a
  // flop of its own because init_busy_reg also selects every array write bit.
  reg array_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      array_busy_reg <= 1'b1;
    end else begin
      array_busy_reg <= (init_busy_reg && (init_set_reg != LAST_SET)) || s3_tag_we;
    end
  end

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

  reg  [                  1:0] s2_kind_reg;
  reg  [            TAG_W-1:0] s2_tag_reg;
  reg  [           PART_W-1:0] s2_part_reg;
  reg  [          ENTRY_W-1:0] s2_entry_reg;
  reg  [      `HW_L2_OP_W-1:0] s2_code_reg;
  reg                          s2_grant_reg;
  reg                          s2_latency_reg;
  reg  [         NUM_WAYS-1:0] s2_mask_reg;
  reg                          s2_long_reg;
  reg  [        TAG_ROW_W-1:0] s2_row_reg;
  reg  [       RRPV_ROW_W-1:0] s2_rrpv_reg;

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
  wire                         take_fill;
  wire                         take_walk;
  wire [       WINDOW_OPS-1:0] window_valid;
  wire [ WINDOW_OPS*SET_W-1:0] window_set;

  assign window_valid = {s5_valid && s5_long, s4_valid, s3_valid_reg, s2_valid_reg, s1_valid_reg};
  assign window_set   = {s5_set, s4_set, s3_set_reg, s2_set_reg, s1_set_reg};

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
      .array_busy      (array_busy_reg),
      .slot_free       (slot_free),
      .slot_spare      (slot_spare),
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
  wire [ TAG_ROW_W-1:0] tag_rdata;
  wire [RRPV_ROW_W-1:0] rrpv_rdata;

  hw_ram_1p #(
      .WIDTH(TAG_ROW_W),
      .DEPTH(SETS_PER_BANK)
  ) u_tag_ram (
      .clk  (clk),
      .en   (init_busy_reg || s4_tag_we || take),
      .we   (init_busy_reg || s4_tag_we),
      .addr (init_busy_reg ? init_set_reg : s4_tag_we ? s4_tag_set : s0_set),
      .wdata(init_busy_reg ? {TAG_ROW_W{1'b0}} : s4_tag_row),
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
      .wr_en  (init_busy_reg || s4_rrpv_we),
      .wr_addr(init_busy_reg ? init_set_reg : s4_tag_set),
      .wr_data(init_busy_reg ? RRPV_ROW_INIT : s4_rrpv_row)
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
    s2_rrpv_reg             <= rrpv_rdata;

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

  hw_l2_bank_victim #(
      .NUM_WAYS(NUM_WAYS)
  ) u_victim (
      .clk      (clk),
      .mask     (s2_mask_reg),
      .state    (s2_states),
      .rrpv     (s2_rrpv_reg),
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
    end
  end

  wire s2_forward = s2_lookup && s2_move_read && !s2_hit_valid && !s2_hit_pending &&
      !m_cam_victim_valid && !m_cam_noinstall_valid && m_cam_wbb_valid && m_cam_wbb_full;

  // Stage 3 registers of lookups, fills and walker ops
  reg s3_forward_reg;
  reg [TAG_W-1:0] s3_read_tag_reg;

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

  // A walked line's tag is taken from the stored row at stage 3, off the path
  // through the walker's way choice.
  assign s3_read_tag = (s3_kind_reg == KIND_WALK) ? s3_row_reg[s3_read_way_reg*ENT_W+:TAG_W] :
      s3_read_tag_reg;

  assign m_forward_valid = s3_forward_reg;
  assign m_forward_entry = s3_wbb_entry_reg;

  // ===========================================================================
  // Window export
  // ===========================================================================
  // Ops taken before this cycle whose window ends next cycle or later: the
  // three stages behind the input, and stage 4 for an op with a late write.
  // The stage 4 flag is low without a valid op, so every bit is a register.
  assign m_window_valid = {
    {(WIN_SLOTS - 4) {1'b0}}, s4_long, s3_valid_reg, s2_valid_reg, s1_valid_reg
  };
  assign m_window_set = {
    {((WIN_SLOTS - 4) * SET_W) {1'b0}}, s4_set, s3_set_reg, s2_set_reg, s1_set_reg
  };

  wire unused_stage2 = ^{s2_fill_clean_reg, s2_fill_dirty_reg, s2_fill_install_reg,
                        s2_fill_has_way_reg, s2_fill_mshr_reg, s2_part_reg, s2_entry_reg,
                        s2_latency_reg, s2_long_reg};

endmodule
