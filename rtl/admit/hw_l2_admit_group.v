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
    input  wire [ GROUP_SIZE*BANK_W-1:0] entry_bank,
    input  wire [ GROUP_SIZE*PART_W-1:0] entry_part,
    input  wire [  GROUP_SIZE*SET_W-1:0] entry_set,
    input  wire [   GROUP_SIZE*OP_W-1:0] entry_op,
    // Round-robin base of each bank without a take, and after a take
    input  wire [         NUM_BANKS-1:0] bank_taken,
    input  wire [  NUM_BANKS*PART_W-1:0] idle_base,
    input  wire [  NUM_BANKS*PART_W-1:0] take_base,
    input  wire [         NUM_BANKS-1:0] take_moves,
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
  localparam [PART_W-1:0] PART_ONE = 1;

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
  wire [PAIRS-1:0] lower;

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
          wire [  KEY_W-1:0] my_key = {entry_part[entry*PART_W+:PART_W], my_rank};
          wire [  KEY_W-1:0] other_key = {entry_part[other*PART_W+:PART_W], other_rank};

          assign same_bank[PAIR] = (entry_bank[other*BANK_W+:BANK_W] == entry_bank[entry*BANK_W+:BANK_W]);
          assign older[PAIR] = (other_rank < my_rank);
          assign lower[PAIR] = (other_key < my_key);
        end else if (other > entry) begin : g_mirror
          assign same_bank[PAIR] = same_bank[MIRROR];
          assign older[PAIR] = !older[MIRROR];
          assign lower[PAIR] = !lower[MIRROR];
        end else begin : g_self
          assign same_bank[PAIR] = 1'b0;
          assign older[PAIR] = 1'b0;
          assign lower[PAIR] = 1'b0;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Place of each entry against the base
  // ---------------------------------------------------------------------------
  // The pairs are compared by partition number, and one bit per entry and
  // outcome says whether the partition is at or after the base. An entry at
  // or after the base is nearer than one below it, and on the same side the
  // lower number is nearer. The take arrives late from the bank, so the stage
  // is evaluated without a take (outcome 0) and after one (outcome 1), and the
  // take selects the winners. After a take the base is the taken partition,
  // or the one after it when the pointer moves on. Comparing against the
  // taken partition itself keeps the weight lookup off the compare, and a
  // base that wraps to 0 sets every bit, which orders the pairs as clearing
  // every bit does.
  localparam integer OUTCOMES = 2;

  wire [OUTCOMES*GROUP_SIZE-1:0] from_base;
  wire [OUTCOMES*GROUP_SIZE-1:0] at_base;
  wire [OUTCOMES*GROUP_SIZE*PART_W-1:0] entry_rel;

  generate
    for (entry = 0; entry < GROUP_SIZE; entry = entry + 1) begin : g_base
      wire    [PART_W-1:0] my_part = entry_part[entry*PART_W+:PART_W];
      reg     [PART_W-1:0] my_idle_base;
      reg     [PART_W-1:0] my_take_base;
      reg                  my_moves;
      integer              b;
      always @* begin
        my_idle_base = {PART_W{1'b0}};
        my_take_base = {PART_W{1'b0}};
        my_moves = 1'b0;
        for (b = 0; b < NUM_BANKS; b = b + 1) begin
          if ((NUM_BANKS == 1) || (entry_bank[entry*BANK_W+:BANK_W] == b[BANK_W-1:0])) begin
            my_idle_base = idle_base[b*PART_W+:PART_W];
            my_take_base = take_base[b*PART_W+:PART_W];
            my_moves = take_moves[b];
          end
        end
      end

      assign from_base[entry] = (my_part >= my_idle_base);
      assign at_base[entry] = (my_part == my_idle_base);
      assign entry_rel[entry*PART_W+:PART_W] = my_part - my_idle_base;

      assign from_base[GROUP_SIZE+entry] = my_moves ? (my_part > my_take_base) :
          (my_part >= my_take_base);
      assign at_base[GROUP_SIZE+entry] = my_moves ? (my_part == my_take_base + PART_ONE) :
          (my_part == my_take_base);
      assign entry_rel[(GROUP_SIZE+entry)*PART_W+:PART_W] = my_part - my_take_base -
          (my_moves ? PART_ONE : {PART_W{1'b0}});
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Winners for each outcome of the take
  // ---------------------------------------------------------------------------
  // The order against the partition after the base serves a pointer that
  // moves on by one at the pick. Entries of the base partition go last.
  //
  // A woken retried entry without a grant stands back for a ready entry of
  // its bank that goes before it, so that it never hides one that can be
  // dispatched. Readiness is taken before the window check, which arrives
  // late from the bank. A woken winner with no ready entry behind it is
  // marked alone, because only such a winner hides nothing when its grant
  // fails at the pick.
  wire [OUTCOMES*PAIRS-1:0] nearer;
  wire [OUTCOMES*PAIRS-1:0] nearer_next;
  wire [OUTCOMES*GROUP_SIZE-1:0] normal_req;
  wire [OUTCOMES*GROUP_SIZE-1:0] next_req;
  wire [OUTCOMES*GROUP_SIZE-1:0] normal_win;
  wire [OUTCOMES*GROUP_SIZE-1:0] later_win;
  wire [OUTCOMES*GROUP_SIZE-1:0] next_win;

  genvar outcome;
  generate
    for (outcome = 0; outcome < OUTCOMES; outcome = outcome + 1) begin : g_outcome
      localparam integer BIT = outcome * GROUP_SIZE;
      localparam integer ROW = outcome * PAIRS;

      for (entry = 0; entry < GROUP_SIZE; entry = entry + 1) begin : g_order_row
        for (other = 0; other < GROUP_SIZE; other = other + 1) begin : g_order_pair
          localparam integer PAIR = entry * GROUP_SIZE + other;
          wire my_from = from_base[BIT+entry];
          wire other_from = from_base[BIT+other];
          wire my_at = at_base[BIT+entry];
          wire other_at = at_base[BIT+other];

          assign nearer[ROW+PAIR] = (my_from == other_from) ? lower[PAIR] : other_from;
          assign nearer_next[ROW+PAIR] = (my_at == other_at) ? nearer[ROW+PAIR] : my_at;
        end
      end

      for (entry = 0; entry < GROUP_SIZE; entry = entry + 1) begin : g_entry
        wire [GROUP_SIZE-1:0] rivals = same_bank[entry*GROUP_SIZE+:GROUP_SIZE];
        wire [GROUP_SIZE-1:0] ahead = nearer[ROW+entry*GROUP_SIZE+:GROUP_SIZE];
        wire [GROUP_SIZE-1:0] ahead_next = nearer_next[ROW+entry*GROUP_SIZE+:GROUP_SIZE];
        wire [GROUP_SIZE-1:0] requests = normal_req[BIT+:GROUP_SIZE];
        wire [GROUP_SIZE-1:0] winners = normal_win[BIT+:GROUP_SIZE];
        wire normal_lose = |(requests & rivals & ahead);
        wire later_lose = |(requests & ~winners & rivals & ahead);
        wire next_lose = |(next_req[BIT+:GROUP_SIZE] & rivals & ahead_next);

        assign normal_req[BIT+entry] = req_normal[entry] &&
            !(entry_woken[entry] && |(entry_ready & rivals & ahead));
        assign next_req[BIT+entry] = req_normal[entry] &&
            !(entry_woken[entry] && |(entry_ready & rivals & ahead_next));
        assign normal_win[BIT+entry] = normal_req[BIT+entry] && !normal_lose;
        assign later_win[BIT+entry] = normal_req[BIT+entry] && normal_lose && !later_lose;
        assign next_win[BIT+entry] = next_req[BIT+entry] && !next_lose;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Urgent winners and candidate fields
  // ---------------------------------------------------------------------------
  wire [GROUP_SIZE-1:0] alone;
  wire [GROUP_SIZE-1:0] urgent_win;
  wire [GROUP_SIZE-1:0] urgent_behind;
  wire [GROUP_SIZE-1:0] second_win;
  wire [GROUP_SIZE-1:0] second_behind;
  wire [CAND_W-1:0] idle_cand[0:GROUP_SIZE-1];
  wire [CAND_W-1:0] take_cand[0:GROUP_SIZE-1];

  generate
    for (entry = 0; entry < GROUP_SIZE; entry = entry + 1) begin : g_urgent
      localparam integer POSITION = FIRST_ENTRY + entry;
      localparam [ENTRY_W-1:0] INDEX = POSITION[ENTRY_W-1:0];

      wire [GROUP_SIZE-1:0] rivals = same_bank[entry*GROUP_SIZE+:GROUP_SIZE];
      wire [GROUP_SIZE-1:0] older_rivals = rivals & older[entry*GROUP_SIZE+:GROUP_SIZE];
      wire urgent_lose = |(req_urgent & older_rivals);
      wire second_lose = |(req_urgent & ~urgent_win & older_rivals);
      wire [ENTRY_W-1:0] my_rank = entry_rank[entry*ENTRY_W+:ENTRY_W];
      wire [PART_W-1:0] my_part = entry_part[entry*PART_W+:PART_W];
      wire [SET_W-1:0] my_set = entry_set[entry*SET_W+:SET_W];
      wire [OP_W-1:0] my_op = entry_op[entry*OP_W+:OP_W];

      assign alone[entry] = entry_woken[entry] && !(|(entry_ready & rivals));
      assign urgent_win[entry] = req_urgent[entry] && !urgent_lose;
      assign urgent_behind[entry] = req_urgent[entry] && urgent_lose;
      assign second_win[entry] = req_urgent[entry] && urgent_lose && !second_lose;
      assign second_behind[entry] = req_urgent[entry] && second_lose;
      assign idle_cand[entry] = {
        INDEX, my_rank, entry_rel[entry*PART_W+:PART_W], my_part, my_set, my_op, entry_retry[entry]
      };
      assign take_cand[entry] = {
        INDEX,
        my_rank,
        entry_rel[(GROUP_SIZE+entry)*PART_W+:PART_W],
        my_part,
        my_set,
        my_op,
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

  // The take selects the outcome here, after the order
  integer bank;
  integer member;
  reg normal_pick;
  reg later_pick;
  reg next_pick;
  reg [CAND_W-1:0] member_cand;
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
        normal_pick = bank_taken[bank] ? normal_win[GROUP_SIZE+member] : normal_win[member];
        later_pick  = bank_taken[bank] ? later_win[GROUP_SIZE+member] : later_win[member];
        next_pick   = bank_taken[bank] ? next_win[GROUP_SIZE+member] : next_win[member];
        member_cand = bank_taken[bank] ? take_cand[member] : idle_cand[member];
        if (entry_bank[member*BANK_W+:BANK_W] == bank[BANK_W-1:0]) begin
          if (urgent_win[member]) begin
            urgent_valid_next[bank] = 1'b1;
            urgent_cand_next[bank*CAND_W+:CAND_W] = urgent_cand_next[bank*CAND_W+:CAND_W] |
                member_cand;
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
                member_cand;
          end
          if (normal_pick) begin
            normal_valid_next[bank] = 1'b1;
            normal_alone_next[bank] = normal_alone_next[bank] | alone[member];
            normal_cand_next[bank*CAND_W+:CAND_W] = normal_cand_next[bank*CAND_W+:CAND_W] |
                member_cand;
          end
          if (later_pick) begin
            later_valid_next[bank] = 1'b1;
            later_alone_next[bank] = later_alone_next[bank] | alone[member];
            later_cand_next[bank*CAND_W+:CAND_W] = later_cand_next[bank*CAND_W+:CAND_W] |
                member_cand;
          end
          if (next_pick) begin
            next_valid_next[bank] = 1'b1;
            next_alone_next[bank] = next_alone_next[bank] | alone[member];
            next_cand_next[bank*CAND_W+:CAND_W] = next_cand_next[bank*CAND_W+:CAND_W] | member_cand;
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
