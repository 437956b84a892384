// =============================================================================
// tb_memport.sv : memory port testbench with miss-side and DDR models
// =============================================================================

`include "hw_l2_defs.vh"

module tb_memport #(
    parameter int NUM_BANKS      = 4,
    parameter int MSHRS_PER_BANK = 16,
    parameter int WBB_ENTRIES    = 16,
    parameter int NUM_PARTITIONS = 64,
    parameter int ADDR_WIDTH     = 40
);

  import hw_l2_ddr_pkg::*;

  // ===========================================================================
  // Widths and codes
  // ===========================================================================
  localparam int LINE_W = ADDR_WIDTH - 6;
  localparam int BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int PART_W = `HW_L2_PART_W;
  localparam int MSHR_W = `HW_L2_M_INDEX_W;
  localparam int WBB_W = `HW_L2_M_INDEX_W;
  localparam int ID_W = `HW_L2_M_ID_W;
  localparam int NUM_IDS = 1 << ID_W;
  localparam int MSHRS = NUM_BANKS * MSHRS_PER_BANK;
  localparam int ENTRIES = NUM_BANKS * WBB_ENTRIES;
  localparam int DATA_W = `HW_L2_M_DATA_W;
  localparam int STRB_W = `HW_L2_M_STRB_W;
  localparam int ROW_W = `HW_L2_S_DATA_W;
  localparam int ROW_STRB_W = `HW_L2_S_STRB_W;
  localparam logic [1:0] OKAY = `HW_L2_RESP_OKAY;
  localparam logic [1:0] SLVERR = `HW_L2_RESP_SLVERR;
  localparam logic [1:0] DECERR = `HW_L2_RESP_DECERR;
  // Non-forced writes that may still leave after a force is raised (pick
  // pipeline and AW register)
  localparam int FORCE_SLACK = 2;
  localparam int FORCE_PIPE = 3;
  localparam int STUCK_LIMIT = 4000;

  // Writes are served round-robin over partitions, and within a partition in
  // turn, so a write waits at most one lap of its own partition's candidates
  // (at most ENTRIES issues of that partition). Its wait in cycles grows with
  // the active partitions and the AW and W backpressure, so the cycle limit of
  // a write only catches a hang: ENTRIES x NUM_PARTITIONS issues at 16 cycles.
  localparam int WRITE_STUCK_LIMIT = ENTRIES * NUM_PARTITIONS * 16;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  `include "tb_memport_dut.svh"

  // The regulator at its reset settings (MIN 0, MAX 256, burst of 8 lines)
  // unless +min_share gives every partition a minimum. The forced entry of
  // each bank reaches the port by s_wr_force alone.
  int unsigned min_share = 0;
  longint      rd_hold_cycles = 0;
  longint      wr_hold_cycles = 0;

  always_comb begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      cfg_bw_min[p*9+:9] = 9'(min_share);
      cfg_bw_max[p*9+:9] = 9'd256;
    end
    cfg_burst   = 8'd8;
    s_wr_forced = '0;
  end

  // ===========================================================================
  // Settings
  // ===========================================================================
  int unsigned traffic_cycles = 6000;
  int unsigned read_percent = 10;  // chance per cycle that an idle MSHR raises a read
  int unsigned write_percent = 6;  // chance per cycle that a free entry takes a write
  int unsigned force_percent = 0;  // chance per cycle that a bank starts a forced drain
  int unsigned drop_late = 0;  // pending may stay one cycle longer after the issue
  int unsigned wdat_delay_max = 4;
  int unsigned wdat_ready_pct = 100;
  int unsigned free_delay_max = 8;
  int unsigned line_pool = 256;  // lines near the base, the rest fully random
  int unsigned resets = 0;
  bit          busy_mode = 0;
  int unsigned busy_warmup = 2000;
  int unsigned busy_window = 20000;
  int unsigned busy_turnaround = 12;
  int unsigned busy_target = 85;
  int unsigned watchdog_cycles = 200000;
  bit          first_cycle = 1;  // raise candidates in the first cycle after each reset
  bit          trace = 0;

  // ===========================================================================
  // Miss-side model state
  // ===========================================================================
  // A candidate stays PENDING from its raise to its last beat or its B
  typedef enum int {
    RD_IDLE,
    RD_PENDING,
    RD_FREE
  } rd_state_t;

  typedef enum int {
    WR_FREE,
    WR_PENDING,
    WR_RELEASE
  } wr_state_t;

  rd_state_t                        rd_state     [  MSHRS];
  logic            [    LINE_W-1:0] rd_line      [  MSHRS];
  logic            [    PART_W-1:0] rd_part      [  MSHRS];
  bit                               rd_issued    [  MSHRS];
  bit                               rd_ar_seen   [  MSHRS];
  int unsigned                      rd_fill_beats[  MSHRS];
  int unsigned                      rd_drop_at   [  MSHRS];
  longint unsigned                  rd_timer     [  MSHRS];
  longint unsigned                  rd_raised_at [  MSHRS];

  wr_state_t                        wr_state     [ENTRIES];
  logic            [    LINE_W-1:0] wr_line      [ENTRIES];
  logic            [    PART_W-1:0] wr_part      [ENTRIES];
  logic            [           1:0] wr_charge    [ENTRIES];
  logic            [     ROW_W-1:0] wr_data      [ENTRIES];
  logic            [ROW_STRB_W-1:0] wr_strb      [ENTRIES];
  bit                               wr_issued    [ENTRIES];
  int unsigned                      wr_passed    [ENTRIES];
  bit                               wr_aw_seen   [ENTRIES];
  int unsigned                      wr_w_beats   [ENTRIES];
  int unsigned                      wr_data_reqs [ENTRIES];
  int unsigned                      wr_drop_at   [ENTRIES];
  longint unsigned                  wr_timer     [ENTRIES];
  longint unsigned                  wr_order     [ENTRIES];
  longint unsigned                  wr_raised_at [ENTRIES];

  // Lines with an outstanding read or write
  int unsigned                      line_reads   [logic     [LINE_W-1:0]];
  bit                               line_write   [logic     [LINE_W-1:0]];

  // Expected memory
  logic            [     ROW_W-1:0] mirror       [logic     [LINE_W-1:0]];

  // Expected beats and responses, by AXI ID
  typedef struct {
    logic [DATA_W-1:0] data;
    logic [1:0]        resp;
  } rbeat_t;
  rbeat_t       rbeats  [NUM_IDS] [$];
  logic   [1:0] bresps  [NUM_IDS] [$];

  // AW order for W pairing
  int           aw_queue[      $];
  typedef struct {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } wbeat_t;
  wbeat_t wbeats[$];

  // Write data returns per bank
  typedef struct {
    int              entry;
    longint unsigned due;
  } wdat_t;
  wdat_t wdat_queue[NUM_BANKS][$];

  // Error log and charges
  typedef struct {
    logic [LINE_W-1:0] line;
    logic [1:0]        resp;
  } werr_t;
  werr_t                          werr_expected                    [        $];
  int                             charge_rd_issue                  [        $];
  int                             charge_rd_event                  [        $];
  int                             charge_wr_issue                  [        $];
  int                             charge_wr_event                  [        $];

  // Forced drains
  bit                             force_on                         [NUM_BANKS];
  int                             force_entry                      [NUM_BANKS];
  int unsigned                    force_others                     [NUM_BANKS];
  int unsigned                    force_age                        [NUM_BANKS];
  logic            [FORCE_PIPE:0] force_recent                     [NUM_BANKS];
  int unsigned                    force_wait_max;

  // Counters
  longint unsigned                cycle;
  longint unsigned                order_counter;
  int unsigned                    checks;
  int unsigned                    failures;
  int unsigned                    reset_cycles;
  bit                             traffic_on;
  int unsigned                    reads_done;
  int unsigned                    writes_done;
  int unsigned                    read_errors_seen;
  int unsigned                    write_errors_seen;
  int unsigned                    forced_issues;
  int unsigned                    force_overtakes;
  int unsigned                    first_cycle_raises;
  longint unsigned                ar_cycle                         [  NUM_IDS];
  int unsigned                    memory_latency_min = 'hffff_ffff;
  int unsigned                    memory_latency_max = 0;
  longint unsigned                issue_latency_sum;
  int unsigned                    issue_latency_max;
  int unsigned                    issue_latency_count;

  // ===========================================================================
  // Check helpers
  // ===========================================================================
  function automatic void fail(input string message);
    failures++;
    if (failures <= 40) $error("tb_memport: cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(input bit condition, input string message);
    if (condition) checks++;
    else fail(message);
  endfunction

  function automatic longint unsigned later(input int unsigned delay);
    return cycle + 64'(delay);
  endfunction

  function automatic logic [ROW_W-1:0] expected_row(input logic [LINE_W-1:0] line);
    if (mirror.exists(line)) return mirror[line];
    return default_line(64'(line));
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    logic [63:0] value;
    value = {$urandom, $urandom};
    if (($urandom % 4) != 0 && line_pool != 0)
      return LINE_W'(64'h0000_0001_0000 + 64'($urandom % line_pool));
    if (($urandom % 8) == 0) return LINE_W'({64{1'b1}} - 64'($urandom % 4));
    return LINE_W'(value);
  endfunction

  function automatic bit line_free(input logic [LINE_W-1:0] line, input bit for_write);
    if (line_write.exists(line)) return 0;
    if (for_write && line_reads.exists(line) && line_reads[line] != 0) return 0;
    return 1;
  endfunction

  function automatic logic [ROW_STRB_W-1:0] random_strobes();
    logic [ROW_STRB_W-1:0] value;
    case ($urandom % 4)
      0: value = '1;
      1: value = {$urandom, $urandom};
      2: value = {{32{1'b0}}, 32'($urandom)};
      default: value = {32'($urandom), {32{1'b0}}};
    endcase
    if (value == '0) value[0] = 1'b1;
    return value;
  endfunction

  function automatic logic [ID_W-1:0] read_id(input int index);
    return ID_W'(((index / MSHRS_PER_BANK) << MSHR_W) | (index % MSHRS_PER_BANK));
  endfunction

  function automatic logic [ID_W-1:0] write_id(input int index);
    return ID_W'(((index / WBB_ENTRIES) << WBB_W) | (index % WBB_ENTRIES));
  endfunction

  // Flat index of an AXI ID, or -1 when no bank or slot has it
  function automatic int read_index(input logic [ID_W-1:0] id);
    int bank;
    int slot;
    bank = int'(id) >> MSHR_W;
    slot = int'(id) & ((1 << MSHR_W) - 1);
    if (bank >= NUM_BANKS || slot >= MSHRS_PER_BANK) return -1;
    return bank * MSHRS_PER_BANK + slot;
  endfunction

  function automatic int write_index(input logic [ID_W-1:0] id);
    int bank;
    int slot;
    bank = int'(id) >> WBB_W;
    slot = int'(id) & ((1 << WBB_W) - 1);
    if (bank >= NUM_BANKS || slot >= WBB_ENTRIES) return -1;
    return bank * WBB_ENTRIES + slot;
  endfunction

  // Oldest entry of a bank still waiting for its issue
  function automatic int oldest_pending(input int bank);
    int best;
    best = -1;
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      int index;
      index = bank * WBB_ENTRIES + e;
      if (wr_state[index] == WR_PENDING && !wr_issued[index] &&
          (best < 0 || wr_order[index] < wr_order[best]))
        best = index;
    end
    return best;
  endfunction

  function automatic bit dut_idle();
    if (m_rd_issue_valid || m_wr_issue_valid || m_fill_valid != '0 || m_wr_done_valid != '0)
      return 0;
    if (m_werr_valid || m_charge_rd_valid || m_charge_wr_valid || m_wdat_req_valid != '0) return 0;
    return 1;
  endfunction

  function automatic bit models_idle();
    foreach (rd_state[i]) if (rd_state[i] != RD_IDLE) return 0;
    foreach (wr_state[i]) if (wr_state[i] != WR_FREE) return 0;
    return 1;
  endfunction

  // ===========================================================================
  // Reset of the testbench models
  // ===========================================================================
  function automatic void models_reset();
    // Writes in flight may or may not have reached memory
    foreach (wr_state[i]) begin
      if (wr_state[i] != WR_FREE) mirror[wr_line[i]] = u_ddr.backdoor_read(64'(wr_line[i]));
    end
    foreach (rd_state[i]) begin
      rd_state[i] = RD_IDLE;
      rd_issued[i] = 0;
      rd_ar_seen[i] = 0;
      rd_fill_beats[i] = 0;
    end
    foreach (wr_state[i]) begin
      wr_state[i] = WR_FREE;
      wr_issued[i] = 0;
      wr_aw_seen[i] = 0;
      wr_w_beats[i] = 0;
      wr_data_reqs[i] = 0;
    end
    line_reads.delete();
    line_write.delete();
    for (int id = 0; id < NUM_IDS; id++) begin
      rbeats[id].delete();
      bresps[id].delete();
    end
    aw_queue.delete();
    wbeats.delete();
    for (int b = 0; b < NUM_BANKS; b++) begin
      wdat_queue[b].delete();
      force_on[b] = 0;
      force_entry[b] = 0;
      force_others[b] = 0;
      force_age[b] = 0;
      force_recent[b] = '0;
    end
    werr_expected.delete();
    charge_rd_issue.delete();
    charge_rd_event.delete();
    charge_wr_issue.delete();
    charge_wr_event.delete();
  endfunction

  // ===========================================================================
  // Monitors and checks (sampled values of the cycle that ends at this edge)
  // ===========================================================================
  function automatic void on_read_issue();
    int index;
    index = int'(m_rd_issue_bank) * MSHRS_PER_BANK + int'(m_rd_issue_mshr);
    if (int'(m_rd_issue_bank) >= NUM_BANKS || int'(m_rd_issue_mshr) >= MSHRS_PER_BANK) begin
      fail($sformatf(
           "read issue of bank %0d MSHR %0d out of range", m_rd_issue_bank, m_rd_issue_mshr));
      return;
    end
    check(rd_state[index] == RD_PENDING && !rd_issued[index] && s_rd_pending[index], $sformatf(
          "read issue of bank %0d MSHR %0d that is not a pending candidate",
          m_rd_issue_bank,
          m_rd_issue_mshr
          ));
    rd_issued[index]  = 1;
    rd_drop_at[index] = (drop_late != 0 && ($urandom % 2) == 1) ? 2 : 1;
    charge_rd_issue.push_back(int'(rd_part[index]));
    if (cycle >= rd_raised_at[index]) begin
      int unsigned latency;
      latency = int'(cycle - rd_raised_at[index]);
      issue_latency_sum += 64'(latency);
      issue_latency_count++;
      if (latency > issue_latency_max) issue_latency_max = latency;
    end
  endfunction

  function automatic void on_write_issue();
    int index;
    int bank;
    bank  = int'(m_wr_issue_bank);
    index = bank * WBB_ENTRIES + int'(m_wr_issue_entry);
    if (bank >= NUM_BANKS || int'(m_wr_issue_entry) >= WBB_ENTRIES) begin
      fail($sformatf("write issue of bank %0d entry %0d out of range", bank, m_wr_issue_entry));
      return;
    end
    check(
        wr_state[index] == WR_PENDING && !wr_issued[index] && s_wr_pending[index], $sformatf(
        "write issue of bank %0d entry %0d that is not a pending candidate", bank, m_wr_issue_entry
        ));
    wr_issued[index]  = 1;
    wr_drop_at[index] = (drop_late != 0 && ($urandom % 2) == 1) ? 2 : 1;

    // Every other waiting candidate of the partition is passed over once more
    for (int j = 0; j < ENTRIES; j++) begin
      if (j != index && wr_state[j] == WR_PENDING && !wr_issued[j] && s_wr_pending[j]
          && wr_part[j] == wr_part[index]) begin
        wr_passed[j]++;
        check(wr_passed[j] <= ENTRIES, $sformatf(
              "write of bank %0d entry %0d passed over by %0d writes of its own partition",
              j / WBB_ENTRIES,
              j % WBB_ENTRIES,
              wr_passed[j]
              ));
      end
    end
    charge_wr_issue.push_back(int'(wr_part[index]));

    // Forced drains go ahead of every other write. A pick made before a force
    // was seen may still leave, so a force counts once it has been held for
    // FORCE_PIPE cycles, and a bank forced within that time is not unforced.
    if (force_on[bank] && s_wr_force[bank] && force_entry[bank] == int'(m_wr_issue_entry)) begin
      forced_issues++;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (force_on[b] && s_wr_force[b] && force_age[b] > FORCE_PIPE) begin
          if (b == bank) begin
            force_others[b]++;
            force_overtakes++;
            check(force_others[b] <= FORCE_SLACK, $sformatf(
                  "write of bank %0d entry %0d issued while its forced entry %0d waits",
                  bank,
                  m_wr_issue_entry,
                  force_entry[b]
                  ));
          end else if (force_recent[bank] == 0) begin
            force_others[b]++;
            force_overtakes++;
            check(force_others[b] <= FORCE_SLACK, $sformatf(
                  "write of unforced bank %0d entry %0d issued while bank %0d forced entry %0d waits",
                  bank,
                  m_wr_issue_entry,
                  b,
                  force_entry[b]
                  ));
          end
        end
      end
    end
  endfunction

  function automatic void on_ar();
    int index;
    index = read_index(axi_arid);
    if (index < 0) begin
      fail($sformatf("ARID %0h names no MSHR", axi_arid));
      return;
    end
    check(rd_state[index] == RD_PENDING && !rd_ar_seen[index], $sformatf(
          "AR of ID %0h without a pending candidate or a second time", axi_arid));
    check(axi_araddr == {rd_line[index], 6'b0}, $sformatf(
          "ARADDR %0h for ID %0h, expected line %0h", axi_araddr, axi_arid, rd_line[index]));
    check(
        axi_arlen == `HW_L2_M_LEN_LINE && axi_arsize == `HW_L2_SIZE_BEAT &&
          axi_arburst == `HW_L2_BURST_INCR,
        $sformatf("AR len %0d size %0d burst %0d", axi_arlen, axi_arsize, axi_arburst));
    check(
        axi_arcache == `HW_L2_M_CACHE && axi_arprot == 3'd0 && axi_arlock == 1'b0 &&
          axi_arqos == 4'd0,
        $sformatf(
        "AR cache %0h prot %0h lock %0b qos %0h", axi_arcache, axi_arprot, axi_arlock, axi_arqos));
    rd_ar_seen[index]  = 1;
    ar_cycle[axi_arid] = cycle;
  endfunction

  function automatic void on_aw();
    int index;
    index = write_index(axi_awid);
    if (index < 0) begin
      fail($sformatf("AWID %0h names no WBB entry", axi_awid));
      return;
    end
    check(wr_state[index] == WR_PENDING && !wr_aw_seen[index], $sformatf(
          "AW of ID %0h without a pending entry or a second time", axi_awid));
    check(axi_awaddr == {wr_line[index], 6'b0}, $sformatf(
          "AWADDR %0h for ID %0h, expected line %0h", axi_awaddr, axi_awid, wr_line[index]));
    check(
        axi_awlen == `HW_L2_M_LEN_LINE && axi_awsize == `HW_L2_SIZE_BEAT &&
          axi_awburst == `HW_L2_BURST_INCR,
        $sformatf("AW len %0d size %0d burst %0d", axi_awlen, axi_awsize, axi_awburst));
    check(
        axi_awcache == `HW_L2_M_CACHE && axi_awprot == 3'd0 && axi_awlock == 1'b0 &&
          axi_awqos == 4'd0,
        $sformatf(
        "AW cache %0h prot %0h lock %0b qos %0h", axi_awcache, axi_awprot, axi_awlock, axi_awqos));
    wr_aw_seen[index] = 1;
    aw_queue.push_back(index);
  endfunction

  // W beats pair with AWs in order, possibly ahead of them
  function automatic void pair_wbeats();
    while (wbeats.size() > 0 && aw_queue.size() > 0) begin
      int index;
      int half;
      index = aw_queue[0];
      half  = int'(wr_w_beats[index]);
      check(wbeats[0].data == wr_data[index][half*DATA_W+:DATA_W], $sformatf(
            "W beat %0d of ID %0h: data differs from the WBB row", half, write_id(index)));
      check(wbeats[0].strb == wr_strb[index][half*STRB_W+:STRB_W], $sformatf(
            "W beat %0d of ID %0h: strobes %0h, expected %0h",
            half,
            write_id(
                index
            ),
            wbeats[0].strb,
            wr_strb[index][half*STRB_W+:STRB_W]
            ));
      check(wbeats[0].last == (half == 1), $sformatf(
            "W beat %0d of ID %0h: WLAST %0b", half, write_id(index), wbeats[0].last));
      void'(wbeats.pop_front());
      wr_w_beats[index]++;
      if (wr_w_beats[index] == 2) void'(aw_queue.pop_front());
    end
  endfunction

  function automatic void on_r();
    int index;
    rbeat_t beat;
    index = read_index(axi_rid);
    if (index < 0 || !rd_ar_seen[index]) begin
      fail($sformatf("R beat of ID %0h without its AR", axi_rid));
      return;
    end
    beat.data = axi_rdata;
    beat.resp = axi_rresp;
    rbeats[axi_rid].push_back(beat);

    // Memory latency of the first beat
    if (rbeats[axi_rid].size() == 1 && rd_fill_beats[index] == 0) begin
      int unsigned latency;
      latency = int'(cycle - ar_cycle[axi_rid]);
      if (latency < memory_latency_min) memory_latency_min = latency;
      if (latency > memory_latency_max) memory_latency_max = latency;
    end
  endfunction

  function automatic void on_b();
    int index;
    index = write_index(axi_bid);
    if (index < 0 || !wr_aw_seen[index]) begin
      fail($sformatf("B of ID %0h without its AW", axi_bid));
      return;
    end
    bresps[axi_bid].push_back(axi_bresp);
    if (axi_bresp != OKAY) begin
      werr_t entry;
      entry.line = wr_line[index];
      entry.resp = axi_bresp;
      werr_expected.push_back(entry);
    end
  endfunction

  function automatic void on_fill();
    int bank;
    int index;
    logic [ID_W-1:0] id;
    rbeat_t expected;
    logic [ROW_W-1:0] row;
    check($onehot(m_fill_valid), $sformatf("m_fill_valid %b has more than one bank", m_fill_valid));
    bank = 0;
    for (int b = 0; b < NUM_BANKS; b++) if (m_fill_valid[b]) bank = b;
    if (int'(m_fill_mshr) >= MSHRS_PER_BANK) begin
      fail($sformatf("fill of bank %0d MSHR %0d out of range", bank, m_fill_mshr));
      return;
    end
    index = bank * MSHRS_PER_BANK + int'(m_fill_mshr);
    id = read_id(index);
    if (rd_state[index] != RD_PENDING || rbeats[id].size() == 0) begin
      fail($sformatf("fill of bank %0d MSHR %0d with no R beat outstanding", bank, m_fill_mshr));
      return;
    end
    expected = rbeats[id].pop_front();
    check(m_fill_beat == rd_fill_beats[index][0], $sformatf(
          "fill of bank %0d MSHR %0d: beat index %0d, expected %0d",
          bank,
          m_fill_mshr,
          m_fill_beat,
          rd_fill_beats[index]
          ));
    check(m_fill_resp == expected.resp, $sformatf(
          "fill of bank %0d MSHR %0d: resp %0d, RRESP was %0d",
          bank,
          m_fill_mshr,
          m_fill_resp,
          expected.resp
          ));
    check(m_fill_data == expected.data, $sformatf(
          "fill of bank %0d MSHR %0d: data differs from the R beat", bank, m_fill_mshr));
    row = expected_row(rd_line[index]);
    if (expected.resp == OKAY)
      check(m_fill_data == row[rd_fill_beats[index]*DATA_W+:DATA_W], $sformatf(
            "fill of bank %0d MSHR %0d beat %0d: data differs from memory line %0h",
            bank,
            m_fill_mshr,
            rd_fill_beats[index],
            rd_line[index]
            ));
    else read_errors_seen++;
    rd_fill_beats[index]++;
    if (rd_fill_beats[index] == 2) begin
      check(rd_issued[index] && rd_ar_seen[index], $sformatf(
            "bank %0d MSHR %0d filled without its issue event or AR", bank, m_fill_mshr));
      rd_state[index] = RD_FREE;
      rd_timer[index] = later(busy_mode ? busy_turnaround : 1 + $urandom % free_delay_max);
      reads_done++;
    end
  endfunction

  function automatic void on_write_done();
    int bank;
    int index;
    logic [ID_W-1:0] id;
    logic [1:0] expected;
    logic [ROW_W-1:0] memory_row;
    check($onehot(m_wr_done_valid), $sformatf(
          "m_wr_done_valid %b has more than one bank", m_wr_done_valid));
    bank = 0;
    for (int b = 0; b < NUM_BANKS; b++) if (m_wr_done_valid[b]) bank = b;
    if (int'(m_wr_done_entry) >= WBB_ENTRIES) begin
      fail($sformatf("write done of bank %0d entry %0d out of range", bank, m_wr_done_entry));
      return;
    end
    index = bank * WBB_ENTRIES + int'(m_wr_done_entry);
    id = write_id(index);
    if (wr_state[index] != WR_PENDING || bresps[id].size() == 0) begin
      fail($sformatf("write done of bank %0d entry %0d with no B outstanding", bank, m_wr_done_entry
           ));
      return;
    end
    expected = bresps[id].pop_front();
    check(m_wr_done_resp == expected, $sformatf(
          "write done of bank %0d entry %0d: resp %0d, BRESP was %0d",
          bank,
          m_wr_done_entry,
          m_wr_done_resp,
          expected
          ));
    check(wr_issued[index] && wr_aw_seen[index] && wr_w_beats[index] == 2, $sformatf(
          "bank %0d entry %0d done before its issue, AW and both W beats", bank, m_wr_done_entry));
    check(wr_data_reqs[index] == 1, $sformatf(
          "bank %0d entry %0d: %0d data requests", bank, m_wr_done_entry, wr_data_reqs[index]));

    // Memory after the write
    if (expected == OKAY) begin
      mirror[wr_line[index]] =
          merge_line(expected_row(wr_line[index]), wr_data[index], wr_strb[index]);
    end else begin
      write_errors_seen++;
    end
    memory_row = u_ddr.backdoor_read(64'(wr_line[index]));
    check(memory_row == expected_row(wr_line[index]), $sformatf(
          "memory line %0h differs after the write of bank %0d entry %0d",
          wr_line[index],
          bank,
          m_wr_done_entry
          ));
    wr_state[index] = WR_RELEASE;
    wr_timer[index] = later(1 + $urandom % free_delay_max);
    writes_done++;
  endfunction

  function automatic void on_werr();
    werr_t expected;
    if (werr_expected.size() == 0) begin
      fail($sformatf("write error logged for line %0h with no error B", m_werr_line));
      return;
    end
    expected = werr_expected.pop_front();
    check(m_werr_line == expected.line && m_werr_resp == expected.resp, $sformatf(
          "write error log line %0h resp %0d, expected line %0h resp %0d",
          m_werr_line,
          m_werr_resp,
          expected.line,
          expected.resp
          ));
  endfunction

  function automatic void match_charges(ref int issued[$], ref int events[$], input string kind);
    while (issued.size() > 0 && events.size() > 0) begin
      check(issued[0] == events[0], $sformatf(
            "%s charge to partition %0d, expected %0d", kind, events[0], issued[0]));
      void'(issued.pop_front());
      void'(events.pop_front());
    end
    check(issued.size() <= 4 && events.size() <= 4, $sformatf(
          "%s charges out of step with issues (%0d issues, %0d events unmatched)",
          kind,
          issued.size(),
          events.size()
          ));
  endfunction

  function automatic void on_wdat_request(input int bank);
    int index;
    wdat_t item;
    if (int'(m_wdat_req_entry) >= WBB_ENTRIES) begin
      fail($sformatf("data request of bank %0d entry %0d out of range", bank, m_wdat_req_entry));
      return;
    end
    index = bank * WBB_ENTRIES + int'(m_wdat_req_entry);
    check(wr_state[index] == WR_PENDING && wr_issued[index], $sformatf(
          "data request of bank %0d entry %0d that was not issued", bank, m_wdat_req_entry));
    wr_data_reqs[index]++;
    item.entry = index;
    item.due   = later(1 + $urandom % (wdat_delay_max + 1));
    if (wdat_queue[bank].size() > 0 && item.due <= wdat_queue[bank][$].due)
      item.due = wdat_queue[bank][$].due + 1;
    wdat_queue[bank].push_back(item);
  endfunction

  // ===========================================================================
  // Candidate generation (drives for the next cycle)
  // ===========================================================================
  function automatic void raise_read(input int index, input bit fixed = 0,
                                     input logic [LINE_W-1:0] fixed_line = '0,
                                     input int partition = -1);
    logic [LINE_W-1:0] line;
    int tries;
    tries = 0;
    line  = fixed_line;
    if (!fixed) begin
      do begin
        line = random_line();
        tries++;
      end while (!line_free(
          line, 0
      ) && tries < 8);
    end
    if (!line_free(line, 0)) return;
    rd_state[index] = RD_PENDING;
    rd_line[index] = line;
    rd_part[index] = PART_W'(partition >= 0 ? partition : $urandom % NUM_PARTITIONS);
    rd_issued[index] = 0;
    rd_ar_seen[index] = 0;
    rd_fill_beats[index] = 0;
    rd_raised_at[index] = cycle + 1;
    if (line_reads.exists(line)) line_reads[line]++;
    else line_reads[line] = 1;
  endfunction

  function automatic void raise_write(
      input int index, input bit fixed = 0, input logic [LINE_W-1:0] fixed_line = '0,
      input logic [ROW_STRB_W-1:0] fixed_strobes = '0, input int partition = -1);
    logic [LINE_W-1:0] line;
    int tries;
    tries = 0;
    line  = fixed_line;
    if (!fixed) begin
      do begin
        line = random_line();
        tries++;
      end while (!line_free(
          line, 1
      ) && tries < 8);
    end
    if (!line_free(line, 1)) return;
    wr_state[index]  = WR_PENDING;
    wr_line[index]   = line;
    wr_part[index]   = PART_W'(partition >= 0 ? partition : $urandom % NUM_PARTITIONS);
    wr_charge[index] = 2'($urandom % 4);
    for (int w = 0; w < ROW_W / 32; w++) wr_data[index][w*32+:32] = $urandom;
    wr_strb[index] = fixed ? fixed_strobes : random_strobes();
    wr_issued[index] = 0;
    wr_passed[index] = 0;
    wr_aw_seen[index] = 0;
    wr_w_beats[index] = 0;
    wr_data_reqs[index] = 0;
    wr_order[index] = order_counter++;
    wr_raised_at[index] = cycle + 1;
    line_write[line] = 1;
  endfunction

  function automatic void advance_models(input bit just_out_of_reset);
    bit generate_now;
    generate_now = traffic_on;

    // Reads: pending drop, release and new candidates
    foreach (rd_state[i]) begin
      if (rd_state[i] == RD_PENDING && rd_issued[i] && rd_drop_at[i] != 0) rd_drop_at[i]--;
      if (rd_state[i] == RD_FREE && cycle + 1 >= rd_timer[i]) begin
        line_reads[rd_line[i]]--;
        if (line_reads[rd_line[i]] == 0) line_reads.delete(rd_line[i]);
        rd_state[i] = RD_IDLE;
        if (busy_mode && generate_now) raise_read(i);
      end
      if (rd_state[i] == RD_IDLE && !busy_mode &&
          ((generate_now && ($urandom % 100) < read_percent) ||
           (just_out_of_reset && first_cycle && i == 0))) begin
        raise_read(i);
        if (just_out_of_reset && first_cycle && i == 0 && rd_state[i] == RD_PENDING)
          first_cycle_raises++;
      end
      if (busy_mode && generate_now && rd_state[i] == RD_IDLE && just_out_of_reset) raise_read(i);
      if (rd_state[i] != RD_IDLE && rd_state[i] != RD_FREE && cycle > rd_raised_at[i] + 64'(STUCK_LIMIT)
          && !busy_mode)
        fail($sformatf(
             "read of bank %0d MSHR %0d raised at cycle %0d never completed",
             i / MSHRS_PER_BANK,
             i % MSHRS_PER_BANK,
             rd_raised_at[i]
             ));
    end

    // Writes
    foreach (wr_state[i]) begin
      if (wr_state[i] == WR_PENDING && wr_issued[i] && wr_drop_at[i] != 0) wr_drop_at[i]--;
      if (wr_state[i] == WR_RELEASE && cycle + 1 >= wr_timer[i]) begin
        line_write.delete(wr_line[i]);
        wr_state[i] = WR_FREE;
      end
      if (wr_state[i] == WR_FREE &&
          ((generate_now && ($urandom % 100) < write_percent) ||
           (just_out_of_reset && first_cycle && i == 0))) begin
        raise_write(i);
        if (just_out_of_reset && first_cycle && i == 0 && wr_state[i] == WR_PENDING)
          first_cycle_raises++;
      end
      if (wr_state[i] == WR_PENDING && cycle > wr_raised_at[i] + 64'(WRITE_STUCK_LIMIT))
        fail($sformatf(
             "write of bank %0d entry %0d raised at cycle %0d never completed",
             i / WBB_ENTRIES,
             i % WBB_ENTRIES,
             wr_raised_at[i]
             ));
    end

    // Forced drains follow the oldest entry still waiting for its issue, and
    // only while the bank has no free entry, as a fill waiting for one would
    for (int b = 0; b < NUM_BANKS; b++) begin
      int oldest;
      bit full;
      oldest = oldest_pending(b);
      full   = 1;
      for (int e = 0; e < WBB_ENTRIES; e++) if (wr_state[b*WBB_ENTRIES+e] == WR_FREE) full = 0;
      if (oldest < 0 || !full) begin
        force_on[b]  = 0;
        force_age[b] = 0;
      end else if (force_on[b]) begin
        if (oldest % WBB_ENTRIES != force_entry[b]) begin
          force_entry[b] = oldest % WBB_ENTRIES;
          force_others[b] = 0;
          force_age[b] = 0;
          if (($urandom % 4) == 0) force_on[b] = 0;
        end
      end else if (($urandom % 100) < force_percent) begin
        force_on[b] = 1;
        force_entry[b] = oldest % WBB_ENTRIES;
        force_others[b] = 0;
        force_age[b] = 0;
      end
    end
  endfunction

  // Drive the registered outputs of the miss-side model
  task automatic drive_models();
    for (int i = 0; i < MSHRS; i++) begin
      s_rd_pending[i] <= rd_state[i] == RD_PENDING && !(rd_issued[i] && rd_drop_at[i] == 0);
      s_rd_partition[i*PART_W+:PART_W] <= rd_part[i];
      s_rd_line[i*LINE_W+:LINE_W] <= rd_line[i];
    end
    for (int i = 0; i < ENTRIES; i++) begin
      s_wr_pending[i] <= wr_state[i] == WR_PENDING && !(wr_issued[i] && wr_drop_at[i] == 0);
      s_wr_partition[i*PART_W+:PART_W] <= wr_part[i];
      s_wr_charge[i*2+:2] <= wr_charge[i];
      s_wr_line[i*LINE_W+:LINE_W] <= wr_line[i];
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      s_wr_force[b] <= force_on[b];
      s_wr_force_entry[b*WBB_W+:WBB_W] <= WBB_W'(force_entry[b]);
      m_wdat_req_ready[b] <= ($urandom % 100) < wdat_ready_pct;
      if (wdat_queue[b].size() > 0 && wdat_queue[b][0].due <= cycle + 1) begin
        int index;
        index = wdat_queue[b][0].entry;
        void'(wdat_queue[b].pop_front());
        s_wdat_valid[b] <= 1'b1;
        s_wdat_data[b*ROW_W+:ROW_W] <= wr_data[index];
        s_wdat_strb[b*ROW_STRB_W+:ROW_STRB_W] <= wr_strb[index];
      end else begin
        s_wdat_valid[b] <= 1'b0;
        for (int w = 0; w < ROW_W / 32; w++) s_wdat_data[b*ROW_W+w*32+:32] <= $urandom;
        s_wdat_strb[b*ROW_STRB_W+:ROW_STRB_W] <= {$urandom, $urandom};
      end
    end
  endtask

  // ===========================================================================
  // Main clocked process
  // ===========================================================================
  bit          was_in_reset;
  int unsigned reset_request;
  int unsigned reset_left;

  always @(posedge clk) begin
    bit releasing;

    // Reset sequencing: candidates for the first cycle after reset are raised
    // at the edge that releases it
    releasing = 0;
    if (reset_request != 0) begin
      rst_n <= 1'b0;
      reset_left = reset_request;
      reset_request = 0;
    end else if (reset_left != 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        releasing = 1;
      end
    end

    if (!rst_n) begin
      reset_cycles++;
      // Registered outputs are known low from the second reset cycle on
      if (reset_cycles >= 2) begin
        check(dut_idle(), "memory port output valid during reset");
        check(!axi_arvalid && !axi_awvalid && !axi_wvalid, "AXI valid during reset");
        check(!axi_rready && !axi_bready, "RREADY or BREADY high during reset");
      end
      models_reset();
      was_in_reset = 1;
      s_rd_pending <= '0;
      s_wr_pending <= '0;
      s_wr_force <= '0;
      s_wdat_valid <= '0;
      m_wdat_req_ready <= '0;
      if (releasing) begin
        advance_models(1);
        drive_models();
      end
    end else begin
      // RREADY and BREADY high outside reset, from the second cycle after it
      if (!was_in_reset && reset_cycles == 0)
        check(axi_rready && axi_bready, "RREADY or BREADY low outside reset");

      if (trace) begin
        if (m_wr_issue_valid)
          $display(
              "%0d: write issue bank %0d entry %0d, force %b entries %h",
              cycle,
              m_wr_issue_bank,
              m_wr_issue_entry,
              s_wr_force,
              s_wr_force_entry
          );
        if (m_rd_issue_valid)
          $display("%0d: read issue bank %0d MSHR %0d", cycle, m_rd_issue_bank, m_rd_issue_mshr);
        if (axi_awvalid && axi_awready) $display("%0d: AW %0h", cycle, axi_awid);
      end

      // Issue events and the AXI request channels
      if (m_rd_issue_valid) on_read_issue();
      if (m_wr_issue_valid) on_write_issue();
      if (axi_arvalid && axi_arready) on_ar();
      if (axi_awvalid && axi_awready) on_aw();
      if (axi_wvalid && axi_wready) begin
        wbeat_t beat;
        beat.data = axi_wdata;
        beat.strb = axi_wstrb;
        beat.last = axi_wlast;
        wbeats.push_back(beat);
      end
      pair_wbeats();

      // Responses on the bus, then at the miss side
      if (axi_rvalid && axi_rready) on_r();
      if (axi_bvalid && axi_bready) on_b();
      if (m_fill_valid != '0) on_fill();
      if (m_wr_done_valid != '0) on_write_done();
      if (m_werr_valid) on_werr();

      // Charges
      if (m_charge_rd_valid) charge_rd_event.push_back(int'(m_charge_rd_partition));
      if (m_charge_wr_valid) charge_wr_event.push_back(int'(m_charge_wr_partition));
      match_charges(charge_rd_issue, charge_rd_event, "read");
      match_charges(charge_wr_issue, charge_wr_event, "write");

      // Write data requests
      check($onehot0(m_wdat_req_valid), $sformatf(
            "m_wdat_req_valid %b has more than one bank", m_wdat_req_valid));
      for (int b = 0; b < NUM_BANKS; b++)
      if (m_wdat_req_valid[b] && m_wdat_req_ready[b]) on_wdat_request(b);

      // Force history of the cycle that ends here
      for (int b = 0; b < NUM_BANKS; b++) begin
        force_recent[b] = {force_recent[b][FORCE_PIPE-1:0], s_wr_force[b]};
        if (s_wr_force[b]) force_age[b]++;
        if (force_age[b] > force_wait_max) force_wait_max = force_age[b];
      end

      advance_models(0);
      drive_models();
      was_in_reset = 0;
      reset_cycles = 0;
    end
    cycle++;
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset(input int unsigned length);
    @(negedge clk);
    reset_request = length;
    @(posedge clk);
    while (reset_left != 0) @(posedge clk);
  endtask

  task automatic drain();
    int unsigned waited;
    traffic_on = 0;
    waited = 0;
    while (!models_idle() && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(4);
    check(models_idle(), "traffic did not drain");
  endtask

  task automatic final_checks();
    int unsigned lines;
    for (int id = 0; id < NUM_IDS; id++) begin
      check(rbeats[id].size() == 0, $sformatf(
            "%0d R beats of ID %0h never reached the miss side", rbeats[id].size(), id));
      check(bresps[id].size() == 0, $sformatf(
            "%0d B of ID %0h never reached the miss side", bresps[id].size(), id));
    end
    check(werr_expected.size() == 0, $sformatf("%0d write errors never logged", werr_expected.size()
          ));
    check(charge_rd_issue.size() == 0 && charge_rd_event.size() == 0,
          "read charges and issues differ at the end");
    check(charge_wr_issue.size() == 0 && charge_wr_event.size() == 0,
          "write charges and issues differ at the end");
    check(aw_queue.size() == 0 && wbeats.size() == 0, "W beats and AWs unpaired at the end");
    lines = 0;
    foreach (mirror[line]) begin
      check(u_ddr.backdoor_read(64'(line)) == mirror[line], $sformatf(
            "memory line %0h differs at the end", line));
      lines++;
    end
    $display("tb_memport: %0d reads, %0d writes, %0d read error beats, %0d write errors",
             reads_done, writes_done, read_errors_seen, write_errors_seen);
    $display(
        "tb_memport: %0d forced issues, %0d writes issued while a force waited, %0d lines checked",
        forced_issues, force_overtakes, lines);
    $display("tb_memport: longest forced wait %0d cycles", force_wait_max);
    if (issue_latency_count != 0)
      $display(
          "tb_memport: candidate to issue event %0d cycles on average, %0d at most",
          issue_latency_sum / 64'(issue_latency_count),
          issue_latency_max
      );
  endtask

  // ===========================================================================
  // Directed cases (random generation off)
  // ===========================================================================
  // Raise requests between edges so the clocked process drives them next
  task automatic wait_idle();
    int unsigned waited;
    waited = 0;
    @(negedge clk);
    while (!models_idle() && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    check(models_idle(), "directed case did not complete");
  endtask

  task automatic directed_cases();
    int last_mshr;
    int last_entry;
    logic [LINE_W-1:0] top_line;
    last_mshr  = MSHRS - 1;
    last_entry = ENTRIES - 1;
    top_line   = '1;
    wait_idle();

    // One read, highest bank, MSHR, line and partition
    @(negedge clk);
    raise_read(last_mshr, 1, top_line, NUM_PARTITIONS - 1);
    wait_idle();

    // Full-line write of the top line, then read it back
    @(negedge clk);
    raise_write(last_entry, 1, top_line, '1, NUM_PARTITIONS - 1);
    wait_idle();
    @(negedge clk);
    raise_read(0, 1, top_line, 0);
    wait_idle();

    // Partial writes: low half only, high half only, one byte, then read
    @(negedge clk);
    raise_write(0, 1, LINE_W'(5), {{32{1'b0}}, {32{1'b1}}}, 1);
    wait_idle();
    @(negedge clk);
    raise_write(0, 1, LINE_W'(5), {{32{1'b1}}, {32{1'b0}}}, 2);
    wait_idle();
    @(negedge clk);
    raise_write(ENTRIES / 2, 1, LINE_W'(5), 64'h0000_0100_0000_0000, 3);
    wait_idle();
    @(negedge clk);
    raise_read(MSHRS / 2, 1, LINE_W'(5), 4);
    wait_idle();

    // Error responses from the error ranges
    @(negedge clk);
    raise_read(1, 1, LINE_W'(64'h0000_0001_0003), 5);
    raise_read(MSHRS - 2, 1, LINE_W'(64'h0000_0001_0021), 6);
    raise_write(1, 1, LINE_W'(64'h0000_0001_0012), '1, 7);
    raise_write(ENTRIES - 2, 1, LINE_W'(64'h0000_0001_0022), 64'hff, 7);
    wait_idle();

    // Every MSHR and every entry at once, distinct lines
    @(negedge clk);
    for (int i = 0; i < MSHRS; i++) raise_read(i, 1, LINE_W'(64'h2000 + i), i % NUM_PARTITIONS);
    for (int i = 0; i < ENTRIES; i++)
      raise_write(i, 1, LINE_W'(64'h3000 + i), random_strobes(), (i * 7) % NUM_PARTITIONS);
    wait_idle();

    // Same lines read back after the writes
    @(negedge clk);
    for (int i = 0; i < MSHRS && i < ENTRIES; i++)
      raise_read(i, 1, LINE_W'(64'h3000 + i), NUM_PARTITIONS - 1);
    wait_idle();

    // Forced drain: fill bank 0, force its oldest entry while the others wait
    @(negedge clk);
    for (int b = NUM_BANKS - 1; b >= 0; b--)
      for (int e = 0; e < WBB_ENTRIES; e++)
        raise_write(b * WBB_ENTRIES + e, 1, LINE_W'(64'h4000 + b * 64 + e), random_strobes(), b);
    force_percent = 100;
    wait_idle();
    force_percent = 0;
  endtask

  task automatic measure_busy();
    int unsigned percent_x100;
    wait_cycles(busy_warmup);
    u_ddr.window_start();
    wait_cycles(busy_window);
    u_ddr.window_stop();
    percent_x100 = int'((u_ddr.busy_cycles * 10000) / u_ddr.window_cycles);
    $display("tb_memport: port busy %0d of %0d cycles (%0d.%02d%%), target %0d%%",
             u_ddr.busy_cycles, u_ddr.window_cycles, percent_x100 / 100, percent_x100 % 100,
             busy_target);
    check(u_ddr.window_cycles == 64'(busy_window), "busy window length");
    $display("tb_memport: AR to first R beat %0d to %0d cycles", memory_latency_min,
             memory_latency_max);
    check(memory_latency_min == u_ddr.read_latency_min, "memory model latency below its setting");
    check(percent_x100 >= busy_target * 100, $sformatf(
          "port busy %0d.%02d%% below the %0d%% target",
          percent_x100 / 100,
          percent_x100 % 100,
          busy_target
          ));
  endtask

  initial begin
    int unsigned value;
    int unsigned reset_length;

    // Settings from plusargs
    void'($value$plusargs("cycles=%d", traffic_cycles));
    void'($value$plusargs("read_pct=%d", read_percent));
    void'($value$plusargs("write_pct=%d", write_percent));
    void'($value$plusargs("force_pct=%d", force_percent));
    void'($value$plusargs("drop_late=%d", drop_late));
    void'($value$plusargs("wdat_delay=%d", wdat_delay_max));
    void'($value$plusargs("wdat_ready=%d", wdat_ready_pct));
    void'($value$plusargs("free_delay=%d", free_delay_max));
    void'($value$plusargs("line_pool=%d", line_pool));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("busy_window=%d", busy_window));
    void'($value$plusargs("busy_turnaround=%d", busy_turnaround));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("min_share=%d", min_share));
    busy_mode = $test$plusargs("busy");
    trace = $test$plusargs("trace");
    if (free_delay_max == 0) free_delay_max = 1;

    // DDR model settings, a 128-cycle loaded latency for the busy measurement
    if (busy_mode) begin
      u_ddr.set_read_latency(128, 128, 0);
      u_ddr.set_ready_percent(100, 100, 100);
      u_ddr.read_reorder = 0;
      write_percent = 0;
    end
    if ($value$plusargs("lat_min=%d", value)) u_ddr.read_latency_min = value;
    if ($value$plusargs("lat_max=%d", value)) u_ddr.read_latency_max = value;
    if ($value$plusargs("jitter=%d", value)) u_ddr.read_jitter = value;
    if ($value$plusargs("wlat_min=%d", value)) u_ddr.write_latency_min = value;
    if ($value$plusargs("wlat_max=%d", value)) u_ddr.write_latency_max = value;
    if ($value$plusargs("ar_ready=%d", value)) u_ddr.arready_percent = value;
    if ($value$plusargs("aw_ready=%d", value)) u_ddr.awready_percent = value;
    if ($value$plusargs("w_ready=%d", value)) u_ddr.wready_percent = value;
    if ($value$plusargs("r_gap=%d", value)) u_ddr.rgap_percent = value;
    if ($value$plusargs("b_gap=%d", value)) u_ddr.bgap_percent = value;
    if ($value$plusargs("reorder=%d", value)) u_ddr.read_reorder = value != 0;
    if ($value$plusargs("interleave=%d", value)) u_ddr.read_interleave = value != 0;
    if ($value$plusargs("rd_err=%d", value)) u_ddr.read_error_percent = value;
    if ($value$plusargs("wr_err=%d", value)) u_ddr.write_error_percent = value;
    if ($value$plusargs("err_one_beat=%d", value)) u_ddr.read_error_one_beat = value != 0;
    if ($test$plusargs("err_ranges") || $test$plusargs("directed")) begin
      // Part of the line pool fails reads with SLVERR and writes with DECERR
      u_ddr.add_error_range(64'h0000_0001_0000, 64'h0000_0001_0007, SLVERR, 1, 0);
      u_ddr.add_error_range(64'h0000_0001_0010, 64'h0000_0001_0017, DECERR, 0, 1);
      u_ddr.add_error_range(64'h0000_0001_0020, 64'h0000_0001_0023, DECERR, 1, 1);
    end

    // Watchdog
    fork
      begin
        wait_cycles(watchdog_cycles);
        $fatal(1, "tb_memport: watchdog expired after %0d cycles", watchdog_cycles);
      end
    join_none

    // Reset from the random start state
    traffic_on = !$test$plusargs("directed");
    reset_left = 0;
    apply_reset(4);

    if (busy_mode) begin
      measure_busy();
    end else if ($test$plusargs("directed")) begin
      directed_cases();
    end else begin
      // Traffic with optional resets in the middle
      for (int r = 0; r <= int'(resets); r++) begin
        wait_cycles(traffic_cycles / (resets + 1));
        if (r < int'(resets)) begin
          // At least two cycles: the bound AXI checker disables its properties
          // on the current reset value, so a one-cycle pulse would look like a
          // dropped VALID to it
          reset_length = 2 + $urandom % 5;
          apply_reset(reset_length);
        end
      end
    end

    drain();
    final_checks();
    if (resets != 0 || first_cycle)
      $display(
          "tb_memport: %0d candidates raised in the first cycle after a reset", first_cycle_raises
      );
    if (min_share != 0) begin
      $display("tb_memport: excess hold set on AR in %0d cycles and on AW in %0d", rd_hold_cycles,
               wr_hold_cycles);
      check(rd_hold_cycles > 100 && wr_hold_cycles > 100,
            "excess hold set in too few cycles to test the AXI rules under it");
    end
    $display("%0d passed, %0d failed", checks, failures);
    if (failures != 0) $fatal(1, "tb_memport: %0d checks failed", failures);
    $finish;
  end

  // Cycles with the excess hold set
  always @(posedge clk) begin
    if (rst_n && u_dut.rd_excess_hold) rd_hold_cycles++;
    if (rst_n && u_dut.wr_excess_hold) wr_hold_cycles++;
  end

endmodule
