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
  // The take, the free and the return of this cycle are counted. A minimum
  // change is left to the next cycle, which only delays a grant. Each event
  // moves the pool by the change of its own partition term, so their order
  // does not matter. The counts are compared one cycle ahead at every offset
  // the events of a cycle can make, so that the events only select among
  // registered results.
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

  // Used against the applied minimum, minus one to plus two
  reg [NUM_PARTITIONS-1:0] reach_below_reg;
  reg [NUM_PARTITIONS-1:0] reach_reg;
  reg [NUM_PARTITIONS-1:0] reach_above_reg;
  reg [NUM_PARTITIONS-1:0] reach_above_two_reg;

  // Pool and total events
  wire take_with_free = take_grant && free_valid && (take_partition == free_partition);
  wire take_with_return = take_grant && out_return && (take_partition == out_partition);
  wire free_with_return = free_valid && out_return && (free_partition == out_partition);

  wire take_reach = part_bit(reach_reg, take_partition);
  wire free_reach = part_bit(reach_reg, free_partition);
  wire free_above = part_bit(reach_above_reg, free_partition);
  wire return_reach = part_bit(reach_reg, out_partition);
  wire return_above = part_bit(reach_above_reg, out_partition);
  wire return_above_two = part_bit(reach_above_two_reg, out_partition);

  wire fast_take_grows = take_grant && take_reach;
  wire fast_free_shrinks = free_valid && (take_with_free ? free_reach : free_above);
  wire fast_return_shrinks = out_return &&
      ((take_with_return && !free_with_return) ? return_reach :
       (free_with_return && !take_with_return) ? return_above_two : return_above);
  wire [2:0] pool_events = {fast_free_shrinks, fast_return_shrinks, fast_take_grows};

  // Pool after the events, positive
  wire pool_from_minus_one = (pool_reg >= -$signed(POOL_ONE));
  wire pool_from_zero = (pool_reg >= $signed({POOL_W{1'b0}}));
  wire pool_from_one = (pool_reg >= $signed(POOL_ONE));
  wire pool_from_two = (pool_reg >= $signed(POOL_ONE + POOL_ONE));
  reg pool_positive;
  always @* begin
    case (pool_events)
      3'b110: pool_positive = pool_from_minus_one;
      3'b100, 3'b010, 3'b111: pool_positive = pool_from_zero;
      3'b000, 3'b101, 3'b011: pool_positive = pool_from_one;
      default: pool_positive = pool_from_two;
    endcase
  end

  // MSHRs free after outstanding grants
  wire [COUNT_W:0] total_wide = {1'b0, total_reg};
  wire total_below_less_one = (total_wide + WIDE_ONE < MSHR_WIDE);
  wire total_below = (total_wide < MSHR_WIDE);
  wire total_below_more_one = (total_wide < MSHR_WIDE + WIDE_ONE);
  wire total_below_more_two = (total_wide < MSHR_WIDE + WIDE_TWO);
  wire [2:0] total_events = {take_grant, free_valid, out_return};
  reg slot_free;
  always @* begin
    case (total_events)
      3'b100: slot_free = total_below_less_one;
      3'b000, 3'b110, 3'b101: slot_free = total_below;
      3'b010, 3'b001, 3'b111: slot_free = total_below_more_one;
      default: slot_free = total_below_more_two;
    endcase
  end

  genvar index;
  generate
    for (index = 0; index < NUM_PARTITIONS; index = index + 1) begin : g_part
      localparam [PART_W-1:0] PART = index;

      wire [COUNT_W-1:0] used = held_reg[index*COUNT_W+:COUNT_W] + granted_reg[index*COUNT_W+:COUNT_W];
      wire [COUNT_W:0] used_wide = {1'b0, used};
      wire [COUNT_W-1:0] minimum = min_applied[index*COUNT_W+:COUNT_W];
      wire [COUNT_W:0] maximum = {1'b0, cfg_mshr_max[index*COUNT_W+:COUNT_W]};

      wire take_here = take_grant && (take_partition == PART);
      wire free_here = free_valid && (free_partition == PART);
      wire return_here = out_return && (out_partition == PART);

      // Used after the events against the minimum and the maximum
      wire [2:0] events = {take_here, free_here, return_here};
      reg below_min;
      reg below_max;
      always @* begin
        case (events)
          3'b100: begin
            below_min = !reach_below_reg[index];
            below_max = (used_wide + WIDE_ONE < maximum);
          end
          3'b000, 3'b110, 3'b101: begin
            below_min = !reach_reg[index];
            below_max = (used_wide < maximum);
          end
          3'b010, 3'b001, 3'b111: begin
            below_min = !reach_above_reg[index];
            below_max = (used_wide < maximum + WIDE_ONE);
          end
          default: begin
            below_min = !reach_above_two_reg[index];
            below_max = (used_wide < maximum + WIDE_TWO);
          end
        endcase
      end

      assign grant_now[index] = slot_free && below_max && (below_min || (pool_positive && !port_waiting[index]));

      // Urgency of the next cycle, from the exact next counts
      wire change_here = min_change_valid && (min_change_partition == PART);

      always @* begin
        used_next[index] = used +
            ((take_grant && (take_partition == PART)) ? COUNT_ONE : {COUNT_W{1'b0}}) -
            ((out_return && (out_partition == PART)) ? COUNT_ONE : {COUNT_W{1'b0}}) -
            ((free_valid && (free_partition == PART)) ? COUNT_ONE : {COUNT_W{1'b0}});
        min_next[index] = change_here ? min_change_value : minimum;
      end

      assign urgent_next[index] = cfg_latency_class[index] ||
          (change_here ? (used_next[index] < min_change_value) : below_min);

      wire [COUNT_W:0] used_next_wide = {1'b0, used_next[index]};
      wire [COUNT_W:0] min_next_wide = {1'b0, min_next[index]};

      always @(posedge clk) begin
        if (!rst_n) begin
          grant_possible[index]      <= 1'b0;
          urgent[index]              <= 1'b0;
          reach_below_reg[index]     <= 1'b1;
          reach_reg[index]           <= 1'b1;
          reach_above_reg[index]     <= 1'b0;
          reach_above_two_reg[index] <= 1'b0;
        end else begin
          grant_possible[index]      <= grant_now[index];
          urgent[index]              <= urgent_next[index];
          reach_below_reg[index]     <= (used_next_wide + WIDE_ONE >= min_next_wide);
          reach_reg[index]           <= (used_next_wide >= min_next_wide);
          reach_above_reg[index]     <= (used_next_wide >= min_next_wide + WIDE_ONE);
          reach_above_two_reg[index] <= (used_next_wide >= min_next_wide + WIDE_TWO);
        end
      end
    end
  endgenerate

endmodule
