// =============================================================================
// hw_l2_bank_victim.v : two-stage SRRIP victim choice within a mask
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_bank_victim #(
    parameter integer NUM_WAYS = 16,
    parameter integer WAY_W    = $clog2(NUM_WAYS),
    parameter integer RRPV_W   = `HW_L2_RRPV_W,
    parameter integer STATE_W  = `HW_L2_STATE_W
) (
    input  wire                        clk,
    // First stage: way compare cycle
    input  wire [        NUM_WAYS-1:0] mask,
    input  wire [NUM_WAYS*STATE_W-1:0] state,
    input  wire [ NUM_WAYS*RRPV_W-1:0] rrpv,
    // Second stage: choice from the registered classes
    output reg                         m_found,
    output reg  [           WAY_W-1:0] m_way,
    output reg  [ NUM_WAYS*RRPV_W-1:0] m_rrpv,
    output wire [ NUM_WAYS*RRPV_W-1:0] m_current
);

  localparam [RRPV_W-1:0] RRPV_MAX = `HW_L2_RRPV_MAX;
  localparam [RRPV_W-1:0] RRPV_INSERT = `HW_L2_RRPV_INSERT;

  // ===========================================================================
  // Stage one: classify the candidates
  // ===========================================================================
  reg     [NUM_WAYS-1:0] invalid_ways;
  reg     [NUM_WAYS-1:0] level3_ways;
  reg     [NUM_WAYS-1:0] level2_ways;
  reg     [NUM_WAYS-1:0] level1_ways;
  integer                way;

  always @* begin
    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      invalid_ways[way] = mask[way] && (state[way*STATE_W+:STATE_W] == `HW_L2_STATE_INVALID);
      level3_ways[way]  = mask[way] && (rrpv[way*RRPV_W+:RRPV_W] == 2'd3);
      level2_ways[way]  = mask[way] && (rrpv[way*RRPV_W+:RRPV_W] == 2'd2);
      level1_ways[way]  = mask[way] && (rrpv[way*RRPV_W+:RRPV_W] == 2'd1);
    end
  end

  reg [       NUM_WAYS-1:0] mask_reg;
  reg [       NUM_WAYS-1:0] invalid_reg;
  reg [       NUM_WAYS-1:0] level3_reg;
  reg [       NUM_WAYS-1:0] level2_reg;
  reg [       NUM_WAYS-1:0] level1_reg;
  reg [NUM_WAYS*RRPV_W-1:0] rrpv_reg;

  always @(posedge clk) begin
    mask_reg    <= mask;
    invalid_reg <= invalid_ways;
    level3_reg  <= level3_ways;
    level2_reg  <= level2_ways;
    level1_reg  <= level1_ways;
    rrpv_reg    <= rrpv;
  end

  // ===========================================================================
  // Stage two: pick the way and age the candidates
  // ===========================================================================
  reg     [       NUM_WAYS-1:0] pick_pool;
  reg     [         RRPV_W-1:0] highest;
  reg     [         RRPV_W-1:0] raise;
  reg                           age;
  reg                           found;
  reg     [          WAY_W-1:0] pick;
  reg     [NUM_WAYS*RRPV_W-1:0] aged;
  integer                       index;

  always @* begin
    if (|level3_reg) begin
      highest = 2'd3;
    end else if (|level2_reg) begin
      highest = 2'd2;
    end else if (|level1_reg) begin
      highest = 2'd1;
    end else begin
      highest = 2'd0;
    end

    age   = !(|invalid_reg);
    raise = RRPV_MAX - highest;

    if (|invalid_reg) begin
      pick_pool = invalid_reg;
    end else begin
      case (highest)
        2'd3:    pick_pool = level3_reg;
        2'd2:    pick_pool = level2_reg;
        2'd1:    pick_pool = level1_reg;
        default: pick_pool = mask_reg;
      endcase
    end

    // Lowest index first
    found = 1'b0;
    pick  = {WAY_W{1'b0}};
    for (index = NUM_WAYS - 1; index >= 0; index = index - 1) begin
      if (pick_pool[index]) begin
        found = 1'b1;
        pick  = index[WAY_W-1:0];
      end
    end

    aged = rrpv_reg;
    for (index = 0; index < NUM_WAYS; index = index + 1) begin
      if (mask_reg[index] && age) begin
        aged[index*RRPV_W+:RRPV_W] = rrpv_reg[index*RRPV_W+:RRPV_W] + raise;
      end
      if (found && (pick == index[WAY_W-1:0])) begin
        aged[index*RRPV_W+:RRPV_W] = RRPV_INSERT;
      end
    end
  end

  always @* begin
    m_found = found;
    m_way   = pick;
    m_rrpv  = aged;
  end

  assign m_current = rrpv_reg;

endmodule
