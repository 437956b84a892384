// =============================================================================
// hw_l2_memport_cov.sv : cover points of the regulator buckets
// =============================================================================

module hw_l2_memport_cov #(
    parameter integer NUM_PARTITIONS = 64,
    parameter integer SUM_W          = 19
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic signed [SUM_W-1:0] bottom
);

  // ---------------------------------------------------------------------------
  // Charges cut at the bottom and excess issues on an empty minimum bucket
  // ---------------------------------------------------------------------------
  // The bucket registers sit in the regulator's per-partition blocks and are
  // read through upward names.
  logic [NUM_PARTITIONS-1:0] forgiven;
  logic [NUM_PARTITIONS-1:0] excess_empty;

  for (genvar part = 0; part < NUM_PARTITIONS; part++) begin : g_look
    assign forgiven[part] = (g_partition[part].min_sum < bottom) || (g_partition[part].max_sum < bottom);
    assign excess_empty[part] = ((g_partition[part].rd_hit_reg && !g_partition[part].rd_min_reg) ||
                                 (g_partition[part].wr_hit_reg && !g_partition[part].wr_min_reg)) &&
        (g_partition[part].min_reg <= 0);
  end

  cov_bucket_below_bottom :
  cover property (@(posedge clk) disable iff (!rst_n) |forgiven);
  cov_excess_issue_min_empty :
  cover property (@(posedge clk) disable iff (!rst_n) |excess_empty);

endmodule

bind hw_l2_memport_regulator hw_l2_memport_cov #(
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .SUM_W         (SUM_W)
) u_regulator_cov (
    .clk   (clk),
    .rst_n (rst_n),
    .bottom(bottom_reg)
);
