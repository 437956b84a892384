// =============================================================================
// tb_ref_perf.sv : self-test of the LRU stacks and expected shares
// =============================================================================

module tb_ref_perf;

  import hw_l2_ref_lru_pkg::*;
  import hw_l2_ref_shares_pkg::*;

  int unsigned checks;
  int unsigned failures;

  function automatic void expect_true(input bit condition, input string what);
    if (condition) checks++;
    else begin
      failures++;
      $error("tb_ref_perf: %s", what);
    end
  endfunction

  function automatic bit near(input real value, input real target);
    return (value - target) < 0.5 && (target - value) < 0.5;
  endfunction

  // ===========================================================================
  // LRU stacks
  // ===========================================================================
  // Line address with the given global set and tag: one bank and 16 sets
  // keep the set in addr[9:6]
  function automatic logic [63:0] one_bank_addr(input int set, input int tag);
    return (64'(tag) << 10) | (64'(set) << 6);
  endfunction

  task automatic case_lru_positions();
    hw_l2_ref_lru model;
    int           tags  [8];
    model = new(1, 16, 4, 16);
    model.bind_group(1, 1, 5);

    // A B C A B D E A: hits at positions 2, 2 and 3
    tags = '{0, 1, 2, 0, 1, 3, 4, 0};
    foreach (tags[i]) model.observe(one_bank_addr(3, tags[i]), {2'd1, 6'd5});
    expect_true(model.accesses[1] == 8, "LRU: eight accesses counted");
    expect_true(model.hits[1][2] == 2 && model.hits[1][3] == 1 && model.hits[1][0] == 0, $sformatf(
                "LRU: hits at 0..3 are %0d %0d %0d %0d",
                model.hits[1][0],
                model.hits[1][1],
                model.hits[1][2],
                model.hits[1][3]
                ));
    expect_true(model.misses(1, 0) == 8 && model.misses(1, 3) == 6 && model.misses(1, 4) == 5,
                "LRU: misses at 0, 3 and 4 ways");

    // Another group, partition or a reset
    model.observe(one_bank_addr(3, 0), {2'd1, 6'd6});
    model.observe(one_bank_addr(3, 0), {2'd2, 6'd5});
    expect_true(model.accesses[1] == 8 && model.accesses[2] == 0,
                "LRU: requests of other groups or partitions not observed");
    model.bind_group(1, 1, 6);
    expect_true(model.accesses[1] == 0, "LRU: a new binding clears the counts");
    model.observe(one_bank_addr(3, 4), {2'd1, 6'd6});
    expect_true(model.hits[1][1] == 1, "LRU: a new binding keeps the stacks");
  endtask

  // Sampled sets of the address map: the first shadow sets of the table of
  // the default build (RATIO 128) and of the layout build (RATIO 16)
  task automatic case_lru_sampling();
    hw_l2_ref_lru full;
    hw_l2_ref_lru layout;
    int found[$];
    full   = new(4, 1024, 16, 32);
    layout = new(4, 64, 16, 16);
    for (int g = 0; g < 700; g++) if (full.sampled(g)) found.push_back(g);
    expect_true(
        found.size() >= 5 && found[0] == 0 && found[1] == 157 && found[2] == 314 &&
                found[3] == 471 && found[4] == 628,
        "sampling: default build sets 0, 157, 314, 471, 628");
    expect_true(full.sampled(3971), "sampling: default build set 3,971");
    found.delete();
    for (int g = 0; g < 256; g++) if (layout.sampled(g)) found.push_back(g);
    expect_true(
        found.size() == 16 && found[1] == 29 && found[2] == 42 && found[3] == 55 &&
                found[15] == 243,
        "sampling: layout build sets 0, 29, 42, 55 ... 243");
  endtask

  // ===========================================================================
  // Expected shares, the examples of the regulator's expected-share rule
  // ===========================================================================
  task automatic shares_case(input int unsigned count, input int unsigned minimum[3],
                             input int unsigned maximum[3], input real total, input real want[3],
                             input string what);
    hw_l2_ref_shares model;
    real guaranteed[SHARE_PARTITIONS];
    real bytes[SHARE_PARTITIONS];
    real cap[SHARE_PARTITIONS];
    model = new(8192);
    for (int i = 0; i < int'(count); i++) begin
      model.set_share(i, minimum[i], maximum[i]);
      model.backlogged[i] = 1;
    end
    model.expected(total, 0.0, 8192, guaranteed, bytes, cap);
    for (int i = 0; i < int'(count); i++)
      expect_true(near(bytes[i], want[i]), $sformatf(
                  "%s: partition %0d gets %0.1f bytes, expected %0.1f", what, i, bytes[i], want[i]
                  ));
  endtask

  task automatic case_shares();
    // One line every three cycles: 8,192 x 64 / 3 bytes
    real third;
    real half;
    third = 8192.0 * 64.0 / 3.0;
    half  = 8192.0 * 32.0;
    shares_case(2, '{192, 64, 0}, '{192, 64, 256}, third, '{third * 0.75, third * 0.25, 0.0},
                "minima summing to 256");
    shares_case(2, '{128, 64, 0}, '{128, 64, 256}, third, '{8192.0 * 13.3333333, 8192.0 * 8.0, 0.0},
                "idle third partition, caps not reached");
    shares_case(2, '{128, 64, 0}, '{128, 64, 256}, half * 0.75, '{8192.0 * 16.0, 8192.0 * 8.0, 0.0},
                "idle third partition, both caps bind");
    shares_case(3, '{192, 64, 64}, '{256, 256, 256}, half, '{half * 0.5, half * 0.25, half * 0.25},
                "minima summing above 256");
    shares_case(2, '{256, 128, 0}, '{256, 256, 256}, half, '{half * 0.5, half * 0.5, 0.0},
                "minima of 256 and 128");
    shares_case(2, '{64, 64, 0}, '{256, 64, 256}, half, '{8192.0 * 24.0, 8192.0 * 8.0, 0.0},
                "MIN below MAX with one partition idle");
  endtask

  // Windows close every 8,192 calls with the bytes of each partition
  task automatic case_windows();
    hw_l2_ref_shares model;
    model = new(8192);
    model.start();
    for (int c = 0; c < 3 * 8192; c++) model.cycle_tick(c % 2 == 0, 3, c % 3 == 0, 7);
    expect_true(model.closed.size() == 3, "windows: three closed");
    expect_true(
        model.closed[1].bytes[3] == 4096 * 64 && model.closed[0].total ==
                model.closed[0].bytes[3] + model.closed[0].bytes[7],
        "windows: bytes per partition");
  endtask

  initial begin
    checks   = 0;
    failures = 0;
    case_lru_positions();
    case_lru_sampling();
    case_shares();
    case_windows();
    $display("%0d passed, %0d failed", checks, failures);
    if (failures != 0) $fatal(1, "tb_ref_perf: %0d checks failed", failures);
    $finish;
  end

endmodule
