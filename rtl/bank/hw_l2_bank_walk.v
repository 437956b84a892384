// =============================================================================
// hw_l2_bank_walk.v : way selection of a walker set op
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_bank_walk #(
    parameter integer NUM_BANKS      = 4,
    parameter integer BANK_INDEX     = 0,
    parameter integer NUM_WAYS       = 16,
    parameter integer SETS_PER_BANK  = 1024,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer ADDR_WIDTH     = 40,
    parameter integer LINE_W         = ADDR_WIDTH - `HW_L2_OFFSET_W,
    parameter integer BANK_BITS      = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0,
    parameter integer BANK_W         = (NUM_BANKS > 1) ? BANK_BITS : 1,
    parameter integer SET_W          = $clog2(SETS_PER_BANK),
    parameter integer TAG_W          = LINE_W - BANK_BITS - SET_W,
    parameter integer WAY_W          = $clog2(NUM_WAYS),
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer STATE_W        = `HW_L2_STATE_W
) (
    // Tag set of the op
    input  wire [                  SET_W-1:0] set,
    input  wire [         NUM_WAYS*TAG_W-1:0] tags,
    input  wire [       NUM_WAYS*STATE_W-1:0] states,
    input  wire [        NUM_WAYS*PART_W-1:0] owners,
    // Operation and rule
    input  wire [      `HW_L2_MAINT_OP_W-1:0] op,
    input  wire [         `HW_L2_SCOPE_W-1:0] rule,
    input  wire [                  WAY_W-1:0] way_operand,
    input  wire [                 PART_W-1:0] partition_operand,
    input  wire [                 LINE_W-1:0] base,
    input  wire [                 LINE_W-1:0] limit,
    input  wire [         NUM_PARTITIONS-1:0] cfg_strict,
    input  wire [NUM_WAYS*NUM_PARTITIONS-1:0] cfg_part_mask,
    // WBB reservation of the op
    input  wire                               granted,
    // Result
    output wire                               handle,
    output reg  [                  WAY_W-1:0] handle_way,
    output wire                               handle_push,
    output wire                               again
);

  localparam [BANK_W-1:0] BANK_ID = BANK_INDEX[BANK_W-1:0];
  localparam integer LOW_W = LINE_W - TAG_W;

  wire cleaning = (op == `HW_L2_MAINT_CLEAN) || (op == `HW_L2_MAINT_CLEAN_INV);
  wire clean_only = (op == `HW_L2_MAINT_CLEAN);

  // ===========================================================================
  // Range bounds, split at the tag
  // ===========================================================================
  // Every way of the set shares the bits below the tag, so those are compared
  // once and each way compares only its tag with the bounds.
  // verilator lint_off UNUSEDSIGNAL
  // The tag bits of the rebuilt line are zero
  wire [LINE_W-1:0] set_line;
  // verilator lint_on UNUSEDSIGNAL

  hw_l2_addr_build #(
      .NUM_BANKS    (NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .ADDR_WIDTH   (ADDR_WIDTH)
  ) u_line (
      .bank(BANK_ID),
      .set (set),
      .tag ({TAG_W{1'b0}}),
      .line(set_line)
  );

  wire [LOW_W-1:0] set_low = set_line[LOW_W-1:0];
  wire [TAG_W-1:0] base_tag = base[LINE_W-1:LOW_W];
  wire [TAG_W-1:0] limit_tag = limit[LINE_W-1:LOW_W];
  wire             low_above_base = (set_low >= base[LOW_W-1:0]);
  wire             low_below_limit = (set_low <= limit[LOW_W-1:0]);

  // ===========================================================================
  // Lost ways of strict partitions
  // ===========================================================================
  // Bit p of lost_by_way[w] is set when way w is outside the mask of strict
  // partition p. It depends on settings only, so the owner merely selects it.
  // Owners at or above NUM_PARTITIONS select a zero.
  localparam integer OWNERS = 1 << PART_W;

  wire [OWNERS-1:0] lost_by_way[0:NUM_WAYS-1];

  genvar way;
  genvar part;
  generate
    for (way = 0; way < NUM_WAYS; way = way + 1) begin : g_lost
      for (part = 0; part < OWNERS; part = part + 1) begin : g_part
        if (part < NUM_PARTITIONS) begin : g_used
          assign lost_by_way[way][part] = cfg_strict[part] && !cfg_part_mask[part*NUM_WAYS+way];
        end else begin : g_unused
          assign lost_by_way[way][part] = 1'b0;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Selected ways
  // ===========================================================================
  wire [NUM_WAYS-1:0] valid_ways;
  wire [NUM_WAYS-1:0] dirty_ways;
  wire [NUM_WAYS-1:0] selected;

  generate
    for (way = 0; way < NUM_WAYS; way = way + 1) begin : g_way
      wire [STATE_W-1:0] state = states[way*STATE_W+:STATE_W];
      wire [PART_W-1:0] owner = owners[way*PART_W+:PART_W];
      wire [TAG_W-1:0] tag = tags[way*TAG_W+:TAG_W];
      wire owner_lost = lost_by_way[way][owner];
      wire               in_range = ((tag > base_tag) || ((tag == base_tag) && low_above_base)) &&
          ((tag < limit_tag) || ((tag == limit_tag) && low_below_limit));
      reg rule_match;

      // Rule
      always @* begin
        case (rule)
          `HW_L2_SCOPE_SET_WAY:   rule_match = (way_operand == way[WAY_W-1:0]);
          `HW_L2_SCOPE_RANGE:     rule_match = in_range;
          `HW_L2_SCOPE_PARTITION: rule_match = (owner == partition_operand);
          default:                rule_match = owner_lost;
        endcase
      end

      assign valid_ways[way] = (state == `HW_L2_STATE_CLEAN) || (state == `HW_L2_STATE_DIRTY);
      assign dirty_ways[way] = (state == `HW_L2_STATE_DIRTY);
      assign selected[way]   = valid_ways[way] && rule_match;
    end
  endgenerate

  // ===========================================================================
  // Lowest way that changes
  // ===========================================================================
  // Each way checks the ways below it in parallel, and the index is an OR of
  // the one-hot indices, so neither step is a chain through the ways.
  wire    [NUM_WAYS-1:0] changing = clean_only ? (selected & dirty_ways) : selected;
  reg     [NUM_WAYS-1:0] lowest;
  integer                index;

  always @* begin
    handle_way = {WAY_W{1'b0}};
    for (index = 0; index < NUM_WAYS; index = index + 1) begin
      lowest[index] = changing[index] && !(|(changing & ((1 << index) - 1)));
      if (lowest[index]) begin
        handle_way = handle_way | index[WAY_W-1:0];
      end
    end
  end

  // A cleaning op refused its entry changes nothing and is sent again
  wire needs_entry = cleaning && |(lowest & dirty_ways);
  wire refused = needs_entry && !granted;

  assign handle      = |changing && !refused;
  assign handle_push = needs_entry && granted;
  assign again       = refused || |(changing & ~lowest);

endmodule
