// =============================================================================
// hw_l2_admit_pick.v : second pick stage and dispatch register of a bank
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_admit_pick #(
    parameter integer NUM_PARTITIONS = 64,
    parameter integer REQ_ENTRIES    = 128,
    parameter integer NUM_CANDS      = 9,
    parameter integer SET_W          = 10,
    // Derived widths
    parameter integer ENTRY_W        = $clog2(REQ_ENTRIES),
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer OP_W           = `HW_L2_OP_W,
    parameter integer WIN_SLOTS      = `HW_L2_WIN_SLOTS,
    parameter integer WEIGHT_W       = 4,
    parameter integer CAND_W         = 2 * ENTRY_W + 2 * PART_W + SET_W + OP_W + 1
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               init_done,
    // Candidates, the last one the request presented in the previous cycle
    input  wire [              NUM_CANDS-1:0] urgent_valid,
    input  wire [       NUM_CANDS*CAND_W-1:0] urgent_cand,
    input  wire [              NUM_CANDS-1:0] urgent_more,
    input  wire [              NUM_CANDS-1:0] normal_valid,
    input  wire [       NUM_CANDS*CAND_W-1:0] normal_cand,
    input  wire [              NUM_CANDS-1:0] normal_alone,
    // Normal candidates sorted against the partition after the base
    input  wire [              NUM_CANDS-1:0] next_valid,
    input  wire [       NUM_CANDS*CAND_W-1:0] next_cand,
    input  wire [              NUM_CANDS-1:0] next_alone,
    // Completion of the previous cycle, to age the rank of the held op
    input  wire                               done_valid,
    input  wire [                ENTRY_W-1:0] done_rank,
    // Window export of the bank
    input  wire [              WIN_SLOTS-1:0] window_valid,
    input  wire [        WIN_SLOTS*SET_W-1:0] window_set,
    // Set reservation of the bank
    input  wire                               reserve_valid,
    input  wire [                  SET_W-1:0] reserve_set,
    input  wire [                 PART_W-1:0] reserve_partition,
    input  wire [                ENTRY_W-1:0] reserve_entry,
    input  wire                               reserve_due,
    input  wire                               reserve_late,
    // Grants and urgency from the counts at the start of the cycle, grants
    // after the take of the held op, and the write slot
    input  wire [         NUM_PARTITIONS-1:0] grant_hold,
    input  wire [         NUM_PARTITIONS-1:0] grant_load,
    input  wire [         NUM_PARTITIONS-1:0] urgent_now,
    input  wire                               write_allow,
    input  wire                               write_blocked,
    input  wire                               write_closed,
    input  wire                               wbb_free,
    input  wire                               held_wbb,
    output wire                               write_want,
    output wire                               write_urgent,
    output wire                               write_hold,
    output wire                               write_hold_urgent,
    // Configuration
    input  wire [NUM_PARTITIONS*WEIGHT_W-1:0] cfg_weight,
    input  wire [         NUM_PARTITIONS-1:0] cfg_latency_class,
    // Dispatch register
    output reg                                m_op_valid,
    input  wire                               m_op_ready,
    output reg  [                ENTRY_W-1:0] m_op_entry,
    output reg  [                   OP_W-1:0] m_op_code,
    output reg  [                 PART_W-1:0] m_op_partition,
    output reg  [                  SET_W-1:0] m_op_set,
    output reg                                m_op_grant,
    output reg                                m_op_latency,
    output reg                                m_op_urgent,
    // Entry events
    output wire                               pick_valid,
    output wire [                ENTRY_W-1:0] pick_entry,
    output wire                               drop_valid,
    output wire [                ENTRY_W-1:0] drop_entry,
    // Round-robin base after the take of this cycle, and its parts for the
    // first stage
    output wire [                 PART_W-1:0] rr_base,
    output wire [                 PART_W-1:0] idle_base,
    output wire [                 PART_W-1:0] take_base,
    output wire                               take_moves,
    // Take of this cycle in the weighted class, which passes over the
    // partitions that sort before the taken one
    output wire                               pass_valid,
    output wire [                 PART_W-1:0] pass_base,
    output wire [                 PART_W-1:0] pass_limit
);


  // Bit of a per-partition vector, for any partition count
  function part_bit;
    input [NUM_PARTITIONS-1:0] vector;
    input [PART_W-1:0] partition;
    begin
      part_bit = |(vector & ({{(NUM_PARTITIONS - 1) {1'b0}}, 1'b1} << partition));
    end
  endfunction

  // Candidate fields, least significant first
  localparam integer RETRY_LSB = 0;
  localparam integer OP_LSB = RETRY_LSB + 1;
  localparam integer SET_LSB = OP_LSB + OP_W;
  localparam integer PART_LSB = SET_LSB + SET_W;
  localparam integer REL_LSB = PART_LSB + PART_W;
  localparam integer RANK_LSB = REL_LSB + PART_W;
  localparam integer ENTRY_LSB = RANK_LSB + ENTRY_W;
  localparam integer NEWEST = NUM_CANDS - 1;
  localparam [WEIGHT_W-1:0] WEIGHT_ONE = 1;
  localparam [PART_W-1:0] PART_ONE = 1;
  localparam [ENTRY_W-1:0] RANK_ONE = 1;

  reg                 retry_reg;
  reg  [ ENTRY_W-1:0] held_rank_reg;
  reg  [  PART_W-1:0] rr_part_reg;
  reg  [WEIGHT_W-1:0] rr_count_reg;
  reg  [  PART_W-1:0] base_used_reg;

  wire                taken = m_op_valid && m_op_ready;
  wire                waiting = m_op_valid && !m_op_ready;

  // ---------------------------------------------------------------------------
  // Weighted round-robin pointer
  // ---------------------------------------------------------------------------
  // The pointer stays on a partition for WEIGHT taken ops of the weighted
  // class (a weight of 0 counts as 1). An op presented but not taken counts
  // nothing. The base is the partition that sorts first, and it already
  // counts the take of this cycle.
  localparam integer PART_SLOTS = 1 << PART_W;

  wire [PART_SLOTS*WEIGHT_W-1:0] weight_all;

  generate
    if (PART_SLOTS > NUM_PARTITIONS) begin : g_pad
      assign weight_all = {{((PART_SLOTS - NUM_PARTITIONS) * WEIGHT_W) {1'b0}}, cfg_weight};
    end else begin : g_full
      assign weight_all = cfg_weight;
    end
  endgenerate

  wire count_take = taken && !m_op_urgent;
  wire same_part = (m_op_partition == rr_part_reg);
  wire [WEIGHT_W-1:0] count_taken = !same_part ? WEIGHT_ONE :
      (rr_count_reg == {WEIGHT_W{1'b1}}) ? rr_count_reg : rr_count_reg + WEIGHT_ONE;
  wire [PART_W-1:0] rr_part_next = count_take ? m_op_partition : rr_part_reg;
  wire [WEIGHT_W-1:0] rr_count_next = count_take ? count_taken : rr_count_reg;

  // Base for both outcomes of the take, from registers, so that the take
  // only selects
  wire [WEIGHT_W-1:0] weight_idle = weight_all[rr_part_reg*WEIGHT_W+:WEIGHT_W];
  wire [WEIGHT_W-1:0] weight_taken = weight_all[m_op_partition*WEIGHT_W+:WEIGHT_W];
  wire [WEIGHT_W-1:0] limit_idle = (weight_idle == {WEIGHT_W{1'b0}}) ? WEIGHT_ONE : weight_idle;
  wire [WEIGHT_W-1:0] limit_taken = (weight_taken == {WEIGHT_W{1'b0}}) ? WEIGHT_ONE : weight_taken;
  wire stay_idle = (rr_count_reg < limit_idle);
  wire stay_taken = (count_taken < limit_taken);
  wire [PART_W-1:0] base_idle = stay_idle ? rr_part_reg : rr_part_reg + PART_ONE;
  wire [PART_W-1:0] base_taken = m_op_urgent ? base_idle :
      stay_taken ? m_op_partition : m_op_partition + PART_ONE;

  assign rr_base = taken ? base_taken : base_idle;

  // The first stage orders its entries for both outcomes of the take. After a
  // take the base is take_base, or the partition after it when take_moves is
  // set, which comes later from the weight lookup.
  assign idle_base = base_idle;
  assign take_base = m_op_urgent ? base_idle : m_op_partition;
  assign take_moves = !m_op_urgent && !stay_taken;

  assign pass_valid = count_take;
  assign pass_base = base_idle;
  assign pass_limit = m_op_partition - base_idle;

  // The first stage sorted this cycle's candidates against the base of the
  // previous cycle and against the partition after it. When the base moves
  // further, a group winner of a partition that it passed may hide older
  // entries of any partition, so the weighted class waits one cycle.
  // Every compare is made for both outcomes of the weight check, which then
  // only selects.
  wire [PART_W-1:0] base_after = base_used_reg + PART_ONE;
  wire after_idle = (base_idle == base_after);
  wire same_idle = (base_idle == base_used_reg);
  wire same_stay = (m_op_partition == base_used_reg);
  wire same_move = (m_op_partition + PART_ONE == base_used_reg);
  wire after_stay = (m_op_partition == base_after);
  wire after_move = (m_op_partition + PART_ONE == base_after);
  wire after_taken = m_op_urgent ? after_idle : stay_taken ? after_stay : after_move;
  wire same_taken = m_op_urgent ? same_idle : stay_taken ? same_stay : same_move;
  wire use_same = taken ? same_taken : same_idle;
  wire use_next = taken ? after_taken : after_idle;

  // A group winner that was granted in the request table and has lost its
  // grant since may hide the rest of its group in the same way, unless it is
  // a woken winner alone in its group. A winner of the second order that is
  // in the dispatch register has no stand-in and hides its group too.
  reg stale_same;
  reg stale_next;
  integer group_cand;
  always @* begin
    stale_same = 1'b0;
    stale_next = 1'b0;
    for (group_cand = 0; group_cand < NEWEST; group_cand = group_cand + 1) begin
      if (normal_valid[group_cand] && !normal_alone[group_cand] &&
          normal_cand[group_cand*CAND_W+RETRY_LSB] &&
          !part_bit(
              grant_hold, normal_cand[group_cand*CAND_W+PART_LSB+:PART_W]
          )) begin
        stale_same = 1'b1;
      end
      if (next_valid[group_cand] && !next_alone[group_cand] &&
          next_cand[group_cand*CAND_W+RETRY_LSB] &&
          !part_bit(
              grant_hold, next_cand[group_cand*CAND_W+PART_LSB+:PART_W]
          )) begin
        stale_next = 1'b1;
      end
      if (next_valid[group_cand] && m_op_valid &&
          (next_cand[group_cand*CAND_W+ENTRY_LSB+:ENTRY_W] == m_op_entry)) begin
        stale_next = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_part_reg   <= {PART_W{1'b0}};
      rr_count_reg  <= {WEIGHT_W{1'b0}};
      base_used_reg <= {PART_W{1'b0}};
    end else begin
      rr_part_reg   <= rr_part_next;
      rr_count_reg  <= rr_count_next;
      base_used_reg <= rr_base;
    end
  end

  // ---------------------------------------------------------------------------
  // Recalled op
  // ---------------------------------------------------------------------------
  // An op replaced at the input is hidden from the first stage for two more
  // cycles, so it is offered here again in the cycle after its drop. It is
  // older than the newest request, and its rank is aged like the held one.
  localparam integer ALL_CANDS = NUM_CANDS + 1;

  reg recall_valid_reg;
  reg recall_urgent_reg;
  reg recall_held_reg;
  reg recall_wbb_reg;
  reg [CAND_W-1:0] recall_cand_reg;

  wire [ALL_CANDS-1:0] urgent_valid_all = {
    recall_valid_reg && recall_urgent_reg && !recall_held_reg, urgent_valid
  };
  wire [ALL_CANDS-1:0] urgent_more_all = {1'b0, urgent_more};
  // A recalled move retried for a full WBB waits for m_wbb_free like its
  // first pick. A released move needs no free entry.
  wire [ALL_CANDS-1:0] normal_valid_all = {
    recall_valid_reg && !recall_urgent_reg && (!recall_wbb_reg || wbb_free), normal_valid
  };
  wire [ALL_CANDS-1:0] next_valid_all = {normal_valid_all[NUM_CANDS], next_valid};
  wire [ALL_CANDS*CAND_W-1:0] urgent_cand_all = {recall_cand_reg, urgent_cand};
  wire [ALL_CANDS*CAND_W-1:0] same_cand_all = {recall_cand_reg, normal_cand};
  wire [ALL_CANDS*CAND_W-1:0] next_cand_all = {recall_cand_reg, next_cand};

  // ---------------------------------------------------------------------------
  // Candidate checks
  // ---------------------------------------------------------------------------
  // A candidate already in the dispatch register is skipped. An urgent
  // candidate must still be urgent in the next cycle. A normal candidate is
  // skipped while its set is in the exported window, is the set of the op
  // in the dispatch register, which the bank takes this cycle at the
  // earliest, or is reserved for another partition. A write is skipped in
  // the cycle after an urgent write of another bank waited at its input.
  // A retried candidate needs a grant. The reservation checks of normal candidates repeat those
  // of the request table for the newest request, the recalled op and group
  // winners judged before the reservation changed. Urgent candidates are
  // checked against a late reservation a cycle earlier, before they reach
  // this stage, to keep the check off the paths of the dispatch register.
  //
  // A group winner that fails these checks but has younger urgent entries
  // behind it blocks every younger candidate, because one of those entries
  // may be the oldest one eligible. For the read order an urgent write with
  // entries behind it blocks in the same way.
  wire [ALL_CANDS-1:0] urgent_ok;
  wire [ALL_CANDS-1:0] urgent_block;
  wire [ALL_CANDS-1:0] read_ok;
  wire [ALL_CANDS-1:0] read_block;

  genvar cand;
  generate
    for (cand = 0; cand < ALL_CANDS; cand = cand + 1) begin : g_check
      wire [CAND_W-1:0] u_fields = urgent_cand_all[cand*CAND_W+:CAND_W];
      wire u_in_register = m_op_valid && (u_fields[ENTRY_LSB+:ENTRY_W] == m_op_entry);
      wire u_granted = !u_fields[RETRY_LSB] || part_bit(grant_hold, u_fields[PART_LSB+:PART_W]);
      wire u_still = part_bit(urgent_now, u_fields[PART_LSB+:PART_W]);
      assign urgent_ok[cand] = urgent_valid_all[cand] && !u_in_register && u_granted && u_still;
      assign urgent_block[cand] = urgent_valid_all[cand] && !u_in_register && !(u_granted && u_still) &&
          urgent_more_all[cand];
      wire u_write = (u_fields[OP_LSB+:OP_W] == `HW_L2_OP_WRITE);
      assign read_ok[cand] = urgent_ok[cand] && !u_write;
      assign read_block[cand] = urgent_block[cand] || (urgent_ok[cand] && u_write && urgent_more_all[cand]);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Oldest urgent, then nearest partition and oldest normal
  // ---------------------------------------------------------------------------
  // The newest candidate is younger than every group winner.
  wire [ALL_CANDS-1:0] urgent_win;
  wire [ALL_CANDS-1:0] read_win;

  generate
    for (cand = 0; cand < ALL_CANDS; cand = cand + 1) begin : g_order
      wire [ENTRY_W-1:0] u_rank = urgent_cand_all[cand*CAND_W+RANK_LSB+:ENTRY_W];

      reg u_lose;
      reg r_lose;
      reg u_older;
      integer other;
      always @* begin
        u_lose = 1'b0;
        r_lose = 1'b0;
        for (other = 0; other < ALL_CANDS; other = other + 1) begin
          if (other != cand) begin
            u_older = (cand == NEWEST) ||
                ((other != NEWEST) && (urgent_cand_all[other*CAND_W+RANK_LSB+:ENTRY_W] < u_rank));
            if ((urgent_ok[other] || urgent_block[other]) && u_older) begin
              u_lose = 1'b1;
            end
            if ((read_ok[other] || read_block[other]) && u_older) begin
              r_lose = 1'b1;
            end
          end
        end
      end

      assign urgent_win[cand] = urgent_ok[cand] && !u_lose;
      assign read_win[cand]   = read_ok[cand] && !r_lose;
    end
  endgenerate

  reg [CAND_W-1:0] urgent_pick;
  reg [CAND_W-1:0] read_pick;
  integer member;
  always @* begin
    urgent_pick = {CAND_W{1'b0}};
    read_pick   = {CAND_W{1'b0}};
    for (member = 0; member < ALL_CANDS; member = member + 1) begin
      if (urgent_win[member]) begin
        urgent_pick = urgent_pick | urgent_cand_all[member*CAND_W+:CAND_W];
      end
      if (read_win[member]) begin
        read_pick = read_pick | urgent_cand_all[member*CAND_W+:CAND_W];
      end
    end
  end

  wire any_urgent = (|urgent_ok) || (|urgent_block);
  wire urgent_found = |urgent_win;
  wire read_found = |read_win;
  wire read_newest = read_win[NEWEST];
  wire urgent_newest = urgent_win[NEWEST];

  // ---------------------------------------------------------------------------
  // Nearest partition and oldest normal, in both orders
  // ---------------------------------------------------------------------------
  // Each order is checked and sorted on its own and at most one is in use,
  // so the take gates only the results of each order, which merge by OR.
  // Candidates carry their distance from the base of the previous cycle,
  // and one less counts from the partition after it.
  wire [PART_W-1:0] held_rel_same = m_op_partition - base_used_reg;
  wire [PART_W-1:0] held_rel_next = m_op_partition - base_after;

  wire [1:0] view_any;
  wire [1:0] view_newest;
  wire [1:0] view_first;
  wire [1:0] view_urgent;
  wire [2*CAND_W-1:0] view_pick;

  genvar view;
  generate
    for (view = 0; view < 2; view = view + 1) begin : g_view
      wire in_use = (view == 0) ? use_same && !stale_same : use_next && !stale_next;
      wire [ALL_CANDS-1:0] valid_all = (view == 0) ? normal_valid_all : next_valid_all;
      wire [ALL_CANDS*CAND_W-1:0] cand_all = (view == 0) ? same_cand_all : next_cand_all;
      wire [PART_W-1:0] held_rel = (view == 0) ? held_rel_same : held_rel_next;
      wire [PART_W-1:0] rel_offset = (view == 0) ? {PART_W{1'b0}} : PART_ONE;

      wire [ALL_CANDS-1:0] ok;
      wire [ALL_CANDS-1:0] lookup_urgent;
      wire [ALL_CANDS*PART_W-1:0] rel;
      wire [ALL_CANDS-1:0] win;

      for (cand = 0; cand < ALL_CANDS; cand = cand + 1) begin : g_check
        wire [CAND_W-1:0] fields = cand_all[cand*CAND_W+:CAND_W];
        wire [SET_W-1:0] set = fields[SET_LSB+:SET_W];
        wire [OP_W-1:0] op = fields[OP_LSB+:OP_W];
        wire in_register = m_op_valid && (fields[ENTRY_LSB+:ENTRY_W] == m_op_entry);
        wire granted = !fields[RETRY_LSB] || part_bit(grant_hold, fields[PART_LSB+:PART_W]);
        wire is_lookup = (op == `HW_L2_OP_READ) || (op == `HW_L2_OP_WRITE);

        wire reserved_other = reserve_valid && (reserve_set == set) &&
            (reserve_partition != fields[PART_LSB+:PART_W]);
        wire solo_other = reserve_due && (fields[ENTRY_LSB+:ENTRY_W] != reserve_entry);
        wire slot_closed = write_closed && op[0];

        reg blocked;
        integer slot;
        always @* begin
          blocked = (m_op_valid && (m_op_set == set)) || reserved_other || solo_other || slot_closed;
          for (slot = 0; slot < WIN_SLOTS; slot = slot + 1) begin
            if (window_valid[slot] && (window_set[slot*SET_W+:SET_W] == set)) begin
              blocked = 1'b1;
            end
          end
        end

        assign rel[cand*PART_W+:PART_W] = fields[REL_LSB+:PART_W] - rel_offset;
        assign lookup_urgent[cand] = is_lookup && part_bit(urgent_now, fields[PART_LSB+:PART_W]);
        assign ok[cand] = valid_all[cand] && !in_register && !blocked && granted;
      end

      for (cand = 0; cand < ALL_CANDS; cand = cand + 1) begin : g_order
        wire    [ENTRY_W-1:0] rank = cand_all[cand*CAND_W+RANK_LSB+:ENTRY_W];
        wire    [ PART_W-1:0] my_rel = rel[cand*PART_W+:PART_W];

        reg                   lose;
        integer               other;
        always @* begin
          lose = 1'b0;
          for (other = 0; other < ALL_CANDS; other = other + 1) begin
            if ((other != cand) && ok[other] &&
                ((rel[other*PART_W+:PART_W] < my_rel) ||
                 ((rel[other*PART_W+:PART_W] == my_rel) && ((cand == NEWEST) ||
                 ((other != NEWEST) && (cand_all[other*CAND_W+RANK_LSB+:ENTRY_W] < rank)))))) begin
              lose = 1'b1;
            end
          end
        end

        assign win[cand] = ok[cand] && !lose;
      end

      reg     [CAND_W-1:0] pick_fields;
      reg     [PART_W-1:0] pick_rel;
      integer              pick_member;
      always @* begin
        pick_fields = {CAND_W{1'b0}};
        pick_rel = {PART_W{1'b0}};
        for (pick_member = 0; pick_member < ALL_CANDS; pick_member = pick_member + 1) begin
          if (win[pick_member]) begin
            pick_fields = pick_fields | cand_all[pick_member*CAND_W+:CAND_W];
            pick_rel = pick_rel | rel[pick_member*PART_W+:PART_W];
          end
        end
      end

      assign view_any[view] = in_use && (|ok);
      assign view_newest[view] = in_use && win[NEWEST];
      assign view_urgent[view] = in_use && (|(win & lookup_urgent));
      assign view_pick[view*CAND_W+:CAND_W] = {CAND_W{in_use}} & pick_fields;
      assign view_first[view] = (pick_rel < held_rel) ||
          ((pick_rel == held_rel) && !win[NEWEST] && (pick_fields[RANK_LSB+:ENTRY_W] < held_rank_reg));
    end
  endgenerate

  wire any_normal = |view_any;
  wire normal_newest = |view_newest;
  wire normal_pick_urgent = |view_urgent;
  wire [CAND_W-1:0] normal_pick = view_pick[0+:CAND_W] | view_pick[CAND_W+:CAND_W];
  wire normal_first = |(view_any & view_first);

  // ---------------------------------------------------------------------------
  // Held op against the best candidate
  // ---------------------------------------------------------------------------
  // An op not taken stays presented unless a candidate goes before it: an
  // older urgent lookup before an urgent one, any urgent lookup or a nearer or
  // older normal op before a normal one. A held retried op that has lost its
  // grant is withdrawn, since without one it would retry.

  // The held partition is also kept one-hot, so that its grant and class are
  // looked up without the fan-out of m_op_partition on the load path. Like
  // m_op_partition it has no reset, and it matches it from the first load on.
  reg [NUM_PARTITIONS-1:0] held_onehot_reg;

  wire held_write = (m_op_code == `HW_L2_OP_WRITE) || (m_op_code == `HW_L2_OP_MOVE_WRITE);
  wire held_lookup = (m_op_code == `HW_L2_OP_READ) || (m_op_code == `HW_L2_OP_WRITE);
  wire held_needs_grant = (m_op_code != `HW_L2_OP_MOVE_WRITE);
  wire held_grant = held_needs_grant && |(grant_hold & held_onehot_reg);
  wire held_ok = waiting && (!retry_reg || held_grant);

  wire urgent_first = !urgent_newest && (urgent_pick[RANK_LSB+:ENTRY_W] < held_rank_reg);
  wire read_first = !read_newest && (read_pick[RANK_LSB+:ENTRY_W] < held_rank_reg);
  // The held op is judged by its partition's present urgency, so a partition
  // that leaves the urgent class does not keep its op ahead of urgent ones.
  wire held_urgent = held_lookup && |(urgent_now & held_onehot_reg);
  // A reserved op is replaced only by an urgent lookup. A weighted op of
  // another partition in its place would move the pointer past its
  // partition when taken.
  wire held_reserved = reserve_valid && (reserve_entry == m_op_entry);
  wire beats_held = !held_ok ||
      (held_urgent ? (any_urgent && urgent_first) :
       (any_urgent || (any_normal && normal_first && !held_reserved)));
  wire read_beats_held = !held_ok || !held_urgent || read_first;

  // An urgent write that waits for the write slot behind an urgent write of
  // another bank gives way to the oldest urgent read while an op is held, so
  // that it never keeps older reads behind that op. An idle bank waits for
  // the slot instead, because the read would be presented after the write
  // may have had its turn. The slot state is taken from the bank inputs, not
  // from the write arbiter, to keep the arbiter off the pick select.
  wire urgent_write = |(urgent_win & ~read_ok);
  wire use_read = urgent_write && write_blocked && held_ok;
  wire use_urgent = any_urgent;
  wire [CAND_W-1:0] first_pick = use_urgent ? urgent_pick : normal_pick;
  wire [OP_W-1:0] first_op = first_pick[OP_LSB+:OP_W];
  wire first_write = (first_op == `HW_L2_OP_WRITE) || (first_op == `HW_L2_OP_MOVE_WRITE);
  wire [CAND_W-1:0] pick = use_read ? read_pick : first_pick;
  wire first_newest = use_urgent ? urgent_newest : normal_newest;

  wire [ENTRY_W-1:0] pick_index = pick[ENTRY_LSB+:ENTRY_W];
  wire [OP_W-1:0] pick_op = pick[OP_LSB+:OP_W];
  wire [PART_W-1:0] pick_part = pick[PART_LSB+:PART_W];
  wire pick_needs_grant = (pick_op != `HW_L2_OP_MOVE_WRITE);

  // ---------------------------------------------------------------------------
  // Dispatch register
  // ---------------------------------------------------------------------------
  // A held write that loses the write slot to an urgent write of another bank
  // is withdrawn.
  wire load_first = beats_held && (!first_write || write_allow) && (!any_urgent || urgent_found);
  wire load_read = read_found && read_beats_held;
  wire load = init_done && (any_urgent || any_normal) && (use_read ? load_read : load_first);
  wire keep = !load && held_ok && (!held_write || write_allow);

  // Candidates are judged by the grants before this cycle's take, which is
  // known too late for the order. When the held op is taken, the new op's
  // grant is taken from the counts after the take, and a retried op that
  // loses its grant that way is not loaded. The bank input then idles for
  // one cycle.
  wire pick_grant_idle = part_bit(grant_hold, pick_part);
  wire pick_grant_taken = part_bit(grant_load, pick_part);
  wire pick_grant = pick_needs_grant && (taken ? pick_grant_taken : pick_grant_idle);
  wire cancel = taken && pick[RETRY_LSB] && pick_needs_grant && !pick_grant_taken;
  wire load_valid = load && !cancel;

  assign write_want = (any_urgent || any_normal) && first_write;
  assign write_urgent = init_done && urgent_found && beats_held && first_write;
  assign write_hold = waiting && held_write;
  assign write_hold_urgent = write_hold && m_op_urgent;
  assign pick_valid = load_valid;
  assign pick_entry = pick_index;
  assign drop_valid = waiting && !keep;
  assign drop_entry = m_op_entry;

  // Latency bit looked up for both sources, so the load selects last
  wire pick_latency = part_bit(cfg_latency_class, pick_part);
  wire held_latency = |(cfg_latency_class & held_onehot_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      m_op_valid <= 1'b0;
    end else begin
      m_op_valid <= load_valid || keep;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      m_op_entry     <= pick_index;
      m_op_code      <= pick_op;
      m_op_partition <= pick_part;
      m_op_set       <= pick[SET_LSB+:SET_W];
      m_op_grant     <= pick_grant;
      m_op_urgent    <= use_urgent || normal_pick_urgent;
      retry_reg      <= pick[RETRY_LSB];
    end else begin
      m_op_grant  <= held_grant;
      m_op_urgent <= held_urgent;
    end
    m_op_latency <= load ? pick_latency : held_latency;
  end

  // Held partition, one-hot
  always @(posedge clk) begin
    if (load) begin
      held_onehot_reg <= {{(NUM_PARTITIONS - 1) {1'b0}}, 1'b1} << pick_part;
    end
  end

  // ---------------------------------------------------------------------------
  // Rank of the held op
  // ---------------------------------------------------------------------------
  // Group winners carry the rank of the previous cycle, so the held rank is
  // kept one cycle behind as well and aged by the completion of the cycle
  // before. The newest candidate already carries the rank of its own cycle.
  // Every source is aged before the selects, so that the load comes last.
  wire [ENTRY_W-1:0] read_rank = read_pick[RANK_LSB+:ENTRY_W];
  wire [ENTRY_W-1:0] first_rank = first_pick[RANK_LSB+:ENTRY_W];
  wire read_ages = done_valid && (read_rank > done_rank) && !read_newest;
  wire first_ages = done_valid && (first_rank > done_rank) && !first_newest;
  wire held_ages = done_valid && (held_rank_reg > done_rank);
  wire [ENTRY_W-1:0] read_rank_aged = read_rank - (read_ages ? RANK_ONE : {ENTRY_W{1'b0}});
  wire [ENTRY_W-1:0] first_rank_aged = first_rank - (first_ages ? RANK_ONE : {ENTRY_W{1'b0}});
  wire [ENTRY_W-1:0] held_rank_aged = held_rank_reg - (held_ages ? RANK_ONE : {ENTRY_W{1'b0}});
  wire [ENTRY_W-1:0] pick_rank_aged = use_read ? read_rank_aged : first_rank_aged;

  always @(posedge clk) begin
    held_rank_reg <= load ? pick_rank_aged : held_rank_aged;
  end

  // Recalled op: the dropped op with its aged rank
  always @(posedge clk) begin
    if (!rst_n) begin
      recall_valid_reg <= 1'b0;
    end else begin
      recall_valid_reg <= drop_valid;
    end
  end

  always @(posedge clk) begin
    recall_urgent_reg <= held_urgent;
    recall_held_reg <= reserve_late && (reserve_set == m_op_set);
    recall_wbb_reg <= held_wbb;
    recall_cand_reg <= {
      m_op_entry,
      held_rank_aged,
      m_op_partition - rr_base,
      m_op_partition,
      m_op_set,
      m_op_code,
      retry_reg
    };
  end

endmodule
