// =============================================================================
// tb_fifo.sv : self-checking testbench for the synchronous FIFO
// =============================================================================

module tb_fifo;

  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = CYCLES + 1000;

  // Shapes under test
  localparam int CONFIGS = 6;
  localparam int CONFIG_WIDTH[CONFIGS] = '{8, 8, 16, 8, 33, 4};
  localparam int CONFIG_DEPTH[CONFIGS] = '{1, 2, 3, 4, 5, 8};

  // Resets in mid-traffic, as start cycle and length
  localparam int RESETS = 3;
  localparam int RESET_START[RESETS] = '{0, 7001, 13500};
  localparam int RESET_LENGTH[RESETS] = '{4, 1, 3};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  bit   done = 1'b0;
  bit   reset_released = 1'b0;

  always #5 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_fifo: watchdog expired at cycle %0d", cycle);
  end

  // Reset schedule, and a flag for the first cycle after each reset
  always @(negedge clk) begin
    automatic bit in_reset = 1'b0;
    for (int r = 0; r < RESETS; r++) begin
      if (cycle >= RESET_START[r] && cycle < RESET_START[r] + RESET_LENGTH[r]) in_reset = 1'b1;
    end
    reset_released <= !rst_n && !in_reset;
    rst_n <= !in_reset;
    if (cycle >= CYCLES) done <= 1'b1;
  end

  for (genvar g = 0; g < CONFIGS; g++) begin : g_fifo
    localparam int WIDTH = CONFIG_WIDTH[g];
    localparam int DEPTH = CONFIG_DEPTH[g];
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

    logic                   s_valid = 1'b0;
    logic                   s_ready;
    logic [      WIDTH-1:0] s_data = '0;
    logic                   m_valid;
    logic                   m_ready = 1'b0;
    logic [      WIDTH-1:0] m_data;
    logic [COUNT_WIDTH-1:0] count;

    logic [      WIDTH-1:0] model                  [$];
    int                     passed = 0;
    int                     failed = 0;
    int                     full_cycles = 0;
    int                     pushes_after_reset = 0;

    hw_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data (s_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data (m_data),
        .count  (count)
    );

    task automatic check(input string what, input int actual, input int expected);
      if (actual == expected) passed++;
      else begin
        failed++;
        $error("tb_fifo: depth %0d %s is %0d, expected %0d at cycle %0d", DEPTH, what, actual,
               expected, cycle);
      end
    endtask

    // Reference model
    always @(posedge clk) begin
      if (!rst_n) begin
        model.delete();
      end else if (!done) begin
        check("count", int'(count), model.size());
        check("m_valid", int'(m_valid), int'(model.size() != 0));
        check("s_ready", int'(s_ready), int'(model.size() < DEPTH));
        if (model.size() == DEPTH) full_cycles++;

        if (m_valid && m_ready && model.size() != 0) begin
          if (m_data === model[0]) passed++;
          else begin
            failed++;
            $error("tb_fifo: depth %0d popped %h, expected %h at cycle %0d", DEPTH, m_data,
                   model[0], cycle);
          end
          void'(model.pop_front());
        end
        if (s_valid && s_ready) begin
          model.push_back(s_data);
          if (reset_released) pushes_after_reset++;
        end
      end
    end

    // Stimulus: rates change every 256 cycles so the FIFO fills and drains.
    // s_valid is held through reset to push in the first cycle after it.
    always @(negedge clk) begin
      automatic int phase = (cycle / 256 + g) % 4;
      automatic int push_percent = (phase == 0) ? 90 : (phase == 1) ? 20 : 60;
      automatic int pop_percent = (phase == 0) ? 20 : (phase == 1) ? 90 : 60;
      s_valid <= !rst_n || (($urandom % 100) < push_percent);
      s_data  <= WIDTH'({$urandom, $urandom});
      m_ready <= (($urandom % 100) < pop_percent);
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

    passed_total = g_fifo[0].passed + g_fifo[1].passed + g_fifo[2].passed +
        g_fifo[3].passed + g_fifo[4].passed + g_fifo[5].passed;
    failed_total = g_fifo[0].failed + g_fifo[1].failed + g_fifo[2].failed +
        g_fifo[3].failed + g_fifo[4].failed + g_fifo[5].failed;

    // Every shape must have been full and taken a push right after reset
    if (g_fifo[0].full_cycles == 0 || g_fifo[1].full_cycles == 0 || g_fifo[2].full_cycles == 0 ||
        g_fifo[3].full_cycles == 0 || g_fifo[4].full_cycles == 0 || g_fifo[5].full_cycles == 0 ||
        g_fifo[5].pushes_after_reset == 0) begin
      failed_total++;
      $error("tb_fifo: full state or post-reset push never reached");
    end

    $display("tb_fifo: full cycles at depth 8: %0d, pushes in the first cycle after reset: %0d",
             g_fifo[5].full_cycles, g_fifo[5].pushes_after_reset);
    $display("%0d passed, %0d failed", passed_total, failed_total);
    if (failed_total != 0) $fatal(1, "tb_fifo: %0d checks failed", failed_total);
    $finish;
  end

endmodule
