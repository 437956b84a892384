// =============================================================================
// hw_l2_umon_cov.sv : cover points of the utility monitors
// =============================================================================

module hw_l2_umon_cov #(
    parameter integer NUM_GROUPS = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_GROUPS-1:0] group_clear,
    input logic                  epoch_valid,
    input logic                  take,
    input logic [           3:0] forward
);

  // ---------------------------------------------------------------------------
  // Rebinding between epoch ends
  // ---------------------------------------------------------------------------
  cov_umon_rebind_mid_epoch :
  cover property (@(posedge clk) disable iff (!rst_n) (|group_clear) && !epoch_valid);

  // ---------------------------------------------------------------------------
  // Row forwarding from each later stage
  // ---------------------------------------------------------------------------
  cov_umon_forward_1 :
  cover property (@(posedge clk) disable iff (!rst_n) take && forward[0]);
  cov_umon_forward_2 :
  cover property (@(posedge clk) disable iff (!rst_n) take && forward[1]);
  cov_umon_forward_3 :
  cover property (@(posedge clk) disable iff (!rst_n) take && forward[2]);
  cov_umon_forward_4 :
  cover property (@(posedge clk) disable iff (!rst_n) take && forward[3]);

endmodule

bind hw_l2_umon hw_l2_umon_cov #(
    .NUM_GROUPS(NUM_GROUPS)
) u_umon_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .group_clear(s_group_clear),
    .epoch_valid(s_epoch_valid),
    .take       (take),
    .forward    (forward)
);
