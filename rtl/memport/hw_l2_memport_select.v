// =============================================================================
// hw_l2_memport_select.v : two-stage candidate pick by bandwidth class
// =============================================================================

module hw_l2_memport_select #(
    parameter integer NUM_BANKS      = 4,
    parameter integer ENTRIES        = 16,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer BANK_W         = 2,
    parameter integer INDEX_W        = 4,
    parameter integer PART_W         = 6,
    parameter integer PAYLOAD_W      = 34
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Candidates
    input  wire [          NUM_BANKS*ENTRIES-1:0] s_pending,
    input  wire [   NUM_BANKS*ENTRIES*PART_W-1:0] s_partition,
    input  wire [NUM_BANKS*ENTRIES*PAYLOAD_W-1:0] s_payload,
    input  wire [          NUM_BANKS*ENTRIES-1:0] s_forced,
    // Bucket state
    input  wire [             NUM_PARTITIONS-1:0] s_min_ok,
    input  wire [             NUM_PARTITIONS-1:0] s_max_ok,
    input  wire [             NUM_PARTITIONS-1:0] s_min_full,
    input  wire [             NUM_PARTITIONS-1:0] s_min_room,
    input  wire [             NUM_PARTITIONS-1:0] s_owed,
    input  wire                                   s_excess_hold,
    // Pick
    output wire                                   m_valid,
    input  wire                                   m_ready,
    output reg  [                     BANK_W-1:0] m_bank,
    output reg  [                    INDEX_W-1:0] m_index,
    output wire [                     PART_W-1:0] m_partition,
    output reg  [                  PAYLOAD_W-1:0] m_payload,
    output wire                                   m_charge_min,
    output wire                                   m_guaranteed,
    output wire                                   m_excess_waiting,
    output wire [             NUM_PARTITIONS-1:0] m_owed_paid,
    output wire [             NUM_PARTITIONS-1:0] m_owed_refund,
    output wire                                   m_excess_alone,
    // Partitions with a candidate left to issue
    output wire [             NUM_PARTITIONS-1:0] m_backlog
);

  localparam integer CANDIDATES = NUM_BANKS * ENTRIES;
  localparam integer CAND_W = (CANDIDATES > 1) ? $clog2(CANDIDATES) : 1;

  reg  [CANDIDATES-1:0] busy_reg;
  wire [CANDIDATES-1:0] eligible;

  // A candidate stays masked from both stages until its pending bit drops,
  // which the miss unit does only after the issue event.
  assign eligible = s_pending & ~busy_reg;

  // ===========================================================================
  // Stage 1: partition by class, or a forced entry
  // ===========================================================================

  reg     [NUM_PARTITIONS-1:0] has_candidate;
  reg     [NUM_PARTITIONS-1:0] backlog_reg;
  integer                      c;
  integer                      q;

  always @* begin
    has_candidate = {NUM_PARTITIONS{1'b0}};
    for (c = 0; c < CANDIDATES; c = c + 1) begin
      for (q = 0; q < NUM_PARTITIONS; q = q + 1) begin
        if (eligible[c] && (s_partition[c*PART_W+:PART_W] == q[PART_W-1:0])) begin
          has_candidate[q] = 1'b1;
        end
      end
    end
  end

  // The regulator sees the partitions with candidates a cycle late
  always @(posedge clk) begin
    if (!rst_n) begin
      backlog_reg <= {NUM_PARTITIONS{1'b0}};
    end else begin
      backlog_reg <= has_candidate;
    end
  end

  assign m_backlog = backlog_reg;

  wire [           CANDIDATES-1:0] forced_request;
  wire [       NUM_PARTITIONS-1:0] guaranteed_ready;
  wire [       NUM_PARTITIONS-1:0] guaranteed_full;
  wire [       NUM_PARTITIONS-1:0] guaranteed_request;
  wire [       NUM_PARTITIONS-1:0] excess_ready;
  wire [       NUM_PARTITIONS-1:0] excess_fresh;
  wire [       NUM_PARTITIONS-1:0] excess_request;
  wire [       NUM_PARTITIONS-1:0] excess_passed;
  wire                             excess_contested;
  wire [           CANDIDATES-1:0] forced_passed;
  wire [       NUM_PARTITIONS-1:0] guaranteed_passed;
  wire                             excess_load;
  wire                             unused_passed = ^{forced_passed, guaranteed_passed};
  wire [           CANDIDATES-1:0] forced_above;
  wire [       NUM_PARTITIONS-1:0] guaranteed_above;
  wire                             unused_above = ^{forced_above, guaranteed_above};
  wire [           CANDIDATES-1:0] forced_grant;
  wire [       NUM_PARTITIONS-1:0] guaranteed_grant;
  wire [       NUM_PARTITIONS-1:0] excess_grant;
  wire [       NUM_PARTITIONS-1:0] class_grant;
  wire                             forced_any;
  wire                             guaranteed_any;
  wire                             excess_any;
  wire                             excess_pick;
  wire                             pick_any;
  wire                             load;
  wire                             issue;
  wire [       NUM_PARTITIONS-1:0] excess_above;
  wire                             excess_restore;

  reg                              win_valid_reg;
  wire                             excess_held;
  reg                              win_forced_reg;
  reg                              win_guaranteed_reg;
  reg  [           CANDIDATES-1:0] win_entry_reg;
  reg  [               PART_W-1:0] win_partition_reg;
  reg  [               PART_W-1:0] pick_partition;
  reg  [               CAND_W-1:0] pick_last;
  reg  [               CAND_W-1:0] win_last_reg;
  reg  [NUM_PARTITIONS*CAND_W-1:0] last_issued_reg;
  reg  [       NUM_PARTITIONS-1:0] excess_above_reg;
  reg  [       NUM_PARTITIONS-1:0] owed_paid_reg;
  reg                              excess_alone_reg;

  assign forced_request = eligible & s_forced;
  assign guaranteed_ready = has_candidate & s_min_ok & s_max_ok;
  assign guaranteed_full = guaranteed_ready & s_min_full;

  // A partition whose minimum bucket is within a line of its top goes first
  // among the guaranteed candidates. A plain round-robin gives every
  // guaranteed partition the same turns, so a large share overflows its
  // shallow bucket and its lost refill comes back as excess split equally.
  assign guaranteed_request = (|guaranteed_full) ? guaranteed_full : guaranteed_ready;

  // A partition that owes excess turns is passed over in the excess
  // round-robin, and each turn it is passed over pays one. When every excess
  // partition owes turns, a turn is served as usual and each of them pays one.
  // A pick with no other excess partition pays nothing.
  assign excess_ready = has_candidate & ~s_min_ok & s_max_ok;
  assign excess_fresh = excess_ready & ~s_owed;
  assign excess_request = (|excess_fresh) ? excess_fresh : excess_ready;
  assign excess_load = load && !forced_any && !guaranteed_any && excess_pick;
  assign excess_contested = |(excess_ready & ~excess_grant);
  assign m_owed_paid = !(excess_load && excess_contested) ? {NUM_PARTITIONS{1'b0}} :
      (|excess_fresh) ? (excess_ready & s_owed & excess_passed) : excess_ready;
  assign class_grant = guaranteed_any ? guaranteed_grant : excess_grant;

  // No excess is picked or issued while the other channel holds a
  // guaranteed line in AxVALID, because both channels draw on one memory.
  assign excess_pick = excess_any && !s_excess_hold;
  assign pick_any = forced_any || guaranteed_any || excess_pick;

  // A held excess winner stays, so it can issue in the cycle the hold ends
  assign excess_held = s_excess_hold && !win_guaranteed_reg && !win_forced_reg;

  // A forced entry displaces an unforced winner still waiting for the port
  assign load = pick_any && (!win_valid_reg || m_ready || (forced_any && !win_forced_reg));

  hw_l2_memport_rr #(
      .N(CANDIDATES)
  ) u_forced_rr (
      .clk          (clk),
      .rst_n        (rst_n),
      .request      (forced_request),
      .advance      (load),
      .restore      (1'b0),
      .restore_above({CANDIDATES{1'b0}}),
      .grant        (forced_grant),
      .passed       (forced_passed),
      .any          (forced_any),
      .above        (forced_above)
  );

  hw_l2_memport_rr #(
      .N(NUM_PARTITIONS)
  ) u_guaranteed_rr (
      .clk          (clk),
      .rst_n        (rst_n),
      .request      (guaranteed_request),
      .advance      (load && !forced_any),
      .restore      (1'b0),
      .restore_above({NUM_PARTITIONS{1'b0}}),
      .grant        (guaranteed_grant),
      .passed       (guaranteed_passed),
      .any          (guaranteed_any),
      .above        (guaranteed_above)
  );

  hw_l2_memport_rr #(
      .N(NUM_PARTITIONS)
  ) u_excess_rr (
      .clk          (clk),
      .rst_n        (rst_n),
      .request      (excess_request),
      .advance      (load && !forced_any && !guaranteed_any),
      .restore      (excess_restore),
      .restore_above(excess_above_reg),
      .grant        (excess_grant),
      .passed       (excess_passed),
      .any          (excess_any),
      .above        (excess_above)
  );

  // An excess winner that a forced or guaranteed pick replaces before it
  // issues gives its turn back. The pointer returns to where it stood before
  // that pick, and the owed turns paid by it are refunded, so a partition
  // does not lose excess turns to its own guaranteed lines.
  assign excess_restore = load && (forced_any || guaranteed_any) && m_excess_waiting && !issue;
  assign m_owed_refund  = excess_restore ? owed_paid_reg : {NUM_PARTITIONS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      excess_above_reg <= {NUM_PARTITIONS{1'b1}};
      owed_paid_reg    <= {NUM_PARTITIONS{1'b0}};
      excess_alone_reg <= 1'b0;
    end else if (excess_load) begin
      excess_above_reg <= excess_above;
      owed_paid_reg    <= m_owed_paid;
      excess_alone_reg <= !excess_contested;
    end
  end

  // Winner's partition and the candidate it issued last
  always @* begin
    pick_partition = {PART_W{1'b0}};
    pick_last      = {CAND_W{1'b0}};
    if (forced_any) begin
      for (c = 0; c < CANDIDATES; c = c + 1) begin
        if (forced_grant[c]) begin
          pick_partition = pick_partition | s_partition[c*PART_W+:PART_W];
        end
      end
    end else begin
      for (q = 0; q < NUM_PARTITIONS; q = q + 1) begin
        if (class_grant[q]) begin
          pick_partition = pick_partition | q[PART_W-1:0];
          pick_last      = pick_last | last_issued_reg[q*CAND_W+:CAND_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      win_valid_reg      <= 1'b0;
      win_forced_reg     <= 1'b0;
      win_guaranteed_reg <= 1'b0;
      win_entry_reg      <= {CANDIDATES{1'b0}};
      win_partition_reg  <= {PART_W{1'b0}};
      win_last_reg       <= {CAND_W{1'b0}};
    end else begin
      if (load) begin
        win_valid_reg      <= 1'b1;
        win_forced_reg     <= forced_any;
        win_guaranteed_reg <= guaranteed_any;
        win_entry_reg      <= forced_grant;
        win_partition_reg  <= pick_partition;
        win_last_reg       <= pick_last;
      end else if (m_ready && !excess_held) begin
        win_valid_reg <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Stage 2: candidate of the winner
  // ===========================================================================

  reg  [CANDIDATES-1:0] match;
  wire [CANDIDATES-1:0] candidate_grant;
  wire                  found;
  wire                  min_ok_now;
  wire                  max_ok_now;
  wire                  min_room_now;
  wire                  class_ok;
  wire                  allowed;

  always @* begin
    for (c = 0; c < CANDIDATES; c = c + 1) begin
      match[c] = eligible[c] && (win_forced_reg ? win_entry_reg[c] :
          (s_partition[c*PART_W+:PART_W] == win_partition_reg));
    end
  end

  // Each partition takes its candidates in turn from the one it issued last,
  // so no candidate waits on the turns of other partitions.
  reg  [  CANDIDATES-1:0] after_last;
  wire [2*CANDIDATES-1:0] doubled;
  wire [2*CANDIDATES-1:0] doubled_prefix;
  wire [2*CANDIDATES-1:0] doubled_first;
  reg  [      CAND_W-1:0] grant_index;

  always @* begin
    for (c = 0; c < CANDIDATES; c = c + 1) begin
      after_last[c] = (c[CAND_W-1:0] > win_last_reg);
    end
  end

  assign doubled = {match, match & after_last};
  assign doubled_prefix = candidate_prefix_or(doubled);
  assign doubled_first = doubled & ~(doubled_prefix << 1);
  assign candidate_grant = doubled_first[CANDIDATES-1:0] | doubled_first[2*CANDIDATES-1:CANDIDATES];
  assign found = |match;

  always @* begin
    grant_index = {CAND_W{1'b0}};
    for (c = 0; c < CANDIDATES; c = c + 1) begin
      if (candidate_grant[c]) begin
        grant_index = grant_index | c[CAND_W-1:0];
      end
    end
  end

  // The turn pointer is written a cycle after the issue. A pick of the same
  // partition in that cycle starts from the older pointer and skips the
  // issued candidate, which is masked by then.
  reg              issued_valid_reg;
  reg [PART_W-1:0] issued_partition_reg;
  reg [CAND_W-1:0] issued_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issued_valid_reg     <= 1'b0;
      issued_partition_reg <= {PART_W{1'b0}};
      issued_index_reg     <= {CAND_W{1'b0}};
      last_issued_reg      <= {(NUM_PARTITIONS * CAND_W) {1'b1}};
    end else begin
      issued_valid_reg <= issue && !win_forced_reg;
      if (issue) begin
        issued_partition_reg <= win_partition_reg;
        issued_index_reg     <= grant_index;
      end
      for (q = 0; q < NUM_PARTITIONS; q = q + 1) begin
        if (issued_valid_reg && (issued_partition_reg == q[PART_W-1:0])) begin
          last_issued_reg[q*CAND_W+:CAND_W] <= issued_index_reg;
        end
      end
    end
  end

  // A winner keeps the class it was picked in, so each class round robin
  // spends its own turns. The buckets are read again at issue, and a winner
  // that has since lost the tokens of its class is dropped and picked afresh.
  assign min_ok_now       = |(s_min_ok & partition_onehot(win_partition_reg));
  assign max_ok_now       = |(s_max_ok & partition_onehot(win_partition_reg));
  assign min_room_now     = |(s_min_room & partition_onehot(win_partition_reg));
  assign class_ok         = (min_ok_now || !win_guaranteed_reg) && !excess_held;
  assign allowed          = win_forced_reg || (max_ok_now && class_ok);

  assign m_valid          = win_valid_reg && found && allowed;
  assign issue            = m_valid && m_ready;
  assign m_partition      = win_partition_reg;

  // A forced line with no room left in its minimum bucket is charged as
  // excess, so it owes an AR turn instead of being forgiven at the bottom.
  assign m_charge_min     = win_forced_reg ? min_room_now : win_guaranteed_reg;
  assign m_guaranteed     = win_guaranteed_reg && !win_forced_reg;

  // An unforced excess winner still waiting for the port
  assign m_excess_waiting = win_valid_reg && !win_guaranteed_reg && !win_forced_reg;
  assign m_excess_alone   = m_excess_waiting && excess_alone_reg;

  integer bank;
  integer entry;

  always @* begin
    m_bank    = {BANK_W{1'b0}};
    m_index   = {INDEX_W{1'b0}};
    m_payload = {PAYLOAD_W{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (candidate_grant[bank*ENTRIES+entry]) begin
          m_bank    = m_bank | bank[BANK_W-1:0];
          m_index   = m_index | entry[INDEX_W-1:0];
          m_payload = m_payload | s_payload[(bank*ENTRIES+entry)*PAYLOAD_W+:PAYLOAD_W];
        end
      end
    end
  end

  // Issue mask
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {CANDIDATES{1'b0}};
    end else begin
      busy_reg <= (busy_reg & s_pending) | (issue ? candidate_grant : {CANDIDATES{1'b0}});
    end
  end

  // ===========================================================================
  // Functions
  // ===========================================================================

  function [2*CANDIDATES-1:0] candidate_prefix_or;
    input [2*CANDIDATES-1:0] value;
    integer step;
    begin
      candidate_prefix_or = value;
      for (step = 1; step < 2 * CANDIDATES; step = step * 2) begin
        candidate_prefix_or = candidate_prefix_or | (candidate_prefix_or << step);
      end
    end
  endfunction

  function [NUM_PARTITIONS-1:0] partition_onehot;
    input [PART_W-1:0] partition;
    integer i;
    begin
      partition_onehot = {NUM_PARTITIONS{1'b0}};
      for (i = 0; i < NUM_PARTITIONS; i = i + 1) begin
        if (partition == i[PART_W-1:0]) begin
          partition_onehot[i] = 1'b1;
        end
      end
    end
  endfunction

endmodule
