// =============================================================================
// tb_ram.sv : self-checking testbench for the RAM wrappers
// =============================================================================

module tb_ram;

  localparam int OPERATIONS = 6000;
  localparam int WATCHDOG_CYCLES = 50000;
  localparam int MAX_WIDTH = 640;

  // Shapes under test
  localparam int RAM_1P_COUNT = 3;
  localparam int RAM_1P_WIDTH[RAM_1P_COUNT] = '{72, 13, 576};
  localparam int RAM_1P_DEPTH[RAM_1P_COUNT] = '{64, 5, 16};
  localparam int RAM_1R1W_COUNT = 3;
  localparam int RAM_1R1W_WIDTH[RAM_1R1W_COUNT] = '{40, 7, 512};
  localparam int RAM_1R1W_DEPTH[RAM_1R1W_COUNT] = '{16, 3, 8};

  logic clk = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_ram: watchdog expired at cycle %0d", cycle);
  end

  function automatic logic [MAX_WIDTH-1:0] random_bits();
    logic [MAX_WIDTH-1:0] value;
    for (int i = 0; i < MAX_WIDTH / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  // ===========================================================================
  // One-port wrapper
  // ===========================================================================

  for (genvar g = 0; g < RAM_1P_COUNT; g++) begin : g_1p
    localparam int WIDTH = RAM_1P_WIDTH[g];
    localparam int DEPTH = RAM_1P_DEPTH[g];
    localparam int ADDR_WIDTH = $clog2(DEPTH);

    logic                  en = 1'b0;
    logic                  we = 1'b0;
    logic [ADDR_WIDTH-1:0] addr = '0;
    logic [     WIDTH-1:0] wdata = '0;
    logic [     WIDTH-1:0] rdata;

    logic [     WIDTH-1:0] model                 [DEPTH];
    logic [     WIDTH-1:0] expected;
    bit                    expected_valid = 1'b0;
    bit                    done = 1'b0;
    int                    passed = 0;
    int                    failed = 0;
    int                    reads = 0;
    int                    injected = 0;

    hw_ram_1p #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    // Reference model
    always @(posedge clk) begin
      if (en && we) model[addr] <= wdata;
      if (en && !we) begin
        expected       <= model[addr];
        expected_valid <= 1'b1;
        reads          <= reads + 1;
      end
    end

    // Compare once the read register has settled
    always @(negedge clk) begin
      if (expected_valid && !done) begin
        if (rdata === expected) passed++;
        else begin
          failed++;
          $error("tb_ram: 1p[%0d] rdata %h, expected %h", g, rdata, expected);
        end
      end
    end

    // Stimulus
    initial begin
      // Fill
      for (int a = 0; a < DEPTH; a++) begin
        @(negedge clk);
        en    = 1'b1;
        we    = 1'b1;
        addr  = ADDR_WIDTH'(a);
        wdata = WIDTH'(random_bits());
      end

      // Random traffic with back-door bit flips
      for (int op = 0; op < OPERATIONS; op++) begin
        @(negedge clk);
        en    = ($urandom % 4) != 0;
        we    = ($urandom % 3) == 0;
        addr  = ADDR_WIDTH'($urandom % DEPTH);
        wdata = WIDTH'(random_bits());
        if (!en && ($urandom % 8) == 0) begin
          automatic int target = $urandom % DEPTH;
          automatic logic [WIDTH-1:0] flip = WIDTH'(1) << ($urandom % WIDTH);
          u_ram.mem[target] = u_ram.mem[target] ^ flip;
          model[target]     = model[target] ^ flip;
          injected++;
        end
      end

      @(negedge clk);
      en   = 1'b0;
      done = 1'b1;
    end
  end

  // ===========================================================================
  // One-read one-write wrapper
  // ===========================================================================

  for (genvar g = 0; g < RAM_1R1W_COUNT; g++) begin : g_1r1w
    localparam int WIDTH = RAM_1R1W_WIDTH[g];
    localparam int DEPTH = RAM_1R1W_DEPTH[g];
    localparam int ADDR_WIDTH = $clog2(DEPTH);

    logic                  rd_en = 1'b0;
    logic [ADDR_WIDTH-1:0] rd_addr = '0;
    logic [     WIDTH-1:0] rd_data;
    logic                  wr_en = 1'b0;
    logic [ADDR_WIDTH-1:0] wr_addr = '0;
    logic [     WIDTH-1:0] wr_data = '0;

    logic [     WIDTH-1:0] model                     [DEPTH];
    logic [     WIDTH-1:0] expected;
    bit                    expected_valid = 1'b0;
    bit                    expected_collision = 1'b0;
    bit                    done = 1'b0;
    int                    passed = 0;
    int                    failed = 0;
    int                    collisions = 0;
    int                    collisions_checked = 0;
    int                    injected = 0;
    bit                    four_state = 1'b0;

    hw_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );

    // Reference model
    always @(posedge clk) begin
      if (wr_en) model[wr_addr] <= wr_data;
      if (rd_en) begin
        expected_valid     <= 1'b1;
        expected_collision <= wr_en && (wr_addr == rd_addr);
        expected           <= model[rd_addr];
        if (wr_en && (wr_addr == rd_addr)) collisions <= collisions + 1;
      end
    end

    // The read register starts unknown only where the wrapper runs in four
    // states, and only there can a colliding read be checked for all X.
    initial begin
      #1;
      four_state = $isunknown(rd_data);
    end

    always @(negedge clk) begin
      if (expected_valid && !done) begin
        if (expected_collision) begin
          if (four_state) begin
            if (rd_data === {WIDTH{1'bx}}) begin
              passed++;
              collisions_checked++;
            end else begin
              failed++;
              $error("tb_ram: 1r1w[%0d] colliding read gave %h, expected all X", g, rd_data);
            end
          end
        end else if (rd_data === expected) begin
          passed++;
        end else begin
          failed++;
          $error("tb_ram: 1r1w[%0d] rd_data %h, expected %h", g, rd_data, expected);
        end
      end
    end

    // Stimulus
    initial begin
      // Fill
      for (int a = 0; a < DEPTH; a++) begin
        @(negedge clk);
        wr_en   = 1'b1;
        wr_addr = ADDR_WIDTH'(a);
        wr_data = WIDTH'(random_bits());
      end
      @(negedge clk);
      wr_en = 1'b0;

      // Random traffic with back-door bit flips
      for (int op = 0; op < OPERATIONS; op++) begin
        @(negedge clk);
        rd_en   = ($urandom % 4) != 0;
        rd_addr = ADDR_WIDTH'($urandom % DEPTH);
        wr_en   = ($urandom % 2) == 0;
        wr_addr = ADDR_WIDTH'($urandom % DEPTH);
        wr_data = WIDTH'(random_bits());
        if (!wr_en && ($urandom % 8) == 0) begin
          automatic int target = $urandom % DEPTH;
          automatic logic [WIDTH-1:0] flip = WIDTH'(1) << ($urandom % WIDTH);
          u_ram.mem[target] = u_ram.mem[target] ^ flip;
          model[target]     = model[target] ^ flip;
          injected++;
        end
      end

      @(negedge clk);
      rd_en = 1'b0;
      wr_en = 1'b0;
      done  = 1'b1;
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  initial begin
    int passed_total;
    int failed_total;
    int reads;
    int collisions;
    int collisions_checked;
    int injected;

    wait (g_1p[0].done && g_1p[1].done && g_1p[2].done &&
          g_1r1w[0].done && g_1r1w[1].done && g_1r1w[2].done);
    @(posedge clk);

    passed_total = g_1p[0].passed + g_1p[1].passed + g_1p[2].passed;
    passed_total += g_1r1w[0].passed + g_1r1w[1].passed + g_1r1w[2].passed;
    failed_total = g_1p[0].failed + g_1p[1].failed + g_1p[2].failed;
    failed_total += g_1r1w[0].failed + g_1r1w[1].failed + g_1r1w[2].failed;
    reads = g_1p[0].reads + g_1p[1].reads + g_1p[2].reads;
    collisions = g_1r1w[0].collisions + g_1r1w[1].collisions + g_1r1w[2].collisions;
    collisions_checked = g_1r1w[0].collisions_checked + g_1r1w[1].collisions_checked;
    collisions_checked += g_1r1w[2].collisions_checked;
    injected = g_1p[0].injected + g_1p[1].injected + g_1p[2].injected;
    injected += g_1r1w[0].injected + g_1r1w[1].injected + g_1r1w[2].injected;

    // Stimulus must have reached the cases it exists for
    if (collisions == 0 || g_1p[1].injected == 0 || g_1r1w[1].injected == 0) begin
      failed_total++;
      $error("tb_ram: collisions or back-door flips never exercised");
    end

    $display("tb_ram: %0d reads, %0d collisions, %0d all-X checks, %0d back-door flips", reads,
             collisions, collisions_checked, injected);
    $display("%0d passed, %0d failed", passed_total, failed_total);
    if (failed_total != 0) $fatal(1, "tb_ram: %0d checks failed", failed_total);
    $finish;
  end

endmodule
