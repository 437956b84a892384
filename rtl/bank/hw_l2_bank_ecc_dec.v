// =============================================================================
// hw_l2_bank_ecc_dec.v : SECDED check and correction of one row
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_bank_ecc_dec (
    input  wire [`HW_L2_ECC_ROW_W-1:0] row,
    output wire [ `HW_L2_S_DATA_W-1:0] data,
    output wire [ `HW_L2_POISON_W-1:0] poison,
    output wire                        corrected,
    output wire                        uncorrectable
);

  localparam integer WORDS = `HW_L2_ECC_WORDS;
  localparam integer DATA_W = `HW_L2_ECC_DATA_W;
  localparam integer CHECK_W = `HW_L2_ECC_CHECK_W;
  localparam integer CHECK_LSB = WORDS * DATA_W;

  wire [WORDS-1:0] single_error;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      wire [CHECK_W-1:0] syndrome;

      hw_secded_dec u_dec (
          .codeword    ({row[CHECK_LSB+word*CHECK_W+:CHECK_W], row[word*DATA_W+:DATA_W]}),
          .data        (data[word*DATA_W+:DATA_W]),
          .syndrome    (syndrome),
          .single_error(single_error[word]),
          .double_error(poison[word])
      );

      wire unused_syndrome = ^syndrome;
    end
  endgenerate

  assign uncorrectable = |poison;
  assign corrected     = (|single_error) && !uncorrectable;

endmodule
