// =============================================================================
// hw_l2_miss.v : miss handling unit of one bank
// =============================================================================
`include "hw_l2_defs.vh"

module hw_l2_miss #(
    parameter integer NUM_BANKS      = 4,
    parameter integer BANK_INDEX     = 0,
    parameter integer NUM_WAYS       = 16,
    parameter integer SETS_PER_BANK  = 1024,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer MSHRS_PER_BANK = 16,
    parameter integer MSHR_TARGETS   = 4,
    parameter integer WBB_ENTRIES    = 16,
    parameter integer REQ_ENTRIES    = 128,
    parameter integer ADDR_WIDTH     = 40,
    // Derived widths
    parameter integer LINE_W         = ADDR_WIDTH - `HW_L2_OFFSET_W,
    parameter integer BANK_BITS      = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0,
    parameter integer BANK_W         = (NUM_BANKS > 1) ? BANK_BITS : 1,
    parameter integer SET_W          = $clog2(SETS_PER_BANK),
    parameter integer TAG_W          = LINE_W - BANK_BITS - SET_W,
    parameter integer ENTRY_W        = $clog2(REQ_ENTRIES),
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer MSHR_W         = `HW_L2_M_INDEX_W,
    parameter integer WBB_W          = `HW_L2_M_INDEX_W,
    parameter integer WAY_W          = $clog2(NUM_WAYS),
    parameter integer WAIT_W         = $clog2(MSHRS_PER_BANK + 1)
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Memory port: read candidates
    output wire [             MSHRS_PER_BANK-1:0] m_rd_pending,
    output wire [      MSHRS_PER_BANK*PART_W-1:0] m_rd_partition,
    output wire [      MSHRS_PER_BANK*LINE_W-1:0] m_rd_line,
    input  wire                                   s_rd_issue_valid,
    input  wire [                     BANK_W-1:0] s_rd_issue_bank,
    input  wire [                     MSHR_W-1:0] s_rd_issue_mshr,
    // Memory port: write candidates
    output wire [                WBB_ENTRIES-1:0] m_wr_pending,
    output wire [         WBB_ENTRIES*PART_W-1:0] m_wr_partition,
    output wire [WBB_ENTRIES*`HW_L2_CHARGE_W-1:0] m_wr_charge,
    output wire [         WBB_ENTRIES*LINE_W-1:0] m_wr_line,
    output wire [                WBB_ENTRIES-1:0] m_wr_forced,
    output wire                                   m_wr_force,
    output wire [                      WBB_W-1:0] m_wr_force_entry,
    input  wire                                   s_wr_issue_valid,
    input  wire [                     BANK_W-1:0] s_wr_issue_bank,
    input  wire [                      WBB_W-1:0] s_wr_issue_entry,
    // Memory port: write data
    input  wire                                   s_wdat_req_valid,
    output wire                                   s_wdat_req_ready,
    input  wire [                      WBB_W-1:0] s_wdat_req_entry,
    output wire                                   m_wdat_valid,
    output wire [            `HW_L2_S_DATA_W-1:0] m_wdat_data,
    output wire [            `HW_L2_S_STRB_W-1:0] m_wdat_strb,
    // Memory port: read data and write responses
    input  wire                                   s_fill_valid,
    input  wire [                     MSHR_W-1:0] s_fill_mshr,
    input  wire                                   s_fill_beat,
    input  wire [            `HW_L2_M_DATA_W-1:0] s_fill_data,
    input  wire [                            1:0] s_fill_resp,
    input  wire                                   s_wr_done_valid,
    input  wire [                      WBB_W-1:0] s_wr_done_entry,
    input  wire [                            1:0] s_wr_done_resp,
    // Admission: slot state, wake and releases
    output wire                                   m_free_valid,
    output wire [                     PART_W-1:0] m_free_partition,
    output wire [                     MSHR_W-1:0] m_free_mshr,
    output wire [             NUM_PARTITIONS-1:0] m_port_waiting,
    output wire                                   m_wbb_free,
    output wire                                   m_wake_valid,
    output wire [                     PART_W-1:0] m_wake_partition,
    output wire                                   m_release_mshr_valid,
    output wire [                     MSHR_W-1:0] m_release_mshr,
    output wire                                   m_release_wbb_valid,
    output wire [                      WBB_W-1:0] m_release_wbb,
    // Share unit: waiting MSHRs and the share hold
    output wire [      NUM_PARTITIONS*WAIT_W-1:0] m_wait_count,
    input  wire [             NUM_PARTITIONS-1:0] s_share_hold,
    input  wire [           2*NUM_PARTITIONS-1:0] s_share_owed,
    // Bank: CAM lookup and WBB reservation
    input  wire                                   s_cam_valid,
    input  wire [                      SET_W-1:0] s_cam_set,
    input  wire [                      TAG_W-1:0] s_cam_tag,
    input  wire [                     PART_W-1:0] s_cam_partition,
    input  wire                                   s_cam_wbb_need,
    input  wire                                   s_cam_mark,
    input  wire                                   s_cam_mark_clean,
    output wire                                   s_cam_live_valid,
    output wire [                     MSHR_W-1:0] s_cam_live_mshr,
    output wire                                   s_cam_live_target_free,
    output wire                                   s_cam_noinstall_valid,
    output wire [                     MSHR_W-1:0] s_cam_noinstall_mshr,
    output wire                                   s_cam_noinstall_target_free,
    output wire                                   s_cam_victim_valid,
    output wire [                     MSHR_W-1:0] s_cam_victim_mshr,
    output wire [                      WAY_W-1:0] s_cam_victim_way,
    output wire                                   s_cam_wbb_valid,
    output wire [                      WBB_W-1:0] s_cam_wbb_entry,
    output wire                                   s_cam_wbb_full,
    output wire                                   s_cam_wbb_granted,
    // Bank: next MSHR and allocation
    output wire                                   m_next_mshr_valid,
    output wire [                     MSHR_W-1:0] m_next_mshr,
    input  wire                                   s_alloc_valid,
    input  wire [                     MSHR_W-1:0] s_alloc_mshr,
    input  wire [                    ENTRY_W-1:0] s_alloc_entry,
    input  wire                                   s_alloc_write,
    input  wire                                   s_alloc_latency,
    input  wire [                     PART_W-1:0] s_alloc_partition,
    input  wire [                      SET_W-1:0] s_alloc_set,
    input  wire [                      TAG_W-1:0] s_alloc_tag,
    input  wire                                   s_alloc_bypass,
    input  wire [                      WAY_W-1:0] s_alloc_way,
    input  wire                                   s_alloc_supersede,
    input  wire                                   s_alloc_victim_valid,
    input  wire [                      TAG_W-1:0] s_alloc_victim_tag,
    input  wire                                   s_alloc_victim_dirty,
    input  wire [               `HW_L2_SRC_W-1:0] s_alloc_source,
    input  wire [                     MSHR_W-1:0] s_alloc_copy_mshr,
    input  wire [            `HW_L2_S_DATA_W-1:0] s_alloc_wdata,
    input  wire [            `HW_L2_S_STRB_W-1:0] s_alloc_wstrb,
    // Bank: merge, victim update and WBB wait
    input  wire                                   s_merge_valid,
    input  wire [                     MSHR_W-1:0] s_merge_mshr,
    input  wire [                    ENTRY_W-1:0] s_merge_entry,
    input  wire                                   s_merge_latency,
    input  wire                                   s_merge_write,
    input  wire [            `HW_L2_S_DATA_W-1:0] s_merge_wdata,
    input  wire [            `HW_L2_S_STRB_W-1:0] s_merge_wstrb,
    input  wire                                   s_victim_dirty_valid,
    input  wire [                     MSHR_W-1:0] s_victim_dirty_mshr,
    input  wire                                   s_wbb_wait_valid,
    input  wire                                   s_wbb_wait_retry,
    input  wire [                      WBB_W-1:0] s_wbb_wait_entry,
    input  wire [                     PART_W-1:0] s_wbb_wait_partition,
    // Bank: victim copy data
    input  wire                                   s_copy_valid,
    input  wire [                     MSHR_W-1:0] s_copy_mshr,
    input  wire [            `HW_L2_S_DATA_W-1:0] s_copy_data,
    input  wire [            `HW_L2_POISON_W-1:0] s_copy_poison,
    // Bank: forwarding reads
    input  wire                                   s_forward_valid,
    input  wire [                      WBB_W-1:0] s_forward_entry,
    output wire [            `HW_L2_S_DATA_W-1:0] s_forward_data,
    output wire [            `HW_L2_POISON_W-1:0] s_forward_poison,
    // Bank: fill op and completion
    output wire                                   m_fill_op_valid,
    input  wire                                   m_fill_op_ready,
    output wire [                     MSHR_W-1:0] m_fill_op_mshr,
    output wire [                      SET_W-1:0] m_fill_op_set,
    output wire [                      TAG_W-1:0] m_fill_op_tag,
    output wire [                     PART_W-1:0] m_fill_op_partition,
    output wire                                   m_fill_op_has_way,
    output wire [                      WAY_W-1:0] m_fill_op_way,
    output wire                                   m_fill_op_error,
    output wire                                   m_fill_op_dirty,
    output wire                                   m_fill_op_clean,
    output wire                                   m_fill_op_victim_valid,
    output wire [                      TAG_W-1:0] m_fill_op_victim_tag,
    output wire                                   m_fill_op_victim_dirty,
    output wire [            `HW_L2_S_DATA_W-1:0] m_fill_op_data,
    output wire [            `HW_L2_POISON_W-1:0] m_fill_op_poison,
    input  wire                                   s_fill_done_valid,
    input  wire [                     MSHR_W-1:0] s_fill_done_mshr,
    input  wire                                   s_fill_done_installed,
    // Bank: WBB pushes
    input  wire                                   s_wbb_push_valid,
    input  wire [              `HW_L2_PUSH_W-1:0] s_wbb_push_kind,
    input  wire [                     MSHR_W-1:0] s_wbb_push_mshr,
    input  wire [                      SET_W-1:0] s_wbb_push_set,
    input  wire [                      TAG_W-1:0] s_wbb_push_tag,
    input  wire [                     PART_W-1:0] s_wbb_push_partition,
    input  wire [            `HW_L2_S_DATA_W-1:0] s_wbb_push_data,
    input  wire [            `HW_L2_S_STRB_W-1:0] s_wbb_push_strb,
    input  wire [            `HW_L2_POISON_W-1:0] s_wbb_push_poison,
    input  wire [                            1:0] s_wbb_cancel,
    // Bank: answers
    output wire                                   m_answer_valid,
    input  wire                                   m_answer_ready,
    output wire [                    ENTRY_W-1:0] m_answer_entry,
    output wire [                            1:0] m_answer_resp,
    output wire [            `HW_L2_S_DATA_W-1:0] m_answer_data,
    output wire                                   m_answer_latency,
    // Control: completion marks
    input  wire                                   s_mark_valid,
    input  wire                                   s_mark_clean,
    output wire                                   m_mark_busy
);

  localparam integer MSHRS = MSHRS_PER_BANK;
  localparam integer MSHR_BITS = $clog2(MSHRS_PER_BANK);
  localparam integer ENTRY_BITS = $clog2(WBB_ENTRIES);
  localparam integer KEY_W = TAG_W + SET_W;
  localparam integer DATA_W = `HW_L2_S_DATA_W;
  localparam integer POISON_W = `HW_L2_POISON_W;
  localparam [BANK_W-1:0] BANK_ID = BANK_INDEX[BANK_W-1:0];

  // ===========================================================================
  // Index narrowing
  // ===========================================================================
  wire [MSHR_BITS-1:0] rd_issue_mshr = s_rd_issue_mshr[MSHR_BITS-1:0];
  wire [ENTRY_BITS-1:0] wr_issue_entry = s_wr_issue_entry[ENTRY_BITS-1:0];
  wire [MSHR_BITS-1:0] beat_mshr = s_fill_mshr[MSHR_BITS-1:0];
  wire [MSHR_BITS-1:0] alloc_mshr = s_alloc_mshr[MSHR_BITS-1:0];
  wire [MSHR_BITS-1:0] copy_mshr = s_alloc_copy_mshr[MSHR_BITS-1:0];
  wire [MSHR_BITS-1:0] merge_mshr = s_merge_mshr[MSHR_BITS-1:0];
  wire [MSHR_BITS-1:0] victim_mshr = s_victim_dirty_mshr[MSHR_BITS-1:0];
  wire [MSHR_BITS-1:0] done_mshr = s_fill_done_mshr[MSHR_BITS-1:0];
  wire [MSHR_BITS-1:0] push_mshr = s_wbb_push_mshr[MSHR_BITS-1:0];

  wire rd_issue_here = s_rd_issue_valid && (s_rd_issue_bank == BANK_ID);
  wire wr_issue_here = s_wr_issue_valid && (s_wr_issue_bank == BANK_ID);

  // Bits that this build leaves unused
  wire unused_inputs = ^{s_wr_done_resp, s_copy_valid, s_fill_done_installed, s_copy_mshr, s_rd_issue_mshr,
                         s_wr_issue_entry, s_fill_mshr, s_alloc_mshr, s_alloc_copy_mshr,
                         s_merge_mshr, s_victim_dirty_mshr, s_fill_done_mshr, s_wbb_push_mshr,
                         s_wdat_req_entry, s_wr_done_entry, s_forward_entry, s_wbb_wait_entry};

  // ===========================================================================
  // Internal buses
  // ===========================================================================
  wire [KEY_W-1:0] resolve_key;
  wire resolve_hit;
  wire [ENTRY_BITS-1:0] resolve_entry;
  wire resolve_full;
  wire [WBB_ENTRIES-1:0] entry_live;
  wire [WBB_ENTRIES-1:0] mem_wait;
  wire [WBB_ENTRIES*PART_W-1:0] mem_wait_partition;
  wire copy_req_valid;
  wire [ENTRY_BITS-1:0] copy_req_entry;
  wire copy_req_ready;
  wire copy_hold;
  wire copy_data_valid;
  wire [MSHR_BITS-1:0] copy_data_mshr;
  wire [WBB_ENTRIES-1:0] copy_block;
  wire [DATA_W-1:0] wbb_copy_data;
  wire [POISON_W-1:0] wbb_copy_poison;
  wire [2*MSHRS-1:0] fill_want;
  wire [2*MSHRS-1:0] fill_keep;
  wire [2*MSHRS-1:0] fill_held;
  wire [MSHRS-1:0] src_done;
  wire [MSHRS-1:0] lbuf_busy;
  wire [MSHRS-1:0] line_ready;
  wire [MSHRS-1:0] fill_ended;
  wire [MSHRS-1:0] error;
  wire [2*MSHRS-1:0] error_resp;
  wire [MSHRS-1:0] target_free;
  wire [MSHRS-1:0] outstanding;
  wire [MSHRS*KEY_W-1:0] rd_key;
  wire fill_read_valid;
  wire [MSHR_BITS-1:0] fill_read_mshr;
  wire fill_read_ready;
  wire fill_read_done;
  wire answer_read_valid;
  wire [MSHR_BITS-1:0] answer_read_mshr;
  wire answer_read_ready;
  wire [DATA_W-1:0] read_data;
  wire [POISON_W-1:0] read_poison;
  wire push_mark;
  wire push_source_ok;
  wire [`HW_L2_S_STRB_W-1:0] line_strb;
  wire [POISON_W-1:0] line_poison;
  wire mshr_mark_busy;
  wire wbb_mark_busy;
  wire queue_overflow;
  wire row_valid;
  wire [MSHR_BITS-1:0] row_mshr;
  wire [DATA_W-1:0] row_data;
  wire row_clean;
  wire fill_bypass;
  wire [MSHR_BITS-1:0] fill_op_mshr;
  wire [MSHR_BITS-1:0] cam_live_mshr;
  wire [MSHR_BITS-1:0] cam_noinstall_mshr;
  wire [MSHR_BITS-1:0] cam_victim_mshr;
  wire [ENTRY_BITS-1:0] cam_wbb_entry;
  wire [MSHR_BITS-1:0] free_mshr;
  wire [MSHR_BITS-1:0] next_mshr;
  wire [MSHR_BITS-1:0] release_mshr;
  wire [ENTRY_BITS-1:0] release_wbb;
  wire [ENTRY_BITS-1:0] force_entry;
  wire [WBB_ENTRIES*KEY_W-1:0] wr_key;

  // Seen only by the bound checker
  wire unused_queue_overflow = queue_overflow;

  // ===========================================================================
  // MSHR state
  // ===========================================================================
  hw_l2_miss_mshr #(
      .MSHRS         (MSHRS),
      .ENTRIES       (WBB_ENTRIES),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .SET_W         (SET_W),
      .TAG_W         (TAG_W),
      .WAY_W         (WAY_W),
      .PART_W        (PART_W),
      .WAIT_W        (WAIT_W)
  ) u_mshr (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cam_valid              (s_cam_valid),
      .cam_set                (s_cam_set),
      .cam_tag                (s_cam_tag),
      .cam_mark               (s_cam_mark),
      .cam_mark_clean         (s_cam_mark_clean),
      .target_free            (target_free),
      .cam_live_valid_reg     (s_cam_live_valid),
      .cam_live_mshr_reg      (cam_live_mshr),
      .cam_live_free_reg      (s_cam_live_target_free),
      .cam_noinstall_valid_reg(s_cam_noinstall_valid),
      .cam_noinstall_mshr_reg (cam_noinstall_mshr),
      .cam_noinstall_free_reg (s_cam_noinstall_target_free),
      .cam_victim_valid_reg   (s_cam_victim_valid),
      .cam_victim_mshr_reg    (cam_victim_mshr),
      .cam_victim_way_reg     (s_cam_victim_way),
      .alloc_valid            (s_alloc_valid),
      .alloc_mshr             (alloc_mshr),
      .alloc_write            (s_alloc_write),
      .alloc_partition        (s_alloc_partition),
      .alloc_set              (s_alloc_set),
      .alloc_tag              (s_alloc_tag),
      .alloc_bypass           (s_alloc_bypass),
      .alloc_way              (s_alloc_way),
      .alloc_supersede        (s_alloc_supersede),
      .alloc_victim_valid     (s_alloc_victim_valid),
      .alloc_victim_tag       (s_alloc_victim_tag),
      .alloc_victim_dirty     (s_alloc_victim_dirty),
      .alloc_source           (s_alloc_source),
      .alloc_copy_mshr        (copy_mshr),
      .alloc_wstrb            (s_alloc_wstrb),
      .merge_valid            (s_merge_valid),
      .merge_mshr             (merge_mshr),
      .merge_write            (s_merge_write),
      .victim_dirty_valid     (s_victim_dirty_valid),
      .victim_dirty_mshr      (victim_mshr),
      .resolve_key            (resolve_key),
      .resolve_hit            (resolve_hit),
      .resolve_entry          (resolve_entry),
      .resolve_full           (resolve_full),
      .entry_live             (entry_live),
      .mem_wait               (mem_wait),
      .mem_wait_partition     (mem_wait_partition),
      .copy_req_valid         (copy_req_valid),
      .copy_req_entry         (copy_req_entry),
      .copy_req_ready         (copy_req_ready),
      .copy_hold              (copy_hold),
      .copy_data_valid_reg    (copy_data_valid),
      .copy_data_mshr_reg     (copy_data_mshr),
      .copy_block             (copy_block),
      .fill_want              (fill_want),
      .fill_keep              (fill_keep),
      .fill_held              (fill_held),
      .src_done               (src_done),
      .lbuf_busy              (lbuf_busy),
      .line_ready             (line_ready),
      .fill_ended             (fill_ended),
      .error                  (error),
      .error_resp             (error_resp),
      .outstanding            (outstanding),
      .rd_pending             (m_rd_pending),
      .rd_partition           (m_rd_partition),
      .rd_key                 (rd_key),
      .rd_issue_valid         (rd_issue_here),
      .rd_issue_mshr          (rd_issue_mshr),
      .beat_valid             (s_fill_valid),
      .beat_mshr              (beat_mshr),
      .beat_high              (s_fill_beat),
      .beat_resp              (s_fill_resp),
      .fill_read_valid        (fill_read_valid),
      .fill_read_mshr         (fill_read_mshr),
      .fill_read_ready        (fill_read_ready),
      .fill_read_done         (fill_read_done),
      .row_valid              (row_valid),
      .row_mshr               (row_mshr),
      .row_clean              (row_clean),
      .fill_bypass            (fill_bypass),
      .fill_op_valid_reg      (m_fill_op_valid),
      .fill_op_ready          (m_fill_op_ready),
      .fill_op_mshr           (fill_op_mshr),
      .fill_op_set            (m_fill_op_set),
      .fill_op_tag            (m_fill_op_tag),
      .fill_op_partition      (m_fill_op_partition),
      .fill_op_has_way        (m_fill_op_has_way),
      .fill_op_way            (m_fill_op_way),
      .fill_op_error          (m_fill_op_error),
      .fill_op_dirty          (m_fill_op_dirty),
      .fill_op_clean          (m_fill_op_clean),
      .fill_op_victim_valid   (m_fill_op_victim_valid),
      .fill_op_victim_tag     (m_fill_op_victim_tag),
      .fill_op_victim_dirty   (m_fill_op_victim_dirty),
      .fill_done_valid        (s_fill_done_valid),
      .fill_done_mshr         (done_mshr),
      .push_valid             (s_wbb_push_valid),
      .push_kind              (s_wbb_push_kind),
      .push_mshr              (push_mshr),
      .push_mark              (push_mark),
      .push_source_ok         (push_source_ok),
      .mark_valid             (s_mark_valid),
      .mark_clean             (s_mark_clean),
      .mark_busy              (mshr_mark_busy),
      .free_valid_reg         (m_free_valid),
      .free_partition_reg     (m_free_partition),
      .free_mshr_reg          (free_mshr),
      .next_valid_reg         (m_next_mshr_valid),
      .next_mshr_reg          (next_mshr),
      .port_waiting_reg       (m_port_waiting),
      .wait_count_reg         (m_wait_count),
      .share_hold             (s_share_hold),
      .wake_valid_reg         (m_wake_valid),
      .wake_partition_reg     (m_wake_partition),
      .release_valid_reg      (m_release_mshr_valid),
      .release_mshr_reg       (release_mshr)
  );

  // ===========================================================================
  // Targets and answers
  // ===========================================================================
  hw_l2_miss_target #(
      .MSHRS  (MSHRS),
      .TARGETS(MSHR_TARGETS),
      .ENTRY_W(ENTRY_W)
  ) u_target (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (s_alloc_valid),
      .alloc_mshr    (alloc_mshr),
      .alloc_entry   (s_alloc_entry),
      .alloc_write   (s_alloc_write),
      .alloc_latency (s_alloc_latency),
      .merge_valid   (s_merge_valid),
      .merge_mshr    (merge_mshr),
      .merge_entry   (s_merge_entry),
      .merge_write   (s_merge_write),
      .merge_latency (s_merge_latency),
      .line_ready    (line_ready),
      .fill_ended    (fill_ended),
      .error         (error),
      .error_resp    (error_resp),
      .target_free   (target_free),
      .outstanding   (outstanding),
      .read_valid    (answer_read_valid),
      .read_mshr     (answer_read_mshr),
      .read_ready    (answer_read_ready),
      .read_data     (read_data),
      .read_poison   (read_poison),
      .answer_valid  (m_answer_valid),
      .answer_ready  (m_answer_ready),
      .answer_entry  (m_answer_entry),
      .answer_resp   (m_answer_resp),
      .answer_data   (m_answer_data),
      .answer_latency(m_answer_latency)
  );

  // ===========================================================================
  // Line buffers
  // ===========================================================================
  hw_l2_miss_lbuf #(
      .MSHRS(MSHRS)
  ) u_lbuf (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (s_alloc_valid),
      .alloc_mshr       (alloc_mshr),
      .alloc_write      (s_alloc_write),
      .alloc_copy       (s_alloc_source == `HW_L2_SRC_VICTIM_COPY),
      .alloc_wdata      (s_alloc_wdata),
      .alloc_wstrb      (s_alloc_wstrb),
      .merge_valid      (s_merge_valid && s_merge_write),
      .merge_mshr       (merge_mshr),
      .merge_wdata      (s_merge_wdata),
      .merge_wstrb      (s_merge_wstrb),
      .copy_data        (s_copy_data),
      .copy_poison      (s_copy_poison),
      .beat_valid       (s_fill_valid),
      .beat_mshr        (beat_mshr),
      .beat_high        (s_fill_beat),
      .beat_data        (s_fill_data),
      .wbb_copy_valid   (copy_data_valid),
      .wbb_copy_mshr    (copy_data_mshr),
      .wbb_copy_data    (wbb_copy_data),
      .wbb_copy_poison  (wbb_copy_poison),
      .wbb_copy_hold    (copy_hold),
      .src_done         (src_done),
      .busy             (lbuf_busy),
      .line_read_valid  (s_wbb_push_valid && (s_wbb_push_kind == `HW_L2_PUSH_LINE)),
      .line_read_mshr   (push_mshr),
      .fill_read_valid  (fill_read_valid),
      .fill_read_mshr   (fill_read_mshr),
      .fill_read_ready  (fill_read_ready),
      .answer_read_valid(answer_read_valid),
      .answer_read_mshr (answer_read_mshr),
      .answer_read_ready(answer_read_ready),
      .read_fill_reg    (fill_read_done),
      .read_data        (read_data),
      .read_poison      (read_poison),
      .push_mshr        (push_mshr),
      .push_source_ok   (push_source_ok),
      .push_strb        (line_strb),
      .push_poison      (line_poison),
      .row_valid        (row_valid),
      .row_mshr         (row_mshr),
      .row_data         (row_data),
      .row_clean        (row_clean),
      .queue_overflow   (queue_overflow)
  );

  // Fill op data, loaded by the prefetch read and held through the take
  reg [  DATA_W-1:0] fill_data_reg;
  reg [POISON_W-1:0] fill_poison_reg;

  always @(posedge clk) begin
    if (fill_bypass) begin
      fill_data_reg   <= row_data;
      fill_poison_reg <= {POISON_W{1'b0}};
    end else if (fill_read_done) begin
      fill_data_reg   <= read_data;
      fill_poison_reg <= read_poison;
    end
  end

  assign m_fill_op_data   = fill_data_reg;
  assign m_fill_op_poison = fill_poison_reg;

  // ===========================================================================
  // Write-back buffer
  // ===========================================================================
  hw_l2_miss_wbb #(
      .MSHRS         (MSHRS),
      .ENTRIES       (WBB_ENTRIES),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .KEY_W         (KEY_W),
      .PART_W        (PART_W)
  ) u_wbb (
      .clk               (clk),
      .rst_n             (rst_n),
      .cam_valid         (s_cam_valid),
      .cam_key           ({s_cam_tag, s_cam_set}),
      .cam_partition     (s_cam_partition),
      .cam_need          (s_cam_wbb_need),
      .cam_walker        (s_cam_mark),
      .cam_hit_reg       (s_cam_wbb_valid),
      .cam_entry_reg     (cam_wbb_entry),
      .cam_full_reg      (s_cam_wbb_full),
      .cam_granted_reg   (s_cam_wbb_granted),
      .resolve_key       (resolve_key),
      .resolve_hit       (resolve_hit),
      .resolve_entry     (resolve_entry),
      .resolve_full      (resolve_full),
      .entry_live        (entry_live),
      .fill_want         (fill_want),
      .fill_keep         (fill_keep),
      .mshr_partition    (m_rd_partition),
      .share_owed        (s_share_owed),
      .fill_held         (fill_held),
      .push_valid        (s_wbb_push_valid),
      .push_kind         (s_wbb_push_kind),
      .push_mshr         (push_mshr),
      .push_key          ({s_wbb_push_tag, s_wbb_push_set}),
      .push_partition    (s_wbb_push_partition),
      .push_data         (s_wbb_push_data),
      .push_strb         (s_wbb_push_strb),
      .push_poison       (s_wbb_push_poison),
      .push_mark         (push_mark),
      .line_strb         (line_strb),
      .line_poison       (line_poison),
      .line_data         (read_data),
      .cancel            (s_wbb_cancel),
      .fill_done_valid   (s_fill_done_valid),
      .fill_done_mshr    (done_mshr),
      .issue_valid       (wr_issue_here),
      .issue_entry       (wr_issue_entry),
      .done_valid        (s_wr_done_valid),
      .done_entry        (s_wr_done_entry[ENTRY_BITS-1:0]),
      .wr_pending        (m_wr_pending),
      .wr_partition      (m_wr_partition),
      .wr_charge         (m_wr_charge),
      .wr_key            (wr_key),
      .wr_forced         (m_wr_forced),
      .wr_force          (m_wr_force),
      .wr_force_entry    (force_entry),
      .wdat_req_valid    (s_wdat_req_valid),
      .wdat_req_ready    (s_wdat_req_ready),
      .wdat_req_entry    (s_wdat_req_entry[ENTRY_BITS-1:0]),
      .wdat_valid_reg    (m_wdat_valid),
      .wdat_data         (m_wdat_data),
      .wdat_strb_reg     (m_wdat_strb),
      .forward_valid     (s_forward_valid),
      .forward_entry     (s_forward_entry[ENTRY_BITS-1:0]),
      .forward_data      (s_forward_data),
      .forward_poison_reg(s_forward_poison),
      .copy_req_valid    (copy_req_valid),
      .copy_req_entry    (copy_req_entry),
      .copy_req_ready    (copy_req_ready),
      .copy_data         (wbb_copy_data),
      .copy_poison_reg   (wbb_copy_poison),
      .copy_block        (copy_block),
      .wait_valid        (s_wbb_wait_valid),
      .wait_retry        (s_wbb_wait_retry),
      .wait_entry        (s_wbb_wait_entry[ENTRY_BITS-1:0]),
      .wait_partition    (s_wbb_wait_partition),
      .mem_wait          (mem_wait),
      .mem_wait_partition(mem_wait_partition),
      .mark_valid        (s_mark_valid),
      .mark_busy         (wbb_mark_busy),
      .wbb_free_reg      (m_wbb_free),
      .release_valid_reg (m_release_wbb_valid),
      .release_entry_reg (release_wbb)
  );

  // ===========================================================================
  // Line addresses and index widening
  // ===========================================================================
  genvar g;
  generate
    for (g = 0; g < MSHRS; g = g + 1) begin : g_rd_line
      hw_l2_addr_build #(
          .NUM_BANKS    (NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .ADDR_WIDTH   (ADDR_WIDTH)
      ) u_build (
          .bank(BANK_ID),
          .set (rd_key[g*KEY_W+:SET_W]),
          .tag (rd_key[g*KEY_W+SET_W+:TAG_W]),
          .line(m_rd_line[g*LINE_W+:LINE_W])
      );
    end
    for (g = 0; g < WBB_ENTRIES; g = g + 1) begin : g_wr_line
      hw_l2_addr_build #(
          .NUM_BANKS    (NUM_BANKS),
          .SETS_PER_BANK(SETS_PER_BANK),
          .ADDR_WIDTH   (ADDR_WIDTH)
      ) u_build (
          .bank(BANK_ID),
          .set (wr_key[g*KEY_W+:SET_W]),
          .tag (wr_key[g*KEY_W+SET_W+:TAG_W]),
          .line(m_wr_line[g*LINE_W+:LINE_W])
      );
    end
  endgenerate

  assign m_free_mshr          = {{(MSHR_W - MSHR_BITS) {1'b0}}, free_mshr};
  assign m_next_mshr          = {{(MSHR_W - MSHR_BITS) {1'b0}}, next_mshr};
  assign m_release_mshr       = {{(MSHR_W - MSHR_BITS) {1'b0}}, release_mshr};
  assign m_fill_op_mshr       = {{(MSHR_W - MSHR_BITS) {1'b0}}, fill_op_mshr};
  assign s_cam_live_mshr      = {{(MSHR_W - MSHR_BITS) {1'b0}}, cam_live_mshr};
  assign s_cam_noinstall_mshr = {{(MSHR_W - MSHR_BITS) {1'b0}}, cam_noinstall_mshr};
  assign s_cam_victim_mshr    = {{(MSHR_W - MSHR_BITS) {1'b0}}, cam_victim_mshr};
  assign s_cam_wbb_entry      = {{(WBB_W - ENTRY_BITS) {1'b0}}, cam_wbb_entry};
  assign m_release_wbb        = {{(WBB_W - ENTRY_BITS) {1'b0}}, release_wbb};
  assign m_wr_force_entry     = {{(WBB_W - ENTRY_BITS) {1'b0}}, force_entry};
  assign m_mark_busy          = mshr_mark_busy || wbb_mark_busy;

endmodule
