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
// Watched reads beside a latency-class stream
// =============================================================================
// Each watched read is the only request on its ID. Its handshake and first R
// beat are taken from the slave port, and the streams' reads answered while
// it waits are counted by core. Every stream read's latency is kept as well,
// since a stream ID has one read outstanding at a time.
localparam int WATCHED_READS = 2;

int          watched_id      [WATCHED_READS];
bit          watched_accepted[WATCHED_READS];
bit          watched_answered[WATCHED_READS];
longint      watched_ar_cycle[WATCHED_READS];
longint      watched_r_cycle [WATCHED_READS];
int unsigned watched_answers [WATCHED_READS] [NUM_CORES];
longint      stream_ar_cycle [256];
int unsigned stream_worst    [NUM_CORES];
int unsigned stream_answered [NUM_CORES];

initial begin
  foreach (watched_id[w]) begin
    watched_id[w]       = -1;
    watched_accepted[w] = 0;
    watched_answered[w] = 0;
  end
end

function automatic int stream_core_of(input int id);
  /*verilator no_inline_task*/
  foreach (stream_lines[c])
  if (stream_lines[c].size() != 0 && id >= stream_id_base[c] && id < stream_id_base[c] + STREAM_IDS)
    return c;
  return -1;
endfunction

always @(posedge clk) begin
  if (rst_n) begin
    if (s_axi_arvalid && s_axi_arready) begin
      foreach (watched_id[w]) begin
        if (int'(s_axi_arid) == watched_id[w] && !watched_accepted[w]) begin
          watched_accepted[w] = 1;
          watched_ar_cycle[w] = cycle;
        end
      end
      stream_ar_cycle[int'(s_axi_arid)] = cycle;
    end
    if (s_axi_rvalid && s_axi_rready) begin
      int core;
      core = stream_core_of(int'(s_axi_rid));
      foreach (watched_id[w]) begin
        if (int'(s_axi_rid) == watched_id[w] && watched_accepted[w] && !watched_answered[w]) begin
          watched_answered[w] = 1;
          watched_r_cycle[w]  = cycle;
        end
        if (core >= 0 && s_axi_rlast && watched_accepted[w] && !watched_answered[w])
          watched_answers[w][core]++;
      end
      if (core >= 0 && s_axi_rlast) begin
        int unsigned latency;
        latency = int'(cycle - stream_ar_cycle[int'(s_axi_rid)]);
        if (latency > stream_worst[core]) stream_worst[core] = latency;
        stream_answered[core]++;
      end
    end
  end
end

function automatic void watch_read(input int slot, input int id);
  /*verilator no_inline_task*/
  watched_id[slot]       = id;
  watched_accepted[slot] = 0;
  watched_answered[slot] = 0;
  foreach (watched_answers[slot][c]) watched_answers[slot][c] = 0;
endfunction

function automatic bit watched_waiting(input int slot);
  /*verilator no_inline_task*/
  return watched_accepted[slot] && !watched_answered[slot];
endfunction

// Reads of weighted partitions other than the watched read's own, answered
// while it waited
function automatic int unsigned weighted_answers(input int slot, input int own_partition);
  /*verilator no_inline_task*/
  int unsigned total;
  total = 0;
  foreach (stream_lines[c])
  if (stream_lines[c].size() != 0 && stream_partition[c] != own_partition &&
        stream_weight[c] != 0)
    total += watched_answers[slot][c];
  return total;
endfunction

function automatic string answers_text(input int slot);
  /*verilator no_inline_task*/
  string text;
  text = "";
  foreach (stream_lines[c])
  if (stream_lines[c].size() != 0)
    text = {text, $sformatf(", partition %0d %0d", stream_partition[c], watched_answers[slot][c])};
  return text;
endfunction

// =============================================================================
// Reads beside a latency-class stream of their set
// =============================================================================
// Partition 6 (LATENCY 1, WEIGHT 1) keeps four hits to lines L0 and L1 of
// set U in bank 0 outstanding, and partition 7 reads its resident line R of
// set U once a round. R must be answered within the bound of every round.
//
// The two-stream form keeps the streams of top_window_lone beside it, with
// set S = U - 9: partition 3 keeps six hits to A0 and A1 of S outstanding
// and partition 5 (WEIGHT 8) twelve to its lines of S + 1 to S + 8. In every
// round partition 7 reads R and, 200 to 400 cycles later, partition 4 reads
// its line B of S, and each must be answered within its bound.
//
// A read that is still unanswered +give_up cycles after its handshake, or
// after its bound if that is later, is released by stopping the streams.
//
// The bounds follow section 7.1 of the specification. R becomes ready at the
// pick two cycles after its handshake, and its first R beat follows its pick
// by seven cycles (section 13.2). While U is busy, the next take of U comes
// within six cycles, and an urgent take of U flags R. A weighted-class take
// that passes over partition 7 flags it too, within N + 1 takes of two
// cycles each.
//
// A reservation starts two cycles after the take that flags its request and
// is late 16 cycles after it starts, when urgent lookups of its set are held
// as well. The op of the set already at the bank input is then taken within
// six cycles, and the set leaves the window within six cycles of that take.
// The reservation is due one cycle later, and at most one weighted-class op,
// holding the bank input for up to three cycles, goes before the holder's
// pick. One reservation therefore lasts up to 35 cycles from the flagging
// take, or 36 with the cycle in which it ends. That gives R 50 cycles in the
// single form, where no other request of the bank is weighted.
//
// In the two-stream form up to REQ_ENTRIES - 1 reservations of other
// requests can stand before R's own. Partition 6's lookups of U take the
// bank input for one cycle at most once every six cycles, so this wait is
// stretched by a sixth and one cycle. N counts partitions 3, 5 and 4
// (weights 1, 8 and 1).
//
// B is held to the bound of top_window_lone, 4N + 43 cycles with N = 9,
// stretched for partition 6 as above, and to 2N + 25 reads of partitions 3
// and 5 answered while it waits. When R still waits at B's handshake, R's
// reservation can stand ahead of B, so R's bound is added to B's.
localparam int URGENT_R_ID        = 100;
localparam int URGENT_TWO_R       = 120;
localparam int URGENT_TWO_B       = 121;
localparam int URGENT_DEPTH       = 4;
localparam int RESERVATION_CYCLES = 35;
localparam int FLAG_CYCLES        = 6;
localparam int PICK_CYCLES        = 2;
localparam int ANSWER_CYCLES      = 7;

function automatic int unsigned stretch_for_urgent(input int unsigned cycles);
  /*verilator no_inline_task*/
  return (6 * cycles + 4) / 5 + 1;
endfunction

function automatic int unsigned urgent_read_bound(input bit two_streams, input int unsigned weights);
  /*verilator no_inline_task*/
  int unsigned cycles;
  if (!two_streams) return PICK_CYCLES + FLAG_CYCLES + RESERVATION_CYCLES + ANSWER_CYCLES;
  cycles = PICK_CYCLES + 2 * (weights + 1) + (REQ_ENTRIES - 1) * (RESERVATION_CYCLES + 1) +
      RESERVATION_CYCLES + ANSWER_CYCLES;
  return stretch_for_urgent(cycles);
endfunction

task automatic test_window_urgent(input bit two_streams);
  /*verilator no_inline_task*/
  int unsigned            rounds;
  int unsigned            give_up;
  int                     set_u;
  int                     set_s;
  logic            [63:0] line_r;
  logic            [63:0] line_b;
  logic            [63:0] warm_lines     [$];
  int                     warm_partitions[$];
  longint unsigned        start_reads;
  int unsigned            weights;
  int unsigned            ops_b;
  int unsigned            bound_r;
  int unsigned            bound_b;
  int unsigned            worst_r;
  int unsigned            worst_b;
  int unsigned            missed;

  wait_init_done();
  rounds  = plusarg_int("rounds", 4);
  give_up = plusarg_int("give_up", 6000);

  // Lines and streams of the case
  foreach (stream_lines[c]) stream_lines[c].delete();
  foreach (stream_weight[c]) stream_weight[c] = 0;
  if (two_streams) begin
    set_s = int'($urandom % (SETS_PER_BANK - 9));
    set_u = set_s + 9;
    stream_lines[0].push_back(line_addr(0, set_s, part_tag(3, 0)));
    stream_lines[0].push_back(line_addr(0, set_s, part_tag(3, 1)));
    for (int k = 0; k < 8; k++)
      stream_lines[1].push_back(line_addr(0, set_s + 1 + k, part_tag(5, k)));
    add_window_stream(0, 3, 16, 6, 1);
    add_window_stream(1, 5, 48, 12, 8);
    stream_lines[4].push_back(line_addr(0, set_u, part_tag(6, 0)));
    stream_lines[4].push_back(line_addr(0, set_u, part_tag(6, 1)));
    add_window_stream(4, 6, 80, URGENT_DEPTH, 1);
    stream_weight[4] = 0;
  end else begin
    set_s = -1;
    set_u = int'($urandom % SETS_PER_BANK);
    stream_lines[0].push_back(line_addr(0, set_u, part_tag(6, 0)));
    stream_lines[0].push_back(line_addr(0, set_u, part_tag(6, 1)));
    add_window_stream(0, 6, 16, URGENT_DEPTH, 1);
    stream_weight[0] = 0;
  end
  set_ctrl(6, 1, 0, 1);
  line_r = line_addr(0, set_u, part_tag(7, 0));
  line_b = two_streams ? line_addr(0, set_s, part_tag(4, 0)) : '0;
  $display("tb_top: R in set %0d of bank 0%s", set_u,
           two_streams ? $sformatf(", B in set %0d", set_s) : "");

  // Bounds
  weights = 0;
  foreach (stream_lines[c]) if (stream_lines[c].size() != 0) weights += stream_weight[c];
  bound_r = urgent_read_bound(two_streams, two_streams ? weights + 1 : weights);
  bound_b = stretch_for_urgent(4 * weights + 43);
  ops_b   = 2 * weights + 16 + 9;
  $display("tb_top: R bound %0d cycles%s", bound_r, two_streams ? $sformatf(
           ", N = %0d for B, B bound %0d cycles and %0d reads", weights, bound_b, ops_b) : "");

  // Memory at 20 cycles
  quiet_ddr();
  u_ddr.set_read_latency(20, 20, 0);

  // Warm-up: one read of every line
  warm_lines.push_back(line_r);
  warm_partitions.push_back(7);
  if (two_streams) begin
    warm_lines.push_back(line_b);
    warm_partitions.push_back(4);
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

  // Streams of hits
  start_reads = total_reads;
  worst_r = 0;
  worst_b = 0;
  missed = 0;
  foreach (stream_worst[c]) begin
    stream_worst[c]    = 0;
    stream_answered[c] = 0;
  end
  start_window_streams();

  for (int round = 0; round < int'(rounds); round++) begin
    int unsigned waited;
    int unsigned latency_r;
    int unsigned latency_b;
    int unsigned round_bound_b;
    int unsigned others;
    bit          r_waited_for_b;

    watch_read(0, two_streams ? URGENT_TWO_R : URGENT_R_ID);
    watch_read(1, -1);
    if (two_streams) wait_cycles($urandom_range(400, 200));
    else wait_cycles($urandom_range(300, 100));
    read_req(2, watched_id[0], line_r, 7);

    // Handshakes
    waited = 0;
    while (!watched_accepted[0] && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    check(watched_accepted[0], $sformatf("round %0d: read of R not accepted in 1000 cycles", round));
    r_waited_for_b = 0;
    round_bound_b  = bound_b;
    if (two_streams) begin
      wait_cycles($urandom_range(400, 200));
      watch_read(1, URGENT_TWO_B);
      read_req(3, watched_id[1], line_b, 4);
      waited = 0;
      while (!watched_accepted[1] && waited < 1000) begin
        @(posedge clk);
        waited++;
      end
      check(watched_accepted[1], $sformatf(
            "round %0d: read of B not accepted in 1000 cycles", round));

      r_waited_for_b = watched_waiting(0);
      if (r_waited_for_b) round_bound_b = bound_b + bound_r;
    end

    // First R beats
    waited = 0;
    while ((watched_waiting(0) || watched_waiting(1)) &&
           (waited < give_up || waited <= bound_r || waited <= round_bound_b)) begin
      @(posedge clk);
      waited++;
    end

    latency_r = watched_answered[0] ? int'(watched_r_cycle[0] - watched_ar_cycle[0]) :
        int'(cycle - watched_ar_cycle[0]);
    if (latency_r > worst_r) worst_r = latency_r;
    $display("tb_top: round %0d: R %s %0d cycles after its handshake, reads answered meanwhile%s",
             round, watched_answered[0] ? "answered" : "not answered", latency_r,
             answers_text(0));
    if (watched_answered[0])
      check(latency_r <= bound_r, $sformatf(
            "round %0d: R answered %0d cycles after its handshake, bound %0d", round, latency_r,
            bound_r));
    else
      fail($sformatf("round %0d: R not answered %0d cycles after its handshake, bound %0d", round,
                     latency_r, bound_r));
    if (!watched_answered[0] || latency_r > bound_r) missed++;

    if (two_streams) begin
      latency_b = watched_answered[1] ? int'(watched_r_cycle[1] - watched_ar_cycle[1]) :
          int'(cycle - watched_ar_cycle[1]);
      if (latency_b > worst_b) worst_b = latency_b;
      $display(
          "tb_top: round %0d: B %s %0d cycles after its handshake, R %s at it, reads answered meanwhile%s",
          round, watched_answered[1] ? "answered" : "not answered", latency_b,
          r_waited_for_b ? "waiting" : "answered", answers_text(1));
      others = weighted_answers(1, 4);
      if (watched_answered[1]) begin
        check(latency_b <= round_bound_b, $sformatf(
              "round %0d: B answered %0d cycles after its handshake, bound %0d", round, latency_b,
              round_bound_b));
        if (!r_waited_for_b)
          check(others <= ops_b, $sformatf(
                "round %0d: %0d reads of partitions 3 and 5 answered while B waited, bound %0d",
                round, others, ops_b));
      end else
        fail($sformatf("round %0d: B not answered %0d cycles after its handshake, bound %0d",
                       round, latency_b, round_bound_b));
      if (!watched_answered[1] || latency_b > round_bound_b || (!r_waited_for_b && others > ops_b))
        missed++;
    end

    // Release the reads by stopping the streams
    if (watched_waiting(0) || watched_waiting(1)) begin
      stop_window_streams();
      drain_core(2, 20000);
      drain_core(3, 20000);
      check(watched_answered[0], $sformatf("round %0d: R unanswered after the streams stopped",
                                           round));
      if (two_streams)
        check(watched_answered[1], $sformatf(
              "round %0d: B unanswered after the streams stopped", round));
      start_window_streams();
    end else begin
      drain_core(2, 20000);
      drain_core(3, 20000);
    end
  end

  // Streams' own answers
  stop_window_streams();
  drain();
  foreach (stream_lines[c]) begin
    if (stream_lines[c].size() != 0) begin
      $display("tb_top: partition %0d: %0d reads answered, worst %0d cycles", stream_partition[c],
               stream_answered[c], stream_worst[c]);
      check(stream_answered[c] != 0, $sformatf("partition %0d: no stream read answered",
                                               stream_partition[c]));
    end
  end
  check(total_reads == start_reads, $sformatf(
        "%0d memory reads while the resident lines were read", total_reads - start_reads));
  $display(
      "tb_top: reads beside a latency-class stream: worst R %0d cycles (bound %0d)%s, %0d reads over their bounds",
      worst_r, bound_r, two_streams ? $sformatf(", worst B %0d cycles (bound %0d)", worst_b,
                                                bound_b) : "", missed);
endtask

// =============================================================================
// Dispatch
// =============================================================================
function automatic bit is_window_test(input string name);
  /*verilator no_inline_task*/
  return name inside {"top_window_lone", "top_window_lone_busy", "top_window_lone_two",
                      "top_window_urgent", "top_window_urgent_two"};
endfunction

task automatic run_window_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "top_window_lone":      test_window_lone(0, 0);
    "top_window_lone_busy": test_window_lone(1, 0);
    "top_window_lone_two":  test_window_lone(0, 1);
    "top_window_urgent":     test_window_urgent(0);
    "top_window_urgent_two": test_window_urgent(1);
    default:                $fatal(1, "tb_top: unknown test %s", name);
  endcase
endtask
