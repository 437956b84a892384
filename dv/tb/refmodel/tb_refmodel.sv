// =============================================================================
// tb_refmodel.sv : scripted verdict checks of the reference model
// =============================================================================

module tb_refmodel;

  import hw_l2_ddr_pkg::*;
  import hw_l2_ref_pkg::*;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;
  localparam bit ACCEPT = 1'b1;
  localparam bit REJECT = 1'b0;

  int unsigned checks;
  int unsigned failures;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic void expect_verdict(input bit got, input bit want, input string what);
    if (got == want) begin
      checks++;
    end else begin
      failures++;
      $error("tb_refmodel: %s: model %s, expected %s", what, got ? "accepted" : "rejected",
             want ? "accept" : "reject");
    end
  endfunction

  function automatic void expect_true(input bit condition, input string what);
    if (condition) checks++;
    else begin
      failures++;
      $error("tb_refmodel: %s", what);
    end
  endfunction

  function automatic logic [REF_ADDR_W-1:0] addr_of(input logic [REF_LINE_W-1:0] line);
    return {line, 6'b0};
  endfunction

  // Every byte differs between two seeds that differ in their low byte
  function automatic line_data_t pattern(input logic [31:0] seed);
    line_data_t data;
    for (int k = 0; k < 64; k++) data[k*8+:8] = seed[7:0] ^ seed[15:8] ^ seed[31:24] ^ 8'(k * 3);
    return data;
  endfunction

  // Partition 0, one 64-byte beat, INCR
  function automatic bit ar(hw_l2_ref_model m, input logic [7:0] id,
                            input logic [REF_LINE_W-1:0] line, input longint unsigned now);
    return m.accept_read(id, addr_of(line), 8'd0, 3'd6, 2'b01, 8'd0, now);
  endfunction

  function automatic bit aw(hw_l2_ref_model m, input logic [7:0] id,
                            input logic [REF_LINE_W-1:0] line, input longint unsigned now);
    return m.accept_write(id, addr_of(line), 8'd0, 3'd6, 2'b01, 8'd0, now);
  endfunction

  function automatic bit r(hw_l2_ref_model m, input logic [7:0] id, input line_data_t data,
                           input longint unsigned now);
    return m.read_beat(id, data, OKAY, 1'b1, now);
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================
  localparam logic [REF_LINE_W-1:0] LINE = 34'h0_1234_5678;
  localparam logic [REF_LINE_W-1:0] OTHER = 34'h3_ffff_fff0;
  localparam logic [REF_LINE_W-1:0] THIRD = 34'h0_0000_0042;

  task automatic case_sequential();
    hw_l2_ref_model m;
    line_data_t a;
    m = new(64, 16);
    a = pattern(32'ha5a5_0001);
    expect_verdict(aw(m, 1, LINE, 1), ACCEPT, "sequential: AW");
    expect_verdict(m.write_data(a, '1, 1), ACCEPT, "sequential: W");
    expect_verdict(m.write_response(1, OKAY), ACCEPT, "sequential: B");
    expect_verdict(ar(m, 2, LINE, 6), ACCEPT, "sequential: AR after B");
    expect_verdict(r(m, 2, a, 9), ACCEPT, "sequential: read sees the write");
    expect_verdict(ar(m, 2, LINE, 10), ACCEPT, "sequential: second AR");
    expect_verdict(r(m, 2, default_line(64'(LINE)), 12), REJECT,
                   "sequential: stale data after the write's B");
    expect_true(m.outstanding() == 0, "sequential: requests left");
  endtask

  task automatic case_unwritten();
    hw_l2_ref_model m;
    line_data_t wrong;
    m = new(64, 16);
    wrong = default_line(64'(OTHER));
    wrong[7:0] = ~wrong[7:0];
    expect_verdict(ar(m, 3, OTHER, 1), ACCEPT, "unwritten: AR");
    expect_verdict(r(m, 3, default_line(64'(OTHER)), 3), ACCEPT, "unwritten: memory content");
    expect_verdict(ar(m, 3, OTHER, 4), ACCEPT, "unwritten: AR");
    expect_verdict(r(m, 3, wrong, 6), REJECT, "unwritten: one byte wrong");
  endtask

  task automatic case_preload();
    hw_l2_ref_model m;
    m = new(64, 16);
    m.preload(THIRD, pattern(32'h7777_0000));
    void'(ar(m, 3, THIRD, 1));
    expect_verdict(r(m, 3, pattern(32'h7777_0000), 3), ACCEPT, "preload: preloaded content");
    void'(ar(m, 3, THIRD, 4));
    expect_verdict(r(m, 3, default_line(64'(THIRD)), 6), REJECT, "preload: default content");
  endtask

  // Read and write outstanding together: old or new value
  task automatic case_overlap_read_old();
    hw_l2_ref_model m;
    line_data_t a;
    m = new(64, 16);
    a = pattern(32'h0000_00a1);
    void'(aw(m, 1, LINE, 1));
    void'(m.write_data(a, '1, 1));
    void'(ar(m, 2, LINE, 2));
    expect_verdict(r(m, 2, default_line(64'(LINE)), 5), ACCEPT, "overlap: read sees the old value");
    expect_verdict(m.write_response(1, OKAY), ACCEPT, "overlap: B");
    void'(ar(m, 2, LINE, 8));
    expect_verdict(r(m, 2, a, 10), ACCEPT, "overlap: later read sees the write");
  endtask

  task automatic case_overlap_read_new();
    hw_l2_ref_model m;
    line_data_t a;
    line_data_t b;
    m = new(64, 16);
    a = pattern(32'h0000_00a2);
    b = pattern(32'h0000_00b2);
    void'(aw(m, 1, LINE, 1));
    void'(m.write_data(a, '1, 1));
    void'(ar(m, 2, LINE, 2));
    expect_verdict(r(m, 2, a, 5), ACCEPT, "overlap: read sees the new value before the B");
    // The write took effect before that response, so a read accepted after
    // it must see the write although the B is still to come
    void'(ar(m, 3, LINE, 6));
    expect_verdict(r(m, 3, default_line(64'(LINE)), 7), REJECT,
                   "overlap: later read goes back to the old value");
    void'(ar(m, 3, LINE, 8));
    expect_verdict(r(m, 3, a, 9), ACCEPT, "overlap: later read sees the new value");
    expect_verdict(r(m, 2, b, 10), REJECT, "overlap: R with nothing outstanding on its ID");
    expect_verdict(m.write_response(1, OKAY), ACCEPT, "overlap: B");
  endtask

  // Two reads overlapping one write may see different values
  task automatic case_overlap_two_reads();
    hw_l2_ref_model m;
    line_data_t a;
    m = new(64, 16);
    a = pattern(32'h0000_00a3);
    void'(aw(m, 1, LINE, 1));
    void'(ar(m, 2, LINE, 2));
    void'(ar(m, 3, LINE, 3));
    void'(m.write_data(a, '1, 1));
    expect_verdict(r(m, 2, a, 6), ACCEPT, "two reads: first sees the new value");
    expect_verdict(r(m, 3, default_line(64'(LINE)), 7), ACCEPT,
                   "two reads: second, accepted before the write took effect, sees the old");
    expect_verdict(m.write_response(1, OKAY), ACCEPT, "two reads: B");
  endtask

  // A write without data cannot have taken effect
  task automatic case_write_without_data();
    hw_l2_ref_model m;
    line_data_t a;
    m = new(64, 16);
    a = pattern(32'h0000_00a4);
    void'(aw(m, 1, LINE, 1));
    void'(ar(m, 2, LINE, 2));
    expect_verdict(r(m, 2, a, 3), REJECT, "no data: read sees data not yet written");
    expect_verdict(m.write_response(1, OKAY), REJECT, "no data: B before W");
  endtask

  // Two full-line writes with different IDs: either order, then fixed
  task automatic case_two_writes();
    hw_l2_ref_model m;
    line_data_t a;
    line_data_t b;
    line_data_t mixed;
    m = new(64, 16);
    a = pattern(32'h0000_00a5);
    b = pattern(32'h0000_00b5);
    void'(aw(m, 1, LINE, 1));
    void'(m.write_data(a, '1, 1));
    void'(aw(m, 2, LINE, 2));
    void'(m.write_data(b, '1, 1));
    expect_verdict(m.write_response(1, OKAY), ACCEPT, "two writes: first B");
    expect_verdict(m.write_response(2, OKAY), ACCEPT, "two writes: second B");
    void'(ar(m, 5, LINE, 10));
    expect_verdict(r(m, 5, a, 12), ACCEPT, "two writes: either may land last");
    void'(ar(m, 5, LINE, 13));
    expect_verdict(r(m, 5, b, 15), REJECT, "two writes: order changes after it was seen");
    void'(ar(m, 5, LINE, 16));
    expect_verdict(r(m, 5, a, 18), ACCEPT, "two writes: order kept");
    // Atomic lines: half of one and half of the other is never seen
    mixed = {b[511:256], a[255:0]};
    void'(ar(m, 5, LINE, 19));
    expect_verdict(r(m, 5, mixed, 20), REJECT, "two writes: torn line");
  endtask

  task automatic case_two_writes_torn();
    hw_l2_ref_model m;
    line_data_t a;
    line_data_t b;
    m = new(64, 16);
    a = pattern(32'h0000_00a6);
    b = pattern(32'h0000_00b6);
    void'(aw(m, 1, LINE, 1));
    void'(m.write_data(a, '1, 1));
    void'(aw(m, 2, LINE, 2));
    void'(m.write_data(b, '1, 1));
    void'(m.write_response(2, OKAY));
    void'(m.write_response(1, OKAY));
    void'(ar(m, 5, LINE, 10));
    expect_verdict(r(m, 5, {a[511:256], b[255:0]}, 12), REJECT, "torn: half and half");
    void'(ar(m, 5, LINE, 13));
    expect_verdict(r(m, 5, b, 15), ACCEPT, "torn: either may land last");
  endtask

  // Disjoint strobes: both writes land, in either order
  task automatic case_partial_writes();
    hw_l2_ref_model m;
    line_data_t a;
    line_data_t b;
    line_data_t old;
    m   = new(64, 16);
    a   = pattern(32'h0000_00a7);
    b   = pattern(32'h0000_00b7);
    old = default_line(64'(LINE));
    void'(aw(m, 1, LINE, 1));
    void'(m.write_data(a, {{32{1'b0}}, {32{1'b1}}}, 1));
    void'(aw(m, 2, LINE, 2));
    void'(m.write_data(b, {{32{1'b1}}, {32{1'b0}}}, 1));
    void'(m.write_response(1, OKAY));
    void'(m.write_response(2, OKAY));
    void'(ar(m, 5, LINE, 10));
    expect_verdict(r(m, 5, {old[511:256], a[255:0]}, 12), REJECT, "partial: second write lost");
    void'(ar(m, 5, LINE, 13));
    expect_verdict(r(m, 5, {b[511:256], a[255:0]}, 15), ACCEPT, "partial: both writes merged");
  endtask

  // Overlapping strobes on one byte: either writer's byte
  task automatic case_partial_overlap();
    hw_l2_ref_model m;
    line_data_t a;
    line_data_t b;
    line_data_t expected;
    m = new(64, 16);
    a = pattern(32'h0000_00a8);
    b = pattern(32'h0000_00b8);
    void'(aw(m, 1, LINE, 1));
    void'(m.write_data(a, 64'h3, 1));
    void'(aw(m, 2, LINE, 2));
    void'(m.write_data(b, 64'h6, 1));
    void'(m.write_response(1, OKAY));
    void'(m.write_response(2, OKAY));
    // Bytes 0 from a, 2 from b, byte 1 from whichever came last
    expected = default_line(64'(LINE));
    expected[7:0] = a[7:0];
    expected[23:16] = b[23:16];
    expected[15:8] = a[15:8];
    void'(ar(m, 5, LINE, 10));
    expect_verdict(r(m, 5, expected, 12), ACCEPT, "partial overlap: a last on byte 1");
    expected[15:8] = b[15:8];
    void'(ar(m, 5, LINE, 13));
    expect_verdict(r(m, 5, expected, 15), REJECT,
                   "partial overlap: b last on byte 1 after a last was seen");
  endtask

  // Same ID, same line: acceptance order
  task automatic case_same_id_writes();
    hw_l2_ref_model m;
    line_data_t a;
    line_data_t b;
    m = new(64, 16);
    a = pattern(32'h0000_00a9);
    b = pattern(32'h0000_00b9);
    void'(aw(m, 1, LINE, 1));
    void'(m.write_data(a, '1, 1));
    void'(aw(m, 1, LINE, 2));
    void'(m.write_data(b, '1, 1));
    void'(ar(m, 4, LINE, 3));
    expect_verdict(r(m, 4, b, 4), ACCEPT, "same ID: read during both sees the second");
    void'(m.write_response(1, OKAY));
    void'(m.write_response(1, OKAY));
    void'(ar(m, 4, LINE, 10));
    expect_verdict(r(m, 4, a, 12), REJECT, "same ID: first write after the second");
    void'(ar(m, 4, LINE, 13));
    expect_verdict(r(m, 4, b, 15), ACCEPT, "same ID: second write last");
  endtask

  // Same ID, same line, read overlapping both: never the first alone after
  // the second has been seen
  task automatic case_same_id_order_seen();
    hw_l2_ref_model m;
    line_data_t a;
    line_data_t b;
    m = new(64, 16);
    a = pattern(32'h0000_00aa);
    b = pattern(32'h0000_00ba);
    void'(aw(m, 1, LINE, 1));
    void'(m.write_data(a, '1, 1));
    void'(aw(m, 1, LINE, 2));
    void'(m.write_data(b, '1, 1));
    void'(ar(m, 4, LINE, 3));
    expect_verdict(r(m, 4, default_line(64'(LINE)), 4), ACCEPT, "same ID order: old value");
    void'(ar(m, 4, LINE, 5));
    expect_verdict(r(m, 4, a, 6), ACCEPT, "same ID order: first write");
    void'(ar(m, 4, LINE, 7));
    expect_verdict(r(m, 4, b, 8), ACCEPT, "same ID order: second write");
    void'(ar(m, 4, LINE, 9));
    expect_verdict(r(m, 4, a, 10), REJECT, "same ID order: back to the first write");
  endtask

  // Per-ID response order across lines
  task automatic case_id_order();
    hw_l2_ref_model m;
    m = new(64, 16);
    void'(ar(m, 7, LINE, 1));
    void'(ar(m, 7, OTHER, 2));
    expect_verdict(r(m, 7, default_line(64'(OTHER)), 3), REJECT,
                   "ID order: second read answered first");
    m = new(64, 16);
    void'(ar(m, 7, LINE, 1));
    void'(ar(m, 8, OTHER, 2));
    expect_verdict(r(m, 8, default_line(64'(OTHER)), 3), ACCEPT,
                   "ID order: other ID answered first");
    expect_verdict(r(m, 7, default_line(64'(LINE)), 4), ACCEPT, "ID order: first ID");
    expect_verdict(m.write_response(9, OKAY), REJECT, "ID order: B with nothing outstanding");
  endtask

  // Protocol errors answered with SLVERR, never reaching memory
  task automatic case_protocol_errors();
    hw_l2_ref_model m;
    line_data_t a;
    m = new(8, 16);
    a = pattern(32'h0000_00ab);
    expect_verdict(m.accept_read(1, addr_of(LINE), 8'd3, 3'd6, 2'b01, 8'd0, 1), ACCEPT,
                   "protocol: AR with AxLEN 3");
    for (int beat = 0; beat < 4; beat++)
      expect_verdict(m.read_beat(1, '0, SLVERR, beat == 3, 64'(2 + beat)), ACCEPT, $sformatf(
                     "protocol: SLVERR beat %0d of 4", beat));
    void'(m.accept_read(1, addr_of(LINE), 8'd1, 3'd6, 2'b01, 8'd0, 10));
    expect_verdict(m.read_beat(1, '0, SLVERR, 1'b1, 11), REJECT, "protocol: RLAST on beat 1 of 2");
    expect_verdict(m.read_beat(1, '0, SLVERR, 1'b1, 12), ACCEPT, "protocol: RLAST on beat 2");
    void'(m.accept_read(2, addr_of(LINE), 8'd0, 3'd5, 2'b01, 8'd0, 13));
    expect_verdict(m.read_beat(2, default_line(64'(LINE)), OKAY, 1'b1, 14), REJECT,
                   "protocol: AxSIZE 32 bytes answered OKAY");
    void'(m.accept_read(2, addr_of(LINE), 8'd0, 3'd6, 2'b00, 8'd0, 15));
    expect_verdict(m.read_beat(2, '0, SLVERR, 1'b1, 16), ACCEPT, "protocol: FIXED burst");
    void'(m.accept_read(2, addr_of(LINE), 8'd0, 3'd6, 2'b01, 8'd8, 17));
    expect_verdict(m.read_beat(2, '0, SLVERR, 1'b1, 18), ACCEPT,
                   "protocol: partition at NUM_PARTITIONS");
    void'(m.accept_read(2, addr_of(LINE), 8'd0, 3'd6, 2'b01, 8'd7 | 8'hc0, 19));
    expect_verdict(m.read_beat(2, default_line(64'(LINE)), OKAY, 1'b1, 20), ACCEPT,
                   "protocol: last partition, group 3");
    void'(m.accept_read(2, addr_of(LINE), 8'd0, 3'd6, 2'b10, 8'd0, 21));
    expect_verdict(m.read_beat(2, default_line(64'(LINE)), OKAY, 1'b1, 22), ACCEPT,
                   "protocol: WRAP burst of one beat is served");

    // A two-beat write is refused and leaves memory alone
    void'(m.accept_write(3, addr_of(LINE), 8'd1, 3'd6, 2'b01, 8'd0, 23));
    void'(m.write_data(a, '1, 0));
    void'(m.write_data(a, '1, 1));
    expect_verdict(m.write_response(3, SLVERR), ACCEPT, "protocol: write with AxLEN 1");
    void'(ar(m, 4, LINE, 30));
    expect_verdict(r(m, 4, a, 31), REJECT, "protocol: refused write reached memory");
    void'(ar(m, 4, LINE, 32));
    expect_verdict(r(m, 4, default_line(64'(LINE)), 33), ACCEPT, "protocol: memory unchanged");
    void'(m.accept_write(3, addr_of(LINE), 8'd0, 3'd6, 2'b01, 8'd9, 34));
    void'(m.write_data(a, '1, 1));
    expect_verdict(m.write_response(3, OKAY), REJECT, "protocol: refused write answered OKAY");
    void'(aw(m, 3, LINE, 40));
    void'(m.write_data(a, '1, 1));
    expect_verdict(m.write_response(3, SLVERR), REJECT, "protocol: good write answered SLVERR");
    // WLAST is not checked by the block, and AxLEN + 1 beats make the write
    void'(aw(m, 3, LINE, 41));
    expect_verdict(m.write_data(a, '1, 0), ACCEPT, "protocol: WLAST low on a one-beat write");
    expect_verdict(m.write_response(3, OKAY), ACCEPT, "protocol: B of that write");
    void'(ar(m, 4, LINE, 42));
    expect_verdict(r(m, 4, a, 43), ACCEPT, "protocol: that write performed");

    // Reserved burst type, and zero data in error beats
    void'(m.accept_read(2, addr_of(LINE), 8'd0, 3'd6, 2'b11, 8'd0, 44));
    expect_verdict(m.read_beat(2, a, OKAY, 1'b1, 45), REJECT, "protocol: reserved burst served");
    void'(m.accept_read(2, addr_of(LINE), 8'd0, 3'd6, 2'b11, 8'd0, 46));
    expect_verdict(m.read_beat(2, '0, SLVERR, 1'b1, 47), ACCEPT,
                   "protocol: reserved burst refused");
    void'(m.accept_read(2, addr_of(LINE), 8'd1, 3'd6, 2'b01, 8'd0, 48));
    expect_verdict(m.read_beat(2, 512'h1, SLVERR, 1'b0, 49), REJECT,
                   "protocol: error beat with nonzero data");
    expect_verdict(m.read_beat(2, '0, SLVERR, 1'b1, 50), ACCEPT, "protocol: second error beat");

    // Beats of a multi-beat error response are consecutive
    void'(m.accept_read(5, addr_of(LINE), 8'd1, 3'd6, 2'b01, 8'd0, 51));
    void'(ar(m, 6, OTHER, 52));
    expect_verdict(m.read_beat(5, '0, SLVERR, 1'b0, 53), ACCEPT, "protocol: first of two beats");
    expect_verdict(r(m, 6, default_line(64'(OTHER)), 54), REJECT,
                   "protocol: other ID inside a multi-beat response");
    expect_verdict(m.read_beat(5, '0, SLVERR, 1'b1, 55), ACCEPT, "protocol: second of two beats");
  endtask

  // Memory read errors pass to the reads of the failed line
  task automatic case_memory_errors();
    hw_l2_ref_model m;
    line_data_t mixed;
    m = new(64, 16);
    void'(ar(m, 1, LINE, 100));
    m.note_memory_read_error(LINE, SLVERR, 150);
    expect_verdict(m.read_beat(1, '0, SLVERR, 1'b1, 160), ACCEPT, "memory error: passed on");
    void'(ar(m, 1, OTHER, 170));
    expect_verdict(m.read_beat(1, '0, SLVERR, 1'b1, 175), REJECT,
                   "memory error: other line answered SLVERR");
    void'(ar(m, 1, LINE, 180));
    expect_verdict(m.read_beat(1, '0, DECERR, 1'b1, 185), REJECT,
                   "memory error: code changed on the way");
    void'(ar(m, 1, LINE, 190));
    expect_verdict(m.read_beat(1, default_line(64'(LINE)), OKAY, 1'b1, 195), ACCEPT,
                   "memory error: a later hit is fine");
    void'(ar(m, 1, LINE, 2000));
    expect_verdict(m.read_beat(1, '0, SLVERR, 1'b1, 2010), REJECT,
                   "memory error: stale error long before the read");
    // A write-back lost by memory leaves the line unknown
    void'(aw(m, 2, THIRD, 2100));
    void'(m.write_data(pattern(32'h0000_00ac), '1, 1));
    void'(m.write_response(2, OKAY));
    // Memory lost bytes 0 to 31 of that write-back
    m.note_memory_write_error(THIRD, {{32{1'b0}}, {32{1'b1}}});
    mixed = pattern(32'h0000_00ac);
    mixed[255:0] = ~mixed[255:0];
    void'(ar(m, 1, THIRD, 2200));
    expect_verdict(r(m, 1, mixed, 2210), ACCEPT, "memory error: lost bytes of a failed write-back");
    void'(ar(m, 1, THIRD, 2220));
    expect_verdict(r(m, 1, default_line(64'(THIRD)), 2230), REJECT,
                   "memory error: bytes the failed write-back did not carry");
  endtask

  // W ahead of its AW, and an unaligned read
  task automatic case_early_data_unaligned();
    hw_l2_ref_model m;
    line_data_t a;
    line_data_t seen;
    m = new(64, 16);
    a = pattern(32'h0000_00ad);
    expect_verdict(m.write_data(a, '1, 1), ACCEPT, "early W");
    void'(aw(m, 1, LINE, 2));
    expect_verdict(m.write_response(1, OKAY), ACCEPT, "early W: B");
    // Address bits 5:0 are ignored and the whole line returns
    seen = a;
    seen[255:0] = '0;
    void'(m.accept_read(2, addr_of(LINE) + 32, 8'd0, 3'd6, 2'b01, 8'd0, 5));
    expect_verdict(r(m, 2, seen, 6), REJECT, "unaligned: low half missing");
    void'(m.accept_read(2, addr_of(LINE) + 32, 8'd0, 3'd6, 2'b01, 8'd0, 7));
    expect_verdict(r(m, 2, a, 8), ACCEPT, "unaligned: whole line");
  endtask

  // Read after one write's B, overlapping another write
  task automatic case_after_b_overlap();
    hw_l2_ref_model m;
    line_data_t a;
    line_data_t b;
    m = new(64, 16);
    a = pattern(32'h0000_00ae);
    b = pattern(32'h0000_00be);
    void'(aw(m, 1, LINE, 1));
    void'(m.write_data(a, '1, 1));
    void'(m.write_response(1, OKAY));
    void'(aw(m, 2, LINE, 5));
    void'(m.write_data(b, '1, 1));
    void'(ar(m, 3, LINE, 6));
    void'(ar(m, 4, LINE, 7));
    void'(ar(m, 5, LINE, 8));
    expect_verdict(r(m, 3, a, 9), ACCEPT, "after B: first write");
    expect_verdict(r(m, 4, b, 10), ACCEPT, "after B: second write");
    expect_verdict(r(m, 5, default_line(64'(LINE)), 11), REJECT, "after B: value before both");
    void'(m.write_response(2, OKAY));
  endtask

  // Reset of the block: written lines become unknown, others are not
  task automatic case_block_reset();
    hw_l2_ref_model m;
    line_data_t wrong;
    m = new(64, 16);
    void'(aw(m, 1, LINE, 1));
    void'(m.write_data(pattern(32'h0000_00af), '1, 1));
    void'(ar(m, 2, OTHER, 2));
    m.block_reset();
    expect_true(m.outstanding() == 0, "reset: requests dropped");
    void'(ar(m, 2, LINE, 10));
    expect_verdict(r(m, 2, pattern(32'h1234_5678), 11), ACCEPT, "reset: written line unknown");
    wrong = default_line(64'(OTHER));
    wrong[0] = ~wrong[0];
    void'(ar(m, 2, OTHER, 12));
    expect_verdict(r(m, 2, wrong, 13), REJECT, "reset: untouched line still checked");
  endtask

  // A deep overlap stays within the model's limits
  task automatic case_deep_overlap();
    hw_l2_ref_model m;
    bit ok;
    m  = new(64, 16);
    ok = 1;
    for (int i = 0; i < 6; i++) begin
      ok &= aw(m, 8'(i), LINE, 64'(1 + i));
      ok &= m.write_data(pattern(32'h100 + i), 64'h1 << i | 64'h8000_0000_0000_0000, 1);
    end
    for (int i = 0; i < 4; i++) ok &= ar(m, 8'(10 + i), LINE, 64'(10 + i));
    if (!ok) $display("tb_refmodel: %s", m.last_message);
    expect_true(ok, "deep overlap: six writes and four reads in flight");
    for (int i = 0; i < 6; i++) ok &= m.write_response(8'(i), OKAY);
    expect_true(ok, "deep overlap: every B");
    for (int i = 0; i < 3; i++)
      void'(m.read_beat(8'(10 + i), default_line(64'(LINE)), OKAY, 1, 30));
    expect_true(m.violations == 0, "deep overlap: reads of the old value");
    expect_verdict(m.read_beat(8'd13, pattern(32'h999), OKAY, 1, 31), REJECT,
                   "deep overlap: value never written");
    $display("tb_refmodel: deep overlap merged serializations %0d times, loosened %0d times",
             m.merges(), m.loosenings());
  endtask

  // Seventeen writes in flight turn the line loose. Each read is then held
  // to a whole-line order of the writes, and a write accepted while loose
  // whose B came first must be seen.
  task automatic case_loose_bounded();
    hw_l2_ref_model m;
    line_data_t     torn;
    bit             ok;
    m  = new(64, 16);
    ok = 1;
    for (int i = 0; i < 17; i++) begin
      ok &= aw(m, 8'(i), LINE, 64'(1 + i));
      ok &= m.write_data(pattern(32'h300 + i), '1, 1);
    end
    expect_true(ok && m.loosenings() != 0, "loose: seventeen writes turn the line loose");
    void'(ar(m, 8'd40, LINE, 30));
    expect_verdict(r(m, 8'd40, pattern(32'h305), 31), ACCEPT, "loose: one write whole");
    torn = {pattern(32'h305) [511:256], pattern(32'h306) [255:0]};
    void'(ar(m, 8'd41, LINE, 32));
    expect_verdict(r(m, 8'd41, torn, 33), REJECT, "loose: halves of two writes");
    void'(ar(m, 8'd42, LINE, 34));
    expect_verdict(r(m, 8'd42, pattern(32'h777), 35), REJECT, "loose: value never written");

    // Write 16 was accepted loose and its B precedes the read
    void'(m.write_response(8'd16, OKAY));
    void'(ar(m, 8'd43, LINE, 36));
    expect_verdict(r(m, 8'd43, default_line(64'(LINE)), 37), REJECT,
                   "loose: old value after the B of a write accepted loose");
    void'(ar(m, 8'd44, LINE, 38));
    expect_verdict(r(m, 8'd44, pattern(32'h310), 39), ACCEPT,
                   "loose: the completed write seen whole");

    // Every write done, the line is exact again and ends with one write whole
    for (int i = 0; i < 16; i++) void'(m.write_response(8'(i), OKAY));
    void'(ar(m, 8'd45, LINE, 40));
    expect_verdict(r(m, 8'd45, pattern(32'h777), 41), REJECT, "loose ended: value never written");
    void'(ar(m, 8'd46, LINE, 42));
    expect_verdict(r(m, 8'd46, pattern(32'h30c), 43), ACCEPT, "loose ended: one write whole");
    void'(ar(m, 8'd47, LINE, 44));
    expect_verdict(r(m, 8'd47, pattern(32'h30d), 45), REJECT,
                   "loose ended: a second read agrees with the first");
    expect_true(m.violations == 5, $sformatf("loose: %0d violations, expected 5", m.violations));
  endtask

  // Many reads across six writes: serializations are merged, values still
  // checked
  task automatic case_merge();
    hw_l2_ref_model m;
    bit ok;
    m  = new(64, 16);
    ok = 1;
    for (int i = 0; i < 6; i++) begin
      ok &= aw(m, 8'(1 + i), LINE, 64'(1 + i));
      ok &= m.write_data(pattern(32'h200 + i), '1, 1);
      for (int k = 0; k < 2; k++) ok &= ar(m, 8'(20 + 2 * i + k), LINE, 64'(10 + 2 * i + k));
    end
    expect_true(ok, "merge: six writes and twelve reads in flight");
    for (int i = 0; i < 6; i++) begin
      expect_verdict(r(m, 8'(20 + 2 * i), pattern(32'h200 + i), 40), ACCEPT,
                     "merge: read sees a write of its period");
      expect_verdict(r(m, 8'(21 + 2 * i), pattern(32'h333), 41), REJECT,
                     "merge: read sees a value never written");
    end
    $display("tb_refmodel: merge case merged %0d times, loosened %0d times", m.merges(),
             m.loosenings());
    expect_true(m.merges() != 0 && m.loosenings() == 0, "merge: merged, not loosened");
  endtask

  // ===========================================================================
  // Bus level through the scoreboard
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic         awvalid;
  logic [  7:0] awid;
  logic [ 39:0] awaddr;
  logic         wvalid;
  logic [511:0] wdata;
  logic         bvalid;
  logic [  7:0] bid;
  logic         arvalid;
  logic [  7:0] arid;
  logic [ 39:0] araddr;
  logic         rvalid;
  logic [  7:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         marvalid;
  logic [  5:0] marid;
  logic [ 39:0] maraddr;
  logic         mrvalid;
  logic [  5:0] mrid;
  logic [  1:0] mrresp;

  hw_l2_scoreboard #(
      .NUM_PARTITIONS(64),
      .MAX_REPORTS   (0)
  ) u_scoreboard (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(1'b1),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (8'd0),
      .s_axi_awsize (3'd6),
      .s_axi_awburst(2'b01),
      .s_axi_awuser (8'd5),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (1'b1),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  ({64{1'b1}}),
      .s_axi_wlast  (1'b1),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (1'b1),
      .s_axi_bid    (bid),
      .s_axi_bresp  (2'b00),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(1'b1),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (8'd0),
      .s_axi_arsize (3'd6),
      .s_axi_arburst(2'b01),
      .s_axi_aruser (8'd5),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (1'b1),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (1'b1),
      .m_axi_awvalid(1'b0),
      .m_axi_awready(1'b1),
      .m_axi_awid   (6'd0),
      .m_axi_awaddr (40'd0),
      .m_axi_wvalid (1'b0),
      .m_axi_wready (1'b1),
      .m_axi_wstrb  (32'd0),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (1'b1),
      .m_axi_bid    (6'd0),
      .m_axi_bresp  (2'b00),
      .m_axi_arvalid(marvalid),
      .m_axi_arready(1'b1),
      .m_axi_arid   (marid),
      .m_axi_araddr (maraddr),
      .m_axi_rvalid (mrvalid),
      .m_axi_rready (1'b1),
      .m_axi_rid    (mrid),
      .m_axi_rresp  (mrresp),
      .m_axi_rlast  (1'b1)
  );

  task automatic bus_idle();
    awvalid  <= 0;
    wvalid   <= 0;
    bvalid   <= 0;
    arvalid  <= 0;
    rvalid   <= 0;
    marvalid <= 0;
    mrvalid  <= 0;
  endtask

  task automatic bus_cycle();
    @(posedge clk);
    bus_idle();
  endtask

  task automatic bus_case();
    line_data_t a;
    a = pattern(32'h0000_0bad);
    bus_idle();
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Write, B, then a read that sees it
    awvalid <= 1;
    awid <= 8'h11;
    awaddr <= addr_of(LINE);
    wvalid <= 1;
    wdata <= a;
    bus_cycle();
    bvalid <= 1;
    bid <= 8'h11;
    bus_cycle();
    arvalid <= 1;
    arid <= 8'h22;
    araddr <= addr_of(LINE);
    bus_cycle();
    rvalid <= 1;
    rid <= 8'h22;
    rdata <= a;
    rresp <= OKAY;
    bus_cycle();
    @(negedge clk);
    expect_true(u_scoreboard.violations() == 0, "bus: write then read accepted");

    // A stale read after the B is counted
    arvalid <= 1;
    arid <= 8'h22;
    araddr <= addr_of(LINE);
    bus_cycle();
    rvalid <= 1;
    rid <= 8'h22;
    rdata <= default_line(64'(LINE));
    rresp <= OKAY;
    bus_cycle();
    @(negedge clk);
    expect_true(u_scoreboard.violations() == 1, "bus: stale read counted");

    // A memory read error seen on the master side is passed on
    arvalid <= 1;
    arid <= 8'h33;
    araddr <= addr_of(OTHER);
    bus_cycle();
    marvalid <= 1;
    marid <= 6'h05;
    maraddr <= addr_of(OTHER);
    bus_cycle();
    mrvalid <= 1;
    mrid <= 6'h05;
    mrresp <= DECERR;
    bus_cycle();
    rvalid <= 1;
    rid <= 8'h33;
    rdata <= '0;
    rresp <= DECERR;
    bus_cycle();
    @(negedge clk);
    expect_true(u_scoreboard.violations() == 1, "bus: memory error passed on");
    expect_true(u_scoreboard.responses_checked() == 4, "bus: responses seen");
    expect_true(u_scoreboard.outstanding() == 0, "bus: nothing outstanding");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    fork
      begin
        repeat (10000) @(posedge clk);
        $fatal(1, "tb_refmodel: watchdog expired");
      end
    join_none

    case_sequential();
    case_unwritten();
    case_preload();
    case_overlap_read_old();
    case_overlap_read_new();
    case_overlap_two_reads();
    case_write_without_data();
    case_two_writes();
    case_two_writes_torn();
    case_partial_writes();
    case_partial_overlap();
    case_same_id_writes();
    case_same_id_order_seen();
    case_id_order();
    case_protocol_errors();
    case_memory_errors();
    case_early_data_unaligned();
    case_after_b_overlap();
    case_block_reset();
    case_deep_overlap();
    case_merge();
    case_loose_bounded();
    bus_case();

    $display("%0d passed, %0d failed", checks, failures);
    if (failures != 0) $fatal(1, "tb_refmodel: %0d checks failed", failures);
    $finish;
  end

endmodule
