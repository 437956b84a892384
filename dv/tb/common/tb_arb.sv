// =============================================================================
// tb_arb.sv : self-checking testbench for the arbiters
// =============================================================================

module tb_arb;

  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = CYCLES + 1000;

  // Shapes under test
  localparam int RR_CONFIGS = 4;
  localparam int RR_SIZE[RR_CONFIGS] = '{1, 3, 4, 8};
  localparam int AGE_CONFIGS = 3;
  localparam int AGE_SIZE[AGE_CONFIGS] = '{2, 5, 16};

  // Resets in mid-traffic, as start cycle and length
  localparam int RESETS = 3;
  localparam int RESET_START[RESETS] = '{0, 6007, 14000};
  localparam int RESET_LENGTH[RESETS] = '{3, 1, 2};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  bit   done = 1'b0;

  always #5 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_arb: watchdog expired at cycle %0d", cycle);
  end

  // Reset schedule
  always @(negedge clk) begin
    automatic bit in_reset = 1'b0;
    for (int r = 0; r < RESETS; r++) begin
      if (cycle >= RESET_START[r] && cycle < RESET_START[r] + RESET_LENGTH[r]) in_reset = 1'b1;
    end
    rst_n <= !in_reset;
    if (cycle >= CYCLES) done <= 1'b1;
  end

  // Request vector whose density changes every 128 cycles
  function automatic logic [63:0] random_request(input int size, input int salt);
    automatic
    int
    percent = ((cycle / 128 + salt) % 3 == 0) ? 90 : ((cycle / 128 + salt) % 3 == 1) ? 15 : 50;
    logic [63:0] value = '0;
    for (int i = 0; i < size; i++) value[i] = ($urandom % 100) < percent;
    return value;
  endfunction

  // ===========================================================================
  // Round-robin arbiter
  // ===========================================================================

  for (genvar g = 0; g < RR_CONFIGS; g++) begin : g_rr
    localparam int N = RR_SIZE[g];

    logic [N-1:0] request = '0;
    logic         accept = 1'b0;
    logic [N-1:0] grant;

    int           pointer = 0;
    int           passed = 0;
    int           failed = 0;
    int           contended = 0;

    hw_arb_rr #(
        .N(N)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(request),
        .accept (accept),
        .grant  (grant)
    );

    // Reference model: search from the pointer, then move past the winner
    function automatic logic [N-1:0] expected_grant();
      for (int step = 0; step < N; step++) begin
        automatic int index = (pointer + step) % N;
        if (request[index]) return N'(1) << index;
      end
      return '0;
    endfunction

    always @(posedge clk) begin
      if (!rst_n) begin
        pointer <= 0;
      end else if (!done) begin
        automatic logic [N-1:0] expected = expected_grant();
        if (grant === expected) passed++;
        else begin
          failed++;
          $error("tb_arb: rr N=%0d request %b grant %b, expected %b at cycle %0d", N, request,
                 grant, expected, cycle);
        end
        if ($countones(request) > 1) contended++;
        if (accept) begin
          for (int i = 0; i < N; i++) if (expected[i]) pointer <= (i + 1) % N;
        end
      end
    end

    // Stimulus: accept is also raised with no request, which must be ignored
    always @(negedge clk) begin
      request <= N'(random_request(N, g));
      accept  <= ($urandom % 4) != 0;
    end
  end

  // ===========================================================================
  // Age-matrix arbiter
  // ===========================================================================

  for (genvar g = 0; g < AGE_CONFIGS; g++) begin : g_age
    localparam int N = AGE_SIZE[g];
    localparam int INDEX_WIDTH = $clog2(N);

    logic                   alloc_valid = 1'b0;
    logic [INDEX_WIDTH-1:0] alloc_index = '0;
    logic [          N-1:0] request = '0;
    logic [          N-1:0] grant;

    int                     order              [$];
    int                     passed = 0;
    int                     failed = 0;
    int                     contended = 0;

    hw_arb_age #(
        .N(N)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .alloc_valid(alloc_valid),
        .alloc_index(alloc_index),
        .request    (request),
        .grant      (grant)
    );

    // Reference model: a list of entries from oldest to youngest
    function automatic logic [N-1:0] expected_grant();
      foreach (order[position]) begin
        if (request[order[position]]) return N'(1) << order[position];
      end
      return '0;
    endfunction

    always @(posedge clk) begin
      if (!rst_n) begin
        order.delete();
        for (int i = 0; i < N; i++) order.push_back(i);
      end else if (!done) begin
        automatic logic [N-1:0] expected = expected_grant();
        if (grant === expected) passed++;
        else begin
          failed++;
          $error("tb_arb: age N=%0d request %b grant %b, expected %b at cycle %0d", N, request,
                 grant, expected, cycle);
        end
        if ($countones(request) > 1) contended++;
        if (alloc_valid) begin
          foreach (order[position]) begin
            if (order[position] == int'(alloc_index)) begin
              order.delete(position);
              break;
            end
          end
          order.push_back(int'(alloc_index));
        end
      end
    end

    // Stimulus: allocations favour the granted entry, as a retiring slot would
    always @(negedge clk) begin
      request     <= N'(random_request(N, g + 1));
      alloc_valid <= ($urandom % 3) == 0;
      if ((|grant) && ($urandom % 2) == 0) begin
        for (int i = 0; i < N; i++) if (grant[i]) alloc_index <= INDEX_WIDTH'(i);
      end else begin
        alloc_index <= INDEX_WIDTH'($urandom % N);
      end
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  initial begin
    int passed_total;
    int failed_total;

    wait (done);
    @(posedge clk);

    passed_total = g_rr[0].passed + g_rr[1].passed + g_rr[2].passed + g_rr[3].passed +
        g_age[0].passed + g_age[1].passed + g_age[2].passed;
    failed_total = g_rr[0].failed + g_rr[1].failed + g_rr[2].failed + g_rr[3].failed +
        g_age[0].failed + g_age[1].failed + g_age[2].failed;

    // Contention must have been reached in every multi-requester shape
    if (g_rr[1].contended == 0 || g_rr[3].contended == 0 || g_age[0].contended == 0 ||
        g_age[2].contended == 0) begin
      failed_total++;
      $error("tb_arb: contention never reached");
    end

    $display("tb_arb: contended cycles rr N=8 %0d, age N=16 %0d", g_rr[3].contended,
             g_age[2].contended);
    $display("%0d passed, %0d failed", passed_total, failed_total);
    if (failed_total != 0) $fatal(1, "tb_arb: %0d checks failed", failed_total);
    $finish;
  end

endmodule
