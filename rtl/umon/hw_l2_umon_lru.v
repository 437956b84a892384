// =============================================================================
// hw_l2_umon_lru.v : true LRU update of one shadow set
// =============================================================================

module hw_l2_umon_lru #(
    parameter integer NUM_WAYS = 16,
    parameter integer TAG_W    = 22,
    // Derived widths
    parameter integer POS_W    = $clog2(NUM_WAYS),
    parameter integer ENTRY_W  = 1 + TAG_W + POS_W,
    parameter integer ROW_W    = NUM_WAYS * ENTRY_W
) (
    input  wire [   ROW_W-1:0] row,
    input  wire [   TAG_W-1:0] tag,
    input  wire [NUM_WAYS-1:0] match,
    output wire [   ROW_W-1:0] new_row,
    output wire [NUM_WAYS-1:0] target,
    output wire                hit,
    output wire [   POS_W-1:0] hit_position
);

  // Each way holds {valid, tag, position} with the position in the low bits.
  // Valid ways hold positions 0 to V-1 and invalid ways V to NUM_WAYS-1, so
  // the way at the last position is invalid whenever any way is, and a miss
  // always installs there.
  localparam integer LAST_INDEX = NUM_WAYS - 1;
  localparam [POS_W-1:0] LAST = LAST_INDEX[POS_W-1:0];

  wire    [NUM_WAYS-1:0] at_last;
  wire    [   POS_W-1:0] target_position;

  // ===========================================================================
  // Hit position and target way
  // ===========================================================================
  reg     [   POS_W-1:0] found_position;
  integer                i;

  genvar w;
  generate
    for (w = 0; w < NUM_WAYS; w = w + 1) begin : g_last
      assign at_last[w] = (row[w*ENTRY_W+:POS_W] == LAST);
    end
  endgenerate

  // At most one way matches, so an OR of the masked positions selects it
  always @* begin
    found_position = {POS_W{1'b0}};
    for (i = 0; i < NUM_WAYS; i = i + 1) begin
      found_position = found_position | (row[i*ENTRY_W+:POS_W] & {POS_W{match[i]}});
    end
  end

  assign hit             = |match;
  assign hit_position    = found_position;
  assign target          = hit ? match : at_last;
  assign target_position = hit ? found_position : LAST;

  // ===========================================================================
  // Position update
  // ===========================================================================
  generate
    for (w = 0; w < NUM_WAYS; w = w + 1) begin : g_update
      wire             way_valid = row[w*ENTRY_W+ENTRY_W-1];
      wire [TAG_W-1:0] way_tag = row[w*ENTRY_W+POS_W+:TAG_W];
      wire [POS_W-1:0] way_position = row[w*ENTRY_W+:POS_W];
      wire             older = way_position < target_position;
      wire [POS_W-1:0] next_position;

      assign next_position = target[w] ? {POS_W{1'b0}} :
          older ? way_position + {{(POS_W - 1) {1'b0}}, 1'b1} : way_position;

      assign new_row[w*ENTRY_W+:ENTRY_W] = target[w] ? {1'b1, tag, next_position} :
          {way_valid, way_tag, next_position};
    end
  endgenerate

endmodule
