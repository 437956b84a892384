// =============================================================================
// tb_top_tests_bound.svh : reserved-minimum, forced-wait and sampling tests
// =============================================================================

// =============================================================================
// Reserved-minimum bound, condition by condition
// =============================================================================
// Every request of the measured partition and of the latency-class partition
// is logged at the ports. The bound's conditions are then decided from these
// events alone, each time assuming the worst moment that the ports allow.
typedef struct {
  int          partition;
  bit          write;
  int          id;
  logic [63:0] addr;
  int          bank;
  int          set;
  longint      accept;
  longint      handshake;
  longint      handshake_time;
  longint      first_beat;
  longint      done;
} bound_req_t;

bound_req_t        bound_reqs       [  $];
bit                bound_watch;
int                bound_fast = -1;
int                bound_part = -1;
int                bound_by_rid     [256]          [$];
int                bound_by_bid     [256]          [$];
bit                bound_r_burst    [256];
int                bound_aw_order   [  $];
int                bound_w_ahead;
longint            bound_mem_done   [logic [63:0]];
logic       [63:0] bound_mem_line   [ 64];

// Mask commits started on APB, and whether the allocator may apply on its own
longint            bound_commits    [  $];
bit                bound_auto_apply;

always @(posedge clk) begin
  if (rst_n && bound_watch && s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite &&
      !s_apb_pslverr) begin
    if (s_apb_paddr inside {REG_MASK_COMMIT, ADDR_ALLOC_APPLY}) bound_commits.push_back(cycle);
    if (s_apb_paddr == ADDR_ALLOC_CTRL && s_apb_pwdata[1:0] == 2'b11) bound_auto_apply = 1;
  end
end

// Log a request of a watched partition and return its index, or -1
function automatic int bound_log(input int partition, input bit write, input int id,
                                 input logic [63:0] addr);
  /*verilator no_inline_task*/
  bound_req_t entry;
  if (!(partition inside {bound_fast, bound_part})) return -1;
  entry.partition      = partition;
  entry.write          = write;
  entry.id             = id;
  entry.addr           = addr;
  entry.bank           = bank_of(addr);
  entry.set            = set_of(addr);
  entry.accept         = cycle;
  entry.handshake      = cycle;
  entry.handshake_time = longint'($time);
  entry.first_beat     = -1;
  entry.done           = -1;
  bound_reqs.push_back(entry);
  return bound_reqs.size() - 1;
endfunction

always @(posedge clk) begin
  if (rst_n && bound_watch) begin
    // Every AR and AW, with a place holder for the partitions not watched
    if (s_axi_arvalid && s_axi_arready)
      bound_by_rid[s_axi_arid].push_back(
          bound_log(int'(s_axi_aruser[5:0]), 0, int'(s_axi_arid), 64'(s_axi_araddr)));
    if (s_axi_awvalid && s_axi_awready) begin
      int index;
      index = bound_log(int'(s_axi_awuser[5:0]), 1, int'(s_axi_awid), 64'(s_axi_awaddr));
      bound_by_bid[s_axi_awid].push_back(index);

      // A W beat that came before its AW leaves the AW handshake as the later
      if (bound_w_ahead != 0) bound_w_ahead--;
      else bound_aw_order.push_back(index);
    end

    // W beats pair with the AWs in order, and a write's handshake is the later
    if (s_axi_wvalid && s_axi_wready && s_axi_wlast) begin
      if (bound_aw_order.size() != 0) begin
        int index;
        index = bound_aw_order.pop_front();
        if (index >= 0) begin
          bound_reqs[index].handshake      = cycle;
          bound_reqs[index].handshake_time = longint'($time);
        end
      end else begin
        bound_w_ahead++;
      end
    end

    // Responses
    if (s_axi_rvalid && s_axi_rready && bound_by_rid[s_axi_rid].size() != 0) begin
      int index;
      index = bound_by_rid[s_axi_rid][0];
      if (index >= 0 && !bound_r_burst[s_axi_rid]) bound_reqs[index].first_beat = cycle;
      bound_r_burst[s_axi_rid] = !s_axi_rlast;
      if (s_axi_rlast) begin
        if (index >= 0) bound_reqs[index].done = cycle;
        void'(bound_by_rid[s_axi_rid].pop_front());
      end
    end
    if (s_axi_bvalid && s_axi_bready && bound_by_bid[s_axi_bid].size() != 0) begin
      int index;
      index = bound_by_bid[s_axi_bid].pop_front();
      if (index >= 0) bound_reqs[index].done = cycle;
    end

    // Last memory R beat of every line
    if (m_axi_arvalid && m_axi_arready) bound_mem_line[m_axi_arid] = line_of(64'(m_axi_araddr));
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast)
      bound_mem_done[bound_mem_line[m_axi_rid]] = cycle;
  end
end

// Latest cycle in which a watched request can still have been taken at its
// bank input. A miss writes its way pending four cycles after its take, and a
// read hit has its first R beat six cycles after its take at the earliest
// (reserved-minimum and hit pipeline tables of the specification). A request
// with neither bound is open until its response, or to the end of the run.
function automatic longint bound_take_limit(input int index, input longint entry_cycle[$]);
  /*verilator no_inline_task*/
  if (entry_cycle[index] >= 0) return entry_cycle[index] - 4;
  if (!bound_reqs[index].write && bound_reqs[index].first_beat >= 0)
    return bound_reqs[index].first_beat - 6;
  if (bound_reqs[index].done >= 0) return bound_reqs[index].done;
  return cycle;
endfunction

// Latest cycle in which a request of the measured partition can still be
// waiting to take effect: its allocation, or its response
function automatic longint bound_effect_limit(input int index, input longint entry_cycle[$]);
  /*verilator no_inline_task*/
  if (entry_cycle[index] >= 0) return entry_cycle[index];
  if (bound_reqs[index].done >= 0) return bound_reqs[index].done;
  return cycle;
endfunction

// Latest cycle in which a request of the measured partition can still hold
// its MSHR. That MSHR frees once its fill has ended and every target has been
// answered. The fill of a line with a clean victim or none is taken at the
// bank input within the alternation of fills and urgent lookups, and the 32
// cycles allowed after the memory's last R beat cover that wait with margin.
function automatic longint bound_hold_limit(input int index);
  /*verilator no_inline_task*/
  longint limit;
  logic [63:0] line;
  limit = bound_reqs[index].done >= 0 ? bound_reqs[index].done : cycle;
  line  = line_of(bound_reqs[index].addr);
  if (bound_mem_done.exists(line) && bound_mem_done[line] + 32 > limit)
    limit = bound_mem_done[line] + 32;
  return limit;
endfunction

// Misses of the measured partition at a modest rate, each to a line of its
// own that no request has named before. No set receives more lines than the
// partition has ways, so its fills never evict and never wait for the WBB.
// One miss in three follows a latency-class hit of its bank by a cycle, so
// that hit is still on its way to the bank input at the handshake.
task automatic feed_bound_misses(input int core, input int partition, input int unsigned count,
                                 input int unsigned ways, input int fast,
                                 input logic [63:0] fast_lines[$], ref int unsigned issued_count);
  /*verilator no_inline_task*/
  int unsigned per_set[int];
  for (int n = 0; n < int'(count); n++) begin
    int          bank;
    int          set;
    int          key;
    logic [63:0] addr;
    do begin
      bank = $urandom % NUM_BANKS;
      set  = $urandom % SETS_PER_BANK;
      key  = bank * SETS_PER_BANK + set;
      if (!per_set.exists(key)) per_set[key] = 0;
    end while (per_set[key] >= ways);
    per_set[key]++;
    addr = line_addr(bank, set, part_tag(partition, 3000 + n));
    check(!line_part.exists(line_of(addr)), $sformatf(
          "measured line %h was requested before, so it is no certain miss", line_of(addr)));
    if ($urandom % 3 == 0)
      read_req(core, (n + 8) % 16,
               fast_lines[NUM_BANKS*($urandom%(fast_lines.size()/NUM_BANKS))+bank], fast);
    case ($urandom % 8)
      0: write_req(core, n % 16, addr, partition, '1);
      1: write_req(core, n % 16, addr, partition, random_strobes());
      default: read_req(core, n % 16, addr, partition);
    endcase
    issued_count++;
    wait_cycles($urandom_range(40, 8));
  end
endtask

// Commits of unchanged masks at random times, each holding the bank inputs
task automatic bound_commit_churn();
  /*verilator no_inline_task*/
  while (feeding) begin
    wait_cycles($urandom_range(400, 150));
    if (feeding) commit_masks();
  end
endtask

task automatic test_min_entry_bound();
  /*verilator no_inline_task*/
  int                         minimum;
  int                         part_ways_count;
  int                         p;
  int                         fast;
  int                         tenant;
  int unsigned                samples;
  int unsigned                issued_count;
  int unsigned                qualified;
  int unsigned                entered;
  int unsigned                worst;
  int                         worst_excluded;
  int unsigned                failed_condition[8];
  int unsigned                ahead_count     [4];
  int                         ahead_worst     [4];
  int unsigned                behind_recent;
  int                         behind_worst;
  longint                     entry_cycle     [$];
  longint                     settled;
  logic        [        63:0] fast_lines      [$];
  logic        [NUM_WAYS-1:0] part_ways;
  logic        [NUM_WAYS-1:0] load_ways;

  p               = 7 % NUM_PARTITIONS;
  fast            = 3;
  tenant          = 1;
  minimum         = 4;
  part_ways_count = 4;
  wait_init_done();

  // Masks: way 0 for the latency-class lines, four ways for the measured
  // partition and the rest for the load
  part_ways = NUM_WAYS'(((1 << part_ways_count) - 1) << 1);
  set_ctrl(fast, 1, 0, 1);
  load_ways = ALL_WAYS & ~way_bit(0) & ~part_ways;
  for (int q = 0; q < NUM_PARTITIONS; q++)
    set_shadow(q, q == fast ? way_bit(0) : q == p ? part_ways : load_ways);
  commit_masks();
  set_mshr(p, minimum, MSHRS_PER_BANK);
  set_mshr(tenant, 0, MSHRS_PER_BANK);
  settled = cycle + 4;

  // Latency-class lines over every bank and set parity, made resident
  for (int i = 0; i < 32; i++)
    fast_lines.push_back(line_addr(i % NUM_BANKS, (7 * i + 3) % SETS_PER_BANK, part_tag(fast, i)));
  foreach (fast_lines[i]) read_req(7, 112 + i % 16, fast_lines[i], fast);
  drain();

  // Watch from an idle block, so every response pairs with a logged request
  bound_reqs.delete();
  bound_aw_order.delete();
  bound_w_ahead = 0;
  bound_commits.delete();
  bound_auto_apply = 0;
  bound_fast = fast;
  bound_part = p;
  bound_watch = 1;

  // Load: hits and misses of five partitions on every bank, latency-class
  // hits and a streaming tenant that takes every MSHR above the minima
  u_ddr.set_read_latency(60, 140, 0);
  u_cu.w_delay_max = 6;
  for (int c = 2; c < 7; c++) begin
    cores[c].partitions.delete();
    cores[c].partitions.push_back((c + 8) % NUM_PARTITIONS);
    cores[c].rate_pct      = 90;
    cores[c].read_pct      = 60;
    cores[c].stream_weight = 0;
    cores[c].loop_lines    = 64;
    cores[c].zipf_lines    = 512;
    cores[c].enabled       = 1;
  end
  tenant_partition         = tenant;
  tenant_peak              = 0;
  cores[1].max_outstanding = 64;
  cores[7].latency_class   = 1;
  feeding                  = 1;
  fork
    feed_latency_hits(7, fast, fast_lines);
    feed_tenant(1, tenant);
    bound_commit_churn();
  join_none
  wait_cycles(1000);

  samples      = plusarg_int("samples", 300);
  issued_count = 0;
  feed_bound_misses(0, p, samples, part_ways_count, fast, fast_lines, issued_count);
  drain_core(0, 100000);
  wait_cycles(200);
  feeding                  = 0;
  tenant_partition         = -1;
  cores[1].max_outstanding = 16;
  cores[7].latency_class   = 0;
  stop_traffic();
  drain(100000);
  bound_watch = 0;

  // Allocation cycle of every measured request
  foreach (bound_reqs[i]) begin
    int entry;
    entry = -1;
    if (bound_reqs[i].partition == p)
      entry = entry_time(bound_reqs[i].addr, p, bound_reqs[i].handshake_time);
    entry_cycle.push_back(entry >= 0 ? bound_reqs[i].handshake + longint'(entry) : -1);
  end

  // Conditions of the bound for every miss of the measured partition
  qualified      = 0;
  entered        = 0;
  worst          = 0;
  worst_excluded = 0;
  foreach (failed_condition[k]) failed_condition[k] = 0;
  behind_recent = 0;
  behind_worst  = 0;
  foreach (ahead_count[k]) begin
    ahead_count[k] = 0;
    ahead_worst[k] = 0;
  end
  foreach (bound_reqs[l]) begin
    bound_req_t miss;
    longint     dispatch_limit;
    int         holding;
    int         waiting;
    int         recent;
    int         wait_time;
    bit         ok             [8];
    if (bound_reqs[l].partition != p) continue;
    miss = bound_reqs[l];
    if (entry_cycle[l] >= 0) entered++;
    dispatch_limit = bound_take_limit(l, entry_cycle);
    foreach (ok[k]) ok[k] = 1;

    // Started after INIT_DONE was read set and the minimum applied
    ok[0]   = miss.accept > settled;

    holding = 0;
    waiting = 0;
    recent  = 0;
    foreach (bound_reqs[r]) begin
      bound_req_t other;
      bit         own;
      bit         older;
      bit         same_set;
      bit         same_line;
      bit         urgent;
      longint     taken_by;
      if (r == l) continue;
      other     = bound_reqs[r];
      own       = other.partition == p;
      older     = other.accept < miss.accept;
      same_set  = other.bank == miss.bank && other.set == miss.set;
      same_line = line_of(other.addr) == line_of(miss.addr);
      urgent    = other.partition == fast || own;
      taken_by  = bound_take_limit(r, entry_cycle);

      // MSHRs of the partition in the bank, held or granted while it waited
      if (own && other.bank == miss.bank && other.accept <= dispatch_limit)
        if (bound_hold_limit(r) >= miss.handshake) holding++;

      // Older requests of the partition to the set, and the line-and-ID chain
      if (own && older && same_set && bound_effect_limit(r, entry_cycle) > miss.handshake)
        ok[2] = 0;
      if (own && older && same_line && other.write == miss.write && other.id == miss.id)
        if (other.done < 0 || other.done >= miss.handshake) ok[2] = 0;

      // Older urgent lookups of the bank not yet taken by the second cycle
      if (urgent && older && other.bank == miss.bank && taken_by > miss.handshake + 2) waiting++;
      if (urgent && older && other.bank == miss.bank && taken_by > miss.handshake - 2) recent++;

      // An urgent write of another bank waiting while a write waits
      if (miss.write && urgent && other.write && other.bank != miss.bank)
        if (other.handshake <= dispatch_limit && taken_by >= miss.handshake) ok[4] = 0;

      // Another urgent lookup of the set taken from 24 cycles before the
      // handshake until the miss itself is taken
      if (urgent && same_set && other.handshake <= dispatch_limit)
        if (taken_by >= miss.handshake - 24) ok[5] = 0;
    end
    ok[1] = holding < minimum;
    ok[3] = waiting == 0;
    ok[6] = init_seen;

    // No commit hold begun before cycle 3 still in force at cycle 3. A hold
    // lasts about 11 cycles, so writes from cycle -16 to 2 are held against it.
    ok[7] = !bound_auto_apply;
    foreach (bound_commits[c])
    if (bound_commits[c] >= miss.handshake - 16 && bound_commits[c] <= miss.handshake + 2)
      ok[7] = 0;

    // Misses held out by older urgent lookups alone, by how many may wait
    if (ok[0] && ok[1] && ok[2] && !ok[3] && ok[4] && ok[5] && ok[6] && ok[7] &&
        entry_cycle[l] >= 0) begin
      int level;
      level = waiting > 3 ? 3 : waiting;
      ahead_count[level]++;
      if (int'(entry_cycle[l] - miss.handshake) > ahead_worst[level])
        ahead_worst[level] = int'(entry_cycle[l] - miss.handshake);
    end

    if (!(ok[0] && ok[1] && ok[2] && ok[3] && ok[4] && ok[5] && ok[6] && ok[7])) begin
      foreach (ok[k]) if (!ok[k]) failed_condition[k]++;
      if (entry_cycle[l] >= 0 && int'(entry_cycle[l] - miss.handshake) > worst_excluded)
        worst_excluded = int'(entry_cycle[l] - miss.handshake);
      continue;
    end
    qualified++;
    if (entry_cycle[l] < 0) begin
      worst = 9999;
      fail($sformatf("qualifying miss of line %h never entered an MSHR", line_of(miss.addr)));
      continue;
    end
    wait_time = int'(entry_cycle[l] - miss.handshake);
    if (wait_time > int'(worst)) worst = wait_time;
    if (recent != 0) begin
      behind_recent++;
      if (wait_time > behind_worst) behind_worst = wait_time;
    end
    check(wait_time <= 16, $sformatf(
          "qualifying %s miss of line %h (bank %0d, set %0d) entered an MSHR %0d cycles after its handshake",
          miss.write ? "write" : "read",
          miss.addr >> 6,
          miss.bank,
          miss.set,
          wait_time
          ));
  end

  // Every measured line is a first access, so every one must allocate
  check(entered == issued_count, $sformatf(
        "%0d of %0d misses of the measured partition were seen to allocate", entered, issued_count
        ));
  check(tenant_peak >= MSHRS_PER_BANK - 6, $sformatf(
        "the streaming tenant held at most %0d memory reads in one bank", tenant_peak));
  check(qualified >= samples / 2, $sformatf(
        "only %0d of %0d misses met the conditions of the bound, at least %0d needed",
        qualified,
        issued_count,
        samples / 2
        ));
  $display(
      "tb_top: bound conditions failed: start %0d, minimum %0d, set or chain %0d, older urgent %0d, urgent write %0d, set taken %0d, INIT_DONE %0d, commit %0d, slowest entry of those held out %0d cycles",
      failed_condition[0], failed_condition[1], failed_condition[2], failed_condition[3],
      failed_condition[4], failed_condition[5], failed_condition[6], failed_condition[7],
      worst_excluded);
  $display(
      "tb_top: held out by older urgent lookups only, by the number possibly untaken at cycle 2: 1: %0d (slowest %0d cycles), 2: %0d (%0d), 3 or more: %0d (%0d)",
      ahead_count[1], ahead_worst[1], ahead_count[2], ahead_worst[2], ahead_count[3],
      ahead_worst[3]);
  $display(
      "tb_top: qualifying misses behind an older urgent lookup taken after cycle -2: %0d (slowest %0d cycles)",
      behind_recent, behind_worst);
  $display(
      "tb_top: TARGET reserved minimum, conditions checked: %0d of %0d misses qualify (%0.1f%%), slowest MSHR entry %0d cycles (target 16), tenant up to %0d reads in a bank",
      qualified, issued_count,
      100.0 * real'(qualified) / real'(issued_count + (issued_count == 0)), worst, tenant_peak);
  bound_fast = -1;
  bound_part = -1;
  quiet_ddr();
endtask

// =============================================================================
// Forced waits on a write-back buffer held by a partition without tokens
// =============================================================================
// Partition a has an empty mask and a maximum share of 1/256, so its partial
// writes go to bank 0's WBB as entries charged to a, and they leave at most
// one line every 512 cycles of their own accord. Port counts give the entries
// a holds there: its B responses upstream, less the B responses of its lines
// from memory.
int                 forced_part = -1;
int unsigned        forced_handed;
int unsigned        forced_issued;
int unsigned        forced_drained;
bit                 forced_mem_id    [ 64];
logic        [63:0] forced_in_wbb    [  $];
logic        [63:0] forced_aw_line   [256] [$];
bit                 forced_feeding;

function automatic bit forced_line(input logic [63:0] addr);
  /*verilator no_inline_task*/
  return forced_part >= 0 && (tag_of(addr) >> 12) == 64'(forced_part);
endfunction

always @(posedge clk) begin
  if (rst_n && forced_part >= 0) begin
    if (s_axi_awvalid && s_axi_awready)
      forced_aw_line[s_axi_awid].push_back(
          int'(s_axi_awuser[5:0]) == forced_part ? 64'(s_axi_awaddr) : '1);
    if (s_axi_bvalid && s_axi_bready && forced_aw_line[s_axi_bid].size() != 0) begin
      logic [63:0] addr;
      addr = forced_aw_line[s_axi_bid].pop_front();
      if (addr != '1) begin
        forced_handed++;
        forced_in_wbb.push_back(addr);
      end
    end
    if (m_axi_awvalid && m_axi_awready) begin
      forced_mem_id[m_axi_awid] = forced_line(64'(m_axi_awaddr));
      if (forced_mem_id[m_axi_awid]) begin
        forced_issued++;
        foreach (forced_in_wbb[i])
        if (line_of(forced_in_wbb[i]) == line_of(64'(m_axi_awaddr))) begin
          forced_in_wbb.delete(i);
          break;
        end
      end
    end
    if (m_axi_bvalid && m_axi_bready && forced_mem_id[m_axi_bid]) begin
      forced_mem_id[m_axi_bid] = 0;
      forced_drained++;
    end
  end
end

function automatic int forced_held();
  /*verilator no_inline_task*/
  return int'(forced_handed) - int'(forced_drained);
endfunction

// Partial writes of a to fresh lines of bank 0, so that an entry freed by
// another partition is taken again by a. With own_waiting set a keeps up to
// six writes outstanding, whose fills wait for WBB entries of their own.
// Otherwise a writes one line at a time and only while the WBB has room.
task automatic feed_forced(input int core, input int partition, input bit own_waiting);
  /*verilator no_inline_task*/
  int unsigned k;
  k = 0;
  while (forced_feeding) begin
    bit room;
    room = own_waiting ? cores[core].outstanding < 6 :
        cores[core].outstanding == 0 && forced_held() < WBB_ENTRIES;
    if (cores[core].directed.size() == 0 && room) begin
      write_req(core, core * 16 + int'(k % 16), line_addr(
                0, 1 + int'(k % (SETS_PER_BANK - 1)), part_tag(partition, 100 + k)), partition,
                random_strobes());
      k++;
    end
    @(posedge clk);
  end
endtask

// Wait until every entry of bank 0's WBB is one of a's
task automatic forced_wait_full(input string what);
  /*verilator no_inline_task*/
  int unsigned waited;
  waited = 0;
  while (forced_held() < WBB_ENTRIES && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  check(forced_held() == WBB_ENTRIES, $sformatf(
        "%s: partition %0d holds %0d WBB entries of bank 0, not all %0d",
        what,
        forced_part,
        forced_held(),
        WBB_ENTRIES
        ));
endtask

// One wait: its length and one of a's lines issued by force during it
function automatic void forced_result(input string what, input longint start, input longint finish,
                                      input int unsigned issued_before, ref int worst);
  /*verilator no_inline_task*/
  int length;
  length = finish < 0 ? 99999 : int'(finish - start);
  if (length > worst) worst = length;
  $display("tb_top: forced wait %s from cycle %0d: %0d cycles, %0d lines of partition %0d issued",
           what, start, length, forced_issued - issued_before, forced_part);
  check(length <= 1000, $sformatf("%s waited %0d cycles for the WBB, limit 1,000", what, length));
  check(forced_issued > issued_before, $sformatf(
        "%s ended with no line of partition %0d issued", what, forced_part));
endfunction

// Cycle of the response of the last request accepted from a core
task automatic forced_response(input int core, input int unsigned limit, output longint finish);
  /*verilator no_inline_task*/
  int unsigned waited;
  waited = 0;
  finish = -1;
  while ((cores[core].directed.size() != 0 || cores[core].head != null ||
          cores[core].outstanding != 0) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited < limit) finish = cycle;
endtask

task automatic test_forced_waits();
  /*verilator no_inline_task*/
  int                 a;
  int                 r;
  int                 worst;
  int unsigned        issued_before;
  int unsigned        quiet_issued;
  longint             start;
  longint             finish;
  bit                 own_waiting;
  logic        [63:0] victim;
  logic        [63:0] line;
  maint_op_t          request;

  a = 2;
  r = 1;
  wait_init_done();

  // a: empty mask, 1/256 of the port, four MSHRs. r: one way, full share.
  set_shadow(a, '0);
  set_shadow(r, way_bit(0));
  commit_masks();
  apb_write(REG_IRQ_ENABLE, 32'(1) << STATUS_MAINT_DONE);
  apb_write(part_reg(a, PART_BW), (32'd1 << 16) | 32'd0);
  set_mshr(a, 0, 4);
  u_ddr.set_read_latency(40, 80, 0);
  u_ddr.write_latency_min = 20;
  u_ddr.write_latency_max = 40;

  forced_part    = a;
  forced_handed  = 0;
  forced_issued  = 0;
  forced_drained = 0;
  forced_in_wbb.delete();
  forced_feeding = 1;
  own_waiting = plusarg_int("own_waiting", 1) != 0;
  fork
    feed_forced(6, a, own_waiting);
  join_none
  worst = 0;

  // Clean completion, which forces every entry valid at the end of its walk.
  // Sixteen forced lines leave a's buckets at their bottom.
  forced_wait_full("clean");
  issued_before = forced_issued;
  request = '{OP_CLEAN, SCOPE_PARTITION, 0, 0, 0, 0, 0, r};
  start = cycle;
  maint_start(request);
  maint_wait_irq(1000, "clean over a full WBB", finish);
  forced_result("clean completion", start, irq === 1'b1 ? finish : -1, issued_before, worst);
  maint_finish("clean over a full WBB");

  // Partition a at zero tokens issues nothing of its own accord
  forced_wait_full("quiet window");
  quiet_issued = forced_issued;
  wait_cycles(1000);
  check(forced_issued == quiet_issued, $sformatf(
        "partition %0d issued %0d lines with its buckets at the bottom",
        a,
        forced_issued - quiet_issued
        ));

  // Fills of r: a full-line write over an invalid way, which reserves an
  // entry for its dirty data, then one with that line as its dirty victim
  victim = line_addr(0, 2, part_tag(r, 10));
  forced_wait_full("fill over an invalid way");
  issued_before = forced_issued;
  start = cycle;
  write_req(0, 0, victim, r, '1);
  forced_response(0, 2000, finish);
  forced_result("fill of a full-line write", start, finish, issued_before, worst);
  forced_wait_full("fill with a dirty victim");
  issued_before = forced_issued;
  start = cycle;
  write_req(0, 1, line_addr(0, 2, part_tag(r, 11)), r, '1);
  forced_response(0, 2000, finish);
  forced_result("fill with a dirty victim", start, finish, issued_before, worst);

  // Read of r that finds a's partial entry and waits for its B
  forced_wait_full("read");
  line = forced_in_wbb[$];
  issued_before = forced_issued;
  start = cycle;
  read_req(5, 80, line, r);
  forced_response(5, 2000, finish);
  forced_result("read behind a partial entry", start, finish, issued_before, worst);
  check(writes_of(line) != 0, $sformatf("entry of line %h was never written to memory", line >> 6));

  // Write-around of r: its write waits on an MSHR whose fetch fails
  forced_wait_full("write-around");
  line = line_addr(0, 3, part_tag(r, 12));
  u_ddr.add_error_range(line_of(line), line_of(line), 2'b10, 1, 0);
  issued_before = forced_issued;
  for (int k = 0; k < MSHR_TARGETS; k++) read_req(1 + k, (1 + k) * 16, line, r);
  wait_cycles(4);
  start = cycle;
  write_req(7, 112, line, r, random_strobes());
  forced_response(7, 2000, finish);
  forced_result("write-around", start, finish, issued_before, worst);
  for (int k = 0; k < MSHR_TARGETS; k++) drain_core(1 + k, 20000);
  u_ddr.range_count = 0;
  wait_memory_write(line, 0, 20000, "write-around");
  check(mem_last_strobes.exists(line_of(line)) && mem_last_strobes[line_of(line)] != '1,
        "the write-around did not leave with its own strobes");

  // Walker set op cleaning r's dirty line, then its completion
  forced_wait_full("set op");
  issued_before = forced_issued;
  request = '{OP_CLEAN, SCOPE_SET_WAY, 0, 2, 0, 0, 0, 0};
  start = cycle;
  maint_start(request);
  maint_wait_irq(1000, "set and way clean over a full WBB", finish);
  forced_result("walker set op and completion", start, irq === 1'b1 ? finish : -1, issued_before,
                worst);
  maint_finish("set and way clean over a full WBB");

  // Give a its share back and let everything leave
  forced_feeding = 0;
  drain_core(6, 20000);
  apb_write(part_reg(a, PART_BW), 32'd256 << 16);
  drain(50000);
  drain_memory();
  forced_part = -1;
  $display("tb_top: TARGET forced waits: longest %0d cycles (limit 1000)", worst);
  quiet_ddr();
endtask

// =============================================================================
// Monitor curves under uneven traffic
// =============================================================================
// Zipf reuse over lines that are placed on random global sets, so every set
// sees its own sequence and the sampled sets stand for the others only on
// average. Tags carry the partition above a 16-bit line index.
task automatic curve_uneven(input int core, input int partition, input int group,
                            input int unsigned lines, input int unsigned count);
  /*verilator no_inline_task*/
  int unsigned place[];
  place = new[lines];
  foreach (place[j]) place[j] = $urandom % GLOBAL_SETS;
  cores[core].zipf_lines = lines;
  for (int unsigned n = 0; n < count; n++) begin
    int unsigned rank;
    int unsigned global_index;
    rank = cores[core].zipf_rank();
    global_index = place[rank];
    wait_queue_below(core, 16);
    group_req(core, core * 16 + int'(n % 16), line_addr(
              global_index % NUM_BANKS, global_index / NUM_BANKS, (64'(partition) << 16) | 64'(rank)
              ), partition, group, 0);
  end
endtask

task automatic test_monitor_curve_uneven();
  /*verilator no_inline_task*/
  int              partition    [NUM_GROUPS];
  int unsigned     lines        [NUM_GROUPS];
  int unsigned     count;
  longint unsigned snap_accesses[NUM_GROUPS];
  longint unsigned snap_hits    [NUM_GROUPS] [16];
  real             worst;
  int              worst_group;
  int              worst_ways;
  int unsigned     compared;

  wait_init_done();
  curve_model = new(NUM_BANKS, SETS_PER_BANK, NUM_WAYS, SAMPLED_SETS, ADDR_WIDTH);
  u_sb.model.lru = curve_model;
  u_ddr.set_read_latency(4, 20, 0);
  apb_write(REG_EPOCH_LENGTH, 32'h7FFF_FFFF);
  count = plusarg_int("accesses", 40000);
  lines = '{2048, 8192, 16384, 32768};
  for (int g = 0; g < NUM_GROUPS; g++) begin
    partition[g] = (3 + 5 * g) % NUM_PARTITIONS;
    apb_write(mon_reg(g, MON_CTRL), (32'(partition[g]) << 8) | 32'h1);
    curve_model.bind_group(g, 1, partition[g]);
    cores[g].max_outstanding = 16;
  end

  fork
    curve_uneven(0, partition[0], 0, lines[0], count);
    curve_uneven(1, partition[1], 1, lines[1], count);
    curve_uneven(2, partition[2], 2, lines[2], count);
    curve_uneven(3, partition[3], 3, lines[3], count);
  join
  drain(400000);
  read_snapshot(snap_accesses, snap_hits);

  // Snapshot exact on the sampled sets, scaled curve against the full cache
  worst       = -1.0;
  worst_group = -1;
  worst_ways  = -1;
  compared    = 0;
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
      compared++;
      if (error > worst) begin
        worst       = error;
        worst_group = g;
        worst_ways  = w;
      end
      $display("tb_top: group %0d at %2d ways: monitor curve %0d, full-cache misses %0d (%0.1f%%)",
               g, w, scaled, full, 100.0 * error);
      check(error <= 0.10, $sformatf(
            "group %0d at %0d ways: monitor curve %0d, full-cache misses %0d (%0.1f%%)",
            g,
            w,
            scaled,
            full,
            100.0 * error
            ));
    end
  end
  check(compared != 0, "no way count had 1,000 full-cache misses");
  $display(
      "tb_top: TARGET monitor worst curve error, uneven sets: %0.1f%% (group %0d, %0d ways, %0d way counts compared, 1 in %0d sampling)",
      100.0 * worst, worst_group, worst_ways, compared, SAMPLE_RATIO);
  u_sb.model.lru = null;
  quiet_ddr();
endtask

// =============================================================================
// Dispatch
// =============================================================================
function automatic bit is_bound_test(input string name);
  /*verilator no_inline_task*/
  return name inside {"top_min_entry_bound", "top_forced_waits", "top_monitor_curve_uneven"};
endfunction

task automatic run_bound_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "top_min_entry_bound": test_min_entry_bound();
    "top_forced_waits": test_forced_waits();
    "top_monitor_curve_uneven": test_monitor_curve_uneven();
    default: $fatal(1, "tb_top: unknown test %s", name);
  endcase
endtask
