// =============================================================================
// tb_top_tests_share.svh : many-tenant, join and owed-turn share tests
// =============================================================================

// =============================================================================
// Stimulus bookkeeping
// =============================================================================
// These tests write no request table limit. Each feeder holds its own
// partition to a number of requests between queueing and response, which
// keeps the table below the reserve so that s_axi_part_full stays clear.
longint unsigned pool_pushed     [ 64];
longint unsigned pool_accepted   [ 64];
longint unsigned pool_answered   [ 64];
int unsigned     pool_allowed    [ 64];
int unsigned     pool_write_pct  [ 64];
longint unsigned pool_next_line  [ 64];
longint unsigned pool_busy_cycles[ 64];
longint unsigned pool_mem_reads  [ 64];
longint unsigned pool_mem_writes [ 64];
longint unsigned pool_cycles;
int              pool_read_part  [256] [$];
int              pool_write_part [256] [$];
bit              pool_feeding;

function automatic longint unsigned pool_outstanding(input int partition);
  /*verilator no_inline_task*/
  return pool_pushed[partition] - pool_answered[partition];
endfunction

function automatic void pool_clear();
  /*verilator no_inline_task*/
  foreach (pool_pushed[p]) begin
    pool_pushed[p]      = 0;
    pool_accepted[p]    = 0;
    pool_answered[p]    = 0;
    pool_allowed[p]     = 0;
    pool_write_pct[p]   = 0;
    pool_next_line[p]   = 0;
    pool_busy_cycles[p] = 0;
    pool_mem_reads[p]   = 0;
    pool_mem_writes[p]  = 0;
  end
  pool_cycles = 0;
endfunction

function automatic void pool_restart_busy();
  /*verilator no_inline_task*/
  foreach (pool_busy_cycles[p]) pool_busy_cycles[p] = 0;
  pool_cycles = 0;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (pool_read_part[i]) begin
      pool_read_part[i].delete();
      pool_write_part[i].delete();
    end
  end else begin
    if (s_axi_arvalid && s_axi_arready) begin
      pool_read_part[s_axi_arid].push_back(share_partition_of(64'(s_axi_araddr)));
      pool_accepted[share_partition_of(64'(s_axi_araddr))]++;
    end
    if (s_axi_awvalid && s_axi_awready) begin
      pool_write_part[s_axi_awid].push_back(share_partition_of(64'(s_axi_awaddr)));
      pool_accepted[share_partition_of(64'(s_axi_awaddr))]++;
    end
    if (m_axi_arvalid && m_axi_arready) pool_mem_reads[share_partition_of(64'(m_axi_araddr))]++;
    if (m_axi_awvalid && m_axi_awready) pool_mem_writes[share_partition_of(64'(m_axi_awaddr))]++;
    if (s_axi_rvalid && s_axi_rready && s_axi_rlast && pool_read_part[s_axi_rid].size() != 0)
      pool_answered[pool_read_part[s_axi_rid].pop_front()]++;
    if (s_axi_bvalid && s_axi_bready && pool_write_part[s_axi_bid].size() != 0)
      pool_answered[pool_write_part[s_axi_bid].pop_front()]++;

    // Cycles in which a partition has a request inside the block
    if (share_model != null && share_model.running) begin
      pool_cycles++;
      foreach (pool_busy_cycles[p]) if (pool_accepted[p] > pool_answered[p]) pool_busy_cycles[p]++;
    end
  end
end

// Misses of one partition to lines it never used, up to its allowance.
// Writes are full lines, so they take no memory read, and the share of
// writes can be changed while the feeder runs.
task automatic feed_pool(input int core, input int partition, input int id_base,
                         input int id_count);
  /*verilator no_inline_task*/
  while (pool_feeding) begin
    if (pool_outstanding(
            partition
        ) < longint'(pool_allowed[partition]) && cores[core].directed.size() < 32) begin
      logic            [63:0] addr;
      longint unsigned        k;
      k    = pool_next_line[partition];
      addr = (64'(partition) << 32) | (k << 6);
      if (($urandom % 100) < pool_write_pct[partition])
        write_req(core, id_base + int'(k % longint'(id_count)), addr, partition, '1);
      else read_req(core, id_base + int'(k % longint'(id_count)), addr, partition);
      pool_next_line[partition]++;
      pool_pushed[partition]++;
    end else begin
      @(posedge clk);
    end
  end
endtask

// Memory at one line every interval cycles, as in the other share tests
task automatic pool_ddr(input int unsigned interval);
  /*verilator no_inline_task*/
  u_ddr.set_line_interval(interval);
  u_ddr.set_read_latency(plusarg_int("lat_min", 30), plusarg_int("lat_max", 120), 0);
  u_ddr.set_ready_percent(plusarg_int("ar_ready", 90), plusarg_int("aw_ready", 90), 90);
  u_ddr.rgap_percent      = plusarg_int("r_gap", 10);
  u_ddr.bgap_percent      = plusarg_int("b_gap", 10);
  u_ddr.write_latency_min = 10;
  u_ddr.write_latency_max = 60;
endtask

task automatic pool_finish();
  /*verilator no_inline_task*/
  pool_feeding = 0;
  wait_cycles(2);
  foreach (cores[c]) cores[c].directed.delete();
  u_ddr.set_line_interval(0);
  quiet_ddr();
  drain(400000);
  share_model = null;
endtask

// =============================================================================
// Window judgement
// =============================================================================
// Every closed window from first on is compared with the model. One check
// per partition, on its worst window, keeps a broken design from flooding
// the log.
task automatic judge_windows(input int partitions[$], input int unsigned first,
                             input int unsigned burst, input string label, output real worst,
                             output int worst_partition, output int worst_window);
  /*verilator no_inline_task*/
  real         partition_worst [64];
  int          partition_window[64];
  longint      partition_got   [64];
  real         partition_expect[64];
  bit          over_cap        [64];
  int unsigned depth;

  depth = burst > 4 ? burst : 4;
  worst = -1.0;
  worst_partition = -1;
  worst_window = -1;
  foreach (partition_worst[p]) begin
    partition_worst[p] = -1.0;
    over_cap[p] = 0;
  end

  for (int w = int'(first); w < share_model.closed.size(); w++) begin
    real guaranteed[hw_l2_ref_shares_pkg::SHARE_PARTITIONS];
    real expected  [hw_l2_ref_shares_pkg::SHARE_PARTITIONS];
    real cap       [hw_l2_ref_shares_pkg::SHARE_PARTITIONS];
    share_model.expected_window(share_model.closed[w], share_model.window_cycles, guaranteed,
                                expected, cap);
    foreach (partitions[i]) begin
      int  p;
      real got;
      real error;
      p     = partitions[i];
      got   = real'(share_model.closed[w].bytes[p]);
      error = expected[p] > 0.0 ? (got - expected[p]) / expected[p] : 1.0;
      if (error < 0.0) error = -error;
      if (error > partition_worst[p]) begin
        partition_worst[p]  = error;
        partition_window[p] = w;
        partition_got[p]    = longint'(share_model.closed[w].bytes[p]);
        partition_expect[p] = expected[p];
      end
      if (got > cap[p] + real'((depth + 4) * 64)) over_cap[p] = 1;
      if (error > worst) begin
        worst           = error;
        worst_partition = p;
        worst_window    = w;
      end
    end
  end

  foreach (partitions[i]) begin
    int p;
    p = partitions[i];
    check(partition_worst[p] >= 0.0 && partition_worst[p] <= 0.05, $sformatf(
          "%s: partition %0d worst window %0d: %0d bytes, expected %0.0f (%0.1f%%)",
          label,
          p,
          partition_window[p],
          partition_got[p],
          partition_expect[p],
          100.0 * partition_worst[p]
          ));
    check(!over_cap[p], $sformatf("%s: partition %0d went above its maximum in a window", label, p
          ));
  end
endtask

function automatic real window_fraction(input int partition, input int unsigned first);
  /*verilator no_inline_task*/
  longint unsigned bytes;
  longint unsigned total;
  bytes = 0;
  total = 0;
  for (int w = int'(first); w < share_model.closed.size(); w++) begin
    bytes += share_model.closed[w].bytes[partition];
    total += share_model.closed[w].total;
  end
  return total == 0 ? 0.0 : real'(bytes) / real'(total);
endfunction

// =============================================================================
// Sixty-four partitions, one streaming tenant
// =============================================================================
// The tenant has half the port guaranteed and may take all of it, and every
// other partition has 2/256 with MIN equal to MAX. Memory runs at the
// nominal 32 bytes per cycle. The small partitions keep one miss each in
// the block, which at their share needs a turnaround under 256 cycles, so
// together with the tenant's 48 the request table never reaches its reserve.
task automatic test_share_64p_stream();
  /*verilator no_inline_task*/
  int              tenant;
  int              partitions         [$];
  int unsigned     burst;
  int unsigned     windows;
  int unsigned     tenant_min;
  int unsigned     small_share;
  real             worst;
  int              worst_partition;
  int              worst_window;
  real             small_low;
  real             small_high;
  real             busy_low;
  int              busy_low_partition;
  longint unsigned start_beats;
  longint unsigned start_cycle;

  wait_init_done();
  tenant      = 5 % NUM_PARTITIONS;
  burst       = plusarg_int("burst", 2);
  windows     = plusarg_int("windows", 4);
  tenant_min  = plusarg_int("tenant_min", 128);
  small_share = plusarg_int("small_share", 2);
  pool_clear();

  // Shares only
  share_model = new(8192);
  share_model.burst_lines = burst;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (p == tenant) begin
      apb_write(part_reg(p, PART_BW), (32'd256 << 16) | 32'(tenant_min));
      share_model.set_share(p, tenant_min, 256);
      pool_allowed[p] = 48;
    end else begin
      apb_write(part_reg(p, PART_BW), (32'(small_share) << 16) | 32'(small_share));
      share_model.set_share(p, small_share, small_share);
      pool_allowed[p] = 1;
    end
    share_model.backlogged[p] = 1;
    partitions.push_back(p);
  end
  apb_write(REG_BURST, 32'(burst));
  pool_ddr(2);

  // Core 0 streams for the tenant, cores 1 to 7 carry nine small partitions
  // each, every one on an ID of its own
  pool_feeding = 1;
  cores[0].max_outstanding = 64;
  fork
    feed_pool(0, tenant, 0, 16);
  join_none
  begin
    int slot;
    slot = 0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (p == tenant) continue;
      fork
        automatic int core = 1 + slot % 7;
        automatic int partition = p;
        automatic int id = core * 16 + slot / 7;
        feed_pool(core, partition, id, 1);
      join_none
      slot++;
    end
  end

  // One warm-up window, then the measured windows
  wait_cycles(1000);
  share_model.start();
  while (share_model.closed.size() < 1) @(posedge clk);
  start_beats = r_beats + w_beats;
  start_cycle = cycle;
  while (share_model.closed.size() < windows + 1) @(posedge clk);
  share_model.stop();

  judge_windows(partitions, 1, burst, "64 partitions", worst, worst_partition, worst_window);

  // Figures of the tenant and the spread of the small partitions
  small_low = 1.0;
  small_high = 0.0;
  busy_low = 1.0;
  busy_low_partition = -1;
  foreach (partitions[i]) begin
    real fraction;
    real busy;
    int  p;
    p = partitions[i];
    busy = real'(pool_busy_cycles[p]) / real'(pool_cycles);
    if (busy < busy_low) begin
      busy_low = busy;
      busy_low_partition = p;
    end
    if (p == tenant) continue;
    fraction = window_fraction(p, 1);
    if (fraction < small_low) small_low = fraction;
    if (fraction > small_high) small_high = fraction;
  end
  $display("tb_top: tenant %0d share MIN %0d MAX 256: %0.1f%% of the port bytes", tenant,
           tenant_min, 100.0 * window_fraction(tenant, 1));
  $display("tb_top: 63 partitions share MIN = MAX %0d: %0.2f%% to %0.2f%% of the port bytes each",
           small_share, 100.0 * small_low, 100.0 * small_high);
  $display(
      "tb_top: memory port %0.3f busy, every partition had a request inside in at least %0.1f%% of cycles (partition %0d)",
      real'(r_beats + w_beats - start_beats) / real'(cycle - start_cycle), 100.0 * busy_low,
      busy_low_partition);
  check(busy_low >= 0.9, $sformatf(
        "partition %0d had a request inside the block in only %0.1f%% of the measured cycles",
        busy_low_partition,
        100.0 * busy_low
        ));
  $display("tb_top: TARGET share worst window: %0.1f%% (partition %0d, window %0d)", 100.0 * worst,
           worst_partition, worst_window);
  pool_finish();
endtask

// =============================================================================
// Eight partitions, one alone and then joined
// =============================================================================
// The lone partition may take the whole port. It streams alone for one
// window, in which the port must stay 85% busy. The others then join, and
// the windows are measured again once the lone partition's surplus requests
// have left the request table.
task automatic test_share_8p_join();
  /*verilator no_inline_task*/
  int unsigned     minimum         [8];
  int unsigned     maximum         [8];
  int              partitions      [$];
  int              lone;
  int unsigned     burst;
  int unsigned     windows;
  int unsigned     lead;
  real             worst;
  int              worst_partition;
  int              worst_window;
  real             busy;
  longint unsigned start_beats;
  longint unsigned start_cycle;

  wait_init_done();
  minimum = '{64, 48, 40, 32, 24, 20, 16, 12};
  maximum = '{256, 48, 40, 32, 24, 20, 16, 12};
  burst   = plusarg_int("burst", 2);
  windows = plusarg_int("windows", 4);
  lead    = plusarg_int("join_lead", 1024);
  pool_clear();

  share_model = new(8192);
  share_model.burst_lines = burst;
  for (int i = 0; i < 8; i++) begin
    int p;
    p = (2 + 3 * i) % NUM_PARTITIONS;
    partitions.push_back(p);
    apb_write(part_reg(p, PART_BW), (32'(maximum[i]) << 16) | 32'(minimum[i]));
    share_model.set_share(p, minimum[i], maximum[i]);
    pool_allowed[p] = share_limit(minimum[i], 256, 8) - 2;
    cores[i].max_outstanding = 64;
  end
  lone = partitions[0];
  apb_write(REG_BURST, 32'(burst));
  pool_ddr(2);

  // The lone partition, with room for a full port's misses in flight
  pool_allowed[lone] = 64;
  pool_feeding = 1;
  fork
    feed_pool(0, lone, 0, 16);
  join_none
  wait_cycles(1000);
  share_model.backlogged[lone] = 1;
  share_model.start();
  start_beats = r_beats + w_beats;
  start_cycle = cycle;
  while (share_model.closed.size() < 1) @(posedge clk);
  busy = real'(r_beats + w_beats - start_beats) / real'(cycle - start_cycle);
  share_model.stop();
  $display("tb_top: partition %0d alone: memory port %0.3f busy, %0d of %0d bytes", lone, busy,
           share_model.closed[0].bytes[lone], share_model.closed[0].total);
  check(busy >= 0.85, $sformatf(
        "partition %0d alone kept the memory port only %0.3f busy", lone, busy));
  check(share_model.closed[0].bytes[lone] == share_model.closed[0].total,
        "another partition issued while the lone partition ran alone");

  // The others join
  pool_allowed[lone] = share_limit(minimum[0], 256, 8) - 2;
  for (int i = 1; i < 8; i++) begin
    fork
      automatic int core = i;
      feed_pool(core, partitions[core], core * 16, 16);
    join_none
  end
  wait_cycles(lead);
  foreach (partitions[i]) share_model.backlogged[partitions[i]] = 1;
  pool_restart_busy();
  share_model.start();
  while (share_model.closed.size() < windows) @(posedge clk);
  share_model.stop();

  judge_windows(partitions, 0, burst, "after the join", worst, worst_partition, worst_window);
  foreach (partitions[i])
    $display(
        "tb_top: partition %0d share MIN %0d MAX %0d: %0.1f%% of the port bytes, in the block %0.1f%% of cycles",
        partitions[i],
        minimum[i],
        maximum[i],
        100.0 * window_fraction(
            partitions[i], 0
        ),
        100.0 * real'(pool_busy_cycles[partitions[i]]) / real'(pool_cycles)
    );
  $display("tb_top: TARGET share worst window after the join: %0.1f%% (partition %0d, window %0d)",
           100.0 * worst, worst_partition, worst_window);
  pool_finish();
endtask

// =============================================================================
// Owed AR turns of a partition that only wrote
// =============================================================================
// Every partition keeps the reset shares (MIN 0, MAX 256), so every issue is
// excess and every write of the writer owes a turn on AR, up to the limit of
// 15. The writer is in bypass mode, so its full-line writes go straight to
// the WBB and its later reads install nothing. Eight partitions on a memory
// taking a line every five cycles give each about 180 lines a window, so the
// owed turns are worth about 8% of the writer's share.
task automatic test_share_owed_turns();
  /*verilator no_inline_task*/
  int              writer;
  int              partitions      [$];
  int unsigned     windows;
  int unsigned     lead;
  int unsigned     count;
  real             worst;
  int              worst_partition;
  int              worst_window;
  longint unsigned writes_alone;
  longint unsigned reads_alone;
  int unsigned     waited;

  wait_init_done();
  writer  = 2;
  count   = plusarg_int("partitions", 8);
  windows = plusarg_int("windows", 2);
  lead    = plusarg_int("read_lead", 64);
  pool_clear();
  set_mask_now(writer, '0);

  share_model = new(8192);
  share_model.burst_lines = 8;
  for (int i = 0; i < int'(count); i++) partitions.push_back(writer + 3 * i);
  foreach (partitions[i]) share_model.set_share(partitions[i], 0, 256);
  pool_ddr(5);

  // The writer on core 0, fifteen readers spread over cores 1 to 7
  pool_allowed[writer]     = 24;
  pool_write_pct[writer]   = 100;
  pool_feeding             = 1;
  cores[0].max_outstanding = 32;
  fork
    feed_pool(0, writer, 0, 16);
  join_none
  for (int i = 1; i < int'(count); i++) begin
    pool_allowed[partitions[i]] = count <= 8 ? 12 : 6;
    fork
      automatic int core = 1 + (i - 1) % 7;
      automatic int partition = partitions[i];
      automatic int id_count = count <= 8 ? 16 : 5;
      automatic int id = core * 16 + ((i - 1) / 7) * id_count;
      feed_pool(core, partition, id, id_count);
    join_none
  end

  // One window of writes alone
  wait_cycles(1000);
  share_model.start();
  while (share_model.closed.size() < 1) @(posedge clk);
  share_model.stop();
  writes_alone = pool_mem_writes[writer];
  reads_alone  = pool_mem_reads[writer];
  $display(
      "tb_top: writer %0d issued %0d lines on AW and %0d on AR while it only wrote (%0.1f%% of the port bytes)",
      writer, writes_alone, reads_alone, 100.0 * window_fraction(writer, 0));
  $display(
      "tb_top: CORNER writer owing 15 AR turns: %0d excess writes and %0d reads before it reads",
      writes_alone, reads_alone);
  check(writes_alone >= 15 && reads_alone == 0, $sformatf(
        "writer %0d issued %0d writes and %0d reads alone, so it does not owe 15 AR turns",
        writer,
        writes_alone,
        reads_alone
        ));

  // Its writes leave, then it reads like the others
  pool_allowed[writer] = 0;
  waited = 0;
  while ((pool_outstanding(
      writer
  ) != 0 || pool_mem_writes[writer] < pool_pushed[writer]) && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  check(waited < 20000, $sformatf(
        "writer %0d still had writes in the WBB after %0d cycles", writer, waited));
  $display("tb_top: writer %0d switches to reads at cycle %0d with %0d lines written", writer,
           cycle, pool_mem_writes[writer]);
  pool_write_pct[writer] = 0;
  pool_allowed[writer]   = 6;
  wait_cycles(lead);
  foreach (partitions[i]) share_model.backlogged[partitions[i]] = 1;
  pool_restart_busy();
  share_model.start();
  while (share_model.closed.size() < windows) @(posedge clk);
  share_model.stop();

  judge_windows(partitions, 0, 8, "reads after writes", worst, worst_partition, worst_window);
  $display(
      "tb_top: writer %0d: %0.2f%% of the port bytes in the first window, %0.2f%% in all, each partition expected %0.2f%%",
      writer,
      100.0 * real'(share_model.closed[0].bytes[writer]) / real'(share_model.closed[0].total),
      100.0 * window_fraction(writer, 0), 100.0 / real'(count));
  $display(
      "tb_top: TARGET share worst window after the writes: %0.1f%% (partition %0d, window %0d)",
      100.0 * worst, worst_partition, worst_window);
  pool_finish();
  set_mask_now(writer, ALL_WAYS);
endtask

// =============================================================================
// Dispatch
// =============================================================================
function automatic bit is_share_test(input string name);
  /*verilator no_inline_task*/
  return name inside {"top_share_64p_stream", "top_share_8p_join", "top_share_owed_turns"};
endfunction

task automatic run_share_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "top_share_64p_stream": test_share_64p_stream();
    "top_share_8p_join":    test_share_8p_join();
    "top_share_owed_turns": test_share_owed_turns();
    default:                $fatal(1, "tb_top: unknown test %s", name);
  endcase
endtask
