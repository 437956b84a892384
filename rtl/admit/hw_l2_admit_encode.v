// =============================================================================
// hw_l2_admit_encode.v : one-hot to binary index encoder
// =============================================================================

module hw_l2_admit_encode #(
    parameter integer N       = 16,
    parameter integer INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  wire [      N-1:0] select,
    output reg  [INDEX_W-1:0] index
);

  // OR of the indices of the set bits, exact for a one-hot or empty select
  integer bit_index;
  always @* begin
    index = {INDEX_W{1'b0}};
    for (bit_index = 0; bit_index < N; bit_index = bit_index + 1) begin
      if (select[bit_index]) begin
        index = index | bit_index[INDEX_W-1:0];
      end
    end
  end

endmodule
