// =============================================================================
// tb_top_tests_drain.svh : forced-drain corners of write-arounds and fills
// =============================================================================

// =============================================================================
// Memory-side counts by partition
// =============================================================================
// The drain tests tag every line with its partition (part_tag), so the
// charged partition of a memory write is read from its address.
int unsigned drain_aw_lines[64];
int unsigned drain_b_lines [64];
longint      drain_last_aw [64];
longint      drain_last_b  [64];
int          drain_aw_owner[64];
longint      drain_error_at[logic [63:0]];

// Lines that get a write-around of r and one of a. The entry of a counts
// among a's entries from its B upstream, but its address is r's, so it is
// counted out when both writes of the line have left.
int          drain_shared_b[logic [63:0]];

function automatic int drain_owner(input logic [63:0] addr);
  /*verilator no_inline_task*/
  return int'((tag_of(addr) >> 12) & 64'h3F);
endfunction

function automatic void drain_clear();
  /*verilator no_inline_task*/
  foreach (drain_aw_lines[p]) begin
    drain_aw_lines[p] = 0;
    drain_b_lines[p]  = 0;
    drain_last_aw[p]  = -1;
    drain_last_b[p]   = -1;
  end
  drain_error_at.delete();
  drain_shared_b.delete();
  tb_top_drain_pkg::retry_notices.delete();
  tb_top_drain_pkg::own_only_cycles   = 0;
  tb_top_drain_pkg::own_only_episodes = 0;
  tb_top_drain_pkg::own_only_first    = -1;
endfunction

always @(posedge clk) begin
  if (rst_n) begin
    if (m_axi_awvalid && m_axi_awready) begin
      drain_aw_owner[m_axi_awid] = drain_owner(64'(m_axi_awaddr));
      drain_aw_lines[drain_aw_owner[m_axi_awid]]++;
      drain_last_aw[drain_aw_owner[m_axi_awid]] = cycle;
    end
    if (m_axi_bvalid && m_axi_bready) begin
      drain_b_lines[drain_aw_owner[m_axi_bid]]++;
      drain_last_b[drain_aw_owner[m_axi_bid]] = cycle;
      if (drain_shared_b.exists(aw_id_line[m_axi_bid])) begin
        drain_shared_b[aw_id_line[m_axi_bid]]++;
        if (drain_shared_b[aw_id_line[m_axi_bid]] == 2) begin
          forced_drained++;
          drain_shared_b.delete(aw_id_line[m_axi_bid]);
        end
      end
    end
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rresp != 2'b00)
      drain_error_at[ar_id_line[m_axi_rid]] = cycle;
  end
end

// One request on its own core, and the cycle of its response
task automatic drain_request(input int core, input int id, input bit write, input logic [63:0] addr,
                             input int partition, input logic [63:0] strobes,
                             input int unsigned limit, output longint finish);
  /*verilator no_inline_task*/
  if (write) write_req(core, id, addr, partition, strobes);
  else read_req(core, id, addr, partition);
  forced_response(core, limit, finish);
  check(finish >= 0, $sformatf(
        "%s of line %h by partition %0d not answered within %0d cycles",
        write ? "write" : "read",
        line_of(
            addr
        ),
        partition,
        limit
        ));
endtask

// Every read of a line accepted, and time for the last to merge, so that a
// write queued next finds the target list full
task automatic wait_reads_taken(input logic [63:0] addr);
  /*verilator no_inline_task*/
  int unsigned waited;
  waited = 0;
  while ((!read_handshake.exists(
      line_of(addr)
  ) || read_handshake[line_of(
      addr
  )].size() < MSHR_TARGETS) && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(8);
endtask

// =============================================================================
// Write-arounds whose refusals overwrite each other
// =============================================================================
// Partition a holds bank 0's WBB with partial bypass writes at a maximum
// share of 1/256, as in the forced-wait test. Partition r fills the target
// list of a miss whose fetch fails and queues a write behind it, so the
// write is released to find its line nowhere and becomes a write-around
// that the WBB refuses. In even rounds q does the same on another line a
// few cycles later. In odd rounds a itself queues a write behind r's, whose
// refusal names a partition that only has entries of its own to drain.
task automatic test_drain_waround_overwrite();
  /*verilator no_inline_task*/
  int          a;
  int          r;
  int          q;
  int unsigned rounds;
  int unsigned by_other;
  int unsigned by_owner;
  int          worst;

  a = 2;
  r = 1;
  q = 3;
  rounds = plusarg_int("rounds", 12);
  wait_init_done();
  drain_clear();

  set_shadow(a, '0);
  set_shadow(r, way_bit(0));
  set_shadow(q, way_bit(1));
  commit_masks();
  apb_write(part_reg(a, PART_BW), (32'd1 << 16) | 32'd0);
  set_mshr(a, 0, 4);
  u_ddr.set_read_latency(60, 60, 0);
  u_ddr.write_latency_min = 20;
  u_ddr.write_latency_max = 40;

  forced_part    = a;
  forced_handed  = 0;
  forced_issued  = 0;
  forced_drained = 0;
  forced_in_wbb.delete();
  forced_feeding = 1;
  fork
    feed_forced(6, a, 0);
  join_none

  by_other = 0;
  by_owner = 0;
  worst    = 0;
  for (int k = 0; k < int'(rounds); k++) begin
    logic        [63:0] line_r;
    logic        [63:0] line_q;
    longint             finish_r;
    longint             finish_q;
    int                 second;
    int unsigned        offset;
    int unsigned        first_notice;
    int                 wait_r;
    int                 wait_q;
    bit                 overlap;

    second = k % 2 == 0 ? q : a;
    offset = 3 * (k / 2);
    line_r = line_addr(0, 3 + 2 * k, part_tag(r, 200 + k));
    line_q = second == q ? line_addr(0, 4 + 2 * k, part_tag(q, 300 + k)) : line_r;
    forced_wait_full($sformatf("round %0d", k));
    if (second == a) drain_shared_b[line_of(line_r)] = 0;
    u_ddr.range_count = 0;
    u_ddr.add_error_range(line_of(line_r), line_of(line_r), 2'b10, 1, 0);
    u_ddr.add_error_range(line_of(line_q), line_of(line_q), 2'b10, 1, 0);
    first_notice = tb_top_drain_pkg::retry_notices.size();

    // The write of a waits for its own tokens, so only r's is timed there
    fork
      begin
        for (int t = 0; t < MSHR_TARGETS; t++) read_req(1, 16 + t, line_r, r);
        wait_reads_taken(line_r);
        drain_request(2, 32, 1, line_r, r, random_strobes(), 3000, finish_r);
      end
      begin
        if (second == q) begin
          wait_cycles(offset);
          for (int t = 0; t < MSHR_TARGETS; t++) read_req(3, 48 + t, line_q, q);
          wait_reads_taken(line_q);
          drain_request(4, 64, 1, line_q, q, random_strobes(), 3000, finish_q);
        end else begin
          wait_reads_taken(line_r);
          wait_cycles(1 + offset);
          drain_request(4, 64, 1, line_r, a, random_strobes(), 40000, finish_q);
        end
      end
    join
    drain_core(1, 20000);
    drain_core(3, 20000);

    // Each write-around is timed from the failed fetch that released it
    wait_r = drain_error_at.exists(line_of(line_r)) && finish_r >= 0 ?
        int'(finish_r - drain_error_at[line_of(line_r)]) : 99999;
    wait_q = drain_error_at.exists(line_of(line_q)) && finish_q >= 0 ?
        int'(finish_q - drain_error_at[line_of(line_q)]) : 99999;
    if (wait_r > worst) worst = wait_r;
    if (second == q && wait_q > worst) worst = wait_q;
    check(wait_r <= 1000 && (second == a || wait_q <= 1000), $sformatf(
          "round %0d: write-arounds of partitions %0d and %0d answered %0d and %0d cycles after their fetches failed, limit 1,000 for %0d",
          k,
          r,
          second,
          wait_r,
          wait_q,
          second == a ? r : q
          ));

    // A refusal of the second partition that arrives while r's write still
    // waits, or the reverse, is the overwrite this test is after
    overlap = 0;
    for (int i = int'(first_notice); i < tb_top_drain_pkg::retry_notices.size(); i++)
    for (int j = i + 1; j < tb_top_drain_pkg::retry_notices.size(); j++) begin
      tb_top_drain_pkg::notice_t early;
      tb_top_drain_pkg::notice_t late;
      longint                    early_finish;
      early = tb_top_drain_pkg::retry_notices[i];
      late = tb_top_drain_pkg::retry_notices[j];
      early_finish = early.partition == r ? finish_r : finish_q;
      if (late.partition != early.partition && late.partition inside {r, second} &&
          early.partition inside {r, second} && (early_finish < 0 || late.cycle < early_finish))
        overlap = 1;
    end
    if (overlap && second == q) by_other++;
    if (overlap && second == a) by_owner++;
    $display(
        "tb_top: round %0d, %s %0d cycles later: write-arounds answered %0d and %0d cycles after the failed fetches, %0d refusals%s",
        k, second == q ? "other partition" : "WBB owner", offset, wait_r, wait_q,
        tb_top_drain_pkg::retry_notices.size() - first_notice,
        overlap ? ", one overwriting the other's wait" : "");
    u_ddr.range_count = 0;
  end

  forced_feeding = 0;
  drain_core(6, 20000);
  apb_write(part_reg(a, PART_BW), 32'd256 << 16);
  drain(50000);
  drain_memory();
  forced_part = -1;
  $display(
      "tb_top: CORNER write-around refusal overwriting another's wait: %0d rounds with another partition, %0d with the WBB owner, of %0d; slowest timed write-around %0d cycles",
      by_other, by_owner, rounds, worst);
  check(by_other != 0 && by_owner != 0, $sformatf(
        "a refusal overwrote a waiting write-around in %0d rounds with another partition and %0d with the WBB owner",
        by_other,
        by_owner
        ));
  quiet_ddr();
endtask

// =============================================================================
// A fill needing two entries with only its own partition's entries left
// =============================================================================
// Partitions f and h each hold one way of bank 0, g writes in bypass mode,
// and all three drop to a maximum share of 1/256 once their dirty lines are
// in place. The fetch of f's partial write to X, whose way holds f's dirty
// line, is issued and its failed response held back. Bypass writes of g
// then force out entries of h and f until both buckets are at their bottom,
// and new victims leave the WBB with 15 entries of f and one of h. When the
// fetch fails, the fill of X needs two entries, so the drain forces h's
// entry for it and the fill holds that one with only f's entries left. A
// bypass write of g follows, which the drain should serve by forcing one of
// f's entries rather than wait for f's own tokens.
localparam int DRAIN_SETS_USED = 24;
localparam int DRAIN_SET_X = 50;

int drain_victim_tag[64];
int drain_handed    [64];

// Entries a partition holds in the WBB, and those not yet issued
function automatic int drain_pending(input int partition);
  /*verilator no_inline_task*/
  return drain_handed[partition] - int'(drain_b_lines[partition]);
endfunction

function automatic int drain_unissued(input int partition);
  /*verilator no_inline_task*/
  return drain_handed[partition] - int'(drain_aw_lines[partition]);
endfunction

// A full-line write of f or h to its way of the next set, which evicts the
// dirty line that the previous write left there
task automatic drain_victim(input int core, input int partition, output longint finish);
  /*verilator no_inline_task*/
  int index;
  index = drain_victim_tag[partition]++;
  drain_request(core, core * 16, 1, line_addr(
                0, 1 + index % DRAIN_SETS_USED, part_tag(partition, index)), partition, '1, 6000,
                finish);
  if (index >= DRAIN_SETS_USED && finish >= 0) drain_handed[partition]++;
  wait_cycles(12);
endtask

// A partial write of g in bypass mode, handed to the WBB before its B
task automatic drain_bypass(input int core, input int partition, output longint finish);
  /*verilator no_inline_task*/
  int index;
  index = drain_victim_tag[partition]++;
  drain_request(core, core * 16 + index % 16, 1, line_addr(
                0, 60 + index % 4, part_tag(partition, index)), partition, random_strobes(), 6000,
                finish);
  if (finish >= 0) drain_handed[partition]++;
  wait_cycles(12);
endtask


task automatic test_drain_fill_two_entries();
  /*verilator no_inline_task*/
  int            f;
  int            h;
  int            g;
  int            depth;
  int            other;
  bit            composed;
  longint        finish;
  longint        release_cycle;
  longint        other_forced_at;
  longint        f_finish;
  longint        g_finish;
  longint        g_start;
  logic   [63:0] line_x;
  bit            corner;

  f = 2;
  h = 4;
  g = 1;
  depth = 8;
  wait_init_done();
  drain_clear();
  foreach (drain_victim_tag[p]) begin
    drain_victim_tag[p] = 0;
    drain_handed[p]     = 0;
  end

  set_shadow(f, way_bit(0));
  set_shadow(h, way_bit(1));
  set_shadow(g, '0);
  commit_masks();
  u_ddr.set_read_latency(40, 80, 0);
  u_ddr.write_latency_min = 10;
  u_ddr.write_latency_max = 20;

  // Dirty lines of f and h in every set used, and f's line in X's set
  for (int s = 0; s < DRAIN_SETS_USED; s++) begin
    drain_victim(0, f, finish);
    drain_victim(1, h, finish);
  end
  drain_request(0, 1, 1, line_addr(0, DRAIN_SET_X, part_tag(f, 999)), f, '1, 2000, finish);

  // Then the shares drop to 1/256, with the buckets still full
  apb_write(part_reg(f, PART_BW), (32'd1 << 16) | 32'd0);
  apb_write(part_reg(h, PART_BW), (32'd1 << 16) | 32'd0);
  apb_write(part_reg(g, PART_BW), (32'd1 << 16) | 32'd0);

  // The fetch of X fails, and its response is held back until the WBB is set
  line_x = line_addr(0, DRAIN_SET_X, part_tag(f, 1000));
  u_ddr.add_error_range(line_of(line_x), line_of(line_x), 2'b10, 1, 0);
  u_ddr.rgap_percent = 100;
  write_req(5, 80, line_x, f, random_strobes());
  begin
    int unsigned waited;
    waited = 0;
    while (reads_of(
        line_x
    ) == 0 && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    check(reads_of(line_x) != 0, "the fetch of X was never issued");
  end

  // Each partition spends its saved bucket, then its entries stay. One of
  // g's, four of h's and eleven of f's fill the WBB in that age order.
  while (drain_unissued(g) < 1 && drain_handed[g] < 40) drain_bypass(2, g, finish);
  while (drain_unissued(h) < 4 && drain_handed[h] < 60) drain_victim(1, h, finish);
  while (drain_unissued(f) < WBB_ENTRIES - 5 && drain_handed[f] < 60) drain_victim(0, f, finish);

  // Bypass writes of g force the entries of h and then of f until every
  // entry is g's. The deeper buckets let f's debt grow to 11 lines, so f
  // issues nothing of its own for about 5,000 cycles after that.
  depth = 32;
  apb_write(REG_BURST, 32'(depth));
  while (drain_unissued(g) < WBB_ENTRIES && drain_handed[g] < 80) drain_bypass(2, g, finish);
  $display("tb_top: lines issued f %0d, h %0d, g %0d; entries held f %0d, h %0d, g %0d",
           drain_aw_lines[f], drain_aw_lines[h], drain_aw_lines[g], drain_unissued(f),
           drain_unissued(h), drain_unissued(g));

  // Fifteen entries of f, then one of g. A fill of f over a dirty line
  // reserves a second entry in case it installs nothing and frees it after,
  // so the slot left over goes to a bypass write of g, which needs one.
  while (drain_unissued(f) < WBB_ENTRIES - 1 && drain_handed[f] < 120) drain_victim(0, f, finish);
  wait_cycles(64);
  while (drain_pending(
      f
  ) + drain_pending(
      h
  ) + drain_pending(
      g
  ) < WBB_ENTRIES && drain_handed[g] < 120)
    drain_bypass(2, g, finish);
  wait_cycles(64);
  other = drain_unissued(h) == 1 ? h : g;
  composed = drain_unissued(f) == WBB_ENTRIES - 1 && drain_unissued(other) == 1 &&
      drain_pending(f) + drain_pending(h) + drain_pending(g) == WBB_ENTRIES;
  check(composed, $sformatf(
        "the WBB holds %0d entries of f (%0d not issued), %0d of h (%0d) and %0d of g (%0d), not 15 of f and one other",
        drain_pending(
            f
        ),
        drain_unissued(
            f
        ),
        drain_pending(
            h
        ),
        drain_unissued(
            h
        ),
        drain_pending(
            g
        ),
        drain_unissued(
            g
        )
        ));

  // The fetch fails now, and the fill of X waits for its two entries
  release_cycle = cycle;
  u_ddr.rgap_percent = 0;
  begin
    int unsigned waited;
    waited = 0;
    while (drain_last_b[other] < release_cycle && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
  end
  other_forced_at = drain_last_b[other];
  wait_cycles(8);

  // A bypass write of g while the fill of X holds its entry
  g_start = cycle;
  fork
    forced_response(5, 8000, f_finish);
    drain_request(2, 47, 1, line_addr(0, 60, part_tag(g, 500)), g, random_strobes(), 8000,
                  g_finish);
  join
  corner = composed && other_forced_at >= release_cycle && f_finish > other_forced_at + 8;
  $display(
      "tb_top: fetch of X failed at cycle %0d, the entry of partition %0d written back at %0d, fill of X done at %0d, bypass write of g answered %0d cycles after its start",
      drain_error_at.exists(line_of(line_x)) ? drain_error_at[line_of(line_x)] : -1, other,
      other_forced_at, f_finish, g_finish < 0 ? -1 : g_finish - g_start);
  $display(
      "tb_top: CORNER fill holding one entry with only its own partition's left: %s, drain for a fill with only own entries %0d cycles in %0d episodes",
      corner ? "reached" : "not reached", tb_top_drain_pkg::own_only_cycles,
      tb_top_drain_pkg::own_only_episodes);
  check(corner, "the fill of X never held one entry while only f's entries were left");
  check(g_finish >= 0 && g_finish - g_start <= 1000, $sformatf(
        "bypass write of partition %0d waited %0d cycles behind the fill of partition %0d, limit 1,000",
        g,
        g_finish < 0 ? -1 : g_finish - g_start,
        f
        ));
  check(f_finish >= 0 && f_finish - release_cycle <= 512 * (depth + 1) + 1000, $sformatf(
        "fill of X finished %0d cycles after its fetch failed", f_finish - release_cycle));

  // Shares back, and everything leaves
  apb_write(REG_BURST, 32'd8);
  apb_write(part_reg(f, PART_BW), 32'd256 << 16);
  apb_write(part_reg(h, PART_BW), 32'd256 << 16);
  apb_write(part_reg(g, PART_BW), 32'd256 << 16);
  u_ddr.range_count = 0;
  drain(50000);
  drain_memory();
  quiet_ddr();
endtask

// =============================================================================
// Dispatch
// =============================================================================
function automatic bit is_drain_test(input string name);
  /*verilator no_inline_task*/
  return name inside {"top_drain_waround_overwrite", "top_drain_fill_two_entries"};
endfunction

task automatic run_drain_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "top_drain_waround_overwrite": test_drain_waround_overwrite();
    "top_drain_fill_two_entries":  test_drain_fill_two_entries();
    default:                       $fatal(1, "tb_top: unknown test %s", name);
  endcase
endtask
