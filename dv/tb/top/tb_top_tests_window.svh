// =============================================================================
// tb_top_tests_window.svh : lone read beside a same-set stream
// =============================================================================

// =============================================================================
// Streams
// =============================================================================
// Each streaming core reads its own lines in turn on 16 IDs of its own, and
// the core's outstanding limit sets the depth of its stream.
localparam int STREAM_IDS = 16;

bit          window_feeding;
logic [63:0] stream_lines    [NUM_CORES] [$];
int          stream_partition[NUM_CORES];
int          stream_id_base  [NUM_CORES];
int          stream_weight   [NUM_CORES];

initial window_feeding = 0;

task automatic feed_window_streams();
  /*verilator no_inline_task*/
  int unsigned count[NUM_CORES];
  foreach (count[c]) count[c] = 0;
  while (window_feeding) begin
    foreach (stream_lines[c]) begin
      while (stream_lines[c].size() != 0 && cores[c].directed.size() < 2) begin
        read_req(c, stream_id_base[c] + int'(count[c] % STREAM_IDS),
                 stream_lines[c][count[c]%stream_lines[c].size()], stream_partition[c]);
        count[c]++;
      end
    end
    @(posedge clk);
  end
endtask

task automatic start_window_streams();
  /*verilator no_inline_task*/
  window_feeding = 1;
  fork
    feed_window_streams();
  join_none
endtask

// Stop feeding and let the requests already queued finish
task automatic stop_window_streams();
  /*verilator no_inline_task*/
  window_feeding = 0;
  wait_cycles(2);
  foreach (stream_lines[c]) if (stream_lines[c].size() != 0) drain_core(c, 20000);
endtask

task automatic add_window_stream(input int core, input int partition, input int id_base,
                                 input int depth, input int weight);
  /*verilator no_inline_task*/
  stream_partition[core]      = partition;
  stream_id_base[core]        = id_base;
  stream_weight[core]         = weight;
  cores[core].max_outstanding = depth;
  if (weight != 1) set_ctrl(partition, 0, 0, weight);
endtask

// =============================================================================
// Lone read monitor
// =============================================================================
// The lone read is the only request on LONE_ID, so its AR handshake and its
// first R beat are taken straight from the slave port. The streams' reads
// answered while it waits are counted by core, and the reads of its own
// partition outstanding at its handshake are noted.
localparam int LONE_ID = 100;

bit          lone_accepted;
bit          lone_answered;
longint      lone_ar_cycle;
longint      lone_r_cycle;
int unsigned lone_stream_answers[NUM_CORES];
int unsigned lone_older;

initial begin
  lone_accepted = 0;
  lone_answered = 0;
end

always @(posedge clk) begin
  if (rst_n) begin
    if (s_axi_arvalid && s_axi_arready && int'(s_axi_arid) == LONE_ID) begin
      lone_accepted = 1;
      lone_ar_cycle = cycle;
      lone_older    = 0;
      foreach (stream_lines[c])
      if (stream_lines[c].size() != 0 && stream_partition[c] == 4)
        lone_older += cores[c].outstanding;
    end
    if (s_axi_rvalid && s_axi_rready) begin
      if (int'(s_axi_rid) == LONE_ID && lone_accepted && !lone_answered) begin
        lone_answered = 1;
        lone_r_cycle  = cycle;
      end
      if (lone_accepted && !lone_answered && s_axi_rlast) begin
        foreach (stream_lines[c])
        if (stream_lines[c].size() != 0 && int'(s_axi_rid) >= stream_id_base[c] &&
              int'(s_axi_rid) < stream_id_base[c] + STREAM_IDS)
          lone_stream_answers[c]++;
      end
    end
  end
end

// =============================================================================
// Lone read beside a same-set stream
// =============================================================================
// Partition 3 keeps six hits to lines A0 and A1 of set S in bank 0
// outstanding, and partition 5 (WEIGHT 8) twelve hits to its lines in sets
// S + 1 to S + 8. Partition 4's read of line B in set S must be answered
// within the bound in every round. When B is still unanswered +give_up cycles
// after its handshake, or after its bound if that is later, the streams are
// stopped to release it.
//
// Two further forms keep the same streams. In the busy form partition 4 also
// keeps six hits to its own lines in sets S + 9 to S + 12 outstanding, so the
// pointer always finds a request of partition 4 to take while B waits for
// set S. In the two-stream form partition 6 streams two lines of set S as
// partition 3 does, so the requests of partitions 3 and 6 are flagged for
// the set reservation as well.
//
// Section 7.1 of the specification takes at most 2N + 16 weighted-class ops
// of other partitions before a read R, counted from the cycle R is ready,
// while no other request of the bank is flagged or holds the reservation. N
// is the sum of the weights of the other partitions with weighted requests
// in the bank. The bound in cycles adds the two cycles from the handshake to
// the first pick and the seven from the pick to RVALID (section 13.2), and
// gives every op, B's own included, two cycles: one at the bank input for a
// read hit (section 5.3) and one for a pick at which the weighted class
// presents nothing (section 7.1). That is 4N + 43 cycles. The reads of other
// partitions answered while B waits are held to 2N + 16 plus the nine taken
// in the cycles up to B's first pick, whose responses can still follow B's
// handshake.
//
// In the busy form the older reads of partition 4 go before B, one at each
// turn of partition 4, so each read of its stream outstanding at B's
// handshake adds N reads and 2N cycles. In the two-stream form B can wait for
// up to REQ_ENTRIES - 1 reservations of other requests. Each ends within
// N + 2 ops of other partitions once its set has drained, which takes at
// most eight cycles, and with its own take that adds N + 11 reads and
// 2N + 22 cycles for each.
task automatic test_window_lone(input bit lone_busy, input bit second_stream);
  /*verilator no_inline_task*/
  int unsigned            rounds;
  int unsigned            give_up;
  int                     set;
  logic            [63:0] lone_line;
  logic            [63:0] warm_lines     [$];
  int                     warm_partitions[$];
  longint unsigned        start_reads;
  int unsigned            worst;
  int unsigned            worst_ops;
  int unsigned            missed;
  int unsigned            weights;
  int unsigned            cycle_bound;
  int unsigned            ops_bound;

  wait_init_done();
  rounds  = plusarg_int("rounds", 4);
  give_up = plusarg_int("give_up", 6000);
  set     = int'($urandom % (SETS_PER_BANK - 8));

  // Lines and streams of the case
  foreach (stream_lines[c]) stream_lines[c].delete();
  stream_lines[0].push_back(line_addr(0, set, part_tag(3, 0)));
  stream_lines[0].push_back(line_addr(0, set, part_tag(3, 1)));
  for (int k = 0; k < 8; k++) stream_lines[1].push_back(line_addr(0, set + 1 + k, part_tag(5, k)));
  add_window_stream(0, 3, 16, 6, 1);
  add_window_stream(1, 5, 48, 12, 8);
  if (lone_busy) begin
    for (int k = 0; k < 4; k++) begin
      stream_lines[3].push_back(line_addr(0, (set + 9 + k) % SETS_PER_BANK, part_tag(4, 1 + k)));
    end
    add_window_stream(3, 4, 112, 6, 1);
  end
  if (second_stream) begin
    stream_lines[4].push_back(line_addr(0, set, part_tag(6, 0)));
    stream_lines[4].push_back(line_addr(0, set, part_tag(6, 1)));
    add_window_stream(4, 6, 64, 6, 1);
  end
  lone_line = line_addr(0, set, part_tag(4, 0));
  $display("tb_top: lone read in set %0d of bank 0, other lines in sets %0d to %0d", set, set + 1,
           set + 8);

  // Bounds
  weights = 0;
  foreach (stream_lines[c])
    if (stream_lines[c].size() != 0 && stream_partition[c] != 4) weights += stream_weight[c];
  cycle_bound = 4 * weights + 43;
  ops_bound   = 2 * weights + 16 + 9;
  if (second_stream) begin
    cycle_bound += (REQ_ENTRIES - 1) * (2 * weights + 22);
    ops_bound += (REQ_ENTRIES - 1) * (weights + 11);
  end
  $display("tb_top: N = %0d, bounds %0d cycles and %0d reads of other partitions", weights,
           cycle_bound, ops_bound);

  // Memory at 20 cycles
  quiet_ddr();
  u_ddr.set_read_latency(20, 20, 0);

  // Warm-up: one read of every line
  warm_lines.push_back(lone_line);
  warm_partitions.push_back(4);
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
          "line %h read %0d times from memory at the warm-up",
          line_of(
              warm_lines[k]
          ),
          reads_of(
              warm_lines[k]
          )
          ));

  // Streams of hits
  start_reads = total_reads;
  worst = 0;
  worst_ops = 0;
  missed = 0;
  start_window_streams();

  for (int round = 0; round < int'(rounds); round++) begin
    int unsigned waited;
    int unsigned latency;
    int unsigned others;
    int unsigned round_cycles;
    int unsigned round_ops;
    string       answers;

    wait_cycles($urandom_range(500, 200));
    lone_accepted = 0;
    lone_answered = 0;
    foreach (lone_stream_answers[c]) lone_stream_answers[c] = 0;
    read_req(2, LONE_ID, lone_line, 4);

    // AR handshake
    waited = 0;
    while (!lone_accepted && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    check(lone_accepted, $sformatf("round %0d: read of B not accepted in 1000 cycles", round));
    round_cycles = cycle_bound + 2 * weights * lone_older;
    round_ops = ops_bound + weights * lone_older;

    // First R beat
    waited = 0;
    while (lone_accepted && !lone_answered && (waited < give_up || waited <= round_cycles)) begin
      @(posedge clk);
      waited++;
    end
    latency = lone_answered ? int'(lone_r_cycle - lone_ar_cycle) : waited;
    if (latency > worst) worst = latency;
    answers = "";
    others  = 0;
    foreach (stream_lines[c]) begin
      if (stream_lines[c].size() != 0) begin
        answers = {
          answers, $sformatf(", partition %0d %0d", stream_partition[c], lone_stream_answers[c])
        };
        if (stream_partition[c] != 4) others += lone_stream_answers[c];
      end
    end
    if (others > worst_ops) worst_ops = others;
    if (!lone_answered || latency > round_cycles || others > round_ops) missed++;
    $display(
        "tb_top: round %0d: B %s %0d cycles after its handshake, %0d older reads of its partition, reads answered meanwhile%s",
        round, lone_answered ? "answered" : "not answered", latency, lone_older, answers);
    if (lone_answered) begin
      check(latency <= round_cycles, $sformatf(
            "round %0d: B answered %0d cycles after its handshake, bound %0d",
            round,
            latency,
            round_cycles
            ));
      check(others <= round_ops, $sformatf(
            "round %0d: %0d reads of other partitions answered while B waited, bound %0d",
            round,
            others,
            round_ops
            ));
    end else
      fail($sformatf(
           "round %0d: B not answered %0d cycles after its handshake, bound %0d",
           round,
           waited,
           round_cycles
           ));

    // Release B by stopping the streams
    if (!lone_answered) begin
      stop_window_streams();
      drain_core(2, 20000);
      check(lone_answered, $sformatf("round %0d: B unanswered after the streams stopped", round));
      start_window_streams();
    end else begin
      drain_core(2, 20000);
    end
  end

  stop_window_streams();
  drain();
  check(total_reads == start_reads, $sformatf(
        "%0d memory reads while the resident lines were read", total_reads - start_reads));
  $display(
      "tb_top: lone read beside a same-set stream: worst %0d cycles and %0d reads of other partitions, %0d of %0d rounds over their bounds (%0d and %0d with no older read)",
      worst, worst_ops, missed, rounds, cycle_bound, ops_bound);
endtask

// =============================================================================
// Dispatch
// =============================================================================
function automatic bit is_window_test(input string name);
  /*verilator no_inline_task*/
  return name inside {"top_window_lone", "top_window_lone_busy", "top_window_lone_two"};
endfunction

task automatic run_window_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "top_window_lone":      test_window_lone(0, 0);
    "top_window_lone_busy": test_window_lone(1, 0);
    "top_window_lone_two":  test_window_lone(0, 1);
    default:                $fatal(1, "tb_top: unknown test %s", name);
  endcase
endtask
