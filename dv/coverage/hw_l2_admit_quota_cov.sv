// =============================================================================
// hw_l2_admit_quota_cov.sv : cover points of miss-slot grant refusals
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_admit_quota_cov #(
    parameter integer NUM_PARTITIONS = 64,
    parameter integer COUNT_W        = `HW_L2_COUNT_W,
    parameter integer POOL_W         = 12
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic        [        NUM_PARTITIONS-1:0] grant_now,
    input logic        [NUM_PARTITIONS*COUNT_W-1:0] held,
    input logic        [NUM_PARTITIONS*COUNT_W-1:0] granted,
    input logic        [NUM_PARTITIONS*COUNT_W-1:0] minimum,
    input logic        [NUM_PARTITIONS*COUNT_W-1:0] maximum,
    input logic        [        NUM_PARTITIONS-1:0] port_waiting,
    input logic                                     slot_free,
    input logic                                     pool_positive,
    input logic signed [                POOL_W-1:0] pool
);

  // ---------------------------------------------------------------------------
  // Refusal reasons of partitions holding or awaiting a slot
  // ---------------------------------------------------------------------------
  logic [NUM_PARTITIONS-1:0] refused_full;
  logic [NUM_PARTITIONS-1:0] refused_max;
  logic [NUM_PARTITIONS-1:0] refused_pool;
  logic [NUM_PARTITIONS-1:0] refused_port;

  always_comb begin
    for (int part = 0; part < NUM_PARTITIONS; part++) begin
      logic [COUNT_W-1:0] used;
      logic active;
      logic above_min;
      used = held[part*COUNT_W+:COUNT_W] + granted[part*COUNT_W+:COUNT_W];
      active = !grant_now[part] && (used != '0);
      above_min = used >= minimum[part*COUNT_W+:COUNT_W];
      refused_full[part] = active && !slot_free;
      refused_max[part] = active && slot_free && (used >= maximum[part*COUNT_W+:COUNT_W]);
      refused_pool[part] = active && slot_free && above_min && !pool_positive;
      refused_port[part] = active && slot_free && above_min && pool_positive && port_waiting[part];
    end
  end

  cov_grant_refused_full :
  cover property (@(posedge clk) disable iff (!rst_n) |refused_full);
  cov_grant_refused_max :
  cover property (@(posedge clk) disable iff (!rst_n) |refused_max);
  cov_grant_refused_pool :
  cover property (@(posedge clk) disable iff (!rst_n) |refused_pool);
  cov_grant_refused_port :
  cover property (@(posedge clk) disable iff (!rst_n) |refused_port);
  cov_grant_pool_negative :
  cover property (@(posedge clk) disable iff (!rst_n) pool < 0);

endmodule

bind hw_l2_admit_quota hw_l2_admit_quota_cov #(
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .COUNT_W       (COUNT_W),
    .POOL_W        (POOL_W)
) u_quota_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .grant_now    (grant_now),
    .held         (held_reg),
    .granted      (granted_reg),
    .minimum      (min_applied),
    .maximum      (cfg_mshr_max),
    .port_waiting (port_waiting),
    .slot_free    (slot_free),
    .pool_positive(pool_positive),
    .pool         (pool_reg)
);
