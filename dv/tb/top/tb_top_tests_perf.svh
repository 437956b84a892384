// =============================================================================
// tb_top_tests_perf.svh : share, monitor and loaded-latency tests of tb_top
// =============================================================================

localparam logic [15:0] REG_BURST = 16'h00C4;
localparam logic [15:0] REG_EPOCH_LENGTH = 16'h00C8;
localparam logic [15:0] REG_EPOCH_COUNT = 16'h00CC;
localparam logic [15:0] PART_BW = 16'h0014;
localparam logic [15:0] REG_MON_BASE = 16'h3000;
localparam logic [15:0] REG_MON_STRIDE = 16'h0100;
localparam logic [15:0] MON_CTRL = 16'h0000;
localparam logic [15:0] MON_ACCESSES = 16'h0004;
localparam logic [15:0] MON_ACCESSES_SNAP = 16'h0008;
localparam logic [15:0] MON_HITS = 16'h0040;
localparam logic [15:0] MON_HITS_SNAP = 16'h0080;
localparam int NUM_GROUPS = 4;
localparam int GLOBAL_SETS = NUM_BANKS * SETS_PER_BANK;
localparam int SAMPLE_RATIO = (GLOBAL_SETS / SAMPLED_SETS) < 1 ? 1 : GLOBAL_SETS / SAMPLED_SETS;

// =============================================================================
// Utilities
// =============================================================================
function automatic logic [15:0] mon_reg(input int group, input logic [15:0] offset);
  /*verilator no_inline_task*/
  return REG_MON_BASE + REG_MON_STRIDE * 16'(group) + offset;
endfunction

// Byte address of line j of a pattern laid over the global sets in order, so
// every set of the cache holds the same number of its lines
function automatic logic [63:0] spread_addr(input int partition, input longint unsigned index);
  /*verilator no_inline_task*/
  int global_index;
  global_index = int'(index % longint'(GLOBAL_SETS));
  return line_addr(
      global_index % NUM_BANKS,
      global_index / NUM_BANKS,
      part_tag(
          partition, int'(index / longint'(GLOBAL_SETS)))
  );
endfunction

// One request of a core with a fixed monitor group
task automatic group_req(input int core, input int id, input logic [63:0] addr, input int partition,
                         input int group, input bit write);
  /*verilator no_inline_task*/
  hw_l2_axi_txn txn;
  txn = make_txn(write, id, addr, partition, random_line(), '1);
  txn.user[7:6] = 2'(group);
  cores[core].directed.push_back(txn);
  issued++;
endtask

task automatic wait_queue_below(input int core, input int unsigned depth);
  /*verilator no_inline_task*/
  while (cores[core].directed.size() >= depth) @(posedge clk);
endtask

// =============================================================================
// Monitor curves
// =============================================================================
// Each group is bound to its own partition and fed by its own core, one
// request at a time in order, so the monitor and the full-cache stacks see
// the same per-set sequence.
hw_l2_ref_lru_pkg::hw_l2_ref_lru curve_model;

typedef enum int {
  CURVE_LOOP,
  CURVE_ZIPF,
  CURVE_STREAM
} curve_pattern_e;

// Loop of k lines per set over every set, passes times
task automatic curve_loop(input int core, input int partition, input int group,
                          input int unsigned lines_per_set, input int unsigned passes);
  /*verilator no_inline_task*/
  longint unsigned total;
  total = longint'(lines_per_set) * longint'(GLOBAL_SETS);
  for (int unsigned pass = 0; pass < passes; pass++) begin
    for (longint unsigned j = 0; j < total; j++) begin
      wait_queue_below(core, 16);
      group_req(core, core * 16 + int'(j % 16), spread_addr(partition, j), partition, group, 0);
    end
  end
endtask

// Zipf reuse over ranks. Every sweep draws one rank and reads that line in
// every set, so every set sees the same rank sequence and set sampling holds
// its assumption of evenly spread accesses.
task automatic curve_zipf(input int core, input int partition, input int group,
                          input int unsigned ranks, input int unsigned sweeps);
  /*verilator no_inline_task*/
  cores[core].zipf_lines = ranks;
  for (int unsigned sweep = 0; sweep < sweeps; sweep++) begin
    int unsigned rank;
    rank = cores[core].zipf_rank();
    for (int g = 0; g < GLOBAL_SETS; g++) begin
      wait_queue_below(core, 16);
      group_req(core, core * 16 + g % 16, spread_addr(partition, longint'(rank) * GLOBAL_SETS + g),
                partition, group, 0);
    end
  end
endtask

// Stream of lines never used again, reads and full-line writes
task automatic curve_stream(input int core, input int partition, input int group,
                            input int unsigned lines_per_set, input int unsigned stride);
  /*verilator no_inline_task*/
  longint unsigned total;
  total = longint'(lines_per_set) * longint'(GLOBAL_SETS);
  for (longint unsigned j = 0; j < total; j++) begin
    wait_queue_below(core, 16);
    group_req(core, core * 16 + int'(j % 16), spread_addr(
              partition, 64'(1024) * GLOBAL_SETS + j * longint'(stride)), partition, group,
              j % 8 == 7);
  end
endtask

// End the epoch now and read every group's snapshot as software would. The
// timer is set long again at once, so the snapshot is not replaced before it
// is read.
task automatic read_snapshot(output longint unsigned accesses[NUM_GROUPS],
                             output longint unsigned hits[NUM_GROUPS][16]);
  /*verilator no_inline_task*/
  logic [31:0] count_before;
  logic [31:0] data;
  int unsigned polls;
  apb_read(REG_EPOCH_COUNT, count_before);
  apb_write(REG_EPOCH_LENGTH, 32'd256);
  polls = 0;
  do begin
    apb_read(REG_EPOCH_COUNT, data);
    polls++;
  end while (data == count_before && polls < 400);
  apb_write(REG_EPOCH_LENGTH, 32'h7FFF_FFFF);

  // The snapshot is copied up to 8 cycles after the epoch ends
  wait_cycles(10);
  check(data == count_before + 1, $sformatf(
        "EPOCH_COUNT went from %0d to %0d after an epoch length of 256", count_before, data));
  for (int g = 0; g < NUM_GROUPS; g++) begin
    apb_read(mon_reg(g, MON_ACCESSES_SNAP), data);
    accesses[g] = longint'(data);
    for (int k = 0; k < 16; k++) begin
      hits[g][k] = 0;
      if (k < NUM_WAYS) begin
        apb_read(mon_reg(g, MON_HITS_SNAP + 16'(4 * k)), data);
        hits[g][k] = longint'(data);
      end
    end
  end
endtask

task automatic test_monitor_curve(input curve_pattern_e pattern);
  /*verilator no_inline_task*/
  int              partition    [NUM_GROUPS];
  longint unsigned snap_accesses[NUM_GROUPS];
  longint unsigned snap_hits    [NUM_GROUPS] [16];
  real             worst;
  int              worst_group;
  int              worst_ways;
  int unsigned     compared     [NUM_GROUPS];

  wait_init_done();
  curve_model = new(NUM_BANKS, SETS_PER_BANK, NUM_WAYS, SAMPLED_SETS, ADDR_WIDTH);
  u_sb.model.lru = curve_model;
  u_ddr.set_read_latency(4, 20, 0);

  // One epoch covers the whole run
  apb_write(REG_EPOCH_LENGTH, 32'h7FFF_FFFF);
  for (int g = 0; g < NUM_GROUPS; g++) begin
    partition[g] = (3 + 5 * g) % NUM_PARTITIONS;
    apb_write(mon_reg(g, MON_CTRL), (32'(partition[g]) << 8) | 32'h1);
    curve_model.bind_group(g, 1, partition[g]);
    cores[g].max_outstanding = 16;
  end

  // Traffic, one core per group
  case (pattern)
    CURVE_LOOP: begin
      int unsigned passes;
      passes = plusarg_int("passes", 2);
      fork
        curve_loop(0, partition[0], 0, plusarg_int("loop0", 1), passes);
        curve_loop(1, partition[1], 1, plusarg_int("loop1", 2), passes);
        curve_loop(2, partition[2], 2, plusarg_int("loop2", 3), passes);
        curve_loop(3, partition[3], 3, plusarg_int("loop3", 5), passes);
      join
    end
    CURVE_ZIPF: begin
      fork
        curve_zipf(0, partition[0], 0, 20, plusarg_int("sweeps", 4));
        curve_zipf(1, partition[1], 1, 32, plusarg_int("sweeps", 4));
        curve_zipf(2, partition[2], 2, 12, plusarg_int("sweeps", 4));
        curve_zipf(3, partition[3], 3, 64, plusarg_int("sweeps", 4));
      join
    end
    default: begin
      int unsigned scale;
      scale = plusarg_int("stream_scale", 1);
      fork
        curve_stream(0, partition[0], 0, 2 * scale, 1);
        curve_stream(1, partition[1], 1, 2 * scale, 3);
        curve_stream(2, partition[2], 2, scale, 1);
        curve_stream(3, partition[3], 3, 3 * scale, 1);
      join
    end
  endcase
  drain(400000);

  // Live counters first, exact against the sampled-set stacks
  for (int g = 0; g < NUM_GROUPS; g++) begin
    logic [31:0] data;
    bit exact;
    apb_read(mon_reg(g, MON_ACCESSES), data);
    exact = longint'(data) == curve_model.sampled_accesses[g];
    for (int k = 0; k < NUM_WAYS; k++) begin
      apb_read(mon_reg(g, MON_HITS + 16'(4 * k)), data);
      exact &= longint'(data) == curve_model.sampled_hits[g][k];
    end
    check(exact, $sformatf(
          "group %0d live counters differ from the sampled-set stacks (accesses %0d, expected %0d)",
          g,
          data,
          curve_model.sampled_accesses[g]
          ));
  end
  read_snapshot(snap_accesses, snap_hits);

  // Exact on the sampled sets, then within 10% of the full-cache figure
  worst = -1.0;
  worst_group = -1;
  worst_ways = -1;
  for (int g = 0; g < NUM_GROUPS; g++) begin
    bit exact;
    exact = snap_accesses[g] == curve_model.sampled_accesses[g];
    for (int k = 0; k < NUM_WAYS; k++) exact &= snap_hits[g][k] == curve_model.sampled_hits[g][k];
    check(exact, $sformatf(
          "group %0d snapshot differs from the sampled-set stacks: accesses %0d, expected %0d",
          g,
          snap_accesses[g],
          curve_model.sampled_accesses[g]
          ));
    compared[g] = 0;
    for (int w = 1; w <= NUM_WAYS; w++) begin
      longint unsigned full;
      longint          scaled;
      real             error;
      full = curve_model.misses(g, w);
      if (full < 1000) continue;
      scaled = longint'(snap_accesses[g]);
      for (int k = 0; k < w; k++) scaled -= longint'(snap_hits[g][k]);
      scaled *= SAMPLE_RATIO;
      error = (real'(scaled) - real'(full)) / real'(full);
      if (error < 0.0) error = -error;
      compared[g]++;
      if (error > worst) begin
        worst = error;
        worst_group = g;
        worst_ways = w;
      end
      check(error <= 0.10, $sformatf(
            "group %0d at %0d ways: monitor curve %0d, full-cache misses %0d (%0.1f%%)",
            g,
            w,
            scaled,
            full,
            100.0 * error
            ));
    end
    check(compared[g] != 0, $sformatf("group %0d had no way count with 1,000 misses", g));
    $display(
        "tb_top: group %0d partition %0d: %0d accesses, %0d sampled, misses at 1 way %0d, at %0d ways %0d",
        g, partition[g], curve_model.accesses[g], curve_model.sampled_accesses[g],
        curve_model.misses(g, 1), NUM_WAYS, curve_model.misses(g, NUM_WAYS));
  end
  $display(
      "tb_top: TARGET monitor worst curve error: %0.1f%% (group %0d, %0d ways, 1 in %0d sampling)",
      100.0 * worst, worst_group, worst_ways, SAMPLE_RATIO);
  u_sb.model.lru = null;
  quiet_ddr();
endtask

// =============================================================================
// Memory bandwidth shares
// =============================================================================
// The share tests give every partition its own address range, bits 37:32 of
// the address, and disjoint masks, so a line's charged partition (its reader,
// or the partition whose fill evicted it) is read from its address.
hw_l2_ref_shares_pkg::hw_l2_ref_shares share_model;

function automatic int share_partition_of(input logic [63:0] addr);
  /*verilator no_inline_task*/
  return int'((addr >> 32) & 64'h3F);
endfunction

always @(posedge clk) begin
  if (rst_n && share_model != null)
    share_model.cycle_tick(m_axi_arvalid && m_axi_arready, share_partition_of(64'(m_axi_araddr)),
                           m_axi_awvalid && m_axi_awready, share_partition_of(64'(m_axi_awaddr)));
end

// Requests of each partition inside the block (accepted, not yet answered),
// and the fewest seen while the windows are measured. A partition that runs
// out of them was starved by the stimulus rather than by the regulator.
int share_inside [ 64];
int share_fewest [ 64];
int share_id_part[256] [$];
int share_aw_part[256] [$];

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (share_inside[p]) share_inside[p] = 0;
    foreach (share_id_part[i]) begin
      share_id_part[i].delete();
      share_aw_part[i].delete();
    end
  end else begin
    if (s_axi_arvalid && s_axi_arready) begin
      share_id_part[s_axi_arid].push_back(share_partition_of(64'(s_axi_araddr)));
      share_inside[share_partition_of(64'(s_axi_araddr))]++;
    end
    if (s_axi_awvalid && s_axi_awready) begin
      share_aw_part[s_axi_awid].push_back(share_partition_of(64'(s_axi_awaddr)));
      share_inside[share_partition_of(64'(s_axi_awaddr))]++;
    end
    if (s_axi_rvalid && s_axi_rready && s_axi_rlast && share_id_part[s_axi_rid].size() != 0)
      share_inside[share_id_part[s_axi_rid].pop_front()]--;
    if (s_axi_bvalid && s_axi_bready && share_aw_part[s_axi_bid].size() != 0)
      share_inside[share_aw_part[s_axi_bid].pop_front()]--;
    if (share_model != null && share_model.running)
      foreach (share_fewest[p])
      if (share_inside[p] < share_fewest[p]) share_fewest[p] = share_inside[p];
  end
end

// Misses of one partition on one core: reads, or partial writes whose dirty
// lines are written back when they are evicted
task automatic feed_share(input int core, input int partition, input int unsigned write_pct);
  /*verilator no_inline_task*/
  longint unsigned k;
  k = 0;
  while (feeding) begin
    while (cores[core].directed.size() < 32) begin
      logic [63:0] addr;
      addr = (64'(partition) << 32) | (k << 6);
      if (($urandom % 100) < write_pct)
        write_req(core, core * 16 + int'(k % 16), addr, partition, random_strobes());
      else read_req(core, core * 16 + int'(k % 16), addr, partition);
      k++;
    end
    @(posedge clk);
  end
endtask

// Request table entries of a partition: 10 to keep candidates waiting at
// the memory port, and a part of 48 more in proportion to its maximum share
// for the lines in flight. The limits add up to the table, so no partition
// can fill it and leave another without requests.
function automatic int unsigned share_limit(input int unsigned share, input int unsigned total,
                                            input int unsigned count);
  /*verilator no_inline_task*/
  return (REQ_ENTRIES - 48) / count + 48 * share / total;
endfunction

// Shares of the partitions are given as MIN and MAX in 1/256. Memory takes
// one line every interval cycles with random latency and backpressure.
task automatic run_shares(input int unsigned count, input int unsigned minimum[8],
                          input int unsigned maximum[8], input int unsigned interval,
                          input int unsigned write_pct, input int unsigned burst,
                          input int unsigned windows, input bit check_busy);
  /*verilator no_inline_task*/
  int              partition       [8];
  int unsigned     ways_each;
  int unsigned     max_total;
  real             worst;
  int              worst_partition;
  int              worst_window;
  longint unsigned start_beats;
  longint unsigned start_cycle;
  real             share_sum       [8];

  wait_init_done();
  burst       = plusarg_int("burst", burst);
  share_model = null;
  ways_each   = NUM_WAYS / count;
  max_total   = 0;
  for (int i = 0; i < int'(count); i++) max_total += maximum[i];

  // Settings: shares, request table limits, burst depth, disjoint masks. The
  // limits keep one partition from filling the request table, which would
  // leave another without requests and no longer backlogged.
  for (int i = 0; i < int'(count); i++) begin
    partition[i] = (2 + 3 * i) % NUM_PARTITIONS;
    apb_write(part_reg(partition[i], PART_BW), (32'(maximum[i]) << 16) | 32'(minimum[i]));
    apb_write(part_reg(partition[i], PART_REQ_LIMIT), 32'(share_limit(maximum[i], max_total, count
              )));
    set_shadow(partition[i], NUM_WAYS'(((1 << ways_each) - 1) << (i * ways_each)));
  end
  commit_masks();
  apb_write(REG_BURST, 32'(burst));

  // Memory: the line rate with random latency and some backpressure
  u_ddr.set_line_interval(interval);
  u_ddr.set_read_latency(plusarg_int("lat_min", 30), plusarg_int("lat_max", 120), 0);
  u_ddr.set_ready_percent(plusarg_int("ar_ready", 90), plusarg_int("aw_ready", 90), 90);
  u_ddr.rgap_percent = plusarg_int("r_gap", 10);
  u_ddr.bgap_percent = plusarg_int("b_gap", 10);
  u_ddr.write_latency_min = 10;
  u_ddr.write_latency_max = 60;

  share_model = new(8192);
  share_model.burst_lines = burst;
  foreach (share_fewest[p]) share_fewest[p] = 1 << 30;
  for (int i = 0; i < int'(count); i++) begin
    share_model.set_share(partition[i], minimum[i], maximum[i]);
    share_model.backlogged[partition[i]] = 1;
    cores[i].max_outstanding = 64;
    share_sum[i] = 0.0;
  end

  feeding = 1;
  for (int i = 0; i < int'(count); i++) begin
    fork
      automatic int core = i;
      feed_share(core, partition[core], write_pct);
    join_none
  end

  // One warm-up window, then the measured windows
  wait_cycles(1000);
  share_model.start();
  wait_cycles(8192);
  start_beats = r_beats + w_beats;
  start_cycle = cycle;
  while (share_model.closed.size() < windows + 1) @(posedge clk);
  share_model.stop();

  worst = -1.0;
  worst_partition = -1;
  worst_window = -1;
  for (int w = 1; w <= int'(windows); w++) begin
    real guaranteed[hw_l2_ref_shares_pkg::SHARE_PARTITIONS];
    real expected  [hw_l2_ref_shares_pkg::SHARE_PARTITIONS];
    real cap       [hw_l2_ref_shares_pkg::SHARE_PARTITIONS];
    real total;
    total = real'(share_model.closed[w].total);
    share_model.expected_window(share_model.closed[w], 8192, guaranteed, expected, cap);
    for (int i = 0; i < int'(count); i++) begin
      int  p;
      real got;
      real error;
      p   = partition[i];
      got = real'(share_model.closed[w].bytes[p]);
      share_sum[i] += got / total;
      error = expected[p] > 0.0 ? (got - expected[p]) / expected[p] : 1.0;
      $display(
          "tb_top: share window %0d partition %0d: %0d bytes, expected %0.0f (guaranteed %0.0f) of %0.0f",
          w, p, share_model.closed[w].bytes[p], expected[p], guaranteed[p], total);
      if (error < 0.0) error = -error;
      if (error > worst) begin
        worst = error;
        worst_partition = p;
        worst_window = w;
      end
      check(error <= 0.05, $sformatf(
            "window %0d partition %0d: %0d bytes, expected %0.0f of %0.0f (%0.1f%%)",
            w,
            p,
            share_model.closed[w].bytes[p],
            expected[p],
            total,
            100.0 * error
            ));
      check(got <= cap[p] + real'(((burst > 4 ? burst : 4) + 4) * 64), $sformatf(
            "window %0d partition %0d: %0d bytes, above its maximum of %0.0f",
            w,
            p,
            share_model.closed[w].bytes[p],
            cap[p]
            ));
    end
  end
  // Requests inside the block show the stimulus kept each partition busy
  for (int i = 0; i < int'(count); i++) begin
    $display(
        "tb_top: partition %0d share MIN %0d MAX %0d: %0.1f%% of the port bytes, at least %0d requests inside",
        partition[i], minimum[i], maximum[i], 100.0 * share_sum[i] / real'(windows),
        share_fewest[partition[i]]);
    check(share_fewest[partition[i]] >= 8, $sformatf(
          "partition %0d had only %0d requests inside the block at one point",
          partition[i],
          share_fewest[partition[i]]
          ));
  end
  $display("tb_top: TARGET share worst window: %0.1f%% (partition %0d, window %0d)", 100.0 * worst,
           worst_partition, worst_window);
  if (check_busy) begin
    real busy;
    busy = real'(r_beats + w_beats - start_beats) / real'(cycle - start_cycle);
    $display("tb_top: memory port %0.3f busy with one line every %0d cycles", busy, interval);
    check(busy >= 0.85 * 2.0 / real'(interval), $sformatf(
          "memory port %0.3f busy, memory accepts %0.3f", busy, 2.0 / real'(interval)));
  end

  feeding = 0;
  wait_cycles(2);
  foreach (cores[c]) cores[c].directed.delete();
  u_ddr.set_line_interval(0);
  quiet_ddr();
  drain(400000);
  share_model = null;
endtask

task automatic test_share(input string name);
  /*verilator no_inline_task*/
  int unsigned minimum [8];
  int unsigned maximum [8];
  int unsigned windows;
  windows = plusarg_int("windows", 4);
  case (name)
    // Design review row DR-12: both partitions stream misses
    "top_share_90_10": begin
      minimum = '{230, 26, 0, 0, 0, 0, 0, 0};
      maximum = '{230, 26, 256, 256, 256, 256, 256, 256};
      run_shares(2, minimum, maximum, 2, 0, 8, windows, 1);
    end
    "top_share_2p_rate3": begin
      minimum = '{192, 64, 0, 0, 0, 0, 0, 0};
      maximum = '{192, 64, 256, 256, 256, 256, 256, 256};
      run_shares(2, minimum, maximum, 3, 0, 8, windows, 0);
    end
    "top_share_2p_rate5_write": begin
      minimum = '{64, 32, 0, 0, 0, 0, 0, 0};
      maximum = '{256, 96, 256, 256, 256, 256, 256, 256};
      run_shares(2, minimum, maximum, 5, 60, 8, windows, 0);
    end
    "top_share_4p_rate2_write": begin
      minimum = '{112, 72, 48, 24, 0, 0, 0, 0};
      maximum = '{112, 72, 48, 24, 256, 256, 256, 256};
      run_shares(4, minimum, maximum, 2, 50, 8, windows, 0);
    end
    "top_share_4p_rate3_minmax": begin
      minimum = '{96, 64, 32, 16, 0, 0, 0, 0};
      maximum = '{256, 128, 64, 48, 256, 256, 256, 256};
      run_shares(4, minimum, maximum, 3, 0, 8, windows, 0);
    end
    "top_share_4p_rate5_mixed": begin
      minimum = '{128, 64, 40, 24, 0, 0, 0, 0};
      maximum = '{128, 64, 40, 24, 256, 256, 256, 256};
      run_shares(4, minimum, maximum, 5, 30, 2, windows, 0);
    end
    // Small shares at a slow memory get a burst depth of 2 lines, which keeps
    // the bucket swing of a window inside 5% of the smallest share
    "top_share_8p_rate2": begin
      minimum = '{56, 48, 40, 32, 24, 20, 18, 18};
      maximum = '{56, 48, 40, 32, 24, 20, 18, 18};
      run_shares(8, minimum, maximum, 2, 0, 2, windows, 0);
    end
    "top_share_8p_rate3_write": begin
      minimum = '{40, 40, 32, 32, 24, 24, 16, 16};
      maximum = '{96, 64, 64, 48, 48, 40, 32, 32};
      run_shares(8, minimum, maximum, 3, 50, 2, windows, 0);
    end
    default: begin
      minimum = '{48, 40, 32, 28, 28, 28, 26, 26};
      maximum = '{48, 40, 32, 28, 28, 28, 26, 26};
      run_shares(8, minimum, maximum, 5, 30, 2, windows, 0);
    end
  endcase
endtask

// =============================================================================
// Isolation with the regulator set to shares
// =============================================================================
// The measured partitions get small guaranteed shares below their caps and
// the saturating ones the rest, so the regulator holds lines of every
// partition back while the hit and miss sequences are compared.
task automatic iso_shares(input int a, input int b);
  /*verilator no_inline_task*/
  for (int p = 0; p < 8 && p < NUM_PARTITIONS; p++) begin
    if (p == a || p == b) apb_write(part_reg(p, PART_BW), (32'd64 << 16) | 32'd16);
    else apb_write(part_reg(p, PART_BW), (32'd96 << 16) | 32'd32);
  end
  apb_write(REG_BURST, 32'd2);
endtask

// =============================================================================
// Reserved-minimum bound under load
// =============================================================================
// Reads of one urgent partition by bank, with the cycle of their first R
// beat. The bound excludes a miss that an older urgent request of its bank
// may still have been ahead of at the bank input. That moment is not seen at
// the ports, so a request counts as possibly ahead until its first R beat,
// which holds more samples out than the rule does and never fewer.
int     urgent_partition = -1;
int     tenant_partition = -1;
int     tenant_peak;
longint urgent_accept         [  $];
int     urgent_bank           [  $];
longint urgent_first          [  $];
int     urgent_by_id          [256] [$];
bit     urgent_in_burst       [256];

always @(posedge clk) begin
  if (rst_n && tenant_partition >= 0)
    for (int b = 0; b < NUM_BANKS; b++)
    if (int'(reads_out[b][tenant_partition]) > tenant_peak)
      tenant_peak = int'(reads_out[b][tenant_partition]);
  if (rst_n && urgent_partition >= 0) begin
    if (s_axi_arvalid && s_axi_arready && int'(s_axi_aruser[5:0]) == urgent_partition) begin
      urgent_by_id[s_axi_arid].push_back(urgent_accept.size());
      urgent_accept.push_back(cycle);
      urgent_bank.push_back(bank_of(64'(s_axi_araddr)));
      urgent_first.push_back(-1);
    end
    if (s_axi_rvalid && s_axi_rready && urgent_by_id[s_axi_rid].size() != 0) begin
      if (!urgent_in_burst[s_axi_rid]) urgent_first[urgent_by_id[s_axi_rid][0]] = cycle;
      urgent_in_burst[s_axi_rid] = !s_axi_rlast;
      if (s_axi_rlast) void'(urgent_by_id[s_axi_rid].pop_front());
    end
  end
end

// Whether an urgent read of the bank accepted before the handshake may not
// yet have been taken two cycles before it
function automatic bit urgent_ahead(input int bank, input longint handshake);
  /*verilator no_inline_task*/
  for (int i = urgent_accept.size() - 1; i >= 0; i--) begin
    if (urgent_accept[i] < handshake - 400) break;
    if (urgent_bank[i] == bank && urgent_accept[i] < handshake &&
        (urgent_first[i] < 0 || urgent_first[i] > handshake - 2))
      return 1;
  end
  return 0;
endfunction

// Resident reads of the latency-class partition at a moderate rate
task automatic feed_latency_hits(input int core, input int partition, input logic [63:0] lines[$]);
  /*verilator no_inline_task*/
  int unsigned n;
  n = 0;
  while (feeding) begin
    if (cores[core].directed.size() < 2) begin
      read_req(core, core * 16 + int'(n % 16), lines[$urandom%lines.size()], partition);
      n++;
    end
    wait_cycles($urandom_range(60, 10));
  end
endtask

// Streaming misses of one partition, enough to hold every free MSHR
task automatic feed_tenant(input int core, input int partition);
  /*verilator no_inline_task*/
  longint unsigned k;
  k = 0;
  while (feeding) begin
    while (cores[core].directed.size() < 24) begin
      read_req(core, core * 16 + int'(k % 16), (64'd3 << 32) + k * 64'd64, partition);
      k++;
    end
    @(posedge clk);
  end
endtask

task automatic test_min_entry_loaded();
  /*verilator no_inline_task*/
  int                 p;
  int                 fast;
  int                 tenant;
  int                 worst;
  int unsigned        measured;
  int unsigned        excluded;
  int unsigned        samples;
  logic        [63:0] fast_lines[$];

  p      = 7 % NUM_PARTITIONS;
  fast   = 3;
  tenant = 1;
  wait_init_done();

  // The latency-class partition keeps way 0 and its lines resident
  set_ctrl(fast, 1, 0, 1);
  for (int q = 0; q < NUM_PARTITIONS; q++)
    set_shadow(q, q == fast ? way_bit(0) : ALL_WAYS & ~way_bit(0));
  commit_masks();
  set_mshr(p, 4, MSHRS_PER_BANK);
  set_mshr(tenant, 0, MSHRS_PER_BANK);

  // Odd sets for the latency-class lines, even sets for the measured misses
  for (int i = 0; i < 32; i++)
    fast_lines.push_back(line_addr(i % NUM_BANKS, (2 * i + 1) % SETS_PER_BANK, part_tag(fast, i)));
  foreach (fast_lines[i]) read_req(7, 112 + i % 16, fast_lines[i], fast);
  drain();

  // Partitions on cores 2 to 6 saturate the banks with hits, and the
  // streaming tenant on core 1 takes the MSHRs above the minima
  u_ddr.set_read_latency(40, 100, 0);
  for (int c = 2; c < 7; c++) begin
    cores[c].partitions.delete();
    cores[c].partitions.push_back((c + 8) % NUM_PARTITIONS);
    cores[c].rate_pct = 90;
    cores[c].read_pct = 60;
    cores[c].stream_weight = 0;
    cores[c].loop_lines = 64;
    cores[c].zipf_lines = 64;
    cores[c].enabled = 1;
  end
  urgent_partition = fast;
  tenant_partition = tenant;
  tenant_peak = 0;
  cores[1].max_outstanding = 64;
  cores[7].latency_class = 1;
  feeding = 1;
  fork
    feed_latency_hits(7, fast, fast_lines);
    feed_tenant(1, tenant);
  join_none
  wait_cycles(1000);

  // Sequential misses of p, one fresh even set each
  worst    = 0;
  measured = 0;
  excluded = 0;
  samples  = plusarg_int("samples", 300);
  for (int n = 0; n < int'(samples); n++) begin
    logic        [63:0] addr;
    int unsigned        count;
    longint             handshake;
    longint             handshake_cycle;
    int                 bank;
    int                 entry;
    bank  = n % NUM_BANKS;
    addr  = line_addr(bank, (2 * (n / NUM_BANKS)) % SETS_PER_BANK, part_tag(p, 2000 + n));
    count = handshakes_of(addr);
    read_req(0, n % 16, addr, p);
    wait_read_handshake(addr, count, handshake);
    handshake_cycle = cycle - longint'(($time - handshake) / CLOCK_PERIOD);
    wait_cycles(40);
    entry = entry_time(addr, p, handshake);
    if (urgent_ahead(bank, handshake_cycle)) begin
      excluded++;
      continue;
    end
    measured++;
    if (entry > worst || entry < 0) worst = entry < 0 ? 9999 : entry;
    check(entry >= 0 && entry <= 16, $sformatf(
          "miss within the reserved minimum under load entered an MSHR after %0d cycles (bank %0d)",
          entry,
          bank
          ));
  end
  feeding = 0;
  urgent_partition = -1;
  tenant_partition = -1;
  cores[1].max_outstanding = 16;
  cores[7].latency_class = 0;
  stop_traffic();
  drain(100000);
  check(tenant_peak >= MSHRS_PER_BANK - 6, $sformatf(
        "the streaming tenant held at most %0d memory reads in one bank", tenant_peak));
  check(measured >= samples / 2, $sformatf(
        "only %0d of %0d misses met the conditions of the bound", measured, samples));
  $display(
      "tb_top: TARGET reserved minimum under load: %0d samples (%0d held out), slowest MSHR entry %0d cycles (target 16), tenant up to %0d reads in a bank",
      measured, excluded, worst, tenant_peak);
  quiet_ddr();
endtask

// =============================================================================
// Dispatch
// =============================================================================
function automatic bit is_perf_test(input string name);
  /*verilator no_inline_task*/
  return name inside {"top_monitor_curve_loop", "top_monitor_curve_zipf", "top_monitor_curve_stream",
                      "top_min_entry_loaded", "top_share_90_10", "top_share_2p_rate3",
                      "top_share_2p_rate5_write", "top_share_4p_rate2_write",
                      "top_share_4p_rate3_minmax", "top_share_4p_rate5_mixed", "top_share_8p_rate2",
                      "top_share_8p_rate3_write", "top_share_8p_rate5_mixed"};
endfunction

task automatic run_perf_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "top_monitor_curve_loop": test_monitor_curve(CURVE_LOOP);
    "top_monitor_curve_zipf": test_monitor_curve(CURVE_ZIPF);
    "top_monitor_curve_stream": test_monitor_curve(CURVE_STREAM);
    "top_min_entry_loaded": test_min_entry_loaded();
    "top_share_90_10", "top_share_2p_rate3", "top_share_2p_rate5_write", "top_share_4p_rate2_write",
    "top_share_4p_rate3_minmax", "top_share_4p_rate5_mixed", "top_share_8p_rate2",
    "top_share_8p_rate3_write", "top_share_8p_rate5_mixed":
    test_share(name);
    default: $fatal(1, "tb_top: unknown test %s", name);
  endcase
endtask
