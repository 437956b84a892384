// =============================================================================
// tb_top_tests_share_min0.svh : shares beside a writer without a minimum
// =============================================================================

// =============================================================================
// Stimulus
// =============================================================================
bit drawn_feeding;
longint unsigned drawn_next[64];
longint unsigned drawn_reads[64];
longint unsigned drawn_writes[64];

// Line k of a partition at a bank and set drawn from the whole cache. The
// tag counts the lines of the partition, so every line is new.
function automatic logic [63:0] drawn_line(input int partition, input longint unsigned index);
  /*verilator no_inline_task*/
  int bank;
  int set;
  bank = int'($urandom % NUM_BANKS);
  set  = int'($urandom % SETS_PER_BANK);
  return line_addr(bank, set, (64'(partition) << PARTITION_TAG_SHIFT) | 64'(index));
endfunction

// Eight requests of the partition wait at the coherence unit. Writes are
// full lines.
task automatic feed_drawn_lines(input int core, input int partition, input int id_base,
                                input int unsigned write_pct);
  /*verilator no_inline_task*/
  longint unsigned k;
  k = drawn_next[partition];
  while (drawn_feeding) begin
    while (cores[core].directed.size() < 8) begin
      logic [63:0] addr;
      int          id;
      addr = drawn_line(partition, k);
      id   = id_base + int'(k % 128);
      if (($urandom % 100) < write_pct) begin
        write_req(core, id, addr, partition, '1);
        drawn_writes[partition]++;
      end else begin
        read_req(core, id, addr, partition);
        drawn_reads[partition]++;
      end
      k++;
      drawn_next[partition] = k;
    end
    @(posedge clk);
  end
endtask

// =============================================================================
// A reader with a minimum beside a writer without one
// =============================================================================
// G (MIN 192) reads new lines and X (MIN 0, bypass mode) reads or writes
// new lines, half each, both with MAX 256 and 56 request table entries. The
// memory takes one line per credit, gains a credit every two cycles and
// keeps two. It takes AR first, or picks AR or AW at random when both are
// valid. G is owed 75% of the lines and half the excess, so 87.5%, less
// half of X's own minimum when +writer_min= gives it one.
task automatic test_share_min0_writer(input bit drawn_order);
  /*verilator no_inline_task*/
  int                     partitions    [$];
  int unsigned            minimum       [2];
  string                  name          [2];
  int unsigned            windows;
  longint unsigned        counter       [2] [$];
  longint unsigned        port_lines    [$];
  real                    counter_worst [2];
  int                     counter_window[2];
  logic            [31:0] charged_end   [2];

  wait_init_done();
  partitions.push_back(3 % NUM_PARTITIONS);
  partitions.push_back(9 % NUM_PARTITIONS);
  minimum = '{plusarg_int("reader_min", 192), plusarg_int("writer_min", 0)};
  name    = '{"G", "X"};
  windows = plusarg_int("windows", 2);

  // Shares, request limits, X in bypass mode
  foreach (partitions[i]) begin
    int p;
    p = partitions[i];
    apb_write(part_reg(p, PART_BW), (32'd256 << 16) | 32'(minimum[i]));
    apb_write(part_reg(p, PART_REQ_LIMIT), 32'd56);
    cores[i].max_outstanding = 64;
    drawn_next[p]            = 0;
    drawn_reads[p]           = 0;
    drawn_writes[p]          = 0;
    pool_mem_reads[p]        = 0;
    pool_mem_writes[p]       = 0;
  end
  set_shadow(partitions[1], '0);
  commit_masks();

  // Memory: two lines of credit, fixed latency
  quiet_ddr();
  u_ddr.set_line_interval(2);
  u_ddr.line_credit_lines = plusarg_int("credit_lines", 2);
  u_ddr.address_order =
      plusarg_int("address_order", drawn_order ? ADDRESS_DRAWN : ADDRESS_AR_FIRST);
  u_ddr.set_read_latency(60, 60, 0);
  u_ddr.set_write_latency(plusarg_int("write_latency", 60), plusarg_int("write_latency", 60));

  order_breaks  = 0;
  drawn_feeding = 1;
  fork
    feed_drawn_lines(0, partitions[0], 0, 0);
    feed_drawn_lines(1, partitions[1], 128, 50);
  join_none

  // Windows from 2,000 cycles on, the counters read at each boundary
  wait_cycles(2000);
  share_model = new(8192);
  foreach (partitions[i]) begin
    share_model.set_share(partitions[i], minimum[i], 256);
    share_model.backlogged[partitions[i]] = 1;
  end
  foreach (share_fewest[p]) share_fewest[p] = 1 << 30;
  share_model.start();
  for (int w = 0; w <= int'(windows); w++) begin
    while (share_model.closed.size() < w) @(posedge clk);
    port_lines.push_back(lines_seen(partitions[0]) + lines_seen(partitions[1]));
    foreach (partitions[i]) begin
      longint unsigned bytes;
      read_mem_bytes(partitions[i], $sformatf("window %0d boundary", w), bytes);
      counter[i].push_back(bytes);
    end
  end
  share_model.stop();
  check(order_breaks == 0, $sformatf(
        "memory took lines against its address order in %0d cycles", order_breaks));

  // Charged lines of each window against the expected bytes, from D at the
  // port
  foreach (counter_worst[i]) counter_worst[i] = -1.0;
  for (int w = 0; w < int'(windows); w++) begin
    real             guaranteed[hw_l2_ref_shares_pkg::SHARE_PARTITIONS];
    real             expected  [hw_l2_ref_shares_pkg::SHARE_PARTITIONS];
    real             cap       [hw_l2_ref_shares_pkg::SHARE_PARTITIONS];
    longint unsigned lines;
    real             total;
    lines = port_lines[w+1] - port_lines[w];
    total = 64.0 * real'(lines);
    share_model.expected(total, 0.0, share_model.window_cycles, guaranteed, expected, cap);
    foreach (partitions[i]) begin
      longint unsigned charged;
      real             error;
      real             size;
      int              p;
      p       = partitions[i];
      charged = counter[i][w+1] - counter[i][w];
      error   = (real'(charged) - expected[p]) / expected[p];
      size    = error < 0.0 ? -error : error;
      if (size > counter_worst[i]) begin
        counter_worst[i]  = size;
        counter_window[i] = w;
      end
      $display(
          "tb_top: window %0d: %s (partition %0d, MIN %0d): %0d of %0d lines, %0.2f%% against %0.2f%% expected, %0.1f%% from expected",
          w, name[i], p, minimum[i], charged / 64, lines, 100.0 * real'(charged) / total,
          100.0 * expected[p] / total, 100.0 * error);
    end
  end
  $display(
      "tb_top: TARGET share worst window beside a writer without a minimum: G %0.1f%% (window %0d), X %0.1f%% (window %0d)",
      100.0 * counter_worst[0], counter_window[0], 100.0 * counter_worst[1], counter_window[1]);
  foreach (partitions[i])
    check(counter_worst[i] >= 0.0 && counter_worst[i] <= 0.05, $sformatf(
          "%s (partition %0d, MIN %0d): CNT_MEM_BYTES of window %0d is %0.1f%% from its expected bytes",
          name[i],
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
  drawn_feeding = 0;
  wait_cycles(2);
  foreach (partitions[i]) begin
    foreach (cores[i].directed[j]) begin
      if (cores[i].directed[j].write) drawn_writes[partitions[i]]--;
      else drawn_reads[partitions[i]]--;
    end
  end
  foreach (cores[c]) cores[c].directed.delete();
  u_ddr.set_line_interval(0);
  u_ddr.line_credit_lines = 1;
  u_ddr.address_order     = ADDRESS_BOTH;
  quiet_ddr();
  drain(400000);
  drain_memory();
  share_model = null;

  // Every request took one memory line of its own, charged to its partition
  foreach (partitions[i]) begin
    int p;
    p = partitions[i];
    apb_read(counter_reg(p, COUNTER_MEM_BYTES), charged_end[i]);
    check(longint'(charged_end[i]) == 64 * lines_seen(p), $sformatf(
          "partition %0d: CNT_MEM_BYTES %0d, memory port saw %0d lines",
          p,
          charged_end[i],
          lines_seen(
              p
          )
          ));
    check(pool_mem_reads[p] == drawn_reads[p] && pool_mem_writes[p] == drawn_writes[p], $sformatf(
          "partition %0d: %0d reads and %0d writes took %0d memory reads and %0d memory writes",
          p,
          drawn_reads[p],
          drawn_writes[p],
          pool_mem_reads[p],
          pool_mem_writes[p]
          ));
    check(drawn_next[p] <= (64'd1 << PARTITION_TAG_SHIFT), $sformatf(
          "partition %0d used %0d lines, more than its tags tell apart", p, drawn_next[p]));
    $display("tb_top: partition %0d: %0d reads, %0d full-line writes, %0d bytes charged", p,
             drawn_reads[p], drawn_writes[p], charged_end[i]);
  end

  // Every written line read again through the scoreboard
  read_back(100000);
endtask

// =============================================================================
// Dispatch
// =============================================================================
function automatic bit is_share_min0_test(input string name);
  /*verilator no_inline_task*/
  return name inside {"top_share_min0_writer", "top_share_min0_writer_random"};
endfunction

task automatic run_share_min0_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "top_share_min0_writer":        test_share_min0_writer(0);
    "top_share_min0_writer_random": test_share_min0_writer(1);
    default:                        $fatal(1, "tb_top: unknown test %s", name);
  endcase
endtask
