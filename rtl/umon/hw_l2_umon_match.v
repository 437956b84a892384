// =============================================================================
// hw_l2_umon_match.v : shadow set tag compare
// =============================================================================

module hw_l2_umon_match #(
    parameter integer NUM_WAYS = 16,
    parameter integer TAG_W    = 22,
    // Derived widths
    parameter integer POS_W    = $clog2(NUM_WAYS),
    parameter integer ENTRY_W  = 1 + TAG_W + POS_W,
    parameter integer ROW_W    = NUM_WAYS * ENTRY_W
) (
    input  wire [   ROW_W-1:0] row,
    input  wire [   TAG_W-1:0] tag,
    output wire [NUM_WAYS-1:0] match
);

  genvar w;
  generate
    for (w = 0; w < NUM_WAYS; w = w + 1) begin : g_way
      assign match[w] = row[w*ENTRY_W+ENTRY_W-1] && (row[w*ENTRY_W+POS_W+:TAG_W] == tag);
    end
  endgenerate

endmodule
