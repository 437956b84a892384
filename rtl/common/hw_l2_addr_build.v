// =============================================================================
// hw_l2_addr_build.v : bank, set and tag back to a line address
// =============================================================================

module hw_l2_addr_build #(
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
    input  wire [BANK_W-1:0] bank,
    input  wire [ SET_W-1:0] set,
    input  wire [ TAG_W-1:0] tag,
    output wire [LINE_W-1:0] line
);

  generate
    if (BANK_BITS == 0) begin : g_one_bank
      // A one-bank build has no bank field to rebuild
      wire unused_bank = bank[0];

      assign line = {tag, set};
    end else begin : g_banks
      reg     [BANK_W-1:0] field;
      integer              j;

      // Undo the fold of the bank field
      always @* begin
        field = bank;
        for (j = 0; j < SET_W; j = j + 1) begin
          field[j%BANK_W] = field[j%BANK_W] ^ set[j];
        end
      end

      assign line = {tag, set, field};
    end
  endgenerate

endmodule
