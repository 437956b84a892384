// =============================================================================
// hw_l2_top_cov.sv : cover points of resets under traffic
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
    .s_apb_psel   (s_apb_psel)
);
