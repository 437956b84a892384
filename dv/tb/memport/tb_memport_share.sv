// =============================================================================
// tb_memport_share.sv : memory port regulator testbench
// =============================================================================

`include "hw_l2_defs.vh"

module tb_memport_share #(
    parameter int NUM_BANKS      = 4,
    parameter int MSHRS_PER_BANK = 16,
    parameter int WBB_ENTRIES    = 16,
    parameter int NUM_PARTITIONS = 64,
    parameter int ADDR_WIDTH     = 40
);

  import hw_l2_ddr_pkg::*;
  import hw_l2_ref_shares_pkg::*;

  localparam int LINE_W = ADDR_WIDTH - 6;
  localparam int BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int PART_W = `HW_L2_PART_W;
  localparam int MSHR_W = `HW_L2_M_INDEX_W;
  localparam int WBB_W = `HW_L2_M_INDEX_W;
  localparam int ID_W = `HW_L2_M_ID_W;
  localparam int MSHRS = NUM_BANKS * MSHRS_PER_BANK;
  localparam int ENTRIES = NUM_BANKS * WBB_ENTRIES;
  localparam int DATA_W = `HW_L2_M_DATA_W;
  localparam int STRB_W = `HW_L2_M_STRB_W;
  localparam int ROW_W = `HW_L2_S_DATA_W;
  localparam int ROW_STRB_W = `HW_L2_S_STRB_W;
  localparam int WINDOW = 8192;
  localparam longint LINE_EIGHTHS = 512;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  `include "tb_memport_dut.svh"


  // ===========================================================================
  // Results
  // ===========================================================================
  int unsigned checks_passed;
  int unsigned checks_failed;
  longint      cycle;

  function automatic void fail(input string message);
    checks_failed++;
    $error("tb_memport_share: cycle %0d: %s", cycle, message);
    if (checks_failed >= 100) $fatal(1, "tb_memport_share: too many failures");
  endfunction

  function automatic void check(input bit condition, input string message);
    if (condition) checks_passed++;
    else fail(message);
  endfunction

  // ===========================================================================
  // Settings
  // ===========================================================================
  int unsigned bw_min        [NUM_PARTITIONS];
  int unsigned bw_max        [NUM_PARTITIONS];
  int unsigned burst;
  bit          active        [NUM_PARTITIONS];
  bit          force_all     [NUM_PARTITIONS];
  int unsigned write_percent;
  int          partition_write_percent[NUM_PARTITIONS];
  longint      aw_lines = 0;

  always_comb begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      cfg_bw_min[p*9+:9] = 9'(bw_min[p]);
      cfg_bw_max[p*9+:9] = 9'(bw_max[p]);
    end
    cfg_burst = 8'(burst);
  end

  // ===========================================================================
  // Miss-side model
  // ===========================================================================
  // Every MSHR and WBB entry belongs to one partition and raises a new line as
  // soon as it is free while that partition is active, so an active partition
  // always has candidates. Lines carry their partition in bits 31:26.
  typedef enum int {
    SLOT_IDLE,
    SLOT_PENDING,
    SLOT_ISSUED
  } slot_e;

  typedef struct {
    int     entry;
    longint due;
  } wdat_t;

  slot_e                        rd_state       [    MSHRS];
  int                           rd_part        [    MSHRS];
  logic            [LINE_W-1:0] rd_line        [    MSHRS];
  longint                       rd_ready_at    [    MSHRS];
  slot_e                        wr_state       [  ENTRIES];
  int                           wr_part        [  ENTRIES];
  logic            [LINE_W-1:0] wr_line        [  ENTRIES];
  longint                       wr_ready_at    [  ENTRIES];
  bit                           wr_forced      [  ENTRIES];
  longint                       wr_forced_until[  ENTRIES];
  wdat_t                        wdat_queue     [NUM_BANKS] [$];
  longint unsigned              line_counter;

  function automatic logic [LINE_W-1:0] new_line(input int partition);
    line_counter++;
    return LINE_W'((64'(partition) << 26) | (line_counter & 64'h3FF_FFFF));
  endfunction

  function automatic int partition_of(input logic [ADDR_WIDTH-1:0] addr);
    return int'((64'(addr) >> 32) & 64'h3F);
  endfunction

  // A partition's own write percent, or the common one when it has none
  function automatic int unsigned writes_of(input int partition);
    return partition_write_percent[partition] >= 0 ?
        int'(partition_write_percent[partition]) : write_percent;
  endfunction

  function automatic void assign_partitions(ref int parts[$]);
    for (int i = 0; i < MSHRS; i++) rd_part[i] = parts[i%parts.size()];
    for (int i = 0; i < ENTRIES; i++) wr_part[i] = parts[(i+1)%parts.size()];
  endfunction

  // ===========================================================================
  // Reference maximum buckets
  // ===========================================================================
  // The maximum bucket refills by time alone, so it is tracked exactly from
  // the issues. An unforced issue must find tokens in it. The slack covers
  // the class taken from values one cycle old with a read and a write in one
  // cycle (three lines). A forced charge below the bottom is forgiven.
  longint          max_bucket  [NUM_PARTITIONS];
  longint          lowest      [NUM_PARTITIONS];
  longint unsigned forced_lines[NUM_PARTITIONS];
  longint unsigned issued_lines[NUM_PARTITIONS];

  // Depth B of the minimum bucket and of both bottoms, in eighths
  function automatic longint depth();
    return longint'(burst > 4 ? burst : 4) * LINE_EIGHTHS;
  endfunction

  function automatic void charge(input int partition, input bit forced, input string kind);
    longint slack;
    slack = 3 * LINE_EIGHTHS + longint'(bw_max[partition]);
    if (forced) forced_lines[partition]++;
    else if (max_bucket[partition] - LINE_EIGHTHS < -slack)
      fail($sformatf(
           "%s of partition %0d issued with %0d eighths in its maximum bucket",
           kind,
           partition,
           max_bucket[partition]
           ));
    max_bucket[partition] -= LINE_EIGHTHS;
    if (max_bucket[partition] < -depth()) max_bucket[partition] = -depth();
    if (max_bucket[partition] < lowest[partition]) lowest[partition] = max_bucket[partition];
    issued_lines[partition]++;
  endfunction

  // ===========================================================================
  // Windows at the DDR controller
  // ===========================================================================
  hw_l2_ref_shares share_model;

  always @(posedge clk) begin
    if (rst_n && share_model != null)
      share_model.cycle_tick(axi_arvalid && axi_arready, partition_of(axi_araddr),
                             axi_awvalid && axi_awready, partition_of(axi_awaddr));
  end

  // ===========================================================================
  // Model step
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (rd_state[i]) rd_state[i] = SLOT_IDLE;
      foreach (wr_state[i]) wr_state[i] = SLOT_IDLE;
      foreach (wdat_queue[b]) wdat_queue[b].delete();
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        max_bucket[p] = 0;
        lowest[p] = 0;
      end
      s_rd_pending <= '0;
      s_wr_pending <= '0;
      s_wr_forced  <= '0;
      s_wr_force   <= '0;
      s_wdat_valid <= '0;
    end else begin
      // Maximum refill of this cycle
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        max_bucket[p] += longint'(bw_max[p]);
        if (max_bucket[p] > depth()) max_bucket[p] = depth();
      end

      // Issues
      if (m_rd_issue_valid) begin
        int index;
        index = int'(m_rd_issue_bank) * MSHRS_PER_BANK + int'(m_rd_issue_mshr);
        check(rd_state[index] == SLOT_PENDING, $sformatf(
              "read of MSHR %0d issued while not pending", index));
        rd_state[index] = SLOT_ISSUED;
        charge(rd_part[index], 0, "read");
      end
      if (m_wr_issue_valid) begin
        int index;
        index = int'(m_wr_issue_bank) * WBB_ENTRIES + int'(m_wr_issue_entry);
        check(wr_state[index] == SLOT_PENDING, $sformatf(
              "write of entry %0d issued while not pending", index));
        wr_state[index] = SLOT_ISSUED;
        // A force seen by the pick pipeline may still issue a few cycles after
        // it is taken away
        charge(wr_part[index], cycle <= wr_forced_until[index], "write");
      end

      // Write data, fills and write responses
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (m_wdat_req_valid[b] && m_wdat_req_ready[b]) begin
          wdat_t item;
          item.entry = b * WBB_ENTRIES + int'(m_wdat_req_entry);
          item.due   = cycle + 2;
          wdat_queue[b].push_back(item);
        end
        if (m_fill_valid[b] && m_fill_beat) begin
          int index;
          index = b * MSHRS_PER_BANK + int'(m_fill_mshr);
          rd_state[index] = SLOT_IDLE;
          rd_ready_at[index] = cycle + 1 + $urandom % 4;
        end
        if (m_wr_done_valid[b]) begin
          int index;
          index = b * WBB_ENTRIES + int'(m_wr_done_entry);
          wr_state[index] = SLOT_IDLE;
          wr_ready_at[index] = cycle + 1 + $urandom % 4;
        end
      end

      // New candidates of the active partitions
      foreach (rd_state[i]) begin
        if (rd_state[i] == SLOT_IDLE && active[rd_part[i]] && cycle >= rd_ready_at[i] &&
            ($urandom % 100) >= writes_of(rd_part[i])) begin
          rd_state[i] = SLOT_PENDING;
          rd_line[i]  = new_line(rd_part[i]);
        end
      end
      foreach (wr_state[i]) begin
        if (wr_state[i] == SLOT_IDLE && active[wr_part[i]] && cycle >= wr_ready_at[i] &&
            ($urandom % 100) < writes_of(wr_part[i])) begin
          wr_state[i] = SLOT_PENDING;
          wr_line[i]  = new_line(wr_part[i]);
        end
        wr_forced[i] = force_all[wr_part[i]];
        if (wr_forced[i]) wr_forced_until[i] = cycle + 8;
      end

      // Registered outputs of the miss side
      for (int i = 0; i < MSHRS; i++) begin
        s_rd_pending[i] <= rd_state[i] == SLOT_PENDING;
        s_rd_partition[i*PART_W+:PART_W] <= PART_W'(rd_part[i]);
        s_rd_line[i*LINE_W+:LINE_W] <= rd_line[i];
      end
      for (int i = 0; i < ENTRIES; i++) begin
        s_wr_pending[i] <= wr_state[i] == SLOT_PENDING;
        s_wr_forced[i] <= wr_state[i] == SLOT_PENDING && wr_forced[i];
        s_wr_partition[i*PART_W+:PART_W] <= PART_W'(wr_part[i]);
        s_wr_charge[i*2+:2] <= 2'd0;
        s_wr_line[i*LINE_W+:LINE_W] <= wr_line[i];
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        s_wr_force[b] <= 1'b0;
        s_wr_force_entry[b*WBB_W+:WBB_W] <= '0;
        m_wdat_req_ready[b] <= 1'b1;
        if (wdat_queue[b].size() != 0 && wdat_queue[b][0].due <= cycle + 1) begin
          void'(wdat_queue[b].pop_front());
          s_wdat_valid[b] <= 1'b1;
          s_wdat_data[b*ROW_W+:ROW_W] <= '0;
          s_wdat_strb[b*ROW_STRB_W+:ROW_STRB_W] <= '1;
        end else begin
          s_wdat_valid[b] <= 1'b0;
        end
      end
    end
    cycle++;
  end

  // ===========================================================================
  // Window checks
  // ===========================================================================
  real worst;
  int  worst_partition;
  int  worst_window;

  // Every closed window from the first given, each backlogged partition
  // within 5% of the expected bytes and under its cap
  function automatic void check_windows(input int first, input int last, ref int parts[$]);
    for (int w = first; w <= last; w++) begin
      real guaranteed[SHARE_PARTITIONS];
      real expected  [SHARE_PARTITIONS];
      real cap       [SHARE_PARTITIONS];
      real total;
      total = real'(share_model.closed[w].total);
      share_model.expected_window(share_model.closed[w], WINDOW, guaranteed, expected, cap);
      foreach (parts[i]) begin
        int  p;
        real got;
        real error;
        p = parts[i];
        got = real'(share_model.closed[w].bytes[p]);
        error = expected[p] > 0.0 ? (got - expected[p]) / expected[p] : 1.0;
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
  endfunction

  task automatic wait_windows(input int count);
    while (share_model.closed.size() < count) @(posedge clk);
  endtask

  task automatic set_share(input int partition, input int unsigned minimum,
                           input int unsigned maximum);
    bw_min[partition] = minimum;
    bw_max[partition] = maximum;
    share_model.set_share(partition, minimum, maximum);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  // Backlogged partitions with reads and writes, from the given shares
  task automatic test_shares(input int unsigned interval, ref int parts[$],
                             input int unsigned minimum[8], input int unsigned maximum[8]);
    foreach (parts[i]) begin
      set_share(parts[i], minimum[i], maximum[i]);
      share_model.backlogged[parts[i]] = 1;
      active[parts[i]] = 1;
    end
    assign_partitions(parts);
    u_ddr.set_line_interval(interval);
    wait_cycles(2000);
    share_model.start();
    wait_windows(5);
    share_model.stop();
    check_windows(1, 4, parts);
  endtask

  // Partition A alone, then B joins at a window boundary. A's excess issues
  // must leave its minimum bucket alone, so both shares hold from the first
  // window after B starts.
  task automatic test_late_start();
    int parts[$];
    int both [$];
    parts = '{3, 9};
    both  = parts;
    set_share(3, 192, 256);
    set_share(9, 64, 256);
    assign_partitions(parts);
    u_ddr.set_line_interval(3);
    active[3] = 1;
    share_model.backlogged[3] = 1;
    wait_cycles(3 * WINDOW);
    active[9] = 1;
    share_model.backlogged[9] = 1;
    share_model.start();
    wait_windows(3);
    share_model.stop();
    check_windows(0, 2, both);
  endtask

  // Partition a at a small maximum share has every write forced for a while,
  // beside a backlogged partition b. The forced lines are issued and
  // charged, the debt stops at B, and a issues nothing unforced until its
  // maximum bucket has repaid it, which takes at most 512 x (B + 1) / MAX
  // cycles.
  task automatic test_forced_debt();
    int              parts         [$];
    longint          released;
    longint          resumed;
    longint          repay;
    longint unsigned forced_before;
    parts = '{5, 9};
    share_model.set_share(5, 16, 16);
    bw_min[5] = 16;
    bw_max[5] = 16;
    bw_min[9] = 128;
    bw_max[9] = 256;
    assign_partitions(parts);
    write_percent = 50;
    u_ddr.set_line_interval(2);
    active[5] = 1;
    active[9] = 1;
    wait_cycles(2000);
    forced_before = forced_lines[5];
    force_all[5]  = 1;
    wait_cycles(4000);
    force_all[5] = 0;
    released = cycle;
    check(forced_lines[5] - forced_before > 64, $sformatf(
          "only %0d forced lines of partition 5 were issued", forced_lines[5] - forced_before));

    // The debt is repaid by the refill, then a issues again
    repay   = (depth() + LINE_EIGHTHS) / longint'(bw_max[5]);
    resumed = -1;
    begin
      longint unsigned issued_before;
      wait_cycles(10);
      issued_before = issued_lines[5];
      while (cycle < released + repay + 200) begin
        @(posedge clk);
        if (issued_lines[5] != issued_before) begin
          resumed = cycle;
          break;
        end
      end
    end
    check(resumed >= 0, $sformatf(
          "partition 5 issued nothing within %0d cycles of the end of forcing", repay + 200));
    $display(
        "tb_memport_share: %0d forced lines, debt %0d bytes, first unforced issue %0d cycles after forcing, bound %0d",
        forced_lines[5] - forced_before, lowest[5] / 8, resumed - released, repay);
  endtask

  // An idle partition saves exactly the burst depth. It spends that at once
  // when it starts alone, then issues at its maximum share.
  task automatic test_burst_cap();
    int              parts       [$];
    longint unsigned start_lines;
    longint unsigned burst_lines;
    longint unsigned run_lines;
    longint unsigned expected;
    parts = '{7};
    burst = 6;
    bw_min[7] = 0;
    bw_max[7] = 32;
    assign_partitions(parts);
    wait_cycles(2000);
    start_lines = issued_lines[7];
    active[7]   = 1;
    wait_cycles(40);
    burst_lines = issued_lines[7] - start_lines;
    check(burst_lines >= longint'(burst) && burst_lines <= longint'(burst) + 6, $sformatf(
          "partition 7 issued %0d lines in the first 40 cycles, burst depth %0d", burst_lines, burst
          ));
    wait_cycles(20000 - 40);
    run_lines = issued_lines[7] - start_lines;
    expected  = longint'(burst) + 20000 * 32 / 512;
    check(run_lines + 4 >= expected && run_lines <= expected + 4, $sformatf(
          "partition 7 issued %0d lines in 20,000 cycles, expected %0d", run_lines, expected));
    $display("tb_memport_share: burst of %0d lines, %0d lines in 20,000 cycles", burst_lines,
             run_lines);
  endtask

  // Every closed window from the first given, each backlogged partition
  // between its guaranteed bytes g (5% short allowed) and its cap. This is
  // the check where some partitions have writes alone.
  function automatic void check_between(input int first, input int last, ref int parts[$]);
    for (int w = first; w <= last; w++) begin
      real guaranteed[SHARE_PARTITIONS];
      real expected  [SHARE_PARTITIONS];
      real cap       [SHARE_PARTITIONS];
      real total;
      total = real'(share_model.closed[w].total);
      share_model.expected_window(share_model.closed[w], WINDOW, guaranteed, expected, cap);
      foreach (parts[i]) begin
        int  p;
        real got;
        real short;
        p = parts[i];
        got = real'(share_model.closed[w].bytes[p]);
        short = guaranteed[p] > 0.0 ? (guaranteed[p] - got) / guaranteed[p] : 0.0;
        if (short > worst) begin
          worst = short;
          worst_partition = p;
          worst_window = w;
        end
        $display("tb_memport_share: window %0d partition %0d: %0d of %0d lines (%0.1f%%), g %0.0f",
                 w, p, share_model.closed[w].bytes[p] / 64, share_model.closed[w].total / 64,
                 100.0 * got / total, guaranteed[p] / 64.0);
        check(short <= 0.05, $sformatf(
              "window %0d partition %0d: %0d bytes, %0.1f%% below its guaranteed %0.0f",
              w,
              p,
              share_model.closed[w].bytes[p],
              100.0 * short,
              guaranteed[p]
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
  endfunction

  // G (partition 1, MIN 192) and X (partition 2, MIN 0), both at MAX 256, each
  // with its own write percent. A memory that takes AR and AW in one cycle
  // must still give G its guaranteed bytes.
  task automatic test_hold_split(input int unsigned interval, input int unsigned g_writes,
                                 input int unsigned x_writes);
    int parts[$];
    parts = '{1, 2};
    set_share(1, 192, 256);
    set_share(2, 0, 256);
    partition_write_percent[1] = int'(g_writes);
    partition_write_percent[2] = int'(x_writes);
    foreach (parts[i]) begin
      share_model.backlogged[parts[i]] = 1;
      active[parts[i]] = 1;
    end
    assign_partitions(parts);
    u_ddr.set_line_interval(interval);
    wait_cycles(2000);
    share_model.start();
    wait_windows(5);
    share_model.stop();
    if (g_writes == 100 || x_writes == 100) check_between(1, 4, parts);
    else check_windows(1, 4, parts);
  endtask

  // A (partition 1) with a minimum beside B (partition 2), each with its own
  // write percent, on a memory that takes AR first or draws AR or AW. Reads
  // return in 20 to 40 cycles, so that both partitions have a read candidate
  // in every cycle and section 8.6 is exact.
  task automatic test_order_split(input int unsigned interval, input int unsigned order,
                                  input int unsigned a_min, input int unsigned b_min,
                                  input int unsigned a_writes, input int unsigned b_writes);
    int parts[$];
    parts = '{1, 2};
    set_share(1, a_min, 256);
    set_share(2, b_min, 256);
    partition_write_percent[1] = int'(a_writes);
    partition_write_percent[2] = int'(b_writes);
    foreach (parts[i]) begin
      share_model.backlogged[parts[i]] = 1;
      active[parts[i]] = 1;
    end
    assign_partitions(parts);
    u_ddr.set_read_latency(20, 40, 0);
    u_ddr.address_order = order;
    u_ddr.set_line_interval(interval);
    wait_cycles(2000);
    share_model.start();
    wait_windows(5);
    share_model.stop();
    check_windows(1, 4, parts);
  endtask

  // The memory refuses AR for 400 cycles while G's guaranteed read waits in
  // ARVALID, and takes every AW. At most the one excess write of X already in
  // AWVALID may be taken, and X's writes resume once AR is free again.
  task automatic test_hold_ar_stall();
    int     parts[$];
    longint lines_before;
    longint stall_start;
    parts = '{1, 2};
    set_share(1, 192, 256);
    set_share(2, 0, 256);
    partition_write_percent[1] = 0;
    partition_write_percent[2] = 100;
    active[1] = 1;
    active[2] = 1;
    assign_partitions(parts);
    wait_cycles(3000);
    u_ddr.set_ready_percent(0, 100, 100);
    wait_cycles(2);
    while (!(u_dut.arvalid_reg && u_dut.ar_guaranteed_reg && !axi_arready)) @(posedge clk);

    stall_start  = cycle;
    lines_before = aw_lines;
    wait_cycles(400);
    $display("tb_memport_share: AR refused from cycle %0d, %0d writes taken in 400 cycles",
             stall_start, aw_lines - lines_before);
    check(aw_lines - lines_before <= 1, $sformatf(
          "%0d excess writes taken beside a refused guaranteed read", aw_lines - lines_before));

    u_ddr.set_ready_percent(90, 90, 90);
    wait_cycles(2000);
    lines_before = aw_lines;
    wait_cycles(2000);
    check(aw_lines - lines_before > 100, $sformatf(
          "only %0d writes taken in 2,000 cycles after the stall", aw_lines - lines_before));
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  string       test_name;
  int unsigned watchdog_cycles;

  initial begin
    int parts[$];
    int unsigned minimum[8];
    int unsigned maximum[8];
    checks_passed = 0;
    checks_failed = 0;
    cycle = 0;
    line_counter = 0;
    burst = 8;
    write_percent = 40;
    worst = 0.0;
    worst_partition = -1;
    worst_window = -1;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      bw_min[p] = 0;
      bw_max[p] = 256;
      active[p] = 0;
      force_all[p] = 0;
      issued_lines[p] = 0;
      forced_lines[p] = 0;
    end
    foreach (rd_ready_at[i]) rd_ready_at[i] = 0;
    foreach (wr_ready_at[i]) wr_ready_at[i] = 0;
    foreach (partition_write_percent[i]) partition_write_percent[i] = -1;
    foreach (wr_forced[i]) begin
      wr_forced[i] = 0;
      wr_forced_until[i] = -1;
    end
    share_model = new(WINDOW);
    if (!$value$plusargs("test=%s", test_name)) test_name = "memport_shares_rate2";
    u_ddr.set_read_latency(20, 120, 0);
    u_ddr.set_ready_percent(90, 90, 90);
    u_ddr.rgap_percent = 10;
    u_ddr.bgap_percent = 10;
    repeat (8) @(posedge clk);
    #1 rst_n = 1'b1;

    case (test_name)
      "memport_shares_rate2": begin
        parts   = '{1, 2, 3, 4};
        minimum = '{128, 64, 40, 24, 0, 0, 0, 0};
        maximum = '{128, 64, 40, 24, 0, 0, 0, 0};
        test_shares(2, parts, minimum, maximum);
      end
      "memport_shares_rate3": begin
        parts   = '{1, 2, 3, 4};
        minimum = '{96, 64, 32, 16, 0, 0, 0, 0};
        maximum = '{256, 128, 64, 48, 0, 0, 0, 0};
        test_shares(3, parts, minimum, maximum);
      end
      "memport_shares_rate5": begin
        parts = '{0, 1, 2, 3, 4, 5, 6, 7};
        minimum = '{56, 48, 40, 32, 24, 20, 18, 18};
        maximum = '{56, 48, 40, 32, 24, 20, 18, 18};
        burst = 2;
        share_model.burst_lines = 2;
        test_shares(5, parts, minimum, maximum);
      end
      "memport_hold_split": test_hold_split(2, 0, 100);
      "memport_hold_split3": test_hold_split(3, 0, 100);
      "memport_hold_split_rev": test_hold_split(2, 100, 0);
      "memport_hold_split_mixed": test_hold_split(2, 0, 50);
      "memport_hold_ar_stall": test_hold_ar_stall();
      "memport_split_replaced": test_order_split(3, ADDRESS_DRAWN, 192, 0, 50, 50);
      "memport_split_min1_drawn": test_order_split(2, ADDRESS_DRAWN, 192, 1, 0, 50);
      "memport_split_min1_ar_first": test_order_split(2, ADDRESS_AR_FIRST, 192, 1, 0, 50);
      "memport_late_start": test_late_start();
      "memport_forced_own": test_forced_debt();
      "memport_burst_cap": test_burst_cap();
      default: $fatal(1, "tb_memport_share: unknown test %s", test_name);
    endcase

    foreach (active[p]) active[p] = 0;
    wait_cycles(3000);
    if (worst_partition >= 0)
      $display(
          "tb_memport_share: share worst window: %0.1f%% (partition %0d, window %0d)",
          100.0 * worst,
          worst_partition,
          worst_window
      );
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $finish;
  end

  initial begin
    watchdog_cycles = 200000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "tb_memport_share: watchdog, test still running after %0d cycles", watchdog_cycles);
  end

  // Writes taken by the memory
  always @(posedge clk) begin
    if (rst_n && axi_awvalid && axi_awready) aw_lines++;
  end

endmodule
