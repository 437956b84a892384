// =============================================================================
// tb_top_tests_share_wb2.svh : shared-set write-backs and one-bank hits
// =============================================================================

// =============================================================================
// Stimulus
// =============================================================================
// Line k of a partition in the eight sets of every bank that both
// partitions share, in one of three orders: the bank turning fastest, the
// set turning fastest, or bank and set drawn at random. The tag counts the
// lines of the partition, so every line is new. A set step of 1 gives eight
// neighbouring sets, the default spreads them over the bank.
localparam int ORDER_BANK_FIRST = 0;
localparam int ORDER_SET_FIRST = 1;
localparam int ORDER_DRAWN = 2;

function automatic logic [63:0] shared_line(input int partition, input int set_step,
                                            input int order, input longint unsigned index);
  /*verilator no_inline_task*/
  int bank;
  int set;
  case (order)
    ORDER_BANK_FIRST: begin
      bank = int'(index % longint'(NUM_BANKS));
      set  = int'((index / longint'(NUM_BANKS)) % longint'(WRITE_BACK_SETS));
    end
    ORDER_SET_FIRST: begin
      set  = int'(index % longint'(WRITE_BACK_SETS));
      bank = int'((index / longint'(WRITE_BACK_SETS)) % longint'(NUM_BANKS));
    end
    default: begin
      bank = int'($urandom % NUM_BANKS);
      set  = int'($urandom % WRITE_BACK_SETS);
    end
  endcase
  return line_addr(bank, (set * set_step) % SETS_PER_BANK,
                   (64'(partition) << PARTITION_TAG_SHIFT) | 64'(index));
endfunction

task automatic feed_shared_write_backs(input int core, input int partition, input int set_step,
                                       input int order, input int id_base);
  /*verilator no_inline_task*/
  longint unsigned k;
  k = 0;
  while (write_back_feeding) begin
    while (cores[core].directed.size() < 6) begin
      write_req(core, id_base + int'(k % WRITE_BACK_IDS), shared_line(partition, set_step, order, k),
                partition, WRITE_BACK_STROBES);
      write_back_pushed[partition]++;
      k++;
    end
    @(posedge clk);
  end
endtask

// The fill's requester is charged for its victim, whichever partition owns
// the victim's address, so only the sum of the two counters can be held to
// the lines seen at the port. Two lines of slack are allowed per counter.
task automatic read_charged_bytes(input int partitions[$], input string label,
                                  output longint unsigned bytes[2]);
  /*verilator no_inline_task*/
  logic            [31:0] data;
  longint unsigned        seen_before;
  longint unsigned        seen_after;
  longint unsigned        sum;
  seen_before = lines_seen(partitions[0]) + lines_seen(partitions[1]);
  sum = 0;
  foreach (bytes[i]) begin
    apb_read(counter_reg(partitions[i], COUNTER_MEM_BYTES), data);
    bytes[i] = longint'(data);
    sum += bytes[i];
  end
  seen_after = lines_seen(partitions[0]) + lines_seen(partitions[1]);
  check(sum + 4 * 64 >= 64 * seen_before && sum <= 64 * (seen_after + 4), $sformatf(
        "%s: CNT_MEM_BYTES of both partitions sum to %0d, memory port saw %0d to %0d lines",
        label,
        sum,
        seen_before,
        seen_after
        ));
endtask

// =============================================================================
// Two partitions writing back each other's lines
// =============================================================================
// A (MIN 192) and B (MIN 64), both with MAX 256, write partial lines to new
// addresses in the same eight sets of every bank, with the reset masks and
// from an empty cache. Bank and set are drawn for every write unless
// +order= says otherwise. Once the sets are full every write misses, reads
// its line and evicts a dirty line of either partition, so A's fills also
// force out B's entries and the other way round.
//
// The form beside a partition without a minimum puts A at partition 3 and B
// at partition 9 with MIN 0, on a memory that takes AR or AW at random when
// both are valid and answers writes 31 cycles after their last W beat. A is
// then owed 87.5% of the lines and B 12.5%.
task automatic test_share_2p_write_backs_shared(input bit beside_min0);
  /*verilator no_inline_task*/
  int              partitions      [$];
  int unsigned     minimum         [2];
  int unsigned     windows;
  int unsigned     interval;
  int unsigned     latency;
  int unsigned     burst;
  int              set_step;
  int              order;
  longint unsigned resident;
  longint unsigned counter         [2] [$];
  longint unsigned port_lines      [$];
  longint unsigned written         [$];
  real             counter_worst   [2];
  int              counter_window  [2];
  logic            [31:0] occupancy[2];
  logic            [31:0] charged_end[2];
  int unsigned     write_latency;
  int unsigned     order_of_address;

  wait_init_done();
  partitions.push_back((beside_min0 ? 3 : 2) % NUM_PARTITIONS);
  partitions.push_back((beside_min0 ? 9 : 5) % NUM_PARTITIONS);
  minimum  = '{192, plusarg_int("b_min", beside_min0 ? 0 : 64)};
  windows  = plusarg_int("windows", 3);
  interval = plusarg_int("interval", 3);
  latency  = plusarg_int("latency", 60);
  burst    = plusarg_int("burst", 8);
  write_latency    = plusarg_int("write_latency", beside_min0 ? 31 : latency);
  order_of_address = plusarg_int("address_order", beside_min0 ? ADDRESS_DRAWN : ADDRESS_BOTH);
  set_step = int'(plusarg_int("set_step", SETS_PER_BANK / WRITE_BACK_SETS));
  order    = int'(plusarg_int("order", ORDER_DRAWN));
  resident = longint'(NUM_BANKS * WRITE_BACK_SETS * NUM_WAYS);

  // Shares and request limits, masks left at reset
  foreach (partitions[i]) begin
    apb_write(part_reg(partitions[i], PART_BW), (32'd256 << 16) | 32'(minimum[i]));
    apb_write(part_reg(partitions[i], PART_REQ_LIMIT), 32'd56);
    cores[i].max_outstanding = 64;
    write_back_pushed[partitions[i]] = 0;
    pool_mem_reads[partitions[i]] = 0;
    pool_mem_writes[partitions[i]] = 0;
  end
  apb_write(REG_BURST, 32'(burst));

  // Memory: one line every interval cycles, a fixed latency
  quiet_ddr();
  u_ddr.set_line_interval(interval);
  u_ddr.set_read_latency(latency, latency, 0);
  u_ddr.set_write_latency(write_latency, write_latency);
  u_ddr.address_order = order_of_address;

  order_breaks       = 0;
  write_back_feeding = 1;
  foreach (partitions[i]) begin
    fork
      automatic int core = i;
      feed_shared_write_backs(core, partitions[core], set_step, order, core * WRITE_BACK_IDS);
    join_none
  end

  // Windows from 2,000 cycles on, the counters read at each boundary
  wait_cycles(2000);
  share_model = new(8192);
  share_model.burst_lines = burst;
  foreach (partitions[i]) begin
    share_model.set_share(partitions[i], minimum[i], 256);
    share_model.backlogged[partitions[i]] = 1;
  end
  foreach (share_fewest[p]) share_fewest[p] = 1 << 30;
  share_model.start();
  for (int w = 0; w <= int'(windows); w++) begin
    longint unsigned bytes[2];
    while (share_model.closed.size() < w) @(posedge clk);
    written.push_back(pool_mem_writes[partitions[0]] + pool_mem_writes[partitions[1]]);
    port_lines.push_back(lines_seen(partitions[0]) + lines_seen(partitions[1]));
    read_charged_bytes(partitions, $sformatf("window %0d boundary", w), bytes);
    foreach (bytes[i]) counter[i].push_back(bytes[i]);
  end
  share_model.stop();
  check(order_breaks == 0, $sformatf(
        "memory took lines against its address order in %0d cycles", order_breaks));

  // Charged bytes of each window against the expected bytes
  foreach (counter_worst[i]) counter_worst[i] = -1.0;
  for (int w = 0; w < int'(windows); w++) begin
    real             guaranteed[hw_l2_ref_shares_pkg::SHARE_PARTITIONS];
    real             expected  [hw_l2_ref_shares_pkg::SHARE_PARTITIONS];
    real             cap       [hw_l2_ref_shares_pkg::SHARE_PARTITIONS];
    longint unsigned charged   [                                     2];
    real             error     [                                     2];
    real             total;
    total = 64.0 * real'(port_lines[w+1] - port_lines[w]);
    share_model.expected(total, 0.0, share_model.window_cycles, guaranteed, expected, cap);
    foreach (partitions[i]) begin
      charged[i] = counter[i][w+1] - counter[i][w];
      error[i]   = (real'(charged[i]) - expected[partitions[i]]) / expected[partitions[i]];
      if ((error[i] < 0.0 ? -error[i] : error[i]) > counter_worst[i]) begin
        counter_worst[i]  = error[i] < 0.0 ? -error[i] : error[i];
        counter_window[i] = w;
      end
    end
    $display(
        "tb_top: window %0d: %0d lines at the port, %0d written; charged A %0d bytes (%0.2f%%, %0.1f%% from expected), B %0d bytes (%0.2f%%, %0.1f%% from expected); by address A %0.2f%% B %0.2f%%",
        w, port_lines[w+1] - port_lines[w], written[w+1] - written[w], charged[0],
        100.0 * real'(charged[0]) / total, 100.0 * error[0], charged[1],
        100.0 * real'(charged[1]) / total, 100.0 * error[1],
        100.0 * real'(share_model.closed[w].bytes[partitions[0]]) / real'(share_model.closed[w].total),
        100.0 * real'(share_model.closed[w].bytes[partitions[1]]) / real'(share_model.closed[w].total));
  end
  $display(
      "tb_top: TARGET share worst window with shared write-backs: A %0.1f%% (window %0d), B %0.1f%% (window %0d)",
      100.0 * counter_worst[0], counter_window[0], 100.0 * counter_worst[1], counter_window[1]);
  foreach (partitions[i])
    check(counter_worst[i] >= 0.0 && counter_worst[i] <= 0.05, $sformatf(
          "partition %0d share MIN %0d: CNT_MEM_BYTES of window %0d is %0.1f%% from its expected bytes",
          partitions[i],
          minimum[i],
          counter_window[i],
          100.0 * counter_worst[i]
          ));
  foreach (partitions[i])
    check(share_fewest[partitions[i]] >= 8, $sformatf(
          "partition %0d had only %0d requests inside the block at one point",
          partitions[i],
          share_fewest[partitions[i]]
          ));

  // Quiet memory, then drain
  write_back_feeding = 0;
  wait_cycles(2);
  foreach (partitions[i]) write_back_pushed[partitions[i]] -= cores[i].directed.size();
  foreach (cores[c]) cores[c].directed.delete();
  u_ddr.set_line_interval(0);
  u_ddr.address_order = ADDRESS_BOTH;
  quiet_ddr();
  drain(400000);
  drain_memory();
  share_model = null;

  // Every write took one read, and its line is either written back or
  // still resident and dirty. The shared sets end full.
  foreach (partitions[i]) begin
    int              p;
    longint unsigned writes;
    longint unsigned reads;
    longint unsigned write_backs;
    p           = partitions[i];
    writes      = write_back_pushed[p];
    reads       = pool_mem_reads[p];
    write_backs = pool_mem_writes[p];
    apb_read(counter_reg(p, COUNTER_OCCUPANCY), occupancy[i]);
    apb_read(counter_reg(p, COUNTER_MEM_BYTES), charged_end[i]);
    check(reads == writes, $sformatf(
          "partition %0d: %0d writes took %0d memory reads", p, writes, reads));
    check(write_backs + longint'(occupancy[i]) == writes, $sformatf(
          "partition %0d: %0d writes, %0d of its lines written back and %0d resident",
          p,
          writes,
          write_backs,
          occupancy[i]
          ));
    $display(
        "tb_top: partition %0d: %0d partial writes, %0d memory reads, %0d of its lines written back, %0d resident, %0d bytes charged",
        p, writes, reads, write_backs, occupancy[i], charged_end[i]);
  end
  check(longint'(occupancy[0]) + longint'(occupancy[1]) == resident, $sformatf(
        "the shared sets hold %0d lines, expected %0d", occupancy[0] + occupancy[1], resident));

  // A fill is charged its read and its victim, and only fills into empty
  // ways have no victim, so each partition is charged between two lines per
  // write less the lines resident and two lines per write.
  check(longint'(charged_end[0]) + longint'(charged_end[1]) ==
            64 * (lines_seen(partitions[0]) + lines_seen(partitions[1])), $sformatf(
        "CNT_MEM_BYTES of both partitions sum to %0d, memory port saw %0d lines",
        charged_end[0] + charged_end[1], lines_seen(partitions[0]) + lines_seen(partitions[1])));
  foreach (partitions[i]) begin
    longint unsigned reads;
    reads = pool_mem_reads[partitions[i]];
    check(longint'(charged_end[i]) <= 128 * reads &&
              longint'(charged_end[i]) + 64 * resident >= 128 * reads, $sformatf(
          "partition %0d: %0d bytes charged for %0d fills, %0d lines resident",
          partitions[i],
          charged_end[i],
          reads,
          resident
          ));
  end

  // Every written line read again through the scoreboard
  read_back(100000);
endtask

// =============================================================================
// Hits of eight weighted partitions at one bank
// =============================================================================
// Every partition has WEIGHT 1 and no reserved minimum, so all its lookups
// are in the weighted class and each take moves the pointer on by one.
// Partition p keeps to sets p, p + 8, and so on, so a set is next asked for
// eight takes later, after its window has closed.
logic [63:0] weighted_lines[8][$];

task automatic feed_weighted_hits();
  /*verilator no_inline_task*/
  int unsigned n;
  n = 0;
  while (feeding) begin
    foreach (cores[c]) begin
      while (cores[c].directed.size() < 24) begin
        read_req(c, c * 16 + n % 8, weighted_lines[c][$urandom%weighted_lines[c].size()], c);
        n++;
      end
    end
    @(posedge clk);
  end
endtask

task automatic test_hit_throughput_weighted_b1();
  /*verilator no_inline_task*/
  longint unsigned start_beats;
  longint unsigned start_reads;
  int unsigned     window;
  int unsigned     lines_each;
  real             rate;
  real             bound;

  wait_init_done();
  window     = plusarg_int("window", 20000);
  lines_each = NUM_WAYS * SETS_PER_BANK / (2 * NUM_CORES);
  bound      = 0.9;

  // WEIGHT 1, weighted class
  foreach (cores[c]) set_ctrl(c, 0, 0, 1);

  // Warm-up: every line read once
  foreach (cores[c]) begin
    weighted_lines[c].delete();
    for (int i = 0; i < int'(lines_each); i++)
      weighted_lines[c].push_back(line_addr(
                                  0, (c + NUM_CORES * (i / 2)) % SETS_PER_BANK, part_tag(c, i)));
  end
  foreach (cores[c])
    foreach (weighted_lines[c][i])
      read_req(c, c * 16 + i % 16, weighted_lines[c][i], c);
  drain();

  // Hits only, eight partitions backlogged
  foreach (cores[c]) cores[c].max_outstanding = 16;
  feeding = 1;
  fork
    feed_weighted_hits();
  join_none
  wait_cycles(1000);
  start_beats = s_r_beats;
  start_reads = total_reads;
  wait_cycles(window);
  rate = real'(s_r_beats - start_beats) / real'(window);
  check(total_reads == start_reads, $sformatf(
        "%0d memory reads while the hit lines were read", total_reads - start_reads));
  feeding = 0;
  wait_cycles(2);
  foreach (cores[c]) cores[c].directed.delete();
  drain();

  $display(
      "tb_top: TARGET one-bank weighted hit throughput: %0.3f lines per cycle over %0d cycles (bound %0.2f)",
      rate, window, bound);
  check(rate >= bound, $sformatf(
        "one-bank weighted hit throughput %0.3f lines per cycle, bound %0.2f", rate, bound));
endtask

// =============================================================================
// Dispatch
// =============================================================================
function automatic bit is_share_wb2_test(input string name);
  /*verilator no_inline_task*/
  return name inside {
    "top_share_2p_write_backs_shared",
    "top_share_min0_write_backs",
    "top_hit_throughput_weighted_b1"
  };
endfunction

task automatic run_share_wb2_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "top_share_2p_write_backs_shared": test_share_2p_write_backs_shared(0);
    "top_share_min0_write_backs":      test_share_2p_write_backs_shared(1);
    "top_hit_throughput_weighted_b1":  test_hit_throughput_weighted_b1();
    default:                           $fatal(1, "tb_top: unknown test %s", name);
  endcase
endtask
