// =============================================================================
// hw_l2_miss_mshr.v : MSHR state, line match and line sources
// =============================================================================
`include "hw_l2_defs.vh"

module hw_l2_miss_mshr #(
    parameter integer MSHRS          = 16,
    parameter integer ENTRIES        = 16,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer SET_W          = 10,
    parameter integer TAG_W          = 22,
    parameter integer WAY_W          = 4,
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer KEY_W          = TAG_W + SET_W,
    parameter integer MSHR_BITS      = $clog2(MSHRS),
    parameter integer ENTRY_BITS     = $clog2(ENTRIES),
    parameter integer WAIT_W         = $clog2(MSHRS + 1)
) (
    input  wire                             clk,
    input  wire                             rst_n,
    // CAM request, cycle 4
    input  wire                             cam_valid,
    input  wire [                SET_W-1:0] cam_set,
    input  wire [                TAG_W-1:0] cam_tag,
    input  wire                             cam_mark,
    input  wire                             cam_mark_clean,
    input  wire [                MSHRS-1:0] target_free,
    output reg                              cam_live_valid_reg,
    output reg  [            MSHR_BITS-1:0] cam_live_mshr_reg,
    output reg                              cam_live_free_reg,
    output reg                              cam_noinstall_valid_reg,
    output reg  [            MSHR_BITS-1:0] cam_noinstall_mshr_reg,
    output reg                              cam_noinstall_free_reg,
    output reg                              cam_victim_valid_reg,
    output reg  [            MSHR_BITS-1:0] cam_victim_mshr_reg,
    output reg  [                WAY_W-1:0] cam_victim_way_reg,
    // Allocation, merge and victim update, cycle 7
    input  wire                             alloc_valid,
    input  wire [            MSHR_BITS-1:0] alloc_mshr,
    input  wire                             alloc_write,
    input  wire [               PART_W-1:0] alloc_partition,
    input  wire [                SET_W-1:0] alloc_set,
    input  wire [                TAG_W-1:0] alloc_tag,
    input  wire                             alloc_bypass,
    input  wire [                WAY_W-1:0] alloc_way,
    input  wire                             alloc_supersede,
    input  wire                             alloc_victim_valid,
    input  wire [                TAG_W-1:0] alloc_victim_tag,
    input  wire                             alloc_victim_dirty,
    input  wire [         `HW_L2_SRC_W-1:0] alloc_source,
    input  wire [            MSHR_BITS-1:0] alloc_copy_mshr,
    input  wire [      `HW_L2_S_STRB_W-1:0] alloc_wstrb,
    input  wire                             merge_valid,
    input  wire [            MSHR_BITS-1:0] merge_mshr,
    input  wire                             merge_write,
    input  wire                             victim_dirty_valid,
    input  wire [            MSHR_BITS-1:0] victim_dirty_mshr,
    // WBB state
    output wire [                KEY_W-1:0] resolve_key,
    input  wire                             resolve_hit,
    input  wire [           ENTRY_BITS-1:0] resolve_entry,
    input  wire                             resolve_full,
    input  wire [              ENTRIES-1:0] entry_live,
    output reg  [              ENTRIES-1:0] mem_wait,
    output reg  [       ENTRIES*PART_W-1:0] mem_wait_partition,
    output wire                             copy_req_valid,
    output wire [           ENTRY_BITS-1:0] copy_req_entry,
    input  wire                             copy_req_ready,
    input  wire                             copy_hold,
    output reg                              copy_data_valid_reg,
    output reg  [            MSHR_BITS-1:0] copy_data_mshr_reg,
    output reg  [              ENTRIES-1:0] copy_block,
    output wire [              2*MSHRS-1:0] fill_want,
    output wire [              2*MSHRS-1:0] fill_keep,
    input  wire [              2*MSHRS-1:0] fill_held,
    // Line buffer state
    input  wire [                MSHRS-1:0] src_done,
    input  wire [                MSHRS-1:0] lbuf_busy,
    output wire [                MSHRS-1:0] line_ready,
    output wire [                MSHRS-1:0] fill_ended,
    output wire [                MSHRS-1:0] error,
    output wire [              2*MSHRS-1:0] error_resp,
    input  wire [                MSHRS-1:0] outstanding,
    // Memory reads
    output wire [                MSHRS-1:0] rd_pending,
    output wire [         MSHRS*PART_W-1:0] rd_partition,
    output wire [          MSHRS*KEY_W-1:0] rd_key,
    input  wire                             rd_issue_valid,
    input  wire [            MSHR_BITS-1:0] rd_issue_mshr,
    input  wire                             beat_valid,
    input  wire [            MSHR_BITS-1:0] beat_mshr,
    input  wire                             beat_high,
    input  wire [                      1:0] beat_resp,
    // Fill op
    output wire                             fill_read_valid,
    output wire [            MSHR_BITS-1:0] fill_read_mshr,
    input  wire                             fill_read_ready,
    input  wire                             fill_read_done,
    input  wire                             row_valid,
    input  wire [            MSHR_BITS-1:0] row_mshr,
    input  wire                             row_clean,
    output wire                             fill_bypass,
    output reg                              fill_op_valid_reg,
    input  wire                             fill_op_ready,
    output wire [            MSHR_BITS-1:0] fill_op_mshr,
    output wire [                SET_W-1:0] fill_op_set,
    output wire [                TAG_W-1:0] fill_op_tag,
    output wire [               PART_W-1:0] fill_op_partition,
    output wire                             fill_op_has_way,
    output wire [                WAY_W-1:0] fill_op_way,
    output wire                             fill_op_error,
    output wire                             fill_op_dirty,
    output wire                             fill_op_clean,
    output wire                             fill_op_victim_valid,
    output wire [                TAG_W-1:0] fill_op_victim_tag,
    output wire                             fill_op_victim_dirty,
    input  wire                             fill_done_valid,
    input  wire [            MSHR_BITS-1:0] fill_done_mshr,
    // Pushes
    input  wire                             push_valid,
    input  wire [        `HW_L2_PUSH_W-1:0] push_kind,
    input  wire [            MSHR_BITS-1:0] push_mshr,
    output wire                             push_mark,
    output wire                             push_source_ok,
    // Marks
    input  wire                             mark_valid,
    input  wire                             mark_clean,
    output wire                             mark_busy,
    // Admission
    output reg                              free_valid_reg,
    output reg  [               PART_W-1:0] free_partition_reg,
    output reg  [            MSHR_BITS-1:0] free_mshr_reg,
    output reg                              next_valid_reg,
    output reg  [            MSHR_BITS-1:0] next_mshr_reg,
    output reg  [       NUM_PARTITIONS-1:0] port_waiting_reg,
    // Share hold
    output reg  [NUM_PARTITIONS*WAIT_W-1:0] wait_count_reg,
    input  wire [       NUM_PARTITIONS-1:0] share_hold,
    output reg                              wake_valid_reg,
    output reg  [               PART_W-1:0] wake_partition_reg,
    output reg                              release_valid_reg,
    output reg  [            MSHR_BITS-1:0] release_mshr_reg
);

  // ===========================================================================
  // Source states
  // ===========================================================================
  localparam [2:0] SRC_RESOLVE = 3'd0;
  localparam [2:0] SRC_REMATCH = 3'd1;
  localparam [2:0] SRC_MEM_WB = 3'd2;
  localparam [2:0] SRC_READ = 3'd3;
  localparam [2:0] SRC_ISSUED = 3'd4;
  localparam [2:0] SRC_WBB_COPY = 3'd5;
  localparam [2:0] SRC_DATA = 3'd6;
  localparam [2:0] SRC_COMPLETE = 3'd7;

  localparam [1:0] RESP_OKAY = `HW_L2_RESP_OKAY;

  integer                  i;
  integer                  j;

  reg     [     MSHRS-1:0] valid_reg;
  reg     [     KEY_W-1:0] key_reg        [0:MSHRS-1];
  reg     [    PART_W-1:0] part_reg       [0:MSHRS-1];
  reg     [     MSHRS-1:0] way_valid_reg;
  reg     [     WAY_W-1:0] way_reg        [0:MSHRS-1];
  reg     [     MSHRS-1:0] vic_valid_reg;
  reg     [     TAG_W-1:0] vic_tag_reg    [0:MSHRS-1];
  reg     [     MSHRS-1:0] vic_dirty_reg;
  reg     [     MSHRS-1:0] vic_mark_reg;
  reg     [     MSHRS-1:0] vic_clean_reg;
  reg     [     MSHRS-1:0] dirty_reg;
  reg     [     MSHRS-1:0] mark_reg;
  reg     [     MSHRS-1:0] clean_reg;
  reg     [     MSHRS-1:0] no_source_reg;
  reg     [           2:0] src_reg        [0:MSHRS-1];
  reg     [     MSHRS-1:0] port_wait_reg;
  reg     [     MSHRS-1:0] err_reg;
  reg     [           1:0] err_resp_reg   [0:MSHRS-1];
  reg     [     MSHRS-1:0] fill_taken_reg;
  reg     [     MSHRS-1:0] fill_ended_reg;
  reg     [ MSHR_BITS-1:0] wait_mshr_reg  [0:MSHRS-1];
  reg     [ENTRY_BITS-1:0] wait_entry_reg [0:MSHRS-1];
  reg     [     MSHRS-1:0] newer_reg      [0:MSHRS-1];

  function [MSHR_BITS-1:0] encode;
    input [MSHRS-1:0] onehot;
    integer k;
    begin
      encode = {MSHR_BITS{1'b0}};
      for (k = 0; k < MSHRS; k = k + 1) begin
        if (onehot[k]) begin
          encode = encode | k[MSHR_BITS-1:0];
        end
      end
    end
  endfunction

  function [MSHRS-1:0] lowest;
    input [MSHRS-1:0] request;
    begin
      lowest = request & ~(request -{{(MSHRS - 1) {1'b0}}, 1'b1});
    end
  endfunction

  // ===========================================================================
  // MSHR views
  // ===========================================================================
  reg [MSHRS-1:0] active_vec;
  reg [MSHRS-1:0] noinstall_vec;
  reg [MSHRS-1:0] complete_vec;
  reg [MSHRS-1:0] pending_vec;

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      active_vec[i]    = valid_reg[i] && !fill_ended_reg[i];
      noinstall_vec[i] = active_vec[i] && !way_valid_reg[i];
      complete_vec[i]  = valid_reg[i] && (src_reg[i] == SRC_COMPLETE) && !lbuf_busy[i];
      pending_vec[i]   = valid_reg[i] && (src_reg[i] == SRC_READ);
    end
  end

  assign line_ready = complete_vec;
  assign fill_ended = fill_ended_reg;
  assign error      = err_reg;
  assign rd_pending = pending_vec;

  genvar g;
  generate
    for (g = 0; g < MSHRS; g = g + 1) begin : g_flat
      assign error_resp[g*2+:2]             = err_resp_reg[g];
      assign rd_partition[g*PART_W+:PART_W] = part_reg[g];
      assign rd_key[g*KEY_W+:KEY_W]         = key_reg[g];
    end
  endgenerate

  // Newest of a set of non-installing MSHRs of one line
  function [MSHRS-1:0] newest_of;
    input [MSHRS-1:0] match;
    input [MSHRS*MSHRS-1:0] newer_flat;
    integer k;
    begin
      for (k = 0; k < MSHRS; k = k + 1) begin
        newest_of[k] = match[k] && ((newer_flat[k*MSHRS+:MSHRS] & match) == {MSHRS{1'b0}});
      end
    end
  endfunction

  reg [MSHRS*MSHRS-1:0] newer_flat;
  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      newer_flat[i*MSHRS+:MSHRS] = newer_reg[i];
    end
  end

  // ===========================================================================
  // CAM
  // ===========================================================================
  wire [KEY_W-1:0] cam_key;
  reg  [MSHRS-1:0] cam_live_vec;
  reg  [MSHRS-1:0] cam_noinstall_match;
  reg  [MSHRS-1:0] cam_victim_vec;
  reg  [MSHRS-1:0] cam_mark_vec;
  wire [MSHRS-1:0] cam_noinstall_vec;

  assign cam_key = {cam_tag, cam_set};

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      cam_live_vec[i] = active_vec[i] && way_valid_reg[i] && (key_reg[i] == cam_key);
      cam_noinstall_match[i] = noinstall_vec[i] && (key_reg[i] == cam_key);
      cam_victim_vec[i]      = active_vec[i] && vic_valid_reg[i] &&
          ({vic_tag_reg[i], key_reg[i][SET_W-1:0]} == cam_key);
      cam_mark_vec[i]        = cam_valid && cam_mark && active_vec[i] && way_valid_reg[i] &&
          (key_reg[i][SET_W-1:0] == cam_set);
    end
  end

  assign cam_noinstall_vec = newest_of(cam_noinstall_match, newer_flat);

  always @(posedge clk) begin
    if (!rst_n) begin
      cam_live_valid_reg      <= 1'b0;
      cam_noinstall_valid_reg <= 1'b0;
      cam_victim_valid_reg    <= 1'b0;
      cam_live_mshr_reg       <= {MSHR_BITS{1'b0}};
      cam_noinstall_mshr_reg  <= {MSHR_BITS{1'b0}};
      cam_victim_mshr_reg     <= {MSHR_BITS{1'b0}};
      cam_victim_way_reg      <= {WAY_W{1'b0}};
      cam_live_free_reg       <= 1'b0;
      cam_noinstall_free_reg  <= 1'b0;
    end else begin
      cam_live_valid_reg      <= cam_valid && (|cam_live_vec);
      cam_noinstall_valid_reg <= cam_valid && (|cam_noinstall_vec);
      cam_victim_valid_reg    <= cam_valid && (|cam_victim_vec);
      cam_live_mshr_reg       <= encode(cam_live_vec);
      cam_noinstall_mshr_reg  <= encode(cam_noinstall_vec);
      cam_victim_mshr_reg     <= encode(cam_victim_vec);
      cam_victim_way_reg      <= way_reg[encode(cam_victim_vec)];
      cam_live_free_reg       <= |(cam_live_vec & target_free);
      cam_noinstall_free_reg  <= |(cam_noinstall_vec & target_free);
    end
  end

  // ===========================================================================
  // Allocation effects
  // ===========================================================================
  wire [    KEY_W-1:0] alloc_key;
  reg  [    MSHRS-1:0] alloc_select;
  reg  [    MSHRS-1:0] copy_select;
  reg  [    MSHRS-1:0] super_select;
  reg  [    MSHRS-1:0] alloc_same_line;
  wire                 alloc_copy;
  wire                 copy_cancels_super;
  wire [MSHR_BITS-1:0] super_index;
  wire                 super_hands_victim;

  assign alloc_key  = {alloc_tag, alloc_set};
  assign alloc_copy = alloc_valid && (alloc_source == `HW_L2_SRC_VICTIM_COPY);

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      alloc_select[i] = alloc_valid && (alloc_mshr == i[MSHR_BITS-1:0]);
      copy_select[i] = alloc_copy && (alloc_copy_mshr == i[MSHR_BITS-1:0]);
      super_select[i]    = alloc_valid && alloc_supersede && active_vec[i] && way_valid_reg[i] &&
          (key_reg[i][SET_W-1:0] == alloc_set) && (way_reg[i] == alloc_way);
      alloc_same_line[i] = active_vec[i] && (key_reg[i] == alloc_key);
    end
  end

  assign super_index        = encode(super_select);
  assign copy_cancels_super = alloc_copy && (alloc_copy_mshr == super_index);
  assign super_hands_victim = (|super_select) && vic_valid_reg[super_index] && !copy_cancels_super;

  // A record that moves in the marking cycle takes the new mark along
  wire copy_mark;
  wire copy_clean;
  wire super_mark;
  wire super_clean;

  assign copy_mark   = vic_mark_reg[alloc_copy_mshr] || mark_valid;
  assign copy_clean  = vic_clean_reg[alloc_copy_mshr] || (mark_valid && mark_clean);
  assign super_mark  = vic_mark_reg[super_index] || mark_valid;
  assign super_clean = vic_clean_reg[super_index] || (mark_valid && mark_clean);

  // ===========================================================================
  // Resolver, one MSHR per cycle
  // ===========================================================================
  reg  [    MSHRS-1:0] resolve_request;
  reg  [    MSHRS-1:0] rematch_request;
  wire [    MSHRS-1:0] resolve_pick;
  wire [MSHR_BITS-1:0] resolve_index;
  wire                 resolve_valid;
  reg  [    MSHRS-1:0] resolve_noinstall;
  wire [    MSHRS-1:0] resolve_newest;

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      resolve_request[i] = valid_reg[i] && (src_reg[i] == SRC_RESOLVE);
      rematch_request[i] = valid_reg[i] && (src_reg[i] == SRC_REMATCH) &&
          !active_vec[wait_mshr_reg[i]];
    end
  end

  // The pick is registered and compared against the WBB and the MSHRs in the
  // next cycle, which keeps the line compares off the priority pick
  reg                  stage_valid_reg;
  reg  [MSHR_BITS-1:0] stage_index_reg;
  reg  [    KEY_W-1:0] stage_key_reg;
  wire [    MSHRS-1:0] stage_onehot;
  wire [    MSHRS-1:0] resolve_open;
  wire [    MSHRS-1:0] rematch_open;
  wire [    MSHRS-1:0] stage_pick;

  assign stage_onehot  = stage_valid_reg ? ({{(MSHRS - 1) {1'b0}}, 1'b1} << stage_index_reg) :
      {MSHRS{1'b0}};
  assign resolve_open = resolve_request & ~stage_onehot;
  assign rematch_open = rematch_request & ~stage_onehot;
  assign stage_pick = (|resolve_open) ? lowest(resolve_open) : lowest(rematch_open);
  assign resolve_valid = stage_valid_reg &&
      (resolve_request[stage_index_reg] || rematch_request[stage_index_reg]);
  assign resolve_index = stage_index_reg;
  assign resolve_pick = resolve_valid ? stage_onehot : {MSHRS{1'b0}};
  assign resolve_key = stage_key_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
      stage_index_reg <= {MSHR_BITS{1'b0}};
      stage_key_reg   <= {KEY_W{1'b0}};
    end else begin
      // A new allocation is resolved in the next cycle, ahead of the pick
      if (alloc_valid && (alloc_source == `HW_L2_SRC_RESOLVE)) begin
        stage_valid_reg <= 1'b1;
        stage_index_reg <= alloc_mshr;
        stage_key_reg   <= alloc_key;
      end else begin
        stage_valid_reg <= |stage_pick;
        stage_index_reg <= encode(stage_pick);
        stage_key_reg   <= key_reg[encode(stage_pick)];
      end
    end
  end

  // Older non-installing MSHRs of the line, the resolving one left out
  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      resolve_noinstall[i] = noinstall_vec[i] && (key_reg[i] == resolve_key) &&
          (i[MSHR_BITS-1:0] != resolve_index) && !newer_reg[resolve_index][i];
    end
  end

  assign resolve_newest = newest_of(resolve_noinstall, newer_flat);

  // ===========================================================================
  // WBB copies, one at a time
  // ===========================================================================
  reg  [MSHRS-1:0] copy_request;
  wire [MSHRS-1:0] copy_pick;

  always @* begin
    copy_block = {ENTRIES{1'b0}};
    mem_wait = {ENTRIES{1'b0}};
    mem_wait_partition = {ENTRIES * PART_W{1'b0}};
    for (i = 0; i < MSHRS; i = i + 1) begin
      copy_request[i] = valid_reg[i] && (src_reg[i] == SRC_WBB_COPY);
      if (copy_request[i]) begin
        copy_block[wait_entry_reg[i]] = 1'b1;
      end
      if (valid_reg[i] && (src_reg[i] == SRC_MEM_WB)) begin
        mem_wait[wait_entry_reg[i]] = 1'b1;
        mem_wait_partition[wait_entry_reg[i]*PART_W+:PART_W] = part_reg[i];
      end
    end
  end

  // The request is registered, so the WBB read port sees it from flops
  reg                   copy_pending_reg;
  reg  [ MSHR_BITS-1:0] copy_mshr_reg;
  reg  [ENTRY_BITS-1:0] copy_entry_reg;
  wire                  copy_grant;

  assign copy_pick      = lowest(copy_request);
  assign copy_req_valid = copy_pending_reg && !copy_hold && !copy_data_valid_reg;
  assign copy_req_entry = copy_entry_reg;
  assign copy_grant     = copy_req_valid && copy_req_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_pending_reg    <= 1'b0;
      copy_mshr_reg       <= {MSHR_BITS{1'b0}};
      copy_entry_reg      <= {ENTRY_BITS{1'b0}};
      copy_data_valid_reg <= 1'b0;
      copy_data_mshr_reg  <= {MSHR_BITS{1'b0}};
    end else begin
      if (copy_grant) begin
        copy_pending_reg <= 1'b0;
      end else if (!copy_pending_reg && (|copy_pick)) begin
        copy_pending_reg <= 1'b1;
        copy_mshr_reg    <= encode(copy_pick);
        copy_entry_reg   <= wait_entry_reg[encode(copy_pick)];
      end
      copy_data_valid_reg <= copy_grant;
      copy_data_mshr_reg  <= copy_mshr_reg;
    end
  end

  // ===========================================================================
  // Fill reservations
  // ===========================================================================
  genvar f;
  generate
    for (f = 0; f < MSHRS; f = f + 1) begin : g_fill_need
      wire need_victim;
      wire need_line;
      assign need_victim      = vic_valid_reg[f] && vic_dirty_reg[f];
      assign need_line        = dirty_reg[f];
      assign fill_want[2*f]   = need_victim && complete_vec[f] && !fill_taken_reg[f];
      assign fill_want[2*f+1] = need_line && complete_vec[f] && !fill_taken_reg[f];
      // After the take a reservation ends only with its push or its cancel
      assign fill_keep[2*f]   = valid_reg[f] && (fill_taken_reg[f] || need_victim);
      assign fill_keep[2*f+1] = valid_reg[f] && (fill_taken_reg[f] || need_line);
    end
  endgenerate

  // ===========================================================================
  // Fill op selection
  // ===========================================================================
  reg  [    MSHRS-1:0] touch_vec;
  reg  [    MSHRS-1:0] fill_candidate;
  reg                  select_valid_reg;
  reg  [MSHR_BITS-1:0] select_mshr_reg;
  wire                 fill_take;
  wire [    MSHRS-1:0] fill_pick;

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      touch_vec[i] = (merge_valid && (merge_mshr == i[MSHR_BITS-1:0])) ||
          (victim_dirty_valid && (victim_dirty_mshr == i[MSHR_BITS-1:0])) || copy_select[i] || super_select[i] ||
          cam_mark_vec[i] || mark_valid;
      fill_candidate[i] = complete_vec[i] && !fill_taken_reg[i] && !touch_vec[i] &&
          (!fill_want[2*i] || fill_held[2*i]) && (!fill_want[2*i+1] || fill_held[2*i+1]);
    end
  end

  reg                 request_valid_reg;
  reg [MSHR_BITS-1:0] request_mshr_reg;

  assign fill_take = fill_op_valid_reg && fill_op_ready;
  assign fill_pick = lowest(fill_candidate);
  assign fill_read_valid = request_valid_reg;
  assign fill_read_mshr = request_mshr_reg;

  // The last beat of a line that no target has written is the whole line, so
  // it is loaded as the fill op data at once and the prefetch read is skipped
  assign fill_bypass = row_valid && row_clean && !select_valid_reg && !request_valid_reg &&
      valid_reg[row_mshr] && (src_reg[row_mshr] == SRC_ISSUED) && !err_reg[row_mshr] &&
      !dirty_reg[row_mshr] && !(vic_valid_reg[row_mshr] && vic_dirty_reg[row_mshr]) &&
      !fill_taken_reg[row_mshr] && !touch_vec[row_mshr];

  always @(posedge clk) begin
    if (!rst_n) begin
      request_valid_reg <= 1'b0;
      request_mshr_reg  <= {MSHR_BITS{1'b0}};
      select_valid_reg  <= 1'b0;
      select_mshr_reg   <= {MSHR_BITS{1'b0}};
      fill_op_valid_reg <= 1'b0;
    end else begin
      if (request_valid_reg) begin
        if (fill_read_ready) begin
          request_valid_reg <= 1'b0;
        end
      end else if (!select_valid_reg && !fill_bypass && (|fill_pick)) begin
        request_valid_reg <= 1'b1;
        request_mshr_reg  <= encode(fill_pick);
      end

      if (fill_bypass) begin
        select_valid_reg <= 1'b1;
        select_mshr_reg  <= row_mshr;
      end else if (request_valid_reg && fill_read_ready) begin
        select_valid_reg <= 1'b1;
        select_mshr_reg  <= request_mshr_reg;
      end else if (fill_take || (select_valid_reg && !fill_candidate[select_mshr_reg] &&
                                 !fill_taken_reg[select_mshr_reg])) begin
        select_valid_reg <= 1'b0;
      end

      if (fill_bypass) begin
        fill_op_valid_reg <= 1'b1;
      end else if (fill_take || !select_valid_reg || !fill_candidate[select_mshr_reg]) begin
        fill_op_valid_reg <= 1'b0;
      end else if (fill_read_done) begin
        fill_op_valid_reg <= 1'b1;
      end
    end
  end

  // Fill op fields, registered
  // The fields are loaded in every cycle from the MSHR selected for the next
  // cycle, so the bank decides its take from flops. A change to a candidate
  // drops the fill op for a cycle, which hides the lag. Only a bypass can come
  // with a change, the error of its own high beat, which is folded in.
  reg  [ SET_W-1:0] fill_set_reg;
  reg  [ TAG_W-1:0] fill_tag_reg;
  reg  [PART_W-1:0] fill_partition_reg;
  reg               fill_has_way_reg;
  reg  [ WAY_W-1:0] fill_way_reg;
  reg               fill_error_reg;
  reg               fill_dirty_reg;
  reg               fill_marked_clean_reg;
  reg               fill_victim_valid_reg;
  reg  [ TAG_W-1:0] fill_victim_tag_reg;
  reg               fill_victim_dirty_reg;
  wire              row_error;

  assign row_error = err_reg[row_mshr] || (beat_resp != RESP_OKAY);

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_set_reg          <= {SET_W{1'b0}};
      fill_tag_reg          <= {TAG_W{1'b0}};
      fill_partition_reg    <= {PART_W{1'b0}};
      fill_has_way_reg      <= 1'b0;
      fill_way_reg          <= {WAY_W{1'b0}};
      fill_error_reg        <= 1'b0;
      fill_dirty_reg        <= 1'b0;
      fill_marked_clean_reg <= 1'b0;
      fill_victim_valid_reg <= 1'b0;
      fill_victim_tag_reg   <= {TAG_W{1'b0}};
      fill_victim_dirty_reg <= 1'b0;
    end else if (fill_bypass) begin
      fill_set_reg          <= key_reg[row_mshr][SET_W-1:0];
      fill_tag_reg          <= key_reg[row_mshr][KEY_W-1:SET_W];
      fill_partition_reg    <= part_reg[row_mshr];
      fill_has_way_reg      <= way_valid_reg[row_mshr];
      fill_way_reg          <= way_reg[row_mshr];
      fill_error_reg        <= row_error;
      fill_dirty_reg        <= dirty_reg[row_mshr];
      fill_marked_clean_reg <= mark_reg[row_mshr] && clean_reg[row_mshr];
      fill_victim_valid_reg <= vic_valid_reg[row_mshr];
      fill_victim_tag_reg   <= vic_tag_reg[row_mshr];
      fill_victim_dirty_reg <= vic_valid_reg[row_mshr] && vic_dirty_reg[row_mshr];
    end else begin
      fill_set_reg          <= key_reg[select_mshr_reg][SET_W-1:0];
      fill_tag_reg          <= key_reg[select_mshr_reg][KEY_W-1:SET_W];
      fill_partition_reg    <= part_reg[select_mshr_reg];
      fill_has_way_reg      <= way_valid_reg[select_mshr_reg];
      fill_way_reg          <= way_reg[select_mshr_reg];
      fill_error_reg        <= err_reg[select_mshr_reg];
      fill_dirty_reg        <= dirty_reg[select_mshr_reg];
      fill_marked_clean_reg <= mark_reg[select_mshr_reg] && clean_reg[select_mshr_reg];
      fill_victim_valid_reg <= vic_valid_reg[select_mshr_reg];
      fill_victim_tag_reg   <= vic_tag_reg[select_mshr_reg];
      fill_victim_dirty_reg <= vic_valid_reg[select_mshr_reg] && vic_dirty_reg[select_mshr_reg];
    end
  end

  assign fill_op_mshr = select_mshr_reg;
  assign fill_op_set = fill_set_reg;
  assign fill_op_tag = fill_tag_reg;
  assign fill_op_partition = fill_partition_reg;
  assign fill_op_has_way = fill_has_way_reg;
  assign fill_op_way = fill_way_reg;
  assign fill_op_error = fill_error_reg;
  assign fill_op_dirty = fill_dirty_reg;
  // A fill op taken in the marking cycle is cleaned as well
  assign fill_op_clean = fill_marked_clean_reg || (mark_valid && mark_clean);
  assign fill_op_victim_valid = fill_victim_valid_reg;
  assign fill_op_victim_tag = fill_victim_tag_reg;
  assign fill_op_victim_dirty = fill_victim_dirty_reg;

  // ===========================================================================
  // Pushes
  // ===========================================================================
  // Records that leave in the marking cycle carry the new mark with them
  assign push_mark = (push_kind == `HW_L2_PUSH_VICTIM) ? (vic_mark_reg[push_mshr] || mark_valid) :
      (push_kind == `HW_L2_PUSH_LINE) ? (mark_reg[push_mshr] || mark_valid) : 1'b0;
  assign push_source_ok = src_done[push_mshr] && !err_reg[push_mshr];

  // ===========================================================================
  // Freeing
  // ===========================================================================
  reg  [MSHRS-1:0] free_ready;
  reg  [MSHRS-1:0] done_now;
  wire [MSHRS-1:0] free_pick;

  // An MSHR with every answer handed on and nothing left to push frees in the
  // cycle of its fill completion, to keep the miss turnaround within budget
  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      done_now[i] = fill_done_valid && (fill_done_mshr == i[MSHR_BITS-1:0]);
      free_ready[i] = valid_reg[i] && (fill_ended_reg[i] || done_now[i]) && !outstanding[i] &&
          (!vic_valid_reg[i] || (done_now[i] && !vic_dirty_reg[i])) &&
          !fill_held[2*i] && !fill_held[2*i+1] &&
          !(select_valid_reg && (select_mshr_reg == i[MSHR_BITS-1:0]));
    end
  end

  assign free_pick = lowest(free_ready);

  // ===========================================================================
  // State update
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= {MSHRS{1'b0}};
      way_valid_reg  <= {MSHRS{1'b0}};
      vic_valid_reg  <= {MSHRS{1'b0}};
      vic_dirty_reg  <= {MSHRS{1'b0}};
      vic_mark_reg   <= {MSHRS{1'b0}};
      vic_clean_reg  <= {MSHRS{1'b0}};
      dirty_reg      <= {MSHRS{1'b0}};
      mark_reg       <= {MSHRS{1'b0}};
      clean_reg      <= {MSHRS{1'b0}};
      no_source_reg  <= {MSHRS{1'b0}};
      port_wait_reg  <= {MSHRS{1'b0}};
      err_reg        <= {MSHRS{1'b0}};
      fill_taken_reg <= {MSHRS{1'b0}};
      fill_ended_reg <= {MSHRS{1'b0}};
      for (i = 0; i < MSHRS; i = i + 1) begin
        src_reg[i]   <= SRC_COMPLETE;
        newer_reg[i] <= {MSHRS{1'b0}};
      end
    end else begin
      for (i = 0; i < MSHRS; i = i + 1) begin
        // Sources
        case (src_reg[i])
          SRC_MEM_WB: begin
            if (!entry_live[wait_entry_reg[i]]) begin
              src_reg[i] <= SRC_READ;
            end
          end
          SRC_READ: begin
            if (rd_issue_valid && (rd_issue_mshr == i[MSHR_BITS-1:0])) begin
              src_reg[i]       <= SRC_ISSUED;
              port_wait_reg[i] <= 1'b0;
            end
          end
          SRC_ISSUED: begin
            if (beat_valid && beat_high && (beat_mshr == i[MSHR_BITS-1:0])) begin
              src_reg[i] <= SRC_COMPLETE;
            end
          end
          SRC_WBB_COPY: begin
            if (copy_grant && (copy_mshr_reg == i[MSHR_BITS-1:0])) begin
              src_reg[i]       <= SRC_DATA;
              port_wait_reg[i] <= 1'b0;
            end
          end
          SRC_DATA: begin
            if (src_done[i]) begin
              src_reg[i] <= SRC_COMPLETE;
            end
          end
          default: begin
          end
        endcase
        if (beat_valid && (beat_mshr == i[MSHR_BITS-1:0]) && (beat_resp != RESP_OKAY) && !err_reg[i]) begin
          err_reg[i]      <= 1'b1;
          err_resp_reg[i] <= beat_resp;
        end

        if (resolve_valid && resolve_pick[i]) begin
          if (|resolve_newest) begin
            src_reg[i]       <= SRC_REMATCH;
            wait_mshr_reg[i] <= encode(resolve_newest);
          end else if (no_source_reg[i]) begin
            src_reg[i]       <= SRC_COMPLETE;
            port_wait_reg[i] <= 1'b0;
          end else if (resolve_hit && resolve_full) begin
            src_reg[i]        <= SRC_WBB_COPY;
            wait_entry_reg[i] <= resolve_entry;
          end else if (resolve_hit) begin
            src_reg[i]        <= SRC_MEM_WB;
            wait_entry_reg[i] <= resolve_entry;
          end else begin
            src_reg[i] <= SRC_READ;
          end
        end

        // Merges and victim updates
        if (merge_valid && merge_write && (merge_mshr == i[MSHR_BITS-1:0])) begin
          dirty_reg[i] <= 1'b1;
        end
        if (victim_dirty_valid && (victim_dirty_mshr == i[MSHR_BITS-1:0])) begin
          vic_dirty_reg[i] <= 1'b1;
        end

        // Walker marks
        if (cam_mark_vec[i]) begin
          mark_reg[i]      <= 1'b1;
          clean_reg[i]     <= clean_reg[i] || cam_mark_clean;
          vic_mark_reg[i]  <= vic_mark_reg[i] || vic_valid_reg[i];
          vic_clean_reg[i] <= vic_clean_reg[i] || (vic_valid_reg[i] && cam_mark_clean);
        end
        if (mark_valid) begin
          if (vic_valid_reg[i]) begin
            vic_mark_reg[i]  <= 1'b1;
            vic_clean_reg[i] <= vic_clean_reg[i] || mark_clean;
          end
          if (active_vec[i] && dirty_reg[i]) begin
            mark_reg[i]  <= 1'b1;
            clean_reg[i] <= clean_reg[i] || mark_clean;
          end
        end

        // Victim copy cancels the old record
        if (copy_select[i]) begin
          vic_valid_reg[i] <= 1'b0;
        end

        // Supersede hands the record on
        if (super_select[i]) begin
          way_valid_reg[i] <= 1'b0;
          vic_valid_reg[i] <= 1'b0;
        end

        // Victim leaves with its push
        if (push_valid && (push_kind == `HW_L2_PUSH_VICTIM) && (push_mshr == i[MSHR_BITS-1:0])) begin
          vic_valid_reg[i] <= 1'b0;
        end

        // Fill
        if (fill_take && (select_mshr_reg == i[MSHR_BITS-1:0])) begin
          fill_taken_reg[i] <= 1'b1;
        end
        if (fill_done_valid && (fill_done_mshr == i[MSHR_BITS-1:0])) begin
          fill_ended_reg[i] <= 1'b1;
          // A dirty victim stays recorded until its push
          vic_valid_reg[i]  <= vic_valid_reg[i] && vic_dirty_reg[i];
        end

        // Free
        if (free_pick[i]) begin
          valid_reg[i]    <= 1'b0;
          mark_reg[i]     <= 1'b0;
          vic_mark_reg[i] <= 1'b0;
        end

        // Same-line order among MSHRs
        for (j = 0; j < MSHRS; j = j + 1) begin
          if (alloc_select[j] && alloc_same_line[i] && (i != j)) begin
            newer_reg[i][j] <= 1'b1;
          end
          if (free_pick[j]) begin
            newer_reg[i][j] <= 1'b0;
          end
        end

        // Allocation
        if (alloc_select[i]) begin
          valid_reg[i]      <= 1'b1;
          way_valid_reg[i]  <= !alloc_bypass;
          fill_taken_reg[i] <= 1'b0;
          fill_ended_reg[i] <= 1'b0;
          err_reg[i]        <= 1'b0;
          newer_reg[i]      <= {MSHRS{1'b0}};
          dirty_reg[i]      <= alloc_write || (alloc_copy && vic_dirty_reg[alloc_copy_mshr]);
          mark_reg[i]       <= alloc_copy && copy_mark;
          clean_reg[i]      <= alloc_copy && copy_clean;
          no_source_reg[i]  <= alloc_write && (alloc_bypass || (&alloc_wstrb));
          if (alloc_source == `HW_L2_SRC_VICTIM_COPY) begin
            src_reg[i]       <= SRC_DATA;
            port_wait_reg[i] <= 1'b0;
          end else if (alloc_source == `HW_L2_SRC_WRITE_DATA) begin
            src_reg[i]       <= SRC_COMPLETE;
            port_wait_reg[i] <= 1'b0;
          end else begin
            src_reg[i]       <= SRC_RESOLVE;
            port_wait_reg[i] <= 1'b1;
          end
          if (super_hands_victim) begin
            vic_valid_reg[i] <= 1'b1;
            vic_dirty_reg[i] <= vic_dirty_reg[super_index];
            vic_mark_reg[i]  <= super_mark;
            vic_clean_reg[i] <= super_clean;
          end else begin
            vic_valid_reg[i] <= alloc_victim_valid;
            vic_dirty_reg[i] <= alloc_victim_dirty;
            vic_mark_reg[i]  <= 1'b0;
            vic_clean_reg[i] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (alloc_select[i]) begin
        key_reg[i] <= alloc_key;
        part_reg[i] <= alloc_partition;
        way_reg[i] <= alloc_way;
        vic_tag_reg[i] <= super_hands_victim ? vic_tag_reg[super_index] : alloc_victim_tag;
      end
    end
  end

  // ===========================================================================
  // Admission outputs
  // ===========================================================================
  wire [MSHRS-1:0] next_candidates;
  reg [NUM_PARTITIONS-1:0] port_waiting_next;
  reg [MSHRS-1:0] partition_bits;
  reg [NUM_PARTITIONS*WAIT_W-1:0] wait_count_next;
  reg [WAIT_W-1:0] unallocated;
  reg nearly_full;

  localparam [WAIT_W-1:0] WAIT_ONE = 1;
  localparam integer HEADROOM_COUNT = MSHRS / 4;
  localparam [WAIT_W-1:0] HEADROOM = HEADROOM_COUNT[WAIT_W-1:0];

  assign next_candidates = (~valid_reg | free_pick) & ~alloc_select;

  always @* begin
    unallocated = {WAIT_W{1'b0}};
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (!valid_reg[i]) unallocated = unallocated + WAIT_ONE;
    end
    nearly_full = (unallocated < HEADROOM);
  end

  // Two waiting MSHRs hold a partition in the bank. The share hold keeps
  // the last free MSHRs for the partitions furthest behind their share.
  always @* begin
    for (j = 0; j < NUM_PARTITIONS; j = j + 1) begin
      for (i = 0; i < MSHRS; i = i + 1) begin
        partition_bits[i] = valid_reg[i] && port_wait_reg[i] && (part_reg[i] == j[PART_W-1:0]);
      end
      wait_count_next[j*WAIT_W+:WAIT_W] = {WAIT_W{1'b0}};
      for (i = 0; i < MSHRS; i = i + 1) begin
        wait_count_next[j*WAIT_W+:WAIT_W] = wait_count_next[j*WAIT_W+:WAIT_W] +
            {{(WAIT_W - 1) {1'b0}}, partition_bits[i]};
      end
      port_waiting_next[j] = |(partition_bits & (partition_bits -{{(MSHRS - 1) {1'b0}}, 1'b1})) ||
          (nearly_full && share_hold[j]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg     <= 1'b0;
      free_partition_reg <= {PART_W{1'b0}};
      free_mshr_reg      <= {MSHR_BITS{1'b0}};
      next_valid_reg     <= 1'b0;
      next_mshr_reg      <= {MSHR_BITS{1'b0}};
      port_waiting_reg   <= {NUM_PARTITIONS{1'b0}};
      wait_count_reg     <= {(NUM_PARTITIONS * WAIT_W) {1'b0}};
      wake_valid_reg     <= 1'b0;
      wake_partition_reg <= {PART_W{1'b0}};
      release_valid_reg  <= 1'b0;
      release_mshr_reg   <= {MSHR_BITS{1'b0}};
    end else begin
      free_valid_reg     <= |free_pick;
      free_partition_reg <= part_reg[encode(free_pick)];
      free_mshr_reg      <= encode(free_pick);
      next_valid_reg     <= |next_candidates;
      next_mshr_reg      <= encode(lowest(next_candidates));
      port_waiting_reg   <= port_waiting_next;
      wait_count_reg     <= wait_count_next;
      wake_valid_reg     <= beat_valid && beat_high;
      wake_partition_reg <= part_reg[beat_mshr];
      release_valid_reg  <= fill_done_valid;
      release_mshr_reg   <= fill_done_mshr;
    end
  end

  // ===========================================================================
  // Completion marks
  // ===========================================================================
  assign mark_busy = |((vic_mark_reg & vic_valid_reg & valid_reg) |
                       (mark_reg & dirty_reg & active_vec));

endmodule
