// =============================================================================
// tb_top_tests_cover.svh : directed tests of rarely reached corners
// =============================================================================

`include "hw_l2_defs.vh"

// =============================================================================
// Corner events counted in the design
// =============================================================================
// Each count watches the same signals as the cover property of its plan row,
// so a test can fail when its corner never happened in its own run.
typedef enum int {
  CORNER_ECC_MERGE_SINGLE,
  CORNER_ECC_MERGE_DOUBLE,
  CORNER_ECC_COPY_SINGLE,
  CORNER_ECC_COPY_DOUBLE,
  CORNER_ECC_WRITE_BACK_SINGLE,
  CORNER_ECC_WRITE_BACK_DOUBLE,
  CORNER_ECC_POISON_FULL_WRITE,
  CORNER_COMMIT_HELD_IN_FLIGHT,
  CORNER_COMMIT_HELD_URGENT,
  CORNER_RESPONSE_BUFFER_FULL,
  CORNER_FORCE_DRAIN_FILL,
  CORNER_FORCE_DRAIN_WALK,
  CORNER_FORCE_DRAIN_AROUND,
  CORNER_WALK_WAITS_FOR_WBB,
  CORNER_FORCE_DRAIN_WITHHELD_OWN,
  CORNER_FORCE_MARKED,
  CORNER_FORCE_MEMORY_WAIT,
  CORNER_FORCE_DATA_WAIT,
  CORNER_FORCE_WITHHELD_OWN,
  CORNER_FORCE_OLDER_FIRST,
  CORNER_BUCKET_BELOW_BOTTOM,
  CORNER_WBB_B_AT_MATCH,
  CORNER_WBB_B_AT_WAIT,
  CORNER_WBB_B_AT_COPY,
  CORNER_WBB_B_AT_MEMORY_READ,
  CORNER_COPY_BESIDE_FORWARD,
  CORNER_RELEASED_READ_WAY,
  CORNER_RELEASED_WRITE_WAY,
  CORNER_RELEASED_READ_PENDING,
  CORNER_RELEASED_WRITE_PENDING,
  CORNER_RELEASED_READ_VICTIM,
  CORNER_RELEASED_WRITE_VICTIM,
  CORNER_RELEASED_READ_NOINSTALL,
  CORNER_RELEASED_WRITE_NOINSTALL,
  CORNER_RELEASED_READ_WBB_FULL,
  CORNER_RELEASED_WRITE_WBB_FULL,
  CORNER_RELEASED_READ_WBB_PARTIAL,
  CORNER_RELEASED_WRITE_WBB_PARTIAL,
  CORNER_RELEASED_READ_NOWHERE,
  CORNER_RELEASED_WRITE_AROUND,
  CORNER_WRITE_MERGE_LIVE,
  CORNER_WRITE_MERGE_NOINSTALL,
  CORNER_HIT_READ_IN,
  CORNER_HIT_READ_OUT,
  CORNER_HIT_WRITE_IN,
  CORNER_HIT_WRITE_OUT,
  CORNER_MERGE_READ_IN,
  CORNER_MERGE_READ_OUT,
  CORNER_MERGE_WRITE_IN,
  CORNER_MERGE_WRITE_OUT,
  CORNER_WAIT_READ_IN,
  CORNER_WAIT_READ_OUT,
  CORNER_WAIT_WRITE_IN,
  CORNER_WAIT_WRITE_OUT,
  CORNER_MISS_READ_EMPTY_MASK,
  CORNER_MISS_WRITE_EMPTY_MASK,
  CORNER_RETRY_READ,
  CORNER_RETRY_WRITE,
  CORNER_KINDS
} corner_t;

longint unsigned corner_hits[CORNER_KINDS];

localparam logic [1:0] WBB_DRAIN_FORCE = 2'd1;
localparam logic [1:0] WBB_WAITER_FILL = 2'd0;
localparam logic [1:0] WBB_WAITER_WALK = 2'd1;
localparam logic [1:0] WBB_WAITER_AROUND = 2'd2;
localparam int PART_BITS = (NUM_PARTITIONS > 1) ? $clog2(NUM_PARTITIONS) : 1;

initial foreach (corner_hits[kind]) corner_hits[kind] = 0;

// The corner probes read the RTL hierarchy, which a netlist does not keep,
// so a netlist run counts no corner and every test that expects one fails.
`ifndef HW_L2_NETLIST
// -----------------------------------------------------------------------------
// Bank data path, input and miss unit
// -----------------------------------------------------------------------------
for (genvar b = 0; b < NUM_BANKS; b++) begin : g_corner_bank
  logic [PART_BITS-1:0] wait_part_reg[WBB_ENTRIES];
  logic [WBB_ENTRIES-1:0] memory_other;
  logic [WBB_ENTRIES-1:0] wait_other;
  logic [WBB_ENTRIES-1:0] withheld_own;
  logic [WBB_ENTRIES-1:0] older_forced;
  logic resolve_found;

  assign resolve_found = u_dut.g_bank[b].u_miss.u_mshr.resolve_valid &&
      !(|u_dut.g_bank[b].u_miss.u_mshr.resolve_newest) &&
      !u_dut.g_bank[b].u_miss.u_mshr.no_source_reg[u_dut.g_bank[b].u_miss.u_mshr.resolve_index];

  // Requester of each released movement's wait, recorded as the drain does
  always @(posedge clk) begin
    if (u_dut.g_bank[b].u_miss.u_wbb.u_drain.wait_valid &&
        !u_dut.g_bank[b].u_miss.u_wbb.u_drain.wait_retry)
      wait_part_reg[u_dut.g_bank[b].u_miss.u_wbb.u_drain.wait_entry] <=
          u_dut.g_bank[b].u_miss.u_wbb.u_drain.wait_partition;
  end

  always_comb begin
    for (int entry = 0; entry < WBB_ENTRIES; entry++) begin
      logic [PART_BITS-1:0] owner;
      logic [PART_BITS-1:0] memory_part;
      logic pending;
      owner = u_dut.g_bank[b].u_miss.u_wbb.u_drain.entry_partition[entry*PART_BITS+:PART_BITS];
      memory_part =
          u_dut.g_bank[b].u_miss.u_wbb.u_drain.mem_wait_partition[entry*PART_BITS+:PART_BITS];
      pending = u_dut.g_bank[b].u_miss.u_wbb.u_drain.pending[entry];
      memory_other[entry] = u_dut.g_bank[b].u_miss.u_wbb.u_drain.mem_wait[entry] && pending &&
          owner != memory_part;
      wait_other[entry] = u_dut.g_bank[b].u_miss.u_wbb.u_drain.wait_force[entry] && pending &&
          owner != wait_part_reg[entry];
      withheld_own[entry] = pending && !u_dut.g_bank[b].u_miss.u_wbb.u_drain.force_raw[entry] &&
          ((u_dut.g_bank[b].u_miss.u_wbb.u_drain.mem_wait[entry] && owner == memory_part) ||
           (u_dut.g_bank[b].u_miss.u_wbb.u_drain.wait_force[entry] &&
            owner == wait_part_reg[entry]));
      older_forced[entry] = 1'b0;
      for (int older = 0; older < WBB_ENTRIES; older++) begin
        if ((u_dut.g_bank[b].u_miss.u_wbb.u_drain.mem_wait[entry] ||
             u_dut.g_bank[b].u_miss.u_wbb.u_drain.wait_force[entry]) &&
            u_dut.g_bank[b].u_miss.u_wbb.u_drain.block_flat[entry*WBB_ENTRIES+older] &&
            u_dut.g_bank[b].u_miss.u_wbb.u_drain.force_raw[older] && older != entry)
          older_forced[entry] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // SECDED results of merges, copies and write-backs
      if (u_dut.g_bank[b].u_bank.u_back.s5_merge_write_reg) begin
        if (u_dut.g_bank[b].u_bank.u_back.s5_corrected_reg) corner_hits[CORNER_ECC_MERGE_SINGLE]++;
        if (u_dut.g_bank[b].u_bank.u_back.s5_uncorrectable_reg)
          corner_hits[CORNER_ECC_MERGE_DOUBLE]++;
        if ((|u_dut.g_bank[b].u_bank.u_back.s5_poison_reg) &&
            (&u_dut.g_bank[b].u_bank.u_back.s5_wstrb_reg))
          corner_hits[CORNER_ECC_POISON_FULL_WRITE]++;
      end
      if (u_dut.g_bank[b].u_bank.u_back.s5_copy_reg) begin
        if (u_dut.g_bank[b].u_bank.u_back.s5_corrected_reg) corner_hits[CORNER_ECC_COPY_SINGLE]++;
        if (u_dut.g_bank[b].u_bank.u_back.s5_uncorrectable_reg)
          corner_hits[CORNER_ECC_COPY_DOUBLE]++;
      end
      if (u_dut.g_bank[b].u_bank.u_back.s5_data_push_reg && !u_dut.g_bank[b].u_bank.u_back.s5_around)
      begin
        if (u_dut.g_bank[b].u_bank.u_back.s5_corrected_reg)
          corner_hits[CORNER_ECC_WRITE_BACK_SINGLE]++;
        if (u_dut.g_bank[b].u_bank.u_back.s5_uncorrectable_reg)
          corner_hits[CORNER_ECC_WRITE_BACK_DOUBLE]++;
      end

      // Mask commit hold
      if (u_dut.g_bank[b].u_bank.u_front.u_input.commit_hold &&
          u_dut.g_bank[b].u_bank.u_front.u_input.pipe_busy)
        corner_hits[CORNER_COMMIT_HELD_IN_FLIGHT]++;
      if (u_dut.g_bank[b].u_bank.u_front.u_input.hold_first &&
          u_dut.g_bank[b].u_bank.u_front.u_input.op_exempt)
        corner_hits[CORNER_COMMIT_HELD_URGENT]++;

      // Drains of a full WBB
      if (u_dut.g_bank[b].u_miss.u_wbb.drain_state_reg == WBB_DRAIN_FORCE) begin
        if (u_dut.g_bank[b].u_miss.u_wbb.drain_kind_reg == WBB_WAITER_FILL)
          corner_hits[CORNER_FORCE_DRAIN_FILL]++;
        if (u_dut.g_bank[b].u_miss.u_wbb.drain_kind_reg == WBB_WAITER_WALK)
          corner_hits[CORNER_FORCE_DRAIN_WALK]++;
        if (u_dut.g_bank[b].u_miss.u_wbb.drain_kind_reg == WBB_WAITER_AROUND)
          corner_hits[CORNER_FORCE_DRAIN_AROUND]++;
      end
      if (u_dut.g_bank[b].u_miss.u_wbb.walk_wait_reg) corner_hits[CORNER_WALK_WAITS_FOR_WBB]++;
      if (u_dut.g_bank[b].u_miss.u_wbb.drain_start &&
          |(u_dut.g_bank[b].u_miss.u_wbb.pending_vec & ~u_dut.g_bank[b].u_miss.u_wbb.drain_candidates))
        corner_hits[CORNER_FORCE_DRAIN_WITHHELD_OWN]++;

      // Forced entries and the waits behind them
      if (|(u_dut.g_bank[b].u_miss.u_wbb.u_drain.mark & u_dut.g_bank[b].u_miss.u_wbb.u_drain.pending))
        corner_hits[CORNER_FORCE_MARKED]++;
      if (|memory_other) corner_hits[CORNER_FORCE_MEMORY_WAIT]++;
      if (|wait_other) corner_hits[CORNER_FORCE_DATA_WAIT]++;
      if (|withheld_own) corner_hits[CORNER_FORCE_WITHHELD_OWN]++;
      if (|older_forced) corner_hits[CORNER_FORCE_OLDER_FIRST]++;

      // B of a WBB entry in the cycle it is matched
      if (u_dut.g_bank[b].u_miss.u_wbb.done_valid) begin
        if (u_dut.g_bank[b].u_miss.u_wbb.cam_valid &&
            u_dut.g_bank[b].u_miss.u_wbb.cam_match[u_dut.g_bank[b].u_miss.u_wbb.done_entry])
          corner_hits[CORNER_WBB_B_AT_MATCH]++;
        if (u_dut.g_bank[b].u_miss.u_wbb.wait_valid && !u_dut.g_bank[b].u_miss.u_wbb.wait_retry &&
            u_dut.g_bank[b].u_miss.u_wbb.done_entry == u_dut.g_bank[b].u_miss.u_wbb.wait_entry)
          corner_hits[CORNER_WBB_B_AT_WAIT]++;
        if (resolve_found && u_dut.g_bank[b].u_miss.u_mshr.resolve_hit &&
            u_dut.g_bank[b].u_miss.u_wbb.done_entry == u_dut.g_bank[b].u_miss.u_mshr.resolve_entry)
        begin
          if (u_dut.g_bank[b].u_miss.u_mshr.resolve_full) corner_hits[CORNER_WBB_B_AT_COPY]++;
          else corner_hits[CORNER_WBB_B_AT_MEMORY_READ]++;
        end
      end

      // Released data movements by the first place that holds their line
      if (u_dut.g_bank[b].u_bank.u_back.u_decide.is_lookup) begin
        logic move_read;
        logic move_write;
        logic at_way;
        logic at_pending;
        logic at_victim;
        logic at_noinstall;
        logic at_wbb;
        logic at_nowhere;
        move_read = u_dut.g_bank[b].u_bank.u_back.u_decide.code == `HW_L2_OP_MOVE_READ;
        move_write = u_dut.g_bank[b].u_bank.u_back.u_decide.code == `HW_L2_OP_MOVE_WRITE;
        at_way = u_dut.g_bank[b].u_bank.u_back.u_decide.hit_valid;
        at_pending = !at_way && u_dut.g_bank[b].u_bank.u_back.u_decide.hit_pending;
        at_victim = !at_way && !at_pending && u_dut.g_bank[b].u_bank.u_back.u_decide.victim_valid;
        at_noinstall = !at_way && !at_pending && !at_victim &&
            u_dut.g_bank[b].u_bank.u_back.u_decide.noinstall_valid;
        at_wbb = !at_way && !at_pending && !at_victim && !at_noinstall &&
            u_dut.g_bank[b].u_bank.u_back.u_decide.wbb_valid;
        at_nowhere = !at_way && !at_pending && !at_victim && !at_noinstall && !at_wbb;
        if (move_read) begin
          if (at_way) corner_hits[CORNER_RELEASED_READ_WAY]++;
          if (at_pending) corner_hits[CORNER_RELEASED_READ_PENDING]++;
          if (at_victim) corner_hits[CORNER_RELEASED_READ_VICTIM]++;
          if (at_noinstall) corner_hits[CORNER_RELEASED_READ_NOINSTALL]++;
          if (at_wbb && u_dut.g_bank[b].u_bank.u_back.u_decide.wbb_full)
            corner_hits[CORNER_RELEASED_READ_WBB_FULL]++;
          if (at_wbb && !u_dut.g_bank[b].u_bank.u_back.u_decide.wbb_full)
            corner_hits[CORNER_RELEASED_READ_WBB_PARTIAL]++;
          if (at_nowhere && u_dut.g_bank[b].u_bank.u_back.u_decide.alloc_valid)
            corner_hits[CORNER_RELEASED_READ_NOWHERE]++;
        end
        if (move_write) begin
          if (at_way) corner_hits[CORNER_RELEASED_WRITE_WAY]++;
          if (at_pending) corner_hits[CORNER_RELEASED_WRITE_PENDING]++;
          if (at_victim) corner_hits[CORNER_RELEASED_WRITE_VICTIM]++;
          if (at_noinstall) corner_hits[CORNER_RELEASED_WRITE_NOINSTALL]++;
          if (at_wbb && u_dut.g_bank[b].u_bank.u_back.u_decide.wbb_full)
            corner_hits[CORNER_RELEASED_WRITE_WBB_FULL]++;
          if (at_wbb && !u_dut.g_bank[b].u_bank.u_back.u_decide.wbb_full)
            corner_hits[CORNER_RELEASED_WRITE_WBB_PARTIAL]++;
          if (at_nowhere && u_dut.g_bank[b].u_bank.u_back.u_decide.around_push)
            corner_hits[CORNER_RELEASED_WRITE_AROUND]++;
        end
        if ((move_write || u_dut.g_bank[b].u_bank.u_back.u_decide.code == `HW_L2_OP_WRITE) &&
            at_pending && u_dut.g_bank[b].u_bank.u_back.u_decide.merge_valid)
          corner_hits[CORNER_WRITE_MERGE_LIVE]++;
        if (move_write && at_noinstall && u_dut.g_bank[b].u_bank.u_back.u_decide.merge_valid)
          corner_hits[CORNER_WRITE_MERGE_NOINSTALL]++;

        // Lookup outcomes, in and outside the requester's mask
        if (u_dut.g_bank[b].u_bank.u_back.u_decide.code inside {`HW_L2_OP_READ, `HW_L2_OP_WRITE})
        begin
          int base;
          bit write;
          bit inside_mask;
          write = u_dut.g_bank[b].u_bank.u_back.u_decide.code == `HW_L2_OP_WRITE;
          inside_mask = u_dut.g_bank[b].u_bank.u_back.u_decide.hit_in_mask;
          base = -1;
          case (u_dut.g_bank[b].u_bank.u_back.u_decide.out_code)
            `HW_L2_OUT_HIT: base = CORNER_HIT_READ_IN;
            `HW_L2_OUT_MERGE: base = CORNER_MERGE_READ_IN;
            `HW_L2_OUT_WAIT_MSHR: base = CORNER_WAIT_READ_IN;
            `HW_L2_OUT_RETRY: corner_hits[write ? CORNER_RETRY_WRITE : CORNER_RETRY_READ]++;
            default: ;
          endcase
          if (base >= 0) corner_hits[base+2*int'(write)+int'(!inside_mask)]++;
          if (u_dut.g_bank[b].u_bank.u_back.u_decide.alloc_valid &&
              u_dut.g_bank[b].u_bank.u_back.u_decide.mask_empty)
            corner_hits[write ? CORNER_MISS_WRITE_EMPTY_MASK : CORNER_MISS_READ_EMPTY_MASK]++;
        end
      end

      // A WBB copy asked for while the bank reads the same array to forward
      if (u_dut.g_bank[b].u_miss.u_mshr.copy_req_valid && u_dut.g_bank[b].u_bank.m_forward_valid)
        corner_hits[CORNER_COPY_BESIDE_FORWARD]++;
    end
  end
end

// -----------------------------------------------------------------------------
// Ingress response buffer and regulator buckets
// -----------------------------------------------------------------------------
always @(posedge clk) begin
  if (rst_n && (&u_dut.u_ingress.entry_waiting)) corner_hits[CORNER_RESPONSE_BUFFER_FULL]++;
end

for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_corner_bucket
  always @(posedge clk) begin
    if (rst_n && (u_dut.u_memport.u_regulator.g_partition[p].min_sum <
                  u_dut.u_memport.u_regulator.bottom_reg ||
                  u_dut.u_memport.u_regulator.g_partition[p].max_sum <
                  u_dut.u_memport.u_regulator.bottom_reg))
      corner_hits[CORNER_BUCKET_BELOW_BOTTOM]++;
  end
end
`endif

function automatic void corner_report();
  /*verilator no_inline_task*/
  for (int kind = 0; kind < CORNER_KINDS; kind++)
  if (corner_hits[kind] != 0) begin
    corner_t name;
    name = corner_t'(kind);
    $display("tb_top: corner %s seen in %0d cycles", name.name(), corner_hits[kind]);
  end
endfunction

// A test fails when the corner it was written for never happened
function automatic void expect_corner(input corner_t kind);
  /*verilator no_inline_task*/
  check(corner_hits[kind] != 0, $sformatf("corner %s never happened", kind.name()));
endfunction

// =============================================================================
// WBB copy beside a forwarding read
// =============================================================================
// Partition p (one way) writes part of b, reads b past its target list and
// then misses on c in the same set, which supersedes b's MSHR. The superseded
// MSHR hands its dirty line to the WBB, and the reads waiting on it are
// released onto that full entry, each a forwarding read. Among those reads q
// reads lines that a bypass partition left in full WBB entries, each a WBB
// copy. Memory holds every AW, so no entry leaves during a round.
//
// A copy request can meet a forward only while it waits behind an earlier
// copy, and where a burst of copy lookups pushes the released reads depends
// on the bank's pick. Each round therefore sends a burst of two to four copy
// lookups at an offset from the first forward, and the remaining copies once
// the burst has drained. Offset and burst length together sweep the collision.
task automatic test_wbb_forward_copy();
  /*verilator no_inline_task*/
  int                 p;
  int                 q;
  int                 bypass;
  int                 latency;
  int                 waiting;
  int                 copies;
  int                 rounds;
  int unsigned        waited;
  logic        [63:0] b_line;
  logic        [63:0] c_line;
  logic        [63:0] copy_lines[$];
  int unsigned        copy_reads[$];
  int unsigned        prior;
  longint unsigned    forwards_before;

  p       = 1;
  q       = 2;
  bypass  = 3;
  latency = int'(plusarg_int("latency", 120));
  waiting = int'(plusarg_int("waiting", 5));
  copies  = int'(plusarg_int("copies", 4));
  rounds  = int'(plusarg_int("rounds", 36));
  wait_init_done();
  set_shadow(p, way_bit(0));
  set_shadow(q, ALL_WAYS << (NUM_WAYS / 2));
  set_shadow(bypass, '0);
  commit_masks();
  forwards_before = tb_top_forward_pkg::forwards;

  for (int n = 0; n < rounds; n++) begin
    int set;
    int burst;
    int offset;
    set    = 1 + n % (SETS_PER_BANK - 1);
    burst  = 2 + n % 3;
    offset = n / 3 % 12;
    if (burst > copies) burst = copies;
    b_line = line_addr(0, set, part_tag(p, 2000 + n));
    c_line = line_addr(0, set, part_tag(p, 3000 + n));
    copy_lines.delete();
    copy_reads.delete();

    // Full bypass writes park the copy lines in the WBB
    u_ddr.awready_percent = 0;
    u_ddr.set_read_latency(latency, latency, 0);
    for (int k = 0; k < copies; k++) begin
      copy_lines.push_back(line_addr(0, set + 1 + k, part_tag(bypass, 4000 + n * 16 + k)));
      write_req(7, 112 + k, copy_lines[k], bypass, '1);
    end
    drain_core(7, 5000);
    foreach (copy_lines[k]) copy_reads.push_back(reads_of(copy_lines[k]));

    // Dirty miss of b, readers past the target list, then c supersedes it
    prior = reads_of(b_line);
    write_req(0, 0, b_line, p, random_strobes());
    wait_cycles(12);
    for (int k = 0; k < MSHR_TARGETS - 1 + waiting; k++)
      read_req(1 + k % 4, (1 + k % 4) * 16 + k / 4, b_line, p);
    wait_cycles(30);
    read_req(5, 80, c_line, p);
    while (reads_of(b_line) == prior) @(posedge clk);

    // Copy lookups timed from the first forward of b
`ifdef HW_L2_NETLIST
    check(1'b0, "a netlist keeps no bank forwarding read to time the copy lookups from");
`else
    waited = 0;
    while (u_dut.g_bank[0].u_bank.m_forward_valid !== 1'b1 && waited < latency + 200) begin
      @(posedge clk);
      waited++;
    end
    check(u_dut.g_bank[0].u_bank.m_forward_valid === 1'b1,
          "no forwarding read of b after its fill");
`endif
    wait_cycles(offset);
    for (int k = 0; k < burst; k++) read_req(6, 96 + k, copy_lines[k], q);
    drain_core(6, 5000);
    for (int k = burst; k < copies; k++) read_req(6, 96 + k, copy_lines[k], q);
    drain_core(6, 5000);
    for (int k = 0; k < copies; k++)
      expect_reads(copy_lines[k], copy_reads[k], 0, "read of a line held in a full WBB entry");

    u_ddr.awready_percent = 100;
    drain();

    // Every line read again from its own partition
    read_req(0, 1, b_line, p);
    for (int k = 0; k < copies; k++) read_req(6, 96 + k, copy_lines[k], q);
    drain();
  end

  $display("tb_top: %0d forwarding reads, WBB copy requested beside a forwarding read in %0d cycles",
           tb_top_forward_pkg::forwards - forwards_before, corner_hits[CORNER_COPY_BESIDE_FORWARD]);
  check(tb_top_forward_pkg::forwards != forwards_before, "no read was forwarded from the WBB");
  expect_corner(CORNER_COPY_BESIDE_FORWARD);
  quiet_ddr();
endtask

// =============================================================================
// Data errors on merges, victim copies and write-backs
// =============================================================================
localparam logic [63:0] WORD_STROBES = 64'hFF;

function automatic logic [63:0] word_strobes(input int word);
  /*verilator no_inline_task*/
  return WORD_STROBES << (8 * word);
endfunction

// Flip one bit of a word, or two bits for an uncorrectable word
task automatic spoil_word(input logic [63:0] addr, input int way, input int word, input bit double);
  /*verilator no_inline_task*/
  flip_data_bits(bank_of(addr), set_of(addr), way, 64 * word + 3, double ? 64 * word + 11 : -1);
  if (double) u_sb.model.note_data_error(34'(line_of(addr)), u_sb.cycle);
endtask

// A read after the error was overwritten must not get SLVERR from the note
task automatic read_without_error(input int core, input int id, input logic [63:0] addr,
                                  input int partition);
  /*verilator no_inline_task*/
  u_sb.model.error_window = 0;
  read_req(core, id, addr, partition);
  drain();
  u_sb.model.error_window = 512;
endtask

task automatic expect_ecc_counts(input int unsigned corrected, input int unsigned uncorrectable,
                                 input string what);
  /*verilator no_inline_task*/
  apb_expect(REG_ECC_CORR_COUNT, 32'(corrected), '1, {"ECC_CORR_COUNT after ", what});
  apb_expect(REG_ECC_ERR_COUNT, 32'(uncorrectable), '1, {"ECC_ERR_COUNT after ", what});
endtask

// Partition p holds one way of bank 0 and q another. Each case spoils one
// word of a resident line and then reads that row once, by a partial-write
// merge, a victim copy or a victim write-back. Uncorrectable words are
// rewritten in full before the line is read from memory, because memory
// keeps the word as it was read.
task automatic test_ecc_paths();
  /*verilator no_inline_task*/
  int                 p;
  int                 q;
  int                 way_p;
  int                 way_q;
  int unsigned        corrected;
  int unsigned        uncorrectable;
  logic        [63:0] line;
  logic        [63:0] other;

  p     = 1;
  q     = 2;
  way_p = 2;
  way_q = 5;
  wait_init_done();
  set_shadow(p, way_bit(way_p));
  set_shadow(q, way_bit(way_q));
  commit_masks();
  u_ddr.set_read_latency(20, 20, 0);
  corrected     = 0;
  uncorrectable = 0;

  for (int double = 0; double < 2; double++) begin
    int set;
    set = 4 + 8 * double;

    // Merge of a partial write over a spoiled word
    line = line_addr(0, set, part_tag(p, 5000 + double));
    write_req(0, 0, line, p, '1);
    drain();
    spoil_word(line, way_p, 0, double != 0);
    write_req(0, 0, line, p, word_strobes(1));
    drain();
    if (double != 0) uncorrectable++;
    else corrected++;
    expect_ecc_counts(corrected, uncorrectable, "a merge");
    read_req(1, 16, line, p);
    drain();
    if (double != 0) uncorrectable += 2;
    write_req(0, 0, line, p, word_strobes(0));
    drain();
    read_without_error(1, 17, line, p);

    // Victim copy: b's miss makes the line its victim record, and q's read
    // copies the record from the data slot while b's fetch is slow
    other = line_addr(0, set, part_tag(p, 5100 + double));
    u_ddr.set_read_latency(400, 400, 0);
    read_req(2, 32, other, p);
    wait_cycles(40);
    spoil_word(line, way_p, 3, double != 0);
    read_req(3, 48, line, q);
    drain_core(3, 2000);
    if (double != 0) uncorrectable++;
    else corrected++;
    expect_ecc_counts(corrected, uncorrectable, "a victim copy");
    u_ddr.set_read_latency(20, 20, 0);
    drain();
    write_req(3, 49, line, q, word_strobes(3));
    drain();
    if (double != 0) uncorrectable++;
    read_without_error(3, 50, line, q);

    // Write-back of a dirty victim over a spoiled word
    line  = line_addr(0, set + 1, part_tag(p, 5200 + double));
    other = line_addr(0, set + 1, part_tag(p, 5300 + double));
    write_req(0, 1, line, p, '1);
    drain();
    spoil_word(line, way_p, 5, double != 0);
    read_req(4, 64, other, p);
    drain();
    drain_memory();
    if (double != 0) uncorrectable++;
    else corrected++;
    expect_ecc_counts(corrected, uncorrectable, "a victim write-back");
    if (double != 0) write_req(0, 2, line, p, '1);
    read_without_error(5, 80, line, p);
    expect_ecc_counts(corrected, uncorrectable, "a read of the written-back line");
  end

  // Full-line write over a spoiled word. What it counts is checked by
  // top_ecc_poison_write, so only the data is checked here.
  line = line_addr(0, 30, part_tag(p, 5500));
  write_req(0, 3, line, p, '1);
  drain();
  spoil_word(line, way_p, 7, 1);
  write_req(0, 3, line, p, '1);
  drain();
  read_without_error(5, 81, line, p);

  expect_corner(CORNER_ECC_MERGE_SINGLE);
  expect_corner(CORNER_ECC_MERGE_DOUBLE);
  expect_corner(CORNER_ECC_POISON_FULL_WRITE);
  expect_corner(CORNER_ECC_COPY_SINGLE);
  expect_corner(CORNER_ECC_COPY_DOUBLE);
  expect_corner(CORNER_ECC_WRITE_BACK_SINGLE);
  expect_corner(CORNER_ECC_WRITE_BACK_DOUBLE);
  apb_write(REG_STATUS, 32'h2);
  quiet_ddr();
endtask

// A full-line write hit over a line with an uncorrectable word, first a
// spoiled word and then a word that a merge left poisoned. The write replaces
// every byte and is not among the data array reads that check words, so it
// counts and logs nothing, and the line reads back clean.
logic [31:0] ecc_corrected_before;
logic [31:0] ecc_uncorrectable_before;

task automatic ecc_before();
  /*verilator no_inline_task*/
  apb_write(REG_STATUS, 32'h2);
  apb_read(REG_ECC_CORR_COUNT, ecc_corrected_before);
  apb_read(REG_ECC_ERR_COUNT, ecc_uncorrectable_before);
endtask

task automatic ecc_after(input string what, input int unsigned corrected,
                         input int unsigned uncorrectable, input bit status_set);
  /*verilator no_inline_task*/
  logic [31:0] corrected_now;
  logic [31:0] uncorrectable_now;
  logic [31:0] status;
  apb_read(REG_ECC_CORR_COUNT, corrected_now);
  apb_read(REG_ECC_ERR_COUNT, uncorrectable_now);
  apb_read(REG_STATUS, status);
  check(corrected_now - ecc_corrected_before == corrected &&
            uncorrectable_now - ecc_uncorrectable_before == uncorrectable &&
            status[STATUS_UNCORR_ERR] == status_set,
        $sformatf(
        "%s: ECC_CORR_COUNT +%0d, ECC_ERR_COUNT +%0d, STATUS.UNCORR_ERR %0d, expected +%0d, +%0d, %0d",
        what,
        corrected_now - ecc_corrected_before,
        uncorrectable_now - ecc_uncorrectable_before,
        status[STATUS_UNCORR_ERR],
        corrected,
        uncorrectable,
        status_set
        ));
endtask

task automatic test_ecc_poison_write();
  /*verilator no_inline_task*/
  int                 p;
  int                 way;
  logic        [63:0] line;

  p   = 1;
  way = 3;
  wait_init_done();
  set_mask_now(p, way_bit(way));
  line = line_addr(0, 9, part_tag(p, 5400));
  write_req(0, 0, line, p, '1);
  drain();

  // Spoiled word under a full-line write
  spoil_word(line, way, 6, 1);
  ecc_before();
  write_req(0, 0, line, p, '1);
  drain();
  ecc_after("full-line write over a spoiled word", 0, 0, 0);
  read_without_error(1, 16, line, p);

  // Poisoned word left by a merge, then a full-line write
  spoil_word(line, way, 2, 1);
  ecc_before();
  write_req(0, 0, line, p, word_strobes(4));
  drain();
  ecc_after("merge over a spoiled word", 0, 1, 1);
  ecc_before();
  write_req(0, 0, line, p, '1);
  drain();
  ecc_after("full-line write over a poisoned word", 0, 0, 0);
  ecc_before();
  read_without_error(1, 17, line, p);
  ecc_after("read after the full-line write", 0, 0, 0);

  expect_corner(CORNER_ECC_POISON_FULL_WRITE);
  apb_write(REG_STATUS, 32'h2);
endtask

// =============================================================================
// Response buffer full
// =============================================================================
// Every core's partition is latency-class, so no reserve holds entries back
// and the request table can fill. With RREADY and BREADY low every entry ends
// up holding a response that waits for its channel. Rounds of reads only,
// writes only and both are run.
task automatic test_response_buffer_full();
  /*verilator no_inline_task*/
  int unsigned waited;
  int unsigned held;
  logic [63:0] line;

  wait_init_done();
  for (int c = 0; c < NUM_CORES; c++) set_ctrl(c % NUM_PARTITIONS, 1, 0, 1);

  // Resident lines for the reads
  for (int c = 0; c < NUM_CORES; c++)
  for (int k = 0; k < 16; k += 2)
  read_req(c, c * 16 + k, line_addr(k % NUM_BANKS, 20 + c, part_tag(c % NUM_PARTITIONS, 6000 + k)),
           c % NUM_PARTITIONS);
  drain();

  for (int round = 0; round < int'(plusarg_int("rounds", 3)); round++) begin
    u_cu.rready_pct = 0;
    u_cu.bready_pct = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int k = 0; k < 16; k++) begin
        line = line_addr(k % NUM_BANKS, 20 + c, part_tag(c % NUM_PARTITIONS, 6000 + k));
        if (round % 3 == 0 || (round % 3 == 2 && k % 2 == 0))
          read_req(c, c * 16 + k, line, c % NUM_PARTITIONS);
        else write_req(c, c * 16 + k, line, c % NUM_PARTITIONS, (round % 2 == 0) ? '1 :
                       random_strobes());
      end
    end
`ifdef HW_L2_NETLIST
    check(1'b0, "a netlist keeps no ingress response state to wait on");
`else
    waited = 0;
    while (!(&u_dut.u_ingress.entry_waiting) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    $display("tb_top: round %0d: %0d of %0d entries hold a buffered response, RVALID %0d, BVALID %0d",
             round, $countones(u_dut.u_ingress.entry_waiting), REQ_ENTRIES, s_axi_rvalid,
             s_axi_bvalid);
`endif
    held = u_sb.outstanding();
    check(held == REQ_ENTRIES, $sformatf(
          "round %0d: %0d requests outstanding with every response held, expected %0d",
          round, held, REQ_ENTRIES));
    check(s_axi_arready === 1'b0 && s_axi_awready === 1'b0, $sformatf(
          "round %0d: a request channel is ready with the request table full", round));
    wait_cycles(20);
    u_cu.rready_pct = 100;
    u_cu.bready_pct = 100;
    drain();
  end

  expect_corner(CORNER_RESPONSE_BUFFER_FULL);
  for (int c = 0; c < NUM_CORES; c++) set_ctrl(c % NUM_PARTITIONS, 0, 0, 1);
endtask

// =============================================================================
// Mask commit held by an urgent lookup
// =============================================================================
// Latency-class partitions keep urgent read hits in front of every bank while
// commits of unchanged masks start at drifting offsets, so some hold begins
// with an urgent lookup presented.
task automatic commit_churn_urgent(input int unsigned commits);
  /*verilator no_inline_task*/
  for (int n = 0; n < int'(commits); n++) begin
    commit_masks();
    wait_cycles(7 + n % 13);
  end
endtask

task automatic test_commit_held_urgent();
  /*verilator no_inline_task*/
  int unsigned commits;
  int unsigned reads;

  commits = plusarg_int("commits", 60);
  reads   = plusarg_int("reads", 300);
  wait_init_done();
  for (int c = 0; c < NUM_CORES; c++) set_ctrl(c % NUM_PARTITIONS, 1, 0, 1);
  for (int c = 0; c < NUM_CORES; c++)
  for (int k = 0; k < 32; k++)
  read_req(c, c * 16 + k % 16, line_addr(k % NUM_BANKS, 30 + k % 8, part_tag(c % NUM_PARTITIONS,
                                                                               6100 + k)),
           c % NUM_PARTITIONS);
  drain();

  fork
    commit_churn_urgent(commits);
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int n = 0; n < int'(reads); n++)
      read_req(c, c * 16 + n % 16, line_addr((n + c) % NUM_BANKS, 30 + n % 8, part_tag(
               c % NUM_PARTITIONS, 6100 + n % 32)), c % NUM_PARTITIONS);
    end
  join
  drain();

  $display("tb_top: %0d commits, held by an urgent lookup at their start in %0d bank cycles",
           commits, corner_hits[CORNER_COMMIT_HELD_URGENT]);
  expect_corner(CORNER_COMMIT_HELD_URGENT);
  for (int c = 0; c < NUM_CORES; c++) set_ctrl(c % NUM_PARTITIONS, 0, 0, 1);
endtask

// =============================================================================
// Released writes waiting on a WBB entry's B
// =============================================================================
// As in the forwarding test, p's dirty miss of b is superseded, so its fill
// hands b to the WBB as a full entry charged to p. Writes of b that waited on
// the full target list are then released onto that entry and wait for its B.
// In the first rounds p has 1/256 of the port, so the entry stays unissued:
// a write of q forces it, and a write of p alone leaves it to p's tokens. The
// later rounds give p its share back and move the write latency one cycle a
// round, so the entry's B meets the wait notices at some offset.
task automatic test_wbb_released_waits();
  /*verilator no_inline_task*/
  int                 p;
  int                 q;
  int                 latency;
  int                 rounds;
  int                 throttled;
  logic        [63:0] b_line;
  logic        [63:0] c_line;

  p         = 1;
  q         = 2;
  latency   = int'(plusarg_int("latency", 120));
  rounds    = int'(plusarg_int("rounds", 48));
  throttled = int'(plusarg_int("throttled", 6));
  wait_init_done();
  set_shadow(p, way_bit(0));
  set_shadow(q, ALL_WAYS << (NUM_WAYS / 2));
  commit_masks();
  apb_write(part_reg(p, PART_BW), (32'd1 << 16) | 32'd0);

  for (int n = 0; n < rounds; n++) begin
    int  set;
    bit  q_writes;
    bit  p_writes;
    set      = 1 + n % (SETS_PER_BANK - 1);
    q_writes = n >= throttled || n % 2 == 0;
    p_writes = n >= throttled || n % 2 != 0;
    b_line   = line_addr(0, set, part_tag(p, 7000 + n));
    c_line   = line_addr(0, set, part_tag(p, 7100 + n));
    if (n == throttled) apb_write(part_reg(p, PART_BW), 32'd256 << 16);
    u_ddr.set_read_latency(latency, latency, 0);
    u_ddr.write_latency_min = 1 + n % 24;
    u_ddr.write_latency_max = 1 + n % 24;

    // Dirty miss of b with a full target list, writes waiting behind it
    write_req(0, 0, b_line, p, random_strobes());
    wait_cycles(12);
    for (int k = 0; k < MSHR_TARGETS - 1; k++) read_req(1 + k, (1 + k) * 16, b_line, p);
    wait_cycles(12);
    if (q_writes) write_req(4, 64, b_line, q, random_strobes());
    wait_cycles(6);
    if (p_writes) write_req(5, 80, b_line, p, random_strobes());
    wait_cycles(20);
    read_req(6, 96, c_line, p);
    drain();
    read_req(0, 1, b_line, q);
    drain();
  end

  $display("tb_top: released waits forced for another partition in %0d cycles, held for the own partition in %0d, B in the cycle of a wait notice %0d times",
           corner_hits[CORNER_FORCE_DATA_WAIT], corner_hits[CORNER_FORCE_WITHHELD_OWN],
           corner_hits[CORNER_WBB_B_AT_WAIT]);
  expect_corner(CORNER_FORCE_DATA_WAIT);
  expect_corner(CORNER_FORCE_WITHHELD_OWN);
  expect_corner(CORNER_WBB_B_AT_WAIT);
  quiet_ddr();
  u_ddr.write_latency_min = 2;
  u_ddr.write_latency_max = 30;
endtask

// =============================================================================
// Older entry of a line forced first
// =============================================================================
// Partition a has an empty mask and 1/256 of the port, so its two partial
// writes of a line stay in the WBB as an older and a newer entry. A read of r
// then waits for the newer entry's B before its memory read, which forces the
// newer entry and, ahead of it, the older one. The first rounds spend a's
// burst, so the later ones find its buckets empty.
task automatic test_wbb_forced_older();
  /*verilator no_inline_task*/
  int                 a;
  int                 r;
  int                 rounds;
  logic        [63:0] line;
  int unsigned        prior;

  a      = 2;
  r      = 1;
  rounds = int'(plusarg_int("rounds", 12));
  wait_init_done();
  set_shadow(a, '0);
  set_shadow(r, ALL_WAYS << (NUM_WAYS / 2));
  commit_masks();
  apb_write(part_reg(a, PART_BW), (32'd1 << 16) | 32'd0);
  u_ddr.set_read_latency(20, 40, 0);

  for (int n = 0; n < rounds; n++) begin
    line = line_addr(0, 1 + n % (SETS_PER_BANK - 1), part_tag(a, 7200 + n));
    write_req(0, 0, line, a, random_strobes());
    drain_core(0, 5000);
    write_req(0, 1, line, a, random_strobes());
    drain_core(0, 5000);
    prior = reads_of(line);
    read_req(1, 16, line, r);
    drain_core(1, 20000);
    expect_reads(line, prior, 1, "read behind two partial entries");
    check(writes_of(line) >= 2, $sformatf("line %h read before both of its entries were written",
                                          line_of(line)));
  end

  $display("tb_top: newer entry waited on with an older one forced first in %0d cycles",
           corner_hits[CORNER_FORCE_OLDER_FIRST]);
  expect_corner(CORNER_FORCE_MEMORY_WAIT);
  expect_corner(CORNER_FORCE_OLDER_FIRST);
  apb_write(part_reg(a, PART_BW), 32'd256 << 16);
  drain();
  quiet_ddr();
endtask

// =============================================================================
// B of a WBB entry in the cycle a new MSHR takes its line from it
// =============================================================================
// A bypass partition leaves a line in the WBB, full in even rounds and
// partial in odd ones, and q misses on it a little later each round. Memory
// answers every write after a fixed latency, so the entry's B moves across
// the copy or memory-read decision of q's MSHR.
task automatic test_wbb_b_at_copy();
  /*verilator no_inline_task*/
  int                 q;
  int                 bypass;
  int                 rounds;
  logic        [63:0] line;
  int unsigned        prior;

  q      = 2;
  bypass = 3;
  rounds = int'(plusarg_int("rounds", 96));
  wait_init_done();
  set_shadow(q, ALL_WAYS << (NUM_WAYS / 2));
  set_shadow(bypass, '0);
  commit_masks();
  u_ddr.set_read_latency(20, 20, 0);
  u_ddr.write_latency_min = 24;
  u_ddr.write_latency_max = 24;

  for (int n = 0; n < rounds; n++) begin
    bit full;
    full = n % 2 == 0;
    line = line_addr(n % NUM_BANKS, 1 + (n / NUM_BANKS) % (SETS_PER_BANK - 1), part_tag(
                     bypass, 7400 + n));
    write_req(0, 0, line, bypass, full ? '1 : random_strobes());
    drain_core(0, 5000);
    wait_cycles((n / 2) % 48);
    prior = reads_of(line);
    read_req(1, 16, line, q);
    drain();
    if (full && (n / 2) % 48 < 8)
      expect_reads(line, prior, 0, "miss on a line held in a full WBB entry");
  end

  $display("tb_top: entry B in the cycle of a WBB copy %0d times, of a memory read after write-back %0d times",
           corner_hits[CORNER_WBB_B_AT_COPY], corner_hits[CORNER_WBB_B_AT_MEMORY_READ]);
  expect_corner(CORNER_WBB_B_AT_COPY);
  expect_corner(CORNER_WBB_B_AT_MEMORY_READ);
  quiet_ddr();
  u_ddr.write_latency_min = 2;
  u_ddr.write_latency_max = 30;
endtask

// =============================================================================
// Error counter past 16 bits
// =============================================================================
// Sixteen lines per bank sit in way 0 with one flipped bit each. A read hit
// corrects the word in the data passed on but leaves the array as it is, so
// every later hit of those lines is one more corrected read. More than 2^16
// hits take ECC_CORR_COUNT past its low half.
task automatic test_ecc_count_carry();
  /*verilator no_inline_task*/
  int                 p;
  int unsigned        target;
  int unsigned        n;
  longint unsigned    beats_before;
  longint unsigned    reads_before;
  logic        [31:0] corrected;
  logic        [63:0] lines      [$];

  p      = 1;
  target = plusarg_int("reads", 66000);
  wait_init_done();
  set_mask_now(p, way_bit(0));
  for (int i = 0; i < 16 * NUM_BANKS; i++) begin
    lines.push_back(line_addr(i % NUM_BANKS, 2 + 3 * (i / NUM_BANKS), part_tag(p, 7600 + i)));
    read_req(i % NUM_CORES, (i % NUM_CORES) * 16 + (i / NUM_CORES) % 16, lines[i], p);
  end
  drain();
  foreach (lines[i]) flip_data_bits(bank_of(lines[i]), set_of(lines[i]), 0, 64 * (i % 8) + i % 64,
                                    -1);
  apb_expect(REG_ECC_CORR_COUNT, 32'd0, '1, "ECC_CORR_COUNT before the hits");

  beats_before = s_r_beats;
  reads_before = total_reads;
  n = 0;
  while (n < target) begin
    foreach (cores[c]) begin
      while (cores[c].directed.size() < 24 && n < target) begin
        read_req(c, c * 16 + n % 8, lines[n%lines.size()], p);
        n++;
      end
    end
    @(posedge clk);
  end
  drain();
  check(total_reads == reads_before, "a read of a resident line went to memory");
  apb_read(REG_ECC_CORR_COUNT, corrected);
  $display("tb_top: %0d corrected read hits, ECC_CORR_COUNT %0d", s_r_beats - beats_before,
           corrected);
  check(longint'(corrected) == s_r_beats - beats_before, $sformatf(
        "ECC_CORR_COUNT %0d after %0d corrected read hits", corrected, s_r_beats - beats_before));
  check(corrected > 32'hFFFF, "fewer than 2^16 corrected reads were made");
  apb_expect(REG_ECC_ERR_COUNT, 32'd0, '1, "ECC_ERR_COUNT after single-bit errors only");
endtask

// =============================================================================
// Lookup outcomes and released data movements
// =============================================================================
// Partition p owns way 0 of bank 0, q the upper half of the ways, e has an
// empty mask and m one MSHR. Lines of p are looked up by q to reach the
// outcomes outside q's mask.
task automatic release_outcomes(input int p, input int q, input int e, input int m);
  /*verilator no_inline_task*/
  logic [63:0] x;
  logic [63:0] y;
  logic [63:0] z;

  // Hits in and outside the mask
  x = line_addr(0, 40, part_tag(p, 7700));
  read_req(0, 0, x, p);
  drain();
  read_req(1, 16, x, q);
  drain();
  write_req(1, 17, x, q, random_strobes());
  drain();
  read_req(0, 1, x, p);
  write_req(0, 2, x, p, random_strobes());
  drain();

  // Merges and waits on a slow miss, then the waiters released onto the way
  u_ddr.set_read_latency(200, 200, 0);
  y = line_addr(0, 41, part_tag(p, 7701));
  read_req(0, 0, y, p);
  wait_cycles(12);
  write_req(0, 1, y, p, random_strobes());
  read_req(1, 16, y, q);
  write_req(2, 32, y, q, random_strobes());
  wait_cycles(12);
  read_req(3, 48, y, p);
  write_req(4, 64, y, p, random_strobes());
  read_req(5, 80, y, q);
  write_req(6, 96, y, q, random_strobes());
  z = line_addr(0, 42, part_tag(p, 7702));
  read_req(7, 112, z, p);
  wait_cycles(12);
  read_req(7, 113, z, p);
  drain();

  // Misses of an empty mask, and retries of a partition with one MSHR
  u_ddr.set_read_latency(100, 100, 0);
  read_req(0, 3, line_addr(0, 43, part_tag(e, 7703)), e);
  write_req(1, 18, line_addr(0, 44, part_tag(e, 7704)), e, random_strobes());
  set_mshr(m, 0, 1);
  read_req(2, 33, line_addr(0, 45, part_tag(m, 7705)), m);
  read_req(3, 49, line_addr(0, 46, part_tag(m, 7706)), m);
  write_req(4, 65, line_addr(0, 47, part_tag(m, 7707)), m, random_strobes());
  drain();
  set_mshr(m, 0, MSHRS_PER_BANK);
endtask

// Waiters of a superseded MSHR of x are released at its fill and match x
// again. Mode 0 sends a read of e (empty mask) after the supersede, whose
// match-again MSHR installs nothing and is still fetching x at the release.
// Mode 1 leaves x nowhere, so the read is fetched around the cache and the
// write goes around it. Mode 2 starts with a partial write of p and fails
// x's fetch, so the superseded MSHR hands only the written bytes to the WBB
// and the released read waits for that partial entry. Mode 3 is mode 0 with
// a read of q, whose match-again MSHR takes one of q's ways, so the released
// read and write find x pending in a live MSHR.
task automatic release_after_supersede(input int p, input int q, input int e, input int round,
                                       input int mode);
  /*verilator no_inline_task*/
  logic [63:0] x;
  logic [63:0] v;
  x = line_addr(0, 48 + round, part_tag(p, 7710 + round));
  v = line_addr(0, 48 + round, part_tag(p, 7720 + round));
  u_ddr.set_read_latency(150, 150, 0);
  if (mode == 2) begin
    u_ddr.add_error_range(line_of(x), line_of(x), 2'b10, 1, 0);
    write_req(0, 0, x, p, random_strobes());
  end else begin
    read_req(0, 0, x, p);
  end
  wait_cycles(12);
  for (int k = 1; k < MSHR_TARGETS; k++) read_req(k, k * 16, x, p);
  wait_cycles(12);
  read_req(4, 64, x, p);
  if (mode != 2) write_req(5, 80, x, p, random_strobes());
  wait_cycles(12);
  read_req(6, 96, v, p);
  wait_cycles(20);
  u_ddr.set_read_latency(300, 300, 0);
  if (mode == 0) read_req(7, 112, x, e);
  if (mode == 3) read_req(7, 112, x, q);
  drain();
  u_ddr.range_count = 0;
  read_req(0, 1, x, p);
  drain();
endtask

// Waiters of p's miss of x are released when x is installed. A miss of v in
// the same set, sent a little later each round, takes x's way first in some
// rounds, so the released read and write find x as v's victim record.
task automatic release_onto_victim(input int p, input int q, input int round);
  /*verilator no_inline_task*/
  logic [63:0] x;
  logic [63:0] v;
  int unsigned prior;
  x = line_addr(0, 1 + round % 32, part_tag(p, 7800 + round));
  v = line_addr(0, 1 + round % 32, part_tag(p, 7900 + round));
  u_ddr.set_read_latency(100, 100, 0);
  prior = reads_of(x);
  read_req(0, 0, x, p);
  wait_cycles(12);
  for (int k = 1; k < MSHR_TARGETS; k++) read_req(k, k * 16, x, p);
  wait_cycles(12);
  read_req(4, 64, x, q);
  write_req(5, 80, x, q, random_strobes());
  while (reads_of(x) == prior) @(posedge clk);
  u_ddr.set_read_latency(300, 300, 0);
  wait_cycles(90 + round % 24);
  read_req(6, 96, v, p);
  drain();
  read_req(7, 112, x, q);
  drain();
endtask

task automatic test_release_matrix();
  /*verilator no_inline_task*/
  int p;
  int q;
  int e;
  int m;
  p = 1;
  q = 2;
  e = 3;
  m = 4;
  wait_init_done();
  set_shadow(p, way_bit(0));
  set_shadow(q, ALL_WAYS << (NUM_WAYS / 2));
  set_shadow(e, '0);
  commit_masks();

  release_outcomes(p, q, e, m);
  for (int round = 0; round < 16; round++) release_after_supersede(p, q, e, round, round % 4);
  for (int round = 0; round < int'(plusarg_int("rounds", 48)); round++)
    release_onto_victim(p, q, round);
  quiet_ddr();

  for (int kind = CORNER_HIT_READ_IN; kind <= CORNER_RETRY_WRITE; kind++)
    expect_corner(corner_t'(kind));
  expect_corner(CORNER_RELEASED_READ_WAY);
  expect_corner(CORNER_RELEASED_WRITE_WAY);
  expect_corner(CORNER_RELEASED_READ_VICTIM);
  expect_corner(CORNER_RELEASED_WRITE_VICTIM);
  expect_corner(CORNER_RELEASED_READ_NOINSTALL);
  expect_corner(CORNER_RELEASED_WRITE_NOINSTALL);
  expect_corner(CORNER_WRITE_MERGE_NOINSTALL);
  expect_corner(CORNER_RELEASED_READ_NOWHERE);
  expect_corner(CORNER_RELEASED_WRITE_AROUND);
  expect_corner(CORNER_RELEASED_READ_WBB_PARTIAL);
  expect_corner(CORNER_RELEASED_READ_PENDING);
  expect_corner(CORNER_RELEASED_WRITE_PENDING);
endtask

// =============================================================================
// Dispatch
// =============================================================================
function automatic bit is_cover_test(input string name);
  /*verilator no_inline_task*/
  return name inside {"top_wbb_forward_copy", "top_ecc_paths", "top_ecc_poison_write",
                      "top_response_buffer_full", "top_commit_held_urgent",
                      "top_wbb_released_waits", "top_wbb_forced_older",
                      "top_wbb_b_at_copy", "top_ecc_count_carry",
                      "top_release_matrix"};
endfunction

task automatic run_cover_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "top_wbb_forward_copy": test_wbb_forward_copy();
    "top_ecc_paths":        test_ecc_paths();
    "top_ecc_poison_write": test_ecc_poison_write();
    "top_response_buffer_full": test_response_buffer_full();
    "top_commit_held_urgent": test_commit_held_urgent();
    "top_wbb_released_waits": test_wbb_released_waits();
    "top_wbb_forced_older":   test_wbb_forced_older();
    "top_wbb_b_at_copy":      test_wbb_b_at_copy();
    "top_ecc_count_carry":    test_ecc_count_carry();
    "top_release_matrix":     test_release_matrix();
    default: $fatal(1, "tb_top: unknown test %s", name);
  endcase
endtask
