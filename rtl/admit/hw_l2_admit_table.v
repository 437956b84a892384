// =============================================================================
// hw_l2_admit_table.v : admission entry state, chains and eligibility
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_admit_table #(
    parameter integer NUM_BANKS      = 4,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer REQ_ENTRIES    = 128,
    parameter integer BANK_W         = 2,
    parameter integer SET_W          = 10,
    parameter integer TAG_W          = 22,
    // Derived widths
    parameter integer ENTRY_W        = $clog2(REQ_ENTRIES),
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer ID_W           = `HW_L2_S_ID_W,
    parameter integer WIN_SLOTS      = `HW_L2_WIN_SLOTS,
    parameter integer INDEX_W        = `HW_L2_M_INDEX_W
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 init_done,
    // Allocation
    input  wire                                 alloc_valid,
    input  wire [                  ENTRY_W-1:0] alloc_entry,
    input  wire                                 alloc_write,
    input  wire [                   PART_W-1:0] alloc_partition,
    input  wire [                     ID_W-1:0] alloc_id,
    input  wire [                   BANK_W-1:0] alloc_bank,
    input  wire [                    SET_W-1:0] alloc_set,
    input  wire [                    TAG_W-1:0] alloc_tag,
    output wire                                 alloc_free,
    output wire [                  ENTRY_W-1:0] alloc_rank,
    input  wire                                 wdata_valid,
    input  wire [                  ENTRY_W-1:0] wdata_entry,
    // Dispatch events, one of each per bank
    input  wire [                NUM_BANKS-1:0] pick_valid,
    input  wire [        NUM_BANKS*ENTRY_W-1:0] pick_entry,
    input  wire [                NUM_BANKS-1:0] drop_valid,
    input  wire [        NUM_BANKS*ENTRY_W-1:0] drop_entry,
    input  wire [                NUM_BANKS-1:0] take_valid,
    input  wire [        NUM_BANKS*ENTRY_W-1:0] take_entry,
    input  wire [    NUM_BANKS*`HW_L2_OP_W-1:0] take_code,
    input  wire [                NUM_BANKS-1:0] take_grant,
    // Outcomes, with the lookup flag of the matching take
    input  wire [                NUM_BANKS-1:0] out_valid,
    input  wire [        NUM_BANKS*ENTRY_W-1:0] out_entry,
    input  wire [   NUM_BANKS*`HW_L2_OUT_W-1:0] out_code,
    input  wire [        NUM_BANKS*INDEX_W-1:0] out_index,
    input  wire [                NUM_BANKS-1:0] out_lookup,
    // Releases
    input  wire [                NUM_BANKS-1:0] release_mshr_valid,
    input  wire [        NUM_BANKS*INDEX_W-1:0] release_mshr,
    input  wire [                NUM_BANKS-1:0] release_wbb_valid,
    input  wire [        NUM_BANKS*INDEX_W-1:0] release_wbb,
    // Completions
    input  wire                                 done_valid,
    input  wire [                  ENTRY_W-1:0] done_entry,
    output wire [                  ENTRY_W-1:0] done_rank,
    // Per-bank state for eligibility
    input  wire [ NUM_BANKS*NUM_PARTITIONS-1:0] urgent_vector,
    input  wire [ NUM_BANKS*NUM_PARTITIONS-1:0] grant_vector,
    input  wire [ NUM_BANKS*NUM_PARTITIONS-1:0] woken_vector,
    input  wire [                NUM_BANKS-1:0] wake_valid,
    input  wire [         NUM_BANKS*PART_W-1:0] wake_partition,
    input  wire [                NUM_BANKS-1:0] free_valid,
    input  wire [         NUM_BANKS*PART_W-1:0] free_partition,
    input  wire [                NUM_BANKS-1:0] wbb_free,
    input  wire [      NUM_BANKS*WIN_SLOTS-1:0] window_valid,
    input  wire [NUM_BANKS*WIN_SLOTS*SET_W-1:0] window_set,
    input  wire [                NUM_BANKS-1:0] disp_valid,
    input  wire [          NUM_BANKS*SET_W-1:0] disp_set,
    input  wire [                NUM_BANKS-1:0] pass_valid,
    input  wire [         NUM_BANKS*PART_W-1:0] pass_base,
    input  wire [         NUM_BANKS*PART_W-1:0] pass_limit,
    input  wire [                NUM_BANKS-1:0] reserve_valid,
    input  wire [          NUM_BANKS*SET_W-1:0] reserve_set,
    input  wire [         NUM_BANKS*PART_W-1:0] reserve_partition,
    input  wire [        NUM_BANKS*ENTRY_W-1:0] reserve_entry,
    input  wire [                NUM_BANKS-1:0] reserve_hold,
    input  wire [                NUM_BANKS-1:0] reserve_late,
    input  wire [                NUM_BANKS-1:0] reserve_due,
    input  wire [                NUM_BANKS-1:0] urgent_take,
    input  wire [          NUM_BANKS*SET_W-1:0] urgent_take_set,
    input  wire [                NUM_BANKS-1:0] write_closed,
    // Per-entry candidates
    output wire [              REQ_ENTRIES-1:0] req_urgent,
    output wire [              REQ_ENTRIES-1:0] req_normal,
    output wire [              REQ_ENTRIES-1:0] entry_woken,
    output wire [              REQ_ENTRIES-1:0] entry_ready,
    output wire [              REQ_ENTRIES-1:0] entry_retry,
    output wire [              REQ_ENTRIES-1:0] entry_held,
    output reg  [              REQ_ENTRIES-1:0] entry_watch,
    output wire [      REQ_ENTRIES*ENTRY_W-1:0] entry_rank,
    output wire [       REQ_ENTRIES*BANK_W-1:0] entry_bank,
    output wire [       REQ_ENTRIES*PART_W-1:0] entry_part,
    output wire [        REQ_ENTRIES*SET_W-1:0] entry_set,
    output wire [  REQ_ENTRIES*`HW_L2_OP_W-1:0] entry_op,
    // Tag and WBB retry of the op in each bank's dispatch register
    output reg  [          NUM_BANKS*TAG_W-1:0] present_tag,
    output reg  [                NUM_BANKS-1:0] present_wbb
);


  localparam integer OUT_W = `HW_L2_OUT_W;
  localparam integer OP_W = `HW_L2_OP_W;
  localparam [ENTRY_W:0] ONE_COUNT = 1;

  // Entry states
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_FREE = 3'd0;
  localparam [STATE_W-1:0] ST_READY = 3'd1;
  localparam [STATE_W-1:0] ST_RETRY = 3'd2;
  localparam [STATE_W-1:0] ST_RETRY_WBB = 3'd3;
  localparam [STATE_W-1:0] ST_WAIT = 3'd4;
  localparam [STATE_W-1:0] ST_FLIGHT = 3'd5;
  localparam [STATE_W-1:0] ST_FINISH = 3'd6;

  // ---------------------------------------------------------------------------
  // Entry registers
  // ---------------------------------------------------------------------------
  reg  [    STATE_W-1:0] state_reg       [0:REQ_ENTRIES-1];
  reg  [REQ_ENTRIES-1:0] picked_reg;
  reg  [REQ_ENTRIES-1:0] write_reg;
  reg  [REQ_ENTRIES-1:0] move_reg;
  reg  [REQ_ENTRIES-1:0] wdata_reg;
  reg  [     PART_W-1:0] part_reg        [0:REQ_ENTRIES-1];
  reg  [       ID_W-1:0] id_reg          [0:REQ_ENTRIES-1];
  reg  [     BANK_W-1:0] bank_reg        [0:REQ_ENTRIES-1];
  reg  [      SET_W-1:0] set_reg         [0:REQ_ENTRIES-1];
  reg  [      TAG_W-1:0] tag_reg         [0:REQ_ENTRIES-1];
  reg  [    ENTRY_W-1:0] rank_reg        [0:REQ_ENTRIES-1];
  reg                    wait_wbb_reg    [0:REQ_ENTRIES-1];
  reg  [    INDEX_W-1:0] wait_index_reg  [0:REQ_ENTRIES-1];

  // Partition-and-set chain
  reg  [REQ_ENTRIES-1:0] set_tail_reg;
  reg  [REQ_ENTRIES-1:0] set_effect_reg;
  reg  [REQ_ENTRIES-1:0] set_wait_reg;
  reg  [    ENTRY_W-1:0] set_pred_reg    [0:REQ_ENTRIES-1];

  // Line-and-ID chain
  reg  [REQ_ENTRIES-1:0] line_tail_reg;
  reg  [REQ_ENTRIES-1:0] line_wait_reg;
  reg  [    ENTRY_W-1:0] line_pred_reg   [0:REQ_ENTRIES-1];

  reg  [      ENTRY_W:0] count_reg;

  wire [REQ_ENTRIES-1:0] valid;
  wire [REQ_ENTRIES-1:0] set_match;
  wire [REQ_ENTRIES-1:0] line_match;
  wire [REQ_ENTRIES-1:0] set_release_now;
  wire [REQ_ENTRIES-1:0] done_select;
  wire [REQ_ENTRIES-1:0] alloc_select;

  // ---------------------------------------------------------------------------
  // Bank events
  // ---------------------------------------------------------------------------
  // A lookup outcome other than a retry releases the partition-and-set chain
  wire [  NUM_BANKS-1:0] effect_valid;

  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank_event
      wire [OUT_W-1:0] code = out_code[bank*OUT_W+:OUT_W];
      assign effect_valid[bank] = out_valid[bank] && out_lookup[bank] &&
          (code != `HW_L2_OUT_RETRY) && (code != `HW_L2_OUT_RETRY_WBB);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Lookups in the bank pipeline
  // ---------------------------------------------------------------------------
  // An outcome arrives four cycles after its take. A lookup taken with a
  // grant cannot be retried, so its chain successor is released two cycles
  // after the take, which brings it to the bank input no earlier than the
  // cycle after the outcome. The successor of any other lookup may be
  // selected in the outcome cycle, unless the outcome is a retry.

  reg  [        NUM_BANKS-1:0] track1_valid_reg;
  reg  [        NUM_BANKS-1:0] track1_grant_reg;
  reg  [NUM_BANKS*ENTRY_W-1:0] track1_entry_reg;
  reg  [        NUM_BANKS-1:0] track2_valid_reg;
  reg  [        NUM_BANKS-1:0] track2_grant_reg;
  reg  [NUM_BANKS*ENTRY_W-1:0] track2_entry_reg;
  wire [        NUM_BANKS-1:0] take_lookup;
  wire [        NUM_BANKS-1:0] out_retry;

  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank_track
      wire [ OP_W-1:0] code = take_code[bank*OP_W+:OP_W];
      wire [OUT_W-1:0] outcome = out_code[bank*OUT_W+:OUT_W];
      assign take_lookup[bank] = (code == `HW_L2_OP_READ) || (code == `HW_L2_OP_WRITE);
      assign out_retry[bank]   = (outcome == `HW_L2_OUT_RETRY) || (outcome == `HW_L2_OUT_RETRY_WBB);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      track1_valid_reg <= {NUM_BANKS{1'b0}};
      track2_valid_reg <= {NUM_BANKS{1'b0}};
    end else begin
      track1_valid_reg <= take_valid & take_lookup;
      track2_valid_reg <= track1_valid_reg;
    end
  end

  always @(posedge clk) begin
    track1_grant_reg <= take_grant;
    track1_entry_reg <= take_entry;
    track2_grant_reg <= track1_grant_reg;
    track2_entry_reg <= track1_entry_reg;
  end

  // ---------------------------------------------------------------------------
  // Per-bank partition vectors, indexed by bank and partition
  // ---------------------------------------------------------------------------
  // Each vector is padded to every bank and partition number, so that an
  // entry looks its bit up with one index instead of selecting its bank's
  // vector first.
  localparam integer PART_SLOTS = 1 << PART_W;
  localparam integer BANK_SLOTS = 1 << BANK_W;
  localparam integer KEY_W = BANK_W + PART_W;

  wire [BANK_SLOTS*PART_SLOTS-1:0] urgent_table;
  wire [BANK_SLOTS*PART_SLOTS-1:0] grant_table;
  wire [BANK_SLOTS*PART_SLOTS-1:0] woken_table;

  generate
    for (bank = 0; bank < BANK_SLOTS; bank = bank + 1) begin : g_bank_table
      if (bank >= NUM_BANKS) begin : g_none
        assign urgent_table[bank*PART_SLOTS+:PART_SLOTS] = {PART_SLOTS{1'b0}};
        assign grant_table[bank*PART_SLOTS+:PART_SLOTS]  = {PART_SLOTS{1'b0}};
        assign woken_table[bank*PART_SLOTS+:PART_SLOTS]  = {PART_SLOTS{1'b0}};
      end else if (PART_SLOTS > NUM_PARTITIONS) begin : g_pad
        localparam integer PAD = PART_SLOTS - NUM_PARTITIONS;
        assign urgent_table[bank*PART_SLOTS+:PART_SLOTS] = {
          {PAD{1'b0}}, urgent_vector[bank*NUM_PARTITIONS+:NUM_PARTITIONS]
        };
        assign grant_table[bank*PART_SLOTS+:PART_SLOTS] = {
          {PAD{1'b0}}, grant_vector[bank*NUM_PARTITIONS+:NUM_PARTITIONS]
        };
        assign woken_table[bank*PART_SLOTS+:PART_SLOTS] = {
          {PAD{1'b0}}, woken_vector[bank*NUM_PARTITIONS+:NUM_PARTITIONS]
        };
      end else begin : g_full
        assign urgent_table[bank*PART_SLOTS+:PART_SLOTS] =
            urgent_vector[bank*NUM_PARTITIONS+:NUM_PARTITIONS];
        assign grant_table[bank*PART_SLOTS+:PART_SLOTS] =
            grant_vector[bank*NUM_PARTITIONS+:NUM_PARTITIONS];
        assign woken_table[bank*PART_SLOTS+:PART_SLOTS] =
            woken_vector[bank*NUM_PARTITIONS+:NUM_PARTITIONS];
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Wake state of a new request
  // ---------------------------------------------------------------------------
  // Each entry keeps its own copy of its partition's wake bit, set and
  // cleared by the wake and free events of its bank, so that only the new
  // request looks the bit up.
  wire    [KEY_W-1:0] alloc_key = {(NUM_BANKS == 1) ? {BANK_W{1'b0}} : alloc_bank, alloc_partition};
  reg                 alloc_wake;
  reg                 alloc_free_event;
  integer             alloc_bank_index;

  always @* begin
    alloc_wake = 1'b0;
    alloc_free_event = 1'b0;
    for (
        alloc_bank_index = 0; alloc_bank_index < NUM_BANKS; alloc_bank_index = alloc_bank_index + 1
    ) begin
      if ((NUM_BANKS == 1) || (alloc_bank == alloc_bank_index[BANK_W-1:0])) begin
        alloc_wake = wake_valid[alloc_bank_index] &&
            (wake_partition[alloc_bank_index*PART_W+:PART_W] == alloc_partition);
        alloc_free_event = free_valid[alloc_bank_index] &&
            (free_partition[alloc_bank_index*PART_W+:PART_W] == alloc_partition);
      end
    end
  end

  wire alloc_woken = alloc_wake || (!alloc_free_event && woken_table[alloc_key]);

  // ---------------------------------------------------------------------------
  // Rank: number of older entries
  // ---------------------------------------------------------------------------
  wire [ENTRY_W:0] count_after_done;

  assign done_rank = rank_reg[done_entry];
  assign count_after_done = count_reg - (done_valid ? ONE_COUNT : {(ENTRY_W + 1) {1'b0}});
  assign alloc_rank = count_after_done[ENTRY_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {(ENTRY_W + 1) {1'b0}};
    end else begin
      count_reg <= count_after_done + (alloc_valid ? ONE_COUNT : {(ENTRY_W + 1) {1'b0}});
    end
  end

  // ---------------------------------------------------------------------------
  // Predecessors of a new request
  // ---------------------------------------------------------------------------
  wire [ENTRY_W-1:0] set_pred_index;
  wire [ENTRY_W-1:0] line_pred_index;
  wire               set_wait_new;
  wire               line_wait_new;
  wire               data_new;

  hw_l2_admit_encode #(
      .N(REQ_ENTRIES)
  ) u_set_encode (
      .select(set_match),
      .index (set_pred_index)
  );

  hw_l2_admit_encode #(
      .N(REQ_ENTRIES)
  ) u_line_encode (
      .select(line_match),
      .index (line_pred_index)
  );

  assign set_wait_new = |(set_match & ~set_effect_reg & ~set_release_now);
  assign line_wait_new = |(line_match & ~done_select);
  assign data_new = !alloc_write || (wdata_valid && (wdata_entry == alloc_entry));
  assign alloc_free = !set_wait_new && !line_wait_new && data_new;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  genvar entry;
  generate
    for (entry = 0; entry < REQ_ENTRIES; entry = entry + 1) begin : g_entry
      localparam [ENTRY_W-1:0] INDEX = entry;

      // Bank signals of this entry
      reg                           bank_out_valid;
      reg     [        ENTRY_W-1:0] bank_out_entry;
      reg     [          OUT_W-1:0] my_code;
      reg     [        INDEX_W-1:0] out_slot;
      reg                           bank_effect;
      reg                           my_pick;
      reg                           my_drop;
      reg                           my_take;
      reg                           bank_release_mshr;
      reg                           bank_release_wbb;
      reg     [        INDEX_W-1:0] bank_mshr;
      reg     [        INDEX_W-1:0] bank_wbb;
      reg                           bank_wbb_free;
      reg     [      WIN_SLOTS-1:0] bank_window_valid;
      reg     [WIN_SLOTS*SET_W-1:0] bank_window_set;
      reg                           bank_disp_valid;
      reg     [          SET_W-1:0] bank_disp_set;
      reg                           window_hit;
      reg                           bank_pass_valid;
      reg     [         PART_W-1:0] bank_pass_base;
      reg     [         PART_W-1:0] bank_pass_limit;
      reg                           bank_reserve_valid;
      reg     [          SET_W-1:0] bank_reserve_set;
      reg     [         PART_W-1:0] bank_reserve_partition;
      reg     [        ENTRY_W-1:0] bank_reserve_entry;
      reg                           bank_reserve_hold;
      reg                           bank_reserve_late;
      reg                           bank_reserve_due;
      reg                           bank_write_closed;
      reg                           bank_urgent_take;
      reg     [          SET_W-1:0] bank_urgent_take_set;
      reg                           bank_retry;
      reg                           bank_track_valid;
      reg                           bank_track_grant;
      reg     [        ENTRY_W-1:0] bank_track_entry;
      reg                           bank_wake_valid;
      reg     [         PART_W-1:0] bank_wake_partition;
      reg                           bank_free_valid;
      reg     [         PART_W-1:0] bank_free_partition;
      integer                       b;
      integer                       slot;
      always @* begin
        bank_out_valid = 1'b0;
        bank_out_entry = {ENTRY_W{1'b0}};
        my_code = {OUT_W{1'b0}};
        out_slot = {INDEX_W{1'b0}};
        bank_effect = 1'b0;
        my_pick = 1'b0;
        my_drop = 1'b0;
        my_take = 1'b0;
        bank_release_mshr = 1'b0;
        bank_release_wbb = 1'b0;
        bank_mshr = {INDEX_W{1'b0}};
        bank_wbb = {INDEX_W{1'b0}};
        bank_wbb_free = 1'b0;
        bank_window_valid = {WIN_SLOTS{1'b0}};
        bank_window_set = {(WIN_SLOTS * SET_W) {1'b0}};
        bank_disp_valid = 1'b0;
        bank_disp_set = {SET_W{1'b0}};
        bank_pass_valid = 1'b0;
        bank_pass_base = {PART_W{1'b0}};
        bank_pass_limit = {PART_W{1'b0}};
        bank_reserve_valid = 1'b0;
        bank_reserve_set = {SET_W{1'b0}};
        bank_reserve_partition = {PART_W{1'b0}};
        bank_reserve_entry = {ENTRY_W{1'b0}};
        bank_reserve_hold = 1'b0;
        bank_reserve_late = 1'b0;
        bank_reserve_due = 1'b0;
        bank_write_closed = 1'b0;
        bank_urgent_take = 1'b0;
        bank_urgent_take_set = {SET_W{1'b0}};
        bank_retry = 1'b0;
        bank_track_valid = 1'b0;
        bank_track_grant = 1'b0;
        bank_track_entry = {ENTRY_W{1'b0}};
        bank_wake_valid = 1'b0;
        bank_wake_partition = {PART_W{1'b0}};
        bank_free_valid = 1'b0;
        bank_free_partition = {PART_W{1'b0}};
        for (b = 0; b < NUM_BANKS; b = b + 1) begin
          if ((NUM_BANKS == 1) || (bank_reg[entry] == b[BANK_W-1:0])) begin
            bank_out_valid = out_valid[b];
            bank_out_entry = out_entry[b*ENTRY_W+:ENTRY_W];
            my_code = out_code[b*OUT_W+:OUT_W];
            out_slot = out_index[b*INDEX_W+:INDEX_W];
            bank_effect = effect_valid[b];
            my_pick = pick_valid[b] && (pick_entry[b*ENTRY_W+:ENTRY_W] == INDEX);
            my_drop = drop_valid[b] && (drop_entry[b*ENTRY_W+:ENTRY_W] == INDEX);
            my_take = take_valid[b] && (take_entry[b*ENTRY_W+:ENTRY_W] == INDEX);
            bank_release_mshr = release_mshr_valid[b];
            bank_release_wbb = release_wbb_valid[b];
            bank_mshr = release_mshr[b*INDEX_W+:INDEX_W];
            bank_wbb = release_wbb[b*INDEX_W+:INDEX_W];
            bank_wbb_free = wbb_free[b];
            bank_window_valid = window_valid[b*WIN_SLOTS+:WIN_SLOTS];
            bank_window_set = window_set[b*WIN_SLOTS*SET_W+:WIN_SLOTS*SET_W];
            bank_disp_valid = disp_valid[b];
            bank_disp_set = disp_set[b*SET_W+:SET_W];
            bank_pass_valid = pass_valid[b];
            bank_pass_base = pass_base[b*PART_W+:PART_W];
            bank_pass_limit = pass_limit[b*PART_W+:PART_W];
            bank_reserve_valid = reserve_valid[b];
            bank_reserve_set = reserve_set[b*SET_W+:SET_W];
            bank_reserve_partition = reserve_partition[b*PART_W+:PART_W];
            bank_reserve_entry = reserve_entry[b*ENTRY_W+:ENTRY_W];
            bank_reserve_hold = reserve_hold[b];
            bank_reserve_late = reserve_late[b];
            bank_reserve_due = reserve_due[b];
            bank_write_closed = write_closed[b];
            bank_urgent_take = urgent_take[b];
            bank_urgent_take_set = urgent_take_set[b*SET_W+:SET_W];
            bank_retry = out_retry[b];
            bank_track_valid = track2_valid_reg[b];
            bank_track_grant = track2_grant_reg[b];
            bank_track_entry = track2_entry_reg[b*ENTRY_W+:ENTRY_W];
            bank_wake_valid = wake_valid[b];
            bank_wake_partition = wake_partition[b*PART_W+:PART_W];
            bank_free_valid = free_valid[b];
            bank_free_partition = free_partition[b*PART_W+:PART_W];
          end
        end

        // Window of the entry's bank, selected before the set compares
        window_hit = bank_disp_valid && (bank_disp_set == set_reg[entry]);
        for (slot = 0; slot < WIN_SLOTS; slot = slot + 1) begin
          if (bank_window_valid[slot] && (bank_window_set[slot*SET_W+:SET_W] == set_reg[entry])) begin
            window_hit = 1'b1;
          end
        end
      end

      wire my_out = bank_out_valid && (bank_out_entry == INDEX) && (state_reg[entry] == ST_FLIGHT);
      wire my_wdata = wdata_valid && (wdata_entry == INDEX);
      wire out_wait_mshr = my_out && (my_code == `HW_L2_OUT_WAIT_MSHR);
      wire out_wait_wbb = my_out && (my_code == `HW_L2_OUT_WAIT_WBB);
      wire [INDEX_W-1:0] wait_slot = (out_wait_mshr || out_wait_wbb) ? out_slot :
          wait_index_reg[entry];
      wire waiting = out_wait_mshr || out_wait_wbb || (state_reg[entry] == ST_WAIT);
      wire waits_wbb = (out_wait_mshr || out_wait_wbb) ? out_wait_wbb : wait_wbb_reg[entry];
      wire released = waiting && (waits_wbb ? (bank_release_wbb && (bank_wbb == wait_slot)) :
          (bank_release_mshr && (bank_mshr == wait_slot)));

      // Chain releases seen by this entry. The predecessor on the
      // partition-and-set chain is always in the entry's own bank.
      reg set_pred_released;
      always @* begin
        set_pred_released = (done_valid && (done_entry == set_pred_reg[entry])) ||
            (bank_effect && (bank_out_entry == set_pred_reg[entry]));
      end
      wire set_pred_tracked = bank_track_valid && (bank_track_entry == set_pred_reg[entry]);
      wire set_pred_sure = set_pred_tracked && bank_track_grant;
      wire self_sure = bank_track_valid && bank_track_grant && (bank_track_entry == INDEX);

      // Predecessor one cycle before its outcome, then in its outcome cycle
      reg set_pred_due_reg;
      reg set_pred_out_reg;
      wire set_chain_free = !set_wait_reg[entry] ||
          (set_pred_out_reg && bank_out_valid && !bank_retry);
      wire line_pred_released = done_valid && (done_entry == line_pred_reg[entry]);

      assign valid[entry] = (state_reg[entry] != ST_FREE);
      assign done_select[entry] = done_valid && (done_entry == INDEX) && valid[entry];
      assign alloc_select[entry] = alloc_valid && (alloc_entry == INDEX);
      assign set_release_now[entry] = done_select[entry] ||
          (my_out && bank_effect && !move_reg[entry]);

      // Tails of both chains with the new request's key
      assign set_match[entry] = valid[entry] && set_tail_reg[entry] &&
          (part_reg[entry] == alloc_partition) && (bank_reg[entry] == alloc_bank) &&
          (set_reg[entry] == alloc_set);
      assign line_match[entry] = valid[entry] && line_tail_reg[entry] &&
          (write_reg[entry] == alloc_write) && (id_reg[entry] == alloc_id) &&
          (bank_reg[entry] == alloc_bank) && (set_reg[entry] == alloc_set) &&
          (tag_reg[entry] == alloc_tag);

      // State
      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg[entry]  <= ST_FREE;
          picked_reg[entry] <= 1'b0;
        end else if (alloc_select[entry]) begin
          state_reg[entry]  <= ST_READY;
          picked_reg[entry] <= 1'b0;
        end else if (done_select[entry]) begin
          state_reg[entry]  <= ST_FREE;
          picked_reg[entry] <= 1'b0;
        end else begin
          if (my_take) begin
            state_reg[entry]  <= ST_FLIGHT;
            picked_reg[entry] <= 1'b0;
          end else if (my_pick) begin
            picked_reg[entry] <= 1'b1;
          end else if (my_drop) begin
            picked_reg[entry] <= 1'b0;
          end

          if (released) begin
            state_reg[entry] <= ST_READY;
          end else if (my_out) begin
            case (my_code)
              `HW_L2_OUT_WAIT_MSHR, `HW_L2_OUT_WAIT_WBB: state_reg[entry] <= ST_WAIT;
              `HW_L2_OUT_RETRY: state_reg[entry] <= ST_RETRY;
              `HW_L2_OUT_RETRY_WBB: state_reg[entry] <= ST_RETRY_WBB;
              default: state_reg[entry] <= ST_FINISH;
            endcase
          end
        end
      end

      // Chain flags
      always @(posedge clk) begin
        if (!rst_n) begin
          set_tail_reg[entry]   <= 1'b0;
          set_effect_reg[entry] <= 1'b0;
          set_wait_reg[entry]   <= 1'b0;
          set_pred_due_reg      <= 1'b0;
          set_pred_out_reg      <= 1'b0;
          line_tail_reg[entry]  <= 1'b0;
          line_wait_reg[entry]  <= 1'b0;
          move_reg[entry]       <= 1'b0;
          wdata_reg[entry]      <= 1'b0;
        end else if (alloc_select[entry]) begin
          set_tail_reg[entry]   <= 1'b1;
          set_effect_reg[entry] <= 1'b0;
          set_wait_reg[entry]   <= set_wait_new;
          set_pred_due_reg      <= 1'b0;
          set_pred_out_reg      <= 1'b0;
          line_tail_reg[entry]  <= 1'b1;
          line_wait_reg[entry]  <= line_wait_new;
          move_reg[entry]       <= 1'b0;
          wdata_reg[entry]      <= data_new;
        end else begin
          if (alloc_valid && (set_match[entry] || done_select[entry])) begin
            set_tail_reg[entry] <= 1'b0;
          end
          if (alloc_valid && (line_match[entry] || done_select[entry])) begin
            line_tail_reg[entry] <= 1'b0;
          end
          // A sure release reaches the allocation check only from the next
          // cycle. A new request goes straight to the second pick stage and
          // would otherwise reach the bank input in the outcome cycle.
          if (set_release_now[entry] || self_sure) begin
            set_effect_reg[entry] <= 1'b1;
          end
          if (set_pred_released || set_pred_sure) begin
            set_wait_reg[entry] <= 1'b0;
          end
          set_pred_due_reg <= set_pred_tracked && !bank_track_grant;
          set_pred_out_reg <= set_pred_due_reg;
          if (line_pred_released) begin
            line_wait_reg[entry] <= 1'b0;
          end
          if (released) begin
            move_reg[entry] <= 1'b1;
          end
          if (my_wdata) begin
            wdata_reg[entry] <= 1'b1;
          end
        end
      end

      // Wake bit of the entry's partition in its bank
      reg  woken_reg;
      wire my_wake = bank_wake_valid && (bank_wake_partition == part_reg[entry]);
      wire my_free = bank_free_valid && (bank_free_partition == part_reg[entry]);

      always @(posedge clk) begin
        if (!rst_n) begin
          woken_reg <= 1'b0;
        end else if (alloc_select[entry]) begin
          woken_reg <= alloc_woken;
        end else if (my_wake) begin
          woken_reg <= 1'b1;
        end else if (my_free) begin
          woken_reg <= 1'b0;
        end
      end

      // Request fields, not reset
      always @(posedge clk) begin
        if (alloc_select[entry]) begin
          write_reg[entry]     <= alloc_write;
          part_reg[entry]      <= alloc_partition;
          id_reg[entry]        <= alloc_id;
          bank_reg[entry]      <= alloc_bank;
          set_reg[entry]       <= alloc_set;
          tag_reg[entry]       <= alloc_tag;
          set_pred_reg[entry]  <= set_pred_index;
          line_pred_reg[entry] <= line_pred_index;
        end
        if (out_wait_mshr || out_wait_wbb) begin
          wait_wbb_reg[entry]   <= out_wait_wbb;
          wait_index_reg[entry] <= out_slot;
        end
      end

      // Rank
      always @(posedge clk) begin
        if (alloc_select[entry]) begin
          rank_reg[entry] <= alloc_rank;
        end else if (done_valid && valid[entry] && (rank_reg[entry] > done_rank)) begin
          rank_reg[entry] <= rank_reg[entry] - 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      // Eligibility
      // -----------------------------------------------------------------------
      wire [PART_W-1:0] my_part = part_reg[entry];
      wire [KEY_W-1:0] my_key = {(NUM_BANKS == 1) ? {BANK_W{1'b0}} : bank_reg[entry], my_part};
      wire urgent = urgent_table[my_key];
      wire ready_lookup = (state_reg[entry] == ST_READY) &&
          (move_reg[entry] || (set_chain_free && !line_wait_reg[entry] &&
          (!write_reg[entry] || wdata_reg[entry])));
      wire retried = (state_reg[entry] == ST_RETRY);
      wire ready_retry = retried && grant_table[my_key];
      wire woken_only = retried && !ready_retry && woken_reg;
      wire ready_wbb = (state_reg[entry] == ST_RETRY_WBB) && bank_wbb_free;
      wire selectable = init_done && !picked_reg[entry];
      wire ready = ready_lookup || ready_retry || ready_wbb;
      wire weighted = !urgent || move_reg[entry];
      wire reserved_set = bank_reserve_hold && (bank_reserve_set == set_reg[entry]);
      wire reserved_other = reserved_set && (bank_reserve_partition != my_part);

      // Passed over while held back by the window only
      // The taking partition counts as passed as well, because its take of
      // a younger request skips this one. An urgent take of the entry's set
      // in the previous cycle flags it too, because the bank may take no
      // weighted op at all. The flag stays until the entry holds the
      // reservation or stops being ready in the weighted class, so a pass
      // made while another reservation stands is not lost.
      wire [PART_W-1:0] pass_rel = my_part - bank_pass_base;
      wire passed = bank_pass_valid && (pass_rel <= bank_pass_limit);
      wire holder = bank_reserve_valid && (bank_reserve_entry == INDEX);
      wire urgent_passed = bank_urgent_take && (bank_urgent_take_set == set_reg[entry]);
      wire pass_held = selectable && ((window_hit && passed) || urgent_passed);

      always @(posedge clk) begin
        if (!rst_n) begin
          entry_watch[entry] <= 1'b0;
        end else begin
          entry_watch[entry] <= ready && weighted && !holder && (entry_watch[entry] || pass_held);
        end
      end

      // Only lookups are urgent, so a data movement of an urgent partition
      // waits for the window like every other op. A woken retried request
      // whose grant is not yet possible waits at the second stage among the
      // normal candidates, so that it never hides a younger urgent request.
      // A late reservation holds every urgent lookup of its set, its
      // holder's partition included, and a due reservation holds every other
      // request of the weighted class in the bank.
      wire solo_other = bank_reserve_due && !holder;
      wire slot_closed = bank_write_closed && write_reg[entry];
      assign req_urgent[entry] = selectable && ready && urgent && !move_reg[entry] &&
          !(reserved_set && bank_reserve_late && !holder);
      assign req_normal[entry] = selectable && !window_hit && !reserved_other && !solo_other &&
          !slot_closed && ((ready && weighted) || woken_only);
      assign entry_woken[entry] = woken_only;
      assign entry_ready[entry] = selectable && ready && weighted;
      assign entry_held[entry] = ready && weighted;
      assign entry_retry[entry] = (state_reg[entry] == ST_RETRY);
      assign entry_rank[entry*ENTRY_W+:ENTRY_W] = rank_reg[entry];
      assign entry_bank[entry*BANK_W+:BANK_W] = bank_reg[entry];
      assign entry_part[entry*PART_W+:PART_W] = my_part;
      assign entry_set[entry*SET_W+:SET_W] = set_reg[entry];
      assign entry_op[entry*OP_W+:OP_W] = {1'b0, move_reg[entry], write_reg[entry]};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Presented tags
  // ---------------------------------------------------------------------------
  // The picked flags mark exactly the entries in the dispatch registers, so
  // the tag and the WBB retry state are gathered by them instead of by a mux
  // on the presented entry, whose bits fan out to every entry.
  integer present_bank;
  integer present_entry;
  always @* begin
    present_tag = {(NUM_BANKS * TAG_W) {1'b0}};
    present_wbb = {NUM_BANKS{1'b0}};
    for (present_bank = 0; present_bank < NUM_BANKS; present_bank = present_bank + 1) begin
      for (present_entry = 0; present_entry < REQ_ENTRIES; present_entry = present_entry + 1) begin
        if (picked_reg[present_entry] &&
            ((NUM_BANKS == 1) || (bank_reg[present_entry] == present_bank[BANK_W-1:0]))) begin
          present_tag[present_bank*TAG_W+:TAG_W] = present_tag[present_bank*TAG_W+:TAG_W] |
              tag_reg[present_entry];
          present_wbb[present_bank] = present_wbb[present_bank] ||
              (state_reg[present_entry] == ST_RETRY_WBB);
        end
      end
    end
  end

endmodule
