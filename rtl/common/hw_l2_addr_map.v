// =============================================================================
// hw_l2_addr_map.v : line address to bank, set and tag
// =============================================================================

module hw_l2_addr_map #(
    parameter NUM_BANKS     = 4,
    parameter SETS_PER_BANK = 1024,
    parameter ADDR_WIDTH    = 40,

    // Derived
    parameter LINE_W    = ADDR_WIDTH - 6,
    parameter BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0,
    parameter BANK_W    = (NUM_BANKS > 1) ? BANK_BITS : 1,
    parameter SET_W     = $clog2(SETS_PER_BANK),
    parameter TAG_W     = LINE_W - BANK_BITS - SET_W
) (
    input  wire [LINE_W-1:0] line,
    output wire [BANK_W-1:0] bank,
    output wire [ SET_W-1:0] set,
    output wire [ TAG_W-1:0] tag
);

  assign set = line[BANK_BITS+SET_W-1:BANK_BITS];
  assign tag = line[LINE_W-1:BANK_BITS+SET_W];

  // Bank field folded with the set bits
  generate
    if (BANK_BITS == 0) begin : g_one_bank
      assign bank = 1'b0;
    end else begin : g_banks
      reg     [BANK_W-1:0] fold;
      integer              j;

      always @* begin
        fold = line[BANK_W-1:0];
        for (j = 0; j < SET_W; j = j + 1) begin
          fold[j%BANK_W] = fold[j%BANK_W] ^ set[j];
        end
      end

      assign bank = fold;
    end
  endgenerate

endmodule
