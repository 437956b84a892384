// =============================================================================
// hw_l2_top_chk.sv : reset behaviour at the ports of the cache
// =============================================================================

module hw_l2_top_chk (
    input logic clk,
    input logic rst_n,
    input logic s_axi_awready,
    input logic s_axi_wready,
    input logic s_axi_arready,
    input logic s_axi_bvalid,
    input logic s_axi_rvalid,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_arvalid,
    input logic m_axi_rready,
    input logic m_axi_bready,
    input logic s_apb_pready
);

  // Registered outputs clear at the first reset edge, so each rule is checked
  // from the second cycle of a reset on
  logic rst_n_prev;
  logic in_reset;

  always_ff @(posedge clk) rst_n_prev <= rst_n;

  assign in_reset = !rst_n && !rst_n_prev;

  // ===========================================================================
  // Readies held low in reset
  // ===========================================================================
  a_slave_ready_reset :
  assert property (@(posedge clk) in_reset |-> !s_axi_awready && !s_axi_wready && !s_axi_arready)
  else $error("hw_l2_top: AXI slave ready high in reset");

  a_master_ready_reset :
  assert property (@(posedge clk) in_reset |-> !m_axi_rready && !m_axi_bready)
  else $error("hw_l2_top: AXI master RREADY or BREADY high in reset");

  a_apb_ready_reset :
  assert property (@(posedge clk) in_reset |-> !s_apb_pready)
  else $error("hw_l2_top: PREADY high in reset");

  // ===========================================================================
  // Valids held low in reset
  // ===========================================================================
  a_slave_valid_reset :
  assert property (@(posedge clk) in_reset |-> !s_axi_bvalid && !s_axi_rvalid)
  else $error("hw_l2_top: BVALID or RVALID high in reset");

  a_master_valid_reset :
  assert property (@(posedge clk) in_reset |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid)
  else $error("hw_l2_top: memory request valid high in reset");

  // ===========================================================================
  // RREADY and BREADY held high outside reset
  // ===========================================================================
  a_master_ready_run :
  assert property (@(posedge clk) rst_n && rst_n_prev |-> m_axi_rready && m_axi_bready)
  else $error("hw_l2_top: RREADY or BREADY low outside reset");

endmodule

bind hw_l2_top hw_l2_top_chk u_hw_l2_top_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axi_awready(s_axi_awready),
    .s_axi_wready (s_axi_wready),
    .s_axi_arready(s_axi_arready),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_rvalid (s_axi_rvalid),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_bready (m_axi_bready),
    .s_apb_pready (s_apb_pready)
);
