// =============================================================================
// hw_l2_occupancy_chk.sv : owned valid lines against the tag-write events
// =============================================================================

module hw_l2_occupancy_chk #(
    parameter int NUM_WAYS       = 16,
    parameter int SETS_PER_BANK  = 1024,
    parameter int NUM_PARTITIONS = 64,
    parameter int MSHRS_PER_BANK = 16
) (
    input logic clk,
    input logic rst_n,

    // Allocation writes a way pending
    input logic        m_alloc_valid,
    input logic [ 3:0] m_alloc_mshr,
    input logic [ 5:0] m_alloc_partition,
    input logic [15:0] m_alloc_set,
    input logic        m_alloc_bypass,
    input logic [ 4:0] m_alloc_way,

    // Fill completion writes the way valid or invalid
    input logic       m_fill_done_valid,
    input logic [3:0] m_fill_done_mshr,
    input logic       m_fill_done_installed,

    // Occupancy events, one per tag write
    input logic       m_occ_valid,
    input logic       m_occ_old_valid,
    input logic [5:0] m_occ_old_owner,
    input logic       m_occ_new_valid,
    input logic [5:0] m_occ_new_owner
);

  import hw_l2_bank_chk_pkg::*;

  localparam int LINES = SETS_PER_BANK * NUM_WAYS;

  // ---------------------------------------------------------------------------
  // Rebuilt valid bits and owners
  // ---------------------------------------------------------------------------
  bit          line_valid  [         LINES];
  int unsigned line_owner  [         LINES];
  bit          mshr_has_way[MSHRS_PER_BANK];
  bit          mshr_live   [MSHRS_PER_BANK];
  int unsigned mshr_line   [MSHRS_PER_BANK];
  int unsigned mshr_part   [MSHRS_PER_BANK];
  int unsigned way_mshr    [         LINES];

  // Valid lines taken to invalid by tag writes of no allocation or fill (the
  // maintenance walker and the sweeper), per owner, not yet placed in the copy
  int          unplaced    [            64];

  // Lines owned per partition, from the copy and from the events alone
  int          owned       [            64];
  int          event_count [            64];
  int          slot;
  int unsigned errors_here;

  function automatic void report(input string text);
    occupancy_errors++;
    errors_here++;
    if (errors_here <= 20) $error("%m: %s", text);
  endfunction

  function automatic void clear_all();
    foreach (line_valid[i]) begin
      line_valid[i] = 0;
      line_owner[i] = 0;
      way_mshr[i]   = MSHRS_PER_BANK;
    end
    foreach (mshr_live[m]) begin
      mshr_live[m]    = 0;
      mshr_has_way[m] = 0;
    end
    foreach (owned[p]) begin
      owned[p]       = 0;
      event_count[p] = 0;
      unplaced[p]    = 0;
    end
  endfunction

  // One slot of the shared table per bound instance
  initial begin
    slot = owned_lines.num();
    errors_here = 0;
    clear_all();
    foreach (owned[p]) owned_lines[slot][p] = 0;
  end

  // Expected event of a tag write that the copy can place
  function automatic void expect_event(input bit old_valid, input int unsigned old_owner,
                                       input bit new_valid, input int unsigned new_owner,
                                       input string what);
    if (m_occ_valid !== 1'b1) begin
      report($sformatf("%s without an occupancy event", what));
      return;
    end
    if (m_occ_old_valid !== old_valid || (old_valid && int'(m_occ_old_owner) != int'(old_owner)))
      report($sformatf(
             "%s: event old valid %0b owner %0d, the way held valid %0b owner %0d",
             what,
             m_occ_old_valid,
             m_occ_old_owner,
             old_valid,
             old_owner
             ));
    if (m_occ_new_valid !== new_valid || (new_valid && int'(m_occ_new_owner) != int'(new_owner)))
      report($sformatf(
             "%s: event new valid %0b owner %0d, expected valid %0b owner %0d",
             what,
             m_occ_new_valid,
             m_occ_new_owner,
             new_valid,
             new_owner
             ));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_all();
      foreach (owned[p]) owned_lines[slot][p] = 0;
    end else begin
      bit explained;
      explained = 0;

      // Event bus alone
      if (m_occ_valid === 1'b1) begin
        occupancy_events++;
        if (m_occ_old_valid === 1'b1) event_count[m_occ_old_owner]--;
        if (m_occ_new_valid === 1'b1) event_count[m_occ_new_owner]++;
        if (m_occ_new_valid === 1'b1 && int'(m_occ_new_owner) >= NUM_PARTITIONS)
          report($sformatf("line written valid for partition %0d", m_occ_new_owner));
      end

      // Fill completion of an MSHR with a way
      if (m_fill_done_valid === 1'b1) begin
        int m;
        m = int'(m_fill_done_mshr);
        if (m < MSHRS_PER_BANK && mshr_live[m] && mshr_has_way[m]) begin
          int line;
          line = mshr_line[m];
          expect_event(0, 0, m_fill_done_installed === 1'b1, mshr_part[m], $sformatf(
                       "fill of MSHR %0d", m));
          explained = 1;
          line_valid[line] = (m_fill_done_installed === 1'b1);
          line_owner[line] = mshr_part[m];
          if (line_valid[line]) owned[mshr_part[m]]++;
          way_mshr[line] = MSHRS_PER_BANK;
        end
        if (m < MSHRS_PER_BANK) mshr_live[m] = 0;
      end

      // Allocation with a way: the way turns pending
      if (m_alloc_valid === 1'b1 && int'(m_alloc_mshr) < MSHRS_PER_BANK) begin
        int m;
        m = int'(m_alloc_mshr);
        mshr_live[m]    = 1;
        mshr_has_way[m] = 0;
        mshr_part[m]    = int'(m_alloc_partition);
        if (m_alloc_bypass !== 1'b1 && int'(m_alloc_set) < SETS_PER_BANK &&
            int'(m_alloc_way) < NUM_WAYS) begin
          int line;
          line = int'(m_alloc_set) * NUM_WAYS + int'(m_alloc_way);
          if (explained) report("allocation and fill completion in one cycle, one tag write port");

          // A line the walker invalidated is found here, when its way is reused
          if (line_valid[line] && m_occ_valid === 1'b1 && m_occ_old_valid !== 1'b1 &&
              unplaced[line_owner[line]] > 0) begin
            unplaced[line_owner[line]]--;
            line_valid[line] = 0;
          end
          expect_event(line_valid[line], line_owner[line], 0, 0, $sformatf(
                       "allocation of set %0d way %0d", m_alloc_set, m_alloc_way));
          explained = 1;
          if (line_valid[line]) owned[line_owner[line]]--;
          if (way_mshr[line] < MSHRS_PER_BANK) mshr_has_way[way_mshr[line]] = 0;
          line_valid[line] = 0;
          way_mshr[line]   = m;
          mshr_has_way[m]  = 1;
          mshr_line[m]     = line;
        end
      end

      // A tag write of no allocation or fill that invalidates a valid line is
      // a walker op. The event names no way, so the line is counted out of
      // its owner and placed in the copy when its way is next allocated.
      if (m_occ_valid === 1'b1 && !explained && m_occ_old_valid === 1'b1 &&
          m_occ_new_valid !== 1'b1) begin
        if (int'(m_occ_old_owner) >= NUM_PARTITIONS || owned[m_occ_old_owner] <= 0) begin
          report($sformatf(
                 "invalidation of a line of partition %0d, which owns none", m_occ_old_owner));
        end else begin
          unplaced[m_occ_old_owner]++;
          owned[m_occ_old_owner]--;
        end
        explained = 1;
      end

      // Any other tag write (a write hit turning a line dirty, or a walker op
      // cleaning one) keeps owner and validity
      if (m_occ_valid === 1'b1 && !explained) begin
        if (m_occ_old_valid !== m_occ_new_valid ||
            (m_occ_old_valid === 1'b1 && m_occ_old_owner !== m_occ_new_owner))
          report($sformatf(
                 "tag write changes valid %0b->%0b owner %0d->%0d outside any allocation or fill",
                 m_occ_old_valid,
                 m_occ_new_valid,
                 m_occ_old_owner,
                 m_occ_new_owner
                 ));
      end

      // Counts from the events equal the lines of the copy
      for (int p = 0; p < 64; p++) begin
        if (event_count[p] != owned[p]) begin
          report($sformatf(
                 "partition %0d: events give %0d lines, the tag copy holds %0d",
                 p,
                 event_count[p],
                 owned[p]
                 ));
          event_count[p] = owned[p];
        end
        if (owned[p] < 0) report($sformatf("partition %0d owns %0d lines", p, owned[p]));
        owned_lines[slot][p] = owned[p];
      end
    end
  end

endmodule
