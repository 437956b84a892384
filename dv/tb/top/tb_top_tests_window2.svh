// =============================================================================
// tb_top_tests_window2.svh : weighted write beside urgent writes elsewhere
// =============================================================================

// =============================================================================
// Urgent writes of another bank
// =============================================================================
// Line k of the urgent stream is always written on ID base + k, so two writes
// of one line are ordered by their ID and the reference model stays exact.
localparam int URGENT_WRITE_LINES = 16;
localparam int URGENT_WRITE_DEPTH = 16;

bit          urgent_writing;
logic [63:0] urgent_write_lines[$];
int          urgent_write_core;
int          urgent_write_partition;
int          urgent_write_id_base;
int          urgent_write_offset;

initial urgent_writing = 0;

task automatic feed_urgent_writes();
  /*verilator no_inline_task*/
  int unsigned count;
  count = 0;
  while (urgent_writing) begin
    while (cores[urgent_write_core].directed.size() < 2) begin
      write_req(urgent_write_core, urgent_write_id_base + int'(count % URGENT_WRITE_LINES),
                urgent_write_lines[urgent_write_offset+count%URGENT_WRITE_LINES],
                urgent_write_partition, '1);
      count++;
    end
    @(posedge clk);
  end
endtask

task automatic start_urgent_writes();
  /*verilator no_inline_task*/
  urgent_writing = 1;
  fork
    feed_urgent_writes();
  join_none
endtask

task automatic stop_urgent_writes();
  /*verilator no_inline_task*/
  urgent_writing = 0;
  wait_cycles(2);
  drain_core(urgent_write_core, 20000);
endtask

// =============================================================================
// Watched write and stream gaps
// =============================================================================
// The watched write is the only request on its AWID. W beats pair with the
// AWs in AW order and may come first, so the AWIDs and the WLAST cycles are
// queued and paired. Its handshake is the later of the AW and W handshakes.
bit          watched_write_armed;
int          watched_write_id;
bit          watched_write_aw;
bit          watched_write_w;
bit          watched_write_answered;
longint      watched_write_aw_cycle;
longint      watched_write_w_cycle;
longint      watched_write_b_cycle;
int          aw_id_order     [$];
longint      w_last_cycles   [$];
int unsigned urgent_writes_answered;
int unsigned urgent_fewest_outstanding;

// Longest span without an answered read, per stream core
bit          gap_watching;
longint      stream_last_answer[NUM_CORES];
int unsigned stream_worst_gap  [NUM_CORES];

initial begin
  watched_write_armed    = 0;
  watched_write_id       = -1;
  urgent_writes_answered = 0;
  gap_watching           = 0;
end

always @(posedge clk) begin
  if (!rst_n) begin
    aw_id_order.delete();
    w_last_cycles.delete();
  end else begin
    if (s_axi_awvalid && s_axi_awready) begin
      aw_id_order.push_back(int'(s_axi_awid));
      if (watched_write_armed && int'(s_axi_awid) == watched_write_id && !watched_write_aw) begin
        watched_write_aw       = 1;
        watched_write_aw_cycle = cycle;
      end
    end
    if (s_axi_wvalid && s_axi_wready && s_axi_wlast) w_last_cycles.push_back(cycle);
    while (aw_id_order.size() != 0 && w_last_cycles.size() != 0) begin
      int     id;
      longint w_cycle;
      id      = aw_id_order.pop_front();
      w_cycle = w_last_cycles.pop_front();
      if (watched_write_armed && id == watched_write_id && !watched_write_w) begin
        watched_write_w       = 1;
        watched_write_w_cycle = w_cycle;
      end
    end
    if (s_axi_bvalid && s_axi_bready) begin
      if (watched_write_armed && int'(s_axi_bid) == watched_write_id && watched_write_aw &&
          !watched_write_answered) begin
        watched_write_answered = 1;
        watched_write_b_cycle  = cycle;
      end
      if (int'(s_axi_bid) >= urgent_write_id_base &&
          int'(s_axi_bid) < urgent_write_id_base + URGENT_WRITE_LINES)
        urgent_writes_answered++;
    end
    if (urgent_writing && watched_write_waiting() &&
        cores[urgent_write_core].outstanding < urgent_fewest_outstanding)
      urgent_fewest_outstanding = cores[urgent_write_core].outstanding;
    if (gap_watching && s_axi_rvalid && s_axi_rready && s_axi_rlast) begin
      int core;
      core = stream_core_of(int'(s_axi_rid));
      if (core >= 0) begin
        if (int'(cycle - stream_last_answer[core]) > stream_worst_gap[core])
          stream_worst_gap[core] = int'(cycle - stream_last_answer[core]);
        stream_last_answer[core] = cycle;
      end
    end
  end
end

function automatic void watch_write(input int id);
  /*verilator no_inline_task*/
  watched_write_id          = id;
  watched_write_aw          = 0;
  watched_write_w           = 0;
  watched_write_answered    = 0;
  watched_write_armed       = 1;
  urgent_fewest_outstanding = URGENT_WRITE_DEPTH;
endfunction

function automatic bit watched_write_accepted();
  /*verilator no_inline_task*/
  return watched_write_aw && watched_write_w;
endfunction

function automatic bit watched_write_waiting();
  /*verilator no_inline_task*/
  return watched_write_accepted() && !watched_write_answered;
endfunction

function automatic longint watched_write_handshake();
  /*verilator no_inline_task*/
  return watched_write_w_cycle > watched_write_aw_cycle ? watched_write_w_cycle :
      watched_write_aw_cycle;
endfunction

function automatic void start_gap_watch();
  /*verilator no_inline_task*/
  foreach (stream_last_answer[c]) stream_last_answer[c] = cycle;
  gap_watching = 1;
endfunction

// Close the open span of every stream, so a stream that stops answering
// counts up to now
function automatic void stop_gap_watch();
  /*verilator no_inline_task*/
  gap_watching = 0;
  foreach (stream_lines[c])
  if (stream_lines[c].size() != 0 && int'(cycle - stream_last_answer[c]) > stream_worst_gap[c])
    stream_worst_gap[c] = int'(cycle - stream_last_answer[c]);
endfunction

// =============================================================================
// Weighted write beside urgent writes of another bank
// =============================================================================
// Partition 6 (PART_CTRL 0x101, LATENCY 1 and WEIGHT 1) keeps 16 full-line
// writes to its resident lines of bank 1 outstanding, so an urgent write of
// bank 1 waits for the write slot nearly all the time. Bank 0 carries the
// streams of top_window_lone: partition 3 keeps six hits to A0 and A1 of set
// S outstanding and partition 5 (WEIGHT 8) twelve to its lines of S + 1 to
// S + 8. Each round restarts partition 6 on 16 lines that the warm-up left
// clean, so every round starts from the state of the first. Partition 7 then
// writes its resident line W of S in full, and partition 4 reads its
// resident line B of S, each 200 to 400 cycles into the round. Each must be
// answered within its bound, and each stream of bank 0 must answer a read in
// every span of the longest bound. Partition 6 must have a write outstanding
// in every cycle that W waits, or the round did not form the case.
//
// Section 7.1 of the specification lets a write that cannot be loaded keep
// neither its set nor the weighted class of its bank. W is then held to the
// bounds of a reserved request. Its first pick comes two cycles after its
// handshake, and a weighted-class take that passes over partition 7 flags it
// within N + 1 takes of two cycles each (N = 10, partitions 3, 5 and 4). Up
// to REQ_ENTRIES - 1 reservations of other requests, 36 cycles each as in
// top_window_urgent, can stand before its own, which lasts up to 35 cycles,
// and its B follows its pick as an R beat does (section 13.2), plus a cycle
// for the data write. W is the only weighted write of bank 0, so one claim
// of the write slot serves it. The claim starts 18 cycles after the slot
// closed, and the urgent write already at the input of bank 1 is taken
// within the three cycles an op can hold that input (section 5.3), which
// adds 21 cycles.
//
// B is held to the bound of top_window_lone, 4N + 43 cycles with N = 10
// (partitions 3, 5 and 7), plus a cycle because W's op can hold the bank
// input for three cycles, and to 2N + 25 reads of partitions 3 and 5
// answered while it waits. A request that still waits at the other's
// handshake can hold the reservation ahead of it, so its bound is added to
// the other's, and B's read count is then not checked.
localparam int WRITE_SLOT_W        = 120;
localparam int WRITE_SLOT_B        = 121;
localparam int WRITE_SLOT_URGENT   = 80;
localparam int WRITE_ANSWER_CYCLES = ANSWER_CYCLES + 1;
localparam int WRITE_CLAIM_CYCLES  = 21;

task automatic test_window_write_slot();
  /*verilator no_inline_task*/
  int unsigned            rounds;
  int unsigned            give_up;
  int                     set_s;
  int                     set_t;
  logic            [63:0] lines_w        [$];
  logic            [63:0] line_b;
  logic            [63:0] warm_lines     [$];
  int                     warm_partitions[$];
  longint unsigned        start_reads;
  int unsigned            weights;
  int unsigned            bound_w;
  int unsigned            bound_b;
  int unsigned            bound_gap;
  int unsigned            ops_b;
  int unsigned            worst_w;
  int unsigned            worst_b;
  int unsigned            missed;

  wait_init_done();
  rounds  = plusarg_int("rounds", 4);
  give_up = plusarg_int("give_up", 6000);
  if (NUM_BANKS < 2 || int'(rounds) + 3 > NUM_WAYS) begin
    fail($sformatf("%0d rounds at %0d banks and %0d ways, the case needs two banks and %0d ways",
                   rounds, NUM_BANKS, NUM_WAYS, rounds + 3));
    return;
  end

  // Lines and streams of the case
  foreach (stream_lines[c]) stream_lines[c].delete();
  foreach (stream_weight[c]) stream_weight[c] = 0;
  set_s = int'($urandom % (SETS_PER_BANK - 9));
  set_t = int'($urandom % SETS_PER_BANK);
  stream_lines[0].push_back(line_addr(0, set_s, part_tag(3, 0)));
  stream_lines[0].push_back(line_addr(0, set_s, part_tag(3, 1)));
  for (int k = 0; k < 8; k++)
    stream_lines[1].push_back(line_addr(0, set_s + 1 + k, part_tag(5, k)));
  add_window_stream(0, 3, 16, 6, 1);
  add_window_stream(1, 5, 48, 12, 8);

  urgent_write_lines.delete();
  for (int k = 0; k < URGENT_WRITE_LINES * int'(rounds); k++)
    urgent_write_lines.push_back(line_addr(1, set_t + k % URGENT_WRITE_LINES, part_tag(6, k)));
  urgent_write_core                        = 4;
  urgent_write_partition                   = 6;
  urgent_write_id_base                     = WRITE_SLOT_URGENT;
  urgent_write_offset                      = 0;
  cores[urgent_write_core].max_outstanding = URGENT_WRITE_DEPTH;
  set_ctrl(6, 1, 0, 1);

  for (int k = 0; k < int'(rounds); k++) lines_w.push_back(line_addr(0, set_s, part_tag(7, k)));
  line_b = line_addr(0, set_s, part_tag(4, 0));
  $display("tb_top: W and B in set %0d of bank 0, urgent writes from set %0d of bank 1", set_s,
           set_t);

  // Bounds
  weights   = 10;
  bound_w   = PICK_CYCLES + 2 * (weights + 1) + (REQ_ENTRIES - 1) * (RESERVATION_CYCLES + 1) +
      RESERVATION_CYCLES + WRITE_CLAIM_CYCLES + WRITE_ANSWER_CYCLES;
  bound_b   = 4 * weights + 43 + 1;
  ops_b     = 2 * weights + 16 + 9;
  bound_gap = bound_w + bound_b;
  $display("tb_top: N = %0d, W bound %0d cycles, B bound %0d cycles and %0d reads, stream gap %0d",
           weights, bound_w, bound_b, ops_b, bound_gap);

  // Memory at 20 cycles
  quiet_ddr();
  u_ddr.set_read_latency(20, 20, 0);

  // Warm-up: one read of every line
  foreach (lines_w[k]) begin
    warm_lines.push_back(lines_w[k]);
    warm_partitions.push_back(7);
  end
  warm_lines.push_back(line_b);
  warm_partitions.push_back(4);
  foreach (urgent_write_lines[k]) begin
    warm_lines.push_back(urgent_write_lines[k]);
    warm_partitions.push_back(6);
  end
  foreach (stream_lines[c]) begin
    foreach (stream_lines[c][k]) begin
      warm_lines.push_back(stream_lines[c][k]);
      warm_partitions.push_back(stream_partition[c]);
    end
  end
  foreach (warm_lines[k]) read_req(2, k % 16, warm_lines[k], warm_partitions[k]);
  drain();
  drain_memory();
  foreach (warm_lines[k])
    check(reads_of(warm_lines[k]) == 1, $sformatf(
          "line %h read %0d times from memory at the warm-up", line_of(warm_lines[k]),
          reads_of(warm_lines[k])));

  // Streams
  start_reads = total_reads;
  worst_w = 0;
  worst_b = 0;
  missed = 0;
  urgent_writes_answered = 0;
  foreach (stream_worst[c]) begin
    stream_worst[c]     = 0;
    stream_answered[c]  = 0;
    stream_worst_gap[c] = 0;
  end
  start_window_streams();
  start_gap_watch();

  for (int round = 0; round < int'(rounds); round++) begin
    longint      round_start;
    int unsigned delay_w;
    int unsigned delay_b;
    bit          write_first;
    bit          first_waited;
    int unsigned waited;
    int unsigned latency_w;
    int unsigned latency_b;
    int unsigned round_bound_w;
    int unsigned round_bound_b;
    int unsigned others;
    int unsigned writes_before;

    // Urgent writes on fresh lines
    if (urgent_writing) stop_urgent_writes();
    urgent_write_offset = round * URGENT_WRITE_LINES;
    start_urgent_writes();

    first_waited  = 0;
    round_start   = cycle;
    writes_before = urgent_writes_answered;
    delay_w       = $urandom_range(400, 200);
    delay_b       = $urandom_range(400, 200);
    write_first   = delay_w <= delay_b;
    watch_write(WRITE_SLOT_W);
    watch_read(0, WRITE_SLOT_B);
    wait_cycles(write_first ? delay_w : delay_b);

    // Handshakes, the earlier request first
    for (int turn = 0; turn < 2; turn++) begin
      bit issue_write;
      issue_write = (turn == 0) == write_first;
      if (turn == 1) begin
        longint elapsed;
        elapsed = cycle - round_start;
        if (elapsed < longint'(issue_write ? delay_w : delay_b))
          wait_cycles(int'(longint'(issue_write ? delay_w : delay_b) - elapsed));
        first_waited = write_first ? watched_write_waiting() : watched_waiting(0);
      end
      if (issue_write) write_req(2, WRITE_SLOT_W, lines_w[round], 7, '1);
      else read_req(3, WRITE_SLOT_B, line_b, 4);
      waited = 0;
      while (!(issue_write ? watched_write_accepted() : watched_accepted[0]) && waited < 1000) begin
        @(posedge clk);
        waited++;
      end
      check(issue_write ? watched_write_accepted() : watched_accepted[0], $sformatf(
            "round %0d: %s not accepted in 1000 cycles", round, issue_write ? "W" : "B"));
    end
    round_bound_w = bound_w;
    round_bound_b = bound_b;
    if (first_waited) begin
      if (write_first) round_bound_b += bound_w;
      else round_bound_w += bound_b;
    end

    // Responses
    waited = 0;
    while ((watched_write_waiting() || watched_waiting(0)) &&
           (waited < give_up || waited <= round_bound_w || waited <= round_bound_b)) begin
      @(posedge clk);
      waited++;
    end

    latency_w = watched_write_answered ?
        int'(watched_write_b_cycle - watched_write_handshake()) :
        int'(cycle - watched_write_handshake());
    latency_b = watched_answered[0] ? int'(watched_r_cycle[0] - watched_ar_cycle[0]) :
        int'(cycle - watched_ar_cycle[0]);
    if (latency_w > worst_w) worst_w = latency_w;
    if (latency_b > worst_b) worst_b = latency_b;
    others = weighted_answers(0, 4);
    $display(
        "tb_top: round %0d: W %s %0d cycles after its handshake, B %s %0d cycles after its, %s first and %s at the second's handshake, %0d urgent writes answered, at least %0d outstanding while W waited, reads answered while B waited%s",
        round, watched_write_answered ? "answered" : "not answered", latency_w,
        watched_answered[0] ? "answered" : "not answered", latency_b, write_first ? "W" : "B",
        first_waited ? "waiting" : "answered", urgent_writes_answered - writes_before,
        urgent_fewest_outstanding, answers_text(0));

    if (watched_write_answered)
      check(latency_w <= round_bound_w, $sformatf(
            "round %0d: W answered %0d cycles after its handshake, bound %0d", round, latency_w,
            round_bound_w));
    else
      fail($sformatf("round %0d: W not answered %0d cycles after its handshake, bound %0d", round,
                     latency_w, round_bound_w));
    if (watched_answered[0]) begin
      check(latency_b <= round_bound_b, $sformatf(
            "round %0d: B answered %0d cycles after its handshake, bound %0d", round, latency_b,
            round_bound_b));
      if (!(write_first && first_waited))
        check(others <= ops_b, $sformatf(
              "round %0d: %0d reads of partitions 3 and 5 answered while B waited, bound %0d",
              round, others, ops_b));
    end else
      fail($sformatf("round %0d: B not answered %0d cycles after its handshake, bound %0d", round,
                     latency_b, round_bound_b));
    if (!watched_write_answered || latency_w > round_bound_w || !watched_answered[0] ||
        latency_b > round_bound_b)
      missed++;
    check(urgent_writes_answered != writes_before, $sformatf(
          "round %0d: no urgent write of partition 6 answered", round));
    check(urgent_fewest_outstanding != 0, $sformatf(
          "round %0d: partition 6 had no write outstanding while W waited", round));

    // Release W and B by stopping every stream. The urgent writes stop first,
    // because the streams of bank 0 may not drain while W is held.
    if (watched_write_waiting() || watched_waiting(0)) begin
      stop_gap_watch();
      stop_urgent_writes();
      stop_window_streams();
      drain_core(2, 20000);
      drain_core(3, 20000);
      check(watched_write_answered, $sformatf(
            "round %0d: W unanswered after the streams stopped", round));
      check(watched_answered[0], $sformatf(
            "round %0d: B unanswered after the streams stopped", round));
      start_window_streams();
      start_gap_watch();
    end else begin
      drain_core(2, 20000);
      drain_core(3, 20000);
    end
  end

  // Streams' own answers
  stop_gap_watch();
  if (urgent_writing) stop_urgent_writes();
  stop_window_streams();
  drain();
  foreach (stream_lines[c]) begin
    if (stream_lines[c].size() != 0) begin
      $display(
          "tb_top: partition %0d: %0d reads answered, worst %0d cycles, longest span without an answer %0d cycles",
          stream_partition[c], stream_answered[c], stream_worst[c], stream_worst_gap[c]);
      check(stream_answered[c] != 0, $sformatf("partition %0d: no stream read answered",
                                               stream_partition[c]));
      check(stream_worst_gap[c] <= bound_gap, $sformatf(
            "partition %0d: %0d cycles without an answered read, bound %0d",
            stream_partition[c], stream_worst_gap[c], bound_gap));
    end
  end
  $display("tb_top: partition 6: %0d urgent writes answered", urgent_writes_answered);
  check(total_reads == start_reads, $sformatf(
        "%0d memory reads while the resident lines were read and written",
        total_reads - start_reads));
  $display(
      "tb_top: weighted write beside urgent writes of another bank: worst W %0d cycles (bound %0d), worst B %0d cycles (bound %0d), %0d rounds over their bounds",
      worst_w, bound_w, worst_b, bound_b, missed);
endtask

// =============================================================================
// Dispatch
// =============================================================================
function automatic bit is_window_write_test(input string name);
  /*verilator no_inline_task*/
  return name inside {"top_window_write_slot"};
endfunction

task automatic run_window_write_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "top_window_write_slot": test_window_write_slot();
    default:                 $fatal(1, "tb_top: unknown test %s", name);
  endcase
endtask
