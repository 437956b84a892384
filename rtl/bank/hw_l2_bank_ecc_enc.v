// =============================================================================
// hw_l2_bank_ecc_enc.v : byte merge and SECDED encode of one row
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_bank_ecc_enc (
    input  wire [ `HW_L2_S_DATA_W-1:0] base_data,
    input  wire [ `HW_L2_POISON_W-1:0] base_poison,
    input  wire [ `HW_L2_S_DATA_W-1:0] new_data,
    input  wire [ `HW_L2_S_STRB_W-1:0] new_strb,
    output wire [`HW_L2_ECC_ROW_W-1:0] row
);

  localparam integer WORDS = `HW_L2_ECC_WORDS;
  localparam integer DATA_W = `HW_L2_ECC_DATA_W;
  localparam integer CHECK_W = `HW_L2_ECC_CHECK_W;
  localparam integer BYTES = DATA_W / 8;
  localparam integer CHECK_LSB = WORDS * DATA_W;

  // A poisoned word that the write does not cover keeps a check code that
  // decodes as a double-bit error, so the error is never silently cleared.
  localparam [CHECK_W-1:0] POISON_FLIP = 8'h03;

  genvar word;
  genvar byte_index;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      wire [ DATA_W-1:0] merged;
      wire [CHECK_W-1:0] check;
      wire               covered;

      for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin : g_byte
        assign merged[byte_index*8+:8] = new_strb[word*BYTES+byte_index] ?
            new_data[word*DATA_W+byte_index*8+:8] : base_data[word*DATA_W+byte_index*8+:8];
      end

      assign covered = &new_strb[word*BYTES+:BYTES];

      hw_secded_enc u_enc (
          .data (merged),
          .check(check)
      );

      assign row[word*DATA_W+:DATA_W] = merged;
      assign row[CHECK_LSB+word*CHECK_W+:CHECK_W] =
          (base_poison[word] && !covered) ? (check ^ POISON_FLIP) : check;
    end
  endgenerate

endmodule
