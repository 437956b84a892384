// =============================================================================
// tb_top_tests.svh : directed, random and target tests of tb_top
// =============================================================================

// =============================================================================
// Utilities shared by the tests
// =============================================================================
function automatic int unsigned plusarg_int(input string name, input int unsigned default_value);
  /*verilator no_inline_task*/
  int unsigned value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return default_value;
endfunction

function automatic logic [NUM_WAYS-1:0] way_bit(input int way);
  /*verilator no_inline_task*/
  return NUM_WAYS'(1) << (way % NUM_WAYS);
endfunction

task automatic expect_reads(input logic [63:0] addr, input int unsigned prior,
                            input int unsigned delta, input string what);
  /*verilator no_inline_task*/
  check(reads_of(addr) == prior + delta, $sformatf(
        "%s: %0d memory reads of line %h, expected %0d",
        what,
        reads_of(
            addr
        ) - prior,
        line_of(
            addr
        ),
        delta
        ));
endtask

task automatic wait_memory_write(input logic [63:0] addr, input int unsigned prior,
                                 input int unsigned limit, input string what);
  /*verilator no_inline_task*/
  int unsigned waited;
  waited = 0;
  while (writes_of(
      addr
  ) <= prior && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  check(writes_of(addr) > prior, $sformatf(
        "%s: no memory write of line %h within %0d cycles", what, line_of(addr), limit));

  // The strobes are known only once both W beats of that AW have arrived
  while (strobed_writes_of(
      addr
  ) < writes_of(
      addr
  ) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  check(strobed_writes_of(addr) >= writes_of(addr), $sformatf(
        "%s: W beats of the memory write of line %h missing after %0d cycles",
        what,
        line_of(
            addr
        ),
        limit
        ));
endtask

// Wait until a read of the line has been accepted, and return its time
task automatic wait_read_handshake(input logic [63:0] addr, input int unsigned count_before,
                                   output longint handshake);
  /*verilator no_inline_task*/
  int unsigned waited;
  waited = 0;
  handshake = -1;
  while ((!read_handshake.exists(
      line_of(addr)
  ) || read_handshake[line_of(
      addr
  )].size() <= count_before) && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (read_handshake.exists(line_of(addr)) && read_handshake[line_of(addr)].size() > count_before)
    handshake = read_handshake[line_of(addr)][count_before];
  else fail($sformatf("read of line %h never accepted", line_of(addr)));
endtask

function automatic int unsigned handshakes_of(input logic [63:0] addr);
  /*verilator no_inline_task*/
  return read_handshake.exists(line_of(addr)) ? read_handshake[line_of(addr)].size() : 0;
endfunction

// Random shadow masks for the first partitions, each with at least one way
// unless empty masks are asked for
task automatic random_masks(input int unsigned partitions, input bit allow_empty);
  /*verilator no_inline_task*/
  for (int p = 0; p < partitions && p < NUM_PARTITIONS; p++) begin
    logic [NUM_WAYS-1:0] mask;
    mask = NUM_WAYS'({$urandom, $urandom});
    if (mask == 0 && !allow_empty) mask = way_bit($urandom);
    if (allow_empty && $urandom % 10 == 0) mask = '0;
    set_shadow(p, mask);
  end
  commit_masks();
endtask

task automatic apply_ddr_settings();
  /*verilator no_inline_task*/
  u_ddr.set_read_latency(plusarg_int("lat_min", 4), plusarg_int("lat_max", 60), plusarg_int(
                         "jitter", 0));
  u_ddr.set_ready_percent(plusarg_int("ar_ready", 100), plusarg_int("aw_ready", 100), plusarg_int(
                          "w_ready", 100));
  u_ddr.rgap_percent        = plusarg_int("r_gap", 0);
  u_ddr.bgap_percent        = plusarg_int("b_gap", 0);
  u_ddr.read_interleave     = plusarg_int("interleave", 0) != 0;
  u_ddr.read_error_percent  = plusarg_int("rd_err", 0);
  u_ddr.write_error_percent = plusarg_int("wr_err", 0);
  u_cu.rready_pct           = plusarg_int("r_ready", 100);
  u_cu.bready_pct           = plusarg_int("b_ready", 100);
  u_cu.w_delay_max          = plusarg_int("w_delay", 0);
  u_cu.w_pct                = plusarg_int("w_pct", 100);
endtask

task automatic quiet_ddr();
  /*verilator no_inline_task*/
  u_ddr.set_read_latency(4, 40, 0);
  u_ddr.set_ready_percent(100, 100, 100);
  u_ddr.rgap_percent        = 0;
  u_ddr.bgap_percent        = 0;
  u_ddr.read_error_percent  = 0;
  u_ddr.write_error_percent = 0;
  u_ddr.range_count         = 0;
  u_cu.rready_pct           = 100;
  u_cu.bready_pct           = 100;
  u_cu.w_delay_max          = 0;
  u_cu.w_pct                = 100;
endtask

// Partitions of the random cores: two each
task automatic spread_partitions();
  /*verilator no_inline_task*/
  foreach (cores[c]) begin
    cores[c].partitions.delete();
    cores[c].partitions.push_back(c % NUM_PARTITIONS);
    cores[c].partitions.push_back((c + 8) % NUM_PARTITIONS);
  end
endtask

// =============================================================================
// Every lookup outcome and line source
// =============================================================================
task automatic victim_in_wbb(input int one_way, input int bypass, input int normal,
                             input int index);
  /*verilator no_inline_task*/
  logic [63:0] c_addr;
  logic [63:0] d_addr;
  logic [63:0] e_addr;
  int unsigned prior;

  // A full victim entry answers the read of its line without memory
  c_addr = line_addr(2, 6 + index, part_tag(one_way, 20 + index));
  d_addr = line_addr(2, 6 + index, part_tag(one_way, 40 + index));
  write_req(2, 32, c_addr, one_way, '1);
  drain();
  u_ddr.awready_percent = 0;
  read_req(2, 33, d_addr, one_way);
  drain_core(2, 5000);
  prior = reads_of(c_addr);
  read_req(3, 48, c_addr, one_way);
  drain_core(3, 3000);
  expect_reads(c_addr, prior, 0, "read of a victim held in the write-back buffer");

  // A partial entry makes the read wait for its B, then read memory
  e_addr = line_addr(2, 20 + index, part_tag(bypass, 30 + index));
  write_req(4, 64, e_addr, bypass, random_strobes());
  drain_core(4, 5000);
  prior = reads_of(e_addr);
  read_req(5, 80, e_addr, normal);
  wait_cycles(300);
  check(cores[5].outstanding != 0 && reads_of(e_addr) == prior,
        "read of a line in a partial write-back entry did not wait for the entry's B");
  u_ddr.awready_percent = 100;
  drain();
  expect_reads(e_addr, prior, 1, "read after a partial entry's B");
endtask

task automatic test_smoke();
  /*verilator no_inline_task*/
  int                 p_full;
  int                 p_one;
  int                 p_none;
  logic        [63:0] addr;
  logic        [63:0] other;
  logic        [63:0] strobes;
  int unsigned        prior;
  int unsigned        writes_before;

  p_full = 1;
  p_one  = 2;
  p_none = 3;
  wait_init_done();
  set_shadow(p_one, way_bit(NUM_WAYS - 1));
  set_shadow(p_none, '0);
  commit_masks();

  // Read miss with a clean or invalid victim, then a read hit
  addr  = line_addr(0, 1, part_tag(p_full, 1));
  prior = reads_of(addr);
  read_req(0, 0, addr, p_full);
  drain();
  expect_reads(addr, prior, 1, "read miss");
  read_req(0, 0, addr, p_full);
  drain();
  expect_reads(addr, prior, 1, "read hit");

  // Write hits, full and partial, stay in the cache
  writes_before = writes_of(addr);
  write_req(0, 1, addr, p_full, '1);
  write_req(0, 1, addr, p_full, random_strobes());
  drain();
  read_req(0, 2, addr, p_full);
  drain();
  expect_reads(addr, prior, 1, "write hits");
  check(writes_of(addr) == writes_before, "a write hit wrote memory");

  // Write misses: a partial write fetches the line, a full one does not
  addr  = line_addr(1 % NUM_BANKS, 1, part_tag(p_full, 2));
  prior = reads_of(addr);
  write_req(0, 3, addr, p_full, random_strobes());
  drain();
  expect_reads(addr, prior, 1, "partial write miss");
  read_req(0, 3, addr, p_full);
  drain();
  expect_reads(addr, prior, 1, "read after a partial write miss");
  addr  = line_addr(2 % NUM_BANKS, 1, part_tag(p_full, 3));
  prior = reads_of(addr);
  write_req(0, 4, addr, p_full, '1);
  drain();
  read_req(0, 4, addr, p_full);
  drain();
  expect_reads(addr, prior, 0, "full-line write miss");

  // Read miss with a dirty victim in a one-way partition
  addr  = line_addr(1, 2, part_tag(p_one, 1));
  other = line_addr(1, 2, part_tag(p_one, 2));
  write_req(1, 16, addr, p_one, '1);
  drain();
  writes_before = writes_of(addr);
  prior = reads_of(other);
  read_req(1, 17, other, p_one);
  drain();
  expect_reads(other, prior, 1, "read miss over a dirty victim");
  wait_memory_write(addr, writes_before, 3000, "dirty victim");
  check(mem_last_strobes.exists(line_of(addr)) && mem_last_strobes[line_of(addr)] == '1,
        "a dirty victim was written back without every strobe");
  read_req(1, 18, addr, p_one);
  drain();

  // Two reads of one missing line share one memory read
  addr  = line_addr(2 % NUM_BANKS, 3, part_tag(p_full, 4));
  prior = reads_of(addr);
  read_req(1, 19, addr, p_full);
  read_req(2, 32, addr, p_full);
  drain();
  expect_reads(addr, prior, 1, "merged reads");

  // More readers than targets: the rest wait on the MSHR
  addr  = line_addr(3 % NUM_BANKS, 3, part_tag(p_full, 5));
  prior = reads_of(addr);
  for (int k = 0; k < MSHR_TARGETS + 3; k++)
    read_req(k % NUM_CORES, (k % NUM_CORES) * 16 + 5 + k / NUM_CORES, addr, p_full);
  drain();
  expect_reads(addr, prior, 1, "reads waiting on a full MSHR");

  // Misses without a grant are retried until a slot frees
  set_mshr(p_full, 0, 1);
  for (int k = 0; k < 6; k++)
    read_req(k, k * 16 + 8, line_addr(0, 8 + k, part_tag(p_full, 10 + k)), p_full);
  drain();
  for (int k = 0; k < 6; k++) begin
    addr = line_addr(0, 8 + k, part_tag(p_full, 10 + k));
    check(reads_of(addr) == 1, $sformatf("retried miss %0d read memory %0d times", k, reads_of(addr)
          ));
  end
  set_mshr(p_full, 0, MSHRS_PER_BANK);

  // Bypass mode: nothing installed, writes go to memory with their strobes
  addr  = line_addr(0, 5, part_tag(p_none, 1));
  prior = reads_of(addr);
  read_req(0, 9, addr, p_none);
  drain();
  read_req(0, 9, addr, p_none);
  drain();
  expect_reads(addr, prior, 2, "reads in bypass mode");
  strobes = random_strobes();
  writes_before = writes_of(addr);
  write_req(0, 10, addr, p_none, strobes);
  drain();
  wait_memory_write(addr, writes_before, 3000, "write in bypass mode");
  check(mem_last_strobes.exists(line_of(addr)) && mem_last_strobes[line_of(addr)] == strobes,
        "a bypass write reached memory with other strobes than its own");
  read_req(0, 11, addr, p_none);
  drain();

  // Victims still in the write-back buffer
  victim_in_wbb(p_one, p_none, p_full, 0);
endtask

task automatic test_wbb_victim_read();
  /*verilator no_inline_task*/
  wait_init_done();
  set_shadow(2, way_bit(1));
  set_shadow(3, '0);
  commit_masks();
  for (int i = 0; i < 6; i++) victim_in_wbb(2, 3, 1, i);
endtask

// =============================================================================
// Random traffic, with optional mask churn, resets and errors
// =============================================================================
task automatic test_random();
  /*verilator no_inline_task*/
  int unsigned run_cycles;
  int unsigned churn;
  int unsigned reset_count;
  int unsigned elapsed;
  int unsigned mask_partitions;

  run_cycles      = plusarg_int("cycles", 20000);
  churn           = plusarg_int("churn", 0);
  reset_count     = plusarg_int("resets", 0);
  mask_partitions = NUM_PARTITIONS < 16 ? NUM_PARTITIONS : 16;
  wait_init_done();
  if (plusarg_int("masks", 1) != 0)
    random_masks(mask_partitions, plusarg_int("empty_masks", 0) != 0);
  if (plusarg_int("quotas", 0) != 0) begin
    for (int p = 0; p < 4; p++)
    set_mshr(p, $urandom_range(3, 0), $urandom_range(MSHRS_PER_BANK, 4));
  end
  apply_ddr_settings();
  spread_partitions();
  foreach (cores[c]) begin
    cores[c].error_pct  = plusarg_int("proto_err", 0);
    cores[c].error_mask = ERROR_LEN | ERROR_SIZE | ERROR_FIXED | ERROR_PARTITION;
    cores[c].id_count   = plusarg_int("ids", 16);
  end
  random_traffic(plusarg_int("rate", 50), plusarg_int("read_pct", 60), plusarg_int("loop", 64),
                 plusarg_int("zipf", 256));

  elapsed = 0;
  while (elapsed < run_cycles) begin
    int unsigned step;
    step = (reset_count != 0) ? run_cycles / (reset_count + 1) : (churn != 0 ? churn : run_cycles);
    if (step > run_cycles - elapsed) step = run_cycles - elapsed;
    wait_cycles(step);
    elapsed += step;
    if (elapsed >= run_cycles) break;
    if (reset_count != 0) begin
      reset_block($urandom_range(6, 1));
      wait_init_done();
      if (plusarg_int("masks", 1) != 0) random_masks(mask_partitions, 0);
    end else if (churn != 0) begin
      random_masks(mask_partitions, plusarg_int("empty_masks", 0) != 0);
    end
  end
  stop_traffic();
  drain();
  quiet_ddr();
  read_back();
endtask

// Memory errors: the write error log counts every failed write-back
task automatic test_errors();
  /*verilator no_inline_task*/
  logic [31:0] count;
  logic [31:0] status;
  wait_init_done();
  apb_write(REG_IRQ_ENABLE, 32'h2);
  test_random();
  drain_memory();
  apb_read(REG_MEM_WERR_COUNT, count);
  check(count == 32'(u_ddr.write_error_count), $sformatf(
        "MEM_WERR_COUNT %0d, the memory answered %0d writes with an error",
        count,
        u_ddr.write_error_count
        ));
  apb_read(REG_STATUS, status);
  check(status[STATUS_UNCORR_ERR] == (u_ddr.write_error_count != 0),
        "STATUS.UNCORR_ERR does not follow the memory write errors");
  wait_cycles(2);
  check(irq == status[STATUS_UNCORR_ERR], "irq does not follow STATUS.UNCORR_ERR");
  apb_write(REG_STATUS, 32'h2);
  wait_cycles(3);
  apb_expect(REG_STATUS, 32'h0, 32'h3, "STATUS after clearing");
  check(irq == 1'b0, "irq stays high after its status bit is cleared");
endtask

// =============================================================================
// Ordering
// =============================================================================
// Many requests per ID over every bank, hits and misses mixed
task automatic test_id_order();
  /*verilator no_inline_task*/
  wait_init_done();
  apply_ddr_settings();
  spread_partitions();
  foreach (cores[c]) cores[c].id_count = 1;
  random_traffic(70, 60, 24, 64);
  wait_cycles(plusarg_int("cycles", 15000));
  stop_traffic();
  drain();
  quiet_ddr();
  read_back();
endtask

// Reads and writes of a few shared lines on every ID and channel
task automatic test_overlap_order();
  /*verilator no_inline_task*/
  logic [63:0] shared[8];
  wait_init_done();
  apply_ddr_settings();
  quota_check = 0;
  for (int i = 0; i < 8; i++) shared[i] = line_addr(i % NUM_BANKS, i / 2, part_tag(0, 100 + i));
  for (int n = 0; n < plusarg_int("requests", 1500); n++) begin
    int core;
    core = $urandom % NUM_CORES;
    if ($urandom % 2 != 0)
      read_req(core, core * 16 + $urandom % 4, shared[$urandom%8], core % NUM_PARTITIONS);
    else
      write_req(core, core * 16 + $urandom % 4, shared[$urandom%8], core % NUM_PARTITIONS,
                ($urandom % 3 == 0) ? '1 : random_strobes());
    if ($urandom % 4 == 0) @(posedge clk);
  end
  drain();
  quiet_ddr();
  read_back();
endtask

// =============================================================================
// Masks
// =============================================================================
task automatic test_bypass_mode();
  /*verilator no_inline_task*/
  wait_init_done();
  for (int p = 0; p < 4; p++) set_shadow(p, '0);
  commit_masks();
  apply_ddr_settings();
  spread_partitions();
  random_traffic(50, 50, 32, 64);
  wait_cycles(plusarg_int("cycles", 10000));
  stop_traffic();
  drain();
  for (int p = 0; p < 4; p++) begin
    int owned;
    owned = 0;
    foreach (owned_lines[slot]) owned += owned_lines[slot][p];
    check(owned == 0, $sformatf("partition %0d with an empty mask owns %0d lines", p, owned));
  end
  quiet_ddr();
  read_back();
endtask

// Masks rewritten and committed under traffic, and read back
task automatic test_mask_commit();
  /*verilator no_inline_task*/
  int unsigned rounds;
  wait_init_done();
  apply_ddr_settings();
  spread_partitions();
  random_traffic(60, 50, 64, 128);
  rounds = plusarg_int("rounds", 20);
  for (int r = 0; r < rounds; r++) begin
    int unsigned p;
    random_masks(NUM_PARTITIONS < 16 ? NUM_PARTITIONS : 16, r % 4 == 3);
    p = $urandom % (NUM_PARTITIONS < 16 ? NUM_PARTITIONS : 16);
    apb_expect(part_reg(p, PART_MASK), 32'(live_mask[p]), 32'(ALL_WAYS), "PART_MASK after commit");
    apb_expect(part_reg(p, PART_SHADOW), 32'(shadow_mask[p]), 32'(ALL_WAYS), "PART_SHADOW");
    wait_cycles($urandom_range(400, 50));
  end
  stop_traffic();
  drain();
  quiet_ddr();
  read_back();
endtask

// Commits at every offset from fills: two partitions trade ways as fast as
// the commit allows while both miss
task automatic test_commit_offsets();
  /*verilator no_inline_task*/
  int unsigned rounds;
  wait_init_done();
  apply_ddr_settings();
  foreach (cores[c]) begin
    cores[c].partitions.delete();
    cores[c].partitions.push_back(c % 2);
    cores[c].stream_weight = 3;
  end
  random_traffic(60, 50, 16, 32);
  rounds = plusarg_int("rounds", 150);
  for (int r = 0; r < rounds; r++) begin
    logic [NUM_WAYS-1:0] mask;
    mask = NUM_WAYS'({$urandom, $urandom});
    if (mask == 0 || mask == ALL_WAYS) mask = way_bit(r);
    set_shadow(0, mask);
    set_shadow(1, ~mask);
    commit_masks();
    wait_cycles($urandom_range(15, 0));
  end
  stop_traffic();
  drain();
  check(installs != 0, "no fill installed a line");
  quiet_ddr();
  read_back();
endtask

// =============================================================================
// Quotas
// =============================================================================
// Minima that sum to MSHRS_PER_BANK leave the pool at zero, which starves the
// partitions without a minimum by design, so one MSHR stays unreserved here
task automatic test_quota_random();
  /*verilator no_inline_task*/
  int unsigned reserved;
  wait_init_done();
  reserved = 0;
  for (int p = 0; p < NUM_PARTITIONS && p < 16; p++) begin
    int unsigned maximum;
    int unsigned minimum;
    maximum = $urandom_range(MSHRS_PER_BANK, 1);
    minimum = $urandom_range(maximum < 4 ? maximum : 4, 0);
    if (reserved + minimum > MSHRS_PER_BANK - 1) minimum = MSHRS_PER_BANK - 1 - reserved;
    reserved += minimum;
    set_mshr(p, minimum, maximum);
  end
  apply_ddr_settings();
  spread_partitions();
  random_traffic(plusarg_int("rate", 70), 70, 32, 512);
  foreach (cores[c]) cores[c].stream_weight = 4;
  wait_cycles(plusarg_int("cycles", 20000));
  stop_traffic();
  drain();
  quiet_ddr();
  read_back(1024);
  reserved_starvation();
endtask

// A partition without a minimum gets no miss slot while the minima sum to
// MSHRS_PER_BANK, and is served as soon as one minimum is lowered
task automatic reserved_starvation();
  /*verilator no_inline_task*/
  int                 holder;
  int                 starved;
  logic        [63:0] addr;
  int unsigned        reads_before;
  holder  = 2;
  starved = 3;
  for (int p = 0; p < NUM_PARTITIONS && p < 16; p++) set_mshr(p, 0, MSHRS_PER_BANK);
  set_mshr(holder, MSHRS_PER_BANK, MSHRS_PER_BANK);
  wait_cycles(8);
  addr = line_addr(0, 7, part_tag(starved, 3001));
  reads_before = reads_of(addr);
  read_req(0, 12, addr, starved);
  wait_cycles(3000);
  check(reads_of(addr) == reads_before, $sformatf(
        "partition %0d without a minimum read memory while the minima sum to %0d",
        starved,
        MSHRS_PER_BANK
        ));
  check(cores[0].outstanding != 0 || cores[0].head != null || cores[0].directed.size() != 0,
        "a miss of a partition without a minimum was answered while the minima fill the bank");
  set_mshr(holder, MSHRS_PER_BANK - 1, MSHRS_PER_BANK);
  drain_core(0, 5000);
  check(reads_of(addr) == reads_before + 1, $sformatf(
        "the starved miss made %0d memory reads after the minimum was lowered",
        reads_of(
            addr
        ) - reads_before
        ));
  drain();
endtask

// Quota rewrites under saturating traffic, refused writes predicted
task automatic test_quota_rewrite();
  /*verilator no_inline_task*/
  int unsigned rounds;
  wait_init_done();
  apply_ddr_settings();
  spread_partitions();
  random_traffic(90, 80, 16, 1024);
  foreach (cores[c]) cores[c].stream_weight = 6;
  rounds = plusarg_int("rounds", 60);
  for (int r = 0; r < rounds; r++) begin
    int unsigned p;
    int unsigned maximum;
    p = $urandom % (NUM_PARTITIONS < 16 ? NUM_PARTITIONS : 16);
    maximum = $urandom_range(MSHRS_PER_BANK, 1);
    set_mshr(p, $urandom_range(maximum, 0), maximum, 0);
    wait_cycles($urandom_range(300, 20));
  end

  // Minima that sum to every MSHR of a bank leave the partitions without a
  // minimum retried until software lowers one (Specification 7.2), so they
  // are cleared before the drain
  for (int p = 0; p < (NUM_PARTITIONS < 16 ? NUM_PARTITIONS : 16); p++) set_mshr(p, 0, mshr_max[p], 0);
  stop_traffic();
  drain();
  quiet_ddr();
  read_back(1024);
endtask

// Cap of 1: R1 and R2 retry behind R0, R1 merges on another partition's
// miss when woken, and R2 must still be served
task automatic test_retry_wake();
  /*verilator no_inline_task*/
  logic [63:0] r0;
  logic [63:0] x;
  logic [63:0] y;
  int          p;
  int          q;
  p = 1;
  q = 2;
  wait_init_done();
  u_ddr.set_read_latency(300, 300, 0);
  for (int round = 0; round < 4; round++) begin
    set_mshr(p, 0, 1);
    r0 = line_addr(0, 10 + round, part_tag(p, 1 + round));
    x  = line_addr(0, 20 + round, part_tag(q, 1 + round));
    y  = line_addr(0, 30 + round, part_tag(p, 20 + round));
    read_req(0, 0, r0, p);
    wait_cycles(20);
    read_req(1, 16, x, p);
    read_req(2, 32, y, p);
    wait_cycles(50);
    read_req(3, 48, x, q);
    drain(5000);
    check(reads_of(y) == 1, "the second retried miss was not served once");
  end
  quiet_ddr();
endtask

// Maximum of 1 while the fill waits for a write-back buffer entry and the
// targets wait on R backpressure
task automatic test_wake_max1();
  /*verilator no_inline_task*/
  int p;
  int q;
  p = 4;
  q = 5;
  wait_init_done();
  set_shadow(p, way_bit(1));
  set_shadow(q, way_bit(0));
  commit_masks();
  set_mshr(p, 0, 1);
  for (int round = 0; round < 3; round++) begin
    // p's lines dirty, so that each of its fills needs a write-back entry
    for (int k = 0; k < 6; k++)
    write_req(0, k, line_addr(0, 40 + k, part_tag(p, 100 * round + k)), p, '1);
    // Bank 0's buffer filled with q's dirty victims while memory takes no write
    for (int k = 0; k < WBB_ENTRIES + 2; k++)
    write_req(6, 96 + k % 16, line_addr(0, k, part_tag(q, 100 * round + k)), q, '1);
    drain();
    u_ddr.awready_percent = 0;
    for (int k = 0; k < WBB_ENTRIES + 2; k++)
    read_req(7, 112 + k % 16, line_addr(0, k, part_tag(q, 100 * round + 50 + k)), q);
    wait_cycles(200);
    u_cu.rready_pct = 10;
    for (int k = 0; k < 6; k++)
    read_req(k % 4, (k % 4) * 16 + 8 + k, line_addr(0, 40 + k, part_tag(p, 100 * round + 50 + k)),
             p);
    wait_cycles(600);
    u_ddr.awready_percent = 100;
    drain(20000);
    u_cu.rready_pct = 100;
  end
endtask

// =============================================================================
// Corner cases of one set
// =============================================================================
// A one-way partition under a 16-line set conflict, each read entering an
// MSHR within 16 cycles
task automatic test_one_way_conflict();
  /*verilator no_inline_task*/
  int          p;
  int          way;
  int          worst;
  logic [63:0] lines [16];
  p   = 6 % NUM_PARTITIONS;
  way = NUM_WAYS / 2;
  wait_init_done();
  set_mask_now(p, way_bit(way));
  set_mshr(p, MSHRS_PER_BANK / 2, MSHRS_PER_BANK);
  u_ddr.set_read_latency(20, 60, 0);
  for (int i = 0; i < 16; i++) lines[i] = line_addr(0, 5, part_tag(p, 200 + i));
  worst = 0;
  for (int round = 0; round < plusarg_int("rounds", 3); round++) begin
    for (int i = 0; i < 16; i++) begin
      int unsigned count;
      longint handshake;
      int entry;
      if ($urandom % 4 == 0) begin
        write_req(0, i % 16, lines[i], p, ($urandom % 2 != 0) ? '1 : random_strobes());
        drain_core(0);
        wait_cycles(40);
        continue;
      end
      count = handshakes_of(lines[i]);
      read_req(0, i % 16, lines[i], p);
      wait_read_handshake(lines[i], count, handshake);
      wait_cycles(40);
      entry = entry_time(lines[i], p, handshake);
      if (entry > worst) worst = entry;
      check(entry >= 0 && entry <= 16, $sformatf(
            "one-way read of line %h entered an MSHR after %0d cycles", line_of(lines[i]), entry));
    end
  end
  drain();
  $display("tb_top: one-way conflict, slowest MSHR entry %0d cycles", worst);
  quiet_ddr();
  read_back();
endtask

// Pairs of requests from two partitions to one set at spacings 0 to 4
task automatic test_same_set_pairs();
  /*verilator no_inline_task*/
  wait_init_done();
  apply_ddr_settings();
  quota_check = 0;
  for (int n = 0; n < plusarg_int("pairs", 300); n++) begin
    int set;
    int spacing;
    logic [63:0] first;
    logic [63:0] second;
    set     = $urandom % 4;
    spacing = n % 5;
    first   = line_addr(n % NUM_BANKS, set, part_tag(1, $urandom % 24));
    second  = line_addr(n % NUM_BANKS, set, part_tag(2, $urandom % 24));
    if ($urandom % 2 != 0) read_req(0, $urandom % 4, first, 1);
    else write_req(0, 4 + $urandom % 4, first, 1, ($urandom % 2 != 0) ? '1 : random_strobes());
    wait_cycles(spacing);
    if ($urandom % 2 != 0) read_req(1, 16 + $urandom % 4, second, 2);
    else write_req(1, 20 + $urandom % 4, second, 2, ($urandom % 2 != 0) ? '1 : random_strobes());
    if (n % 8 == 7) drain();
  end
  drain();
  quiet_ddr();
  read_back();
endtask

// Write hit on a dirty line, write-around and a fill that installs nothing,
// each followed at spacings 0 to 4 by a read or a victim copy of the line
task automatic test_same_set_data();
  /*verilator no_inline_task*/
  int p;
  int bypass;
  p      = 1;
  bypass = 3;
  wait_init_done();
  set_shadow(p, way_bit(2));
  set_shadow(bypass, '0);
  commit_masks();
  quota_check = 0;
  for (int n = 0; n < plusarg_int("rounds", 120); n++) begin
    logic [63:0] x;
    logic [63:0] y;
    int spacing;
    spacing = n % 5;
    x = line_addr(n % NUM_BANKS, n % 8, part_tag(p, n));
    y = line_addr(n % NUM_BANKS, n % 8, part_tag(p, 1000 + n));
    write_req(0, 0, x, p, '1);
    drain();
    case (n % 3)
      // write hit on the dirty line, then a read of it
      0: begin
        write_req(0, 1, x, p, random_strobes());
        wait_cycles(spacing);
        read_req(1, 16, x, p);
      end
      // write-around from the empty mask, then a read
      1: begin
        write_req(0, 2, x, bypass, random_strobes());
        wait_cycles(spacing);
        read_req(1, 17, x, p);
      end
      // a miss makes x a victim, a write and a copy of it follow
      default: begin
        read_req(2, 32, y, p);
        wait_cycles(spacing);
        write_req(0, 3, x, p, random_strobes());
        wait_cycles(spacing);
        read_req(1, 18, x, p);
      end
    endcase
    drain();
    read_req(3, 48, x, p);
    drain();
  end
  read_back();
endtask

// Read R behind a partial-write miss W of its partition in the same set,
// within the reserved minimum
task automatic test_partial_write_set();
  /*verilator no_inline_task*/
  int p;
  int worst;
  p = 1;
  wait_init_done();
  set_mshr(p, 4, MSHRS_PER_BANK);
  u_ddr.set_read_latency(100, 140, 0);
  worst = 0;
  for (int n = 0; n < plusarg_int("rounds", 24); n++) begin
    logic [63:0] w;
    logic [63:0] r;
    int unsigned count;
    longint handshake;
    int entry;
    w = line_addr(n % NUM_BANKS, n, part_tag(p, 300 + n));
    r = line_addr(n % NUM_BANKS, n, part_tag(p, 400 + n));
    write_req(0, 0, w, p, random_strobes());
    // W's lookup must be more than 24 cycles older than R's handshake
    wait_cycles(40);
    count = handshakes_of(r);
    read_req(1, 16, r, p);
    wait_read_handshake(r, count, handshake);
    wait_cycles(30);
    entry = entry_time(r, p, handshake);
    if (entry > worst) worst = entry;
    check(entry >= 0 && entry <= 16, $sformatf(
          "read behind a partial-write miss entered an MSHR after %0d cycles", entry));
    drain();
  end
  $display("tb_top: read behind a partial-write miss, slowest MSHR entry %0d cycles", worst);
  quiet_ddr();
  read_back();
endtask

// A failed fetch with a waiting partial write and a chained successor
task automatic test_fetch_error_chain();
  /*verilator no_inline_task*/
  int p;
  p = 1;
  wait_init_done();
  u_ddr.set_read_latency(60, 80, 0);
  for (int n = 0; n < plusarg_int("rounds", 6); n++) begin
    logic [63:0] x;
    logic [63:0] neighbour;
    x = line_addr(n % NUM_BANKS, 3 + n, part_tag(p, 500 + n));
    neighbour = line_addr(n % NUM_BANKS, 3 + n, part_tag(p, 600 + n));
    u_ddr.add_error_range(line_of(x), line_of(x), (n % 2 != 0) ? 2'b10 : 2'b11, 1, 0);
    for (int k = 0; k < MSHR_TARGETS; k++) read_req(k, k * 16, x, p);
    write_req(5, 80, x, p, random_strobes());
    write_req(5, 80, x, p, random_strobes());
    read_req(6, 96, neighbour, p);
    write_req(6, 97, neighbour, p, random_strobes());
    drain(20000);
    u_ddr.range_count = 0;
    read_req(7, 112, x, p);
    drain();
  end
  quiet_ddr();
endtask

// =============================================================================
// Writes in MSHRs that install nothing, victim copies and re-matching
// =============================================================================
task automatic test_nonfill_write();
  /*verilator no_inline_task*/
  int p;
  int bypass;
  p      = 1;
  bypass = 3;
  wait_init_done();
  set_shadow(p, way_bit(0));
  set_shadow(bypass, '0);
  commit_masks();
  u_ddr.set_read_latency(150, 150, 0);
  for (int n = 0; n < plusarg_int("rounds", 3); n++) begin
    logic [63:0] x;
    logic [63:0] y;

    // superseded: a miss to y takes x's pending way
    x = line_addr(0, 2 + n, part_tag(p, 700 + n));
    y = line_addr(0, 2 + n, part_tag(p, 710 + n));
    write_req(0, 0, x, p, random_strobes());
    wait_cycles(30);
    read_req(1, 16, y, p);
    drain();
    read_req(2, 32, x, p);
    drain();

    // the reserved way leaves the mask prior the fill
    x = line_addr(1 % NUM_BANKS, 2 + n, part_tag(p, 720 + n));
    write_req(0, 1, x, p, random_strobes());
    wait_cycles(30);
    set_mask_now(p, way_bit(1));
    drain();
    read_req(2, 33, x, p);
    drain();
    set_mask_now(p, way_bit(0));

    // bypass mode
    x = line_addr(2 % NUM_BANKS, 2 + n, part_tag(p, 730 + n));
    write_req(0, 2, x, bypass, random_strobes());
    drain();
    read_req(2, 34, x, p);
    drain();

    // failed fetch under a partial write
    x = line_addr(3 % NUM_BANKS, 2 + n, part_tag(p, 740 + n));
    u_ddr.add_error_range(line_of(x), line_of(x), 2'b10, 1, 0);
    write_req(0, 3, x, p, random_strobes());
    drain();
    u_ddr.range_count = 0;
    read_req(2, 35, x, p);
    drain();
  end
  quiet_ddr();
endtask

// A dirty victim copied, written, evicted and written back prior the old
// fill returns, which must not write the victim back again
task automatic test_victim_copy_dirty();
  /*verilator no_inline_task*/
  int p;
  p = 1;
  wait_init_done();
  set_mask_now(p, way_bit(3));
  for (int n = 0; n < plusarg_int("rounds", 4); n++) begin
    logic [63:0] x;
    logic [63:0] y;
    logic [63:0] z;
    x = line_addr(n % NUM_BANKS, 9 + n, part_tag(p, 800 + n));
    y = line_addr(n % NUM_BANKS, 9 + n, part_tag(p, 810 + n));
    z = line_addr(n % NUM_BANKS, 9 + n, part_tag(p, 820 + n));
    u_ddr.set_read_latency(20, 20, 0);
    write_req(0, 0, x, p, '1);
    drain();
    u_ddr.set_read_latency(400, 400, 0);
    read_req(1, 16, y, p);
    wait_cycles(30);
    write_req(0, 1, x, p, random_strobes());
    wait_cycles(30);
    u_ddr.set_read_latency(20, 20, 0);
    read_req(2, 32, z, p);
    drain_core(0);
    drain();
    read_req(3, 48, x, p);
    drain();
  end
  quiet_ddr();
endtask

// A waiting write released after a supersede and a new miss of its line
task automatic test_wait_rematch();
  /*verilator no_inline_task*/
  int p;
  p = 1;
  wait_init_done();
  set_mask_now(p, way_bit(5 % NUM_WAYS));
  u_ddr.set_read_latency(200, 200, 0);
  for (int n = 0; n < plusarg_int("rounds", 4); n++) begin
    logic [63:0] x;
    logic [63:0] y;
    x = line_addr(n % NUM_BANKS, 11 + n, part_tag(p, 900 + n));
    y = line_addr(n % NUM_BANKS, 11 + n, part_tag(p, 910 + n));
    for (int k = 0; k < MSHR_TARGETS; k++) read_req(k, k * 16 + 1, x, p);
    wait_cycles(10);
    write_req(4, 64, x, p, random_strobes());
    wait_cycles(20);
    read_req(5, 80, y, p);
    wait_cycles(20);
    read_req(6, 96, x, p);
    drain(20000);
    read_req(7, 112, x, p);
    drain();
  end
  quiet_ddr();
endtask

// Dirty victim of a pending miss with an older stale write-back entry of its
// line: a read, then a full-line write from an empty mask, each read after
task automatic test_source_order();
  /*verilator no_inline_task*/
  int p;
  int bypass;
  p      = 1;
  bypass = 3;
  wait_init_done();
  set_shadow(p, way_bit(4 % NUM_WAYS));
  set_shadow(bypass, '0);
  commit_masks();
  for (int n = 0; n < plusarg_int("rounds", 4); n++) begin
    logic [63:0] x;
    logic [63:0] y;
    logic [63:0] z;
    x = line_addr(n % NUM_BANKS, 13 + n, part_tag(p, 1100 + n));
    y = line_addr(n % NUM_BANKS, 13 + n, part_tag(p, 1110 + n));
    z = line_addr(n % NUM_BANKS, 13 + n, part_tag(p, 1120 + n));
    u_ddr.set_read_latency(20, 20, 0);
    write_req(0, 0, x, p, '1);
    drain();
    u_ddr.awready_percent = 0;
    read_req(1, 16, y, p);
    drain();
    write_req(0, 1, x, p, '1);
    drain();
    u_ddr.set_read_latency(300, 300, 0);
    read_req(2, 32, z, p);
    wait_cycles(30);
    if (n % 2 == 0) read_req(3, 48, x, p);
    else write_req(3, 49, x, bypass, '1);
    drain_core(3, 5000);
    u_ddr.awready_percent = 100;
    drain();
    read_req(4, 64, x, p);
    drain();
  end
  quiet_ddr();
endtask

// A one-way partition alternating misses to x and y while another
// partition writes part of x
task automatic test_write_bounce();
  /*verilator no_inline_task*/
  int p;
  int q;
  logic [63:0] x;
  logic [63:0] y;
  p = 1;
  q = 2;
  wait_init_done();
  set_shadow(p, way_bit(6 % NUM_WAYS));
  set_shadow(q, way_bit(7 % NUM_WAYS));
  commit_masks();
  u_ddr.set_read_latency(40, 80, 0);
  x = line_addr(0, 17, part_tag(p, 1200));
  y = line_addr(0, 17, part_tag(p, 1201));
  for (int n = 0; n < plusarg_int("rounds", 200); n++) begin
    read_req(0, n % 4, (n % 2 != 0) ? y : x, p);
    if (n % 10 == 3) write_req(1, 16, x, q, random_strobes());
    wait_cycles($urandom_range(12, 2));
  end
  drain(50000);
  read_req(2, 32, x, p);
  drain();
  quiet_ddr();
endtask

// =============================================================================
// Counterexamples of the protocol models
// =============================================================================
// Read A, write A on the same ID, read B into A's way before the replay, then
// write A and read A
task automatic test_model_released_write_victim();
  /*verilator no_inline_task*/
  int p;
  p = 1;
  wait_init_done();
  set_mask_now(p, way_bit(2));
  u_ddr.set_read_latency(150, 150, 0);
  for (int n = 0; n < plusarg_int("rounds", 4); n++) begin
    logic [63:0] a;
    logic [63:0] b;
    a = line_addr(n % NUM_BANKS, 21 + n, part_tag(p, 1600 + n));
    b = line_addr(n % NUM_BANKS, 21 + n, part_tag(p, 1610 + n));
    for (int k = 0; k < MSHR_TARGETS; k++) read_req(k, k * 16 + 2, a, p);
    write_req(0, 2, a, p, random_strobes());
    wait_cycles(20);
    read_req(5, 80, b, p);
    wait_cycles(20);
    write_req(6, 96, a, p, random_strobes());
    drain(20000);
    read_req(7, 112, a, p);
    drain();
  end
  quiet_ddr();
endtask

// Partial-write miss to A, commit of a mask without A's way before the fill,
// then read A
task automatic test_model_fill_outside_mask();
  /*verilator no_inline_task*/
  int p;
  p = 1;
  wait_init_done();
  u_ddr.set_read_latency(120, 120, 0);
  for (int n = 0; n < plusarg_int("rounds", 4); n++) begin
    logic [63:0] a;
    set_mask_now(p, way_bit(n));
    a = line_addr(n % NUM_BANKS, 25 + n, part_tag(p, 1700 + n));
    write_req(0, 0, a, p, random_strobes());
    wait_cycles(15 + 10 * n);
    set_mask_now(p, way_bit(n + 1));
    drain();
    read_req(1, 16, a, p);
    drain();
  end
  check(empty_fills != 0, "no fill found its way outside the mask");
  quiet_ddr();
endtask

// Read A, write A that waits, read C into A's way, the replayed write copies
// A, then write A and read A
task automatic test_model_victim_copy_record();
  /*verilator no_inline_task*/
  int p;
  p = 1;
  wait_init_done();
  set_mask_now(p, way_bit(3));
  for (int n = 0; n < plusarg_int("rounds", 4); n++) begin
    logic [63:0] a;
    logic [63:0] c;
    a = line_addr(n % NUM_BANKS, 29 + n, part_tag(p, 1800 + n));
    c = line_addr(n % NUM_BANKS, 29 + n, part_tag(p, 1810 + n));
    u_ddr.set_read_latency(100, 100, 0);
    for (int k = 0; k < MSHR_TARGETS; k++) read_req(k, k * 16 + 3, a, p);
    write_req(4, 64, a, p, random_strobes());
    wait_cycles(130);
    u_ddr.set_read_latency(200, 200, 0);
    read_req(5, 80, c, p);
    wait_cycles(10);
    write_req(6, 96, a, p, random_strobes());
    drain(20000);
    read_req(7, 112, a, p);
    drain();
  end
  quiet_ddr();
endtask

// Fill of A ready in the cycle admission picks a write to A's set, at every
// offset around the fill
task automatic test_model_fill_pick_same_cycle();
  /*verilator no_inline_task*/
  int p;
  p = 1;
  wait_init_done();
  u_ddr.set_read_latency(60, 60, 0);
  for (int n = 0; n < plusarg_int("rounds", 24); n++) begin
    logic [63:0] a;
    logic [63:0] other;
    int unsigned prior;
    int unsigned waited;
    a     = line_addr(n % NUM_BANKS, 33 + n % 8, part_tag(p, 1900 + n));
    other = line_addr(n % NUM_BANKS, 33 + n % 8, part_tag(p, 2000 + n));
    prior = reads_of(a);
    read_req(0, 0, a, p);
    waited = 0;
    while (reads_of(
        a
    ) == prior && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    // R beats come 60 cycles after the AR, the fill a few cycles later
    wait_cycles(56 + n % 12);
    write_req(1, 16, ($urandom % 2 != 0) ? a : other, p, random_strobes());
    drain();
    read_req(2, 32, a, p);
    read_req(2, 32, other, p);
    drain();
  end
  quiet_ddr();
endtask

// Partial write-back entry of A, a read of A that compares against it, and
// the entry's B 0 to 12 cycles after the read's handshake
task automatic test_model_wbb_b_after_compare();
  /*verilator no_inline_task*/
  int p;
  int bypass;
  p      = 1;
  bypass = 3;
  wait_init_done();
  set_mask_now(bypass, '0);
  u_ddr.write_latency_min = 1;
  u_ddr.write_latency_max = 1;
  for (int n = 0; n < plusarg_int("rounds", 26); n++) begin
    logic [63:0] a;
    int unsigned count;
    longint handshake;
    a = line_addr(n % NUM_BANKS, 37 + n % 8, part_tag(p, 2100 + n));
    u_ddr.awready_percent = 0;
    write_req(0, 0, a, bypass, random_strobes());
    drain_core(0, 5000);
    count = handshakes_of(a);
    read_req(1, 16, a, p);
    wait_read_handshake(a, count, handshake);
    wait_cycles(n % 13);
    u_ddr.awready_percent = 100;
    drain(5000);
    read_req(2, 32, a, p);
    drain();
  end
  quiet_ddr();
endtask

// Chains of supersedes in one set with merges and waits
task automatic test_supersede();
  /*verilator no_inline_task*/
  int p;
  p = 1;
  wait_init_done();
  set_mask_now(p, way_bit(4) | way_bit(5));
  u_ddr.set_read_latency(80, 160, 0);
  quota_check = 0;
  for (int n = 0; n < plusarg_int("requests", 400); n++) begin
    logic [63:0] a;
    int core;
    core = $urandom % NUM_CORES;
    a = line_addr(0, 41, part_tag(p, 2200 + $urandom % 6));
    if ($urandom % 3 == 0)
      write_req(core, core * 16 + $urandom % 4, a, p, ($urandom % 2 != 0) ? '1 : random_strobes());
    else read_req(core, core * 16 + $urandom % 4, a, p);
    wait_cycles($urandom % 6);
  end
  drain(50000);
  quiet_ddr();
  read_back();
endtask

// =============================================================================
// Isolation: per-request hit and miss sequences of two partitions
// =============================================================================
typedef struct {
  bit          write;
  logic [63:0] addr;
  logic [63:0] strobes;
} iso_op_t;

// 2-bit SRRIP within the mask, one set at a time, requests in order
class iso_model;
  int          ways            [$];
  logic [63:0] tags[int][int];
  bit          valid[int][int];
  int          rrpv[int][int];

  function bit access (input int set, input logic [63:0] tag);
    int victim;
    int highest;
    foreach (ways[i]) begin
      if (valid[set].exists(ways[i]) && valid[set][ways[i]] && tags[set][ways[i]] == tag) begin
        rrpv[set][ways[i]] = 0;
        return 1;
      end
    end
    victim = -1;
    foreach (ways[i])
    if (victim < 0 && !(valid[set].exists(ways[i]) && valid[set][ways[i]])) victim = ways[i];
    if (victim < 0) begin
      highest = -1;
      foreach (ways[i])
      if (rrpv[set][ways[i]] > highest) begin
        highest = rrpv[set][ways[i]];
        victim  = ways[i];
      end
      foreach (ways[i]) rrpv[set][ways[i]] += 3 - highest;
    end
    valid[set][victim] = 1;
    tags[set][victim]  = tag;
    rrpv[set][victim]  = 2;
    return 0;
  endfunction
endclass

task automatic run_iso_sequence(input int core, input int partition, ref iso_op_t ops[$],
                                ref bit outcome[$]);
  /*verilator no_inline_task*/
  outcome.delete();
  foreach (ops[i]) begin
    longint start;
    start = $time;
    if (ops[i].write) write_req(core, core * 16, ops[i].addr, partition, ops[i].strobes);
    else read_req(core, core * 16, ops[i].addr, partition);
    drain_core(core);
    // A miss allocates an MSHR for the line, anything else is a hit
    outcome.push_back(allocations_of(ops[i].addr, partition, start, $time) == 0);
  end
endtask

task automatic iso_setup(input int a, input int b);
  /*verilator no_inline_task*/
  for (int p = 0; p < NUM_PARTITIONS; p++) set_shadow(p, ALL_WAYS & ~NUM_WAYS'(7));
  set_shadow(a, way_bit(0));
  set_shadow(b, way_bit(1) | way_bit(2));
  commit_masks();
  set_mshr(a, 2, MSHRS_PER_BANK);
  set_mshr(b, 2, MSHRS_PER_BANK);
  if (plusarg_int("iso_shares", 0) != 0) iso_shares(a, b);
endtask

task automatic test_isolation();
  /*verilator no_inline_task*/
  int       a;
  int       b;
  iso_op_t  ops_a      [$];
  iso_op_t  ops_b      [$];
  bit       idle_a     [$];
  bit       idle_b     [$];
  bit       busy_a     [$];
  bit       busy_b     [$];
  iso_model model_a;
  iso_model model_b;
  int       mismatches;

  a = 4;
  b = 5;
  for (int i = 0; i < plusarg_int("ops", 150); i++) begin
    iso_op_t op;
    op.write = ($urandom % 3 == 0);
    op.addr = line_addr(0, 3 + $urandom % 2, part_tag(a, $urandom % 5));
    op.strobes = ($urandom % 2 != 0) ? '1 : random_strobes();
    ops_a.push_back(op);
    op.write = ($urandom % 3 == 0);
    op.addr = line_addr(NUM_BANKS - 1, 3 + $urandom % 2, part_tag(b, $urandom % 7));
    op.strobes = ($urandom % 2 != 0) ? '1 : random_strobes();
    ops_b.push_back(op);
  end

  // Others idle
  wait_init_done();
  iso_setup(a, b);
  apply_ddr_settings();
  fork
    run_iso_sequence(0, a, ops_a, idle_a);
    run_iso_sequence(1, b, ops_b, idle_b);
  join
  drain();

  // Others saturating every bank, after a reset to the same start
  reset_block(4);
  wait_init_done();
  iso_setup(a, b);
  foreach (cores[c]) begin
    cores[c].partitions.delete();
    if (c >= 2) cores[c].partitions.push_back((c == 4) ? 0 : (c == 5) ? 1 : c);
  end
  for (int c = 2; c < NUM_CORES; c++) begin
    cores[c].rate_pct = 90;
    cores[c].read_pct = 60;
    cores[c].stream_weight = 3;
    cores[c].enabled = 1;
  end
  fork
    run_iso_sequence(0, a, ops_a, busy_a);
    run_iso_sequence(1, b, ops_b, busy_b);
  join
  stop_traffic();
  drain();

  // Expected sequences from the SRRIP model
  model_a = new();
  model_a.ways.push_back(0);
  model_b = new();
  model_b.ways.push_back(1);
  model_b.ways.push_back(2);
  mismatches = 0;
  foreach (ops_a[i]) begin
    bit hit;
    hit = model_a.access(set_of(ops_a[i].addr), tag_of(ops_a[i].addr));
    if (idle_a[i] != hit || busy_a[i] != hit) mismatches++;
    check(idle_a[i] == hit && busy_a[i] == hit, $sformatf(
          "partition %0d request %0d: model %0b, idle %0b, saturated %0b",
          a,
          i,
          hit,
          idle_a[i],
          busy_a[i]
          ));
  end
  foreach (ops_b[i]) begin
    bit hit;
    hit = model_b.access(set_of(ops_b[i].addr), tag_of(ops_b[i].addr));
    check(idle_b[i] == hit && busy_b[i] == hit, $sformatf(
          "partition %0d request %0d: model %0b, idle %0b, saturated %0b",
          b,
          i,
          hit,
          idle_b[i],
          busy_b[i]
          ));
  end
  $display("tb_top: isolation, %0d mismatches of partition %0d", mismatches, a);
  quiet_ddr();
endtask

// =============================================================================
// Request table sharing
// =============================================================================
// A throttled partition with retried misses beside latency-class reads,
// which must never wait at the AR channel
task automatic test_part_full();
  /*verilator no_inline_task*/
  int throttled;
  int fast;
  int worst;
  throttled = 1;
  fast = 2;
  wait_init_done();
  set_mshr(throttled, 0, 1);
  set_ctrl(fast, 1, 0, 1);
  u_ddr.set_read_latency(200, 300, 0);
  for (int c = 0; c < 6; c++) begin
    cores[c].partitions.delete();
    cores[c].partitions.push_back(throttled);
    cores[c].rate_pct = 100;
    cores[c].read_pct = 100;
    cores[c].stream_weight = 10;
    cores[c].max_outstanding = 32;
    cores[c].enabled = 1;
  end
  cores[7].latency_class = 1;
  wait_cycles(2000);
  watch_partition = fast;
  worst_ar_wait   = 0;
  for (int n = 0; n < 200; n++) begin
    read_req(7, 112 + n % 16, line_addr(n % NUM_BANKS, n % 16, part_tag(fast, n % 32)), fast);
    wait_cycles(20);
  end
  drain_core(7, 20000);
  worst = worst_ar_wait;
  stop_traffic();
  drain(100000);
  $display("tb_top: latency-class reads waited at most %0d cycles at AR", worst);
  check(worst <= 4, $sformatf("a latency-class read waited %0d cycles at AR", worst));
  quiet_ddr();
endtask

// =============================================================================
// Data errors injected into the data array
// =============================================================================
task automatic test_ecc();
  /*verilator no_inline_task*/
  int          p;
  int          way;
  logic [63:0] x;
  logic [31:0] data;
  p   = 1;
  way = NUM_WAYS - 2;
  wait_init_done();
  set_mask_now(p, way_bit(way));
  apb_write(REG_IRQ_ENABLE, 32'h2);
  x = line_addr(0, 7, part_tag(p, 1300));
  read_req(0, 0, x, p);
  drain();

  // One flipped bit is corrected and counted
  flip_data_bits(0, set_of(x), way, 3, -1);
  read_req(0, 0, x, p);
  drain();
  apb_expect(REG_ECC_CORR_COUNT, 32'd1, '1, "ECC_CORR_COUNT after one corrected read");
  apb_expect(REG_ECC_ERR_COUNT, 32'd0, '1, "ECC_ERR_COUNT after a single-bit error");

  // Two flipped bits of one word give SLVERR and are logged
  flip_data_bits(0, set_of(x), way, 64 + 5, 64 + 9);
  u_sb.model.note_data_error(34'(line_of(x)), u_sb.cycle);
  read_req(0, 1, x, p);
  drain();
  apb_expect(REG_ECC_ERR_COUNT, 32'd1, '1, "ECC_ERR_COUNT after a double-bit error");
  apb_expect(REG_ECC_ERR_ADDR_L, 32'(x) & 32'hFFFF_FFC0, 32'hFFFF_FFC0, "ECC_ERR_ADDR_L");
  apb_expect(REG_ECC_ERR_LOC, (32'(way) << 24) | (32'(bank_of(x)) << 16) | 32'(set_of(x)),
             32'h0F03_FFFF, "ECC_ERR_LOC");
  apb_expect(REG_STATUS, 32'h2, 32'h2, "STATUS.UNCORR_ERR");
  wait_cycles(2);
  check(irq == 1'b1, "irq low after an uncorrectable error with its enable set");

  // A write of the whole word clears the error
  write_req(0, 2, x, p, 64'h0000_0000_0000_FF00);
  drain();
  u_sb.model.error_window = 0;
  wait_cycles(2);
  read_req(0, 3, x, p);
  drain();
  apb_write(REG_STATUS, 32'h2);
endtask

// =============================================================================
// Registers
// =============================================================================
task automatic test_apb_regs();
  /*verilator no_inline_task*/
  int parts[3];
  logic [31:0] data;
  parts[0] = 0;
  parts[1] = 1;
  parts[2] = NUM_PARTITIONS - 1;

  // Reset values
  foreach (parts[i]) begin
    int p;
    p = parts[i];
    apb_expect(part_reg(p, PART_MASK), 32'(ALL_WAYS), '1, "PART_MASK reset");
    apb_expect(part_reg(p, PART_SHADOW), 32'(ALL_WAYS), '1, "PART_SHADOW reset");
    apb_expect(part_reg(p, PART_CTRL), 32'h100, '1, "PART_CTRL reset");
    apb_expect(part_reg(p, PART_MSHR), 32'(MSHRS_PER_BANK) << 8, '1, "PART_MSHR reset");
  end
  apb_expect(REG_IRQ_ENABLE, 0, '1, "IRQ_ENABLE reset");
  apb_expect(REG_STATUS, 0, 32'h3, "STATUS reset");
  apb_expect(REG_ECC_ERR_ADDR_L, 0, '1, "ECC_ERR_ADDR_L reset");
  apb_expect(REG_ECC_ERR_ADDR_H, 0, '1, "ECC_ERR_ADDR_H reset");
  apb_expect(REG_MEM_WERR_ADDR_L, 0, '1, "MEM_WERR_ADDR_L reset");
  apb_expect(REG_MEM_WERR_ADDR_H, 0, '1, "MEM_WERR_ADDR_H reset");
  apb_expect(REG_ECC_ERR_COUNT, 0, '1, "ECC_ERR_COUNT reset");
  apb_expect(REG_ECC_CORR_COUNT, 0, '1, "ECC_CORR_COUNT reset");
  apb_expect(REG_ECC_ERR_LOC, 0, '1, "ECC_ERR_LOC reset");
  apb_expect(REG_MEM_WERR_COUNT, 0, '1, "MEM_WERR_COUNT reset");
  apb_expect(REG_MEM_WERR_RESP, 0, '1, "MEM_WERR_RESP reset");
  apb_expect(REG_MASK_COMMIT, 0, '1, "MASK_COMMIT reset");
  check(irq == 1'b0, "irq high after reset");
  wait_init_done();

  // Read and write back, reserved bits read as zero
  apb_write(part_reg(1, PART_CTRL), 32'hFFFF_FFFF);
  apb_expect(part_reg(1, PART_CTRL), 32'h0F03, '1, "PART_CTRL with every bit written");
  apb_write(part_reg(1, PART_CTRL), 32'h0100);
  set_shadow(2, NUM_WAYS'(32'h5A5A));
  apb_expect(part_reg(2, PART_SHADOW), 32'(NUM_WAYS'(32'h5A5A)), '1, "PART_SHADOW");
  apb_expect(part_reg(2, PART_MASK), 32'(ALL_WAYS), '1, "PART_MASK prior the commit");
  commit_masks();
  apb_expect(part_reg(2, PART_MASK), 32'(NUM_WAYS'(32'h5A5A)), '1, "PART_MASK after the commit");
  apb_write(REG_IRQ_ENABLE, 32'h3);
  apb_expect(REG_IRQ_ENABLE, 32'h3, '1, "IRQ_ENABLE");
  apb_write(REG_IRQ_ENABLE, 32'h0);

  // PSLVERR cases, each changing nothing
  apb_read(16'h1002, data, 1);
  check(data == 0, "an erroneous read returned data");
  apb_write(16'h1001, 32'h1, 1);
  apb_read(16'h0030, data, 1);
  apb_read(16'h101C, data, 1);
  apb_read(16'hFFFC, data, 1);
  if (NUM_PARTITIONS < 64) apb_read(part_reg(NUM_PARTITIONS, PART_CTRL), data, 1);
  apb_write(part_reg(1, PART_MASK), 32'h1, 1);
  apb_expect(part_reg(1, PART_MASK), 32'(ALL_WAYS), '1, "PART_MASK after a refused write");
  apb_write(part_reg(1, PART_CTRL), 32'h0000, 1);
  apb_expect(part_reg(1, PART_CTRL), 32'h0100, '1, "PART_CTRL after a zero weight");
  set_mshr(1, 0, 0);
  set_mshr(1, 0, MSHRS_PER_BANK + 1);
  set_mshr(1, 5, 4);
  set_mshr(1, MSHRS_PER_BANK / 2, MSHRS_PER_BANK);
  set_mshr(2, MSHRS_PER_BANK / 2, MSHRS_PER_BANK);
  set_mshr(3, 1, MSHRS_PER_BANK);
  apb_expect(part_reg(3, PART_MSHR), 32'(MSHRS_PER_BANK) << 8, '1,
             "PART_MSHR after a write above the sum of minima");
  set_mshr(1, 0, MSHRS_PER_BANK);
  set_mshr(3, 1, MSHRS_PER_BANK);
  apb_expect(part_reg(3, PART_MSHR), (32'(MSHRS_PER_BANK) << 8) | 1, '1, "PART_MSHR");

  // Registers need traffic for the bank checkers to have anything to see
  read_req(0, 0, line_addr(0, 0, part_tag(0, 1)), 0);
  drain();
endtask

// =============================================================================
// Reset
// =============================================================================
task automatic test_reset_traffic();
  /*verilator no_inline_task*/
  test_random();
endtask

// AR, AW with its W beat and an APB access in the first cycle after reset
task automatic test_reset_first_access();
  /*verilator no_inline_task*/
  for (int round = 0; round < plusarg_int("rounds", 4); round++) begin
    logic [63:0] addr;
    int unsigned waits;
    wait_init_done();
    spread_partitions();
    random_traffic(60, 50, 32, 64);
    wait_cycles($urandom_range(400, 100));
    stop_traffic();

    // Reset with traffic in flight, requests queued for the first cycle after
    rst_n = 1'b0;
    wait_cycles(3);
    // A random request drawn before the traffic stopped may still be a core's
    // head, and would be shown in place of the directed read
    foreach (cores[c]) begin
      cores[c].directed.delete();
      cores[c].head = null;
    end
    addr = line_addr(round % NUM_BANKS, round, part_tag(1, 1400 + round));
    read_req(0, 0, addr, 1);
    write_req(1, 16, line_addr(round % NUM_BANKS, round, part_tag(1, 1410 + round)), 1,
              random_strobes());
    wait_cycles(2);
    @(posedge clk);
    #1 rst_n = 1'b1;
    resets++;
    reset_end_cycle = cycle;
    init_seen = 0;
    for (int p = 0; p < 64; p++) begin
      live_mask[p] = ALL_WAYS;
      shadow_mask[p] = ALL_WAYS;
      mshr_min[p] = 0;
      mshr_max[p] = MSHRS_PER_BANK;
    end

    // The APB master is reset with the block, so its setup phase is the
    // first cycle after reset and its access phase the second
    direct_apb    = 1'b1;
    direct_psel   = 1'b1;
    direct_pwrite = 1'b1;
    direct_paddr  = part_reg(2, PART_SHADOW);
    direct_pwdata = 32'(way_bit(round));
    @(posedge clk);
    check(s_axi_arvalid === 1'b1 && s_axi_arready === 1'b1,
          "AR presented in the first cycle after reset was not accepted in that cycle");
    check(!(s_axi_awvalid === 1'b1 && s_axi_awready === 1'b1), "AW accepted together with the AR");
    #1 direct_penable = 1'b1;
    @(posedge clk);
    waits = 0;
    while (s_apb_pready !== 1'b1 && waits < 8) begin
      @(posedge clk);
      waits++;
    end
    check(waits <= 3, $sformatf(
          "APB transfer set up in the first cycle after reset took %0d wait states", waits));
    check(s_apb_pslverr === 1'b0, "APB access in the first cycle after reset failed");
    #1;
    direct_psel    = 1'b0;
    direct_penable = 1'b0;
    direct_apb     = 1'b0;
    shadow_mask[2] = way_bit(round);
    apb_expect(part_reg(2, PART_SHADOW), 32'(way_bit(round)), '1,
               "PART_SHADOW written in the first cycle");
    drain();
    read_req(2, 32, addr, 1);
    drain();
  end
  read_back();
endtask

// =============================================================================
// Targets
// =============================================================================
// Unloaded read hits: first R beat within 10 cycles of the AR handshake
task automatic test_hit_latency();
  /*verilator no_inline_task*/
  logic   [63:0] lines   [$];
  int            worst;
  longint        total;
  int            samples;
  wait_init_done();
  for (int i = 0; i < 64; i++)
    lines.push_back(line_addr(i % NUM_BANKS, 16 * i + 3, part_tag(0, i)));
  foreach (lines[i]) read_req(i % NUM_CORES, (i % NUM_CORES) * 16, lines[i], 0);
  drain();
  latency_samples.delete();
  collect_latency = 1;
  samples = plusarg_int("samples", 1000);
  for (int n = 0; n < samples; n++) begin
    read_req(0, n % 16, lines[n%lines.size()], 0);
    drain_core(0);
    wait_cycles(2);
  end
  collect_latency = 0;
  worst = 0;
  total = 0;
  foreach (latency_samples[i]) begin
    total += longint'(latency_samples[i]);
    if (latency_samples[i] > worst) worst = latency_samples[i];
  end
  check(latency_samples.size() == samples, $sformatf(
        "%0d latency samples of %0d", latency_samples.size(), samples));
  $display(
      "tb_top: TARGET unloaded read hit: %0d samples, worst %0d cycles, mean %0.2f (target 10)",
      latency_samples.size(), worst,
      real'(total) / real'(latency_samples.size() + (latency_samples.size() == 0)));
  check(worst <= 10, $sformatf("unloaded read hit took %0d cycles, target 10", worst));
endtask

// Latency-class hits while the other partitions saturate every bank: 99th
// percentile within 16 cycles
task automatic test_latency_class();
  /*verilator no_inline_task*/
  int                 fast;
  int                 samples;
  int                 percentile;
  int unsigned        sorted      [$];
  logic        [63:0] lines       [$];
  int unsigned        reads_before[$];
  int unsigned        refetched;
  fast = 3;
  wait_init_done();
  set_ctrl(fast, 1, 0, 1);
  for (int c = 0; c < 7; c++) begin
    cores[c].partitions.delete();
    cores[c].partitions.push_back(c == fast ? 7 % NUM_PARTITIONS : c);
  end

  // Way 0 belongs to the measured partition alone, so its lines stay resident
  for (int p = 0; p < 8 && p < NUM_PARTITIONS; p++)
    set_shadow(p, p == fast ? way_bit(0) : ALL_WAYS & ~way_bit(0));
  commit_masks();
  for (int i = 0; i < 64; i++)
    lines.push_back(line_addr(i % NUM_BANKS, 5 * i + 1, part_tag(fast, i)));
  foreach (lines[i]) read_req(7, 112 + i % 16, lines[i], fast);
  drain();
  foreach (lines[i]) reads_before.push_back(reads_of(lines[i]));
  u_ddr.set_read_latency(40, 120, 0);
  for (int c = 0; c < 7; c++) begin
    cores[c].rate_pct = 90;
    cores[c].read_pct = 60;
    cores[c].stream_weight = 3;
    cores[c].enabled = 1;
  end
  cores[7].latency_class   = 1;
  cores[7].max_outstanding = 8;
  wait_cycles(1000);
  samples = plusarg_int("samples", 10000);
  latency_samples.delete();
  latency_partition = fast;
  collect_latency   = 1;
  for (int n = 0; latency_samples.size() < samples && n < 4 * samples; n++) begin
    while (cores[7].directed.size() > 8) @(posedge clk);
    read_req(7, 112 + n % 16, lines[$urandom%lines.size()], fast);
  end
  drain_core(7, 100000);
  collect_latency = 0;
  stop_traffic();
  drain(100000);
  refetched = 0;
  foreach (lines[i]) if (reads_of(lines[i]) != reads_before[i]) refetched++;
  check(refetched == 0, $sformatf(
        "%0d lines of the latency-class partition were read from memory again", refetched));
  sorted = latency_samples;
  sorted.sort();
  percentile = sorted.size() != 0 ? int'(sorted[(sorted.size()*99+99)/100-1]) : -1;
  $display(
      "tb_top: TARGET latency-class hit: %0d samples, 99th percentile %0d cycles, worst %0d (target 16)",
      sorted.size(), percentile, sorted.size() != 0 ? int'(sorted[$]) : -1);
  check(sorted.size() >= samples, $sformatf("%0d latency samples of %0d", sorted.size(), samples));
  check(percentile >= 0 && percentile <= 16, $sformatf(
        "latency-class hit 99th percentile %0d cycles, target 16", percentile));
  quiet_ddr();
endtask

// Keeps every core's queue of directed requests filled
bit feeding;
logic [63:0] hit_lines[$];

task automatic feed_hits();
  /*verilator no_inline_task*/
  int unsigned n;
  n = 0;
  while (feeding) begin
    foreach (cores[c]) begin
      while (cores[c].directed.size() < 24) begin
        read_req(c, c * 16 + n % 8, hit_lines[$urandom%hit_lines.size()], 0);
        n++;
      end
    end
    @(posedge clk);
  end
endtask

// Hits spread over the banks: at least 0.9 lines per cycle
task automatic test_hit_throughput();
  /*verilator no_inline_task*/
  longint unsigned start_beats;
  int unsigned     window;
  real             rate;
  wait_init_done();
  hit_lines.delete();
  for (int i = 0; i < 512; i++)
    hit_lines.push_back(line_addr(i % NUM_BANKS, (i / NUM_BANKS) * 3, part_tag(0, i)));
  foreach (hit_lines[i])
    read_req(i % NUM_CORES, (i % NUM_CORES) * 16 + (i / NUM_CORES) % 16, hit_lines[i], 0);
  drain();
  foreach (cores[c]) cores[c].max_outstanding = 16;
  feeding = 1;
  fork
    feed_hits();
  join_none
  wait_cycles(1000);
  window = plusarg_int("window", 20000);
  start_beats = s_r_beats;
  wait_cycles(window);
  rate = real'(s_r_beats - start_beats) / real'(window);
  feeding = 0;
  wait_cycles(2);
  foreach (cores[c]) cores[c].directed.delete();
  drain();
  $display("tb_top: TARGET hit throughput: %0.3f lines per cycle over %0d cycles (target 0.9)",
           rate, window);
  check(rate >= 0.9, $sformatf("hit throughput %0.3f lines per cycle, target 0.9", rate));
endtask

// Miss stream at a stride, clean (reads) or dirty (partial writes) victims,
// 128-cycle memory latency: port at least 85% busy
task automatic feed_stream(input int unsigned stride, input bit dirty);
  /*verilator no_inline_task*/
  longint unsigned k;
  k = 0;
  while (feeding) begin
    foreach (cores[c]) begin
      while (cores[c].directed.size() < 24) begin
        logic [63:0] addr;
        addr = (64'd1 << 32) + k * 64'(stride);
        if (dirty)
          write_req(c, c * 16 + int'((k / longint'(NUM_CORES)) % 16), addr, 0, 64'd1 << (k % 64));
        else read_req(c, c * 16 + int'((k / longint'(NUM_CORES)) % 16), addr, 0);
        k++;
      end
    end
    @(posedge clk);
  end
endtask

task automatic test_miss_stride();
  /*verilator no_inline_task*/
  int unsigned     stride;
  bit              dirty;
  int unsigned     window;
  int unsigned     warm;
  longint unsigned start_r;
  longint unsigned start_w;
  real             busy;
  real             target;
  stride = plusarg_int("stride", 64);
  dirty  = plusarg_int("dirty", 0) != 0;
  window = plusarg_int("window", 20000);
  wait_init_done();
  u_ddr.set_read_latency(128, 128, 0);
  u_ddr.write_latency_min = 20;
  u_ddr.write_latency_max = 40;
  quota_check = 1;
  feeding = 1;
  fork
    feed_stream(stride, dirty);
  join_none
  warm = 0;
  while (total_reads < NUM_BANKS * SETS_PER_BANK * NUM_WAYS + 256 && warm < 200000) begin
    @(posedge clk);
    warm++;
  end
  start_r = r_beats;
  start_w = w_beats;
  wait_cycles(window);
  busy = real'((r_beats - start_r) + (w_beats - start_w)) / real'(window);
  feeding = 0;
  wait_cycles(2);
  foreach (cores[c]) cores[c].directed.delete();
  drain();
  // The target is set for the default build, where 64 MSHRs turn round in
  // 150 cycles. With fewer MSHRs the same turnaround gives a lower figure.
  target = 0.85 * real'(NUM_BANKS * MSHRS_PER_BANK) / 64.0;
  if (target > 0.85) target = 0.85;
  $display(
      "tb_top: TARGET memory port busy: stride %0d, %s victims, %0.3f beats per cycle (R %0d, W %0d) over %0d cycles (target %0.3f)",
      stride, dirty ? "dirty" : "clean", busy, r_beats - start_r, w_beats - start_w, window,
      target);
  check(busy >= target, $sformatf("memory port %0.3f busy, target %0.3f", busy, target));
  check(!dirty || w_beats - start_w != 0, "no dirty victim was written back");
endtask

// Misses within a reserved minimum enter an MSHR within 16 cycles while
// the other partitions saturate every bank
task automatic commit_churn(input int partition);
  /*verilator no_inline_task*/
  while (feeding) begin
    set_shadow(partition, NUM_WAYS'({$urandom, $urandom}) | way_bit(0));
    commit_masks();
    wait_cycles($urandom_range(20, 0));
  end
endtask

task automatic test_min_entry();
  /*verilator no_inline_task*/
  int p;
  int worst;
  int samples;
  bit stress;
  p = 7 % NUM_PARTITIONS;
  stress = plusarg_int("stress", 0) != 0;
  wait_init_done();
  set_mshr(p, 4, MSHRS_PER_BANK);
  u_ddr.set_read_latency(40, 100, 0);
  for (int c = 1; c < NUM_CORES; c++) begin
    cores[c].partitions.delete();
    cores[c].partitions.push_back((c == p) ? 0 : c);
    cores[c].rate_pct = 90;
    cores[c].read_pct = 60;
    cores[c].stream_weight = 4;
    cores[c].enabled = 1;
  end
  feeding = 1;
  if (stress) begin
    fork
      commit_churn(2);
    join_none
  end
  wait_cycles(1000);
  worst   = 0;
  samples = plusarg_int("samples", 200);
  for (int n = 0; n < samples; n++) begin
    logic [63:0] addr;
    int unsigned count;
    longint handshake;
    int entry;
    addr = line_addr(n % NUM_BANKS, (n / NUM_BANKS) % SETS_PER_BANK, part_tag(p, 1500 + n));
    // Stress: another partition misses into the same set just prior
    if (stress)
      read_req(1, 16 + n % 16, line_addr(
               n % NUM_BANKS, (n / NUM_BANKS) % SETS_PER_BANK, part_tag(1, 1600 + n)), 1);
    count = handshakes_of(addr);
    read_req(0, n % 16, addr, p);
    wait_read_handshake(addr, count, handshake);
    wait_cycles(40);
    entry = entry_time(addr, p, handshake);
    if (entry > worst) worst = entry;
    check(entry >= 0 && entry <= 16, $sformatf(
          "miss within the reserved minimum entered an MSHR after %0d cycles", entry));
  end
  feeding = 0;
  stop_traffic();
  drain(100000);
  $display(
      "tb_top: TARGET reserved minimum: %0d samples, slowest MSHR entry %0d cycles (target 16)",
      samples, worst);
  quiet_ddr();
endtask

// =============================================================================
// Write-back buffer under slow write responses
// =============================================================================
// One-way and two-way partitions thrash a ring of dirty lines in a few sets
// while memory holds every B back, so the victims stay in the write-back
// buffer. Several IDs read each victim at once, partial writes hit it and a
// miss of the ring supersedes its MSHR, which releases waiting reads onto the
// buffer entry while other misses copy the same entries.
task automatic wbb_stress_burst(input int set_index, input int unsigned sets, input int spread,
                                ref logic [63:0] ring[$], input int ring_size, input int p,
                                input int q, input int r, input int bypass);
  /*verilator no_inline_task*/
  int core;
  int victim;
  int other;
  int readers;
  logic [63:0] x;
  logic [63:0] y;

  core   = set_index % NUM_CORES;
  victim = $urandom % ring_size;
  other  = (victim + 1 + $urandom % (ring_size - 1)) % ring_size;
  x      = ring[set_index*ring_size+victim];
  y      = ring[set_index*ring_size+other];

  // partial write of the victim line, then readers beyond the target list
  write_req(core, core * 16 + $urandom % 16, x, p, random_strobes());
  readers = MSHR_TARGETS + 1 + $urandom % 3;
  for (int k = 0; k < readers; k++) begin
    int reader;
    int part;
    reader = ($urandom % 3 == 0) ? $urandom % NUM_CORES : core;
    case ($urandom % 6)
      0: part = q;
      1: part = r;
      default: part = p;
    endcase
    read_req(reader, reader * 16 + $urandom % 16, x, part);
  end

  // a miss of the ring in the same set supersedes or evicts the line
  if ($urandom % 10 < 7) begin
    if ($urandom % 2 != 0) read_req(core, core * 16 + $urandom % 16, y, p);
    else write_req(core, core * 16 + $urandom % 16, y, p, ($urandom % 4 == 0) ? '1 :
                   random_strobes());
  end

  // other partitions miss on the line and on its neighbour
  for (int k = 0; k < 2; k++) begin
    int reader;
    reader = $urandom % NUM_CORES;
    read_req(reader, reader * 16 + $urandom % 16, (k == 0) ? x : y, (k == 0) ? q : r);
  end
  if ($urandom % 5 == 0) begin
    int writer;
    writer = $urandom % NUM_CORES;
    write_req(writer, writer * 16 + $urandom % 16, x, r, random_strobes());
  end
  if ($urandom % 20 == 0) begin
    int writer;
    writer = $urandom % NUM_CORES;
    write_req(writer, writer * 16 + $urandom % 16, y, bypass, random_strobes());
  end

  // reads without a way copy whatever victims the buffer holds
  for (int k = 0; k < int'(plusarg_int("copies", 6)); k++) begin
    int reader;
    reader = $urandom % NUM_CORES;
    read_req(reader, reader * 16 + $urandom % 16, ring[set_index*ring_size+$urandom%ring_size],
             bypass);
  end
endtask

task automatic test_wbb_stress();
  /*verilator no_inline_task*/
  int unsigned        sets;
  int unsigned        rounds;
  int unsigned        spread;
  int                 ring_size;
  int                 p;
  int                 q;
  int                 r;
  int                 bypass;
  logic        [63:0] ring         [$];
  longint unsigned    reads_before;
  longint unsigned    writes_before;

  sets      = plusarg_int("sets", 16);
  rounds    = plusarg_int("rounds", 40);
  spread    = plusarg_int("spread", 1);
  ring_size = plusarg_int("ring", 8);
  if (sets > SETS_PER_BANK) sets = SETS_PER_BANK;
  if (spread < 1) spread = 1;
  if (spread > NUM_BANKS) spread = NUM_BANKS;
  if (ring_size < 2) ring_size = 2;
  p      = 1;
  q      = 2;
  r      = 3;
  bypass = 4;
  wait_init_done();
  set_shadow(p, way_bit(0));
  set_shadow(q, way_bit(1));
  set_shadow(r, way_bit(2) | way_bit(3));
  set_shadow(bypass, '0);
  commit_masks();
  quota_check = 0;

  // ring lines of every set, written dirty once
  for (int s = 0; s < int'(sets); s++) begin
    for (int k = 0; k < ring_size; k++) begin
      ring.push_back(line_addr(s % int'(spread), 1 + s, part_tag(p, 300 + k)));
      write_req(s % NUM_CORES, (s % NUM_CORES) * 16 + k, ring[$], (k % 2 == 0) ? p : r, '1);
    end
  end
  drain();

  // slow B, moderate reads
  u_ddr.set_read_latency(plusarg_int("lat_min", 100), plusarg_int("lat_max", 250), 0);
  u_ddr.write_latency_min = plusarg_int("b_min", 300);
  u_ddr.write_latency_max = plusarg_int("b_max", 700);
  reads_before  = total_reads;
  writes_before = total_writes;

  for (int n = 0; n < int'(rounds); n++) begin
    int unsigned queued;
    for (int s = 0; s < int'(sets); s++)
    wbb_stress_burst(s, sets, spread, ring, ring_size, p, q, r, bypass);

    // keep the cores busy without queuing far ahead
    do begin
      @(posedge clk);
      queued = 0;
      foreach (cores[c]) queued += cores[c].directed.size();
    end while (queued > sets * 4);
  end
  drain();
  $display("tb_top: write-back buffer stress, %0d memory reads, %0d memory writes, %0d forwarding reads, %0d in an allocation cycle",
           total_reads - reads_before, total_writes - writes_before,
           tb_top_forward_pkg::forwards, tb_top_forward_pkg::forward_cycles_with_alloc);
  check(total_writes - writes_before != 0, "no victim was written back");
  check(tb_top_forward_pkg::forwards != 0, "no read was answered from the write-back buffer");
  quiet_ddr();
  u_ddr.write_latency_min = 2;
  u_ddr.write_latency_max = 30;
  read_back();
endtask

// =============================================================================
// Dispatch
// =============================================================================
task automatic run_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "top_smoke":                       test_smoke();
    "top_wbb_victim_read":             test_wbb_victim_read();
    "top_random":                      test_random();
    "top_errors":                      test_errors();
    "top_protocol_errors":             test_random();
    "top_id_order":                    test_id_order();
    "top_overlap_order":               test_overlap_order();
    "top_bypass_mode":                 test_bypass_mode();
    "top_mask_commit":                 test_mask_commit();
    "top_commit_offsets":              test_commit_offsets();
    "top_quota_random":                test_quota_random();
    "top_quota_rewrite":               test_quota_rewrite();
    "top_retry_wake":                  test_retry_wake();
    "top_wake_max1":                   test_wake_max1();
    "top_one_way_conflict":            test_one_way_conflict();
    "top_same_set_pairs":              test_same_set_pairs();
    "top_same_set_data":               test_same_set_data();
    "top_partial_write_set":           test_partial_write_set();
    "top_fetch_error_chain":           test_fetch_error_chain();
    "top_nonfill_write":               test_nonfill_write();
    "top_victim_copy_dirty":           test_victim_copy_dirty();
    "top_wait_rematch":                test_wait_rematch();
    "top_source_order":                test_source_order();
    "top_write_bounce":                test_write_bounce();
    "top_isolation":                   test_isolation();
    "top_supersede":                   test_supersede();
    "top_model_released_write_victim": test_model_released_write_victim();
    "top_model_fill_outside_mask":     test_model_fill_outside_mask();
    "top_model_victim_copy_record":    test_model_victim_copy_record();
    "top_model_fill_pick_same_cycle":  test_model_fill_pick_same_cycle();
    "top_model_wbb_b_after_compare":   test_model_wbb_b_after_compare();
    "top_part_full":                   test_part_full();
    "top_ecc":                         test_ecc();
    "top_apb_regs":                    test_apb_regs();
    "top_reset_traffic":               test_reset_traffic();
    "top_reset_first_access":          test_reset_first_access();
    "top_hit_latency":                 test_hit_latency();
    "top_latency_class":               test_latency_class();
    "top_hit_throughput":              test_hit_throughput();
    "top_miss_stride":                 test_miss_stride();
    "top_min_entry":                   test_min_entry();
    "top_min_entry_stress":            test_min_entry();
    "top_wbb_stress":                  test_wbb_stress();
    default:                           run_checks_test(name);
  endcase
endtask
