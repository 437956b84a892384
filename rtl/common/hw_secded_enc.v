// =============================================================================
// hw_secded_enc.v : SECDED (72,64) check bit encoder
// =============================================================================

module hw_secded_enc (
    input  wire [63:0] data,
    output wire [ 7:0] check
);

  `include "hw_secded_columns.vh"

  integer                          bit_index;
  reg     [SECDED_CHECK_WIDTH-1:0] parity;

  always @* begin
    parity = {SECDED_CHECK_WIDTH{1'b0}};
    for (bit_index = 0; bit_index < SECDED_DATA_WIDTH; bit_index = bit_index + 1) begin
      parity = parity ^ ({SECDED_CHECK_WIDTH{data[bit_index]}} &
                         SECDED_COLUMNS[SECDED_CHECK_WIDTH*bit_index+:SECDED_CHECK_WIDTH]);
    end
  end

  assign check = parity;

endmodule
