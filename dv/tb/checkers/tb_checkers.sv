// =============================================================================
// tb_checkers.sv : self-test of the AXI4 and APB checkers
// =============================================================================

module tb_checkers;

  localparam int CLOCK_PERIOD = 10;
  localparam int ADDR_W = 40;
  localparam int DATA_W = 64;
  localparam int ID_W = 4;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // ===========================================================================
  // Driven buses
  // ===========================================================================
  logic              awvalid;
  logic              awready;
  logic [  ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic              wvalid;
  logic              wready;
  logic [DATA_W-1:0] wdata;
  logic              wlast;
  logic              bvalid;
  logic              bready;
  logic [  ID_W-1:0] bid;
  logic              arvalid;
  logic              arready;
  logic [  ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic              rvalid;
  logic              rready;
  logic [  ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic              rlast;

  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [      15:0] paddr;
  logic [      31:0] pwdata;
  logic [      31:0] prdata;
  logic              pready;
  logic              pslverr;

  // ===========================================================================
  // Checkers under test
  // ===========================================================================
  hw_l2_axi_chk #(
      .ADDR_W    (ADDR_W),
      .DATA_W    (DATA_W),
      .ID_W      (ID_W),
      .USER_W    (1),
      .ID_ORDERED(1'b1),
      .QUIET     (1'b1)
  ) u_axi_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (8'd0),
      .awsize (3'd3),
      .awburst(2'b01),
      .awlock (1'b0),
      .awuser (1'b0),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  ('1),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (2'b00),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (8'd0),
      .arsize (3'd3),
      .arburst(2'b01),
      .arlock (1'b0),
      .aruser (1'b0),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (2'b00),
      .rlast  (rlast)
  );

  hw_l2_apb_chk #(
      .ADDR_W(16),
      .DATA_W(32),
      .QUIET (1'b1)
  ) u_apb_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // ===========================================================================
  // Result counting
  // ===========================================================================
  int unsigned checks_passed;
  int unsigned checks_failed;

  function automatic void check(input bit condition, input string message);
    if (condition) checks_passed++;
    else begin
      checks_failed++;
      $error("tb_checkers: %s", message);
    end
  endfunction

  function automatic int unsigned fired_total();
    return u_axi_chk.fired_rules.size() + u_apb_chk.fired_rules.size();
  endfunction

  // Rules fired since a count of fired_total, on either checker
  function automatic bit fired_since(input int unsigned axi_count, input int unsigned apb_count,
                                     input string rule);
    for (int i = axi_count; i < u_axi_chk.fired_rules.size(); i++)
    if (u_axi_chk.fired_rules[i] == rule) return 1;
    for (int i = apb_count; i < u_apb_chk.fired_rules.size(); i++)
    if (u_apb_chk.fired_rules[i] == rule) return 1;
    return 0;
  endfunction

  int unsigned axi_mark;
  int unsigned apb_mark;

  function automatic int unsigned mark();
    axi_mark = u_axi_chk.fired_rules.size();
    apb_mark = u_apb_chk.fired_rules.size();
    return fired_total();
  endfunction

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  // Signals change 1 time unit after the rising edge, as the models drive them
  task automatic idle_buses();
    awvalid = 1'b0;
    awready = 1'b0;
    awid    = '0;
    awaddr  = '0;
    wvalid  = 1'b0;
    wready  = 1'b0;
    wdata   = '0;
    wlast   = 1'b0;
    bvalid  = 1'b0;
    bready  = 1'b1;
    bid     = '0;
    arvalid = 1'b0;
    arready = 1'b0;
    arid    = '0;
    araddr  = '0;
    rvalid  = 1'b0;
    rready  = 1'b1;
    rid     = '0;
    rdata   = '0;
    rlast   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    prdata  = '0;
    pready  = 1'b0;
    pslverr = 1'b0;
  endtask

  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  // Ends in the first cycle after the reset, 1 time unit past the edge. The
  // release is either a blocking write after the edge or a nonblocking write
  // at the edge, as the two styles of testbench do it.
  task automatic reset_pulse(input int unsigned length, input bit release_at_edge);
    rst_n = 1'b0;
    idle_buses();
    repeat (length) @(posedge clk);
    if (release_at_edge) begin
      rst_n <= 1'b1;
      #1;
    end else begin
      #1 rst_n = 1'b1;
    end
  endtask

  // One case: the stimulus runs in the first cycle after a reset, and the
  // named rule must fire, or no rule at all when none is named
  task automatic expect_rule(input string name, input string rule, input int unsigned fired_before);
    int unsigned after;
    after = fired_total();
    if (rule == "")
      check(after == fired_before, $sformatf("%s: %0d rules fired", name, after - fired_before));
    else
      check(fired_since(axi_mark, apb_mark, rule), $sformatf(
            "%s: %s did not fire (%0d other rules fired)", name, rule, after - fired_before));
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================
  // A legal read handshake and its response in the first cycles fire nothing
  task automatic case_legal(input bit at_edge);
    int unsigned fired_before;
    reset_pulse(3, at_edge);
    fired_before  = mark();
    arvalid = 1'b1;
    arready = 1'b1;
    arid    = 4'h3;
    araddr  = 40'h40;
    psel    = 1'b1;
    pwrite  = 1'b1;
    paddr   = 16'h0024;
    pwdata  = 32'h1;
    next_cycle();
    arvalid = 1'b0;
    arready = 1'b0;
    rvalid  = 1'b1;
    rid     = 4'h3;
    rlast   = 1'b1;
    penable = 1'b1;
    pready  = 1'b1;
    next_cycle();
    idle_buses();
    next_cycle();
    expect_rule("legal first cycle", "", fired_before);
  endtask

  // ARVALID raised in the first cycle and dropped before ARREADY
  task automatic case_ar_dropped(input bit at_edge);
    int unsigned fired_before;
    reset_pulse(3, at_edge);
    fired_before  = mark();
    arvalid = 1'b1;
    arid    = 4'h1;
    araddr  = 40'h80;
    next_cycle();
    arvalid = 1'b0;
    next_cycle();
    next_cycle();
    expect_rule("AR dropped before ready in the first cycle", "a_ar_hold", fired_before);
  endtask

  // AW payload changed while stalled in the first cycle
  task automatic case_aw_changed(input bit at_edge);
    int unsigned fired_before;
    reset_pulse(3, at_edge);
    fired_before  = mark();
    awvalid = 1'b1;
    awid    = 4'h2;
    awaddr  = 40'h100;
    next_cycle();
    awaddr = 40'h140;
    next_cycle();
    awready = 1'b1;
    next_cycle();
    idle_buses();
    next_cycle();
    expect_rule("AW payload changed while stalled in the first cycle", "a_aw_stable", fired_before);
  endtask

  // R beat in the first cycle with no read outstanding
  task automatic case_r_orphan(input bit at_edge);
    int unsigned fired_before;
    reset_pulse(3, at_edge);
    fired_before = mark();
    rvalid = 1'b1;
    rid    = 4'h5;
    rlast  = 1'b1;
    next_cycle();
    rvalid = 1'b0;
    next_cycle();
    expect_rule("R with no read outstanding in the first cycle", "a_r_orphan", fired_before);
  endtask

  // APB setup phase in the first cycle with no access phase after it
  task automatic case_apb_setup(input bit at_edge);
    int unsigned fired_before;
    reset_pulse(3, at_edge);
    fired_before = mark();
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = 16'h0020;
    next_cycle();
    psel = 1'b0;
    next_cycle();
    next_cycle();
    expect_rule("APB setup in the first cycle without an access phase", "a_setup_then_access",
                fired_before);
  endtask

  // PREADY left high through a reset
  task automatic case_apb_ready_in_reset(input bit at_edge);
    int unsigned fired_before;
    fired_before = mark();
    rst_n = 1'b0;
    idle_buses();
    pready = 1'b1;
    repeat (3) @(posedge clk);
    #1 pready = 1'b0;
    reset_pulse(1, at_edge);
    next_cycle();
    expect_rule("PREADY high in reset", "a_reset_response", fired_before);
  endtask

  // A stall in the last cycle before a reset may be dropped by the reset
  task automatic case_dropped_by_reset(input bit at_edge);
    int unsigned fired_before;
    reset_pulse(3, at_edge);
    next_cycle();
    fired_before  = mark();
    arvalid = 1'b1;
    arid    = 4'h6;
    araddr  = 40'h1C0;
    psel    = 1'b1;
    paddr   = 16'h0020;
    @(posedge clk);
    rst_n = 1'b0;
    idle_buses();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    next_cycle();
    expect_rule("stall ended by a reset", "", fired_before);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    checks_passed = 0;
    checks_failed = 0;
    rst_n = 1'b0;
    idle_buses();
    repeat (4) @(posedge clk);
    for (int edge_style = 0; edge_style < 2; edge_style++) begin
      case_legal(edge_style[0]);
      case_ar_dropped(edge_style[0]);
      case_aw_changed(edge_style[0]);
      case_r_orphan(edge_style[0]);
      case_apb_setup(edge_style[0]);
      case_apb_ready_in_reset(edge_style[0]);
      case_dropped_by_reset(edge_style[0]);
    end
    $display("tb_checkers: the checkers fired %0d times on the planted faults", fired_total());
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $finish;
  end

  initial begin
    repeat (2000) @(posedge clk);
    $fatal(1, "tb_checkers: watchdog");
  end

endmodule
