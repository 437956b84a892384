// =============================================================================
// tb_top_tests_checks.svh : maintenance end, flow-control and rate tests
// =============================================================================

// Register offsets and rates
localparam logic [15:0] REG_PARAM_PORT   = 16'h0010;
localparam logic [15:0] REG_REQ_RESERVE  = 16'h00C0;
localparam logic [15:0] REG_CNT_BASE     = 16'h2000;
localparam logic [15:0] REG_CNT_STRIDE   = 16'h0010;
localparam logic [15:0] CNT_MEM_BYTES    = 16'h000C;
localparam int          LINE_RATE_CYCLES = 512;  // one line at PART_BW.MAX 1
localparam int          WALK_SLOT_CYCLES = 8;

// =============================================================================
// Port-side counts
// =============================================================================
// Request table entries held per partition, counted from the address
// handshakes to the last R or the B handshake
int unsigned flow_held      [64];
int unsigned flow_total;
int          flow_read_part [256][$];
int          flow_write_part[256][$];

// Expected s_axi_part_full from the settings the test wrote
bit          flow_check;
int          flow_partition;
int unsigned flow_limit;
int unsigned flow_reserve;
int unsigned flow_settle;
bit          flow_expected;
bit          flow_expected_valid;
int unsigned flow_mismatches;
int unsigned flow_peak;

// Memory write responses and watched reads
longint      mem_b_count;
longint      mem_b_errors;
longint      mem_b_last_cycle;
logic [63:0] rate_lines     [logic [63:0]];
longint      rate_issue     [$];

initial begin
  foreach (flow_held[p]) flow_held[p] = 0;
  flow_total = 0;
  flow_check = 0;
  flow_partition = 0;
  flow_limit = REQ_ENTRIES;
  flow_reserve = REQ_RESERVE_RESET;
  flow_settle = 0;
  flow_expected = 0;
  flow_expected_valid = 0;
  flow_mismatches = 0;
  flow_peak = 0;
  mem_b_count = 0;
  mem_b_errors = 0;
  mem_b_last_cycle = 0;
end

function automatic bit flow_full_now();
  /*verilator no_inline_task*/
  return flow_held[flow_partition] + 2 >= flow_limit ||
      REQ_ENTRIES - int'(flow_total) <= int'(flow_reserve) + 2;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (flow_held[p]) flow_held[p] = 0;
    flow_total = 0;
    foreach (flow_read_part[id]) begin
      flow_read_part[id].delete();
      flow_write_part[id].delete();
    end
    flow_expected_valid = 0;
  end else begin
    // Flag of the cycle just ended against the counts of the edge before
    if (flow_check && flow_expected_valid && flow_settle == 0 &&
        s_axi_part_full[flow_partition] !== flow_expected) begin
      flow_mismatches++;
      if (flow_mismatches <= 5)
        fail($sformatf(
             "s_axi_part_full[%0d] is %b with %0d entries of it and %0d in all held, limit %0d, reserve %0d",
             flow_partition, s_axi_part_full[flow_partition], flow_held[flow_partition],
             flow_total, flow_limit, flow_reserve));
    end
    if (flow_settle != 0) flow_settle--;

    // Handshakes of the cycle just ended
    if (s_axi_arvalid && s_axi_arready) begin
      flow_read_part[s_axi_arid].push_back(int'(s_axi_aruser[5:0]));
      if (int'(s_axi_aruser[5:0]) < NUM_PARTITIONS) flow_held[s_axi_aruser[5:0]]++;
      flow_total++;
    end
    if (s_axi_awvalid && s_axi_awready) begin
      flow_write_part[s_axi_awid].push_back(int'(s_axi_awuser[5:0]));
      if (int'(s_axi_awuser[5:0]) < NUM_PARTITIONS) flow_held[s_axi_awuser[5:0]]++;
      flow_total++;
    end
    if (s_axi_rvalid && s_axi_rready && s_axi_rlast && flow_read_part[s_axi_rid].size() != 0)
    begin
      int part;
      part = flow_read_part[s_axi_rid].pop_front();
      if (part < NUM_PARTITIONS && flow_held[part] != 0) flow_held[part]--;
      if (flow_total != 0) flow_total--;
    end
    if (s_axi_bvalid && s_axi_bready && flow_write_part[s_axi_bid].size() != 0) begin
      int part;
      part = flow_write_part[s_axi_bid].pop_front();
      if (part < NUM_PARTITIONS && flow_held[part] != 0) flow_held[part]--;
      if (flow_total != 0) flow_total--;
    end
    if (flow_check && flow_settle == 0 && flow_held[flow_partition] > flow_peak)
      flow_peak = flow_held[flow_partition];
    flow_expected = flow_full_now();
    flow_expected_valid = 1;

    // Memory side
    if (m_axi_bvalid && m_axi_bready) begin
      mem_b_count++;
      mem_b_last_cycle = cycle;
      if (m_axi_bresp != 2'b00) mem_b_errors++;
    end
    if (m_axi_arvalid && m_axi_arready && rate_lines.exists(line_of(64'(m_axi_araddr))))
      rate_issue.push_back(cycle);
  end
end

// A register write whose effect on s_axi_part_full the check waits out
task automatic flow_write(input logic [15:0] address, input logic [31:0] data);
  /*verilator no_inline_task*/
  flow_settle = 1000;
  apb_write(address, data);
  flow_settle = 3;
endtask

function automatic logic [15:0] cnt_reg(input int partition, input logic [15:0] offset);
  /*verilator no_inline_task*/
  return REG_CNT_BASE + REG_CNT_STRIDE * 16'(partition) + offset;
endfunction

task automatic read_table_size(output int unsigned entries);
  /*verilator no_inline_task*/
  logic [31:0] data;
  apb_read(REG_PARAM_PORT, data);
  entries = int'(data[15:0]);
  check(entries == REQ_ENTRIES, $sformatf(
        "PARAM_PORT.REQ_ENTRIES reads %0d, build has %0d", entries, REQ_ENTRIES));
endtask

task automatic wait_held(input int partition, input int unsigned count, input int unsigned limit,
                         input string what);
  /*verilator no_inline_task*/
  int unsigned waited;
  waited = 0;
  while (flow_held[partition] < count && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  check(flow_held[partition] >= count, $sformatf(
        "%s: partition %0d holds %0d entries after %0d cycles, expected %0d",
        what, partition, flow_held[partition], limit, count));
endtask

// =============================================================================
// Clean whose last write-back response meets the end of the walk
// =============================================================================
// Eight dirty lines in consecutive sets of bank 0, then a range clean of the
// whole address space with the memory's B delay given. Completion must
// follow the later of the last B and the end of the walk by no more than a
// walk of every set and dirty line again.
task automatic clean_walk_end(input int first_set, input int tag_base, input int unsigned delay);
  /*verilator no_inline_task*/
  logic        [63:0] lines   [$];
  int unsigned        counts  [$];
  maint_op_t          request;
  logic        [31:0] data;
  longint             start_cycle;
  longint             done_cycle;
  longint             b_before;
  longint             errors_before;
  longint             bound;
  string              what;
  int                 part;

  part = 1 % NUM_PARTITIONS;
  what = $sformatf("clean with B after %0d cycles, sets %0d to %0d", delay, first_set,
                   first_set + 7);

  // Dirty lines
  u_ddr.set_read_latency(5, 5, 0);
  u_ddr.set_write_latency(5, 5);
  for (int i = 0; i < 8; i++) begin
    lines.push_back(line_addr(0, first_set + i, part_tag(part, tag_base + i)));
    write_req(0, i, lines[i], part, '1);
  end
  drain();
  drain_memory();
  note_write_counts(lines, counts);

  // Clean
  u_ddr.set_write_latency(delay, delay);
  b_before = mem_b_count;
  errors_before = mem_b_errors;
  request = '{OP_CLEAN, SCOPE_RANGE, 0, 0, 0, 64'd0, (64'd1 << ADDR_WIDTH) - 64, 0};
  maint_start(request);
  start_cycle = cycle;
  maint_wait_irq(6000, what, done_cycle);
  if (irq !== 1'b1) begin
    apb_read(ADDR_MAINT_STATUS, data);
    fail($sformatf("%s: MAINT_STATUS reads 0x%h, %0d write-backs answered, last %0d cycles ago",
                   what, data, mem_b_count - b_before, cycle - mem_b_last_cycle));
    return;
  end

  // Write-backs and memory at the interrupt
  check_memory_now(lines, what);
  foreach (lines[i])
  check(writes_of(lines[i]) == counts[i] + 1, $sformatf(
        "%s: line %h written %0d times by the clean, expected once",
        what, line_of(lines[i]), writes_of(lines[i]) - counts[i]));
  check(mem_b_count - b_before == 8 && mem_b_errors == errors_before, $sformatf(
        "%s: %0d write-backs answered before the interrupt, %0d with an error, expected 8 OKAY",
        what, mem_b_count - b_before, mem_b_errors - errors_before));
  bound = (mem_b_last_cycle > start_cycle ? mem_b_last_cycle : start_cycle) +
      longint'(WALK_SLOT_CYCLES * (SETS_PER_BANK + 2 * lines.size()) + 64);
  check(done_cycle <= bound, $sformatf(
        "%s: interrupt %0d cycles after the last B, bound %0d",
        what, done_cycle - mem_b_last_cycle, bound - mem_b_last_cycle));
  $display("tb_top: %s: interrupt %0d cycles after the start, %0d after the last B", what,
           done_cycle - start_cycle, done_cycle - mem_b_last_cycle);
  maint_finish(what);
  u_ddr.set_write_latency(2, 30);
  quiet_ddr();
endtask

task automatic test_maint_clean_b_walk_end();
  /*verilator no_inline_task*/
  wait_init_done();
  apb_write(REG_IRQ_ENABLE, 32'(1) << STATUS_MAINT_DONE);
  clean_walk_end(0, 64, plusarg_int("b_delay", 62));
endtask

// The B delay swept across the walk end. Group 1 puts the dirty lines in the
// first eight sets of the bank and group 2 in the last eight.
task automatic test_maint_clean_b_sweep();
  /*verilator no_inline_task*/
  int unsigned groups;
  int          round;
  wait_init_done();
  apb_write(REG_IRQ_ENABLE, 32'(1) << STATUS_MAINT_DONE);
  groups = plusarg_int("b_groups", 3);
  round  = 0;
  for (int delay = int'(plusarg_int("b_low", 40)); delay <= int'(plusarg_int("b_high", 80));
       delay++) begin
    if (groups[0] && checks_failed == 0) clean_walk_end(0, 64 + 8 * round, delay);
    if (groups[1] && checks_failed == 0)
      clean_walk_end(SETS_PER_BANK - 8, 64 + 8 * round + 4, delay);
    if (checks_failed != 0) break;
    round++;
  end
endtask

// =============================================================================
// Request limit lowered below the entries held
// =============================================================================
task automatic test_chk_limit_lowered();
  /*verilator no_inline_task*/
  int unsigned entries;
  int unsigned hold;
  int unsigned new_limit;
  int unsigned held_at_write;
  int          part;
  longint      low_start;

  wait_init_done();
  read_table_size(entries);
  part = 2 % NUM_PARTITIONS;
  hold = entries - REQ_RESERVE_RESET - 4 < 32 ? entries - REQ_RESERVE_RESET - 4 : 32;
  new_limit = 13;
  flow_partition = part;
  flow_limit = entries;
  flow_reserve = REQ_RESERVE_RESET;
  flow_check = 1;

  // Reads held in the table by a closed R channel
  u_cu.rready_pct = 0;
  low_start = cycle;
  for (int k = 0; k < 40; k++)
  read_req(k % NUM_CORES, int'($urandom % 256), line_addr(k % NUM_BANKS, (k / NUM_BANKS) %
           SETS_PER_BANK, part_tag(part, 100 + k)), part);
  wait_held(part, hold, 2000, "limit lowered");

  // Limit lowered below what the partition holds
  flow_limit = new_limit;
  flow_write(part_reg(part, PART_REQ_LIMIT), 32'(new_limit));
  held_at_write = flow_held[part];
  apb_expect(part_reg(part, PART_REQ_LIMIT), 32'(new_limit), 32'hFF, "PART_REQ_LIMIT");
  check(held_at_write > new_limit, $sformatf(
        "partition %0d held only %0d entries when its limit was lowered to %0d",
        part, held_at_write, new_limit));
  check(s_axi_part_full[part] === 1'b1, $sformatf(
        "s_axi_part_full[%0d] clear with %0d entries held over a limit of %0d",
        part, flow_held[part], new_limit));
  while (cycle - low_start < 400) @(posedge clk);
  check(flow_peak <= held_at_write + 2, $sformatf(
        "partition %0d took entries up to %0d after its limit fell to %0d (held %0d)",
        part, flow_peak, new_limit, held_at_write));

  // Drain
  u_cu.rready_pct = 100;
  drain();
  wait_cycles(4);
  check(flow_held[part] == 0 && s_axi_part_full[part] === 1'b0, $sformatf(
        "partition %0d still holds %0d entries after the drain, flag %b",
        part, flow_held[part], s_axi_part_full[part]));
  $display("tb_top: limit lowered to %0d with %0d entries held, %0d flag mismatches",
           new_limit, held_at_write, flow_mismatches);
  flow_check = 0;
endtask

// =============================================================================
// Request reserve raised above the free entries
// =============================================================================
task automatic test_chk_reserve_raised();
  /*verilator no_inline_task*/
  int unsigned entries;
  int unsigned fill;
  int unsigned new_reserve;
  int unsigned free_at_write;
  int unsigned held_at_write;
  int          part;
  int          count;

  wait_init_done();
  read_table_size(entries);
  part = 3 % NUM_PARTITIONS;
  fill = entries - 20;
  new_reserve = entries - 3 < 64 ? entries - 3 : 64;
  count = int'(fill) + 12;
  flow_partition = part;
  flow_limit = entries;
  flow_reserve = REQ_RESERVE_RESET;
  flow_check = 1;

  // Reads of one partition without the latency class, held by a closed R
  // channel until the table is within 20 entries of full
  u_cu.rready_pct = 0;
  for (int k = 0; k < count; k++)
  read_req(k % NUM_CORES, int'($urandom % 256), line_addr(k % NUM_BANKS, (k / NUM_BANKS) %
           SETS_PER_BANK, part_tag(part, 200 + k)), part);
  wait_held(part, fill, 4000, "reserve raised");
  check(s_axi_arvalid === 1'b1, "reserve raised: no read presented when the reserve was raised");

  // Reserve raised above the free entries
  flow_reserve = new_reserve;
  flow_write(REG_REQ_RESERVE, 32'(new_reserve));
  free_at_write = entries - flow_total;
  held_at_write = flow_held[part];
  apb_expect(REG_REQ_RESERVE, 32'(new_reserve), 32'hFF, "REQ_RESERVE");
  check(s_axi_part_full[part] === 1'b1, $sformatf(
        "s_axi_part_full[%0d] clear with %0d entries free under a reserve of %0d",
        part, entries - flow_total, new_reserve));
  wait_cycles(200);
  check(flow_peak <= held_at_write + 2 && flow_held[part] < count, $sformatf(
        "partition %0d took entries up to %0d of %0d after the reserve rose to %0d (held %0d)",
        part, flow_peak, count, new_reserve, held_at_write));

  // Drain
  u_cu.rready_pct = 100;
  drain();
  wait_cycles(4);
  check(flow_held[part] == 0 && s_axi_part_full[part] === 1'b0, $sformatf(
        "partition %0d still holds %0d entries after the drain, flag %b",
        part, flow_held[part], s_axi_part_full[part]));
  $display("tb_top: reserve raised to %0d with %0d entries free, %0d flag mismatches",
           new_reserve, free_at_write, flow_mismatches);
  flow_check = 0;
  flow_write(REG_REQ_RESERVE, 32'(REQ_RESERVE_RESET));
endtask

// =============================================================================
// Partition at the smallest bandwidth share
// =============================================================================
// PART_BW.MAX 1 refills one eighth of a byte per cycle, one line in 512
// cycles. A backlogged partition may run ahead of that by the bucket depth
// and the three lines an issue can overdraw, and must keep up with it.
task automatic test_chk_slow_partition();
  /*verilator no_inline_task*/
  int unsigned depth;
  int unsigned lines;
  int          part;
  logic [31:0] bytes_before;
  logic [31:0] bytes_after;
  logic [31:0] data;
  longint      period;
  int          first;
  bit          ahead;

  wait_init_done();
  part = 5 % NUM_PARTITIONS;
  lines = 56;
  apb_read(REG_BURST, data);
  depth = data[7:0] < 4 ? 4 : int'(data[7:0]);
  apb_write(part_reg(part, PART_BW), (32'd1 << 16) | 32'd0);
  u_ddr.set_read_latency(4, 4, 0);
  apb_read(cnt_reg(part, CNT_MEM_BYTES), bytes_before);

  // Distinct lines of one set of bank 0
  for (int k = 0; k < int'(lines); k++) begin
    logic [63:0] addr;
    addr = line_addr(0, 9, part_tag(part, 400 + k));
    rate_lines[line_of(addr)] = addr;
    read_req(k % NUM_CORES, k % NUM_CORES * 16 + k / NUM_CORES, addr, part);
  end
  drain(int'(lines) * LINE_RATE_CYCLES + 20000);

  // Memory reads against the refill
  check(rate_issue.size() == lines, $sformatf(
        "%0d memory reads of the partition's %0d lines", rate_issue.size(), lines));
  ahead = 0;
  for (int k = 1; k < rate_issue.size() && !ahead; k++)
  for (int j = 0; j < k && !ahead; j++)
  if (longint'(k - j) > (rate_issue[k] - rate_issue[j]) / LINE_RATE_CYCLES + depth + 3) begin
    fail($sformatf("memory reads %0d to %0d of the partition issued within %0d cycles",
                   j, k, rate_issue[k] - rate_issue[j]));
    ahead = 1;
  end
  if (rate_issue.size() == lines) begin
    first = int'(lines) - 33;
    period = (rate_issue[lines-1] - rate_issue[first]) / longint'(lines - 1 - first);
    check(period >= LINE_RATE_CYCLES - 16 && period <= LINE_RATE_CYCLES + 16, $sformatf(
          "backlogged reads issued every %0d cycles at PART_BW.MAX 1, expected %0d",
          period, LINE_RATE_CYCLES));
    $display("tb_top: slow partition: %0d lines, last %0d cycles after the first, %0d per line",
             lines, rate_issue[lines-1] - rate_issue[0], period);
  end

  // Bytes charged
  apb_read(cnt_reg(part, CNT_MEM_BYTES), bytes_after);
  check(bytes_after - bytes_before == 32'(64 * lines), $sformatf(
        "CNT_MEM_BYTES(%0d) rose by %0d, expected %0d", part, bytes_after - bytes_before,
        64 * lines));
  apb_write(part_reg(part, PART_BW), 32'd256 << 16);
  quiet_ddr();
endtask

// =============================================================================
// Dispatch
// =============================================================================
function automatic bit is_checks_test(input string name);
  /*verilator no_inline_task*/
  return name inside {"top_maint_clean_b_walk_end", "top_maint_clean_b_sweep",
                      "top_chk_limit_lowered", "top_chk_reserve_raised",
                      "top_chk_slow_partition"};
endfunction

task automatic run_checks_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "top_maint_clean_b_walk_end": test_maint_clean_b_walk_end();
    "top_maint_clean_b_sweep":    test_maint_clean_b_sweep();
    "top_chk_limit_lowered":      test_chk_limit_lowered();
    "top_chk_reserve_raised":     test_chk_reserve_raised();
    "top_chk_slow_partition":     test_chk_slow_partition();
    default:                      $fatal(1, "tb_top: unknown test %s", name);
  endcase
endtask
