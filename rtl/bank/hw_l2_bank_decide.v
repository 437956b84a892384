// =============================================================================
// hw_l2_bank_decide.v : lookup outcome and per-op actions
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_bank_decide #(
    parameter integer NUM_WAYS = 16,
    parameter integer WAY_W    = $clog2(NUM_WAYS),
    parameter integer INDEX_W  = `HW_L2_M_INDEX_W
) (
    // Op
    input  wire                      is_lookup,
    input  wire                      is_fill,
    input  wire                      is_walk,
    input  wire [   `HW_L2_OP_W-1:0] code,
    input  wire                      grant,
    input  wire                      mask_empty,
    input  wire                      write_full,
    // Tag compare
    input  wire                      hit_valid,
    input  wire                      hit_pending,
    input  wire [         WAY_W-1:0] hit_way,
    input  wire                      hit_dirty,
    input  wire                      hit_in_mask,
    // Miss unit compare
    input  wire                      live_valid,
    input  wire [       INDEX_W-1:0] live_mshr,
    input  wire                      live_free,
    input  wire                      noinstall_valid,
    input  wire [       INDEX_W-1:0] noinstall_mshr,
    input  wire                      noinstall_free,
    input  wire                      victim_valid,
    input  wire [         WAY_W-1:0] victim_way,
    input  wire                      wbb_valid,
    input  wire [       INDEX_W-1:0] wbb_entry,
    input  wire                      wbb_full,
    input  wire                      wbb_granted,
    // Replacement choice
    input  wire                      choice_found,
    input  wire [         WAY_W-1:0] choice_way,
    input  wire [`HW_L2_STATE_W-1:0] choice_state,
    // Fill
    input  wire                      fill_has_way,
    input  wire                      fill_install,
    input  wire                      fill_dirty,
    input  wire                      fill_clean,
    input  wire                      fill_victim_push,
    // Walker
    input  wire                      walk_handle,
    input  wire [         WAY_W-1:0] walk_way,
    input  wire                      walk_push,
    input  wire                      walk_clean_only,
    input  wire                      walk_granted,
    // Outcome
    output reg                       out_valid,
    output reg  [  `HW_L2_OUT_W-1:0] out_code,
    output reg  [       INDEX_W-1:0] out_index,
    output reg                       count_valid,
    output reg                       count_miss,
    // Miss unit messages
    output reg                       alloc_valid,
    output reg                       alloc_bypass,
    output reg                       alloc_supersede,
    output reg                       alloc_victim,
    output reg  [  `HW_L2_SRC_W-1:0] alloc_source,
    output reg                       merge_valid,
    output reg  [       INDEX_W-1:0] merge_mshr,
    output reg                       victim_dirty_valid,
    output reg                       wbb_wait_valid,
    output reg                       wbb_wait_retry,
    output reg                       cancel,
    // Array writes
    output reg                       tag_write,
    output reg  [         WAY_W-1:0] tag_way,
    output reg  [`HW_L2_STATE_W-1:0] tag_state,
    output reg                       tag_new_line,
    output reg                       rrpv_hit,
    output reg                       rrpv_alloc,
    output reg                       merge_write,
    output reg  [         WAY_W-1:0] merge_way,
    // Responses
    output reg                       rsp_valid,
    output reg                       rsp_forward,
    output reg                       rsp_read,
    output reg                       release_none,
    // Pushes and ends
    output reg                       line_push,
    output reg                       victim_push,
    output reg                       walk_push_out,
    output reg                       around_push,
    output reg                       fill_done,
    output reg                       walk_done
);

  // First place that holds the line
  localparam [2:0] FOUND_WAY = 3'd0;
  localparam [2:0] FOUND_PENDING = 3'd1;
  localparam [2:0] FOUND_VICTIM = 3'd2;
  localparam [2:0] FOUND_NOINSTALL = 3'd3;
  localparam [2:0] FOUND_WBB = 3'd4;
  localparam [2:0] FOUND_NOWHERE = 3'd5;

  reg [2:0] found;

  always @* begin
    if (hit_valid) begin
      found = FOUND_WAY;
    end else if (hit_pending) begin
      found = FOUND_PENDING;
    end else if (victim_valid) begin
      found = FOUND_VICTIM;
    end else if (noinstall_valid) begin
      found = FOUND_NOINSTALL;
    end else if (wbb_valid) begin
      found = FOUND_WBB;
    end else begin
      found = FOUND_NOWHERE;
    end
  end

  wire is_read = (code == `HW_L2_OP_READ);
  wire is_write = (code == `HW_L2_OP_WRITE);
  wire is_move_read = (code == `HW_L2_OP_MOVE_READ);
  wire is_move_write = (code == `HW_L2_OP_MOVE_WRITE);
  wire first_pass = is_read || is_write;
  wire any_write = is_write || is_move_write;

  always @* begin
    out_valid          = 1'b0;
    out_code           = `HW_L2_OUT_RETRY;
    out_index          = {INDEX_W{1'b0}};
    count_valid        = 1'b0;
    count_miss         = 1'b0;
    alloc_valid        = 1'b0;
    alloc_bypass       = 1'b0;
    alloc_supersede    = 1'b0;
    alloc_victim       = 1'b0;
    alloc_source       = `HW_L2_SRC_RESOLVE;
    merge_valid        = 1'b0;
    merge_mshr         = live_mshr;
    victim_dirty_valid = 1'b0;
    wbb_wait_valid     = 1'b0;
    wbb_wait_retry     = 1'b0;
    cancel             = 1'b0;
    tag_write          = 1'b0;
    tag_way            = hit_way;
    tag_state          = `HW_L2_STATE_DIRTY;
    tag_new_line       = 1'b0;
    rrpv_hit           = 1'b0;
    rrpv_alloc         = 1'b0;
    merge_write        = 1'b0;
    merge_way          = hit_way;
    rsp_valid          = 1'b0;
    rsp_forward        = 1'b0;
    rsp_read           = 1'b0;
    release_none       = 1'b0;
    line_push          = 1'b0;
    victim_push        = 1'b0;
    walk_push_out      = 1'b0;
    around_push        = 1'b0;
    fill_done          = 1'b0;
    walk_done          = 1'b0;

    // =========================================================================
    // Lookups and released data movements
    // =========================================================================
    if (is_lookup) begin
      out_valid = 1'b1;
      cancel    = is_move_write && wbb_granted;

      case (found)
        FOUND_WAY: begin
          out_code    = first_pass ? `HW_L2_OUT_HIT : `HW_L2_OUT_DONE;
          rsp_valid   = 1'b1;
          rsp_read    = !any_write;
          merge_write = any_write;
          tag_write   = any_write && !hit_dirty;
          rrpv_hit    = first_pass && hit_in_mask;
        end

        FOUND_PENDING: begin
          merge_valid = live_valid && live_free;
          merge_mshr  = live_mshr;
          out_code    = merge_valid ? `HW_L2_OUT_MERGE : `HW_L2_OUT_WAIT_MSHR;
          out_index   = live_mshr;
          rrpv_hit    = first_pass && hit_in_mask;
        end

        default: begin
          if (first_pass) begin
            // Miss
            if (grant) begin
              out_code = `HW_L2_OUT_ALLOC;
              alloc_valid = 1'b1;
              alloc_bypass = mask_empty || !choice_found;
              alloc_supersede = !alloc_bypass && (choice_state == `HW_L2_STATE_PENDING);
              alloc_victim    = !alloc_bypass && ((choice_state == `HW_L2_STATE_CLEAN) ||
                                                  (choice_state == `HW_L2_STATE_DIRTY));
              if (found == FOUND_VICTIM) begin
                alloc_source = `HW_L2_SRC_VICTIM_COPY;
              end else if (found == FOUND_NOINSTALL) begin
                alloc_source = `HW_L2_SRC_RESOLVE;
              end else if (is_write && (write_full || alloc_bypass)) begin
                alloc_source = `HW_L2_SRC_WRITE_DATA;
              end
              tag_write    = !alloc_bypass;
              tag_way      = choice_way;
              tag_state    = `HW_L2_STATE_PENDING;
              tag_new_line = 1'b1;
              rrpv_alloc   = !alloc_bypass;
            end else begin
              out_code = `HW_L2_OUT_RETRY;
            end
          end else if (found == FOUND_VICTIM) begin
            // Data slot of a pending way's victim
            out_code           = `HW_L2_OUT_DONE;
            rsp_valid          = 1'b1;
            rsp_read           = is_move_read;
            merge_write        = is_move_write;
            merge_way          = victim_way;
            victim_dirty_valid = is_move_write;
          end else if (found == FOUND_NOINSTALL) begin
            merge_valid = is_move_write && noinstall_free;
            merge_mshr  = noinstall_mshr;
            out_code    = merge_valid ? `HW_L2_OUT_MERGE : `HW_L2_OUT_WAIT_MSHR;
            out_index   = noinstall_mshr;
          end else if (found == FOUND_WBB) begin
            if (is_move_read && wbb_full) begin
              out_code    = `HW_L2_OUT_DONE;
              rsp_valid   = 1'b1;
              rsp_forward = 1'b1;
            end else begin
              out_code       = `HW_L2_OUT_WAIT_WBB;
              out_index      = wbb_entry;
              wbb_wait_valid = 1'b1;
            end
          end else if (is_move_read) begin
            // Bypass fetch
            if (grant) begin
              out_code     = `HW_L2_OUT_ALLOC;
              alloc_valid  = 1'b1;
              alloc_bypass = 1'b1;
            end else begin
              out_code = `HW_L2_OUT_RETRY;
            end
          end else if (wbb_granted) begin
            // Write-around
            out_code    = `HW_L2_OUT_DONE;
            rsp_valid   = 1'b1;
            around_push = 1'b1;
            cancel      = 1'b0;
          end else begin
            out_code       = `HW_L2_OUT_RETRY_WBB;
            wbb_wait_valid = 1'b1;
            wbb_wait_retry = 1'b1;
          end
        end
      endcase

      count_valid  = first_pass && (out_code != `HW_L2_OUT_RETRY);
      count_miss   = (out_code == `HW_L2_OUT_ALLOC);
      release_none = !rsp_valid;
    end

    // =========================================================================
    // Fills
    // =========================================================================
    if (is_fill) begin
      fill_done = 1'b1;
      tag_write = fill_has_way;
      tag_way = hit_way;
      tag_state    = !fill_install ? `HW_L2_STATE_INVALID :
          (fill_dirty && !fill_clean) ? `HW_L2_STATE_DIRTY : `HW_L2_STATE_CLEAN;
      tag_new_line = fill_install;
      line_push = fill_dirty && (!fill_install || fill_clean);
      cancel = fill_dirty && !line_push;
      victim_push = fill_victim_push;
    end

    // =========================================================================
    // Walker set ops
    // =========================================================================
    if (is_walk) begin
      walk_done     = 1'b1;
      tag_write     = walk_handle;
      tag_way       = walk_way;
      tag_state     = walk_clean_only ? `HW_L2_STATE_CLEAN : `HW_L2_STATE_INVALID;
      walk_push_out = walk_push;
      cancel        = walk_granted && !walk_push;
    end
  end

endmodule
