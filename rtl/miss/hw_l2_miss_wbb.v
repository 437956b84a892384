// =============================================================================
// hw_l2_miss_wbb.v : write-back buffer entries, reservations and drain
// =============================================================================
`include "hw_l2_defs.vh"

module hw_l2_miss_wbb #(
    parameter integer MSHRS          = 16,
    parameter integer ENTRIES        = 16,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer KEY_W          = 32,
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer MSHR_BITS      = $clog2(MSHRS),
    parameter integer ENTRY_BITS     = $clog2(ENTRIES)
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // CAM port, cycle 4 in, cycle 5 out
    input  wire                               cam_valid,
    input  wire [                  KEY_W-1:0] cam_key,
    input  wire [                 PART_W-1:0] cam_partition,
    input  wire                               cam_need,
    input  wire                               cam_walker,
    output reg                                cam_hit_reg,
    output reg  [             ENTRY_BITS-1:0] cam_entry_reg,
    output reg                                cam_full_reg,
    output reg                                cam_granted_reg,
    // Resolve port, combinational
    input  wire [                  KEY_W-1:0] resolve_key,
    output wire                               resolve_hit,
    output wire [             ENTRY_BITS-1:0] resolve_entry,
    output wire                               resolve_full,
    output wire [                ENTRIES-1:0] entry_live,
    // Fill reservations
    input  wire [                2*MSHRS-1:0] fill_want,
    input  wire [                2*MSHRS-1:0] fill_keep,
    input  wire [           MSHRS*PART_W-1:0] mshr_partition,
    input  wire [       2*NUM_PARTITIONS-1:0] share_owed,
    output wire [                2*MSHRS-1:0] fill_held,
    // Pushes
    input  wire                               push_valid,
    input  wire [          `HW_L2_PUSH_W-1:0] push_kind,
    input  wire [              MSHR_BITS-1:0] push_mshr,
    input  wire [                  KEY_W-1:0] push_key,
    input  wire [                 PART_W-1:0] push_partition,
    input  wire [        `HW_L2_S_DATA_W-1:0] push_data,
    input  wire [        `HW_L2_S_STRB_W-1:0] push_strb,
    input  wire [        `HW_L2_POISON_W-1:0] push_poison,
    input  wire                               push_mark,
    input  wire [        `HW_L2_S_STRB_W-1:0] line_strb,
    input  wire [        `HW_L2_POISON_W-1:0] line_poison,
    input  wire [        `HW_L2_S_DATA_W-1:0] line_data,
    input  wire [                        1:0] cancel,
    input  wire                               fill_done_valid,
    input  wire [              MSHR_BITS-1:0] fill_done_mshr,
    // Memory port
    input  wire                               issue_valid,
    input  wire [             ENTRY_BITS-1:0] issue_entry,
    input  wire                               done_valid,
    input  wire [             ENTRY_BITS-1:0] done_entry,
    output wire [                ENTRIES-1:0] wr_pending,
    output wire [         ENTRIES*PART_W-1:0] wr_partition,
    output wire [ENTRIES*`HW_L2_CHARGE_W-1:0] wr_charge,
    output wire [          ENTRIES*KEY_W-1:0] wr_key,
    output wire [                ENTRIES-1:0] wr_forced,
    output wire                               wr_force,
    output wire [             ENTRY_BITS-1:0] wr_force_entry,
    input  wire                               wdat_req_valid,
    output wire                               wdat_req_ready,
    input  wire [             ENTRY_BITS-1:0] wdat_req_entry,
    output wire                               wdat_valid_reg,
    output wire [        `HW_L2_S_DATA_W-1:0] wdat_data,
    output wire [        `HW_L2_S_STRB_W-1:0] wdat_strb_reg,
    // Forwarding and copies
    input  wire                               forward_valid,
    input  wire [             ENTRY_BITS-1:0] forward_entry,
    output wire [        `HW_L2_S_DATA_W-1:0] forward_data,
    output wire [        `HW_L2_POISON_W-1:0] forward_poison_reg,
    input  wire                               copy_req_valid,
    input  wire [             ENTRY_BITS-1:0] copy_req_entry,
    output wire                               copy_req_ready,
    output wire [        `HW_L2_S_DATA_W-1:0] copy_data,
    output wire [        `HW_L2_POISON_W-1:0] copy_poison_reg,
    input  wire [                ENTRIES-1:0] copy_block,
    // Waits and forcing
    input  wire                               wait_valid,
    input  wire                               wait_retry,
    input  wire [             ENTRY_BITS-1:0] wait_entry,
    input  wire [                 PART_W-1:0] wait_partition,
    input  wire [                ENTRIES-1:0] mem_wait,
    input  wire [         ENTRIES*PART_W-1:0] mem_wait_partition,
    // Marks
    input  wire                               mark_valid,
    output wire                               mark_busy,
    // Admission
    output reg                                wbb_free_reg,
    output reg                                release_valid_reg,
    output reg  [             ENTRY_BITS-1:0] release_entry_reg
);

  // ===========================================================================
  // Entry states
  // ===========================================================================
  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_RES_CAM = 3'd1;
  localparam [2:0] ST_RES_FILL = 3'd2;
  localparam [2:0] ST_RES_DRAIN = 3'd3;
  localparam [2:0] ST_VALID = 3'd4;
  localparam [2:0] ST_ISSUED = 3'd5;
  localparam [2:0] ST_COOL = 3'd6;

  localparam [1:0] DRAIN_IDLE = 2'd0;
  localparam [1:0] DRAIN_FORCE = 2'd1;
  localparam [1:0] DRAIN_HOLD = 2'd2;

  localparam [1:0] WAITER_FILL = 2'd0;
  localparam [1:0] WAITER_WALK = 2'd1;
  localparam [1:0] WAITER_AROUND = 2'd2;

  localparam integer CHARGE_W = `HW_L2_CHARGE_W;

  integer                i;
  integer                j;

  reg     [         2:0] state_reg      [0:ENTRIES-1];
  reg     [   KEY_W-1:0] key_reg        [0:ENTRIES-1];
  reg     [  PART_W-1:0] part_reg       [0:ENTRIES-1];
  reg     [CHARGE_W-1:0] charge_reg     [0:ENTRIES-1];
  reg     [ MSHR_BITS:0] owner_reg      [0:ENTRIES-1];
  reg     [ ENTRIES-1:0] block_reg      [0:ENTRIES-1];
  reg     [ ENTRIES-1:0] older_reg      [0:ENTRIES-1];
  reg     [ ENTRIES-1:0] mark_reg;
  reg     [ ENTRIES-1:0] full_reg;
  reg     [ ENTRIES-1:0] wait_force_reg;

  // ===========================================================================
  // Entry views
  // ===========================================================================
  reg     [ ENTRIES-1:0] free_vec;
  reg     [ ENTRIES-1:0] live_vec;
  reg     [ ENTRIES-1:0] res_cam_vec;
  reg     [ ENTRIES-1:0] pending_vec;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      free_vec[i]    = (state_reg[i] == ST_FREE) && !copy_block[i];
      live_vec[i]    = (state_reg[i] == ST_VALID) || (state_reg[i] == ST_ISSUED);
      res_cam_vec[i] = (state_reg[i] == ST_RES_CAM);
      pending_vec[i] = (state_reg[i] == ST_VALID) && (block_reg[i] == {ENTRIES{1'b0}});
    end
  end

  assign entry_live = live_vec;
  assign wr_pending = pending_vec;

  // Oldest requester by push order
  function [ENTRIES-1:0] oldest;
    input [ENTRIES-1:0] request;
    input [ENTRIES*ENTRIES-1:0] older_flat;
    integer k;
    begin
      for (k = 0; k < ENTRIES; k = k + 1) begin
        oldest[k] = request[k] && ((request & older_flat[k*ENTRIES+:ENTRIES]) == {ENTRIES{1'b0}});
      end
    end
  endfunction

  function [ENTRY_BITS-1:0] encode;
    input [ENTRIES-1:0] onehot;
    integer k;
    begin
      encode = {ENTRY_BITS{1'b0}};
      for (k = 0; k < ENTRIES; k = k + 1) begin
        if (onehot[k]) begin
          encode = encode | k[ENTRY_BITS-1:0];
        end
      end
    end
  endfunction

  function [MSHR_BITS-1:0] encode_mshr;
    input [MSHRS-1:0] onehot;
    integer k;
    begin
      encode_mshr = {MSHR_BITS{1'b0}};
      for (k = 0; k < MSHRS; k = k + 1) begin
        if (onehot[k]) begin
          encode_mshr = encode_mshr | k[MSHR_BITS-1:0];
        end
      end
    end
  endfunction

  function [ENTRIES-1:0] highest;
    input [ENTRIES-1:0] request;
    integer k;
    reg found;
    begin
      highest = {ENTRIES{1'b0}};
      found   = 1'b0;
      for (k = ENTRIES - 1; k >= 0; k = k - 1) begin
        if (request[k] && !found) begin
          highest[k] = 1'b1;
          found      = 1'b1;
        end
      end
    end
  endfunction

  function [ENTRIES-1:0] lowest;
    input [ENTRIES-1:0] request;
    begin
      lowest = request & ~(request -{{(ENTRIES - 1) {1'b0}}, 1'b1});
    end
  endfunction

  reg [ENTRIES*ENTRIES-1:0] older_flat;
  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      older_flat[i*ENTRIES+:ENTRIES] = older_reg[i];
    end
  end

  // ===========================================================================
  // Line compares
  // ===========================================================================
  reg [ENTRIES-1:0] cam_match;
  reg [ENTRIES-1:0] resolve_match;
  reg [ENTRIES-1:0] push_match;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      cam_match[i]     = live_vec[i] && (key_reg[i] == cam_key);
      resolve_match[i] = live_vec[i] && (key_reg[i] == resolve_key);
      push_match[i]    = live_vec[i] && (key_reg[i] == push_key);
    end
  end

  // The newest entry of a line is the one that no other entry of the line
  // names as older, which is the one pushed last
  function [ENTRIES-1:0] newest_of;
    input [ENTRIES-1:0] match;
    input [ENTRIES*ENTRIES-1:0] block_flat;
    integer k;
    integer l;
    begin
      for (k = 0; k < ENTRIES; k = k + 1) begin
        newest_of[k] = match[k];
        for (l = 0; l < ENTRIES; l = l + 1) begin
          if (match[l] && block_flat[l*ENTRIES+k]) begin
            newest_of[k] = 1'b0;
          end
        end
      end
    end
  endfunction

  reg [ENTRIES*ENTRIES-1:0] block_flat;
  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      block_flat[i*ENTRIES+:ENTRIES] = block_reg[i];
    end
  end

  wire [ENTRIES-1:0] cam_newest;
  wire [ENTRIES-1:0] resolve_newest;
  wire [ENTRY_BITS-1:0] cam_newest_index;

  assign cam_newest       = newest_of(cam_match, block_flat);
  assign resolve_newest   = newest_of(resolve_match, block_flat);
  assign cam_newest_index = encode(cam_newest);
  assign resolve_hit      = |resolve_match;
  assign resolve_entry    = encode(resolve_newest);
  assign resolve_full     = full_reg[resolve_entry];

  // ===========================================================================
  // Drain state
  // ===========================================================================
  reg  [           1:0] drain_state_reg;
  reg  [           1:0] drain_kind_reg;
  reg  [ENTRY_BITS-1:0] drain_entry_reg;
  reg  [    PART_W-1:0] drain_part_reg;
  reg  [ MSHR_BITS-1:0] drain_mshr_reg;
  wire                  pick_valid_reg;
  wire [           1:0] pick_kind_reg;
  wire [    PART_W-1:0] pick_part_reg;
  wire [ MSHR_BITS-1:0] pick_mshr_reg;
  reg  [           1:0] drain_turn_reg;
  reg                   walk_wait_reg;
  reg                   around_wait_reg;
  reg  [    PART_W-1:0] around_part_reg;

  // ===========================================================================
  // CAM reservation
  // ===========================================================================
  wire [   ENTRIES-1:0] cam_free_pick;
  wire                  cam_drain_take;
  wire                  cam_grant;
  wire [ENTRY_BITS-1:0] cam_grant_entry;

  assign cam_free_pick = lowest(free_vec);
  assign cam_drain_take = cam_valid && cam_need && (drain_state_reg == DRAIN_HOLD) &&
      (state_reg[drain_entry_reg] == ST_RES_DRAIN) &&
      (((drain_kind_reg == WAITER_WALK) && cam_walker) ||
       ((drain_kind_reg == WAITER_AROUND) && !cam_walker && (cam_partition == drain_part_reg)));
  assign cam_grant = cam_valid && cam_need && (cam_drain_take || (|cam_free_pick));
  assign cam_grant_entry = cam_drain_take ? drain_entry_reg : encode(cam_free_pick);

  always @(posedge clk) begin
    if (!rst_n) begin
      cam_hit_reg     <= 1'b0;
      cam_entry_reg   <= {ENTRY_BITS{1'b0}};
      cam_full_reg    <= 1'b0;
      cam_granted_reg <= 1'b0;
    end else begin
      cam_hit_reg     <= cam_valid && (|cam_match);
      cam_entry_reg   <= cam_newest_index;
      cam_full_reg    <= full_reg[cam_newest_index];
      cam_granted_reg <= cam_grant;
    end
  end

  // ===========================================================================
  // Fill reservation
  // ===========================================================================
  // Fill index k is MSHR k/2, bit 0 of k selecting the line entry over the
  // victim entry.
  //
  // A fill is granted every entry it wants in one cycle or none, and returns
  // what it holds when it comes to want one more, so no fill holds an entry
  // while it waits for another. Every reservation then ends in a push or a
  // cancel without waiting, and the drain keeps the entries it frees for one
  // fill until that fill has all it wants (at most two, fewer than the
  // specification's smallest WBB), so no wait for entries can close a cycle.
  reg [2*MSHRS-1:0] held_vec;
  always @* begin
    held_vec = {2 * MSHRS{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (state_reg[i] == ST_RES_FILL) begin
        held_vec[owner_reg[i]] = 1'b1;
      end
    end
  end
  assign fill_held = held_vec;

  wire [2*MSHRS-1:0] fill_request;
  reg  [  MSHRS-1:0] fill_eligible;
  reg  [  MSHRS-1:0] fill_two;
  reg  [  MSHRS-1:0] fill_partial;

  assign fill_request = fill_want & ~held_vec;

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      fill_eligible[i] = (fill_want[2*i] || fill_want[2*i+1]) && !held_vec[2*i] && !held_vec[2*i+1];
      fill_two[i] = fill_want[2*i] && fill_want[2*i+1];
      fill_partial[i]  = (fill_request[2*i] || fill_request[2*i+1]) && (held_vec[2*i] || held_vec[2*i+1]);
    end
  end

  // Free entries left after the CAM grant
  wire [ENTRIES-1:0] fill_free_vec;
  wire [ENTRIES-1:0] free_first;
  wire [ENTRIES-1:0] free_second;
  wire               free_one;
  wire               free_two;

  assign fill_free_vec = free_vec & ~(cam_grant && !cam_drain_take ? cam_free_pick : {ENTRIES{1'b0}});
  assign free_first = lowest(fill_free_vec);
  assign free_second = lowest(fill_free_vec & ~free_first);
  assign free_one = |free_first;
  assign free_two = |free_second;

  // Entries the drain holds for its fill
  reg  [ENTRIES-1:0] drain_res_vec;
  wire [ENTRIES-1:0] drain_first;
  wire [ENTRIES-1:0] drain_rest;
  wire [ENTRIES-1:0] drain_second;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      drain_res_vec[i] = (state_reg[i] == ST_RES_DRAIN);
    end
  end

  assign drain_first  = lowest(drain_res_vec);
  assign drain_rest   = drain_res_vec & ~drain_first;
  assign drain_second = lowest(drain_rest);

  // Fills of partitions owed one line, and two, by the share unit
  localparam integer OWED_WAIT_CYCLES = 16;
  localparam integer OWED_WAIT_W = $clog2(OWED_WAIT_CYCLES + 1);

  reg [      MSHRS-1:0] fill_owed_reg;
  reg [      MSHRS-1:0] fill_behind_reg;
  reg [OWED_WAIT_W-1:0] owed_wait_reg;

  reg [      MSHRS-1:0] fill_owed;
  reg [      MSHRS-1:0] fill_behind;

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      fill_owed[i]   = 1'b0;
      fill_behind[i] = 1'b0;
      for (j = 0; j < NUM_PARTITIONS; j = j + 1) begin
        if (mshr_partition[i*PART_W+:PART_W] == j[PART_W-1:0]) begin
          fill_owed[i]   = share_owed[j];
          fill_behind[i] = share_owed[NUM_PARTITIONS+j];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_owed_reg   <= {MSHRS{1'b0}};
      fill_behind_reg <= {MSHRS{1'b0}};
    end else begin
      fill_owed_reg   <= fill_owed;
      fill_behind_reg <= fill_behind;
    end
  end

  // Grant choice
  reg  [    MSHRS-1:0] fill_fit;
  wire [    MSHRS-1:0] fill_fit_open;
  wire [    MSHRS-1:0] fill_fit_owed;
  wire [    MSHRS-1:0] fill_fit_behind;
  wire [    MSHRS-1:0] fill_fit_first;
  wire [    MSHRS-1:0] fill_fit_pick;
  wire                 drain_mshr_request;
  wire                 fill_drain_take;
  wire                 fill_grant;
  wire [MSHR_BITS-1:0] fill_grant_mshr;
  wire [  ENTRIES-1:0] fill_grant_first;
  wire [  ENTRIES-1:0] fill_grant_second;
  wire [  ENTRIES-1:0] fill_grant_vec;
  wire [  MSHR_BITS:0] fill_grant_owner;

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      fill_fit[i] = fill_eligible[i] && (fill_two[i] ? free_two : free_one);
    end
  end

  // Free entries go to the fills of partitions owed two lines, then one, and
  // to the others only when no owed fill of the bank was left waiting in the
  // last 16 cycles. Each entry is held for a memory write latency, so entries
  // handed out in MSHR order would set the shares of partitions whose misses
  // all write back, whatever the buckets.
  assign fill_fit_open = fill_fit & (fill_owed_reg | {MSHRS{owed_wait_reg == {OWED_WAIT_W{1'b0}}}});
  assign fill_fit_owed = fill_fit & fill_owed_reg;
  assign fill_fit_behind = fill_fit & fill_behind_reg;
  assign fill_fit_first = (|fill_fit_behind) ? fill_fit_behind :
      (|fill_fit_owed) ? fill_fit_owed : fill_fit_open;
  assign fill_fit_pick = fill_fit_first & ~(fill_fit_first -{{(MSHRS - 1) {1'b0}}, 1'b1});
  assign drain_mshr_request = fill_request[{drain_mshr_reg, 1'b0}] || fill_request[{drain_mshr_reg, 1'b1}];
  assign fill_drain_take = (drain_state_reg == DRAIN_HOLD) && (drain_kind_reg == WAITER_FILL) &&
      fill_eligible[drain_mshr_reg] && (|drain_res_vec) &&
      (!fill_two[drain_mshr_reg] || (|drain_rest) || free_one);
  assign fill_grant = fill_drain_take || (|fill_fit_open);
  assign fill_grant_mshr = fill_drain_take ? drain_mshr_reg : encode_mshr(fill_fit_pick);
  assign fill_grant_first = fill_drain_take ? drain_first : free_first;
  assign fill_grant_second = !fill_two[fill_grant_mshr] ? {ENTRIES{1'b0}} :
      !fill_drain_take ? free_second : (|drain_rest) ? drain_second : free_first;
  assign fill_grant_vec = fill_grant ? (fill_grant_first | fill_grant_second) : {ENTRIES{1'b0}};
  assign fill_grant_owner = {fill_grant_mshr, !fill_want[{fill_grant_mshr, 1'b0}]};

  // Owed fills left waiting
  reg [MSHRS-1:0] owed_left;

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      owed_left[i] = fill_eligible[i] && fill_owed_reg[i] &&
          !(fill_grant && (fill_grant_mshr == i[MSHR_BITS-1:0]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_wait_reg <= {OWED_WAIT_W{1'b0}};
    end else if (|owed_left) begin
      owed_wait_reg <= OWED_WAIT_CYCLES[OWED_WAIT_W-1:0];
    end else if (owed_wait_reg != {OWED_WAIT_W{1'b0}}) begin
      owed_wait_reg <= owed_wait_reg - 1'b1;
    end
  end

  // ===========================================================================
  // Push
  // ===========================================================================
  reg [   ENTRIES-1:0] push_onehot;
  reg [ENTRY_BITS-1:0] push_entry;
  reg                  push_from_cam;
  reg [   ENTRIES-1:0] cancel_vec;
  reg [   ENTRIES-1:0] line_cancel;
  reg [           1:0] cam_cancel;

  // The pushed entry is found as a one-hot vector, and a fill push takes the
  // reservation that its MSHR holds for that kind
  always @* begin
    push_from_cam = (push_kind == `HW_L2_PUSH_WALK) || (push_kind == `HW_L2_PUSH_AROUND);
    for (i = 0; i < ENTRIES; i = i + 1) begin
      push_onehot[i] = push_valid && !push_from_cam && (state_reg[i] == ST_RES_FILL) &&
          (owner_reg[i] == {push_mshr, (push_kind == `HW_L2_PUSH_LINE)});
    end
    if (push_valid && push_from_cam) begin
      push_onehot = lowest(res_cam_vec);
    end
    push_entry = encode(push_onehot);

    // A fill that installs its line without pushing it returns its line
    // reservation in the cycle of its completion, and the other returned
    // reservations are granted ones of the CAM. Cancels take CAM reservations
    // from the top and pushes from the bottom, so the two never meet.
    for (i = 0; i < ENTRIES; i = i + 1) begin
      line_cancel[i] = fill_done_valid && (cancel != 2'd0) && (state_reg[i] == ST_RES_FILL) &&
          (owner_reg[i] == {fill_done_mshr, 1'b1});
    end
    cam_cancel = cancel - {1'b0, |line_cancel};
    cancel_vec = line_cancel;
    if (cam_cancel != 2'd0) begin
      cancel_vec = cancel_vec | highest(res_cam_vec);
    end
    if (cam_cancel == 2'd2) begin
      cancel_vec = cancel_vec | highest(res_cam_vec & ~highest(res_cam_vec));
    end
  end

  // ===========================================================================
  // Release pipe, three cycles after B
  // ===========================================================================
  reg                  done_valid_d1_reg;
  reg                  done_valid_d2_reg;
  reg [ENTRY_BITS-1:0] done_entry_d1_reg;
  reg [ENTRY_BITS-1:0] done_entry_d2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_d1_reg <= 1'b0;
      done_valid_d2_reg <= 1'b0;
      release_valid_reg <= 1'b0;
      done_entry_d1_reg <= {ENTRY_BITS{1'b0}};
      done_entry_d2_reg <= {ENTRY_BITS{1'b0}};
      release_entry_reg <= {ENTRY_BITS{1'b0}};
    end else begin
      done_valid_d1_reg <= done_valid;
      done_valid_d2_reg <= done_valid_d1_reg;
      release_valid_reg <= done_valid_d2_reg;
      done_entry_d1_reg <= done_entry;
      done_entry_d2_reg <= done_entry_d1_reg;
      release_entry_reg <= done_entry_d2_reg;
    end
  end

  // ===========================================================================
  // Drain choice
  // ===========================================================================
  reg  [ENTRIES-1:0] drain_candidates;
  wire [ENTRIES-1:0] drain_oldest;
  wire               raw_free_one;
  wire               raw_free_two;
  wire               drain_own_rule;
  wire [ PART_W-1:0] drain_own_part;

  assign raw_free_one = |free_vec;
  assign raw_free_two = |(free_vec & ~lowest(free_vec));
  assign drain_own_rule = (drain_state_reg == DRAIN_HOLD) ? (drain_kind_reg != WAITER_WALK) :
      (pick_kind_reg != WAITER_WALK);
  assign drain_own_part = (drain_state_reg == DRAIN_HOLD) ? drain_part_reg : pick_part_reg;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      drain_candidates[i] = pending_vec[i] && (!drain_own_rule || (part_reg[i] != drain_own_part));
    end
  end

  assign drain_oldest = oldest(drain_candidates, older_flat);

  wire drain_start;
  wire drain_again;
  wire drain_wait_active;
  wire pick_still_waiting;
  wire pick_short;

  assign pick_still_waiting = (pick_kind_reg == WAITER_FILL) ? fill_eligible[pick_mshr_reg] :
      (pick_kind_reg == WAITER_WALK) ? walk_wait_reg :
      (around_wait_reg && (around_part_reg == pick_part_reg));
  assign pick_short = ((pick_kind_reg == WAITER_FILL) && fill_two[pick_mshr_reg]) ? !raw_free_two :
      !raw_free_one;
  assign drain_start = (drain_state_reg == DRAIN_IDLE) && pick_valid_reg && pick_still_waiting &&
      (|drain_oldest) && pick_short;

  // A fill that wants two entries and holds one drained entry has the next
  // one drained for it too. When only its own partition's entries are left
  // to force, it is passed over: the drain goes back to the waiter choice and
  // the held entry is freed, so the waiters behind it are not held up.
  wire drain_pass;

  assign drain_again = (drain_state_reg == DRAIN_HOLD) && (drain_kind_reg == WAITER_FILL) &&
      fill_eligible[drain_mshr_reg] && !fill_drain_take && (|drain_oldest);
  assign drain_pass = (drain_state_reg == DRAIN_HOLD) && (drain_kind_reg == WAITER_FILL) &&
      fill_eligible[drain_mshr_reg] && !fill_drain_take && !(|drain_oldest);
  assign drain_wait_active = (drain_kind_reg == WAITER_FILL) ? drain_mshr_request :
      (drain_kind_reg == WAITER_WALK) ? walk_wait_reg : around_wait_reg;

  // ===========================================================================
  // Waiter choice and forcing
  // ===========================================================================
  reg [ENTRIES*PART_W-1:0] part_flat;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      part_flat[i*PART_W+:PART_W] = part_reg[i];
    end
  end

  hw_l2_miss_wbb_drain #(
      .MSHRS  (MSHRS),
      .ENTRIES(ENTRIES),
      .PART_W (PART_W)
  ) u_drain (
      .clk               (clk),
      .rst_n             (rst_n),
      .fill_eligible     (fill_eligible),
      .fill_two          (fill_two),
      .mshr_partition    (mshr_partition),
      .free_one          (raw_free_one),
      .free_two          (raw_free_two),
      .drain_turn        (drain_turn_reg),
      .walk_wait         (walk_wait_reg),
      .around_wait       (around_wait_reg),
      .around_part       (around_part_reg),
      .pick_taken        (drain_start),
      .pick_valid_reg    (pick_valid_reg),
      .pick_kind_reg     (pick_kind_reg),
      .pick_part_reg     (pick_part_reg),
      .pick_mshr_reg     (pick_mshr_reg),
      .pending           (pending_vec),
      .mark              (mark_reg),
      .entry_partition   (part_flat),
      .block_flat        (block_flat),
      .older_flat        (older_flat),
      .drain_force       (drain_state_reg == DRAIN_FORCE),
      .drain_entry       (drain_entry_reg),
      .wait_force        (wait_force_reg),
      .wait_valid        (wait_valid),
      .wait_retry        (wait_retry),
      .wait_entry        (wait_entry),
      .wait_partition    (wait_partition),
      .mem_wait          (mem_wait),
      .mem_wait_partition(mem_wait_partition),
      .wr_forced         (wr_forced),
      .wr_force          (wr_force),
      .wr_force_entry    (wr_force_entry)
  );

  // ===========================================================================
  // Data, strobes and read port
  // ===========================================================================
  hw_l2_miss_wbb_port #(
      .ENTRIES(ENTRIES)
  ) u_port (
      .clk               (clk),
      .rst_n             (rst_n),
      .push_valid        (push_valid),
      .push_kind         (push_kind),
      .push_select       (push_onehot),
      .push_entry        (push_entry),
      .push_data         (push_data),
      .push_strb         (push_strb),
      .push_poison       (push_poison),
      .line_strb         (line_strb),
      .line_poison       (line_poison),
      .line_data         (line_data),
      .forward_valid     (forward_valid),
      .forward_entry     (forward_entry),
      .forward_data      (forward_data),
      .forward_poison_reg(forward_poison_reg),
      .copy_req_valid    (copy_req_valid),
      .copy_req_entry    (copy_req_entry),
      .copy_req_ready    (copy_req_ready),
      .copy_data         (copy_data),
      .copy_poison_reg   (copy_poison_reg),
      .wdat_req_valid    (wdat_req_valid),
      .wdat_req_entry    (wdat_req_entry),
      .wdat_req_ready    (wdat_req_ready),
      .wdat_valid_reg    (wdat_valid_reg),
      .wdat_data         (wdat_data),
      .wdat_strb_reg     (wdat_strb_reg)
  );

  // ===========================================================================
  // Entry state update
  // ===========================================================================
  reg [ENTRIES-1:0] push_select;
  reg [ENTRIES-1:0] issue_select;
  reg [ENTRIES-1:0] done_select;
  reg [ENTRIES-1:0] release_select;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      push_select[i]    = push_onehot[i];
      issue_select[i]   = issue_valid && (issue_entry == i[ENTRY_BITS-1:0]);
      done_select[i]    = done_valid && (done_entry == i[ENTRY_BITS-1:0]);
      release_select[i] = release_valid_reg && (release_entry_reg == i[ENTRY_BITS-1:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        state_reg[i] <= ST_FREE;
        block_reg[i] <= {ENTRIES{1'b0}};
        older_reg[i] <= {ENTRIES{1'b0}};
        owner_reg[i] <= {(MSHR_BITS + 1) {1'b0}};
      end
      mark_reg        <= {ENTRIES{1'b0}};
      wait_force_reg  <= {ENTRIES{1'b0}};
      drain_state_reg <= DRAIN_IDLE;
      drain_kind_reg  <= WAITER_FILL;
      drain_entry_reg <= {ENTRY_BITS{1'b0}};
      drain_part_reg  <= {PART_W{1'b0}};
      drain_mshr_reg  <= {MSHR_BITS{1'b0}};
      drain_turn_reg  <= 2'd0;
      walk_wait_reg   <= 1'b0;
      around_wait_reg <= 1'b0;
      around_part_reg <= {PART_W{1'b0}};
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        // Release of unused fill reservations
        if ((state_reg[i] == ST_RES_FILL) && !push_select[i] &&
            (!fill_keep[owner_reg[i]] || fill_partial[owner_reg[i][MSHR_BITS:1]])) begin
          state_reg[i] <= ST_FREE;
        end
        if (cancel_vec[i]) begin
          state_reg[i] <= ST_FREE;
        end
        if (issue_select[i] && (state_reg[i] == ST_VALID)) begin
          state_reg[i] <= ST_ISSUED;
          wait_force_reg[i] <= 1'b0;
        end
        if (done_select[i]) begin
          state_reg[i] <= ST_COOL;
          mark_reg[i] <= 1'b0;
          wait_force_reg[i] <= 1'b0;
        end
        // The mark is cleared again at release, so a free entry never
        // holds up completion
        if (release_select[i]) begin
          mark_reg[i] <= 1'b0;
          if ((drain_state_reg == DRAIN_FORCE) && (drain_entry_reg == i[ENTRY_BITS-1:0]) && drain_wait_active) begin
            state_reg[i] <= ST_RES_DRAIN;
          end else begin
            state_reg[i] <= ST_FREE;
          end
        end
        if ((state_reg[i] == ST_RES_DRAIN) && (!drain_wait_active || drain_pass) &&
            (drain_kind_reg != WAITER_AROUND)) begin
          state_reg[i] <= ST_FREE;
        end
        if (push_select[i]) begin
          state_reg[i] <= ST_VALID;
          mark_reg[i]  <= push_mark;
          block_reg[i] <= push_match & ~(done_valid ? done_select : {ENTRIES{1'b0}});
          older_reg[i] <= ~({{(ENTRIES - 1) {1'b0}}, 1'b1} << i);
        end
        if (cam_grant && (cam_grant_entry == i[ENTRY_BITS-1:0])) begin
          state_reg[i] <= ST_RES_CAM;
        end
        if (fill_grant_vec[i]) begin
          state_reg[i] <= ST_RES_FILL;
          owner_reg[i] <= fill_grant_second[i] ? {fill_grant_mshr, 1'b1} : fill_grant_owner;
        end
        for (j = 0; j < ENTRIES; j = j + 1) begin
          if (done_select[j]) begin
            block_reg[i][j] <= 1'b0;
          end
          if (push_select[j]) begin
            older_reg[i][j] <= 1'b0;
          end
        end
        // An entry whose B arrives in the marking cycle owes nothing
        if (mark_valid && live_vec[i] && !done_select[i]) begin
          mark_reg[i] <= 1'b1;
        end
      end

      // Waits of released data movements
      if (wait_valid && !wait_retry && live_vec[wait_entry] && !done_select[wait_entry]) begin
        wait_force_reg[wait_entry] <= 1'b1;
      end
      if (wait_valid && wait_retry) begin
        around_wait_reg <= 1'b1;
        around_part_reg <= wait_partition;
      end else if (cam_valid && cam_need && !cam_walker && cam_grant &&
                   (cam_partition == around_part_reg)) begin
        around_wait_reg <= 1'b0;
      end
      if (cam_valid && cam_need && cam_walker) begin
        walk_wait_reg <= !cam_grant;
      end else if (mark_valid) begin
        walk_wait_reg <= 1'b0;
      end

      // Drain
      case (drain_state_reg)
        DRAIN_IDLE: begin
          if (drain_start) begin
            drain_state_reg <= DRAIN_FORCE;
            drain_kind_reg  <= pick_kind_reg;
            drain_part_reg  <= pick_part_reg;
            drain_mshr_reg  <= pick_mshr_reg;
            drain_entry_reg <= encode(drain_oldest);
            drain_turn_reg  <= (drain_turn_reg == 2'd2) ? 2'd0 : drain_turn_reg + 2'd1;
          end
        end
        DRAIN_FORCE: begin
          if (release_select[drain_entry_reg]) begin
            drain_state_reg <= drain_wait_active ? DRAIN_HOLD : DRAIN_IDLE;
          end
        end
        default: begin
          if (drain_again) begin
            drain_state_reg <= DRAIN_FORCE;
            drain_entry_reg <= encode(drain_oldest);
          end else if ((drain_res_vec == {ENTRIES{1'b0}}) || cam_drain_take || fill_drain_take ||
                       drain_pass) begin
            drain_state_reg <= DRAIN_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (push_select[i]) begin
        key_reg[i]  <= push_key;
        part_reg[i] <= push_partition;
        full_reg[i] <= (push_kind == `HW_L2_PUSH_LINE) ? (&line_strb) : (&push_strb);
        case (push_kind)
          `HW_L2_PUSH_VICTIM: charge_reg[i] <= `HW_L2_CHARGE_FILL_WB;
          `HW_L2_PUSH_WALK:   charge_reg[i] <= `HW_L2_CHARGE_WALK_WB;
          default:            charge_reg[i] <= `HW_L2_CHARGE_WRITE;
        endcase
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_out
      assign wr_partition[g*PART_W+:PART_W]  = part_reg[g];
      assign wr_charge[g*CHARGE_W+:CHARGE_W] = charge_reg[g];
      assign wr_key[g*KEY_W+:KEY_W]          = key_reg[g];
    end
  endgenerate

  assign mark_busy = |mark_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wbb_free_reg <= 1'b0;
    end else begin
      wbb_free_reg <= (|free_vec) ||
          ((drain_state_reg == DRAIN_HOLD) && (drain_kind_reg == WAITER_AROUND) &&
           (state_reg[drain_entry_reg] == ST_RES_DRAIN));
    end
  end

endmodule
