// =============================================================================
// hw_l2_admit_quota.v : miss-slot counts, pool and grants of one bank
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_admit_quota #(
    parameter integer NUM_PARTITIONS = 64,
    parameter integer MSHRS_PER_BANK = 16,
    // Derived widths
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer COUNT_W        = `HW_L2_COUNT_W,
    parameter integer POOL_W         = COUNT_W + PART_W + 1
) (
    input  wire                              clk,
    input  wire                              rst_n,
    // Op taken at the bank input
    input  wire                              take_grant,
    input  wire [                PART_W-1:0] take_partition,
    // Outcome of a granted op
    input  wire                              out_grant,
    input  wire                              out_alloc,
    input  wire [                PART_W-1:0] out_partition,
    // MSHR freed
    input  wire                              free_valid,
    input  wire [                PART_W-1:0] free_partition,
    // Applied minima and the one minimum changed in this cycle
    input  wire [NUM_PARTITIONS*COUNT_W-1:0] min_applied,
    input  wire                              min_change_valid,
    input  wire [                PART_W-1:0] min_change_partition,
    input  wire [               COUNT_W-1:0] min_change_value,
    // Configuration and miss unit levels
    input  wire [NUM_PARTITIONS*COUNT_W-1:0] cfg_mshr_max,
    input  wire [        NUM_PARTITIONS-1:0] cfg_latency_class,
    input  wire [        NUM_PARTITIONS-1:0] port_waiting,
    // Grants and classes
    output wire [        NUM_PARTITIONS-1:0] grant_now,
    output reg  [        NUM_PARTITIONS-1:0] grant_possible,
    output reg  [        NUM_PARTITIONS-1:0] urgent,
    output wire [        NUM_PARTITIONS-1:0] urgent_next
);

  localparam [COUNT_W-1:0] MSHR_COUNT = MSHRS_PER_BANK[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [POOL_W-1:0] POOL_RESET = MSHRS_PER_BANK[POOL_W-1:0];
  localparam [POOL_W-1:0] POOL_ONE = 1;

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  // Held slots are allocated MSHRs and granted slots are ops taken with a grant
  // whose outcome has not arrived. Used is their sum.
  reg [NUM_PARTITIONS*COUNT_W-1:0] held_reg;
  reg [NUM_PARTITIONS*COUNT_W-1:0] granted_reg;
  reg [COUNT_W-1:0] total_reg;
  reg signed [POOL_W-1:0] pool_reg;

  // Counts padded to every partition number, so a lookup never leaves them
  localparam integer PART_SLOTS = 1 << PART_W;

  wire [PART_SLOTS*COUNT_W-1:0] held_all;
  wire [PART_SLOTS*COUNT_W-1:0] granted_all;
  wire [PART_SLOTS*COUNT_W-1:0] min_all;

  generate
    if (PART_SLOTS > NUM_PARTITIONS) begin : g_pad
      assign held_all    = {{((PART_SLOTS - NUM_PARTITIONS) * COUNT_W) {1'b0}}, held_reg};
      assign granted_all = {{((PART_SLOTS - NUM_PARTITIONS) * COUNT_W) {1'b0}}, granted_reg};
      assign min_all     = {{((PART_SLOTS - NUM_PARTITIONS) * COUNT_W) {1'b0}}, min_applied};
    end else begin : g_full
      assign held_all    = held_reg;
      assign granted_all = granted_reg;
      assign min_all     = min_applied;
    end
  endgenerate

  wire out_return = out_grant && !out_alloc;

  // ---------------------------------------------------------------------------
  // Pool: free MSHRs less grants less unused reservations
  // ---------------------------------------------------------------------------
  // The pool equals MSHRS_PER_BANK less the sum over partitions of
  // max(used, minimum). Each event changes one partition's term, applied in the
  // order minimum change, free, return, take so that events of one partition in
  // one cycle see each other.
  function [COUNT_W-1:0] larger;
    input [COUNT_W-1:0] first;
    input [COUNT_W-1:0] second;
    begin
      larger = (first > second) ? first : second;
    end
  endfunction

  wire [COUNT_W-1:0] change_used = held_all[min_change_partition*COUNT_W+:COUNT_W] +
      granted_all[min_change_partition*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] change_old = min_all[min_change_partition*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] change_old_term = larger(change_used, change_old);
  wire [COUNT_W-1:0] change_new_term = larger(change_used, min_change_value);

  wire [COUNT_W-1:0] free_used = held_all[free_partition*COUNT_W+:COUNT_W] + granted_all[free_partition*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] free_min = (min_change_valid && (min_change_partition == free_partition)) ?
      min_change_value : min_all[free_partition*COUNT_W+:COUNT_W];
  wire free_shrinks = free_valid && (free_used > free_min);

  wire return_after_free = free_valid && (free_partition == out_partition);
  wire [COUNT_W-1:0] return_used = held_all[out_partition*COUNT_W+:COUNT_W] + granted_all[out_partition*COUNT_W+:COUNT_W] -
      (return_after_free ? COUNT_ONE : {COUNT_W{1'b0}});
  wire [COUNT_W-1:0] return_min = (min_change_valid && (min_change_partition == out_partition)) ?
      min_change_value : min_all[out_partition*COUNT_W+:COUNT_W];
  wire return_shrinks = out_return && (return_used > return_min);

  wire [COUNT_W-1:0] take_used = held_all[take_partition*COUNT_W+:COUNT_W] + granted_all[take_partition*COUNT_W+:COUNT_W] -
      ((free_valid && (free_partition == take_partition)) ? COUNT_ONE : {COUNT_W{1'b0}}) -
      ((out_return && (out_partition == take_partition)) ? COUNT_ONE : {COUNT_W{1'b0}});
  wire [COUNT_W-1:0] take_min = (min_change_valid && (min_change_partition == take_partition)) ?
      min_change_value : min_all[take_partition*COUNT_W+:COUNT_W];
  wire take_grows = take_grant && (take_used >= take_min);

  wire signed [POOL_W-1:0] change_delta = min_change_valid ? $signed(
      {{(POOL_W - COUNT_W) {1'b0}}, change_old_term}
  ) - $signed(
      {{(POOL_W - COUNT_W) {1'b0}}, change_new_term}
  ) : {POOL_W{1'b0}};

  wire signed [POOL_W-1:0] pool_next = pool_reg + change_delta +
      (free_shrinks ? POOL_ONE : {POOL_W{1'b0}}) + (return_shrinks ? POOL_ONE : {POOL_W{1'b0}}) -
      (take_grows ? POOL_ONE : {POOL_W{1'b0}});

  // ---------------------------------------------------------------------------
  // Count updates
  // ---------------------------------------------------------------------------
  reg [COUNT_W-1:0] used_next[0:NUM_PARTITIONS-1];
  reg [COUNT_W-1:0] min_next[0:NUM_PARTITIONS-1];

  integer part;
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg    <= {(NUM_PARTITIONS * COUNT_W) {1'b0}};
      granted_reg <= {(NUM_PARTITIONS * COUNT_W) {1'b0}};
      total_reg <= {COUNT_W{1'b0}};
      pool_reg  <= POOL_RESET;
    end else begin
      for (part = 0; part < NUM_PARTITIONS; part = part + 1) begin
        held_reg[part*COUNT_W+:COUNT_W] <= held_reg[part*COUNT_W+:COUNT_W] +
            ((out_alloc && (out_partition == part[PART_W-1:0])) ? COUNT_ONE : {COUNT_W{1'b0}}) -
            ((free_valid && (free_partition == part[PART_W-1:0])) ? COUNT_ONE : {COUNT_W{1'b0}});
        granted_reg[part*COUNT_W+:COUNT_W] <= granted_reg[part*COUNT_W+:COUNT_W] +
            ((take_grant && (take_partition == part[PART_W-1:0])) ? COUNT_ONE : {COUNT_W{1'b0}}) -
            ((out_grant && (out_partition == part[PART_W-1:0])) ? COUNT_ONE : {COUNT_W{1'b0}});
      end
      total_reg <= total_reg + (take_grant ? COUNT_ONE : {COUNT_W{1'b0}}) -
          (out_return ? COUNT_ONE : {COUNT_W{1'b0}}) - (free_valid ? COUNT_ONE : {COUNT_W{1'b0}});
      pool_reg <= pool_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Grants for an op taken in the next cycle
  // ---------------------------------------------------------------------------
  // The take and the free of this cycle are counted. Returns and a minimum
  // change are left to the next cycle, which only delays a grant.
  wire [COUNT_W-1:0] fast_total = total_reg + (take_grant ? COUNT_ONE : {COUNT_W{1'b0}}) -
      (free_valid ? COUNT_ONE : {COUNT_W{1'b0}});
  wire fast_take_grows = take_grant &&
      ((held_all[take_partition*COUNT_W+:COUNT_W] + granted_all[take_partition*COUNT_W+:COUNT_W]) >=
       min_all[take_partition*COUNT_W+:COUNT_W]);
  wire [COUNT_W-1:0] fast_free_used = free_used +
      ((take_grant && (take_partition == free_partition)) ? COUNT_ONE : {COUNT_W{1'b0}});
  wire fast_free_shrinks = free_valid &&
      (fast_free_used > min_all[free_partition*COUNT_W+:COUNT_W]);
  wire signed [POOL_W-1:0] fast_pool = pool_reg +
      (fast_free_shrinks ? POOL_ONE : {POOL_W{1'b0}}) -
      (fast_take_grows ? POOL_ONE : {POOL_W{1'b0}});
  wire pool_positive = (fast_pool > $signed({POOL_W{1'b0}}));
  wire slot_free = (fast_total < MSHR_COUNT);

  genvar index;
  generate
    for (index = 0; index < NUM_PARTITIONS; index = index + 1) begin : g_part
      localparam [PART_W-1:0] PART = index;

      wire [COUNT_W-1:0] used = held_reg[index*COUNT_W+:COUNT_W] + granted_reg[index*COUNT_W+:COUNT_W];
      wire [COUNT_W-1:0] fast_used = used +
          ((take_grant && (take_partition == PART)) ? COUNT_ONE : {COUNT_W{1'b0}}) -
          ((free_valid && (free_partition == PART)) ? COUNT_ONE : {COUNT_W{1'b0}});
      wire [COUNT_W-1:0] minimum = min_applied[index*COUNT_W+:COUNT_W];
      wire [COUNT_W-1:0] maximum = cfg_mshr_max[index*COUNT_W+:COUNT_W];

      assign grant_now[index] = slot_free && (fast_used < maximum) &&
          ((fast_used < minimum) || (pool_positive && !port_waiting[index]));

      // Urgency of the next cycle, from the exact next counts
      always @* begin
        used_next[index] = used +
            ((take_grant && (take_partition == PART)) ? COUNT_ONE : {COUNT_W{1'b0}}) -
            ((out_return && (out_partition == PART)) ? COUNT_ONE : {COUNT_W{1'b0}}) -
            ((free_valid && (free_partition == PART)) ? COUNT_ONE : {COUNT_W{1'b0}});
        min_next[index] = (min_change_valid && (min_change_partition == PART)) ?
            min_change_value : minimum;
      end

      assign urgent_next[index] = cfg_latency_class[index] || (used_next[index] < min_next[index]);

      always @(posedge clk) begin
        if (!rst_n) begin
          grant_possible[index] <= 1'b0;
          urgent[index]         <= 1'b0;
        end else begin
          grant_possible[index] <= grant_now[index];
          urgent[index]         <= urgent_next[index];
        end
      end
    end
  endgenerate

endmodule
