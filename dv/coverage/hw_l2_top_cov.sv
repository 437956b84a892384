// =============================================================================
// hw_l2_top_cov.sv : cover points at the top-level ports
// =============================================================================

module hw_l2_top_cov (
    input logic clk,
    input logic rst_n,
    input logic s_axi_arvalid,
    input logic s_axi_awvalid,
    input logic s_axi_wvalid,
    input logic s_axi_rvalid,
    input logic s_axi_bvalid,
    input logic m_axi_arvalid,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_rvalid,
    input logic m_axi_bvalid,
    input logic m_axi_rready,
    input logic m_axi_bready,
    input logic [1:0] m_axi_rresp,
    input logic [1:0] m_axi_bresp,
    input logic s_apb_psel
);

  logic upstream;
  logic downstream;

  assign upstream = s_axi_arvalid || s_axi_awvalid || s_axi_wvalid || s_axi_rvalid || s_axi_bvalid;
  assign downstream = m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rvalid || m_axi_bvalid;

  // ---------------------------------------------------------------------------
  // Reset entered with traffic on each port
  // ---------------------------------------------------------------------------
  cov_reset_upstream :
  cover property (@(posedge clk) (rst_n && upstream) ##1 !rst_n);
  cov_reset_downstream :
  cover property (@(posedge clk) (rst_n && downstream) ##1 !rst_n);
  cov_reset_apb :
  cover property (@(posedge clk) (rst_n && s_apb_psel) ##1 !rst_n);

  // ---------------------------------------------------------------------------
  // Access in the first cycle after reset
  // ---------------------------------------------------------------------------
  cov_first_cycle_read :
  cover property (@(posedge clk) !rst_n ##1 (rst_n && s_axi_arvalid));
  cov_first_cycle_write :
  cover property (@(posedge clk) !rst_n ##1 (rst_n && s_axi_awvalid));
  cov_first_cycle_apb :
  cover property (@(posedge clk) !rst_n ##1 (rst_n && s_apb_psel));


  // ---------------------------------------------------------------------------
  // Memory error responses
  // ---------------------------------------------------------------------------
  cov_memory_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready && m_axi_rresp[1]);
  cov_memory_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && m_axi_bready && m_axi_bresp[1]);

endmodule

bind hw_l2_top hw_l2_top_cov u_top_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_wvalid (s_axi_wvalid),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_bvalid (s_axi_bvalid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_bready (m_axi_bready),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_bresp  (m_axi_bresp),
    .s_apb_psel   (s_apb_psel)
);
