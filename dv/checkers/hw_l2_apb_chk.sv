// =============================================================================
// hw_l2_apb_chk.sv : APB3 protocol checker
// =============================================================================

module hw_l2_apb_chk #(
    parameter int ADDR_W = 16,
    parameter int DATA_W = 32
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

  wire setup_phase = psel && !penable;
  wire access_phase = psel && penable;
  wire transfer_end = access_phase && pready;
  wire [ADDR_W+DATA_W:0] request = {paddr, pwrite, pwdata};

  // ---------------------------------------------------------------------------
  // Phase sequence
  // ---------------------------------------------------------------------------
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup_phase |=> access_phase);
  a_wait_holds_access :
  assert property (@(posedge clk) disable iff (!rst_n) access_phase && !pready |=> access_phase);
  a_end_drops_enable :
  assert property (@(posedge clk) disable iff (!rst_n) transfer_end |=> !penable);

  // ---------------------------------------------------------------------------
  // Request stable from setup to the end of access
  // ---------------------------------------------------------------------------
  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup_phase |=> $stable(request));
  a_wait_stable :
  assert property (@(posedge clk) disable iff (!rst_n) access_phase && !pready |=> $stable(
      request
  ));

  // ---------------------------------------------------------------------------
  // Known values
  // ---------------------------------------------------------------------------
  a_known_select :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({psel, penable}));
  a_known_request :
  assert property (@(posedge clk) disable iff (!rst_n) psel |-> !$isunknown(
      {paddr, pwrite}
  ) && (!pwrite || !$isunknown(
      pwdata
  )));
  a_known_ready :
  assert property (@(posedge clk) disable iff (!rst_n) access_phase |-> !$isunknown(pready));
  a_known_response :
  assert property (@(posedge clk) disable iff (!rst_n) transfer_end |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )));

  // ---------------------------------------------------------------------------
  // Idle in reset
  // ---------------------------------------------------------------------------
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |-> !psel && !penable);

endmodule
