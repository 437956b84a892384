// =============================================================================
// hw_secded_dec.v : SECDED (72,64) decoder with single-bit correction
// =============================================================================

module hw_secded_dec (
    input  wire [71:0] codeword,
    output wire [63:0] data,
    output wire [ 7:0] syndrome,
    output wire        single_error,
    output wire        double_error
);

  `include "hw_secded_columns.vh"

  wire    [ SECDED_DATA_WIDTH-1:0] data_in;
  wire    [SECDED_CHECK_WIDTH-1:0] check_in;
  wire    [SECDED_CHECK_WIDTH-1:0] recomputed;
  wire                             check_error;
  reg     [ SECDED_DATA_WIDTH-1:0] flip;
  integer                          bit_index;

  // Codeword layout
  assign data_in  = codeword[SECDED_DATA_WIDTH-1:0];
  assign check_in = codeword[SECDED_DATA_WIDTH+:SECDED_CHECK_WIDTH];

  // Syndrome
  hw_secded_enc u_enc (
      .data (data_in),
      .check(recomputed)
  );

  assign syndrome = recomputed ^ check_in;

  // Data bit correction
  always @* begin
    for (bit_index = 0; bit_index < SECDED_DATA_WIDTH; bit_index = bit_index + 1) begin
      flip[bit_index] =
          (syndrome == SECDED_COLUMNS[SECDED_CHECK_WIDTH*bit_index+:SECDED_CHECK_WIDTH]);
    end
  end

  assign data = data_in ^ flip;

  // Error flags
  // A one-hot syndrome is a flipped check bit, so the data passes unchanged.
  // Any nonzero syndrome that matches no column is uncorrectable. That covers
  // every even-weight syndrome and the unused odd-weight codes that three or
  // more flips can produce.
  assign check_error = (syndrome != {SECDED_CHECK_WIDTH{1'b0}}) &&
      ((syndrome & (syndrome - 1'b1)) == {SECDED_CHECK_WIDTH{1'b0}});
  assign single_error = (|flip) || check_error;
  assign double_error = (syndrome != {SECDED_CHECK_WIDTH{1'b0}}) && !single_error;

endmodule
