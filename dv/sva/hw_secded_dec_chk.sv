// =============================================================================
// hw_secded_dec_chk.sv : assertions for the SECDED decoder
// =============================================================================

module hw_secded_dec_chk (
    input logic [71:0] codeword,
    input logic [63:0] data,
    input logic [ 7:0] syndrome,
    input logic        single_error,
    input logic        double_error
);

  always_comb begin
    if (!$isunknown(codeword)) begin
      a_flags_exclusive :
      assert final (!(single_error && double_error))
      else $error("hw_secded_dec: both error flags for %h", codeword);

      a_flags_match_syndrome :
      assert final ((syndrome != 8'h00) == (single_error || double_error))
      else $error("hw_secded_dec: flags disagree with syndrome %h", syndrome);

      // Hsiao columns have odd weight, so an even syndrome is never corrected.
      a_even_syndrome_uncorrected :
      assert final (!(^syndrome == 1'b0 && syndrome != 8'h00) || double_error)
      else $error("hw_secded_dec: even syndrome %h not flagged", syndrome);

      a_at_most_one_flip :
      assert final ($countones(data ^ codeword[63:0]) <= 1)
      else $error("hw_secded_dec: more than one data bit changed");

      a_flip_only_when_corrected :
      assert final (single_error || (data == codeword[63:0]))
      else $error("hw_secded_dec: data changed without a correction");
    end
  end

  // Coverage
  always_comb begin
    if (!$isunknown(codeword)) begin
      c_single : cover final (single_error);
      c_double : cover final (double_error);
      c_check_bit : cover final (single_error && (data == codeword[63:0]));
    end
  end

endmodule

bind hw_secded_dec hw_secded_dec_chk u_hw_secded_dec_chk (
    .codeword    (codeword),
    .data        (data),
    .syndrome    (syndrome),
    .single_error(single_error),
    .double_error(double_error)
);
