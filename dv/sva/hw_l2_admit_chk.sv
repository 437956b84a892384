// =============================================================================
// hw_l2_admit_chk.sv : assertions for admission and miss-slot grants
// =============================================================================

module hw_l2_admit_chk #(
    parameter int NUM_BANKS      = 4,
    parameter int NUM_PARTITIONS = 64,
    parameter int REQ_ENTRIES    = 128,
    parameter int ENTRY_W        = 7,
    parameter int BANK_W         = 2,
    parameter int SET_W          = 10,
    parameter int TAG_W          = 22,
    parameter int WIN_SLOTS      = 8,
    parameter int WEIGHT_W       = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 s_req_valid,
    input logic [                  ENTRY_W-1:0] s_req_entry,
    input logic                                 s_req_write,
    input logic [                          5:0] s_req_partition,
    input logic [                          7:0] s_req_id,
    input logic [                   BANK_W-1:0] s_req_bank,
    input logic [                    SET_W-1:0] s_req_set,
    input logic [                    TAG_W-1:0] s_req_tag,
    input logic                                 s_done_valid,
    input logic [                  ENTRY_W-1:0] s_done_entry,
    input logic [                NUM_BANKS-1:0] m_op_valid,
    input logic [                NUM_BANKS-1:0] m_op_ready,
    input logic [        NUM_BANKS*ENTRY_W-1:0] m_op_entry,
    input logic [              NUM_BANKS*3-1:0] m_op_code,
    input logic [              NUM_BANKS*6-1:0] m_op_partition,
    input logic [          NUM_BANKS*SET_W-1:0] m_op_set,
    input logic [                NUM_BANKS-1:0] m_op_urgent,
    input logic [                NUM_BANKS-1:0] s_out_valid,
    input logic [        NUM_BANKS*ENTRY_W-1:0] s_out_entry,
    input logic [              NUM_BANKS*3-1:0] s_out_code,
    input logic [      NUM_BANKS*WIN_SLOTS-1:0] s_window_valid,
    input logic [NUM_BANKS*WIN_SLOTS*SET_W-1:0] s_window_set,
    input logic                                 cfg_init_done,
    input logic [                NUM_BANKS-1:0] pick_valid,
    // Pick internals for the urgent order
    input logic [              REQ_ENTRIES-1:0] req_urgent,
    input logic [              REQ_ENTRIES-1:0] entry_retry,
    input logic [ NUM_BANKS*NUM_PARTITIONS-1:0] urgent_vector,
    input logic [ NUM_BANKS*NUM_PARTITIONS-1:0] grant_hold,
    input logic [ NUM_BANKS*NUM_PARTITIONS-1:0] grant_now,
    input logic                                 newest_valid,
    input logic                                 newest_urgent,
    input logic [                   BANK_W-1:0] newest_bank,
    input logic [                NUM_BANKS-1:0] drop_valid,
    input logic [        NUM_BANKS*ENTRY_W-1:0] drop_entry,
    // Pool turns
    input logic [                NUM_BANKS-1:0] turn_valid,
    input logic [        NUM_BANKS*ENTRY_W-1:0] turn_entry,
    // Set reservations
    input logic [                NUM_BANKS-1:0] reserve_valid,
    input logic [        NUM_BANKS*ENTRY_W-1:0] reserve_entry,
    input logic [              NUM_BANKS*6-1:0] reserve_partition,
    input logic [          NUM_BANKS*SET_W-1:0] reserve_set,
    input logic [              REQ_ENTRIES-1:0] reserve_flag,
    // Write slot claims
    input logic [                NUM_BANKS-1:0] write_claim,
    input logic [  NUM_PARTITIONS*WEIGHT_W-1:0] weight
);

  localparam logic [2:0] OP_READ = 3'd0;
  localparam logic [2:0] OP_WRITE = 3'd1;
  localparam logic [2:0] OP_MOVE_WRITE = 3'd3;
  localparam logic [2:0] OUT_RETRY = 3'd5;
  localparam logic [2:0] OUT_RETRY_WBB = 3'd6;

  logic rst_n_q;
  logic rules_off;

  always_ff @(posedge clk) rst_n_q <= rst_n;
  assign rules_off = !rst_n || !rst_n_q;

  // ---------------------------------------------------------------------------
  // Dispatch rules
  // ---------------------------------------------------------------------------
  logic [                NUM_BANKS-1:0] op_write;
  logic [                NUM_BANKS-1:0] taken;

  // Window and dispatch register of the previous cycle, when the op now in the
  // dispatch register was picked
  logic [NUM_BANKS*WIN_SLOTS*SET_W-1:0] window_set_q;
  logic [      NUM_BANKS*WIN_SLOTS-1:0] window_valid_q;
  logic [          NUM_BANKS*SET_W-1:0] op_set_q;
  logic [                NUM_BANKS-1:0] op_valid_q;
  logic [                NUM_BANKS-1:0] pick_q;

  always_ff @(posedge clk) begin
    window_set_q   <= s_window_set;
    window_valid_q <= s_window_valid;
    op_set_q       <= m_op_set;
    op_valid_q     <= m_op_valid;
    pick_q         <= rules_off ? '0 : pick_valid;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_op
    assign op_write[b] = m_op_valid[b] &&
        ((m_op_code[b*3+:3] == OP_WRITE) || (m_op_code[b*3+:3] == OP_MOVE_WRITE));
    assign taken[b] = m_op_valid[b] && m_op_ready[b];

    logic picked_in_window;
    always_comb begin
      picked_in_window = op_valid_q[b] && (op_set_q[b*SET_W+:SET_W] == m_op_set[b*SET_W+:SET_W]);
      for (int s = 0; s < WIN_SLOTS; s++) begin
        if (window_valid_q[b*WIN_SLOTS+s] &&
            (window_set_q[(b*WIN_SLOTS+s)*SET_W+:SET_W] == m_op_set[b*SET_W+:SET_W])) begin
          picked_in_window = 1'b1;
        end
      end
    end

    // Only the oldest urgent lookup may be picked into the window
    a_pick_outside_window :
    assert property (@(posedge clk) disable iff (rules_off)
        pick_q[b] && !m_op_urgent[b] |-> !picked_in_window)
    else $error("admit: bank %0d picked a set in the window or picked in the previous cycle", b);

    a_init :
    assert property (@(posedge clk) disable iff (rules_off) m_op_valid[b] |-> $past(cfg_init_done))
    else $error("admit: bank %0d dispatch before initialization", b);

    // While another bank claims the write slot, a write is loaded only in
    // place of one that waits at the input
    logic claim_other_q;
    logic write_waits_q;
    always_ff @(posedge clk) begin
      claim_other_q <= |(write_claim & ~(NUM_BANKS'(1) << b));
      write_waits_q <= op_write[b] && !taken[b];
    end

    a_claim_holds_writes :
    assert property (@(posedge clk) disable iff (rules_off)
        !(pick_q[b] && op_write[b] && claim_other_q && !write_waits_q))
    else $error("admit: bank %0d loaded a write while another bank claimed the write slot", b);

    c_claim_served :
    cover property (@(posedge clk) disable iff (rules_off)
        write_claim[b] && taken[b] && op_write[b] && !m_op_urgent[b]);
  end

  a_one_write :
  assert property (@(posedge clk) disable iff (rules_off) $onehot0(op_write))
  else $error("admit: more than one write op presented in a cycle");

  // ---------------------------------------------------------------------------
  // Reference entries: keys, age, chain state
  // ---------------------------------------------------------------------------
  typedef struct {
    bit                valid;
    longint            order;
    bit                write;
    logic [5:0]        partition;
    logic [7:0]        id;
    logic [BANK_W-1:0] bank;
    logic [SET_W-1:0]  set;
    logic [TAG_W-1:0]  tag;
    bit                effect;
  } entry_t;

  typedef struct {
    logic [ENTRY_W-1:0] entry;
    logic [2:0]         code;
  } flight_t;

  entry_t entries[REQ_ENTRIES];
  flight_t flight[NUM_BANKS][$];
  longint order_count;

  // ---------------------------------------------------------------------------
  // Urgent order at the bank input
  // ---------------------------------------------------------------------------
  // The candidates of a pick come from the request table of the previous
  // cycle, the request accepted then and the op withdrawn then. The oldest
  // one that is still urgent and granted, and not held by a set reservation,
  // is expected at the bank input in the next cycle, unless the op at the
  // input is older and stays, or one of the three departures of the order
  // applies. Age is the reference order.
  localparam int GROUP_SIZE = (REQ_ENTRIES > 16) ? 16 : REQ_ENTRIES;
  localparam int NO_ENTRY = -1;

  logic [REQ_ENTRIES-1:0] req_urgent_q;
  logic [NUM_BANKS-1:0] drop_q;
  logic [NUM_BANKS*ENTRY_W-1:0] drop_entry_q;
  logic [NUM_BANKS-1:0] drop_urgent_q;
  logic [ENTRY_W-1:0] req_entry_q;

  // Expectation of each bank for the next cycle
  typedef enum int {
    EXPECT_NONE,
    EXPECT_ENTRY,
    EXPECT_HELD
  } expect_kind_t;

  expect_kind_t expect_kind[NUM_BANKS];
  int expect_entry[NUM_BANKS];
  int expect_held[NUM_BANKS];
  int expect_read[NUM_BANKS];
  bit expect_group_hold[NUM_BANKS];
  bit expect_write_slot[NUM_BANKS];
  bit expect_no_grant[NUM_BANKS];

  // Departures used at each bank in the last eight cycles, for the testbench
  logic [7:0] departure_history[NUM_BANKS];

  function automatic bit is_lookup(logic [2:0] code);
    return (code == OP_READ) || (code == OP_WRITE);
  endfunction

  // Reservation state, kept here because the urgent order depends on it. A
  // reservation is due from the cycle after one in which it stood and its
  // set was neither in the window nor at the bank input, until it ends. A
  // reserved write holds nothing in a cycle after one in which an urgent
  // write of another bank was at its input.
  logic [NUM_BANKS-1:0] reserve_busy;
  logic [NUM_BANKS-1:0] reserve_due_q;
  logic [NUM_BANKS-1:0] reserve_due;
  logic [NUM_BANKS-1:0] write_others_q;
  logic [NUM_BANKS-1:0] reserve_stall;
  logic [NUM_BANKS-1:0] reserve_hold;
  logic [NUM_BANKS-1:0] reserve_solo;
  logic [NUM_BANKS-1:0] reserve_late;
  int reserve_age[NUM_BANKS];
  logic [NUM_BANKS-1:0] late_p1;
  logic [NUM_BANKS-1:0] late_p2;
  logic [NUM_BANKS*SET_W-1:0] late_set_p1;
  logic [NUM_BANKS*SET_W-1:0] late_set_p2;
  logic [NUM_BANKS*ENTRY_W-1:0] late_entry_p1;
  logic [NUM_BANKS*ENTRY_W-1:0] late_entry_p2;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      reserve_busy[b] = m_op_valid[b] &&
          (m_op_set[b*SET_W+:SET_W] == reserve_set[b*SET_W+:SET_W]);
      for (int s = 0; s < WIN_SLOTS; s++) begin
        if (s_window_valid[b*WIN_SLOTS+s] &&
            (s_window_set[(b*WIN_SLOTS+s)*SET_W+:SET_W] == reserve_set[b*SET_W+:SET_W])) begin
          reserve_busy[b] = 1'b1;
        end
      end
    end
  end

  assign reserve_due = reserve_valid & reserve_due_q;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      reserve_stall[b] = reserve_valid[b] && write_others_q[b] &&
          entries[reserve_entry[b*ENTRY_W+:ENTRY_W]].write;
    end
  end

  assign reserve_hold = reserve_valid & ~reserve_stall;
  assign reserve_solo = reserve_due & ~reserve_stall;

  // Urgent lookups of the set are held from the 16th cycle of the reservation
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) reserve_late[b] = reserve_hold[b] && reserve_age[b] >= 16;
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      reserve_age[b] <= (rules_off || !reserve_valid[b]) ? 0 : reserve_age[b] + 1;
    end
    late_p1       <= rules_off ? '0 : reserve_late;
    late_p2       <= rules_off ? '0 : late_p1;
    late_set_p1   <= reserve_set;
    late_set_p2   <= late_set_p1;
    late_entry_p1 <= reserve_entry;
    late_entry_p2 <= late_entry_p1;
  end

  always_ff @(posedge clk) begin
    reserve_due_q <= rules_off ? '0 : reserve_valid & (reserve_due | ~reserve_busy);
    for (int b = 0; b < NUM_BANKS; b++) begin
      write_others_q[b] <= 1'b0;
      for (int k = 0; k < NUM_BANKS; k++) begin
        if ((k != b) && m_op_valid[k] && m_op_urgent[k] && (m_op_code[k*3+:3] == OP_WRITE)) begin
          write_others_q[b] <= 1'b1;
        end
      end
    end
  end

  // A reservation late in the previous cycle holds every urgent lookup of
  // its set but its own request from the pick
  function automatic bit reserve_holds(int b, int e);
    return late_p1[b] && (e != int'(late_entry_p1[b*ENTRY_W+:ENTRY_W])) &&
        (entries[e].set == late_set_p1[b*SET_W+:SET_W]);
  endfunction

  function automatic bit bank_urgent(int b, int e);
    return urgent_vector[b*NUM_PARTITIONS+int'(entries[e].partition)];
  endfunction

  function automatic bit class_ok(int b, int e);
    return bank_urgent(b, e) &&
        (!entry_retry[e] || grant_hold[b*NUM_PARTITIONS+int'(entries[e].partition)]);
  endfunction

  // An op already at the bank input is not held back by a reservation
  function automatic bit still_ok(int b, int e);
    return class_ok(b, e) && !reserve_holds(b, e);
  endfunction

  task automatic judge_order();
    for (int b = 0; b < NUM_BANKS; b++) begin
      automatic bit presented = m_op_valid[b] === 1'b1;
      automatic int now = int'(m_op_entry[b*ENTRY_W+:ENTRY_W]);
      automatic bit used_departure = 1'b0;

      // Result of the previous pick
      if (expect_kind[b] != EXPECT_NONE) begin
        automatic bit as_expected;
        automatic bit excused;
        if (expect_kind[b] == EXPECT_HELD) begin
          as_expected = presented && (now == expect_held[b]);
        end else begin
          as_expected = presented && (now == expect_entry[b]);
        end
        excused = 1'b0;
        if (!as_expected && expect_group_hold[b]) begin
          excused = !presented || (now == expect_held[b]);
        end
        if (!as_expected && expect_write_slot[b]) begin
          excused = excused || !presented || (now == expect_held[b]) || (now == expect_read[b]);
        end
        if (!as_expected && expect_no_grant[b]) begin
          excused = excused || !presented;
        end
        used_departure = !as_expected && excused;
        if (!as_expected && !excused) begin
          if (expect_kind[b] == EXPECT_HELD) begin
            $error(
                "admit: bank %0d dropped urgent entry %0d although no older urgent lookup was a candidate",
                b, expect_held[b]);
          end else if (presented) begin
            $error("admit: bank %0d presents entry %0d, the oldest urgent candidate was entry %0d",
                   b, now, expect_entry[b]);
          end else begin
            $error("admit: bank %0d idle, the oldest urgent candidate was entry %0d", b,
                   expect_entry[b]);
          end
        end
      end
      departure_history[b] <= {departure_history[b][6:0], used_departure};

      // Candidates of this cycle's pick
      expect_kind[b] = EXPECT_NONE;
      expect_entry[b] = NO_ENTRY;
      expect_held[b] = NO_ENTRY;
      expect_read[b] = NO_ENTRY;
      expect_group_hold[b] = 1'b0;
      expect_write_slot[b] = 1'b0;
      expect_no_grant[b] = 1'b0;
      if (!cfg_init_done) continue;
      begin
        automatic int best = NO_ENTRY;
        automatic int best_read = NO_ENTRY;
        automatic int held = NO_ENTRY;
        automatic bit held_ok = 1'b0;
        automatic bit held_write = 1'b0;
        automatic longint blocker = 64'h7fff_ffff_ffff_ffff;

        if (presented) begin
          held = now;
          held_write = (m_op_code[b*3+:3] == OP_WRITE);
          held_ok = !taken[b] && is_lookup(m_op_code[b*3+:3]) && entries[now].valid &&
              class_ok(b, now);
        end

        for (int e = 0; e < REQ_ENTRIES; e++) begin
          automatic bit candidate;
          if (!entries[e].valid || (int'(entries[e].bank) != b) || (presented && (e == now)))
            continue;
          candidate = req_urgent_q[e] ||
              (newest_valid && newest_urgent && (int'(newest_bank) == b) && (e == int'(req_entry_q))) ||
              (drop_q[b] && drop_urgent_q[b] && (e == int'(drop_entry_q[b*ENTRY_W+:ENTRY_W])));
          if (!candidate || !still_ok(b, e)) continue;
          if ((best == NO_ENTRY) || (entries[e].order < entries[best].order)) best = e;
          if (!entries[e].write &&
              ((best_read == NO_ENTRY) || (entries[e].order < entries[best_read].order))) begin
            best_read = e;
          end
        end

        // Group winners that fail the second stage with urgent entries behind.
        // A group whose winner is at the input offers the entry after it.
        for (int first = 0; first < REQ_ENTRIES; first += GROUP_SIZE) begin
          automatic int winner = NO_ENTRY;
          automatic int runner = NO_ENTRY;
          automatic int members = 0;
          automatic int offered;
          automatic int behind;
          for (int e = first; e < first + GROUP_SIZE; e++) begin
            if (!req_urgent_q[e] || !entries[e].valid || (int'(entries[e].bank) != b)) continue;
            members++;
            if ((winner == NO_ENTRY) || (entries[e].order < entries[winner].order)) begin
              runner = winner;
              winner = e;
            end else if ((runner == NO_ENTRY) || (entries[e].order < entries[runner].order)) begin
              runner = e;
            end
          end
          if (presented && (winner == now)) begin
            offered = runner;
            behind  = members - 2;
          end else begin
            offered = winner;
            behind  = members - 1;
          end
          if ((offered != NO_ENTRY) && (behind > 0) && (!still_ok(
                  b, offered
              ) || entries[offered].write) && (entries[offered].order < blocker)) begin
            blocker = entries[offered].order;
          end
        end

        if (best != NO_ENTRY) begin
          if (held_ok && (entries[held].order < entries[best].order)) begin
            expect_kind[b] = EXPECT_HELD;
          end else begin
            expect_kind[b] = EXPECT_ENTRY;
          end
        end else if (held_ok) begin
          expect_kind[b] = EXPECT_HELD;
        end
        expect_entry[b] = best;
        expect_held[b]  = held;
        expect_read[b]  = best_read;
        if (best != NO_ENTRY) begin
          expect_group_hold[b] = blocker < entries[best].order;
          expect_write_slot[b] = entries[best].write || held_write;
          expect_no_grant[b] = taken[b] && entry_retry[best] &&
              !grant_now[b*NUM_PARTITIONS+int'(entries[best].partition)];
        end else begin
          expect_write_slot[b] = held_write;
        end
      end
    end
  endtask

  always_ff @(posedge clk) begin
    req_urgent_q <= req_urgent;
    drop_q       <= rules_off ? '0 : drop_valid;
    drop_entry_q <= drop_entry;
    req_entry_q  <= s_req_entry;
    for (int b = 0; b < NUM_BANKS; b++) begin
      drop_urgent_q[b] <= is_lookup(m_op_code[b*3+:3]) && entries[m_op_entry[b*ENTRY_W+:ENTRY_W]
          ].valid && bank_urgent(b, int'(m_op_entry[b*ENTRY_W+:ENTRY_W]));
    end
  end

  // The reference is read only here, so it is updated in place
  always @(posedge clk) begin
    if (rules_off) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        expect_kind[b] = EXPECT_NONE;
        departure_history[b] <= '0;
      end
    end else begin
      judge_order();
    end
    if (!rst_n) begin
      for (int e = 0; e < REQ_ENTRIES; e++) entries[e].valid = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) flight[b].delete();
      order_count = 0;
    end else begin
      // Takes: chain order and pairing record
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (taken[b]) begin
          automatic int e = int'(m_op_entry[b*ENTRY_W+:ENTRY_W]);
          automatic logic [2:0] code = m_op_code[b*3+:3];
          if (!entries[e].valid) begin
            $error("admit: bank %0d took entry %0d, which holds no request", b, e);
          end else if ((code == OP_READ) || (code == OP_WRITE)) begin
            for (int j = 0; j < REQ_ENTRIES; j++) begin
              if ((j != e) && entries[j].valid && (entries[j].order < entries[e].order) &&
                  (entries[j].bank == entries[e].bank) && (entries[j].set == entries[e].set)) begin
                if ((entries[j].partition == entries[e].partition) && !entries[j].effect) begin
                  $error(
                      "admit: entry %0d dispatched before older entry %0d of its partition and set took effect",
                      e, j);
                end
                if ((entries[j].write == entries[e].write) && (entries[j].id == entries[e].id) &&
                    (entries[j].tag == entries[e].tag)) begin
                  $error(
                      "admit: entry %0d dispatched before older entry %0d of its line and ID completed",
                      e, j);
                end
              end
            end
          end
          flight[b].push_back('{entry: m_op_entry[b*ENTRY_W+:ENTRY_W], code: code});
        end
      end

      // Outcomes: one for every taken op, in take order
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (s_out_valid[b]) begin
          if (flight[b].size() == 0) begin
            $error("admit: bank %0d outcome with no op in flight", b);
          end else begin
            automatic flight_t head = flight[b].pop_front();
            automatic logic [2:0] outcome = s_out_code[b*3+:3];
            if (head.entry != s_out_entry[b*ENTRY_W+:ENTRY_W]) begin
              $error("admit: bank %0d outcome for entry %0d, op in flight is entry %0d", b,
                     s_out_entry[b*ENTRY_W+:ENTRY_W], head.entry);
            end else if (((head.code == OP_READ) || (head.code == OP_WRITE)) &&
                         (outcome != OUT_RETRY) && (outcome != OUT_RETRY_WBB)) begin
              entries[head.entry].effect = 1'b1;
            end
          end
        end
      end

      // Completions
      if (s_done_valid) begin
        if (!entries[s_done_entry].valid) begin
          $error("admit: completion of entry %0d, which holds no request", s_done_entry);
        end
        entries[s_done_entry].valid = 1'b0;
      end

      // New requests
      if (s_req_valid) begin
        if (entries[s_req_entry].valid && !(s_done_valid && (s_done_entry == s_req_entry))) begin
          $error("admit: request in entry %0d, which is still busy", s_req_entry);
        end
        entries[s_req_entry] = '{
            valid: 1'b1,
            order: order_count,
            write: s_req_write,
            partition: s_req_partition,
            id: s_req_id,
            bank: s_req_bank,
            set: s_req_set,
            tag: s_req_tag,
            effect: 1'b0
        };
        order_count = order_count + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pool turns
  // ---------------------------------------------------------------------------
  // Turns go round the retried entries of a bank, so a retried entry waits
  // for at most REQ_ENTRIES - 1 turns of other entries
  logic [NUM_BANKS-1:0] turn_valid_q;
  int turns_passed[REQ_ENTRIES];

  always_ff @(posedge clk) turn_valid_q <= rst_n ? turn_valid : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < REQ_ENTRIES; e++) turns_passed[e] <= 0;
    end else begin
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        automatic int b = (NUM_BANKS == 1) ? 0 : int'(entries[e].bank);
        automatic bit started = turn_valid[b] && !turn_valid_q[b];
        automatic int owner = int'(turn_entry[b*ENTRY_W+:ENTRY_W]);
        if (!entries[e].valid || !entry_retry[e] || (started && owner == e)) begin
          turns_passed[e] <= 0;
        end else if (started) begin
          turns_passed[e] <= turns_passed[e] + 1;
        end
      end
    end
  end

  for (genvar e = 0; e < REQ_ENTRIES; e++) begin : g_turn
    a_turn_bound :
    assert property (@(posedge clk) disable iff (rules_off) turns_passed[e] < REQ_ENTRIES)
    else $error("admit: retried entry %0d passed over by %0d pool turns", e, turns_passed[e]);
  end

  // ---------------------------------------------------------------------------
  // Set reservations
  // ---------------------------------------------------------------------------
  // A reservation names a request of its bank, partition and set that is in
  // the request table and not in flight, so it never outlives its entry. No
  // op of another partition is picked for the set while it stands, and a
  // reserved read at the bank input is replaced only by an urgent lookup.
  // A due reservation lets no pick load another op, so the bank takes at
  // most the op at its input in the first due cycle before the reserved
  // request. Flagged requests take the reservation in turn, so a flagged
  // request waits for at most REQ_ENTRIES - 1 reservations of other
  // requests.
  bit in_flight[REQ_ENTRIES];
  logic [NUM_BANKS-1:0] reserve_valid_q;
  logic [NUM_BANKS-1:0] reserve_hold_q;
  logic [NUM_BANKS*6-1:0] reserve_partition_q;
  logic [NUM_BANKS*SET_W-1:0] reserve_set_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < REQ_ENTRIES; e++) in_flight[e] <= 1'b0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (s_out_valid[b]) in_flight[s_out_entry[b*ENTRY_W+:ENTRY_W]] <= 1'b0;
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (taken[b]) in_flight[m_op_entry[b*ENTRY_W+:ENTRY_W]] <= 1'b1;
      end
    end
    reserve_valid_q     <= rules_off ? '0 : reserve_valid;
    reserve_hold_q      <= rules_off ? '0 : reserve_hold;
    reserve_partition_q <= reserve_partition;
    reserve_set_q       <= reserve_set;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_reserve
    wire [ENTRY_W-1:0] held_entry = reserve_entry[b*ENTRY_W+:ENTRY_W];
    wire [5:0] held_partition = reserve_partition[b*6+:6];
    wire [SET_W-1:0] held_set = reserve_set[b*SET_W+:SET_W];
    bit names_entry;
    int due_takes;
    logic load_urgent_q;
    logic due_pick_q;
    logic [ENTRY_W-1:0] due_entry_q;

    always_comb begin
      automatic entry_t held = entries[held_entry];
      names_entry = held.valid && !in_flight[held_entry] && (held.partition == held_partition) &&
          (held.set == held_set) && ((NUM_BANKS == 1) || (int'(held.bank) == b));
    end

    // Takes of other ops picked in the weighted class while the reservation
    // is due, and the pick of a due cycle with the entry it may load. An op
    // picked as urgent stays counted as urgent when its mark is cleared.
    wire load_urgent = pick_q[b] ? m_op_urgent[b] : load_urgent_q;

    always_ff @(posedge clk) begin
      load_urgent_q <= load_urgent;
      if (rules_off || !reserve_valid[b] || reserve_stall[b]) begin
        due_takes <= 0;
      end else if (reserve_solo[b] && taken[b] && !load_urgent &&
                   (m_op_entry[b*ENTRY_W+:ENTRY_W] != held_entry)) begin
        due_takes <= due_takes + 1;
      end
      due_pick_q  <= !rules_off && pick_valid[b] && reserve_solo[b];
      due_entry_q <= held_entry;
    end

    a_reserve_entry :
    assert property (@(posedge clk) disable iff (rules_off) reserve_valid[b] |-> names_entry)
    else $error("admit: bank %0d reservation of entry %0d outlives its request", b, held_entry);

    a_reserve_taken :
    assert property (@(posedge clk) disable iff (rules_off)
        reserve_valid[b] && taken[b] && (m_op_entry[b*ENTRY_W+:ENTRY_W] == held_entry)
        |=> !reserve_valid[b])
    else $error("admit: bank %0d reservation stands after its request was taken", b);

    a_reserve_blocks :
    assert property (@(posedge clk) disable iff (rules_off)
        pick_q[b] && !m_op_urgent[b] && reserve_hold_q[b] &&
        (m_op_set[b*SET_W+:SET_W] == reserve_set_q[b*SET_W+:SET_W]) &&
        (m_op_partition[b*6+:6] != reserve_partition_q[b*6+:6]) |-> 1'b0)
    else $error("admit: bank %0d picked set %0d, which is reserved for partition %0d", b,
                m_op_set[b*SET_W+:SET_W], reserve_partition_q[b*6+:6]);

    a_reserve_late_blocks :
    assert property (@(posedge clk) disable iff (rules_off)
        pick_q[b] && m_op_urgent[b] && late_p2[b] &&
        (m_op_set[b*SET_W+:SET_W] == late_set_p2[b*SET_W+:SET_W]) &&
        (m_op_entry[b*ENTRY_W+:ENTRY_W] != late_entry_p2[b*ENTRY_W+:ENTRY_W]) |-> 1'b0)
    else $error("admit: bank %0d picked an urgent lookup of set %0d, which a late reservation holds",
                b, m_op_set[b*SET_W+:SET_W]);

    a_reserve_due_pick :
    assert property (@(posedge clk) disable iff (rules_off)
        due_pick_q |-> m_op_urgent[b] || (m_op_entry[b*ENTRY_W+:ENTRY_W] == due_entry_q))
    else $error("admit: bank %0d loaded entry %0d while the reservation of entry %0d was due", b,
                m_op_entry[b*ENTRY_W+:ENTRY_W], due_entry_q);

    a_reserve_bound :
    assert property (@(posedge clk) disable iff (rules_off) reserve_valid[b] |-> due_takes <= 1)
    else $error("admit: bank %0d reserved entry %0d waits after %0d takes while due", b,
                held_entry, due_takes);

    // A retried read that has lost its grant is withdrawn like any other.
    // The waiting read is registered here, because the same check written
    // with ##1 and $past failed in Verilator on runs that the simulator
    // passed.
    logic stay_armed;
    logic [ENTRY_W-1:0] stay_entry;

    always_ff @(posedge clk) begin
      stay_armed <= !rules_off && reserve_hold[b] && m_op_valid[b] && !m_op_ready[b] &&
          !m_op_urgent[b] && (m_op_entry[b*ENTRY_W+:ENTRY_W] == held_entry) &&
          (m_op_code[b*3+:3] == OP_READ) &&
          (!entry_retry[held_entry] || grant_hold[b*NUM_PARTITIONS+int'(held_partition)]);
      stay_entry <= held_entry;
    end

    a_reserve_stays :
    assert property (@(posedge clk) disable iff (rules_off)
        stay_armed && reserve_valid[b] |-> m_op_valid[b] &&
        ((m_op_entry[b*ENTRY_W+:ENTRY_W] == stay_entry) || m_op_urgent[b]))
    else $error("admit: bank %0d replaced reserved entry %0d at its input by a weighted op", b,
                stay_entry);

    c_reserve :
    cover property (@(posedge clk) disable iff (rules_off)
        reserve_valid[b] && taken[b] && (m_op_entry[b*ENTRY_W+:ENTRY_W] == held_entry));
  end

  // Reservations passed to other requests while an entry is flagged
  int reserve_turns[REQ_ENTRIES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < REQ_ENTRIES; e++) reserve_turns[e] <= 0;
    end else begin
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        automatic int b = (NUM_BANKS == 1) ? 0 : int'(entries[e].bank);
        automatic bit started = reserve_valid[b] && !reserve_valid_q[b];
        automatic int owner = int'(reserve_entry[b*ENTRY_W+:ENTRY_W]);
        if (!entries[e].valid || !reserve_flag[e] || (started && owner == e)) begin
          reserve_turns[e] <= 0;
        end else if (started) begin
          reserve_turns[e] <= reserve_turns[e] + 1;
        end
      end
    end
  end

  for (genvar e = 0; e < REQ_ENTRIES; e++) begin : g_reserve_turn
    a_reserve_turn :
    assert property (@(posedge clk) disable iff (rules_off) reserve_turns[e] < REQ_ENTRIES)
    else
      $error("admit: flagged entry %0d passed over by %0d set reservations", e, reserve_turns[e]);
  end

endmodule


bind hw_l2_admit hw_l2_admit_chk #(
    .NUM_BANKS     (NUM_BANKS),
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .REQ_ENTRIES   (REQ_ENTRIES),
    .ENTRY_W       (ENTRY_W),
    .BANK_W        (BANK_W),
    .SET_W         (SET_W),
    .TAG_W         (TAG_W),
    .WIN_SLOTS     (WIN_SLOTS),
    .WEIGHT_W      (WEIGHT_W)
) u_hw_l2_admit_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_req_valid      (s_req_valid),
    .s_req_entry      (s_req_entry),
    .s_req_write      (s_req_write),
    .s_req_partition  (s_req_partition),
    .s_req_id         (s_req_id),
    .s_req_bank       (s_req_bank),
    .s_req_set        (s_req_set),
    .s_req_tag        (s_req_tag),
    .s_done_valid     (s_done_valid),
    .s_done_entry     (s_done_entry),
    .m_op_valid       (m_op_valid),
    .m_op_ready       (m_op_ready),
    .m_op_entry       (m_op_entry),
    .m_op_code        (m_op_code),
    .m_op_partition   (m_op_partition),
    .m_op_set         (m_op_set),
    .m_op_urgent      (m_op_urgent),
    .s_out_valid      (s_out_valid),
    .s_out_entry      (s_out_entry),
    .s_out_code       (s_out_code),
    .s_window_valid   (s_window_valid),
    .s_window_set     (s_window_set),
    .cfg_init_done    (cfg_init_done),
    .pick_valid       (pick_valid),
    .req_urgent       (req_urgent),
    .entry_retry      (entry_retry),
    .urgent_vector    (urgent_vector),
    .grant_hold       (grant_hold),
    .grant_now        (grant_now),
    .newest_valid     (newest_valid_reg),
    .newest_urgent    (newest_urgent_reg),
    .newest_bank      (newest_bank_reg),
    .drop_valid       (drop_valid),
    .drop_entry       (drop_entry),
    .turn_valid       (turn_valid_reg),
    .turn_entry       (turn_entry_reg),
    .reserve_valid    (reserve_valid_reg),
    .reserve_entry    (reserve_entry_reg),
    .reserve_partition(reserve_partition_reg),
    .reserve_set      (reserve_set_reg),
    .reserve_flag     (entry_watch),
    .write_claim      (write_claim_reg),
    .weight           (weight_reg)
);
