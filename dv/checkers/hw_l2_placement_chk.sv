// =============================================================================
// hw_l2_placement_chk.sv : fill placement and victim choice within the mask
// =============================================================================

// =============================================================================
// Results shared by the bank checkers of every bank
// =============================================================================
package hw_l2_bank_chk_pkg;

  typedef struct {
    longint unsigned time_stamp;
    int unsigned     bank;
    int unsigned     partition;
    longint unsigned set;
    longint unsigned tag;
    bit              bypass;
  } alloc_event_t;

  // Totals over every bank, read by a testbench at the end of a test
  int unsigned allocations;
  int unsigned installs;
  int unsigned empty_fills;
  int unsigned placement_errors;
  int unsigned occupancy_events;
  int unsigned occupancy_errors;
  // Valid lines owned per partition, one slot per bank instance
  int owned_lines[int][64];
  // Most MSHRs a partition may have live in one bank, 0 for no check
  int unsigned mshr_cap[64];
  int unsigned mshr_cap_errors;
  // Allocations seen, for entry-time measurements
  bit record_allocations;
  alloc_event_t alloc_log[$];

endpackage

// =============================================================================
// Checker, bound to every bank
// =============================================================================
module hw_l2_placement_chk #(
    parameter int BANK_INDEX     = 0,
    parameter int NUM_WAYS       = 16,
    parameter int SETS_PER_BANK  = 1024,
    parameter int NUM_PARTITIONS = 64,
    parameter int MSHRS_PER_BANK = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [NUM_WAYS*NUM_PARTITIONS-1:0] cfg_part_mask,

    // Allocation, cycle 7
    input logic        m_alloc_valid,
    input logic [ 3:0] m_alloc_mshr,
    input logic [ 5:0] m_alloc_partition,
    input logic [15:0] m_alloc_set,
    input logic [47:0] m_alloc_tag,
    input logic        m_alloc_bypass,
    input logic [ 4:0] m_alloc_way,
    input logic        m_alloc_supersede,
    input logic        m_alloc_victim_valid,
    input logic [47:0] m_alloc_victim_tag,

    // Fill op taken at the bank input
    input logic        s_fill_op_valid,
    input logic        s_fill_op_ready,
    input logic [ 3:0] s_fill_op_mshr,
    input logic [15:0] s_fill_op_set,
    input logic [47:0] s_fill_op_tag,
    input logic [ 5:0] s_fill_op_partition,
    input logic        s_fill_op_has_way,
    input logic [ 4:0] s_fill_op_way,
    input logic        s_fill_op_error,

    // Fill completion
    input logic       m_fill_done_valid,
    input logic [3:0] m_fill_done_mshr,
    input logic       m_fill_done_installed,

    // Occupancy event of a tag write
    input logic       m_occ_valid,
    input logic       m_occ_old_valid,
    input logic [5:0] m_occ_old_owner,
    input logic       m_occ_new_valid
);

  import hw_l2_bank_chk_pkg::*;

  localparam int LINES = SETS_PER_BANK * NUM_WAYS;
  localparam logic [1:0] WAY_INVALID = 2'd0;
  localparam logic [1:0] WAY_PENDING = 2'd1;
  localparam logic [1:0] WAY_VALID = 2'd2;

  // ---------------------------------------------------------------------------
  // Rebuilt tag array and MSHR records
  // ---------------------------------------------------------------------------
  logic        [ 1:0] way_state   [         LINES];
  logic        [47:0] way_tag     [         LINES];
  int unsigned        way_mshr    [         LINES];
  int unsigned        way_owner   [         LINES];

  // Lines invalidated by walker ops per owner, placed when their way is reused
  int unsigned        unplaced    [            64];

  bit                 mshr_live   [MSHRS_PER_BANK];
  bit                 mshr_has_way[MSHRS_PER_BANK];
  int unsigned        mshr_set    [MSHRS_PER_BANK];
  int unsigned        mshr_way    [MSHRS_PER_BANK];
  int unsigned        mshr_part   [MSHRS_PER_BANK];
  logic        [47:0] mshr_tag    [MSHRS_PER_BANK];
  bit                 fill_taken  [MSHRS_PER_BANK];
  bit                 fill_expect [MSHRS_PER_BANK];

  int unsigned        errors_here;

  function automatic bit mask_bit(input int unsigned partition, input int unsigned way);
    if (partition >= NUM_PARTITIONS || way >= NUM_WAYS) return 1'b0;
    return cfg_part_mask[partition*NUM_WAYS+way] === 1'b1;
  endfunction

  function automatic void report(input string text);
    placement_errors++;
    errors_here++;
    if (errors_here <= 20) $error("%m: %s", text);
  endfunction

  function automatic void clear_all();
    foreach (way_state[i]) begin
      way_state[i] = WAY_INVALID;
      way_tag[i]   = '0;
      way_mshr[i]  = 0;
      way_owner[i] = 0;
    end
    foreach (unplaced[p]) unplaced[p] = 0;
    foreach (mshr_live[m]) begin
      mshr_live[m]   = 0;
      fill_taken[m]  = 0;
      fill_expect[m] = 0;
    end
  endfunction

  initial begin
    errors_here = 0;
    clear_all();
  end

  // ---------------------------------------------------------------------------
  // Events of one cycle
  // ---------------------------------------------------------------------------
  // The tag arrays are cleared by the walk after reset, which sends no event,
  // so the copy restarts empty at every reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_all();
    end else begin

      // A tag write that invalidates a valid line outside any allocation or
      // fill is a walker op, placed when the way is next allocated
      if (m_occ_valid === 1'b1 && m_occ_old_valid === 1'b1 && m_occ_new_valid !== 1'b1 &&
          m_fill_done_valid !== 1'b1 && !(m_alloc_valid === 1'b1 && m_alloc_bypass !== 1'b1) &&
          int'(m_occ_old_owner) < 64)
        unplaced[m_occ_old_owner]++;

      // Fill op taken: the mask is read here
      if (s_fill_op_valid === 1'b1 && s_fill_op_ready === 1'b1) begin
        int m;
        m = int'(s_fill_op_mshr);
        if (m >= MSHRS_PER_BANK || !mshr_live[m]) begin
          report($sformatf("fill op of MSHR %0d, which holds no allocation", m));
        end else begin
          if (s_fill_op_has_way === 1'b1) begin
            if (!mshr_has_way[m])
              report($sformatf("fill op of MSHR %0d claims a way it never reserved", m));
            else if (int'(s_fill_op_set) != int'(mshr_set[m]) || int'(s_fill_op_way) != int'(mshr_way[m]))
              report($sformatf(
                     "fill op of MSHR %0d for set %0d way %0d, reserved set %0d way %0d",
                     m,
                     s_fill_op_set,
                     s_fill_op_way,
                     mshr_set[m],
                     mshr_way[m]
                     ));
            else if (way_state[mshr_set[m]*NUM_WAYS+mshr_way[m]] != WAY_PENDING)
              report($sformatf(
                     "fill op of MSHR %0d for set %0d way %0d, which is not pending",
                     m,
                     mshr_set[m],
                     mshr_way[m]
                     ));
          end
          if (int'(s_fill_op_partition) != int'(mshr_part[m]))
            report($sformatf(
                   "fill op of MSHR %0d for partition %0d, allocated by %0d",
                   m,
                   s_fill_op_partition,
                   mshr_part[m]
                   ));
          fill_taken[m] = 1;
          fill_expect[m] = (s_fill_op_has_way === 1'b1) && mshr_has_way[m] &&
              (s_fill_op_error !== 1'b1) && mask_bit(mshr_part[m], mshr_way[m]);
        end
      end

      // Fill completion: install only in a way of the mask in force now
      if (m_fill_done_valid === 1'b1) begin
        int m;
        m = int'(m_fill_done_mshr);
        if (m >= MSHRS_PER_BANK || !mshr_live[m] || !fill_taken[m]) begin
          report($sformatf("fill completion of MSHR %0d without a fill op taken", m));
        end else begin
          if (m_fill_done_installed !== fill_expect[m])
            report($sformatf(
                   "MSHR %0d partition %0d set %0d way %0d: installed %0b, expected %0b",
                   m,
                   mshr_part[m],
                   mshr_set[m],
                   mshr_way[m],
                   m_fill_done_installed,
                   fill_expect[m]
                   ));
          if (m_fill_done_installed === 1'b1) begin
            if (!mask_bit(mshr_part[m], mshr_way[m]))
              report($sformatf(
                     "partition %0d installed in way %0d outside its mask %h at the tag write",
                     mshr_part[m],
                     mshr_way[m],
                     cfg_part_mask[mshr_part[m]*NUM_WAYS+:NUM_WAYS]
                     ));
            installs++;
          end else begin
            empty_fills++;
          end
          if (mshr_has_way[m]) begin
            int line;
            line = mshr_set[m] * NUM_WAYS + mshr_way[m];
            way_state[line] = (m_fill_done_installed === 1'b1) ? WAY_VALID : WAY_INVALID;
            way_tag[line] = mshr_tag[m];
            way_owner[line] = mshr_part[m];
          end
          mshr_live[m]  = 0;
          fill_taken[m] = 0;
        end
      end

      // Allocation: victim choice confined to the mask, invalid ways first
      if (m_alloc_valid === 1'b1) begin
        int m;
        int set;
        int way;
        int p;
        int lowest_invalid;
        m   = int'(m_alloc_mshr);
        set = int'(m_alloc_set);
        way = int'(m_alloc_way);
        p   = int'(m_alloc_partition);
        allocations++;
        if (record_allocations) begin
          alloc_event_t item;
          item.time_stamp = $time;
          item.bank = BANK_INDEX;
          item.partition = p;
          item.set = longint'(set);
          item.tag = 64'(m_alloc_tag);
          item.bypass = m_alloc_bypass;
          alloc_log.push_back(item);
        end
        if (m >= MSHRS_PER_BANK) begin
          report($sformatf("allocation of MSHR %0d", m));
        end else begin
          if (mshr_live[m]) report($sformatf("allocation of MSHR %0d, which is still live", m));
          mshr_live[m]    = 1;
          mshr_has_way[m] = (m_alloc_bypass !== 1'b1);
          mshr_set[m]     = set;
          mshr_way[m]     = way;
          mshr_part[m]    = p;
          mshr_tag[m]     = m_alloc_tag;
          fill_taken[m]   = 0;
          if (m_alloc_bypass !== 1'b1) begin
            if (set >= SETS_PER_BANK || way >= NUM_WAYS) begin
              report($sformatf("allocation of set %0d way %0d", set, way));
            end else begin
              int line;
              line = set * NUM_WAYS + way;
              if (!mask_bit(p, way))
                report($sformatf(
                       "partition %0d reserved way %0d of set %0d outside its mask %h",
                       p,
                       way,
                       set,
                       cfg_part_mask[p*NUM_WAYS+:NUM_WAYS]
                       ));
              // A valid way in the copy that the allocation finds invalid was
              // taken by a walker op
              if (way_state[line] == WAY_VALID && m_alloc_victim_valid !== 1'b1 &&
                  m_alloc_supersede !== 1'b1 && unplaced[way_owner[line]] > 0) begin
                unplaced[way_owner[line]]--;
                way_state[line] = WAY_INVALID;
              end
              lowest_invalid = -1;
              for (int w = NUM_WAYS - 1; w >= 0; w--)
              if (mask_bit(p, w) && way_state[set*NUM_WAYS+w] == WAY_INVALID) lowest_invalid = w;
              if (lowest_invalid >= 0 && lowest_invalid != way)
                report($sformatf(
                       "partition %0d set %0d took way %0d while way %0d of its mask is invalid",
                       p,
                       set,
                       way,
                       lowest_invalid
                       ));
              case (way_state[line])
                WAY_INVALID:
                if (m_alloc_victim_valid === 1'b1 || m_alloc_supersede === 1'b1)
                  report($sformatf(
                         "set %0d way %0d is invalid, allocation shows victim %0b supersede %0b",
                         set,
                         way,
                         m_alloc_victim_valid,
                         m_alloc_supersede
                         ));
                WAY_PENDING: begin
                  if (m_alloc_supersede !== 1'b1 || m_alloc_victim_valid === 1'b1)
                    report($sformatf(
                           "set %0d way %0d is pending, allocation shows victim %0b supersede %0b",
                           set,
                           way,
                           m_alloc_victim_valid,
                           m_alloc_supersede
                           ));
                  // the superseded MSHR keeps its targets but loses the way
                  if (way_mshr[line] < MSHRS_PER_BANK && mshr_live[way_mshr[line]] &&
                      int'(way_mshr[line]) != m)
                    mshr_has_way[way_mshr[line]] = 0;
                end
                default: begin
                  if (m_alloc_victim_valid !== 1'b1 || m_alloc_supersede === 1'b1)
                    report($sformatf(
                           "set %0d way %0d is valid, allocation shows victim %0b supersede %0b",
                           set,
                           way,
                           m_alloc_victim_valid,
                           m_alloc_supersede
                           ));
                  else if (m_alloc_victim_tag !== way_tag[line])
                    report($sformatf(
                           "set %0d way %0d victim tag %h, the way holds tag %h",
                           set,
                           way,
                           m_alloc_victim_tag,
                           way_tag[line]
                           ));
                end
              endcase
              way_state[line] = WAY_PENDING;
              way_mshr[line]  = m;
              way_tag[line]   = m_alloc_tag;
            end
          end

          // An MSHR is held at least until its fill ends, so live MSHRs of a
          // partition are a lower bound of the slots it holds
          if (mshr_cap[p] != 0) begin
            int live;
            live = 0;
            foreach (mshr_live[k]) if (mshr_live[k] && int'(mshr_part[k]) == p) live++;
            if (live > int'(mshr_cap[p])) begin
              mshr_cap_errors++;
              report($sformatf(
                     "partition %0d has %0d MSHRs in this bank, its maximum is %0d",
                     p,
                     live,
                     mshr_cap[p]
                     ));
            end
          end
        end
      end
    end
  end

endmodule
