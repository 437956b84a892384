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
                                 input int depth);
  /*verilator no_inline_task*/
  stream_partition[core]      = partition;
  stream_id_base[core]        = id_base;
  cores[core].max_outstanding = depth;
endtask

// =============================================================================
// Lone read monitor
// =============================================================================
// The lone read is the only request on LONE_ID, so its AR handshake and its
// first R beat are taken straight from the slave port. The streams' reads
// answered while it waits are counted by core.
localparam int LONE_ID = 100;

bit          lone_accepted;
bit          lone_answered;
longint      lone_ar_cycle;
longint      lone_r_cycle;
int unsigned lone_stream_answers[NUM_CORES];

initial begin
  lone_accepted = 0;
  lone_answered = 0;
end

always @(posedge clk) begin
  if (rst_n) begin
    if (s_axi_arvalid && s_axi_arready && int'(s_axi_arid) == LONE_ID) begin
      lone_accepted = 1;
      lone_ar_cycle = cycle;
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
// after its handshake, the streams are stopped to release it.
//
// The bound is this test's own, from the AR handshake to the first R beat.
// It allows several rounds of the weighted round-robin over the three
// partitions (1 + 1 + 8 takes) and an unloaded hit.
localparam int LONE_BOUND = 200;

task automatic test_window_lone();
  /*verilator no_inline_task*/
  int unsigned            rounds;
  int unsigned            give_up;
  int                     set;
  logic            [63:0] lone_line;
  logic            [63:0] warm_lines     [$];
  int                     warm_partitions[$];
  longint unsigned        start_reads;
  int unsigned            worst;
  int unsigned            missed;

  wait_init_done();
  rounds  = plusarg_int("rounds", 4);
  give_up = plusarg_int("give_up", 6000);
  set     = int'($urandom % (SETS_PER_BANK - 8));

  // Lines and streams of the case
  foreach (stream_lines[c]) stream_lines[c].delete();
  stream_lines[0].push_back(line_addr(0, set, part_tag(3, 0)));
  stream_lines[0].push_back(line_addr(0, set, part_tag(3, 1)));
  for (int k = 0; k < 8; k++) stream_lines[1].push_back(line_addr(0, set + 1 + k, part_tag(5, k)));
  add_window_stream(0, 3, 16, 6);
  add_window_stream(1, 5, 48, 12);
  lone_line = line_addr(0, set, part_tag(4, 0));
  $display("tb_top: lone read in set %0d of bank 0, other lines in sets %0d to %0d", set, set + 1,
           set + 8);

  // WEIGHT 8, memory at 20 cycles
  set_ctrl(5, 0, 0, 8);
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
  missed = 0;
  start_window_streams();

  for (int round = 0; round < int'(rounds); round++) begin
    int unsigned waited;
    int unsigned latency;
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

    // First R beat
    waited = 0;
    while (lone_accepted && !lone_answered && waited < give_up) begin
      @(posedge clk);
      waited++;
    end
    latency = lone_answered ? int'(lone_r_cycle - lone_ar_cycle) : waited;
    if (latency > worst) worst = latency;
    if (!lone_answered || latency > LONE_BOUND) missed++;
    answers = "";
    foreach (stream_lines[c])
    if (stream_lines[c].size() != 0)
      answers = {
        answers, $sformatf(", partition %0d %0d", stream_partition[c], lone_stream_answers[c])
      };
    $display("tb_top: round %0d: B %s %0d cycles after its handshake, reads answered meanwhile%s",
             round, lone_answered ? "answered" : "not answered", latency, answers);
    if (lone_answered)
      check(latency <= LONE_BOUND, $sformatf(
            "round %0d: B answered %0d cycles after its handshake, bound %0d",
            round,
            latency,
            LONE_BOUND
            ));
    else
      fail($sformatf(
           "round %0d: B not answered %0d cycles after its handshake, bound %0d",
           round,
           waited,
           LONE_BOUND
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
      "tb_top: lone read beside a same-set stream: worst %0d cycles, %0d of %0d rounds over the bound of %0d",
      worst, missed, rounds, LONE_BOUND);
endtask

// =============================================================================
// Dispatch
// =============================================================================
function automatic bit is_window_test(input string name);
  /*verilator no_inline_task*/
  return name inside {"top_window_lone"};
endfunction

task automatic run_window_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "top_window_lone": test_window_lone();
    default:           $fatal(1, "tb_top: unknown test %s", name);
  endcase
endtask
