// =============================================================================
// tb_secded.sv : self-checking testbench for the SECDED codec
// =============================================================================

module tb_secded;

  localparam int RANDOM_WORDS = 400;
  localparam int EXHAUSTIVE_PAIR_WORDS = 4;
  localparam int SAMPLED_PAIRS = 24;
  localparam int CODE_BITS = 72;
  localparam int DATA_BITS = 64;
  localparam int WATCHDOG_CYCLES = 200000;

  logic        clk = 1'b0;
  int          cycle = 0;

  logic [63:0] enc_data = '0;
  logic [ 7:0] enc_check;
  logic [71:0] dec_codeword = '0;
  logic [63:0] dec_data;
  logic [ 7:0] dec_syndrome;
  logic        dec_single_error;
  logic        dec_double_error;

  int          passed = 0;
  int          failed = 0;
  int          single_cases = 0;
  int          double_cases = 0;

  // Reference columns, rebuilt from the code construction rule
  logic [ 7:0] column            [CODE_BITS];

  always #5 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_secded: watchdog expired at cycle %0d", cycle);
  end

  hw_secded_enc u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  hw_secded_dec u_dec (
      .codeword    (dec_codeword),
      .data        (dec_data),
      .syndrome    (dec_syndrome),
      .single_error(dec_single_error),
      .double_error(dec_double_error)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  function automatic void build_columns();
    int count = 0;
    for (int code = 0; code < 256; code++) begin
      if ($countones(code) == 3) column[count++] = 8'(code);
    end
    for (int shift = 0; shift < 8; shift++) begin
      column[count++] = 8'((16'h001F << shift) | (16'h001F >> (8 - shift)));
    end
    for (int check_bit = 0; check_bit < 8; check_bit++) column[count++] = 8'(1) << check_bit;
  endfunction

  function automatic logic [7:0] model_check(input logic [63:0] data);
    logic [7:0] check = '0;
    for (int i = 0; i < DATA_BITS; i++) if (data[i]) check ^= column[i];
    return check;
  endfunction

  function automatic logic [71:0] model_codeword(input logic [63:0] data);
    return {model_check(data), data};
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  task automatic expect_equal(input string what, input logic [71:0] actual,
                              input logic [71:0] expected);
    if (actual === expected) passed++;
    else begin
      failed++;
      $error("tb_secded: %s is %h, expected %h", what, actual, expected);
    end
  endtask

  task automatic check_encoder(input logic [63:0] data);
    @(negedge clk);
    enc_data = data;
    @(posedge clk);
    expect_equal("check bits", 72'(enc_check), 72'(model_check(data)));
  endtask

  task automatic check_decoder(input logic [71:0] codeword, input logic [63:0] data,
                               input logic [7:0] syndrome, input bit single_error,
                               input bit double_error, input bit data_checked);
    @(negedge clk);
    dec_codeword = codeword;
    @(posedge clk);
    expect_equal("syndrome", 72'(dec_syndrome), 72'(syndrome));
    expect_equal("flags", 72'({dec_single_error, dec_double_error}), 72'({single_error, double_error
                 }));
    if (data_checked) expect_equal("data", 72'(dec_data), 72'(data));
  endtask

  // Clean word, every single flip, and double flips over the given pairs
  task automatic check_word(input logic [63:0] data, input bit all_pairs);
    logic [71:0] codeword = model_codeword(data);

    check_encoder(data);
    check_decoder(codeword, data, 8'h00, 1'b0, 1'b0, 1'b1);

    // Every single flip is corrected
    for (int position = 0; position < CODE_BITS; position++) begin
      check_decoder(codeword ^ (72'(1) << position), data, column[position], 1'b1, 1'b0, 1'b1);
      single_cases++;
    end

    // Double flips are detected and left uncorrected
    if (all_pairs) begin
      for (int first = 0; first < CODE_BITS; first++) begin
        for (int second = first + 1; second < CODE_BITS; second++) begin
          check_decoder(codeword ^ (72'(1) << first) ^ (72'(1) << second), data,
                        column[first] ^ column[second], 1'b0, 1'b1, 1'b0);
          double_cases++;
        end
      end
    end else begin
      for (int sample = 0; sample < SAMPLED_PAIRS; sample ++) begin
        int first = $urandom % CODE_BITS;
        int second = (first + 1 + ($urandom % (CODE_BITS - 1))) % CODE_BITS;
        check_decoder(codeword ^ (72'(1) << first) ^ (72'(1) << second), data,
                      column[first] ^ column[second], 1'b0, 1'b1, 1'b0);
        double_cases++;
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    logic [63:0] data;

    build_columns();

    // Columns are distinct, nonzero and of odd weight
    for (int i = 0; i < CODE_BITS; i++) begin
      automatic bit good = ($countones(column[i]) % 2) == 1;
      for (int j = 0; j < i; j++) if (column[j] == column[i]) good = 1'b0;
      if (good) passed++;
      else begin
        failed++;
        $error("tb_secded: reference column %0d (%b) is not usable", i, column[i]);
      end
    end

    // Each data bit alone yields its own column
    for (int i = 0; i < DATA_BITS; i++) begin
      check_encoder(64'(1) << i);
      expect_equal("unit check bits", 72'(enc_check), 72'(column[i]));
    end

    // Every pair on corner words
    check_word(64'h0000_0000_0000_0000, 1'b1);
    check_word(64'hFFFF_FFFF_FFFF_FFFF, 1'b1);
    check_word(64'hAAAA_AAAA_AAAA_AAAA, 1'b1);
    for (int w = 3; w < EXHAUSTIVE_PAIR_WORDS; w++) check_word({$urandom, $urandom}, 1'b1);

    // Walking ones and zeros
    for (int i = 0; i < DATA_BITS; i++) begin
      check_word(64'(1) << i, 1'b0);
      check_word(~(64'(1) << i), 1'b0);
    end

    // Random words
    for (int w = 0; w < RANDOM_WORDS; w++) begin
      data = {$urandom, $urandom};
      check_word(data, 1'b0);
    end

    // Encoder feeding decoder directly
    for (int w = 0; w < 64; w++) begin
      data = {$urandom, $urandom};
      check_encoder(data);
      check_decoder({enc_check, data}, data, 8'h00, 1'b0, 1'b0, 1'b1);
    end

    $display("tb_secded: %0d single flips, %0d double flips", single_cases, double_cases);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_secded: %0d checks failed", failed);
    $finish;
  end

endmodule
