// =============================================================================
// hw_l2_admit_group.v : first pick stage over one group of entries
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_admit_group #(
    parameter integer NUM_BANKS   = 4,
    parameter integer REQ_ENTRIES = 128,
    parameter integer GROUP_SIZE  = 16,
    parameter integer FIRST_ENTRY = 0,
    parameter integer BANK_W      = 2,
    parameter integer SET_W       = 10,
    // Derived widths
    parameter integer ENTRY_W     = $clog2(REQ_ENTRIES),
    parameter integer PART_W      = `HW_L2_PART_W,
    parameter integer OP_W        = `HW_L2_OP_W,
    // Winner fields: entry, rank, rel, partition, set, op, retry
    parameter integer CAND_W      = 2 * ENTRY_W + 2 * PART_W + SET_W + OP_W + 1
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Entries of the group
    input  wire [        GROUP_SIZE-1:0] req_urgent,
    input  wire [        GROUP_SIZE-1:0] req_normal,
    input  wire [        GROUP_SIZE-1:0] entry_woken,
    input  wire [        GROUP_SIZE-1:0] entry_ready,
    input  wire [        GROUP_SIZE-1:0] entry_retry,
    input  wire [GROUP_SIZE*ENTRY_W-1:0] entry_rank,
    input  wire [ GROUP_SIZE*PART_W-1:0] entry_rel,
    input  wire [ GROUP_SIZE*BANK_W-1:0] entry_bank,
    input  wire [ GROUP_SIZE*PART_W-1:0] entry_part,
    input  wire [  GROUP_SIZE*SET_W-1:0] entry_set,
    input  wire [   GROUP_SIZE*OP_W-1:0] entry_op,
    // Winners of each bank, registered
    output reg  [         NUM_BANKS-1:0] urgent_valid,
    output reg  [  NUM_BANKS*CAND_W-1:0] urgent_cand,
    output reg  [         NUM_BANKS-1:0] urgent_more,
    output reg  [         NUM_BANKS-1:0] second_valid,
    output reg  [  NUM_BANKS*CAND_W-1:0] second_cand,
    output reg  [         NUM_BANKS-1:0] second_more,
    output reg  [         NUM_BANKS-1:0] normal_valid,
    output reg  [  NUM_BANKS*CAND_W-1:0] normal_cand,
    output reg  [         NUM_BANKS-1:0] later_valid,
    output reg  [  NUM_BANKS*CAND_W-1:0] later_cand,
    output reg  [         NUM_BANKS-1:0] next_valid,
    output reg  [  NUM_BANKS*CAND_W-1:0] next_cand,
    output reg  [         NUM_BANKS-1:0] normal_alone,
    output reg  [         NUM_BANKS-1:0] later_alone,
    output reg  [         NUM_BANKS-1:0] next_alone
);

  localparam integer KEY_W = PART_W + ENTRY_W;

  // ---------------------------------------------------------------------------
  // Pairwise order within the group
  // ---------------------------------------------------------------------------
  // An urgent entry loses to an older urgent entry of its bank. A normal entry
  // loses to a normal entry of its bank nearer the round-robin base, or as near
  // and older. Ranks are distinct, so every bank has at most one winner, and
  // each pair is compared once: seen from the other entry the order is the
  // complement. The second winner is the oldest urgent entry after the winner
  // and the later winner the normal entry after the normal winner. Each
  // stands in when the second stage has just loaded the first.
  localparam integer PAIRS = GROUP_SIZE * GROUP_SIZE;

  wire [PAIRS-1:0] same_bank;
  wire [PAIRS-1:0] older;
  wire [PAIRS-1:0] nearer;

  genvar entry;
  genvar other;
  generate
    for (entry = 0; entry < GROUP_SIZE; entry = entry + 1) begin : g_row
      for (other = 0; other < GROUP_SIZE; other = other + 1) begin : g_pair
        localparam integer PAIR = entry * GROUP_SIZE + other;
        localparam integer MIRROR = other * GROUP_SIZE + entry;

        if (other < entry) begin : g_compare
          wire [ENTRY_W-1:0] my_rank = entry_rank[entry*ENTRY_W+:ENTRY_W];
          wire [ENTRY_W-1:0] other_rank = entry_rank[other*ENTRY_W+:ENTRY_W];
          wire [  KEY_W-1:0] my_key = {entry_rel[entry*PART_W+:PART_W], my_rank};
          wire [  KEY_W-1:0] other_key = {entry_rel[other*PART_W+:PART_W], other_rank};

          assign same_bank[PAIR] = (entry_bank[other*BANK_W+:BANK_W] == entry_bank[entry*BANK_W+:BANK_W]);
          assign older[PAIR] = (other_rank < my_rank);
          assign nearer[PAIR] = (other_key < my_key);
        end else if (other > entry) begin : g_mirror
          assign same_bank[PAIR] = same_bank[MIRROR];
          assign older[PAIR] = !older[MIRROR];
          assign nearer[PAIR] = !nearer[MIRROR];
        end else begin : g_self
          assign same_bank[PAIR] = 1'b0;
          assign older[PAIR] = 1'b0;
          assign nearer[PAIR] = 1'b0;
        end
      end
    end
  endgenerate

  // Order against the partition after the base, for a pointer that moves on
  // by one at the pick. Entries of the base partition go last.
  wire [GROUP_SIZE-1:0] at_base;
  wire [     PAIRS-1:0] nearer_next;

  generate
    for (entry = 0; entry < GROUP_SIZE; entry = entry + 1) begin : g_base
      assign at_base[entry] = (entry_rel[entry*PART_W+:PART_W] == {PART_W{1'b0}});
    end
    for (entry = 0; entry < GROUP_SIZE; entry = entry + 1) begin : g_next_row
      for (other = 0; other < GROUP_SIZE; other = other + 1) begin : g_next_pair
        localparam integer PAIR = entry * GROUP_SIZE + other;
        assign nearer_next[PAIR] = (at_base[entry] == at_base[other]) ? nearer[PAIR] :
            at_base[entry];
      end
    end
  endgenerate

  // A woken retried entry without a grant stands back for a ready entry of
  // its bank that goes before it, so that it never hides one that can be
  // dispatched. Readiness is taken before the window check, which arrives
  // late from the bank. A woken winner with no ready entry behind it is
  // marked alone, because only such a winner hides nothing when its grant
  // fails at the pick.
  wire [GROUP_SIZE-1:0] normal_req;
  wire [GROUP_SIZE-1:0] next_req;
  wire [GROUP_SIZE-1:0] alone;
  wire [GROUP_SIZE-1:0] next_win;

  wire [GROUP_SIZE-1:0] urgent_win;
  wire [GROUP_SIZE-1:0] urgent_behind;
  wire [GROUP_SIZE-1:0] second_win;
  wire [GROUP_SIZE-1:0] second_behind;
  wire [GROUP_SIZE-1:0] normal_win;
  wire [GROUP_SIZE-1:0] later_win;
  wire [CAND_W-1:0] cand[0:GROUP_SIZE-1];

  generate
    for (entry = 0; entry < GROUP_SIZE; entry = entry + 1) begin : g_entry
      localparam integer POSITION = FIRST_ENTRY + entry;
      localparam [ENTRY_W-1:0] INDEX = POSITION[ENTRY_W-1:0];

      wire [GROUP_SIZE-1:0] rivals = same_bank[entry*GROUP_SIZE+:GROUP_SIZE];
      wire [GROUP_SIZE-1:0] older_rivals = rivals & older[entry*GROUP_SIZE+:GROUP_SIZE];
      wire urgent_lose = |(req_urgent & older_rivals);
      wire second_lose = |(req_urgent & ~urgent_win & older_rivals);
      wire normal_lose = |(normal_req & rivals & nearer[entry*GROUP_SIZE+:GROUP_SIZE]);
      wire later_lose = |(normal_req & ~normal_win & rivals & nearer[entry*GROUP_SIZE+:GROUP_SIZE]);

      wire [GROUP_SIZE-1:0] ahead = nearer[entry*GROUP_SIZE+:GROUP_SIZE];
      wire [GROUP_SIZE-1:0] ahead_next = nearer_next[entry*GROUP_SIZE+:GROUP_SIZE];
      wire next_lose = |(next_req & rivals & ahead_next);

      assign normal_req[entry] = req_normal[entry] &&
          !(entry_woken[entry] && |(entry_ready & rivals & ahead));
      assign next_req[entry] = req_normal[entry] &&
          !(entry_woken[entry] && |(entry_ready & rivals & ahead_next));
      assign alone[entry] = entry_woken[entry] && !(|(entry_ready & rivals));
      assign next_win[entry] = next_req[entry] && !next_lose;

      assign urgent_win[entry] = req_urgent[entry] && !urgent_lose;
      assign urgent_behind[entry] = req_urgent[entry] && urgent_lose;
      assign second_win[entry] = req_urgent[entry] && urgent_lose && !second_lose;
      assign second_behind[entry] = req_urgent[entry] && second_lose;
      assign normal_win[entry] = normal_req[entry] && !normal_lose;
      assign later_win[entry] = normal_req[entry] && normal_lose && !later_lose;
      assign cand[entry] = {
        INDEX,
        entry_rank[entry*ENTRY_W+:ENTRY_W],
        entry_rel[entry*PART_W+:PART_W],
        entry_part[entry*PART_W+:PART_W],
        entry_set[entry*SET_W+:SET_W],
        entry_op[entry*OP_W+:OP_W],
        entry_retry[entry]
      };
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Winner fields per bank
  // ---------------------------------------------------------------------------
  reg [NUM_BANKS-1:0] urgent_valid_next;
  reg [NUM_BANKS-1:0] urgent_more_next;
  reg [NUM_BANKS-1:0] second_valid_next;
  reg [NUM_BANKS-1:0] second_more_next;
  reg [NUM_BANKS*CAND_W-1:0] second_cand_next;
  reg [NUM_BANKS-1:0] normal_valid_next;
  reg [NUM_BANKS*CAND_W-1:0] urgent_cand_next;
  reg [NUM_BANKS*CAND_W-1:0] normal_cand_next;
  reg [NUM_BANKS-1:0] later_valid_next;
  reg [NUM_BANKS*CAND_W-1:0] later_cand_next;
  reg [NUM_BANKS-1:0] next_valid_next;
  reg [NUM_BANKS*CAND_W-1:0] next_cand_next;
  reg [NUM_BANKS-1:0] normal_alone_next;
  reg [NUM_BANKS-1:0] later_alone_next;
  reg [NUM_BANKS-1:0] next_alone_next;

  integer bank;
  integer member;
  always @* begin
    urgent_valid_next = {NUM_BANKS{1'b0}};
    urgent_more_next  = {NUM_BANKS{1'b0}};
    second_valid_next = {NUM_BANKS{1'b0}};
    second_more_next  = {NUM_BANKS{1'b0}};
    second_cand_next  = {(NUM_BANKS * CAND_W) {1'b0}};
    normal_valid_next = {NUM_BANKS{1'b0}};
    urgent_cand_next  = {(NUM_BANKS * CAND_W) {1'b0}};
    normal_cand_next  = {(NUM_BANKS * CAND_W) {1'b0}};
    later_valid_next  = {NUM_BANKS{1'b0}};
    later_cand_next   = {(NUM_BANKS * CAND_W) {1'b0}};
    next_valid_next   = {NUM_BANKS{1'b0}};
    next_cand_next    = {(NUM_BANKS * CAND_W) {1'b0}};
    normal_alone_next = {NUM_BANKS{1'b0}};
    later_alone_next  = {NUM_BANKS{1'b0}};
    next_alone_next   = {NUM_BANKS{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      for (member = 0; member < GROUP_SIZE; member = member + 1) begin
        if (entry_bank[member*BANK_W+:BANK_W] == bank[BANK_W-1:0]) begin
          if (urgent_win[member]) begin
            urgent_valid_next[bank] = 1'b1;
            urgent_cand_next[bank*CAND_W+:CAND_W] = urgent_cand_next[bank*CAND_W+:CAND_W] |
                cand[member];
          end
          if (urgent_behind[member]) begin
            urgent_more_next[bank] = 1'b1;
          end
          if (second_behind[member]) begin
            second_more_next[bank] = 1'b1;
          end
          if (second_win[member]) begin
            second_valid_next[bank] = 1'b1;
            second_cand_next[bank*CAND_W+:CAND_W] = second_cand_next[bank*CAND_W+:CAND_W] |
                cand[member];
          end
          if (normal_win[member]) begin
            normal_valid_next[bank] = 1'b1;
            normal_alone_next[bank] = normal_alone_next[bank] | alone[member];
            normal_cand_next[bank*CAND_W+:CAND_W] = normal_cand_next[bank*CAND_W+:CAND_W] |
                cand[member];
          end
          if (later_win[member]) begin
            later_valid_next[bank] = 1'b1;
            later_alone_next[bank] = later_alone_next[bank] | alone[member];
            later_cand_next[bank*CAND_W+:CAND_W] = later_cand_next[bank*CAND_W+:CAND_W] |
                cand[member];
          end
          if (next_win[member]) begin
            next_valid_next[bank] = 1'b1;
            next_alone_next[bank] = next_alone_next[bank] | alone[member];
            next_cand_next[bank*CAND_W+:CAND_W] = next_cand_next[bank*CAND_W+:CAND_W] |
                cand[member];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      urgent_valid <= {NUM_BANKS{1'b0}};
      urgent_more  <= {NUM_BANKS{1'b0}};
      second_valid <= {NUM_BANKS{1'b0}};
      second_more  <= {NUM_BANKS{1'b0}};
      normal_valid <= {NUM_BANKS{1'b0}};
      later_valid  <= {NUM_BANKS{1'b0}};
      next_valid   <= {NUM_BANKS{1'b0}};
    end else begin
      urgent_valid <= urgent_valid_next;
      urgent_more  <= urgent_more_next;
      second_valid <= second_valid_next;
      second_more  <= second_more_next;
      normal_valid <= normal_valid_next;
      later_valid  <= later_valid_next;
      next_valid   <= next_valid_next;
    end
  end

  // Fields are qualified by the valid bits
  always @(posedge clk) begin
    normal_alone <= normal_alone_next;
    later_alone  <= later_alone_next;
    next_alone   <= next_alone_next;
    next_cand    <= next_cand_next;
    urgent_cand  <= urgent_cand_next;
    second_cand  <= second_cand_next;
    normal_cand  <= normal_cand_next;
    later_cand   <= later_cand_next;
  end

endmodule
