// =============================================================================
// tb_umon.sv : utility monitor testbench with an LRU stack model
// =============================================================================

`include "hw_l2_defs.vh"

module tb_umon #(
    parameter int NUM_BANKS      = 4,
    parameter int NUM_WAYS       = 16,
    parameter int SETS_PER_BANK  = 1024,
    parameter int NUM_PARTITIONS = 64,
    parameter int SAMPLED_SETS   = 32,
    parameter int ADDR_WIDTH     = 40
);

  // ===========================================================================
  // Widths and geometry
  // ===========================================================================
  localparam int LINE_W = ADDR_WIDTH - 6;
  localparam int BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;
  localparam int BANK_W = (NUM_BANKS > 1) ? BANK_BITS : 1;
  localparam int SET_W = $clog2(SETS_PER_BANK);
  localparam int TAG_W = LINE_W - BANK_BITS - SET_W;
  localparam int PART_W = `HW_L2_PART_W;
  localparam int GROUPS = `HW_L2_NUM_GROUPS;
  localparam int COUNT_W = 32;
  localparam int TOTAL_SETS = NUM_BANKS * SETS_PER_BANK;
  localparam int RATIO = (TOTAL_SETS > SAMPLED_SETS) ? TOTAL_SETS / SAMPLED_SETS : 1;
  localparam int SHADOW_SETS = TOTAL_SETS / RATIO;
  localparam longint MAX_COUNT = 64'hFFFF_FFFF;

  // Latency from an event to a read that includes it, by event kind
  localparam int MONITOR_LAG = 5;
  localparam int COUNT_LAG = 2;
  localparam int SNAP_LIMIT = 8;
  // Ways per bank driven by the occupancy stimulus, never more than a bank has
  localparam int OCC_POOL = (SETS_PER_BANK * NUM_WAYS < 48) ? SETS_PER_BANK * NUM_WAYS : 48;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                                s_mon_valid;
  logic [                         1:0] s_mon_group;
  logic [                  BANK_W-1:0] s_mon_bank;
  logic [                   SET_W-1:0] s_mon_set;
  logic [                   TAG_W-1:0] s_mon_tag;
  logic [               NUM_BANKS-1:0] s_occ_valid;
  logic [               NUM_BANKS-1:0] s_occ_old_valid;
  logic [        NUM_BANKS*PART_W-1:0] s_occ_old_owner;
  logic [               NUM_BANKS-1:0] s_occ_new_valid;
  logic [        NUM_BANKS*PART_W-1:0] s_occ_new_owner;
  logic [               NUM_BANKS-1:0] s_count_valid;
  logic [        NUM_BANKS*PART_W-1:0] s_count_partition;
  logic [               NUM_BANKS-1:0] s_count_miss;
  logic                                s_charge_rd_valid;
  logic [                  PART_W-1:0] s_charge_rd_partition;
  logic                                s_charge_wr_valid;
  logic [                  PART_W-1:0] s_charge_wr_partition;
  logic [           PART_W*GROUPS-1:0] cfg_group_partition;
  logic [                  GROUPS-1:0] cfg_group_enable;
  logic [                  GROUPS-1:0] s_group_clear;
  logic                                cfg_init_done;
  logic                                s_epoch_valid;
  wire                                 m_snap_valid;
  wire  [GROUPS*NUM_WAYS*COUNT_W-1:0] m_snap_hits;
  wire  [                  GROUPS-1:0] m_snap_enable;
  wire  [           GROUPS*PART_W-1:0] m_snap_partition;
  logic                                s_counter_rd_valid;
  logic [                        10:0] s_counter_rd_addr;
  wire  [                 COUNT_W-1:0] s_counter_rd_data;
  wire                                 m_umon_init_done;

  hw_l2_umon #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_WAYS      (NUM_WAYS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .SAMPLED_SETS  (SAMPLED_SETS),
      .ADDR_WIDTH    (ADDR_WIDTH)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_mon_valid          (s_mon_valid),
      .s_mon_group          (s_mon_group),
      .s_mon_bank           (s_mon_bank),
      .s_mon_set            (s_mon_set),
      .s_mon_tag            (s_mon_tag),
      .s_occ_valid          (s_occ_valid),
      .s_occ_old_valid      (s_occ_old_valid),
      .s_occ_old_owner      (s_occ_old_owner),
      .s_occ_new_valid      (s_occ_new_valid),
      .s_occ_new_owner      (s_occ_new_owner),
      .s_count_valid        (s_count_valid),
      .s_count_partition    (s_count_partition),
      .s_count_miss         (s_count_miss),
      .s_charge_rd_valid    (s_charge_rd_valid),
      .s_charge_rd_partition(s_charge_rd_partition),
      .s_charge_wr_valid    (s_charge_wr_valid),
      .s_charge_wr_partition(s_charge_wr_partition),
      .cfg_group_partition  (cfg_group_partition),
      .cfg_group_enable     (cfg_group_enable),
      .s_group_clear        (s_group_clear),
      .cfg_init_done        (cfg_init_done),
      .s_epoch_valid        (s_epoch_valid),
      .m_snap_valid         (m_snap_valid),
      .m_snap_hits          (m_snap_hits),
      .m_snap_enable        (m_snap_enable),
      .m_snap_partition     (m_snap_partition),
      .s_counter_rd_valid   (s_counter_rd_valid),
      .s_counter_rd_addr    (s_counter_rd_addr),
      .s_counter_rd_data    (s_counter_rd_data),
      .m_umon_init_done     (m_umon_init_done)
  );

  // ===========================================================================
  // Results
  // ===========================================================================
  int checks = 0;
  int failures = 0;
  int cycle = 0;
  int watchdog_limit = 400000;

  function automatic void check(input bit ok, input string text);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 30) $error("umon: %s (cycle %0d)", text, cycle);
    end
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // Sampled-set rule, written from the global set index arithmetic
  function automatic bit is_sampled(input int bank, input int set, output int global_set);
    global_set = set * NUM_BANKS + bank;
    return (global_set % RATIO) == (((global_set / RATIO) * 29) % RATIO);
  endfunction

  // Recency stack per group and global set, most recent first
  typedef longint unsigned tag_list_t[$];
  tag_list_t stacks[GROUPS][int];

  longint live_accesses[GROUPS];
  longint live_hits[GROUPS][NUM_WAYS];
  longint snap_accesses[GROUPS];
  longint snap_hits[GROUPS][NUM_WAYS];
  int     snap_partition[GROUPS];
  bit     snap_enable[GROUPS];

  // Partition counters, 32-bit wrapping except occupancy
  longint occupancy[NUM_PARTITIONS];
  longint part_accesses[NUM_PARTITIONS];
  longint part_misses[NUM_PARTITIONS];
  longint part_bytes[NUM_PARTITIONS];

  // Hit positions seen by the model, for coverage of the directed tests
  int     position_seen[NUM_WAYS];
  int     forwarded_pairs = 0;

  typedef struct {
    bit                      mon_valid;
    int                      group;
    int                      bank;
    int                      set;
    longint unsigned         tag;
    bit [GROUPS-1:0]         clear;
    bit                      epoch;
    bit                      init_done;
    int                      partition[GROUPS];
    bit                      enable[GROUPS];
  } monitor_event_t;

  typedef struct {
    bit [NUM_BANKS-1:0] valid;
    int                 partition[NUM_BANKS];
    bit [NUM_BANKS-1:0] miss;
    bit                 charge_rd;
    int                 charge_rd_partition;
    bit                 charge_wr;
    int                 charge_wr_partition;
  } count_event_t;

  monitor_event_t monitor_line[$];
  count_event_t   count_line[$];
  bit     [GROUPS-1:0] previous_clear;
  int     previous_partition[GROUPS];
  bit     previous_enable[GROUPS];
  bit     snap_expected;
  longint last_access_key = -1;

  function automatic void model_reset();
    for (int g = 0; g < GROUPS; g++) begin
      stacks[g].delete();
      live_accesses[g]      = 0;
      snap_accesses[g]      = 0;
      snap_partition[g]     = 0;
      snap_enable[g]        = 0;
      previous_partition[g] = 0;
      previous_enable[g]    = 0;
      for (int k = 0; k < NUM_WAYS; k++) begin
        live_hits[g][k] = 0;
        snap_hits[g][k] = 0;
      end
    end
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      occupancy[p]     = 0;
      part_accesses[p] = 0;
      part_misses[p]   = 0;
      part_bytes[p]    = 0;
    end
    monitor_line.delete();
    count_line.delete();
    previous_clear  = '0;
    last_access_key = -1;
  endfunction

  function automatic longint saturate(input longint value);
    return (value >= MAX_COUNT) ? MAX_COUNT : value + 1;
  endfunction

  // One cycle of the monitor feed, in the order access, epoch, clear
  function automatic void model_monitor(input monitor_event_t event_in);
    int global_set;
    int position;
    longint key;
    snap_expected = 0;

    if (event_in.mon_valid && event_in.init_done &&
        !event_in.clear[event_in.group] && !previous_clear[event_in.group] &&
        is_sampled(event_in.bank, event_in.set, global_set)) begin
      int g = event_in.group;
      if (!stacks[g].exists(global_set)) stacks[g][global_set] = {};
      key = longint'(g) * TOTAL_SETS + global_set;
      if (key == last_access_key) forwarded_pairs++;
      last_access_key = key;

      position = -1;
      for (int i = 0; i < stacks[g][global_set].size(); i++) begin
        if (stacks[g][global_set][i] == event_in.tag) position = i;
      end
      if (position >= 0) begin
        stacks[g][global_set].delete(position);
        live_hits[g][position] = saturate(live_hits[g][position]);
        position_seen[position]++;
      end
      stacks[g][global_set].push_front(event_in.tag);
      if (stacks[g][global_set].size() > NUM_WAYS) void'(stacks[g][global_set].pop_back());
      live_accesses[g] = saturate(live_accesses[g]);
    end else begin
      last_access_key = -1;
    end

    if (event_in.epoch) begin
      snap_expected = 1;
      for (int g = 0; g < GROUPS; g++) begin
        snap_accesses[g]  = live_accesses[g];
        snap_partition[g] = previous_partition[g];
        snap_enable[g]    = previous_enable[g];
        live_accesses[g]  = 0;
        for (int k = 0; k < NUM_WAYS; k++) begin
          snap_hits[g][k] = live_hits[g][k];
          live_hits[g][k] = 0;
        end
      end
    end

    for (int g = 0; g < GROUPS; g++) begin
      if (event_in.clear[g]) begin
        live_accesses[g] = 0;
        for (int k = 0; k < NUM_WAYS; k++) live_hits[g][k] = 0;
      end
      previous_partition[g] = event_in.partition[g];
      previous_enable[g]    = event_in.enable[g];
    end
    previous_clear = event_in.clear;
  endfunction

  function automatic void model_counts(input count_event_t event_in);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (event_in.valid[b]) begin
        part_accesses[event_in.partition[b]] = (part_accesses[event_in.partition[b]] + 1) % (64'd1 << 32);
        if (event_in.miss[b]) begin
          part_misses[event_in.partition[b]] = (part_misses[event_in.partition[b]] + 1) % (64'd1 << 32);
        end
      end
    end
    if (event_in.charge_rd) begin
      part_bytes[event_in.charge_rd_partition] = (part_bytes[event_in.charge_rd_partition] + 64) % (64'd1 << 32);
    end
    if (event_in.charge_wr) begin
      part_bytes[event_in.charge_wr_partition] = (part_bytes[event_in.charge_wr_partition] + 64) % (64'd1 << 32);
    end
  endfunction

  // A clear of this cycle or one still in the model's delay line empties the
  // live words of its group at once
  function automatic bit clear_pending(input int group);
    if (s_group_clear[group]) return 1;
    foreach (monitor_line[i]) if (monitor_line[i].clear[group]) return 1;
    return 0;
  endfunction

  // Expected value of one counter word
  function automatic longint expected_word(input logic [10:0] address);
    int partition;
    int group;
    int word;
    if (address[10:8] == 3'b000) begin
      partition = address[7:2];
      if (partition >= NUM_PARTITIONS) return 0;
      case (address[1:0])
        2'd0: return occupancy[partition];
        2'd1: return part_accesses[partition];
        2'd2: return part_misses[partition];
        default: return part_bytes[partition];
      endcase
    end
    if (address[10:8] == 3'b100) begin
      group = address[7:6];
      word  = address[5:0];
      if (clear_pending(group) && (word == 1 || (word >= 16 && word < 16 + NUM_WAYS))) return 0;
      if (word == 1) return live_accesses[group];
      if (word == 2) return snap_accesses[group];
      if (word >= 16 && word < 16 + NUM_WAYS) return live_hits[group][word-16];
      if (word >= 32 && word < 32 + NUM_WAYS) return snap_hits[group][word-32];
      return 0;
    end
    return 0;
  endfunction

  // ===========================================================================
  // Monitor of the DUT outputs against the model
  // ===========================================================================
  bit          request_pending = 0;
  logic [10:0] request_address;
  bit          read_pending = 0;
  logic [10:0] read_address;
  longint      read_expected;
  int          reads_checked = 0;
  int          snaps_checked = 0;
  int          epoch_age = -1;
  bit          in_reset = 0;

  always @(posedge clk) begin
    monitor_event_t mon_event;
    count_event_t   cnt_event;

    cycle++;
    if (cycle > watchdog_limit) $fatal(1, "umon: cycle watchdog expired at %0d", cycle);

    if (!rst_n) begin
      model_reset();
      request_pending = 0;
      read_pending    = 0;
      epoch_age    = -1;
      // Outputs are low from the first edge of a reset
      if (in_reset) begin
        check(!m_snap_valid, "snapshot valid during reset");
        check(!m_umon_init_done, "init done during reset");
      end
      in_reset = 1;
    end else begin
      in_reset = 0;
      // Read taken by umon in the previous cycle
      if (read_pending) begin
        check(s_counter_rd_data === read_expected[31:0],
              $sformatf("read 0x%03h: got 0x%08h, expected 0x%08h", read_address,
                        s_counter_rd_data, read_expected[31:0]));
        reads_checked++;
        read_pending = 0;
      end

      // Monitor feed of three cycles ago, and the snapshot it may end
      snap_expected = 0;
      if (monitor_line.size() == MONITOR_LAG) model_monitor(monitor_line.pop_front());
      check(m_snap_valid == snap_expected, $sformatf("snapshot valid %0b, expected %0b",
                                                     m_snap_valid, snap_expected));
      if (m_snap_valid && snap_expected) begin
        snaps_checked++;
        for (int g = 0; g < GROUPS; g++) begin
          check(m_snap_enable[g] == snap_enable[g],
                $sformatf("snapshot enable of group %0d", g));
          check(int'(m_snap_partition[g*PART_W+:PART_W]) == snap_partition[g],
                $sformatf("snapshot partition of group %0d: got %0d, expected %0d", g,
                          m_snap_partition[g*PART_W+:PART_W], snap_partition[g]));
          for (int k = 0; k < NUM_WAYS; k++) begin
            check(m_snap_hits[(g*NUM_WAYS+k)*COUNT_W+:COUNT_W] == snap_hits[g][k][31:0],
                  $sformatf("snapshot hits of group %0d position %0d: got %0d, expected %0d", g,
                            k, m_snap_hits[(g*NUM_WAYS+k)*COUNT_W+:COUNT_W], snap_hits[g][k]));
          end
        end
      end

      // Epoch pulse to snapshot bound of the interface
      if (s_epoch_valid) epoch_age = 0;
      else if (epoch_age >= 0) epoch_age++;
      if (m_snap_valid) epoch_age = -1;
      check(epoch_age <= SNAP_LIMIT, "no snapshot within 8 cycles of the epoch pulse");

      // Lookup counts and charges of two cycles ago
      if (count_line.size() == COUNT_LAG) model_counts(count_line.pop_front());

      // Umon takes the request of the previous cycle now, and its value is
      // checked in the next cycle
      if (request_pending) begin
        read_pending  = 1;
        read_address  = request_address;
        read_expected = expected_word(request_address);
      end
      request_pending = s_counter_rd_valid;
      request_address = s_counter_rd_addr;

      // Occupancy events of this cycle
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (s_occ_valid[b]) begin
          if (s_occ_old_valid[b]) occupancy[s_occ_old_owner[b*PART_W+:PART_W]]--;
          if (s_occ_new_valid[b]) occupancy[s_occ_new_owner[b*PART_W+:PART_W]]++;
        end
      end

      // This cycle's feed and counts enter the delay lines
      mon_event.mon_valid = s_mon_valid;
      mon_event.group     = s_mon_group;
      mon_event.bank      = (NUM_BANKS > 1) ? int'(s_mon_bank) : 0;
      mon_event.set       = s_mon_set;
      mon_event.tag       = s_mon_tag;
      mon_event.clear     = s_group_clear;
      mon_event.epoch     = s_epoch_valid;
      mon_event.init_done = cfg_init_done;
      for (int g = 0; g < GROUPS; g++) begin
        mon_event.partition[g] = cfg_group_partition[g*PART_W+:PART_W];
        mon_event.enable[g]    = cfg_group_enable[g];
      end
      monitor_line.push_back(mon_event);

      cnt_event.valid = s_count_valid;
      cnt_event.miss  = s_count_miss;
      for (int b = 0; b < NUM_BANKS; b++) begin
        cnt_event.partition[b] = s_count_partition[b*PART_W+:PART_W];
      end
      cnt_event.charge_rd           = s_charge_rd_valid;
      cnt_event.charge_rd_partition = s_charge_rd_partition;
      cnt_event.charge_wr           = s_charge_wr_valid;
      cnt_event.charge_wr_partition = s_charge_wr_partition;
      count_line.push_back(cnt_event);
    end
  end

  // ===========================================================================
  // Control unit model: init done and monitor bindings
  // ===========================================================================
  int init_delay = 5;
  int init_wait = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_init_done <= 1'b0;
      init_wait = 0;
    end else if (m_umon_init_done && !cfg_init_done) begin
      init_wait++;
      if (init_wait >= init_delay) cfg_init_done <= 1'b1;
    end
  end

  // Binding of one group, with the clear pulse in the first cycle of the new
  // value when the enable or the partition changes
  task automatic bind_group(input int group, input bit enable, input int partition);
    bit changed;
    changed = (cfg_group_enable[group] != enable) ||
        (int'(cfg_group_partition[group*PART_W+:PART_W]) != partition);
    cfg_group_enable[group] = enable;
    cfg_group_partition[group*PART_W+:PART_W] = partition[PART_W-1:0];
    if (changed) s_group_clear[group] = 1'b1;
  endtask

  // ===========================================================================
  // Stimulus tasks
  // ===========================================================================
  // Occupancy is driven from a pool of ways per bank, so every event matches
  // the state it replaces
  bit pool_valid[NUM_BANKS][OCC_POOL];
  int pool_owner[NUM_BANKS][OCC_POOL];

  int mon_percent = 60;
  int occ_percent = 40;
  int count_percent = 40;
  int charge_percent = 30;
  int read_percent = 30;
  int epoch_min = 40;
  int epoch_max = 300;
  int clear_percent = 1;
  int tag_range = NUM_WAYS + NUM_WAYS / 2;
  int hot_sets = 4;
  int sampled_percent = 80;
  int epoch_countdown = 0;
  int hot_shadow[8];

  task automatic idle_inputs();
    s_mon_valid           = 1'b0;
    s_mon_group           = '0;
    s_mon_bank            = '0;
    s_mon_set             = '0;
    s_mon_tag             = '0;
    s_occ_valid           = '0;
    s_occ_old_valid       = '0;
    s_occ_old_owner       = '0;
    s_occ_new_valid       = '0;
    s_occ_new_owner       = '0;
    s_count_valid         = '0;
    s_count_partition     = '0;
    s_count_miss          = '0;
    s_charge_rd_valid     = 1'b0;
    s_charge_rd_partition = '0;
    s_charge_wr_valid     = 1'b0;
    s_charge_wr_partition = '0;
    s_group_clear         = '0;
    s_epoch_valid         = 1'b0;
    s_counter_rd_valid    = 1'b0;
    s_counter_rd_addr     = '0;
  endtask

  // Bank and set of shadow set s, by the sampling rule
  task automatic sampled_location(input int shadow, output int bank, output int set);
    int global_set;
    global_set = shadow * RATIO + ((shadow * 29) % RATIO);
    bank       = global_set % NUM_BANKS;
    set        = global_set / NUM_BANKS;
  endtask

  task automatic drive_access(input int group, input int bank, input int set,
                              input longint unsigned tag);
    s_mon_valid = 1'b1;
    s_mon_group = group[1:0];
    s_mon_bank  = (NUM_BANKS > 1) ? bank[BANK_W-1:0] : '0;
    s_mon_set   = set[SET_W-1:0];
    s_mon_tag   = tag[TAG_W-1:0];
  endtask

  task automatic random_access();
    int bank;
    int set;
    int shadow;
    if ($urandom_range(99) < sampled_percent) begin
      shadow = ($urandom_range(99) < 70) ? hot_shadow[$urandom_range(hot_sets - 1)] :
          $urandom_range(SHADOW_SETS - 1);
      sampled_location(shadow, bank, set);
    end else begin
      bank = $urandom_range(NUM_BANKS - 1);
      set  = $urandom_range(SETS_PER_BANK - 1);
    end
    drive_access($urandom_range(GROUPS - 1), bank, set, $urandom_range(tag_range - 1));
  endtask

  // One tag write of a pool way, reporting the state it replaces
  task automatic write_way(input int bank, input int way, input bit valid, input int owner);
    s_occ_valid[bank] = 1'b1;
    s_occ_old_valid[bank] = pool_valid[bank][way];
    s_occ_old_owner[bank*PART_W+:PART_W] = pool_owner[bank][way][PART_W-1:0];
    s_occ_new_valid[bank] = valid;
    s_occ_new_owner[bank*PART_W+:PART_W] = owner[PART_W-1:0];
    pool_valid[bank][way] = valid;
    pool_owner[bank][way] = owner;
  endtask

  task automatic random_occupancy(input int bank, input int partition);
    write_way(bank, $urandom_range(OCC_POOL - 1), ($urandom_range(99) < 60),
              (partition >= 0) ? partition : $urandom_range(NUM_PARTITIONS - 1));
  endtask

  task automatic random_read();
    logic [10:0] address;
    int          pick;
    pick = $urandom_range(99);
    if (pick < 45) begin
      address = {3'b000, 6'($urandom_range(63)), 2'($urandom_range(3))};
    end else if (pick < 90) begin
      address = {3'b100, 2'($urandom_range(3)), 6'($urandom_range(63))};
    end else begin
      address = 11'($urandom);
    end
    s_counter_rd_valid = 1'b1;
    s_counter_rd_addr  = address;
  endtask

  task automatic random_cycle();
    idle_inputs();
    if ($urandom_range(99) < mon_percent) random_access();
    for (int b = 0; b < NUM_BANKS; b++) begin
      if ($urandom_range(99) < occ_percent) random_occupancy(b, -1);
      if ($urandom_range(99) < count_percent) begin
        s_count_valid[b] = 1'b1;
        s_count_partition[b*PART_W+:PART_W] = PART_W'($urandom_range(NUM_PARTITIONS - 1));
        s_count_miss[b] = $urandom_range(1);
      end
    end
    if ($urandom_range(99) < charge_percent) begin
      s_charge_rd_valid     = 1'b1;
      s_charge_rd_partition = PART_W'($urandom_range(NUM_PARTITIONS - 1));
    end
    if ($urandom_range(99) < charge_percent) begin
      s_charge_wr_valid     = 1'b1;
      s_charge_wr_partition = PART_W'($urandom_range(NUM_PARTITIONS - 1));
    end
    if ($urandom_range(99) < read_percent) random_read();
    if ($urandom_range(99) < clear_percent) begin
      bind_group($urandom_range(GROUPS - 1), $urandom_range(1), $urandom_range(NUM_PARTITIONS - 1));
    end
    if (epoch_countdown == 0) begin
      s_epoch_valid   = 1'b1;
      epoch_countdown = $urandom_range(epoch_max, epoch_min);
    end else begin
      epoch_countdown--;
    end
  endtask

  // One cycle: inputs set after the falling edge and held to the next one
  task automatic step();
    @(negedge clk);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) begin
      @(negedge clk);
      idle_inputs();
    end
  endtask

  task automatic apply_reset(input int length);
    @(negedge clk);
    rst_n = 1'b0;
    cfg_group_enable    = '0;
    cfg_group_partition = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int w = 0; w < OCC_POOL; w++) begin
        pool_valid[b][w] = 0;
        pool_owner[b][w] = 0;
      end
    end
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_init_done();
    int limit = 4 * SHADOW_SETS * GROUPS + 200;
    while (!cfg_init_done) begin
      @(negedge clk);
      idle_inputs();
      limit--;
      if (limit == 0) $fatal(1, "umon: shadow tag initialization did not finish");
    end
  endtask

  // Every counter word read back, one per cycle
  task automatic read_all();
    for (int p = 0; p < 64; p++) begin
      for (int w = 0; w < 4; w++) begin
        @(negedge clk);
        idle_inputs();
        s_counter_rd_valid = 1'b1;
        s_counter_rd_addr  = {3'b000, 6'(p), 2'(w)};
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      for (int w = 0; w < 64; w++) begin
        @(negedge clk);
        idle_inputs();
        s_counter_rd_valid = 1'b1;
        s_counter_rd_addr  = {3'b100, 2'(g), 6'(w)};
      end
    end
    wait_cycles(4);
  endtask

  task automatic epoch_now();
    @(negedge clk);
    idle_inputs();
    s_epoch_valid = 1'b1;
    wait_cycles(SNAP_LIMIT + 2);
  endtask

  // ===========================================================================
  // Directed tests
  // ===========================================================================
  // Hit positions: a loop over K new tags of one set hits at position K-1
  // from its second round on, whatever the set held before
  task automatic test_positions(input int group);
    int bank;
    int set;
    sampled_location(SHADOW_SETS / 2, bank, set);
    for (int tags = 1; tags <= NUM_WAYS; tags++) begin
      for (int r = 0; r < 3; r++) begin
        for (int t = 0; t < tags; t++) begin
          step();
          idle_inputs();
          drive_access(group, bank, set, 1000 * tags + t);
        end
      end
    end
    wait_cycles(4);
  endtask

  // Cycle through K tags of one set, which hits at position K-1 every time
  task automatic test_loop(input int group, input int tags, input int rounds, input int gap);
    int bank;
    int set;
    sampled_location(1 % SHADOW_SETS, bank, set);
    for (int r = 0; r < rounds; r++) begin
      for (int t = 0; t < tags; t++) begin
        step();
        idle_inputs();
        drive_access(group, bank, set, 5000 + t);
        repeat (gap) begin
          step();
          idle_inputs();
        end
      end
    end
    wait_cycles(4);
  endtask

  // Unsampled sets never count
  task automatic test_unsampled();
    int bank;
    int set;
    int global_set;
    int sent = 0;
    while (sent < 200) begin
      bank = $urandom_range(NUM_BANKS - 1);
      set  = $urandom_range(SETS_PER_BANK - 1);
      if (!is_sampled(bank, set, global_set)) begin
        step();
        idle_inputs();
        drive_access($urandom_range(GROUPS - 1), bank, set, $urandom_range(3));
        sent++;
      end
      if (RATIO == 1) break;
    end
    wait_cycles(4);
  endtask

  // Back-to-back and one-apart accesses to one set, with other sets between
  task automatic test_same_set();
    int bank_a;
    int set_a;
    int bank_b;
    int set_b;
    sampled_location(0, bank_a, set_a);
    sampled_location(SHADOW_SETS - 1, bank_b, set_b);
    for (int r = 0; r < 200; r++) begin
      step();
      idle_inputs();
      case ($urandom_range(3))
        0, 1: drive_access(0, bank_a, set_a, $urandom_range(NUM_WAYS + 2));
        2: drive_access(0, bank_b, set_b, $urandom_range(NUM_WAYS + 2));
        default: drive_access(1, bank_a, set_a, $urandom_range(NUM_WAYS + 2));
      endcase
    end
    wait_cycles(4);
  endtask

  // Epoch with accesses in its last cycles and the first cycles after it
  task automatic test_epoch_edges();
    for (int offset = 0; offset < 6; offset++) begin
      for (int c = 0; c < 12; c++) begin
        step();
        idle_inputs();
        random_access();
        if (c == offset + 3) s_epoch_valid = 1'b1;
        random_read();
      end
      wait_cycles(SNAP_LIMIT + 2);
    end
  endtask

  // Rebinding mid-epoch and at every offset from the epoch pulse
  task automatic test_rebind();
    for (int offset = -3; offset <= 3; offset++) begin
      for (int c = 0; c < 16; c++) begin
        step();
        idle_inputs();
        random_access();
        if (c == 8) s_epoch_valid = 1'b1;
        if (c == 8 + offset) begin
          bind_group(c % GROUPS, !cfg_group_enable[c%GROUPS],
                     (cfg_group_partition[(c%GROUPS)*PART_W+:PART_W] + 1) % NUM_PARTITIONS);
        end
      end
      wait_cycles(SNAP_LIMIT + 2);
    end
    // Rebinding in mid-epoch with traffic on the group before and after
    for (int c = 0; c < 60; c++) begin
      step();
      idle_inputs();
      drive_access(2, 0, 0, $urandom_range(NUM_WAYS));
      if (c == 30) bind_group(2, 1, NUM_PARTITIONS - 1);
      if (c == 31) bind_group(2, 1, 1);
    end
    wait_cycles(4);
    epoch_now();
  endtask

  // Every bank's occupancy event for one partition in the same cycle
  task automatic test_occupancy_same_partition();
    int partition = NUM_PARTITIONS - 1;
    for (int r = 0; r < 100; r++) begin
      step();
      idle_inputs();
      for (int b = 0; b < NUM_BANKS; b++) random_occupancy(b, partition);
      s_counter_rd_valid = 1'b1;
      s_counter_rd_addr  = {3'b000, 6'(partition), 2'd0};
    end
    // Gains in every bank at once, then losses in every bank at once
    for (int w = 0; w < OCC_POOL; w++) begin
      step();
      idle_inputs();
      for (int b = 0; b < NUM_BANKS; b++) begin
        write_way(b, w, 1'b1, partition);
        s_count_valid[b] = 1'b1;
        s_count_partition[b*PART_W+:PART_W] = partition[PART_W-1:0];
        s_count_miss[b] = w[0];
      end
      s_charge_rd_valid     = 1'b1;
      s_charge_rd_partition = partition[PART_W-1:0];
      s_charge_wr_valid     = 1'b1;
      s_charge_wr_partition = partition[PART_W-1:0];
      s_counter_rd_valid    = 1'b1;
      s_counter_rd_addr     = {3'b000, 6'(partition), 2'd0};
    end
    for (int w = 0; w < OCC_POOL; w++) begin
      step();
      idle_inputs();
      for (int b = 0; b < NUM_BANKS; b++) write_way(b, w, 1'b0, 0);
      s_counter_rd_valid = 1'b1;
      s_counter_rd_addr  = {3'b000, 6'(partition), 2'd0};
    end
    wait_cycles(4);
  endtask

  // Counters near their limits: a monitor counter saturates and the byte
  // counter wraps. The preset is forced while the pipeline is empty.
  task automatic test_saturation();
    int bank;
    int set;
    wait_cycles(6);
    force dut.g_group[3].u_group.u_accesses.count_reg = 32'hFFFF_FFFD;
    force dut.g_group[3].u_group.g_position[0].u_hits.count_reg = 32'hFFFF_FFFC;
    force dut.u_part.g_part[1].u_bytes.count_reg = 26'h3FF_FFFE;
    @(negedge clk);
    release dut.g_group[3].u_group.u_accesses.count_reg;
    release dut.g_group[3].u_group.g_position[0].u_hits.count_reg;
    release dut.u_part.g_part[1].u_bytes.count_reg;
    live_accesses[3]   = 64'hFFFF_FFFD;
    live_hits[3][0]    = 64'hFFFF_FFFC;
    part_bytes[1]      = 64'hFFFF_FF80;
    sampled_location(2 % SHADOW_SETS, bank, set);
    for (int r = 0; r < 6; r++) begin
      step();
      idle_inputs();
      drive_access(3, bank, set, 77);
      s_charge_rd_valid     = 1'b1;
      s_charge_rd_partition = 1;
    end
    wait_cycles(4);
    for (int w = 0; w < 64; w++) begin
      step();
      idle_inputs();
      s_counter_rd_valid = 1'b1;
      s_counter_rd_addr  = {3'b100, 2'd3, 6'(w)};
    end
    step();
    idle_inputs();
    s_counter_rd_valid = 1'b1;
    s_counter_rd_addr  = {3'b000, 6'd1, 2'd3};
    wait_cycles(4);
    epoch_now();
  endtask

  // Reset in mid-traffic, with an access and counts in the first cycle after
  // reset and an access in the first cycle after initialization
  task automatic test_reset(input int resets, input int span);
    for (int r = 0; r < resets; r++) begin
      repeat ($urandom_range(span, span / 4)) begin
        step();
        random_cycle();
      end
      apply_reset($urandom_range(4, 1));
      random_cycle();
      random_access();
      s_count_valid[0] = 1'b1;
      s_count_partition[PART_W-1:0] = '0;
      while (!cfg_init_done) begin
        step();
        random_cycle();
      end
      random_access();
      for (int g = 0; g < GROUPS; g++) bind_group(g, 1, (g * 5 + r) % NUM_PARTITIONS);
    end
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  string test_name = "random";
  int    cycles = 20000;
  int    resets = 0;

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("mon_pct=%d", mon_percent));
    void'($value$plusargs("occ_pct=%d", occ_percent));
    void'($value$plusargs("count_pct=%d", count_percent));
    void'($value$plusargs("read_pct=%d", read_percent));
    void'($value$plusargs("clear_pct=%d", clear_percent));
    void'($value$plusargs("epoch_min=%d", epoch_min));
    void'($value$plusargs("epoch_max=%d", epoch_max));
    void'($value$plusargs("tag_range=%d", tag_range));
    void'($value$plusargs("hot_sets=%d", hot_sets));
    void'($value$plusargs("init_delay=%d", init_delay));
    watchdog_limit = cycles * 2 + 100000;

    for (int h = 0; h < 8; h++) hot_shadow[h] = $urandom_range(SHADOW_SETS - 1);
    hot_shadow[0] = 0;
    if (hot_sets > 8) hot_sets = 8;
    epoch_countdown = $urandom_range(epoch_max, epoch_min);

    // Spot check of the sampling rule against the specification's table
    if (TOTAL_SETS == 4096 && SAMPLED_SETS == 32) begin
      int global_set;
      check(is_sampled(1, 39, global_set) && is_sampled(2, 78, global_set) &&
                is_sampled(3, 117, global_set) && is_sampled(3, 992, global_set) &&
                !is_sampled(1, 38, global_set), "sampling rule against the default table");
    end
    if (TOTAL_SETS == 256 && SAMPLED_SETS == 16) begin
      int global_set;
      check(is_sampled(1, 7, global_set) && is_sampled(2, 10, global_set) &&
                is_sampled(3, 60, global_set) && !is_sampled(1, 6, global_set),
            "sampling rule against the layout table");
    end

    idle_inputs();
    cfg_group_enable    = '0;
    cfg_group_partition = '0;
    apply_reset(3);

    // An access and counts in the first cycle after reset, and an access in
    // the first cycle after initialization
    random_access();
    s_count_valid[0] = 1'b1;
    wait_init_done();
    random_access();
    for (int g = 0; g < GROUPS; g++) begin
      @(negedge clk);
      idle_inputs();
      bind_group(g, 1, g % NUM_PARTITIONS);
    end

    case (test_name)
      "directed": begin
        test_positions(0);
        test_loop(1, NUM_WAYS, 10, 0);
        test_loop(1, NUM_WAYS + 1, 4, 0);
        test_loop(2, 3, 20, 1);
        test_unsampled();
        test_same_set();
        read_all();
        epoch_now();
        test_epoch_edges();
        test_rebind();
        test_occupancy_same_partition();
        test_saturation();
        read_all();
      end
      "occupancy": begin
        test_occupancy_same_partition();
        mon_percent = 0;
        occ_percent = 90;
        repeat (cycles) begin
          step();
          random_cycle();
        end
        wait_cycles(4);
        read_all();
      end
      "reset": begin
        test_reset(resets, cycles / (resets + 1));
        wait_cycles(4);
        read_all();
      end
      default: begin
        repeat (cycles) begin
          step();
          random_cycle();
        end
        wait_cycles(4);
        read_all();
        epoch_now();
        read_all();
      end
    endcase

    for (int k = 0; k < NUM_WAYS; k++) begin
      if (test_name == "directed") begin
        check(position_seen[k] > 0, $sformatf("no hit at position %0d", k));
      end
    end
    $display("umon: %0d reads, %0d snapshots, %0d back-to-back pairs checked", reads_checked,
             snaps_checked, forwarded_pairs);
    check(reads_checked > 0 && snaps_checked > 0, "nothing was read back or snapshot");
    $display("umon: %0d passed, %0d failed", checks - failures, failures);
    $finish;
  end

endmodule
