// =============================================================================
// hw_l2_bank_ecc_cov.sv : cover points of SECDED errors on reads
// =============================================================================

module hw_l2_bank_ecc_cov (
    input logic clk,
    input logic rst_n,
    input logic rsp_valid,
    input logic rsp_read,
    input logic corrected,
    input logic uncorrectable
);

  // ---------------------------------------------------------------------------
  // Read answered from the data array
  // ---------------------------------------------------------------------------
  cov_ecc_read_single :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp_read && corrected);
  cov_ecc_read_double :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp_read && uncorrectable);

endmodule

bind hw_l2_bank_back hw_l2_bank_ecc_cov u_ecc_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .rsp_valid    (s4_rsp_valid_reg),
    .rsp_read     (s4_rsp_read_reg),
    .corrected    (dec_corrected),
    .uncorrectable(dec_uncorrectable)
);
