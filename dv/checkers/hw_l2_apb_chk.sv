// =============================================================================
// hw_l2_apb_chk.sv : APB3 protocol checker
// =============================================================================

module hw_l2_apb_chk #(
    parameter int ADDR_W    = 16,
    parameter int DATA_W    = 32,
    parameter int RESET_LAG = 1,
    parameter bit QUIET     = 1'b0
) (
    input logic              clk,
    input logic              rst_n,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [ADDR_W-1:0] paddr,
    input logic [DATA_W-1:0] pwdata,
    input logic [DATA_W-1:0] prdata,
    input logic              pready,
    input logic              pslverr
);

  wire                           setup_phase = psel && !penable;
  wire                           access_phase = psel && penable;
  wire                           transfer_end = access_phase && pready;
  wire         [ADDR_W+DATA_W:0] request = {paddr, pwrite, pwdata};

  // ---------------------------------------------------------------------------
  // Reset history
  // ---------------------------------------------------------------------------
  // Registered PREADY and PSLVERR clear at the first edge of a reset, so they
  // are checked low from the RESET_LAG-th reset cycle on. The rules take reset
  // from its sampled value, so the first cycle after a reset is checked.
  int unsigned                   reset_cycles;
  bit                            started = 1'b0;
  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) reset_cycles <= (reset_cycles < 1000) ? reset_cycles + 1 : reset_cycles;
    else reset_cycles <= 0;
  end
  wire in_reset_settled = started && !rst_n && (int'(reset_cycles) >= RESET_LAG);

  string fired_rules[$];

  function automatic void report(input string rule);
    fired_rules.push_back(rule);
    if (QUIET) $display("%m: rule %s fired", rule);
    else $error("%m: %s violated", rule);
  endfunction

  // ---------------------------------------------------------------------------
  // Phase sequence
  // ---------------------------------------------------------------------------
  a_enable_with_select :
  assert property (@(posedge clk) rst_n && penable |-> psel)
  else report("a_enable_with_select");
  a_setup_then_access :
  assert property (@(posedge clk) rst_n && setup_phase |=> !rst_n || access_phase)
  else report("a_setup_then_access");
  a_wait_holds_access :
  assert property (@(posedge clk) rst_n && access_phase && !pready |=> !rst_n || access_phase)
  else report("a_wait_holds_access");
  a_end_drops_enable :
  assert property (@(posedge clk) rst_n && transfer_end |=> !rst_n || !penable)
  else report("a_end_drops_enable");

  // ---------------------------------------------------------------------------
  // Request stable from setup to the end of access
  // ---------------------------------------------------------------------------
  a_setup_stable :
  assert property (@(posedge clk) rst_n && setup_phase |=> !rst_n || $stable(request))
  else report("a_setup_stable");
  a_wait_stable :
  assert property (@(posedge clk) rst_n && access_phase && !pready |=> !rst_n || $stable(request))
  else report("a_wait_stable");

  // ---------------------------------------------------------------------------
  // Known values
  // ---------------------------------------------------------------------------
  a_known_select :
  assert property (@(posedge clk) rst_n |-> !$isunknown({psel, penable}))
  else report("a_known_select");
  a_known_request :
  assert property (@(posedge clk) rst_n && psel |-> !$isunknown(
      {paddr, pwrite}
  ) && (!pwrite || !$isunknown(
      pwdata
  )))
  else report("a_known_request");
  a_known_ready :
  assert property (@(posedge clk) rst_n && access_phase |-> !$isunknown(pready))
  else report("a_known_ready");
  a_known_response :
  assert property (@(posedge clk) rst_n && transfer_end |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )))
  else report("a_known_response");

  // ---------------------------------------------------------------------------
  // Idle in reset
  // ---------------------------------------------------------------------------
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |-> !psel && !penable)
  else report("a_reset_idle");
  a_reset_response :
  assert property (@(posedge clk) in_reset_settled |-> !pready && !pslverr)
  else report("a_reset_response");

endmodule
