// =============================================================================
// tb_top_tests_window.svh : lone read beside a same-set stream
// =============================================================================

// =============================================================================
// Lone read monitor
// =============================================================================
// The lone read is the only request on LONE_ID, so its AR handshake and its
// first R beat are taken straight from the slave port. The streams' R beats
// are counted by ID while it waits.
localparam int LONE_ID = 100;
localparam int SAME_SET_ID_BASE = 16;
localparam int OTHER_SET_ID_BASE = 48;
localparam int STREAM_IDS = 16;

bit          window_feeding;
bit          lone_accepted;
bit          lone_answered;
longint      lone_ar_cycle;
longint      lone_r_cycle;
int unsigned lone_same_set_answers;
int unsigned lone_other_set_answers;

initial begin
  window_feeding = 0;
  lone_accepted  = 0;
  lone_answered  = 0;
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
        if (int'(s_axi_rid) >= SAME_SET_ID_BASE && int'(s_axi_rid) < SAME_SET_ID_BASE + STREAM_IDS)
          lone_same_set_answers++;
        if (int'(s_axi_rid) >= OTHER_SET_ID_BASE &&
            int'(s_axi_rid) < OTHER_SET_ID_BASE + STREAM_IDS)
          lone_other_set_answers++;
      end
    end
  end
end

// =============================================================================
// Streams
// =============================================================================
// Core 0 alternates the two same-set lines of partition 3, core 1 walks the
// eight lines of partition 5. The cores' outstanding limits set the depths.
logic [63:0] same_set_lines [$];
logic [63:0] other_set_lines[$];

task automatic feed_window_streams();
  /*verilator no_inline_task*/
  int unsigned same_count;
  int unsigned other_count;
  same_count  = 0;
  other_count = 0;
  while (window_feeding) begin
    while (cores[0].directed.size() < 2) begin
      read_req(0, SAME_SET_ID_BASE + int'(same_count % STREAM_IDS), same_set_lines[same_count%2],
               3);
      same_count++;
    end
    while (cores[1].directed.size() < 2) begin
      read_req(1, OTHER_SET_ID_BASE + int'(other_count % STREAM_IDS),
               other_set_lines[other_count%8], 5);
      other_count++;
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
  drain_core(0, 20000);
  drain_core(1, 20000);
endtask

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
  int unsigned            bound;
  int unsigned            give_up;
  int                     set;
  logic            [63:0] lone_line;
  longint unsigned        start_reads;
  int unsigned            worst;
  int unsigned            missed;

  wait_init_done();
  rounds  = plusarg_int("rounds", 4);
  bound   = LONE_BOUND;
  give_up = plusarg_int("give_up", 6000);
  set     = int'($urandom % (SETS_PER_BANK - 8));

  // Lines of the case
  same_set_lines.delete();
  other_set_lines.delete();
  same_set_lines.push_back(line_addr(0, set, part_tag(3, 0)));
  same_set_lines.push_back(line_addr(0, set, part_tag(3, 1)));
  lone_line = line_addr(0, set, part_tag(4, 0));
  for (int k = 0; k < 8; k++) other_set_lines.push_back(line_addr(0, set + 1 + k, part_tag(5, k)));
  $display("tb_top: lone read in set %0d of bank 0, other lines in sets %0d to %0d", set, set + 1,
           set + 8);

  // WEIGHT 8, memory at 20 cycles
  set_ctrl(5, 0, 0, 8);
  quiet_ddr();
  u_ddr.set_read_latency(20, 20, 0);

  // Warm-up: one read of every line
  read_req(2, 0, same_set_lines[0], 3);
  read_req(2, 1, same_set_lines[1], 3);
  read_req(2, 2, lone_line, 4);
  foreach (other_set_lines[k]) read_req(2, 3 + k, other_set_lines[k], 5);
  drain();
  drain_memory();
  check(reads_of(lone_line) == 1, $sformatf("line B read %0d times from memory", reads_of(lone_line)
        ));
  foreach (same_set_lines[k])
    check(reads_of(same_set_lines[k]) == 1, $sformatf(
          "line A%0d read %0d times from memory", k, reads_of(same_set_lines[k])));
  foreach (other_set_lines[k])
    check(reads_of(other_set_lines[k]) == 1, $sformatf(
          "line %0d of partition 5 read %0d times from memory", k, reads_of(other_set_lines[k])));

  // Streams of hits
  cores[0].max_outstanding = 6;
  cores[1].max_outstanding = 12;
  start_reads = total_reads;
  worst = 0;
  missed = 0;
  start_window_streams();

  for (int round = 0; round < int'(rounds); round++) begin
    int unsigned waited;
    int unsigned latency;

    wait_cycles($urandom_range(500, 200));
    lone_accepted          = 0;
    lone_answered          = 0;
    lone_same_set_answers  = 0;
    lone_other_set_answers = 0;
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
    if (!lone_answered || latency > bound) missed++;
    if (lone_answered)
      $display(
          "tb_top: round %0d: B answered %0d cycles after its handshake, while partition 3 had %0d reads answered and partition 5 had %0d",
          round,
          latency,
          lone_same_set_answers,
          lone_other_set_answers
      );
    else
      $display(
          "tb_top: round %0d: B not answered within %0d cycles, while partition 3 had %0d reads answered and partition 5 had %0d",
          round,
          waited,
          lone_same_set_answers,
          lone_other_set_answers
      );
    if (lone_answered)
      check(latency <= bound, $sformatf(
            "round %0d: B answered %0d cycles after its handshake, bound %0d", round, latency, bound
            ));
    else
      fail($sformatf(
           "round %0d: B not answered %0d cycles after its handshake, bound %0d",
           round,
           waited,
           bound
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
      worst, missed, rounds, bound);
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
