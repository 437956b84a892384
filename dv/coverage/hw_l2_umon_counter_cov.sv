// =============================================================================
// hw_l2_umon_counter_cov.sv : cover points of saturating counters
// =============================================================================

module hw_l2_umon_counter_cov #(
    parameter integer WIDTH    = 32,
    parameter integer STEP_W   = 1,
    parameter integer SATURATE = 0
) (
    input logic              clk,
    input logic              rst_n,
    input logic [ WIDTH-1:0] value,
    input logic [STEP_W-1:0] step,
    input logic              clear
);

  cov_umon_counter_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) (SATURATE != 0) && (&value) && (|step) && !clear);

endmodule

bind hw_l2_umon_counter hw_l2_umon_counter_cov #(
    .WIDTH   (WIDTH),
    .STEP_W  (STEP_W),
    .SATURATE(SATURATE)
) u_counter_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .value(value),
    .step (step),
    .clear(clear)
);
