// =============================================================================
// hw_l2_bank_input.v : bank input arbitration, window check and holds
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_bank_input #(
    parameter integer REQ_ENTRIES   = 128,
    parameter integer SETS_PER_BANK = 1024,
    parameter integer ENTRY_W       = $clog2(REQ_ENTRIES),
    parameter integer SET_W         = $clog2(SETS_PER_BANK),
    parameter integer WINDOW_OPS    = 5
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // Holds
    input  wire                        array_busy,
    input  wire                        slot_free,
    input  wire                        slot_spare,
    input  wire                        pipe_busy,
    // Ops already taken whose window is still open
    input  wire [      WINDOW_OPS-1:0] window_valid,
    input  wire [WINDOW_OPS*SET_W-1:0] window_set,
    // Admission
    input  wire                        op_valid,
    input  wire [         ENTRY_W-1:0] op_entry,
    input  wire [     `HW_L2_OP_W-1:0] op_code,
    input  wire [           SET_W-1:0] op_set,
    input  wire                        op_urgent,
    // Miss unit fill
    input  wire                        fill_valid,
    input  wire [           SET_W-1:0] fill_set,
    input  wire                        fill_has_way,
    input  wire                        fill_line_push,
    input  wire                        fill_victim_push,
    // Walker
    input  wire                        walk_valid,
    input  wire [           SET_W-1:0] walk_set,
    input  wire                        walk_cleaning,
    // Mask commit
    input  wire                        commit_hold,
    output wire                        commit_drained,
    // Takes
    output wire                        take_op,
    output wire                        take_fill,
    output wire                        take_walk
);

  // Data array and push slots are booked ahead from the take: a lookup reads
  // at +2 and a write merges at +5, a fill reads its victim at +2 and writes
  // its line at +3, line pushes go at +4 and data pushes at +5.
  localparam integer HORIZON = 6;
  localparam integer READ_SLOT = 2;
  localparam integer FILL_SLOT = 3;
  localparam integer MERGE_SLOT = 5;
  localparam integer LINE_PUSH_SLOT = 4;
  localparam integer DATA_PUSH_SLOT = 5;

  // ===========================================================================
  // Same-set window
  // ===========================================================================
  reg     op_in_window;
  reg     fill_in_window;
  reg     walk_in_window;
  integer slot;

  always @* begin
    op_in_window   = 1'b0;
    fill_in_window = 1'b0;
    walk_in_window = 1'b0;
    for (slot = 0; slot < WINDOW_OPS; slot = slot + 1) begin
      if (window_valid[slot] && (window_set[slot*SET_W+:SET_W] == op_set)) begin
        op_in_window = 1'b1;
      end
      if (window_valid[slot] && (window_set[slot*SET_W+:SET_W] == fill_set)) begin
        fill_in_window = 1'b1;
      end
      if (window_valid[slot] && (window_set[slot*SET_W+:SET_W] == walk_set)) begin
        walk_in_window = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Bookings
  // ===========================================================================
  reg [HORIZON-1:0] data_booked_reg;
  reg [HORIZON-1:0] push_booked_reg;

  wire op_write = (op_code == `HW_L2_OP_WRITE) || (op_code == `HW_L2_OP_MOVE_WRITE);
  wire op_move_write = (op_code == `HW_L2_OP_MOVE_WRITE);

  wire op_slots_free = !data_booked_reg[READ_SLOT];
  wire               fill_slots_free =
      !(fill_has_way && (data_booked_reg[READ_SLOT] || data_booked_reg[FILL_SLOT])) &&
      !(fill_line_push && push_booked_reg[LINE_PUSH_SLOT]);
  wire walk_slots_free = !data_booked_reg[READ_SLOT];

  // ===========================================================================
  // Commit hold
  // ===========================================================================
  // The urgent lookup presented in the first cycle of a hold stays exempt
  // while it keeps its entry, and the drain waits for it.
  reg hold_seen_reg;
  reg drained_reg;
  reg exempt_valid_reg;
  reg [ENTRY_W-1:0] exempt_entry_reg;

  wire hold_first = commit_hold && !hold_seen_reg;

  // The hold drops in the cycle after every bank shows drained, so the flag
  // can stay high for one cycle without a hold. It leaves as the register,
  // and the control unit reads it only under its own hold.
  assign commit_drained = drained_reg;
  wire               op_exempt = op_valid && op_urgent &&
      (hold_first || (exempt_valid_reg && (op_entry == exempt_entry_reg)));

  // ===========================================================================
  // Readiness of each source
  // ===========================================================================
  wire common_free = !array_busy;

  // The last response slot is kept for urgent lookups, so a latency-class
  // lookup never waits for ingress to drain the other classes' responses.
  wire op_slot_ok = slot_free && (op_urgent || slot_spare);
  wire op_ok = op_valid && common_free && op_slot_ok && op_slots_free && !op_in_window &&
      (!commit_hold || op_exempt);
  wire fill_ok = fill_valid && common_free && fill_slots_free && !fill_in_window && !commit_hold;
  wire walk_ok = walk_valid && common_free && walk_slots_free && !walk_in_window && !commit_hold;

  // ===========================================================================
  // Yield to urgent lookups of the same set
  // ===========================================================================
  // A fill or walker op keeps its place against an urgent lookup of its set
  // only when it was already waiting when the previous urgent lookup of that
  // set was taken.
  reg fill_kept_reg;
  reg [SET_W-1:0] fill_kept_set_reg;
  reg walk_kept_reg;
  reg [SET_W-1:0] walk_kept_set_reg;

  wire urgent_waiting = op_valid && op_urgent;
  wire            fill_yields = urgent_waiting && (fill_set == op_set) &&
      !(fill_kept_reg && (fill_kept_set_reg == fill_set));
  wire            walk_yields = urgent_waiting && (walk_set == op_set) &&
      !(walk_kept_reg && (walk_kept_set_reg == walk_set));

  // ===========================================================================
  // Walker priority slot
  // ===========================================================================
  // The slot lets one urgent lookup of another set that can be taken go
  // first, once per walker op. Without this, the tag writes of ops taken
  // before an urgent lookup, a fill in its turn and the slot add up to one
  // cycle over the reserved-minimum entry bound.
  reg [2:0] slot_count_reg;
  reg slot_open_reg;
  reg slot_passed_reg;
  wire slot_active = walk_valid && (slot_open_reg || (slot_count_reg == 3'd0));
  wire slot_passes = op_ok && op_urgent && !slot_passed_reg && (op_set != walk_set);

  // ===========================================================================
  // Source order
  // ===========================================================================
  reg urgent_turn_reg;
  reg pick_walk;
  reg pick_fill;
  reg pick_op;

  always @* begin
    pick_walk = 1'b0;
    pick_fill = 1'b0;
    pick_op   = 1'b0;
    if (slot_active && walk_ok && !walk_yields && !slot_passes) begin
      pick_walk = 1'b1;
    end else if (fill_ok && !fill_yields && !(op_ok && op_urgent && urgent_turn_reg)) begin
      pick_fill = 1'b1;
    end else if (op_ok) begin
      pick_op = 1'b1;
    end else if (walk_ok && !walk_yields) begin
      pick_walk = 1'b1;
    end
  end

  assign take_op   = pick_op;
  assign take_fill = pick_fill;
  assign take_walk = pick_walk;

  // ===========================================================================
  // State
  // ===========================================================================
  reg [HORIZON-1:0] data_book;
  reg [HORIZON-1:0] push_book;

  always @* begin
    data_book = {HORIZON{1'b0}};
    push_book = {HORIZON{1'b0}};
    if (take_op) begin
      data_book[READ_SLOT] = 1'b1;
      data_book[MERGE_SLOT] = op_write;
      push_book[DATA_PUSH_SLOT] = op_move_write;
    end
    if (take_fill) begin
      data_book[READ_SLOT] = fill_has_way;
      data_book[FILL_SLOT] = fill_has_way;
      push_book[LINE_PUSH_SLOT] = fill_line_push;
      push_book[DATA_PUSH_SLOT] = fill_victim_push;
    end
    if (take_walk) begin
      data_book[READ_SLOT] = 1'b1;
      push_book[DATA_PUSH_SLOT] = walk_cleaning;
    end
  end

  wire urgent_take = take_op && op_urgent;
  wire both_ready = fill_ok && !fill_yields && op_ok && op_urgent;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_booked_reg   <= {HORIZON{1'b0}};
      push_booked_reg   <= {HORIZON{1'b0}};
      hold_seen_reg     <= 1'b0;
      exempt_valid_reg  <= 1'b0;
      exempt_entry_reg  <= {ENTRY_W{1'b0}};
      fill_kept_reg     <= 1'b0;
      fill_kept_set_reg <= {SET_W{1'b0}};
      walk_kept_reg     <= 1'b0;
      walk_kept_set_reg <= {SET_W{1'b0}};
      slot_count_reg    <= 3'd0;
      slot_open_reg     <= 1'b0;
      slot_passed_reg   <= 1'b0;
      urgent_turn_reg   <= 1'b1;
      drained_reg       <= 1'b0;
    end else begin
      data_booked_reg <= (data_booked_reg >> 1) | (data_book >> 1);
      push_booked_reg <= (push_booked_reg >> 1) | (push_book >> 1);

      // Commit hold and its exempt lookup
      hold_seen_reg   <= commit_hold;
      if (!commit_hold || take_op) begin
        exempt_valid_reg <= 1'b0;
      end else if (op_exempt) begin
        exempt_valid_reg <= 1'b1;
        exempt_entry_reg <= op_entry;
      end else begin
        exempt_valid_reg <= 1'b0;
      end
      drained_reg    <= commit_hold && !(op_exempt && !take_op) && !take_op && !take_fill &&
          !take_walk && !pipe_busy;

      // Fill and walker places against urgent lookups
      if (!fill_valid || take_fill) begin
        fill_kept_reg <= 1'b0;
      end else if (urgent_take && (fill_set == op_set)) begin
        fill_kept_reg     <= 1'b1;
        fill_kept_set_reg <= op_set;
      end
      if (!walk_valid || take_walk) begin
        walk_kept_reg <= 1'b0;
      end else if (urgent_take && (walk_set == op_set)) begin
        walk_kept_reg     <= 1'b1;
        walk_kept_set_reg <= op_set;
      end

      // Priority slot, one cycle in eight
      slot_count_reg <= slot_count_reg + 3'd1;
      slot_open_reg  <= slot_active && !take_walk;
      if (!walk_valid || take_walk) begin
        slot_passed_reg <= 1'b0;
      end else if (slot_active && urgent_take) begin
        slot_passed_reg <= 1'b1;
      end

      // Turn between fills and urgent lookups
      if (both_ready && take_op) begin
        urgent_turn_reg <= 1'b0;
      end else if (both_ready && take_fill) begin
        urgent_turn_reg <= 1'b1;
      end
    end
  end

endmodule
