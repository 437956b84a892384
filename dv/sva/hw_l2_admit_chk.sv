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
    parameter int LIVENESS_BOUND = 20000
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
    input logic [          NUM_BANKS*SET_W-1:0] m_op_set,
    input logic [                NUM_BANKS-1:0] m_op_urgent,
    input logic [                NUM_BANKS-1:0] s_out_valid,
    input logic [        NUM_BANKS*ENTRY_W-1:0] s_out_entry,
    input logic [              NUM_BANKS*3-1:0] s_out_code,
    input logic [      NUM_BANKS*WIN_SLOTS-1:0] s_window_valid,
    input logic [NUM_BANKS*WIN_SLOTS*SET_W-1:0] s_window_set,
    input logic                                 cfg_init_done,
    input logic [                NUM_BANKS-1:0] pick_valid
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
    bit                dispatched;
    longint            since;
  } entry_t;

  typedef struct {
    logic [ENTRY_W-1:0] entry;
    logic [2:0]         code;
  } flight_t;

  entry_t entries[REQ_ENTRIES];
  flight_t flight[NUM_BANKS][$];
  longint order_count;
  longint cycle;

  // The reference is read only here, so it is updated in place
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < REQ_ENTRIES; e++) entries[e].valid = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) flight[b].delete();
      order_count = 0;
      cycle = 0;
    end else begin
      cycle = cycle + 1;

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
          entries[e].dispatched = 1'b1;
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
            effect: 1'b0,
            dispatched: 1'b0,
            since: cycle
        };
        order_count = order_count + 1;
      end

      // Bounded liveness: every request is dispatched at least once
      if (cfg_init_done) begin
        for (int e = 0; e < REQ_ENTRIES; e++) begin
          if (entries[e].valid && !entries[e].dispatched &&
              (cycle - entries[e].since > longint'(LIVENESS_BOUND))) begin
            $error("admit: entry %0d not dispatched within %0d cycles", e, LIVENESS_BOUND);
            entries[e].since = cycle;
          end
        end
      end
    end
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
    .WIN_SLOTS     (WIN_SLOTS)
) u_hw_l2_admit_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_req_valid    (s_req_valid),
    .s_req_entry    (s_req_entry),
    .s_req_write    (s_req_write),
    .s_req_partition(s_req_partition),
    .s_req_id       (s_req_id),
    .s_req_bank     (s_req_bank),
    .s_req_set      (s_req_set),
    .s_req_tag      (s_req_tag),
    .s_done_valid   (s_done_valid),
    .s_done_entry   (s_done_entry),
    .m_op_valid     (m_op_valid),
    .m_op_ready     (m_op_ready),
    .m_op_entry     (m_op_entry),
    .m_op_code      (m_op_code),
    .m_op_set       (m_op_set),
    .m_op_urgent    (m_op_urgent),
    .s_out_valid    (s_out_valid),
    .s_out_entry    (s_out_entry),
    .s_out_code     (s_out_code),
    .s_window_valid (s_window_valid),
    .s_window_set   (s_window_set),
    .cfg_init_done  (cfg_init_done),
    .pick_valid     (pick_valid)
);
