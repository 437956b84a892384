// =============================================================================
// hw_l2_miss_chk.sv : miss unit slot, WBB and forcing invariants
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_miss_chk #(
    parameter integer MSHRS_PER_BANK = 16,
    parameter integer MSHR_TARGETS   = 4,
    parameter integer WBB_ENTRIES    = 16,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer REQ_ENTRIES    = 128,
    parameter integer LINE_W         = 34,
    parameter integer ENTRY_W        = 7,
    parameter integer SET_W          = 10,
    parameter integer TAG_W          = 22,
    parameter integer WAY_W          = 4,
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer MSHR_W         = `HW_L2_M_INDEX_W,
    parameter integer WBB_W          = `HW_L2_M_INDEX_W,
    parameter integer MSHR_BITS      = $clog2(MSHRS_PER_BANK),
    parameter integer ENTRY_BITS     = $clog2(WBB_ENTRIES)
) (
    input logic                             clk,
    input logic                             rst_n,
    // Ports
    input logic [       MSHRS_PER_BANK-1:0] m_rd_pending,
    input logic [MSHRS_PER_BANK*PART_W-1:0] m_rd_partition,
    input logic [MSHRS_PER_BANK*LINE_W-1:0] m_rd_line,
    input logic                             rd_issue_here,
    input logic [               MSHR_W-1:0] s_rd_issue_mshr,
    input logic [          WBB_ENTRIES-1:0] m_wr_pending,
    input logic [   WBB_ENTRIES*PART_W-1:0] m_wr_partition,
    input logic [   WBB_ENTRIES*LINE_W-1:0] m_wr_line,
    input logic [          WBB_ENTRIES-1:0] m_wr_forced,
    input logic                             m_wr_force,
    input logic [                WBB_W-1:0] m_wr_force_entry,
    input logic                             wr_issue_here,
    input logic [                WBB_W-1:0] s_wr_issue_entry,
    input logic                             s_wr_done_valid,
    input logic [                WBB_W-1:0] s_wr_done_entry,
    input logic                             s_fill_valid,
    input logic [               MSHR_W-1:0] s_fill_mshr,
    input logic                             s_fill_beat,
    input logic                             m_free_valid,
    input logic [               PART_W-1:0] m_free_partition,
    input logic [               MSHR_W-1:0] m_free_mshr,
    input logic                             m_next_mshr_valid,
    input logic [               MSHR_W-1:0] m_next_mshr,
    input logic                             s_alloc_valid,
    input logic [               MSHR_W-1:0] s_alloc_mshr,
    input logic [              ENTRY_W-1:0] s_alloc_entry,
    input logic [               PART_W-1:0] s_alloc_partition,
    input logic                             s_merge_valid,
    input logic [               MSHR_W-1:0] s_merge_mshr,
    input logic [              ENTRY_W-1:0] s_merge_entry,
    input logic                             s_fill_done_valid,
    input logic [               MSHR_W-1:0] s_fill_done_mshr,
    input logic                             m_release_mshr_valid,
    input logic [               MSHR_W-1:0] m_release_mshr,
    input logic                             m_release_wbb_valid,
    input logic [                WBB_W-1:0] m_release_wbb,
    input logic                             s_wbb_push_valid,
    input logic                             m_answer_valid,
    input logic                             m_answer_ready,
    input logic [              ENTRY_W-1:0] m_answer_entry,
    input logic [                      1:0] m_answer_resp,
    input logic                             m_fill_op_valid,
    input logic                             m_fill_op_ready,
    input logic [               MSHR_W-1:0] m_fill_op_mshr,
    input logic [                SET_W-1:0] m_fill_op_set,
    input logic [                TAG_W-1:0] m_fill_op_tag,
    input logic [               PART_W-1:0] m_fill_op_partition,
    input logic                             m_fill_op_has_way,
    input logic [                WAY_W-1:0] m_fill_op_way,
    input logic                             m_fill_op_error,
    input logic                             m_fill_op_dirty,
    input logic                             m_fill_op_clean,
    input logic                             m_fill_op_victim_valid,
    input logic [                TAG_W-1:0] m_fill_op_victim_tag,
    input logic                             m_fill_op_victim_dirty,
    input logic [         `HW_L2_SRC_W-1:0] s_alloc_source,
    input logic [               MSHR_W-1:0] s_alloc_copy_mshr,
    input logic [        `HW_L2_PUSH_W-1:0] s_wbb_push_kind,
    input logic [               MSHR_W-1:0] s_wbb_push_mshr,
    input logic                             s_mark_valid,
    input logic                             s_mark_clean,
    input logic                             m_mark_busy,
    // Internal state
    input logic [       MSHRS_PER_BANK-1:0] mshr_valid,
    input logic [       MSHRS_PER_BANK-1:0] mshr_way_valid,
    input logic [       MSHRS_PER_BANK-1:0] target_free,
    input logic [          WBB_ENTRIES-1:0] entry_live,
    input logic [           ENTRY_BITS-1:0] push_entry,
    input logic                             cam_grant,
    input logic [           ENTRY_BITS-1:0] cam_grant_entry,
    input logic                             fill_grant,
    input logic [          WBB_ENTRIES-1:0] fill_grant_vec,
    input logic [     2*MSHRS_PER_BANK-1:0] fill_want,
    input logic [            MSHR_BITS-1:0] fill_grant_mshr,
    input logic [       MSHRS_PER_BANK-1:0] fill_fit,
    input logic [       MSHRS_PER_BANK-1:0] fill_eligible,
    input logic                             fill_drain_take,
    input logic [     2*NUM_PARTITIONS-1:0] s_share_owed,
    input logic [                      1:0] drain_state,
    input logic [                      1:0] drain_kind,
    input logic [           ENTRY_BITS-1:0] drain_entry,
    input logic [               PART_W-1:0] drain_part,
    input logic                             queue_overflow,
    input logic [       MSHRS_PER_BANK-1:0] mshr_active,
    input logic [       MSHRS_PER_BANK-1:0] mshr_dirty,
    input logic [       MSHRS_PER_BANK-1:0] mshr_mark,
    input logic [       MSHRS_PER_BANK-1:0] mshr_clean,
    input logic [       MSHRS_PER_BANK-1:0] victim_valid,
    input logic [       MSHRS_PER_BANK-1:0] victim_mark,
    input logic [       MSHRS_PER_BANK-1:0] victim_dirty,
    input logic [       MSHRS_PER_BANK-1:0] mshr_error,
    input logic [          SET_W+TAG_W-1:0] selected_key,
    input logic [                WAY_W-1:0] selected_way,
    input logic [                TAG_W-1:0] selected_victim_tag,
    input logic                             super_hands_victim,
    input logic [            MSHR_BITS-1:0] super_index,
    input logic [          WBB_ENTRIES-1:0] wbb_mark
);

  localparam int MSHRS = MSHRS_PER_BANK;
  localparam logic [1:0] DRAIN_FORCE = 2'd1;
  localparam logic [1:0] WAITER_WALK = 2'd1;

  // ===========================================================================
  // Reference state
  // ===========================================================================
  logic [      MSHRS-1:0] held;
  logic [     PART_W-1:0] held_part       [         MSHRS];
  int                     part_count      [NUM_PARTITIONS];
  int                     targets         [         MSHRS];
  logic [REQ_ENTRIES-1:0] target_open;
  logic [      MSHRS-1:0] read_open;
  logic [WBB_ENTRIES-1:0] entry_busy;
  logic [WBB_ENTRIES-1:0] entry_flight;
  logic [      MSHRS-1:0] rd_pending_seen;
  logic [      MSHRS-1:0] rd_issue_seen;
  logic [WBB_ENTRIES-1:0] entry_live_seen;
  logic [  MSHR_BITS-1:0] answer_owner    [   REQ_ENTRIES];

  function automatic logic [LINE_W-1:0] rd_line(int m);
    return m_rd_line[m*LINE_W+:LINE_W];
  endfunction

  function automatic logic [LINE_W-1:0] wr_line(int e);
    return m_wr_line[e*LINE_W+:LINE_W];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held            <= '0;
      target_open     <= '0;
      read_open       <= '0;
      entry_busy      <= '0;
      entry_flight    <= '0;
      rd_pending_seen <= '0;
      entry_live_seen <= '0;
      rd_issue_seen   <= '0;
      for (int p = 0; p < NUM_PARTITIONS; p++) part_count[p] <= 0;
      for (int m = 0; m < MSHRS; m++) targets[m] <= 0;
    end else begin
      // MSHR allocation and freeing
      if (s_alloc_valid) begin
        assert (!held[s_alloc_mshr] || (m_free_valid && (m_free_mshr == s_alloc_mshr)))
        else $error("miss: MSHR %0d allocated while held", s_alloc_mshr);
        assert (m_next_mshr_valid && (s_alloc_mshr == m_next_mshr))
        else $error("miss: allocation of MSHR %0d that was not presented", s_alloc_mshr);
        assert (!target_open[s_alloc_entry])
        else $error("miss: entry %0d allocated while it is a target", s_alloc_entry);
      end
      if (m_free_valid) begin
        assert (held[m_free_mshr])
        else $error("miss: MSHR %0d freed while not held", m_free_mshr);
        assert (m_free_partition == held_part[m_free_mshr])
        else
          $error(
              "miss: MSHR %0d freed for partition %0d, held by %0d",
              m_free_mshr,
              m_free_partition,
              held_part[m_free_mshr]
          );
        assert (targets[m_free_mshr] <= 2)
        else
          $error(
              "miss: MSHR %0d freed with %0d targets unanswered", m_free_mshr, targets[m_free_mshr]
          );
      end
      if (m_free_valid && !(s_alloc_valid && (s_alloc_mshr == m_free_mshr))) begin
        held[m_free_mshr] <= 1'b0;
      end
      if (s_alloc_valid) begin
        held[s_alloc_mshr]      <= 1'b1;
        held_part[s_alloc_mshr] <= s_alloc_partition;
      end
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        part_count[p] <= part_count[p] + ((s_alloc_valid && (int'(s_alloc_partition) == p)) ? 1 : 0) -
            ((m_free_valid && (int'(m_free_partition) == p)) ? 1 : 0);
      end

      // Targets
      if (s_merge_valid) begin
        assert (held[s_merge_mshr] && target_free[s_merge_mshr])
        else $error("miss: merge into MSHR %0d without a free target", s_merge_mshr);
        assert (!target_open[s_merge_entry])
        else $error("miss: entry %0d merged twice", s_merge_entry);
      end
      if (m_answer_valid && m_answer_ready) begin
        assert (target_open[m_answer_entry])
        else $error("miss: answer for entry %0d that is no target", m_answer_entry);
      end
      for (int m = 0; m < MSHRS; m++) begin
        targets[m] <= targets[m] + ((s_alloc_valid && (int'(s_alloc_mshr) == m)) ? 1 : 0) +
            ((s_merge_valid && (int'(s_merge_mshr) == m)) ? 1 : 0) -
            ((m_answer_valid && m_answer_ready && (int'(answer_owner[m_answer_entry]) == m)) ? 1 : 0);
        assert (targets[m] <= MSHR_TARGETS + 2)
        else $error("miss: MSHR %0d holds %0d targets", m, targets[m]);
      end
      if (m_answer_valid && m_answer_ready) target_open[m_answer_entry] <= 1'b0;
      if (s_merge_valid) target_open[s_merge_entry] <= 1'b1;
      if (s_alloc_valid) target_open[s_alloc_entry] <= 1'b1;

      // Memory reads never meet a valid WBB entry of their line
      for (int m = 0; m < MSHRS; m++) begin
        if (m_rd_pending[m] && !rd_pending_seen[m]) begin
          for (int e = 0; e < WBB_ENTRIES; e++) begin
            assert (!(entry_live[e] && (wr_line(e) == rd_line(m))))
            else $error("miss: read of MSHR %0d raised while WBB entry %0d holds its line", m, e);
          end
          read_open[m] <= 1'b1;
        end
        if (!m_rd_pending[m] && rd_pending_seen[m]) begin
          assert (rd_issue_seen[m])
          else $error("miss: read candidate %0d withdrawn before its issue", m);
        end
        // Only a superseded or bypass MSHR may see its line pushed meanwhile
        if (read_open[m] && mshr_way_valid[m]) begin
          for (int e = 0; e < WBB_ENTRIES; e++) begin
            assert (!(entry_live[e] && !entry_live_seen[e] && (wr_line(e) == rd_line(m))))
            else $error("miss: WBB entry %0d of line read by live MSHR %0d", e, m);
          end
        end
      end
      if (s_fill_valid && s_fill_beat) read_open[s_fill_mshr] <= 1'b0;
      for (int m = 0; m < MSHRS; m++) begin
        rd_issue_seen[m] <= (rd_issue_seen[m] && m_rd_pending[m]) ||
            (rd_issue_here && (int'(s_rd_issue_mshr) == m));
      end
      rd_pending_seen <= m_rd_pending;
      entry_live_seen <= entry_live;

      // One write of a line in flight, entries reused only after their B
      if (wr_issue_here) begin
        assert (m_wr_pending[s_wr_issue_entry])
        else $error("miss: entry %0d issued while not pending", s_wr_issue_entry);
        for (int e = 0; e < WBB_ENTRIES; e++) begin
          assert (!(entry_flight[e] && (wr_line(e) == wr_line(int'(s_wr_issue_entry)))))
          else
            $error(
                "miss: second write of a line in flight (entries %0d, %0d)", e, s_wr_issue_entry
            );
        end
        entry_flight[s_wr_issue_entry] <= 1'b1;
      end
      if (s_wbb_push_valid) begin
        assert (!entry_busy[push_entry])
        else $error("miss: entry %0d pushed again before its B", push_entry);
        entry_busy[push_entry] <= 1'b1;
      end
      if (cam_grant) begin
        assert (!entry_busy[cam_grant_entry])
        else $error("miss: entry %0d reserved before its B", cam_grant_entry);
      end
      if (fill_grant) begin
        assert ((fill_grant_vec & entry_busy) == '0)
        else $error("miss: entries %b reserved before their B", fill_grant_vec & entry_busy);
      end
      if (m_release_wbb_valid) entry_busy[m_release_wbb] <= 1'b0;
      if (s_wr_done_valid) begin
        assert (entry_flight[s_wr_done_entry])
        else $error("miss: B for entry %0d with no write in flight", s_wr_done_entry);
        entry_flight[s_wr_done_entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_merge_valid) answer_owner[s_merge_entry] <= s_merge_mshr[MSHR_BITS-1:0];
    if (s_alloc_valid) answer_owner[s_alloc_entry] <= s_alloc_mshr[MSHR_BITS-1:0];
  end

  // Held MSHRs per partition agree with the MSHR state
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        int count;
        count = 0;
        for (int m = 0; m < MSHRS; m++) begin
          if (mshr_valid[m] && (int'(m_rd_partition[m*PART_W+:PART_W]) == p)) count++;
        end
        // A free is reported in the cycle its MSHR is already free
        if (m_free_valid && (int'(m_free_partition) == p)) count++;
        assert (count == part_count[p])
        else
          $error(
              "miss: partition %0d holds %0d MSHRs, %0d allocated less freed",
              p,
              count,
              part_count[p]
          );
      end
      assert ((mshr_valid | (m_free_valid ? (MSHRS'(1) << m_free_mshr) : '0)) == held)
      else $error("miss: held MSHRs differ from allocations less frees");
    end
  end

  // ===========================================================================
  // Handshakes and timing
  // ===========================================================================
  a_release_mshr :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fill_done_valid |=> m_release_mshr_valid && (m_release_mshr == $past(
      s_fill_done_mshr
  )))
  else $error("miss: MSHR release not in the cycle after its fill completion");

  a_release_wbb :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_wr_done_valid |-> ##3 (m_release_wbb_valid && (m_release_wbb == $past(
      s_wr_done_entry, 3
  ))))
  else $error("miss: WBB release not three cycles after its B");

  a_answer_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_answer_valid && !m_answer_ready |=> m_answer_valid && $stable(
      m_answer_entry
  ) && $stable(
      m_answer_resp
  ))
  else $error("miss: answer changed before it was taken");

  a_fill_op_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fill_op_valid && m_fill_op_ready |=> !(m_fill_op_valid && m_fill_op_ready &&
      (m_fill_op_mshr == $past(
      m_fill_op_mshr
  ))))
  else $error("miss: fill op taken twice");

  // The fill op's registered fields agree with its MSHR
  logic [MSHR_BITS-1:0] op_owner;
  logic                 op_fields_match;

  always_comb begin
    op_owner = m_fill_op_mshr[MSHR_BITS-1:0];
    op_fields_match = (m_fill_op_set == selected_key[SET_W-1:0]) &&
        (m_fill_op_tag == selected_key[SET_W+TAG_W-1:SET_W]) &&
        (m_fill_op_partition == m_rd_partition[op_owner*PART_W+:PART_W]) &&
        (m_fill_op_has_way == mshr_way_valid[op_owner]) && (m_fill_op_way == selected_way) &&
        (m_fill_op_error == mshr_error[op_owner]) && (m_fill_op_dirty == mshr_dirty[op_owner]) &&
        (m_fill_op_clean == ((mshr_mark[op_owner] && mshr_clean[op_owner]) ||
                             (s_mark_valid && s_mark_clean))) &&
        (m_fill_op_victim_valid == victim_valid[op_owner]) &&
        (m_fill_op_victim_tag == selected_victim_tag) &&
        (m_fill_op_victim_dirty == (victim_valid[op_owner] && victim_dirty[op_owner]));
  end

  a_fill_op_fields :
  assert property (@(posedge clk) disable iff (!rst_n) m_fill_op_valid |-> op_fields_match)
  else $error("miss: fill op fields differ from those of MSHR %0d", $sampled(op_owner));

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_overflow)
  else $error("miss: line buffer write queue overflow");

  // ===========================================================================
  // Forcing
  // ===========================================================================
  a_forced_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (m_wr_forced & ~m_wr_pending) == '0)
  else $error("miss: entry forced without its pending bit");

  a_force_entry :
  assert property (@(posedge clk) disable iff (!rst_n) m_wr_force |-> m_wr_forced[m_wr_force_entry])
  else $error("miss: force names an entry that is not forced");

  a_force_any :
  assert property (@(posedge clk) disable iff (!rst_n) (m_wr_forced != '0) |-> m_wr_force)
  else $error("miss: forced entries without a force");

  // A fill gets every entry it wants at once
  int grant_count;
  int want_count;

  always_comb begin
    grant_count = $countones(fill_grant_vec);
    want_count  = $countones(fill_want[2*fill_grant_mshr+:2]);
  end

  a_fill_grant_whole :
  assert property (@(posedge clk) disable iff (!rst_n) fill_grant |-> (grant_count == want_count))
  else $error("miss: fill granted %0d of its %0d entries", grant_count, want_count);

  // ===========================================================================
  // Entry grant order
  // ===========================================================================
  // Group of every MSHR's fill from the owed bits of the previous cycle:
  // 2 for two lines owed, 1 for one, 0 for none
  logic [1:0] group_reg [MSHRS];
  logic [1:0] best_group;
  int         owed_quiet;
  bit         owed_left;

  always_ff @(posedge clk) begin
    for (int m = 0; m < MSHRS; m++) begin
      int p;
      p = int'(m_rd_partition[m*PART_W+:PART_W]);
      group_reg[m] <= (p >= NUM_PARTITIONS) ? 2'd0 : s_share_owed[NUM_PARTITIONS+p] ? 2'd2 :
          s_share_owed[p] ? 2'd1 : 2'd0;
    end
  end

  always_comb begin
    best_group = 2'd0;
    owed_left  = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      if (fill_fit[m] && group_reg[m] > best_group) best_group = group_reg[m];
      if (fill_eligible[m] && group_reg[m] != 2'd0 && !(fill_grant && fill_grant_mshr == m))
        owed_left = 1'b1;
    end
  end

  // Cycles since an owed fill was last left waiting
  always_ff @(posedge clk) begin
    if (!rst_n) owed_quiet <= 16;
    else if (owed_left) owed_quiet <= 0;
    else if (owed_quiet < 16) owed_quiet <= owed_quiet + 1;
  end

  a_fill_grant_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_grant && !fill_drain_take |-> (group_reg[fill_grant_mshr] == best_group))
  else $error("miss: fill %0d of group %0d granted entries over a fill of group %0d",
              $sampled(fill_grant_mshr), $sampled(group_reg[fill_grant_mshr]), $sampled(best_group));

  a_fill_grant_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_grant && !fill_drain_take && (group_reg[fill_grant_mshr] == 2'd0) |-> (owed_quiet >= 16))
  else $error("miss: fill %0d of no owed partition granted entries %0d cycles after an owed fill waited",
              $sampled(fill_grant_mshr), $sampled(owed_quiet));

  a_fill_grant_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fill_fit != '0) && (best_group != 2'd0) |-> fill_grant)
  else $error("miss: a fill of an owed partition fits the free entries and is not granted");

  a_drain_not_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      (drain_state == DRAIN_FORCE) && (drain_kind != WAITER_WALK) |->
      (m_wr_partition[drain_entry*PART_W+:PART_W] != drain_part))
  else $error("miss: drain forces an entry of the waiting operation's own partition");

  // ===========================================================================
  // Completion marks
  // ===========================================================================
  logic [MSHR_BITS-1:0] push_owner;
  logic [MSHR_BITS-1:0] copy_owner;
  logic [MSHR_BITS-1:0] alloc_owner;
  logic [MSHR_BITS-1:0] fill_owner;
  logic                 push_marked;
  logic                 super_marked;
  logic                 copy_marked;

  always_comb begin
    push_owner = s_wbb_push_mshr[MSHR_BITS-1:0];
    copy_owner = s_alloc_copy_mshr[MSHR_BITS-1:0];
    alloc_owner = s_alloc_mshr[MSHR_BITS-1:0];
    fill_owner = m_fill_op_mshr[MSHR_BITS-1:0];
    push_marked  = ((s_wbb_push_kind == `HW_L2_PUSH_VICTIM) && victim_valid[push_owner] &&
                    (victim_mark[push_owner] || s_mark_valid)) ||
        ((s_wbb_push_kind == `HW_L2_PUSH_LINE) && (mshr_mark[push_owner] ||
         (s_mark_valid && mshr_active[push_owner] && mshr_dirty[push_owner])));
    super_marked = super_hands_victim && (victim_mark[super_index] || s_mark_valid);
    copy_marked  = s_alloc_valid && (s_alloc_source == `HW_L2_SRC_VICTIM_COPY) &&
        victim_valid[copy_owner] && (victim_mark[copy_owner] || s_mark_valid);
  end

  // What each mark must reach in the next cycle
  logic                   marked_now;
  logic [WBB_ENTRIES-1:0] entries_due;
  logic [      MSHRS-1:0] records_due;
  logic [      MSHRS-1:0] mshrs_due;
  logic                   push_due;
  logic [ ENTRY_BITS-1:0] push_slot;
  logic                   record_due;
  logic                   mshr_due;
  logic [  MSHR_BITS-1:0] alloc_slot;

  always_ff @(posedge clk) begin
    marked_now  <= rst_n && s_mark_valid;
    entries_due <= entry_live & ~(s_wr_done_valid ? (WBB_ENTRIES'(1) << s_wr_done_entry) : '0);
    records_due <= victim_valid;
    mshrs_due   <= mshr_active & mshr_dirty;
    push_due    <= rst_n && s_wbb_push_valid && push_marked;
    push_slot   <= push_entry;
    record_due  <= rst_n && super_marked;
    mshr_due    <= rst_n && copy_marked;
    alloc_slot  <= alloc_owner;
  end

  // Marking at the end of the walk, from the state before the edge
  a_mark_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      marked_now |-> ((entries_due & ~wbb_mark) == '0))
  else
    $error(
        "miss: WBB entries %b waiting for their B at the end of the walk left unmarked",
        entries_due & ~wbb_mark
    );

  a_mark_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      marked_now |-> ((records_due & victim_valid & ~victim_mark) == '0))
  else $error("miss: victim records outstanding at the end of the walk left unmarked");

  a_mark_mshrs :
  assert property (@(posedge clk) disable iff (!rst_n)
      marked_now |-> ((mshrs_due & mshr_active & ~mshr_mark) == '0))
  else $error("miss: MSHRs holding dirty data at the end of the walk left unmarked");

  // A mark belongs to an entry that waits for its B
  a_mark_entry_live :
  assert property (@(posedge clk) disable iff (!rst_n) (wbb_mark & ~entry_live) == '0)
  else $error("miss: WBB mark held by entries %b that wait for no B", wbb_mark & ~entry_live);

  // Marks move with their records
  a_mark_push :
  assert property (@(posedge clk) disable iff (!rst_n) push_due |-> wbb_mark[push_slot])
  else $error("miss: WBB entry %0d pushed from marked data left unmarked", push_slot);

  a_mark_supersede :
  assert property (@(posedge clk) disable iff (!rst_n) record_due |-> victim_mark[alloc_slot])
  else $error("miss: marked victim record handed to MSHR %0d lost its mark", alloc_slot);

  a_mark_copy :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_due |-> mshr_mark[alloc_slot])
  else $error("miss: marked victim record copied into MSHR %0d lost its mark", alloc_slot);

  a_mark_fill_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fill_op_valid && m_fill_op_ready && m_fill_op_dirty &&
      ((mshr_mark[fill_owner] && mshr_clean[fill_owner]) || (s_mark_valid && s_mark_clean)) |->
      m_fill_op_clean)
  else $error("miss: fill op of MSHR %0d marked by a clean taken unclean", fill_owner);

  a_mark_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mark_busy == ((|(victim_mark & victim_valid & mshr_valid)) ||
                      (|(mshr_mark & mshr_dirty & mshr_active)) || (|(wbb_mark & entry_live))))
  else $error("miss: mark busy disagrees with the marked items left");

endmodule

bind hw_l2_miss hw_l2_miss_chk #(
    .MSHRS_PER_BANK(MSHRS_PER_BANK),
    .MSHR_TARGETS  (MSHR_TARGETS),
    .WBB_ENTRIES   (WBB_ENTRIES),
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .REQ_ENTRIES   (REQ_ENTRIES),
    .LINE_W        (LINE_W),
    .ENTRY_W       (ENTRY_W),
    .SET_W         (SET_W),
    .TAG_W         (TAG_W),
    .WAY_W         (WAY_W)
) u_miss_chk (
    .*,
    .mshr_valid        (u_mshr.valid_reg),
    .mshr_way_valid    (u_mshr.way_valid_reg),
    .target_free       (target_free),
    .entry_live        (entry_live),
    .push_entry        (u_wbb.push_entry),
    .cam_grant         (u_wbb.cam_grant),
    .cam_grant_entry   (u_wbb.cam_grant_entry),
    .fill_grant        (u_wbb.fill_grant),
    .fill_grant_vec    (u_wbb.fill_grant_vec),
    .fill_want         (u_wbb.fill_want),
    .fill_grant_mshr   (u_wbb.fill_grant_mshr),
    .fill_fit          (u_wbb.fill_fit),
    .fill_eligible     (u_wbb.fill_eligible),
    .fill_drain_take   (u_wbb.fill_drain_take),
    .drain_state       (u_wbb.drain_state_reg),
    .drain_kind        (u_wbb.drain_kind_reg),
    .drain_entry       (u_wbb.drain_entry_reg),
    .drain_part        (u_wbb.drain_part_reg),
    .queue_overflow    (queue_overflow),
    .mshr_active       (u_mshr.active_vec),
    .mshr_dirty        (u_mshr.dirty_reg),
    .mshr_mark         (u_mshr.mark_reg),
    .mshr_clean        (u_mshr.clean_reg),
    .victim_valid      (u_mshr.vic_valid_reg),
    .victim_mark       (u_mshr.vic_mark_reg),
    .victim_dirty      (u_mshr.vic_dirty_reg),
    .mshr_error        (u_mshr.err_reg),
    .selected_key      (u_mshr.key_reg[u_mshr.select_mshr_reg]),
    .selected_way      (u_mshr.way_reg[u_mshr.select_mshr_reg]),
    .selected_victim_tag(u_mshr.vic_tag_reg[u_mshr.select_mshr_reg]),
    .super_hands_victim(u_mshr.super_hands_victim),
    .super_index       (u_mshr.super_index),
    .wbb_mark          (u_wbb.mark_reg)
);
