// =============================================================================
// hw_secded_enc_chk.sv : assertions for the SECDED encoder
// =============================================================================

module hw_secded_enc_chk (
    input logic [63:0] data,
    input logic [ 7:0] check
);

  // Every column has odd weight, so a clean codeword has even parity.
  always_comb begin
    if (!$isunknown(data)) begin
      a_codeword_even :
      assert final (^{check, data} == 1'b0)
      else $error("hw_secded_enc: odd codeword parity for data %h", data);
    end
  end

endmodule

bind hw_secded_enc hw_secded_enc_chk u_hw_secded_enc_chk (
    .data (data),
    .check(check)
);
