// =============================================================================
// tb_top_tests_share_wb.svh : two-partition shares over partial-write misses
// =============================================================================

localparam logic [15:0] REG_COUNTER_BASE = 16'h2000;
localparam logic [15:0] REG_COUNTER_STRIDE = 16'h0010;
localparam logic [15:0] COUNTER_OCCUPANCY = 16'h0000;
localparam logic [15:0] COUNTER_MEM_BYTES = 16'h000C;
localparam logic [63:0] WRITE_BACK_STROBES = 64'h00FF_FF00_00FF_FF00;
localparam int WRITE_BACK_SETS = 8;
localparam int WRITE_BACK_IDS = 128;
localparam int PARTITION_TAG_SHIFT = 32 - 6 - BANK_BITS - SET_BITS;

// =============================================================================
// Stimulus
// =============================================================================
bit write_back_feeding;
longint unsigned write_back_pushed[64];

function automatic logic [15:0] counter_reg(input int partition, input logic [15:0] offset);
  /*verilator no_inline_task*/
  return REG_COUNTER_BASE + REG_COUNTER_STRIDE * 16'(partition) + offset;
endfunction

// Line k of a partition, the bank turning fastest, then the set, then the
// tag. Bits 37:32 of the address hold the partition, as the share
// bookkeeping expects.
function automatic logic [63:0] write_back_line(input int partition, input int set_offset,
                                                input longint unsigned index);
  /*verilator no_inline_task*/
  int bank;
  int set;
  bank = int'(index % longint'(NUM_BANKS));
  set  = int'((index / longint'(NUM_BANKS)) % longint'(WRITE_BACK_SETS));
  set  = (set * (SETS_PER_BANK / WRITE_BACK_SETS) + set_offset) % SETS_PER_BANK;
  return line_addr(
      bank,
      set,
      (64'(partition) << PARTITION_TAG_SHIFT) | 64'(index / longint'(NUM_BANKS * WRITE_BACK_SETS))
  );
endfunction

// Six writes of the partition wait at AW. Every write is to a new line, so
// it misses, reads its line and evicts a line of its set.
task automatic feed_write_backs(input int core, input int partition, input int set_offset,
                                input int id_base, input longint unsigned first);
  /*verilator no_inline_task*/
  longint unsigned k;
  k = first;
  while (write_back_feeding) begin
    while (cores[core].directed.size() < 6) begin
      write_req(core, id_base + int'(k % WRITE_BACK_IDS), write_back_line(partition, set_offset, k),
                partition, WRITE_BACK_STROBES);
      write_back_pushed[partition]++;
      k++;
    end
    @(posedge clk);
  end
endtask

// Cycles in which the memory took lines against its address order
longint unsigned order_breaks;

always @(posedge clk) begin
  if (rst_n && u_ddr.address_order_reg != ADDRESS_BOTH) begin
    if (m_axi_arvalid && m_axi_arready && m_axi_awvalid && m_axi_awready) order_breaks++;
    if (u_ddr.address_order_reg == ADDRESS_AR_FIRST && m_axi_arvalid && m_axi_awvalid &&
        m_axi_awready)
      order_breaks++;
  end
end

// Memory lines of a partition's addresses seen at the memory port
function automatic longint unsigned lines_seen(input int partition);
  /*verilator no_inline_task*/
  return pool_mem_reads[partition] + pool_mem_writes[partition];
endfunction

// CNT_MEM_BYTES, checked against the lines of the partition's addresses
// seen just before and after the read. The counter may follow an issue by a
// cycle or two, so two lines of slack are allowed on either side.
task automatic read_mem_bytes(input int partition, input string label,
                              output longint unsigned bytes);
  /*verilator no_inline_task*/
  logic            [31:0] data;
  longint unsigned        seen_before;
  longint unsigned        seen_after;
  seen_before = lines_seen(partition);
  apb_read(counter_reg(partition, COUNTER_MEM_BYTES), data);
  seen_after = lines_seen(partition);
  bytes      = longint'(data);
  check(bytes + 2 * 64 >= 64 * seen_before && bytes <= 64 * (seen_after + 2), $sformatf(
        "%s: CNT_MEM_BYTES of partition %0d is %0d, memory port saw %0d to %0d lines",
        label,
        partition,
        bytes,
        seen_before,
        seen_after
        ));
endtask

// =============================================================================
// Two partitions whose misses all write back
// =============================================================================
// A (MIN 192) and B (MIN 64), both with MAX 256, write partial lines to new
// addresses. Each partition has its own half of the ways and its own eight
// sets of every bank, pre-filled with its own dirty lines, so every write
// misses, reads its line and evicts a dirty line that its address charges
// to the writer. Half the port's lines are therefore write-backs.
task automatic test_share_2p_write_backs();
  /*verilator no_inline_task*/
  int              partitions      [$];
  int unsigned     minimum         [2];
  int unsigned     windows;
  int unsigned     interval;
  int unsigned     latency;
  int unsigned     burst;
  int unsigned     fill_lines;
  longint unsigned reads_before    [2];
  longint unsigned writes_before   [2];
  longint unsigned counter         [2] [$];
  longint unsigned port_lines      [$];
  longint unsigned written         [$];
  real             counter_worst   [2];
  int              counter_window  [2];
  real             worst;
  int              worst_partition;
  int              worst_window;

  wait_init_done();
  partitions.push_back(2 % NUM_PARTITIONS);
  partitions.push_back(5 % NUM_PARTITIONS);
  minimum    = '{192, 64};
  windows    = plusarg_int("windows", 3);
  interval   = plusarg_int("interval", 3);
  latency    = plusarg_int("latency", 60);
  burst      = plusarg_int("burst", 8);
  fill_lines = NUM_BANKS * WRITE_BACK_SETS * (NUM_WAYS / 2);

  // Settings: halves of the ways, shares and request limits
  foreach (partitions[i]) begin
    int p;
    p = partitions[i];
    set_shadow(p, i == 0 ? ALL_WAYS >> (NUM_WAYS / 2) : ALL_WAYS << (NUM_WAYS / 2));
    apb_write(part_reg(p, PART_BW), (32'd256 << 16) | 32'(minimum[i]));
    apb_write(part_reg(p, PART_REQ_LIMIT), 32'd56);
    cores[i].max_outstanding = 64;
  end
  commit_masks();
  apb_write(REG_BURST, 32'(burst));

  // Pre-fill of every way of the sets with dirty lines
  quiet_ddr();
  foreach (partitions[i]) begin
    int p;
    logic [31:0] data;
    p = partitions[i];
    for (int k = 0; k < int'(fill_lines); k++) begin
      write_req(i, i * WRITE_BACK_IDS + k % WRITE_BACK_IDS, write_back_line(
                p, i * SETS_PER_BANK / (2 * WRITE_BACK_SETS), k), p, WRITE_BACK_STROBES);
    end
    drain(200000);
    apb_read(counter_reg(p, COUNTER_OCCUPANCY), data);
    check(data == 32'(fill_lines), $sformatf(
          "partition %0d holds %0d lines after the pre-fill, expected %0d", p, data, fill_lines));
    check(pool_mem_reads[p] == longint'(fill_lines) && pool_mem_writes[p] == 0, $sformatf(
          "pre-fill of partition %0d took %0d memory reads and %0d writes",
          p,
          pool_mem_reads[p],
          pool_mem_writes[p]
          ));
    reads_before[i]  = pool_mem_reads[p];
    writes_before[i] = pool_mem_writes[p];
  end

  // Memory: one line every interval cycles, a fixed latency
  u_ddr.set_line_interval(interval);
  u_ddr.set_read_latency(latency, latency, 0);
  u_ddr.write_latency_min = latency;
  u_ddr.write_latency_max = latency;

  write_back_feeding = 1;
  foreach (partitions[i]) begin
    fork
      automatic int core = i;
      feed_write_backs(core, partitions[core], core * SETS_PER_BANK / (2 * WRITE_BACK_SETS),
                       core * WRITE_BACK_IDS, 64'(fill_lines));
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
    while (share_model.closed.size() < w) @(posedge clk);
    written.push_back(pool_mem_writes[partitions[0]] + pool_mem_writes[partitions[1]]);
    port_lines.push_back(lines_seen(partitions[0]) + lines_seen(partitions[1]));
    foreach (partitions[i]) begin
      longint unsigned bytes;
      read_mem_bytes(partitions[i], $sformatf("window %0d boundary", w), bytes);
      counter[i].push_back(bytes);
    end
  end
  share_model.stop();

  // Charged bytes of each window against the rule, from D at the port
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
  foreach (partitions[i])
    check(counter_worst[i] >= 0.0 && counter_worst[i] <= 0.05, $sformatf(
          "partition %0d share MIN %0d: CNT_MEM_BYTES of window %0d is %0.1f%% from m/256 of D",
          partitions[i],
          minimum[i],
          counter_window[i],
          100.0 * counter_worst[i]
          ));

  // The same from the lines seen at the port, whose addresses name the charge
  judge_windows(partitions, 0, burst, "write-backs", worst, worst_partition, worst_window);
  $display(
      "tb_top: TARGET share worst window with write-backs: %0.1f%% (partition %0d, window %0d)",
      100.0 * worst, worst_partition, worst_window);
  foreach (partitions[i])
    check(share_fewest[partitions[i]] >= 8, $sformatf(
          "partition %0d had only %0d requests inside the block at one point",
          partitions[i],
          share_fewest[partitions[i]]
          ));

  // Quiet memory, then every write has one read and one write-back
  write_back_feeding = 0;
  wait_cycles(2);
  foreach (partitions[i]) write_back_pushed[partitions[i]] -= cores[i].directed.size();
  foreach (cores[c]) cores[c].directed.delete();
  u_ddr.set_line_interval(0);
  quiet_ddr();
  drain(400000);
  drain_memory();
  share_model = null;
  foreach (partitions[i]) begin
    logic            [31:0] data;
    int                     p;
    longint unsigned        writes;
    longint unsigned        reads;
    longint unsigned        write_backs;
    longint unsigned        seen;
    p           = partitions[i];
    writes      = write_back_pushed[p];
    reads       = pool_mem_reads[p] - reads_before[i];
    write_backs = pool_mem_writes[p] - writes_before[i];
    seen        = lines_seen(p);
    apb_read(counter_reg(p, COUNTER_MEM_BYTES), data);
    check(longint'(data) == 64 * seen, $sformatf(
          "partition %0d: CNT_MEM_BYTES %0d, memory port saw %0d lines", p, data, seen));
    check(reads == writes && write_backs == writes, $sformatf(
          "partition %0d: %0d writes took %0d memory reads and %0d write-backs",
          p,
          writes,
          reads,
          write_backs
          ));
    $display("tb_top: partition %0d: %0d partial writes, %0d memory reads and %0d write-backs", p,
             writes, reads, write_backs);
  end

  // Every written line read again through the scoreboard
  read_back(100000);
endtask

// =============================================================================
// Dispatch
// =============================================================================
function automatic bit is_write_back_share_test(input string name);
  /*verilator no_inline_task*/
  return name == "top_share_2p_write_backs";
endfunction

task automatic run_write_back_share_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "top_share_2p_write_backs": test_share_2p_write_backs();
    default:                    $fatal(1, "tb_top: unknown test %s", name);
  endcase
endtask
