// =============================================================================
// hw_l2_bank_ecc_cov.sv : cover points of SECDED errors and poison
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_bank_ecc_cov #(
    parameter integer POISON_W = `HW_L2_POISON_W,
    parameter integer STRB_W   = `HW_L2_S_STRB_W
) (
    input logic                clk,
    input logic                rst_n,
    input logic                rsp_valid,
    input logic                rsp_read,
    input logic                corrected,
    input logic                uncorrectable,
    input logic                s5_merge_write,
    input logic                s5_copy,
    input logic                s5_data_push,
    input logic                s5_around,
    input logic                s5_corrected,
    input logic                s5_uncorrectable,
    input logic [POISON_W-1:0] s5_poison,
    input logic [  STRB_W-1:0] s5_wstrb
);

  // ---------------------------------------------------------------------------
  // Read answered from the data array
  // ---------------------------------------------------------------------------
  cov_ecc_read_single :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp_read && corrected);
  cov_ecc_read_double :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp_read && uncorrectable);

  // ---------------------------------------------------------------------------
  // Merge, victim copy and write-back of a row with errors
  // ---------------------------------------------------------------------------
  cov_ecc_merge_single :
  cover property (@(posedge clk) disable iff (!rst_n) s5_merge_write && s5_corrected);
  cov_ecc_merge_double :
  cover property (@(posedge clk) disable iff (!rst_n) s5_merge_write && s5_uncorrectable);
  cov_ecc_copy_single :
  cover property (@(posedge clk) disable iff (!rst_n) s5_copy && s5_corrected);
  cov_ecc_copy_double :
  cover property (@(posedge clk) disable iff (!rst_n) s5_copy && s5_uncorrectable);
  cov_ecc_write_back_single :
  cover property (@(posedge clk) disable iff (!rst_n) s5_data_push && !s5_around && s5_corrected);
  cov_ecc_write_back_double :
  cover property (@(posedge clk) disable iff (!rst_n) s5_data_push && !s5_around && s5_uncorrectable);

  // ---------------------------------------------------------------------------
  // Poison cleared by a full write
  // ---------------------------------------------------------------------------
  cov_ecc_poison_full_write :
  cover property (@(posedge clk) disable iff (!rst_n) s5_merge_write && (|s5_poison) && (&s5_wstrb));

endmodule

bind hw_l2_bank_back hw_l2_bank_ecc_cov u_ecc_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .rsp_valid       (s4_rsp_valid_reg),
    .rsp_read        (s4_rsp_read_reg),
    .corrected       (dec_corrected),
    .uncorrectable   (dec_uncorrectable),
    .s5_merge_write  (s5_merge_write_reg),
    .s5_copy         (s5_copy_reg),
    .s5_data_push    (s5_data_push_reg),
    .s5_around       (s5_around),
    .s5_corrected    (s5_corrected_reg),
    .s5_uncorrectable(s5_uncorrectable_reg),
    .s5_poison       (s5_poison_reg),
    .s5_wstrb        (s5_wstrb_reg)
);
