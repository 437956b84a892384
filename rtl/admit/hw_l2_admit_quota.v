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
    // Op presented with a grant, taken or not
    input  wire                              pend_grant,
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
    // Pool turn of a retried request
    input  wire                              turn_valid,
    input  wire [                PART_W-1:0] turn_partition,
    output wire                              turn_blocked,
    // Grants and classes
    output wire [        NUM_PARTITIONS-1:0] grant_now,
    output reg  [        NUM_PARTITIONS-1:0] grant_possible,
    output reg  [        NUM_PARTITIONS-1:0] urgent,
    output wire [        NUM_PARTITIONS-1:0] grant_hold,
    output wire [        NUM_PARTITIONS-1:0] grant_load
);

  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [POOL_W-1:0] POOL_RESET = MSHRS_PER_BANK[POOL_W-1:0];
  localparam [POOL_W-1:0] POOL_ONE = 1;
  localparam [COUNT_W:0] WIDE_ONE = 1;
  localparam [COUNT_W:0] WIDE_TWO = 2;
  localparam [COUNT_W:0] MSHR_WIDE = MSHRS_PER_BANK[COUNT_W:0];

  function part_bit;
    input [NUM_PARTITIONS-1:0] vector;
    input [PART_W-1:0] partition;
    begin
      part_bit = |(vector & ({{(NUM_PARTITIONS - 1) {1'b0}}, 1'b1} << partition));
    end
  endfunction

  function [COUNT_W-1:0] larger;
    input [COUNT_W-1:0] first;
    input [COUNT_W-1:0] second;
    begin
      larger = (first > second) ? first : second;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  // Held slots are allocated MSHRs and granted slots are ops taken with a grant
  // whose outcome has not arrived. Used is their sum, kept in its own register
  // so that no adder sits in front of the compares.
  reg        [NUM_PARTITIONS*COUNT_W-1:0] held_reg;
  reg        [NUM_PARTITIONS*COUNT_W-1:0] granted_reg;
  reg        [NUM_PARTITIONS*COUNT_W-1:0] used_reg;
  reg        [               COUNT_W-1:0] total_reg;
  reg signed [                POOL_W-1:0] pool_reg;

  // Counts padded to every partition number, so a lookup never leaves them
  localparam integer PART_SLOTS = 1 << PART_W;

  wire [PART_SLOTS*COUNT_W-1:0] used_all;
  wire [PART_SLOTS*COUNT_W-1:0] min_all;

  generate
    if (PART_SLOTS > NUM_PARTITIONS) begin : g_pad
      assign used_all = {{((PART_SLOTS - NUM_PARTITIONS) * COUNT_W) {1'b0}}, used_reg};
      assign min_all  = {{((PART_SLOTS - NUM_PARTITIONS) * COUNT_W) {1'b0}}, min_applied};
    end else begin : g_full
      assign used_all = used_reg;
      assign min_all  = min_applied;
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
  wire [COUNT_W-1:0] change_used = used_all[min_change_partition*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] change_old = min_all[min_change_partition*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] change_old_term = larger(change_used, change_old);
  wire [COUNT_W-1:0] change_new_term = larger(change_used, min_change_value);

  wire [COUNT_W-1:0] free_used = used_all[free_partition*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] free_min = (min_change_valid && (min_change_partition == free_partition)) ?
      min_change_value : min_all[free_partition*COUNT_W+:COUNT_W];
  wire free_shrinks = free_valid && (free_used > free_min);

  wire return_after_free = free_valid && (free_partition == out_partition);
  wire [COUNT_W-1:0] return_used = used_all[out_partition*COUNT_W+:COUNT_W] -
      (return_after_free ? COUNT_ONE : {COUNT_W{1'b0}});
  wire [COUNT_W-1:0] return_min = (min_change_valid && (min_change_partition == out_partition)) ?
      min_change_value : min_all[out_partition*COUNT_W+:COUNT_W];
  wire return_shrinks = out_return && (return_used > return_min);

  wire [COUNT_W-1:0] take_used = used_all[take_partition*COUNT_W+:COUNT_W] -
      ((free_valid && (free_partition == take_partition)) ? COUNT_ONE : {COUNT_W{1'b0}}) -
      ((out_return && (out_partition == take_partition)) ? COUNT_ONE : {COUNT_W{1'b0}});
  wire [COUNT_W-1:0] take_min = (min_change_valid && (min_change_partition == take_partition)) ?
      min_change_value : min_all[take_partition*COUNT_W+:COUNT_W];
  wire take_reaches = (take_used >= take_min);
  wire take_grows = take_grant && take_reaches;

  wire signed [POOL_W-1:0] change_delta = min_change_valid ? $signed(
      {{(POOL_W - COUNT_W) {1'b0}}, change_old_term}
  ) - $signed(
      {{(POOL_W - COUNT_W) {1'b0}}, change_new_term}
  ) : {POOL_W{1'b0}};

  // Pool before the take, which selects last
  wire signed [POOL_W-1:0] pool_base = pool_reg + change_delta +
      (free_shrinks ? POOL_ONE : {POOL_W{1'b0}}) + (return_shrinks ? POOL_ONE : {POOL_W{1'b0}});
  wire signed [POOL_W-1:0] pool_next = pool_base - (take_grows ? POOL_ONE : {POOL_W{1'b0}});

  wire pool_base_one = (pool_base >= $signed(POOL_ONE));
  wire pool_base_two = (pool_base >= $signed(POOL_ONE + POOL_ONE));
  wire pool_base_three = (pool_base >= $signed(POOL_ONE + POOL_ONE + POOL_ONE));
  wire pool_base_four = (pool_base >= $signed(POOL_ONE + POOL_ONE + POOL_ONE + POOL_ONE));
  wire pool_one_next = take_grows ? pool_base_two : pool_base_one;
  wire pool_two_next = take_grows ? pool_base_three : pool_base_two;
  wire pool_three_next = take_grows ? pool_base_four : pool_base_three;

  // Total before the take
  wire [COUNT_W:0] total_base = {1'b0, total_reg} - (out_return ? WIDE_ONE : {(COUNT_W + 1) {1'b0}}) -
      (free_valid ? WIDE_ONE : {(COUNT_W + 1) {1'b0}});
  wire [COUNT_W-1:0] total_next = total_base[COUNT_W-1:0] + (take_grant ? COUNT_ONE : {COUNT_W{1'b0}});
  wire total_free_next = take_grant ? (total_base + WIDE_ONE < MSHR_WIDE) : (total_base < MSHR_WIDE);

  // ---------------------------------------------------------------------------
  // Registered grant terms
  // ---------------------------------------------------------------------------
  // The terms describe the counts at the start of the cycle, and the two
  // names with one take more. Frees, returns and minimum changes of a cycle
  // reach them at the end of the cycle, so the pick sees a release one cycle
  // late.
  reg total_free_reg;
  reg total_free_two_reg;
  reg [NUM_PARTITIONS-1:0] below_min_reg;
  reg [NUM_PARTITIONS-1:0] below_min_one_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      total_reg          <= {COUNT_W{1'b0}};
      pool_reg           <= POOL_RESET;
      total_free_reg     <= (MSHRS_PER_BANK >= 1);
      total_free_two_reg <= (MSHRS_PER_BANK >= 2);
    end else begin
      total_reg <= total_next;
      pool_reg <= pool_next;
      total_free_reg <= total_free_next;
      total_free_two_reg <= take_grant ? (total_base + WIDE_TWO < MSHR_WIDE) :
          (total_base + WIDE_ONE < MSHR_WIDE);
    end
  end

  // ---------------------------------------------------------------------------
  // Per-partition counts and terms
  // ---------------------------------------------------------------------------
  // While a retried request holds the pool turn, the last pool slot is kept
  // for its partition. Each partition's pool terms are registered with the
  // turn that stays after the cycle, so the table and the pick see a new turn
  // one cycle after it starts, both from the same registers.
  reg [NUM_PARTITIONS-1:0] pool_open_reg;
  reg [NUM_PARTITIONS-1:0] pool_open_two_reg;
  wire [NUM_PARTITIONS-1:0] turn_stuck;

  wire take_below = part_bit(below_min_reg, take_partition);

  assign turn_blocked = |turn_stuck;

  wire turn_hold = turn_valid && !turn_blocked;

  wire [NUM_PARTITIONS-1:0] grant_idle;
  wire [NUM_PARTITIONS-1:0] grant_self;
  wire [NUM_PARTITIONS-1:0] grant_other;

  genvar index;
  generate
    for (index = 0; index < NUM_PARTITIONS; index = index + 1) begin : g_part
      localparam [PART_W-1:0] PART = index;

      wire [COUNT_W-1:0] used = used_reg[index*COUNT_W+:COUNT_W];
      wire [COUNT_W:0] used_wide = {1'b0, used};
      wire [COUNT_W:0] maximum = {1'b0, cfg_mshr_max[index*COUNT_W+:COUNT_W]};

      wire take_here = take_grant && (take_partition == PART);
      wire pend_here = pend_grant && (take_partition == PART);
      wire free_here = free_valid && (free_partition == PART);
      wire alloc_here = out_alloc && (out_partition == PART);
      wire out_here = out_grant && (out_partition == PART);
      wire return_here = out_return && (out_partition == PART);
      wire change_here = min_change_valid && (min_change_partition == PART);
      wire turn_here = turn_valid && (turn_partition == PART);
      wire turn_other = turn_hold && (turn_partition != PART);

      // Pool slots this partition may take, with no take and after one
      wire pool_open_next = pool_one_next && (!turn_other || pool_two_next);
      wire pool_open_two_next = pool_two_next && (!turn_other || pool_three_next);

      // The used count is taken again from held plus granted in every cycle,
      // so that it can never drift from them, and the compares read its copy.
      wire [COUNT_W-1:0] used_sum = held_reg[index*COUNT_W+:COUNT_W] + granted_reg[index*COUNT_W+:COUNT_W];

      // Counts before the take
      wire [COUNT_W-1:0] used_base = used - (free_here ? COUNT_ONE : {COUNT_W{1'b0}}) -
          (return_here ? COUNT_ONE : {COUNT_W{1'b0}});
      wire [COUNT_W:0] base_wide = {1'b0, used_base};
      wire [COUNT_W:0] min_next = {
        1'b0, change_here ? min_change_value : min_applied[index*COUNT_W+:COUNT_W]
      };

      // Terms after the events, for the table, which sees them one cycle
      // ahead of the pick
      wire below_min_next = take_here ? (base_wide + WIDE_ONE < min_next) : (base_wide < min_next);
      wire below_max_next = take_here ? (base_wide + WIDE_ONE < maximum) : (base_wide < maximum);

      always @(posedge clk) begin
        if (!rst_n) begin
          held_reg[index*COUNT_W+:COUNT_W]    <= {COUNT_W{1'b0}};
          granted_reg[index*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          used_reg[index*COUNT_W+:COUNT_W]    <= {COUNT_W{1'b0}};
          below_min_reg[index]                <= 1'b0;
          below_min_one_reg[index]            <= 1'b0;
          urgent[index]                       <= 1'b0;
          grant_possible[index]               <= 1'b0;
          pool_open_reg[index]                <= (MSHRS_PER_BANK >= 1);
          pool_open_two_reg[index]            <= (MSHRS_PER_BANK >= 2);
        end else begin
          held_reg[index*COUNT_W+:COUNT_W] <= held_reg[index*COUNT_W+:COUNT_W] +
              (alloc_here ? COUNT_ONE : {COUNT_W{1'b0}}) - (free_here ? COUNT_ONE : {COUNT_W{1'b0}});
          granted_reg[index*COUNT_W+:COUNT_W] <= granted_reg[index*COUNT_W+:COUNT_W] +
              (take_here ? COUNT_ONE : {COUNT_W{1'b0}}) - (out_here ? COUNT_ONE : {COUNT_W{1'b0}});
          used_reg[index*COUNT_W+:COUNT_W] <= used_sum - (free_here ? COUNT_ONE : {COUNT_W{1'b0}}) -
              (return_here ? COUNT_ONE : {COUNT_W{1'b0}}) + (take_here ? COUNT_ONE : {COUNT_W{1'b0}});
          below_min_reg[index] <= below_min_next;
          below_min_one_reg[index] <= take_here ? (base_wide + WIDE_TWO < min_next) :
              (base_wide + WIDE_ONE < min_next);
          urgent[index] <= cfg_latency_class[index] || below_min_next;
          grant_possible[index] <= total_free_next && below_max_next &&
              (below_min_next || (pool_open_next && !port_waiting[index]));
          pool_open_reg[index] <= pool_open_next;
          pool_open_two_reg[index] <= pool_open_two_next;
        end
      end

      // Grant with no take, after a take of this partition, and after a take
      // of another partition
      wire below_max = (used_wide < maximum);
      wire below_max_one = (used_wide + WIDE_ONE < maximum);
      wire pool_after_self = below_min_reg[index] ? pool_open_reg[index] : pool_open_two_reg[index];
      wire pool_after_take = take_below ? pool_open_reg[index] : pool_open_two_reg[index];

      assign turn_stuck[index] = turn_here && (!below_max || port_waiting[index]);

      assign grant_idle[index] = total_free_reg && below_max &&
          (below_min_reg[index] || (pool_open_reg[index] && !port_waiting[index]));
      assign grant_self[index] = total_free_two_reg && below_max_one &&
          (below_min_one_reg[index] || (pool_after_self && !port_waiting[index]));
      assign grant_other[index] = total_free_two_reg && below_max &&
          (below_min_reg[index] || (pool_after_take && !port_waiting[index]));

      // The actual take selects for the count rules, the presented grant for
      // the pick, which must not wait for the bank's ready
      assign grant_now[index] = !take_grant ? grant_idle[index] :
          take_here ? grant_self[index] : grant_other[index];
      assign grant_load[index] = !pend_grant ? grant_idle[index] :
          pend_here ? grant_self[index] : grant_other[index];
      assign grant_hold[index] = grant_idle[index];
    end
  endgenerate

endmodule
