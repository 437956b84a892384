// =============================================================================
// tb_top_tests_maint.svh : maintenance, sweeper, allocator and register tests
// =============================================================================

// =============================================================================
// Register offsets and codes
// =============================================================================
localparam logic [15:0] ADDR_MAINT_CTRL = 16'h0040;
localparam logic [15:0] ADDR_MAINT_STATUS = 16'h0044;
localparam logic [15:0] ADDR_MAINT_SET = 16'h0048;
localparam logic [15:0] ADDR_MAINT_WAY = 16'h004C;
localparam logic [15:0] ADDR_MAINT_BASE_L = 16'h0050;
localparam logic [15:0] ADDR_MAINT_BASE_H = 16'h0054;
localparam logic [15:0] ADDR_MAINT_LIMIT_L = 16'h0058;
localparam logic [15:0] ADDR_MAINT_LIMIT_H = 16'h005C;
localparam logic [15:0] ADDR_MAINT_PART = 16'h0060;
localparam logic [15:0] ADDR_EPOCH_LENGTH = 16'h00C8;
localparam logic [15:0] ADDR_EPOCH_COUNT = 16'h00CC;
localparam logic [15:0] ADDR_ALLOC_CTRL = 16'h0100;
localparam logic [15:0] ADDR_ALLOC_STATUS = 16'h0104;
localparam logic [15:0] ADDR_ALLOC_APPLY = 16'h0108;
localparam logic [15:0] ADDR_ALLOC_RESULT = 16'h0400;
localparam logic [15:0] ADDR_PART_ALLOC = 16'h0018;
localparam logic [15:0] ADDR_MON_ROW = 16'h3000;
localparam logic [15:0] ADDR_MON_CTRL = 16'h0000;
localparam logic [15:0] ADDR_MON_ACCESSES = 16'h0004;
localparam logic [15:0] ADDR_MON_ACCESSES_SNAP = 16'h0008;
localparam logic [15:0] ADDR_MON_HITS = 16'h0040;
localparam logic [15:0] ADDR_MON_HITS_SNAP = 16'h0080;

localparam int OP_CLEAN = 1;
localparam int OP_INVALIDATE = 2;
localparam int OP_CLEAN_INVALIDATE = 3;
localparam int SCOPE_SET_WAY = 0;
localparam int SCOPE_RANGE = 1;
localparam int SCOPE_PARTITION = 2;
localparam int MONITOR_GROUPS = 4;
localparam int GLOBAL_SET_COUNT = NUM_BANKS * SETS_PER_BANK;
localparam int SAMPLING_RATIO = GLOBAL_SET_COUNT / SAMPLED_SETS < 1 ? 1 :
    GLOBAL_SET_COUNT / SAMPLED_SETS;

// Partitions of the maintenance tests: two under test, three for background
// traffic, all of them inside the smallest partition count
localparam int PART_SCOPE = NUM_PARTITIONS - 3;
localparam int PART_OTHER = NUM_PARTITIONS - 2;
localparam int PART_EXTRA = NUM_PARTITIONS - 1;
localparam int BACKGROUND_PARTS = 3;

// =============================================================================
// Maintenance helpers
// =============================================================================
typedef struct {
  int          op;
  int          scope;
  int          bank;
  int          set;
  int          way;
  logic [63:0] base;
  logic [63:0] limit;
  int          partition;
} maint_op_t;

function automatic string op_name(input int op);
  /*verilator no_inline_task*/
  case (op)
    OP_CLEAN:            return "clean";
    OP_INVALIDATE:       return "invalidate";
    OP_CLEAN_INVALIDATE: return "clean-and-invalidate";
    default:             return "none";
  endcase
endfunction

function automatic string scope_name(input int scope);
  /*verilator no_inline_task*/
  case (scope)
    SCOPE_SET_WAY:   return "set and way";
    SCOPE_RANGE:     return "address range";
    SCOPE_PARTITION: return "partition";
    default:         return "none";
  endcase
endfunction

function automatic logic [31:0] maint_ctrl_word(input maint_op_t op, input bit start);
  /*verilator no_inline_task*/
  return (32'(start) << 31) | (32'(op.scope) << 4) | 32'(op.op);
endfunction

// Operands and start in one sequence. While an operation runs every write of
// a maintenance register is refused.
task automatic maint_start(input maint_op_t op, input bit refused = 0);
  /*verilator no_inline_task*/
  apb_write(ADDR_MAINT_SET, (32'(op.bank) << 16) | 32'(op.set), refused);
  apb_write(ADDR_MAINT_WAY, 32'(op.way), refused);
  apb_write(ADDR_MAINT_BASE_L, op.base[31:0] & 32'hFFFF_FFC0, refused);
  apb_write(ADDR_MAINT_BASE_H, 32'(op.base >> 32), refused);
  apb_write(ADDR_MAINT_LIMIT_L, op.limit[31:0] & 32'hFFFF_FFC0, refused);
  apb_write(ADDR_MAINT_LIMIT_H, 32'(op.limit >> 32), refused);
  apb_write(ADDR_MAINT_PART, 32'(op.partition), refused);
  apb_write(ADDR_MAINT_CTRL, maint_ctrl_word(op, 1), refused);
endtask

// Wait for the interrupt of a completed operation
task automatic maint_wait_irq(input int unsigned limit, input string what, output longint when);
  /*verilator no_inline_task*/
  int unsigned waited;
  waited = 0;
  while (irq !== 1'b1 && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  when = cycle;
  check(irq === 1'b1, $sformatf("%s: no interrupt within %0d cycles", what, limit));
endtask

// Status after the interrupt, then the interrupt cleared by its W1C bit
task automatic maint_finish(input string what);
  /*verilator no_inline_task*/
  logic [31:0] data;
  apb_read(ADDR_MAINT_STATUS, data);
  check(data[0] == 1'b0, $sformatf("%s: MAINT_STATUS.BUSY still set after the interrupt", what));
  apb_read(REG_STATUS, data);
  check(data[STATUS_MAINT_DONE], $sformatf("%s: interrupt without STATUS.MAINT_DONE", what));
  apb_write(REG_STATUS, 32'(1) << STATUS_MAINT_DONE);
  wait_cycles(3);
  check(irq === 1'b0, $sformatf("%s: interrupt still high after STATUS.MAINT_DONE cleared", what));
  apb_read(REG_STATUS, data);
  check(!data[STATUS_MAINT_DONE], $sformatf("%s: STATUS.MAINT_DONE not cleared", what));
endtask

// Memory holds the model's value of every listed line at this moment
function automatic void check_memory_now(ref logic [63:0] lines[$], input string what);
  /*verilator no_inline_task*/
  foreach (lines[i]) begin
    logic [63:0] line;
    line = line_of(lines[i]);
    check(u_sb.model.memory_matches(34'(line), u_ddr.backdoor_read(line)), $sformatf(
          "%s: memory holds stale data of line %h at the interrupt", what, line));
  end
endfunction

function automatic void note_write_counts(ref logic [63:0] lines[$], ref int unsigned counts[$]);
  /*verilator no_inline_task*/
  counts.delete();
  foreach (lines[i]) counts.push_back(writes_of(lines[i]));
endfunction

function automatic void check_not_written(ref logic [63:0] lines[$], ref int unsigned counts[$],
                                          input string what);
  /*verilator no_inline_task*/
  foreach (lines[i])
  check(writes_of(lines[i]) == counts[i], $sformatf(
        "%s: line %h written to memory by an operation that does not cover it",
        what,
        line_of(
            lines[i]
        )
        ));
endfunction

function automatic void check_written(ref logic [63:0] lines[$], ref int unsigned counts[$],
                                      input string what);
  /*verilator no_inline_task*/
  foreach (lines[i])
  check(writes_of(lines[i]) > counts[i], $sformatf(
        "%s: dirty line %h never written to memory", what, line_of(lines[i])));
endfunction

// Read each line once and count the memory reads it caused
task automatic read_lines_expect(ref logic [63:0] lines[$], input int partition, input bit miss,
                                 input string what);
  /*verilator no_inline_task*/
  foreach (lines[i]) begin
    int unsigned prior;
    prior = reads_of(lines[i]);
    read_req(0, 1, lines[i], partition);
    drain_core(0, 20000);
    check(reads_of(lines[i]) == prior + (miss ? 1 : 0), $sformatf(
          "%s: line %h read %s memory, expected a %s",
          what,
          line_of(
              lines[i]
          ),
          reads_of(
              lines[i]
          ) == prior ? "without" : "from",
          miss ? "miss" : "hit"
          ));
  end
endtask

// Every byte of an invalidated line is unknown to the model until written
function automatic void forget_lines(ref logic [63:0] lines[$]);
  /*verilator no_inline_task*/
  foreach (lines[i]) u_sb.model.note_invalidate(34'(line_of(lines[i])));
endfunction

// Masks: background partitions in the lower half, the two partitions under
// test in two quarters of the upper half
function automatic logic [NUM_WAYS-1:0] ways_from(input int low, input int count);
  /*verilator no_inline_task*/
  logic [NUM_WAYS-1:0] mask;
  mask = '0;
  for (int w = low; w < low + count && w < NUM_WAYS; w++) mask[w] = 1'b1;
  return mask;
endfunction

localparam int QUARTER = NUM_WAYS / 4;

task automatic maint_masks();
  /*verilator no_inline_task*/
  for (int p = 0; p < NUM_PARTITIONS; p++) set_shadow(p, ways_from(0, NUM_WAYS / 2));
  set_shadow(PART_SCOPE, ways_from(NUM_WAYS / 2, QUARTER));
  set_shadow(PART_OTHER, ways_from(NUM_WAYS / 2 + QUARTER, QUARTER));
  commit_masks();
  u_sb.model.set_mask(PART_SCOPE, 16'(ways_from(NUM_WAYS / 2, QUARTER)));
endtask

// Background traffic of three partitions on cores 2 to 7
task automatic background_traffic(input int unsigned rate);
  /*verilator no_inline_task*/
  for (int c = 2; c < NUM_CORES; c++) begin
    cores[c].partitions.delete();
    cores[c].partitions.push_back(1 + c % BACKGROUND_PARTS);
    cores[c].rate_pct           = rate;
    cores[c].read_pct           = 50;
    cores[c].loop_lines         = 32;
    cores[c].zipf_lines         = 64;
    cores[c].stream_stride      = 1;
    cores[c].partial_strobe_pct = 30;
    cores[c].enabled            = 1;
  end
endtask

task automatic fresh_start();
  /*verilator no_inline_task*/
  reset_block(4);
  wait_init_done();
  apb_write(REG_IRQ_ENABLE, 32'(1) << STATUS_MAINT_DONE);
endtask

// =============================================================================
// Each operation on each scope, with traffic running
// =============================================================================
// The scope partition writes dirty lines and reads clean ones, the other
// partition writes dirty lines outside every scope. At the interrupt every
// dirty line in scope must be in memory (clean) or never written (invalidate),
// and no line outside the scope is written.
task automatic maint_case(input int op, input int scope, input int round);
  /*verilator no_inline_task*/
  maint_op_t          request;
  logic        [63:0] dirty_in    [$];
  logic        [63:0] clean_in    [$];
  logic        [63:0] dirty_out   [$];
  int unsigned        counts_in   [$];
  int unsigned        counts_out  [$];
  logic        [31:0] data;
  longint             start_cycle;
  longint             done_cycle;
  string              what;
  int                 base_index;

  what = $sformatf("%s by %s", op_name(op), scope_name(scope));
  fresh_start();
  maint_masks();
  base_index = 16 * round;

  // Lines under test
  request.op = op;
  request.scope = scope;
  request.bank = 0;
  request.set = 0;
  request.way = 0;
  request.base = '0;
  request.limit = '0;
  request.partition = PART_SCOPE;
  case (scope)
    SCOPE_SET_WAY: begin
      // Fills of a fresh set take the lowest invalid way of the mask, so the
      // second line written lands in the second way of the partition
      request.bank = round % NUM_BANKS;
      request.set  = 5 + round;
      request.way  = NUM_WAYS / 2 + 1;
      for (int i = 0; i < QUARTER; i++) begin
        logic [63:0] addr;
        addr = line_addr(request.bank, request.set, part_tag(PART_SCOPE, base_index + i));
        write_req(0, 0, addr, PART_SCOPE, '1);
        drain_core(0);
        if (i == 1) dirty_in.push_back(addr);
        else dirty_out.push_back(addr);
      end
    end
    SCOPE_RANGE: begin
      request.base  = line_addr(0, 0, part_tag(PART_SCOPE, base_index));
      request.limit = line_addr(0, 0, part_tag(PART_SCOPE, base_index + 8)) - 64;
      for (int i = 0; i < 8; i++) begin
        dirty_in.push_back(line_addr(i % NUM_BANKS, 8 + i, part_tag(PART_SCOPE, base_index + i)));
        write_req(0, 0, dirty_in[i], PART_SCOPE, (i % 3 == 2) ? random_strobes() : '1);
      end
      for (int i = 0; i < 4; i++) begin
        clean_in.push_back(line_addr(i % NUM_BANKS, 20 + i, part_tag(PART_SCOPE, base_index + 4 + i)
                           ));
        read_req(0, 1, clean_in[i], PART_SCOPE);
        dirty_out.push_back(line_addr(
                            i % NUM_BANKS, 24 + i, part_tag(PART_SCOPE, base_index + 8 + i)));
        write_req(0, 2, dirty_out[i], PART_SCOPE, '1);
      end
    end
    default: begin
      for (int i = 0; i < 8; i++) begin
        dirty_in.push_back(line_addr(i % NUM_BANKS, 8 + i, part_tag(PART_SCOPE, base_index + i)));
        write_req(0, 0, dirty_in[i], PART_SCOPE, (i % 3 == 2) ? random_strobes() : '1);
      end
      for (int i = 0; i < 4; i++) begin
        clean_in.push_back(line_addr(i % NUM_BANKS, 20 + i, part_tag(PART_SCOPE, base_index + 8 + i)
                           ));
        read_req(0, 1, clean_in[i], PART_SCOPE);
        dirty_out.push_back(line_addr(i % NUM_BANKS, 8 + i, part_tag(PART_OTHER, base_index + i)));
        write_req(1, 16, dirty_out[i], PART_OTHER, '1);
      end
    end
  endcase
  drain();
  note_write_counts(dirty_in, counts_in);
  note_write_counts(dirty_out, counts_out);

  // Start under traffic
  background_traffic(60);
  wait_cycles(200);
  if (op == OP_INVALIDATE) begin
    forget_lines(dirty_in);
    forget_lines(clean_in);
  end
  start_cycle = cycle;
  maint_start(request);
  if (scope != SCOPE_SET_WAY) begin
    apb_read(ADDR_MAINT_STATUS, data);
    check(data[0], $sformatf("%s: MAINT_STATUS.BUSY clear while the walk runs", what));
    apb_write(ADDR_MAINT_CTRL, maint_ctrl_word(request, 1), 1);
    apb_write(ADDR_MAINT_PART, 32'(PART_OTHER), 1);
  end
  maint_wait_irq(60000, what, done_cycle);

  // Memory at the interrupt
  if (op == OP_INVALIDATE) begin
    check_not_written(dirty_in, counts_in, {what, " (dirty data dropped)"});
  end else begin
    check_written(dirty_in, counts_in, what);
    check_memory_now(dirty_in, what);
  end
  check_not_written(dirty_out, counts_out, what);
  $display("tb_top: %s completed %0d cycles after its start under traffic", what,
           done_cycle - start_cycle);
  maint_finish(what);
  stop_traffic();
  drain();

  // Invalidated lines miss, the rest still hit
  read_lines_expect(dirty_in, PART_SCOPE, op != OP_CLEAN, what);
  read_lines_expect(clean_in, PART_SCOPE, op != OP_CLEAN, what);
  read_lines_expect(dirty_out, scope == SCOPE_PARTITION ? PART_OTHER : PART_SCOPE, 0, what);
endtask

task automatic test_maint_ops();
  /*verilator no_inline_task*/
  int round;
  round = 0;
  for (int scope = SCOPE_SET_WAY; scope <= SCOPE_PARTITION; scope++)
    for (int op = OP_CLEAN; op <= OP_CLEAN_INVALIDATE; op++) begin
      maint_case(op, scope, round);
      round++;
    end
endtask

// =============================================================================
// Reset during a walk, then AXI and APB accesses in the first cycle after it
// =============================================================================
task automatic test_maint_reset_walk();
  /*verilator no_inline_task*/
  maint_op_t request;
  logic [63:0] dirty_in[$];
  longint done_cycle;
  for (int round = 0; round < plusarg_int("rounds", 3); round++) begin
    logic [63:0] addr;
    logic [31:0] data;
    int unsigned waits;

    fresh_start();
    maint_masks();
    dirty_in.delete();
    for (int i = 0; i < 8; i++) begin
      dirty_in.push_back(line_addr(i % NUM_BANKS, 30 + i, part_tag(PART_SCOPE, 200 + 16 * round + i)
                         ));
      write_req(0, 0, dirty_in[i], PART_SCOPE, '1);
    end
    drain();
    background_traffic(60);
    wait_cycles(100);
    request = '{OP_CLEAN_INVALIDATE, SCOPE_PARTITION, 0, 0, 0, '0, '0, PART_SCOPE};
    maint_start(request);
    wait_cycles(3 + 5 * round);
    stop_traffic();

    // Reset in mid-walk, requests queued for the first cycle after it
    rst_n = 1'b0;
    wait_cycles(3);
    foreach (cores[c]) cores[c].directed.delete();
    addr = line_addr(round % NUM_BANKS, 40 + round, part_tag(PART_SCOPE, 400 + round));
    read_req(0, 0, addr, PART_SCOPE);
    write_req(1, 16, line_addr(round % NUM_BANKS, 41 + round, part_tag(PART_SCOPE, 410 + round)),
              PART_SCOPE, random_strobes());
    wait_cycles(2);
    @(posedge clk);
    #1 rst_n = 1'b1;
    resets++;
    reset_end_cycle = cycle;
    init_seen = 0;
    for (int p = 0; p < 64; p++) begin
      live_mask[p]   = ALL_WAYS;
      shadow_mask[p] = ALL_WAYS;
      mshr_min[p]    = 0;
      mshr_max[p]    = MSHRS_PER_BANK;
      quota_limit[p] = MSHRS_PER_BANK;
    end
    u_sb.model.set_mask(PART_SCOPE, 16'(ALL_WAYS));

    // APB setup phase in the first cycle, access phase in the second
    direct_apb    = 1'b1;
    direct_psel   = 1'b1;
    direct_pwrite = 1'b0;
    direct_paddr  = ADDR_MAINT_STATUS;
    @(posedge clk);
    check(s_axi_arvalid === 1'b1 && s_axi_arready === 1'b1,
          "AR presented in the first cycle after a reset in mid-walk was not accepted");
    #1 direct_penable = 1'b1;
    @(posedge clk);
    waits = 0;
    while (s_apb_pready !== 1'b1 && waits < 8) begin
      @(posedge clk);
      waits++;
    end
    check(waits <= 3 && s_apb_pslverr === 1'b0 && s_apb_prdata == 32'h0, $sformatf(
          "MAINT_STATUS read in the first cycle after reset: %0d waits, PSLVERR %0b, 0x%h",
          waits,
          s_apb_pslverr,
          s_apb_prdata
          ));
    #1;
    direct_psel    = 1'b0;
    direct_penable = 1'b0;
    direct_apb     = 1'b0;
    check(irq === 1'b0, "interrupt pending after a reset in mid-walk");
    apb_read(REG_STATUS, data);
    check(data[1:0] == 2'b00, "STATUS events survive a reset in mid-walk");
    drain();

    // A new operation runs to its end
    wait_init_done();
    apb_write(REG_IRQ_ENABLE, 32'(1) << STATUS_MAINT_DONE);
    write_req(0, 0, dirty_in[0], PART_SCOPE, '1);
    drain();
    request.op = OP_CLEAN;
    maint_start(request);
    maint_wait_irq(60000, "clean after a reset in mid-walk", done_cycle);
    check_memory_now(dirty_in, "clean after a reset in mid-walk");
    maint_finish("clean after a reset in mid-walk");
  end
endtask

// =============================================================================
// Design review cases of the walker and its completion
// =============================================================================
// One-way partition, dirty line A in its way, then a miss of B in the same
// set that makes A the victim of a pending MSHR with a slow memory read
task automatic pending_dirty_victim(input int bank, input int set, input int index,
                                    output logic [63:0] a_addr, output logic [63:0] b_addr,
                                    input int unsigned latency);
  /*verilator no_inline_task*/
  int unsigned prior;
  a_addr = line_addr(bank, set, part_tag(PART_SCOPE, index));
  b_addr = line_addr(bank, set, part_tag(PART_SCOPE, index + 1));
  write_req(0, 0, a_addr, PART_SCOPE, '1);
  drain();
  u_ddr.set_read_latency(latency, latency, 0);
  prior = reads_of(b_addr);
  read_req(1, 16, b_addr, PART_SCOPE);
  while (reads_of(b_addr) == prior) @(posedge clk);
  u_ddr.set_read_latency(4, 40, 0);
endtask

function automatic maint_op_t range_of(input int op, input logic [63:0] addr);
  /*verilator no_inline_task*/
  maint_op_t request;
  request = '{op, SCOPE_RANGE, 0, 0, 0, addr, addr, 0};
  return request;
endfunction

task automatic one_way_masks();
  /*verilator no_inline_task*/
  for (int p = 0; p < NUM_PARTITIONS; p++) set_shadow(p, ways_from(0, NUM_WAYS / 2));
  set_shadow(PART_SCOPE, way_bit(NUM_WAYS / 2));
  set_shadow(PART_OTHER, way_bit(NUM_WAYS / 2 + 1));
  commit_masks();
  u_sb.model.set_mask(PART_SCOPE, 16'(way_bit(NUM_WAYS / 2)));
endtask

// DR-7: range clean over a dirty line that is the victim of a pending miss
task automatic test_clean_pending_victim();
  /*verilator no_inline_task*/
  fresh_start();
  one_way_masks();
  for (int offset = 0; offset < 8; offset++) begin
    logic [63:0] a_addr;
    logic [63:0] b_addr;
    logic [63:0] checked[$];
    longint done_cycle;
    u_ddr.write_latency_min = 200;
    u_ddr.write_latency_max = 400;
    pending_dirty_victim(offset % NUM_BANKS, 10 + offset, 16 * offset, a_addr, b_addr, 600);
    wait_cycles(8 * offset);
    maint_start(range_of(OP_CLEAN, a_addr));
    maint_wait_irq(20000, "clean of a pending dirty victim", done_cycle);
    checked.delete();
    checked.push_back(a_addr);
    check_memory_now(checked, $sformatf("clean of a pending dirty victim, offset %0d", offset));
    maint_finish("clean of a pending dirty victim");
    drain();
  end
  quiet_ddr();
  u_ddr.write_latency_min = 2;
  u_ddr.write_latency_max = 30;
endtask

// DR-16: range clean while a dirty victim is handed on by a supersede. C
// takes the one way of the partition, superseding B's MSHR, and the victim
// record of A moves to C's MSHR, whose memory read is slower still. In the
// protocol model's case C is A itself, which copies its own victim.
task automatic test_clean_supersede(input bit read_victim);
  /*verilator no_inline_task*/
  fresh_start();
  one_way_masks();
  for (int offset = 0; offset < 8; offset++) begin
    logic [63:0] a_addr;
    logic [63:0] b_addr;
    logic [63:0] c_addr;
    logic [63:0] checked[$];
    longint done_cycle;
    int unsigned prior;
    pending_dirty_victim(offset % NUM_BANKS, 10 + offset, 16 * offset, a_addr, b_addr, 300);
    maint_start(range_of(OP_CLEAN, a_addr));
    wait_cycles(4 * offset);
    c_addr = read_victim ? a_addr :
        line_addr(offset % NUM_BANKS, 10 + offset, part_tag(PART_SCOPE, 16 * offset + 2));
    u_ddr.set_read_latency(1500, 1500, 0);
    prior = reads_of(c_addr);
    read_req(2, 32, c_addr, PART_SCOPE);
    if (!read_victim) while (reads_of(c_addr) == prior && irq !== 1'b1) @(posedge clk);
    u_ddr.set_read_latency(4, 40, 0);
    maint_wait_irq(20000, "clean of a superseded dirty victim", done_cycle);
    checked.delete();
    checked.push_back(a_addr);
    check_memory_now(checked, $sformatf("clean of a superseded dirty victim, offset %0d", offset));
    maint_finish("clean of a superseded dirty victim");
    drain();
  end
  quiet_ddr();
endtask

// DR-31: the dirty victim A is copied into another partition's new MSHR by a
// read of A, and a clean runs while that copy may still be only in the MSHR
task automatic test_model_clean_copied_dirty();
  /*verilator no_inline_task*/
  fresh_start();
  one_way_masks();
  for (int offset = 0; offset < 10; offset++) begin
    logic [63:0] a_addr;
    logic [63:0] b_addr;
    logic [63:0] d_addr;
    logic [63:0] checked[$];
    longint done_cycle;

    // The other partition's way holds a dirty line, so the copy's fill
    // needs a write-back buffer entry while write-backs are stalled
    d_addr = line_addr(offset % NUM_BANKS, 10 + offset, part_tag(PART_OTHER, 16 * offset));
    write_req(3, 48, d_addr, PART_OTHER, '1);
    drain();
    pending_dirty_victim(offset % NUM_BANKS, 10 + offset, 16 * offset, a_addr, b_addr, 1200);
    u_ddr.awready_percent = (offset % 2 == 0) ? 0 : 100;
    read_req(2, 32, a_addr, PART_OTHER);
    wait_cycles(6 * (offset / 2));
    maint_start(range_of(OP_CLEAN, a_addr));
    wait_cycles(300);
    u_ddr.awready_percent = 100;
    maint_wait_irq(20000, "clean of a copied dirty victim", done_cycle);
    checked.delete();
    checked.push_back(a_addr);
    check_memory_now(checked, $sformatf("clean of a copied dirty victim, offset %0d", offset));
    maint_finish("clean of a copied dirty victim");
    drain();
  end
  quiet_ddr();
endtask

// DR-28: clean of sets with every way dirty under dirty-miss traffic, in the
// build with four write-back buffer entries
task automatic test_walk_dirty_set();
  /*verilator no_inline_task*/
  logic [63:0] dirty_in[$];
  maint_op_t request;
  longint start_cycle;
  longint done_cycle;
  fresh_start();
  for (int p = 0; p < NUM_PARTITIONS; p++) set_shadow(p, ways_from(0, NUM_WAYS / 2));
  set_shadow(PART_SCOPE, ways_from(NUM_WAYS / 2, NUM_WAYS / 2));
  commit_masks();
  for (int set = 0; set < 4; set++)
    for (int i = 0; i < NUM_WAYS / 2; i++) begin
      dirty_in.push_back(line_addr(0, 50 + set, part_tag(PART_SCOPE, 32 * set + i)));
      write_req(0, 0, dirty_in[dirty_in.size()-1], PART_SCOPE, '1);
      drain_core(0);
    end
  drain();
  background_traffic(80);
  foreach (cores[c]) cores[c].read_pct = 20;
  wait_cycles(300);
  request = '{OP_CLEAN, SCOPE_PARTITION, 0, 0, 0, '0, '0, PART_SCOPE};
  start_cycle = cycle;
  maint_start(request);
  maint_wait_irq(80000, "clean of fully dirty sets", done_cycle);
  check_memory_now(dirty_in, "clean of fully dirty sets");
  $display("tb_top: clean of %0d dirty ways with %0d write-back buffer entries took %0d cycles",
           dirty_in.size(), WBB_ENTRIES, done_cycle - start_cycle);
  maint_finish("clean of fully dirty sets");
  stop_traffic();
  drain();
endtask

// Walker ops of one set that are sent again while urgent lookups of the same
// set keep arriving, so the bank input must let the lookups go first as the
// dispatch rules give
task automatic test_walk_yield();
  /*verilator no_inline_task*/
  logic      [63:0] dirty_in   [$];
  logic      [63:0] hot_lines  [$];
  maint_op_t        request;
  longint           done_cycle;
  int               fast;
  fast = 1;
  fresh_start();
  for (int p = 0; p < NUM_PARTITIONS; p++) set_shadow(p, ways_from(0, NUM_WAYS / 2));
  set_shadow(PART_SCOPE, ways_from(NUM_WAYS / 2, NUM_WAYS / 2));
  commit_masks();
  set_ctrl(fast, 1, 0, 1);
  for (int i = 0; i < NUM_WAYS / 4; i++) begin
    hot_lines.push_back(line_addr(0, 21, part_tag(fast, 600 + i)));
    read_req(1, 16, hot_lines[i], fast);
  end
  drain();
  for (int round = 0; round < plusarg_int("rounds", 6); round++) begin
    dirty_in.delete();
    for (int i = 0; i < NUM_WAYS / 2; i++) begin
      dirty_in.push_back(line_addr(0, 21, part_tag(PART_SCOPE, 640 + i)));
      write_req(0, 0, dirty_in[i], PART_SCOPE, '1);
      drain_core(0);
    end
    drain();
    background_traffic(70);
    request = '{OP_CLEAN, SCOPE_PARTITION, 0, 0, 0, '0, '0, PART_SCOPE};
    maint_start(request);
    wait_cycles(4 * round);

    // Urgent hits of the walked set from three cores until the interrupt
    while (irq !== 1'b1) begin
      for (int c = 1; c < 4; c++)
      if (cores[c].directed.size() < 2)
        read_req(c, 16 * c, hot_lines[$urandom%hot_lines.size()], fast);
      @(posedge clk);
    end
    check_memory_now(dirty_in, "clean of a set with urgent lookups of it");
    maint_finish("clean of a set with urgent lookups of it");
    stop_traffic();
    drain();
  end
endtask

// =============================================================================
// Corner cases of the requirements
// =============================================================================
// Range clean while two partitions' reserved minima hold every miss slot
task automatic test_clean_min_hold();
  /*verilator no_inline_task*/
  logic        [63:0] dirty_in    [$];
  maint_op_t          request;
  longint             start_cycle;
  longint             done_cycle;
  int unsigned        waited;
  int                 holder_a;
  int                 holder_b;

  holder_a = 1;
  holder_b = 2;
  fresh_start();
  maint_masks();
  for (int i = 0; i < 8; i++) begin
    dirty_in.push_back(line_addr(i % NUM_BANKS, 8 + i, part_tag(PART_SCOPE, i)));
    write_req(0, 0, dirty_in[i], PART_SCOPE, '1);
  end
  drain();
  set_mshr(holder_a, MSHRS_PER_BANK / 2, MSHRS_PER_BANK);
  set_mshr(holder_b, MSHRS_PER_BANK - MSHRS_PER_BANK / 2, MSHRS_PER_BANK);

  // Miss streams of the two holders at a long memory latency
  u_ddr.set_read_latency(400, 400, 0);
  for (int c = 2; c < NUM_CORES; c++) begin
    cores[c].partitions.delete();
    cores[c].partitions.push_back(c % 2 == 0 ? holder_a : holder_b);
    cores[c].rate_pct      = 90;
    cores[c].read_pct      = 70;
    cores[c].loop_weight   = 0;
    cores[c].zipf_weight   = 0;
    cores[c].stream_weight = 1;
    cores[c].enabled       = 1;
  end
  waited = 0;
  while (waited < 5000) begin
    int unsigned held;
    held = MSHRS_PER_BANK;
    for (int b = 0; b < NUM_BANKS; b++) begin
      int unsigned bank_held;
      bank_held = reads_out[b][holder_a] + reads_out[b][holder_b];
      if (bank_held < held) held = bank_held;
    end
    if (held >= MSHRS_PER_BANK) break;
    @(posedge clk);
    waited++;
  end
  check(waited < 5000, "the holders never took every miss slot of every bank");

  request = '{
      OP_CLEAN,
      SCOPE_RANGE,
      0,
      0,
      0,
      line_addr(0, 0, part_tag(PART_SCOPE, 0)),
      line_addr(0, 0, part_tag(PART_SCOPE, 8)) - 64,
      0
  };
  start_cycle = cycle;
  maint_start(request);
  maint_wait_irq(60000, "range clean with every miss slot held", done_cycle);
  check_memory_now(dirty_in, "range clean with every miss slot held");
  $display("top_clean_min_hold: range clean completed in %0d cycles with every miss slot held",
           done_cycle - start_cycle);
  maint_finish("range clean with every miss slot held");
  stop_traffic();
  foreach (cores[c]) begin
    cores[c].loop_weight = 1;
    cores[c].zipf_weight = 1;
  end
  drain();
  quiet_ddr();
endtask

// A strict partition's mask shrinks while its misses are in flight and the
// sweeper runs. Its lines are confined to one set, so after the sweeps at most
// the kept ways of that set can still hit.
task automatic test_shrink_sweep();
  /*verilator no_inline_task*/
  logic [63:0] lines[$];
  logic [31:0] data;
  int unsigned hits;
  int unsigned waited;
  fresh_start();
  for (int p = 0; p < NUM_PARTITIONS; p++) set_shadow(p, ways_from(0, NUM_WAYS / 2));
  set_shadow(PART_SCOPE, ways_from(NUM_WAYS / 2, QUARTER));
  commit_masks();
  set_ctrl(PART_SCOPE, 0, 1, 1);
  for (int i = 0; i < 2 * QUARTER; i++) lines.push_back(line_addr(1, 12, part_tag(PART_SCOPE, i)));
  foreach (lines[i]) write_req(0, 0, lines[i], PART_SCOPE, '1);
  drain();

  // Misses in flight during both commits
  u_ddr.set_read_latency(100, 300, 0);
  background_traffic(50);
  for (int round = 0; round < 4; round++)
    foreach (lines[i]) begin
      if ($urandom % 2 == 0) read_req(i % 2, 16 * (i % 2) + round, lines[i], PART_SCOPE);
      else write_req(i % 2, 16 * (i % 2) + round, lines[i], PART_SCOPE, random_strobes());
    end
  wait_cycles(40);
  set_mask_now(PART_SCOPE, ways_from(NUM_WAYS / 2, 2));
  apb_read(ADDR_MAINT_STATUS, data);
  check(data[1], "no sweep after a commit that removed ways of a strict partition");
  wait_cycles(30);
  set_mask_now(PART_SCOPE, ways_from(NUM_WAYS / 2, 1));
  u_sb.model.set_mask(PART_SCOPE, 16'(ways_from(NUM_WAYS / 2, 1)));
  drain_core(0);
  drain_core(1);
  waited = 0;
  do begin
    wait_cycles(20);
    waited += 20;
    apb_read(ADDR_MAINT_STATUS, data);
  end while (data[1] && waited < 60000);
  check(!data[1], "sweep still running 60000 cycles after the last commit");
  stop_traffic();
  drain();
  quiet_ddr();

  // Only the one kept way of the set can still hold a line
  hits = 0;
  foreach (lines[i]) begin
    int unsigned prior;
    prior = reads_of(lines[i]);
    read_req(0, 1, lines[i], PART_SCOPE);
    drain_core(0);
    if (reads_of(lines[i]) == prior) hits++;
  end
  check(hits <= 1, $sformatf(
        "%0d lines of a one-way strict partition hit in one set after the sweep", hits));
endtask

// DR-25: a clean started during a sweep, with commits that move a way of a
// strict partition every 300 cycles, completes within two passes
task automatic test_sweep_starve();
  /*verilator no_inline_task*/
  logic        [63:0] lines       [$];
  logic        [31:0] data;
  maint_op_t          request;
  longint             pass_start;
  longint             pass_cycles;
  longint             start_cycle;
  longint             done_cycle;
  int unsigned        waited;
  bit                 finished;
  fresh_start();
  for (int p = 0; p < NUM_PARTITIONS; p++) set_shadow(p, ways_from(0, NUM_WAYS / 2));
  set_shadow(PART_SCOPE, ways_from(NUM_WAYS / 2, 2));
  commit_masks();
  set_ctrl(PART_SCOPE, 0, 1, 1);
  for (int i = 0; i < 16; i++) begin
    lines.push_back(line_addr(i % NUM_BANKS, i, part_tag(PART_SCOPE, i)));
    write_req(0, 0, lines[i], PART_SCOPE, '1);
  end
  drain();
  background_traffic(60);

  // Length of one pass alone
  pass_start = cycle;
  set_mask_now(PART_SCOPE, ways_from(NUM_WAYS / 2 + 1, 2));
  waited = 0;
  do begin
    apb_read(ADDR_MAINT_STATUS, data);
    waited++;
  end while (data[1] && waited < 20000);
  pass_cycles = cycle - pass_start;
  check(!data[1], "a single sweep pass never ended");
  $display("tb_top: one sweep pass took %0d cycles under traffic", pass_cycles);

  // A commit starts a sweep, then a clean waits while commits keep moving a way
  set_mask_now(PART_SCOPE, ways_from(NUM_WAYS / 2, 2));
  request = '{OP_CLEAN, SCOPE_PARTITION, 0, 0, 0, '0, '0, PART_SCOPE};
  start_cycle = cycle;
  maint_start(request);
  apb_read(ADDR_MAINT_STATUS, data);
  check(data[0], "MAINT_STATUS.BUSY not set at once for a start during a sweep");
  finished = 0;
  for (int k = 0; k < 40 && !finished; k++) begin
    for (int w = 0; w < 300 && !finished; w++) begin
      @(posedge clk);
      finished = (irq === 1'b1);
    end
    if (!finished) set_mask_now(PART_SCOPE, ways_from(NUM_WAYS / 2 + (k % 2 == 0 ? 1 : 0), 2));
  end
  done_cycle = cycle;
  check(finished, "clean never completed while commits kept extending the sweep");
  check(done_cycle - start_cycle <= 3 * pass_cycles + 600, $sformatf(
        "clean took %0d cycles, more than two passes of %0d cycles and its own walk",
        done_cycle - start_cycle,
        pass_cycles
        ));
  $display("tb_top: clean during a sweep completed in %0d cycles (one pass %0d cycles)",
           done_cycle - start_cycle, pass_cycles);
  maint_finish("clean during a sweep");
  stop_traffic();
  drain();
endtask

// Wait for MAINT_STATUS.SWEEP_BUSY to clear and return the cycle it did
task automatic wait_sweep_end(input int unsigned limit, input string what, output longint when);
  /*verilator no_inline_task*/
  logic [31:0] data;
  longint start;
  start = cycle;
  do apb_read(ADDR_MAINT_STATUS, data); while (data[1] && cycle - start < limit);
  when = cycle;
  check(!data[1], $sformatf("%s: sweep still running after %0d cycles", what, limit));
endtask

// A sweep asked for during a maintenance operation runs after it, and a
// commit during a sweep that removes no way of a strict partition does not
// extend it
task automatic test_sweep_commit();
  /*verilator no_inline_task*/
  logic        [63:0] lines       [$];
  logic        [31:0] data;
  maint_op_t          request;
  longint             start_cycle;
  longint             done_cycle;
  longint             sweep_end;
  longint             pass_cycles;
  int unsigned        hits;
  fresh_start();
  for (int p = 0; p < NUM_PARTITIONS; p++) set_shadow(p, ways_from(0, NUM_WAYS / 2));
  set_shadow(PART_SCOPE, ways_from(NUM_WAYS / 2, 2));
  set_shadow(PART_OTHER, ways_from(NUM_WAYS / 2 + 2, 2));
  commit_masks();
  set_ctrl(PART_SCOPE, 0, 1, 1);
  for (int i = 0; i < 2; i++) begin
    lines.push_back(line_addr(2, 9, part_tag(PART_SCOPE, 40 + i)));
    write_req(0, 0, lines[i], PART_SCOPE, '1);
    drain_core(0);
  end
  drain();
  background_traffic(50);

  // Sweep asked for while a clean of the other partition runs
  request = '{OP_CLEAN, SCOPE_PARTITION, 0, 0, 0, '0, '0, PART_OTHER};
  start_cycle = cycle;
  maint_start(request);
  set_mask_now(PART_SCOPE, ways_from(NUM_WAYS / 2, 1));
  u_sb.model.set_mask(PART_SCOPE, 16'(ways_from(NUM_WAYS / 2, 1)));
  apb_read(ADDR_MAINT_STATUS, data);
  check(data[1], "SWEEP_BUSY clear while a sweep waits for a maintenance operation");
  maint_wait_irq(60000, "clean with a sweep waiting", done_cycle);
  maint_finish("clean with a sweep waiting");
  wait_sweep_end(60000, "sweep after maintenance", sweep_end);
  pass_cycles = sweep_end - done_cycle;
  $display("tb_top: clean took %0d cycles, the sweep after it %0d", done_cycle - start_cycle,
           pass_cycles);

  // A commit during a sweep that only changes a partition without STRICT
  set_mask_now(PART_SCOPE, ways_from(NUM_WAYS / 2 + 1, 1));
  start_cycle = cycle;
  set_mask_now(PART_OTHER, ways_from(NUM_WAYS / 2 + 2, 1));
  wait_sweep_end(60000, "sweep with a commit that asks for no pass", sweep_end);
  check(sweep_end - start_cycle <= pass_cycles + pass_cycles / 2 + 200, $sformatf(
        "sweep ran %0d cycles after a commit that asks for no pass, one pass is %0d",
        sweep_end - start_cycle,
        pass_cycles
        ));
  stop_traffic();
  drain();

  // The swept lines miss
  hits = 0;
  foreach (lines[i]) begin
    int unsigned prior;
    prior = reads_of(lines[i]);
    read_req(0, 1, lines[i], PART_SCOPE);
    drain_core(0);
    if (reads_of(lines[i]) == prior) hits++;
  end
  check(hits == 0, $sformatf("%0d swept lines of a strict partition still hit", hits));
endtask

// DR-26: masks committed disjoint over lines that sit in the other
// partition's ways. The hit and miss sequences with the other partition idle
// and saturating are compared from the point where the precondition holds:
// after the sweep for a strict partition, after a clean-and-invalidate of the
// partition otherwise.
task automatic isolation_commit_run(input bit strict, input bit saturate, ref iso_op_t ops[$],
                                    ref bit outcome[$]);
  /*verilator no_inline_task*/
  int a;
  int r;
  logic [31:0] data;
  longint done_cycle;
  maint_op_t request;
  a = PART_SCOPE;
  r = PART_OTHER;
  fresh_start();
  set_ctrl(a, 0, strict, 1);

  // Lines of a spread over every way, then disjoint masks that give most of
  // them to r
  for (int i = 0; i < NUM_WAYS; i++) write_req(0, 0, line_addr(0, 3, part_tag(a, 500 + i)), a, '1);
  drain();
  for (int p = 0; p < NUM_PARTITIONS; p++) set_shadow(p, ways_from(0, NUM_WAYS / 2));
  set_shadow(a, way_bit(NUM_WAYS - 1));
  set_shadow(r, ways_from(NUM_WAYS / 2, NUM_WAYS / 2 - 1));
  commit_masks();
  if (saturate) begin
    for (int c = 2; c < NUM_CORES; c++) begin
      cores[c].partitions.delete();
      cores[c].partitions.push_back(r);
      cores[c].rate_pct = 90;
      cores[c].read_pct = 60;
      cores[c].enabled  = 1;
    end
  end

  // Precondition
  if (strict) begin
    int unsigned waited;
    waited = 0;
    do begin
      apb_read(ADDR_MAINT_STATUS, data);
      waited++;
    end while (data[1] && waited < 20000);
    check(!data[1], "sweep never ended");
  end else begin
    apb_write(REG_IRQ_ENABLE, 32'(1) << STATUS_MAINT_DONE);
    request = '{OP_CLEAN_INVALIDATE, SCOPE_PARTITION, 0, 0, 0, '0, '0, a};
    maint_start(request);
    maint_wait_irq(60000, "clean-and-invalidate before the isolation run", done_cycle);
    maint_finish("clean-and-invalidate before the isolation run");
  end
  run_iso_sequence(0, a, ops, outcome);
  stop_traffic();
  drain();
endtask

task automatic test_isolation_commit();
  /*verilator no_inline_task*/
  iso_op_t  ops   [$];
  bit       idle  [$];
  bit       busy  [$];
  iso_model model;
  for (int i = 0; i < plusarg_int("ops", 60); i++) begin
    iso_op_t op;
    op.write = ($urandom % 3 == 0);
    op.addr = line_addr(0, 3 + $urandom % 2, part_tag(PART_SCOPE, 500 + $urandom % 6));
    op.strobes = ($urandom % 2 != 0) ? '1 : random_strobes();
    ops.push_back(op);
  end
  for (int strict = 0; strict < 2; strict++) begin
    isolation_commit_run(strict[0], 0, ops, idle);
    isolation_commit_run(strict[0], 1, ops, busy);
    model = new();
    model.ways.push_back(NUM_WAYS - 1);
    foreach (ops[i]) begin
      bit hit;
      hit = model.access(set_of(ops[i].addr), tag_of(ops[i].addr));
      check(idle[i] == hit && busy[i] == hit, $sformatf(
            "%s partition request %0d: model %0b, other idle %0b, other saturating %0b",
            strict ? "strict" : "non-strict",
            i,
            hit,
            idle[i],
            busy[i]
            ));
    end
  end
endtask

// =============================================================================
// Allocator
// =============================================================================
function automatic logic [15:0] mon_addr(input int group, input logic [15:0] offset);
  /*verilator no_inline_task*/
  return ADDR_MON_ROW + 16'h0100 * 16'(group) + offset;
endfunction

// Global set g of the i-th sampled set, as the address map section gives it
function automatic int sampled_global_set(input int index);
  /*verilator no_inline_task*/
  return index * SAMPLING_RATIO + (index * 29) % SAMPLING_RATIO;
endfunction

function automatic bit is_sampled(input logic [63:0] addr);
  /*verilator no_inline_task*/
  int global_set;
  global_set = set_of(addr) * NUM_BANKS + bank_of(addr);
  return (global_set % SAMPLING_RATIO) == ((global_set / SAMPLING_RATIO) * 29) % SAMPLING_RATIO;
endfunction

function automatic logic [63:0] sampled_line(input int sample, input int partition,
                                             input int index);
  /*verilator no_inline_task*/
  int global_set;
  global_set = sampled_global_set(sample % (GLOBAL_SET_COUNT / SAMPLING_RATIO));
  return line_addr(global_set % NUM_BANKS, global_set / NUM_BANKS, part_tag(partition, index));
endfunction

// A request with its monitor group named
task automatic group_read(input int core, input logic [63:0] addr, input int partition,
                          input int group);
  /*verilator no_inline_task*/
  hw_l2_axi_txn txn;
  txn = make_txn(0, core * 16, addr, partition, '0, '0);
  txn.user = {2'(group), 6'(partition)};
  cores[core].directed.push_back(txn);
  issued++;
endtask

// Allocator settings and the model's inputs
bit alloc_active[64];
int alloc_floor[64];
int alloc_ceiling[64];
int group_partition[MONITOR_GROUPS];
bit group_enabled[MONITOR_GROUPS];
longint unsigned snap_hits[MONITOR_GROUPS][16];
longint unsigned snap_accesses[MONITOR_GROUPS];
logic [NUM_WAYS-1:0] expected_mask[64];
int expected_ways[64];

task automatic alloc_reset_settings();
  /*verilator no_inline_task*/
  for (int p = 0; p < 64; p++) begin
    alloc_active[p]  = 0;
    alloc_floor[p]   = 0;
    alloc_ceiling[p] = NUM_WAYS;
  end
  for (int g = 0; g < MONITOR_GROUPS; g++) begin
    group_partition[g] = 0;
    group_enabled[g]   = 0;
  end
endtask

task automatic set_alloc_limits(input int partition, input int floor, input int ceiling);
  /*verilator no_inline_task*/
  apb_write(part_reg(partition, ADDR_PART_ALLOC), (32'(ceiling) << 8) | 32'(floor));
  alloc_floor[partition]   = floor;
  alloc_ceiling[partition] = ceiling;
endtask

task automatic bind_group(input int group, input int partition, input bit enable);
  /*verilator no_inline_task*/
  apb_write(mon_addr(group, ADDR_MON_CTRL), (32'(partition) << 8) | 32'(enable));
  group_partition[group] = partition;
  group_enabled[group]   = enable;
endtask

task automatic read_snapshots();
  /*verilator no_inline_task*/
  logic [31:0] data;
  for (int g = 0; g < MONITOR_GROUPS; g++) begin
    apb_read(mon_addr(g, ADDR_MON_ACCESSES_SNAP), data);
    snap_accesses[g] = data;
    for (int k = 0; k < NUM_WAYS; k++) begin
      apb_read(mon_addr(g, ADDR_MON_HITS_SNAP + 16'(4 * k)), data);
      snap_hits[g][k] = data;
    end
  end
endtask

function automatic int bound_group(input int partition);
  /*verilator no_inline_task*/
  for (int g = 0; g < MONITOR_GROUPS; g++)
  if (group_enabled[g] && group_partition[g] == partition) return g;
  return -1;
endfunction

function automatic int count_ways(input logic [NUM_WAYS-1:0] mask);
  /*verilator no_inline_task*/
  int count;
  count = 0;
  for (int w = 0; w < NUM_WAYS; w++) count += int'(mask[w]);
  return count;
endfunction

// The allocation and mask layout rules, applied to the snapshot read over APB
// and the live masks at the start of the run. Returns 1 when infeasible.
function automatic bit expected_allocation();
  /*verilator no_inline_task*/
  int active_count;
  int floor_sum;
  int left;
  logic [NUM_WAYS-1:0] kept;
  active_count = 0;
  floor_sum = 0;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (alloc_floor[p] != 0) alloc_active[p] = 1;
    if (alloc_active[p]) begin
      active_count++;
      floor_sum += (alloc_floor[p] > 1) ? alloc_floor[p] : 1;
    end
  end
  if (active_count > NUM_WAYS || floor_sum > NUM_WAYS) return 1;

  // Floors, then the greedy steps on the marginal gains
  for (int p = 0; p < 64; p++)
  expected_ways[p] = alloc_active[p] ? ((alloc_floor[p] > 1) ? alloc_floor[p] : 1) : 0;
  left = NUM_WAYS - floor_sum;
  while (left > 0) begin
    int best;
    longint unsigned best_gain;
    best = -1;
    best_gain = 0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      int g;
      g = bound_group(p);
      if (alloc_active[p] && expected_ways[p] < alloc_ceiling[p] && g >= 0)
        if (best < 0 || snap_hits[g][expected_ways[p]] > best_gain) begin
          best = p;
          best_gain = snap_hits[g][expected_ways[p]];
        end
    end
    if (best < 0)
      for (int p = 0; p < NUM_PARTITIONS && best < 0; p++)
      if (alloc_active[p] && expected_ways[p] < alloc_ceiling[p]) best = p;
    if (best < 0) break;
    expected_ways[best]++;
    left--;
  end

  // Layout: old ways kept in partition order, then shortfalls from the rest
  kept = '0;
  for (int p = 0; p < 64; p++) begin
    expected_mask[p] = '0;
    if (p < NUM_PARTITIONS && alloc_active[p])
      for (int w = 0; w < NUM_WAYS; w++)
      if (live_mask[p][w] && !kept[w] && count_ways(expected_mask[p]) < expected_ways[p]) begin
        expected_mask[p][w] = 1'b1;
        kept[w] = 1'b1;
      end
  end
  for (int p = 0; p < NUM_PARTITIONS; p++)
  if (alloc_active[p])
    for (int w = 0; w < NUM_WAYS; w++)
    if (!kept[w] && count_ways(expected_mask[p]) < expected_ways[p]) begin
      expected_mask[p][w] = 1'b1;
      kept[w] = 1'b1;
    end
  return 0;
endfunction

// Restart the epoch timer and return the cycle the epoch started
task automatic start_epochs(input int unsigned length, output longint start);
  /*verilator no_inline_task*/
  apb_write(ADDR_EPOCH_LENGTH, length);
  start = cycle;
endtask

task automatic wait_until_cycle(input longint target);
  /*verilator no_inline_task*/
  while (cycle < target) @(posedge clk);
endtask

function automatic void clear_activity();
  /*verilator no_inline_task*/
  for (int p = 0; p < 64; p++) alloc_active[p] = 0;
endfunction

// Masks after an automatic apply against the model, of every partition or
// of the partitions in a short list, so that the reads fit a short epoch
task automatic check_applied_masks(input string what, input int only_count = 0,
                                   input int only_list[4] = '{0, 0, 0, 0});
  /*verilator no_inline_task*/
  logic [31:0] data;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    bit listed;
    listed = (only_count == 0);
    for (int i = 0; i < only_count && i < 4; i++) if (only_list[i] == p) listed = 1;
    if (!listed) continue;
    apb_read(part_reg(p, PART_MASK), data);
    check(data == 32'(expected_mask[p]), $sformatf(
          "%s: PART_MASK(%0d) 0x%h, the allocation gives 0x%h", what, p, data, expected_mask[p]));
    apb_read(part_reg(p, PART_SHADOW), data);
    check(data == 32'(expected_mask[p]), $sformatf(
          "%s: PART_SHADOW(%0d) 0x%h, the allocation gives 0x%h", what, p, data, expected_mask[p]));
  end
  for (int p = 0; p < 64; p++) begin
    if (p < NUM_PARTITIONS) begin
      live_mask[p]   = expected_mask[p];
      shadow_mask[p] = expected_mask[p];
    end
  end
endtask

function automatic void check_disjoint(input string what);
  /*verilator no_inline_task*/
  for (int p = 0; p < NUM_PARTITIONS; p++)
  for (int q = p + 1; q < NUM_PARTITIONS; q++)
  check((live_mask[p] & live_mask[q]) == '0, $sformatf(
        "%s: masks of partitions %0d and %0d overlap", what, p, q));
endfunction

// Traffic of one epoch: a loop of a given length per partition over lines of
// sampled sets, so each bound group sees hits at one LRU position
task automatic loop_traffic(input int partition, input int group, input int lines, input int rounds,
                            input int core);
  /*verilator no_inline_task*/
  for (int round = 0; round < rounds; round++)
    for (int i = 0; i < lines; i++) begin
      group_read(core, sampled_line(partition, partition, i), partition, group);
      alloc_active[partition] = 1;
    end
endtask

// One epoch of traffic, then the allocator's run and apply. Without bound
// groups the snapshot does not enter the allocation and is not read.
task automatic alloc_epoch(input longint epoch_start, input int unsigned length,
                           input int epoch_index, input string what, input bit automatic_mode,
                           output bit infeasible, input bit read_counts = 1);
  /*verilator no_inline_task*/
  logic [31:0] data;
  wait_until_cycle(epoch_start + longint'(epoch_index + 1) * length + 400);
  apb_read(ADDR_EPOCH_COUNT, data);
  if (read_counts) read_snapshots();
  infeasible = expected_allocation();
  apb_read(ADDR_ALLOC_STATUS, data);
  check(data[2] == 1'b0, $sformatf("%s: ALLOC_STATUS.RUNNING 400 cycles after the epoch end", what
        ));
  check(data[1] == infeasible, $sformatf(
        "%s: ALLOC_STATUS.INFEASIBLE %0b, the model gives %0b", what, data[1], infeasible));
  if (automatic_mode)
    check(data[0] == 1'b0, $sformatf("%s: ALLOC_STATUS.RESULT_READY set in automatic mode", what));
endtask

// Automatic mode over several epochs, masks against the model
task automatic test_alloc_auto();
  /*verilator no_inline_task*/
  longint epoch_start;
  int unsigned length;
  bit infeasible;
  int a;
  int b;
  int c;
  int d;
  a = 1;
  b = 2;
  c = 3;
  d = NUM_PARTITIONS - 1;
  length = 4000;
  fresh_start();
  alloc_reset_settings();
  bind_group(0, a, 1);
  bind_group(1, b, 1);
  bind_group(2, c, 1);
  bind_group(3, c, 1);
  set_alloc_limits(b, 2, NUM_WAYS);
  set_alloc_limits(c, 0, 3);
  set_alloc_limits(d, 1, NUM_WAYS);
  apb_write(ADDR_ALLOC_CTRL, 32'h3);
  start_epochs(length, epoch_start);
  for (int epoch = 0; epoch < 4; epoch++) begin
    clear_activity();
    wait_until_cycle(epoch_start + longint'(epoch) * length + 200);
    case (epoch % 2)
      0: begin
        loop_traffic(a, 0, 3 + epoch, 6, 0);
        loop_traffic(b, 1, 8, 4, 1);
        loop_traffic(c, 2, 2, 8, 2);
      end
      default: begin
        loop_traffic(a, 0, 10, 4, 0);
        loop_traffic(c, 3, 5, 6, 2);
      end
    endcase
    drain(length / 2);
    check(cycle < epoch_start + longint'(epoch + 1) * length - 200,
          "allocator epoch traffic ran into the epoch end");
    alloc_epoch(epoch_start, length, epoch, $sformatf("automatic epoch %0d", epoch), 1, infeasible);
    check(!infeasible, "automatic test epoch unexpectedly infeasible");
    check_applied_masks($sformatf("automatic epoch %0d", epoch));
    check_disjoint($sformatf("automatic epoch %0d", epoch));
  end
  read_req(0, 0, line_addr(0, 0, part_tag(a, 900)), a);
  drain();
endtask

// Software mode: the result waits in ALLOC_RESULT until ALLOC_APPLY
task automatic test_alloc_software();
  /*verilator no_inline_task*/
  longint epoch_start;
  int unsigned length;
  logic [31:0] data;
  bit infeasible;
  logic [NUM_WAYS-1:0] before_mask[64];
  length = 3000;
  fresh_start();
  alloc_reset_settings();
  bind_group(0, 1, 1);
  bind_group(1, 2, 1);
  set_alloc_limits(3, 2, 4);
  apb_write(ADDR_ALLOC_CTRL, 32'h1);
  apb_write(ADDR_ALLOC_APPLY, 32'h1, 1);
  start_epochs(length, epoch_start);
  clear_activity();
  wait_until_cycle(epoch_start + 200);
  loop_traffic(1, 0, 4, 6, 0);
  loop_traffic(2, 1, 9, 4, 1);
  drain(length / 2);
  alloc_epoch(epoch_start, length, 0, "software epoch", 0, infeasible);
  check(!infeasible, "software test epoch unexpectedly infeasible");
  apb_read(ADDR_ALLOC_STATUS, data);
  check(data[0], "ALLOC_STATUS.RESULT_READY clear after a feasible run in software mode");
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    apb_read(ADDR_ALLOC_RESULT + 16'(4 * p), data);
    check(data == 32'(expected_mask[p]), $sformatf(
          "ALLOC_RESULT(%0d) 0x%h, the allocation gives 0x%h", p, data, expected_mask[p]));
    apb_read(part_reg(p, PART_MASK), data);
    check(data == 32'(live_mask[p]), $sformatf("PART_MASK(%0d) changed before ALLOC_APPLY", p));
  end
  apb_write(ADDR_ALLOC_APPLY, 32'h1);
  wait_cycles(40);
  apb_read(ADDR_ALLOC_STATUS, data);
  check(!data[0], "ALLOC_STATUS.RESULT_READY still set after ALLOC_APPLY");
  check_applied_masks("software apply");
  apb_write(ADDR_ALLOC_APPLY, 32'h1, 1);
  read_req(0, 0, line_addr(0, 0, part_tag(1, 900)), 1);
  drain();
endtask

// Infeasible runs: more active partitions than ways, then floors above the
// ways. Neither changes a mask or the held result.
task automatic test_alloc_infeasible();
  /*verilator no_inline_task*/
  longint epoch_start;
  int unsigned length;
  logic [31:0] data;
  bit infeasible;
  logic [NUM_WAYS-1:0] result[64];
  length = 3000;
  fresh_start();
  alloc_reset_settings();
  bind_group(0, 1, 1);
  apb_write(ADDR_ALLOC_CTRL, 32'h1);
  start_epochs(length, epoch_start);

  // A feasible result held in software mode
  clear_activity();
  wait_until_cycle(epoch_start + 200);
  loop_traffic(1, 0, 4, 4, 0);
  drain(length / 2);
  alloc_epoch(epoch_start, length, 0, "feasible epoch", 0, infeasible);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    apb_read(ADDR_ALLOC_RESULT + 16'(4 * p), data);
    check(data == 32'(expected_mask[p]), $sformatf(
          "ALLOC_RESULT(%0d) 0x%h, the allocation gives 0x%h", p, data, expected_mask[p]));
    result[p] = NUM_WAYS'(data);
  end

  // Too many active partitions, where the build has them
  clear_activity();
  if (NUM_PARTITIONS > NUM_WAYS) begin
    for (int p = 0; p <= NUM_WAYS; p++) begin
      read_req(p % NUM_CORES, (p % NUM_CORES) * 16, line_addr(p % NUM_BANKS, 60, part_tag(p, 950)),
               p);
      alloc_active[p] = 1;
    end
  end else begin
    set_alloc_limits(1, NUM_WAYS / 2 + 1, NUM_WAYS);
    set_alloc_limits(2, NUM_WAYS / 2, NUM_WAYS);
    read_req(0, 0, line_addr(0, 60, part_tag(1, 950)), 1);
    alloc_active[1] = 1;
  end
  drain(length / 2);
  alloc_epoch(epoch_start, length, 1, "too many partitions", 0, infeasible);
  check(infeasible, "the model finds the run feasible");
  apb_read(ADDR_ALLOC_STATUS, data);
  check(data[1] && !data[0], $sformatf("infeasible run: ALLOC_STATUS 0x%h", data));
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    apb_read(ADDR_ALLOC_RESULT + 16'(4 * p), data);
    check(data == 32'(result[p]), $sformatf("ALLOC_RESULT(%0d) changed by an infeasible run", p));
    apb_read(part_reg(p, PART_MASK), data);
    check(data == 32'(live_mask[p]), $sformatf("PART_MASK(%0d) changed by an infeasible run", p));
  end
  apb_write(ADDR_ALLOC_APPLY, 32'h1, 1);

  // Floors summing above the ways, no traffic
  clear_activity();
  set_alloc_limits(1, NUM_WAYS / 2 + 1, NUM_WAYS);
  set_alloc_limits(2, NUM_WAYS / 2, NUM_WAYS);
  alloc_epoch(epoch_start, length, 2, "floors above the ways", 0, infeasible);
  check(infeasible, "the model finds the floors feasible");
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    apb_read(part_reg(p, PART_MASK), data);
    check(data == 32'(live_mask[p]), $sformatf("PART_MASK(%0d) changed by an infeasible run", p));
  end
endtask

// DR-17: allocation from overlapping masks written by software
task automatic test_alloc_overlap();
  /*verilator no_inline_task*/
  longint epoch_start;
  int unsigned length;
  bit infeasible;
  length = 3000;
  fresh_start();
  alloc_reset_settings();
  for (int p = 0; p < NUM_PARTITIONS; p++) set_shadow(p, ALL_WAYS);
  set_shadow(1, ways_from(0, NUM_WAYS / 2));
  set_shadow(2, ways_from(NUM_WAYS / 4, NUM_WAYS / 2));
  set_shadow(3, ways_from(NUM_WAYS / 2, NUM_WAYS / 2));
  commit_masks();
  bind_group(0, 1, 1);
  bind_group(1, 2, 1);
  bind_group(2, 3, 1);
  apb_write(ADDR_ALLOC_CTRL, 32'h3);
  start_epochs(length, epoch_start);
  for (int epoch = 0; epoch < 3; epoch++) begin
    clear_activity();
    set_alloc_limits(2, epoch, NUM_WAYS);
    wait_until_cycle(epoch_start + longint'(epoch) * length + 200);
    loop_traffic(1, 0, 3 + 2 * epoch, 5, 0);
    loop_traffic(2, 1, 6, 5, 1);
    loop_traffic(3, 2, 2 + epoch, 5, 2);
    drain(length / 2);
    alloc_epoch(epoch_start, length, epoch, $sformatf("overlap epoch %0d", epoch), 1, infeasible);
    check_applied_masks($sformatf("overlap epoch %0d", epoch));
    check_disjoint($sformatf("overlap epoch %0d", epoch));
    // Software overlaps the masks again before the next run
    set_shadow(1, ways_from(0, NUM_WAYS / 2));
    set_shadow(3, ways_from(NUM_WAYS / 4, NUM_WAYS / 2));
    commit_masks();
  end
endtask

// Automatic commits under continuous fills of two partitions whose floors
// swap every epoch, so every commit moves ways while fills are in flight
task automatic test_alloc_commit_offsets();
  /*verilator no_inline_task*/
  longint epoch_start;
  int unsigned length;
  bit infeasible;
  int a;
  int b;
  a = 1;
  b = 2;
  length = plusarg_int("epoch", 900);
  fresh_start();
  alloc_reset_settings();
  set_alloc_limits(a, NUM_WAYS - QUARTER, NUM_WAYS);
  set_alloc_limits(b, QUARTER, NUM_WAYS);
  apb_write(ADDR_ALLOC_CTRL, 32'h3);
  u_ddr.set_read_latency(20, 120, 0);
  for (int c = 0; c < NUM_CORES; c++) begin
    cores[c].partitions.delete();
    cores[c].partitions.push_back(c < NUM_CORES / 2 ? a : b);
    cores[c].rate_pct      = 70;
    cores[c].read_pct      = 60;
    cores[c].stream_weight = 2;
    cores[c].enabled       = 1;
  end
  start_epochs(length, epoch_start);
  for (int epoch = 0; epoch < plusarg_int("epochs", 16); epoch++) begin
    clear_activity();
    alloc_active[a] = 1;
    alloc_active[b] = 1;
    alloc_epoch(epoch_start, length, epoch, $sformatf("commit offsets epoch %0d", epoch), 1,
                infeasible, 0);
    check_applied_masks($sformatf("commit offsets epoch %0d", epoch), 4,
                        '{a, b, 0, NUM_PARTITIONS - 1});
    if (epoch % 2 == 0) begin
      set_alloc_limits(a, QUARTER, NUM_WAYS);
      set_alloc_limits(b, NUM_WAYS - QUARTER, NUM_WAYS);
    end else begin
      set_alloc_limits(a, NUM_WAYS - QUARTER, NUM_WAYS);
      set_alloc_limits(b, QUARTER, NUM_WAYS);
    end
    check(cycle < epoch_start + longint'(epoch + 2) * length - 50,
          "mask checks ran into the next epoch end");
  end
  stop_traffic();
  drain();
  quiet_ddr();
endtask

// A monitor group rebound in mid-epoch: the live counters restart at the
// write, and the snapshot holds only what the new binding counted
task automatic test_umon_rebind();
  /*verilator no_inline_task*/
  longint epoch_start;
  int unsigned length;
  logic [31:0] data;
  int a;
  int b;
  int fresh;
  a = 1;
  b = 2;
  length = 4000;
  fresh_start();
  alloc_reset_settings();
  bind_group(0, a, 1);
  start_epochs(length, epoch_start);
  wait_until_cycle(epoch_start + 100);

  // Hits for a under group 0
  loop_traffic(a, 0, 3, 5, 0);
  drain();
  apb_read(mon_addr(0, ADDR_MON_ACCESSES), data);
  check(data == 15, $sformatf("MON_ACCESSES(0) %0d after 15 sampled accesses of its partition", data
        ));

  // A write that changes nothing clears nothing
  bind_group(0, a, 1);
  apb_read(mon_addr(0, ADDR_MON_ACCESSES), data);
  check(data == 15, "MON_CTRL written with its own value cleared the counters");

  // Rebind to b: cleared, then only b's requests count, a's are not observed
  bind_group(0, b, 1);
  apb_read(mon_addr(0, ADDR_MON_ACCESSES), data);
  check(data == 0, $sformatf("MON_ACCESSES(0) %0d right after the rebind", data));
  loop_traffic(a, 0, 3, 2, 0);
  fresh = 5;
  for (int i = 0; i < fresh; i++) group_read(1, sampled_line(i, b, 700 + i), b, 0);
  group_read(1, sampled_line(fresh - 1, b, 700 + fresh - 1), b, 0);
  drain();
  apb_read(mon_addr(0, ADDR_MON_ACCESSES), data);
  check(data == fresh + 1, $sformatf(
        "MON_ACCESSES(0) %0d after the rebind, expected %0d", data, fresh + 1));
  wait_until_cycle(epoch_start + length + 50);
  apb_read(mon_addr(0, ADDR_MON_ACCESSES_SNAP), data);
  check(data == fresh + 1, $sformatf("MON_ACCESSES_SNAP(0) %0d, expected %0d", data, fresh + 1));
  for (int k = 0; k < NUM_WAYS; k++) begin
    apb_read(mon_addr(0, ADDR_MON_HITS_SNAP + 16'(4 * k)), data);
    check(data == (k == 0 ? 1 : 0), $sformatf(
          "MON_HITS_SNAP(0,%0d) %0d under the new binding", k, data));
  end
  apb_read(mon_addr(0, ADDR_MON_ACCESSES), data);
  check(data == 0, "live counters not cleared at the epoch end");
endtask

// =============================================================================
// Register header against the registers
// =============================================================================
// The header's table is printed by a C program built with the header and
// run from the test, so a missing or broken header fails the test
typedef struct {
  string       name;
  int          index;
  logic [15:0] offset;
  logic [31:0] reset;
  logic [31:0] writable;
} register_row_t;

task automatic load_register_rows(ref register_row_t rows[$]);
  /*verilator no_inline_task*/
  string command;
  string path;
  int    status;
  int    handle;
  path = "build/regs/hw_l2_regs_table.txt";
  command = {
    "set -e; mkdir -p build/regs; dir=$(mktemp -d build/regs/run.XXXXXX); ",
    "trap 'rm -rf \"$dir\"' EXIT; ",
    "cc -O2 -std=c99 -Wall -Werror -Iinclude -o \"$dir/table\" dv/tb/regs/hw_l2_regs_table.c; ",
    "\"$dir/table\" > \"$dir/table.txt\"; mv \"$dir/table.txt\" ",
    path
  };
  status = $system(command);
  check(status == 0, $sformatf("register header table not built (exit status %0d)", status));
  if (status != 0) return;
  handle = $fopen(path, "r");
  check(handle != 0, "register header table not readable");
  if (handle == 0) return;
  while (!$feof(
      handle
  )) begin
    register_row_t item;
    int fields;
    fields = $fscanf(
        handle,
        "%s %d 0x%h 0x%h 0x%h\n",
        item.name,
        item.index,
        item.offset,
        item.reset,
        item.writable
    );
    if (fields == 5) rows.push_back(item);
    else if (fields > 0) begin
      fail($sformatf("unparsed line in the register header table after %0d rows", rows.size()));
      break;
    end else break;
  end
  $fclose(handle);
endtask

// Two legal values of each writable register, from the field ranges of the
// interface's register map
function automatic logic [31:0] legal_value(input string name, input int pattern);
  /*verilator no_inline_task*/
  bit one;
  one = (pattern == 0);
  case (name)
    "IRQ_ENABLE": return one ? 32'h3 : 32'h1;
    "MAINT_CTRL": return one ? 32'h23 : 32'h11;
    "MAINT_SET": return one ? ((32'(NUM_BANKS - 1) << 16) | 32'(SETS_PER_BANK - 1)) : 32'h5;
    "MAINT_WAY": return one ? 32'(NUM_WAYS - 1) : 32'h5;
    "MAINT_BASE_L", "MAINT_LIMIT_L": return one ? 32'hFFFF_FFC0 : 32'h1234_5640;
    "MAINT_BASE_H", "MAINT_LIMIT_H": return one ? 32'((64'd1 << (ADDR_WIDTH - 32)) - 1) : 32'h5A;
    "MAINT_PART": return one ? 32'(NUM_PARTITIONS - 1) : 32'h5;
    "REQ_RESERVE": return one ? 32'(REQ_ENTRIES - 3) : 32'h0;
    "REG_BURST": return one ? 32'd255 : 32'd1;
    "EPOCH_LENGTH": return one ? 32'hFFFF_FFFF : 32'd256;
    "ALLOC_CTRL": return one ? 32'h2 : 32'h1;
    "PART_SHADOW": return one ? 32'(ALL_WAYS) : 32'(NUM_WAYS'(32'h5A5A));
    "PART_CTRL": return one ? 32'hF03 : 32'h502;
    "PART_MSHR": return one ? ((32'(MSHRS_PER_BANK) << 8) | 32'(MSHRS_PER_BANK)) : 32'h100;
    "PART_REQ_LIMIT": return one ? 32'd3 : 32'(REQ_ENTRIES);
    "PART_BW": return one ? 32'h0100_0100 : 32'h0001_0000;
    "PART_ALLOC": return one ? ((32'(NUM_WAYS) << 8) | 32'(NUM_WAYS)) : 32'h100;
    "MON_CTRL": return one ? ((32'(NUM_PARTITIONS - 1) << 8) | 32'h1) : 32'h0500;
    default: return 32'h0;
  endcase
endfunction

// Bits a build uses of a field sized for the largest build
function automatic logic [31:0] implemented_bits(input string name);
  /*verilator no_inline_task*/
  case (name)
    "MAINT_BASE_H", "MAINT_LIMIT_H": return 32'((64'd1 << (ADDR_WIDTH - 32)) - 1);
    "PART_SHADOW":                   return 32'(ALL_WAYS);
    default:                         return 32'hFFFF_FFFF;
  endcase
endfunction

function automatic bit row_in_build(input register_row_t item);
  /*verilator no_inline_task*/
  if (item.name inside {"MON_HITS", "MON_HITS_SNAP"}) return (item.index % 16) < NUM_WAYS;
  if (item.name inside {"ALLOC_RESULT", "PART_MASK", "PART_SHADOW", "PART_CTRL", "PART_MSHR",
                        "PART_REQ_LIMIT", "PART_BW", "PART_ALLOC", "CNT_OCCUPANCY",
                        "CNT_ACCESSES", "CNT_MISSES", "CNT_MEM_BYTES"})
    return item.index < NUM_PARTITIONS;
  return 1;
endfunction

task automatic test_regs_header();
  /*verilator no_inline_task*/
  register_row_t rows[$];
  int unsigned readable;
  int unsigned writable;
  load_register_rows(rows);
  check(rows.size() >= 33 + 12 * 64 + 3 * 4 + 2 * 64, $sformatf(
        "register header table has %0d rows", rows.size()));

  // Reset values. INIT_DONE of STATUS rises during the reads.
  readable = 0;
  foreach (rows[i]) begin
    logic [31:0] data;
    logic [31:0] mask;
    if (!row_in_build(rows[i])) continue;
    mask = (rows[i].name == "STATUS") ? ~(32'(1) << STATUS_INIT_DONE) : 32'hFFFF_FFFF;
    apb_read(rows[i].offset, data);
    check(((data ^ rows[i].reset) & mask) == 0, $sformatf(
          "%s(%0d) at 0x%h reads 0x%h after reset, the header gives 0x%h",
          rows[i].name,
          rows[i].index,
          rows[i].offset,
          data,
          rows[i].reset
          ));
    readable++;
  end
  wait_init_done();

  // Write and read back every writable field, then restore the reset value
  writable = 0;
  foreach (rows[i]) begin
    logic [31:0] mask;
    if (rows[i].writable == 0 || !row_in_build(rows[i])) continue;
    mask = rows[i].writable & implemented_bits(rows[i].name);
    for (int pattern = 0; pattern < 2; pattern++) begin
      logic [31:0] value;
      logic [31:0] data;
      value = legal_value(rows[i].name, pattern);
      check(value != 0 || pattern == 1 || rows[i].name == "REQ_RESERVE", $sformatf(
            "no legal test value for writable register %s", rows[i].name));
      apb_write(rows[i].offset, value);
      apb_read(rows[i].offset, data);
      check(((data ^ value) & mask) == 0 && (data & ~mask) == 0, $sformatf(
            "%s(%0d) at 0x%h reads 0x%h after writing 0x%h, writable bits 0x%h",
            rows[i].name,
            rows[i].index,
            rows[i].offset,
            data,
            value,
            mask
            ));
    end
    apb_write(rows[i].offset, rows[i].reset);
    writable++;
  end
  $display("tb_top: register header: %0d registers read, %0d written", readable, writable);
  read_req(0, 0, line_addr(0, 0, part_tag(1, 1)), 1);
  drain();
endtask

// =============================================================================
// Dispatch
// =============================================================================
function automatic bit is_maint_test(input string name);
  /*verilator no_inline_task*/
  return name inside {"top_maint_ops", "top_maint_reset_walk", "top_clean_pending_victim",
                      "top_clean_supersede", "top_model_clean_supersede",
                      "top_model_clean_copied_dirty",
                      "top_walk_dirty_set", "top_walk_yield", "top_clean_min_hold", "top_shrink_sweep",
                      "top_sweep_starve", "top_sweep_commit", "top_isolation_commit", "top_alloc_auto",
                      "top_alloc_software", "top_alloc_infeasible", "top_alloc_overlap",
                      "top_alloc_commit_offsets", "top_umon_rebind", "top_regs_header"};
endfunction

task automatic run_maint_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "top_maint_ops":                test_maint_ops();
    "top_maint_reset_walk":         test_maint_reset_walk();
    "top_clean_pending_victim":     test_clean_pending_victim();
    "top_clean_supersede":          test_clean_supersede(0);
    "top_model_clean_supersede":    test_clean_supersede(1);
    "top_model_clean_copied_dirty": test_model_clean_copied_dirty();
    "top_walk_dirty_set":           test_walk_dirty_set();
    "top_walk_yield":               test_walk_yield();
    "top_clean_min_hold":           test_clean_min_hold();
    "top_shrink_sweep":             test_shrink_sweep();
    "top_sweep_starve":             test_sweep_starve();
    "top_sweep_commit":             test_sweep_commit();
    "top_isolation_commit":         test_isolation_commit();
    "top_alloc_auto":               test_alloc_auto();
    "top_alloc_software":           test_alloc_software();
    "top_alloc_infeasible":         test_alloc_infeasible();
    "top_alloc_overlap":            test_alloc_overlap();
    "top_alloc_commit_offsets":     test_alloc_commit_offsets();
    "top_umon_rebind":              test_umon_rebind();
    "top_regs_header":              test_regs_header();
    default:                        $fatal(1, "tb_top: unknown test %s", name);
  endcase
endtask
