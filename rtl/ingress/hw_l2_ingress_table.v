// =============================================================================
// hw_l2_ingress_table.v : request table entries, ages and same-ID chains
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_ingress_table #(
    parameter integer NUM_PARTITIONS = 64,
    parameter integer REQ_ENTRIES    = 128,
    // Derived widths
    parameter integer ENTRY_W        = $clog2(REQ_ENTRIES),
    parameter integer KEY_W          = ENTRY_W + 1,
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer ID_W           = `HW_L2_S_ID_W
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // Allocation
    output wire                           alloc_ready,
    output wire [            ENTRY_W-1:0] alloc_entry,
    input  wire                           alloc_valid,
    input  wire                           alloc_write,
    input  wire [               ID_W-1:0] alloc_id,
    input  wire [             PART_W-1:0] alloc_partition,
    input  wire                           alloc_counted,
    input  wire [                    7:0] alloc_len,
    input  wire                           alloc_error,
    // Configuration
    input  wire [     NUM_PARTITIONS-1:0] cfg_latency_class,
    // Bank response taken
    input  wire                           take_valid,
    input  wire [            ENTRY_W-1:0] take_entry,
    input  wire [                    1:0] take_resp,
    input  wire                           take_sent,
    // W beats of a refused write all taken
    input  wire                           werr_valid,
    input  wire [            ENTRY_W-1:0] werr_entry,
    // R channel events
    input  wire                           r_pick_valid,
    input  wire [            ENTRY_W-1:0] r_pick_entry,
    input  wire                           r_queue_valid,
    input  wire [            ENTRY_W-1:0] r_queue_entry,
    input  wire                           r_send_valid,
    input  wire [            ENTRY_W-1:0] r_send_entry,
    input  wire                           r_free_valid,
    input  wire [            ENTRY_W-1:0] r_free_entry,
    // B channel events
    input  wire                           b_pick_valid,
    input  wire [            ENTRY_W-1:0] b_pick_entry,
    input  wire                           b_queue_valid,
    input  wire [            ENTRY_W-1:0] b_queue_entry,
    input  wire                           b_send_valid,
    input  wire [            ENTRY_W-1:0] b_send_entry,
    input  wire                           b_free_valid,
    input  wire [            ENTRY_W-1:0] b_free_entry,
    // Entry state
    output wire [        REQ_ENTRIES-1:0] entry_write,
    output wire [        REQ_ENTRIES-1:0] entry_error,
    output wire [        REQ_ENTRIES-1:0] entry_head,
    output wire [   REQ_ENTRIES*ID_W-1:0] entry_id,
    output wire [      REQ_ENTRIES*8-1:0] entry_len,
    output wire [      REQ_ENTRIES*2-1:0] entry_resp,
    output wire [  REQ_ENTRIES*KEY_W-1:0] entry_key,
    output wire [  REQ_ENTRIES*KEY_W-1:0] entry_key_next,
    output wire [  REQ_ENTRIES*KEY_W-1:0] entry_order,
    output wire [        REQ_ENTRIES-1:0] r_candidate,
    output wire [        REQ_ENTRIES-1:0] b_candidate,
    output wire [        REQ_ENTRIES-1:0] entry_waiting,
    output wire [        REQ_ENTRIES-1:0] entry_succ_valid,
    output wire [REQ_ENTRIES*ENTRY_W-1:0] entry_succ,
    // Occupancy
    output wire [              ENTRY_W:0] free_count_next,
    output wire                           r_free_counted,
    output wire [             PART_W-1:0] r_free_partition,
    output wire                           b_free_counted,
    output wire [             PART_W-1:0] b_free_partition
);

  localparam integer PART_SPAN = 1 << PART_W;
  localparam [ENTRY_W:0] ENTRY_COUNT = REQ_ENTRIES[ENTRY_W:0];
  localparam [REQ_ENTRIES-1:0] FREE_AFTER_RESET = {{(REQ_ENTRIES - 1) {1'b1}}, 1'b0};

  integer                           i;

  // ---------------------------------------------------------------------------
  // Entry registers
  // ---------------------------------------------------------------------------
  reg     [        REQ_ENTRIES-1:0] valid_reg;
  reg     [        REQ_ENTRIES-1:0] ready_reg;
  reg     [        REQ_ENTRIES-1:0] picked_reg;
  reg     [        REQ_ENTRIES-1:0] sent_reg;
  reg     [        REQ_ENTRIES-1:0] head_drain_reg;
  reg     [        REQ_ENTRIES-1:0] head_bypass_reg;
  reg     [        REQ_ENTRIES-1:0] succ_valid_reg;
  reg     [        REQ_ENTRIES-1:0] valid_next;
  reg     [        REQ_ENTRIES-1:0] ready_next;
  reg     [        REQ_ENTRIES-1:0] picked_next;
  reg     [        REQ_ENTRIES-1:0] sent_next;
  reg     [        REQ_ENTRIES-1:0] head_drain_next;
  reg     [        REQ_ENTRIES-1:0] head_bypass_next;
  reg     [        REQ_ENTRIES-1:0] succ_valid_next;

  reg     [        REQ_ENTRIES-1:0] write_reg;
  reg     [        REQ_ENTRIES-1:0] error_reg;
  reg     [        REQ_ENTRIES-1:0] counted_reg;
  reg     [        REQ_ENTRIES-1:0] lc_reg;
  reg     [        REQ_ENTRIES-1:0] lc_next;
  reg     [        REQ_ENTRIES-1:0] lc_held;
  reg     [   REQ_ENTRIES*ID_W-1:0] id_reg;
  reg     [ REQ_ENTRIES*PART_W-1:0] part_reg;
  reg     [      REQ_ENTRIES*8-1:0] len_reg;
  reg     [      REQ_ENTRIES*2-1:0] resp_reg;
  reg     [REQ_ENTRIES*ENTRY_W-1:0] rank_reg;
  reg     [REQ_ENTRIES*ENTRY_W-1:0] rank_next;
  reg     [REQ_ENTRIES*ENTRY_W-1:0] rank_held;
  reg     [REQ_ENTRIES*ENTRY_W-1:0] succ_reg;

  reg     [              ENTRY_W:0] used_reg;
  reg     [              ENTRY_W:0] used_next;

  // ---------------------------------------------------------------------------
  // Event decode
  // ---------------------------------------------------------------------------
  wire    [        REQ_ENTRIES-1:0] alloc_hit;
  wire    [        REQ_ENTRIES-1:0] take_hit;
  wire    [        REQ_ENTRIES-1:0] werr_hit;
  wire    [        REQ_ENTRIES-1:0] pick_hit;
  wire    [        REQ_ENTRIES-1:0] send_hit;
  wire    [        REQ_ENTRIES-1:0] free_hit;
  wire    [        REQ_ENTRIES-1:0] drain_notify;
  wire    [        REQ_ENTRIES-1:0] bypass_notify;

  // Predecessor of each entry in its ID's chain. Every entry compares the
  // queue and send events with its own predecessor, so no successor lookup
  // sits behind the bank response select.
  reg     [        REQ_ENTRIES-1:0] has_pred_reg;
  reg     [REQ_ENTRIES*ENTRY_W-1:0] pred_reg;

  // The events are registered and compared a cycle later, so the bank response
  // select stays off the flag registers. The bypass flag of the next cycle
  // includes the late compare, so a successor may bypass exactly when it could
  // before. The picks see the drain flag a cycle later, which the same-ID
  // chain of the drain covers. An event in the cycle of a successor's link
  // reaches it the same way.
  reg                               event_r_queue_reg;
  reg                               event_r_send_reg;
  reg     [            ENTRY_W-1:0] event_r_queue_entry_reg;
  reg     [            ENTRY_W-1:0] event_r_send_entry_reg;
  reg                               event_b_queue_reg;
  reg                               event_b_send_reg;
  reg     [            ENTRY_W-1:0] event_b_queue_entry_reg;
  reg     [            ENTRY_W-1:0] event_b_send_entry_reg;
  wire    [        REQ_ENTRIES-1:0] late_drain;
  wire    [        REQ_ENTRIES-1:0] late_bypass;
  wire    [        REQ_ENTRIES-1:0] head_bypass;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_r_queue_reg <= 1'b0;
      event_r_send_reg  <= 1'b0;
      event_b_queue_reg <= 1'b0;
      event_b_send_reg  <= 1'b0;
    end else begin
      event_r_queue_reg <= r_queue_valid;
      event_r_send_reg  <= r_send_valid;
      event_b_queue_reg <= b_queue_valid;
      event_b_send_reg  <= b_send_valid;
    end
  end

  always @(posedge clk) begin
    event_r_queue_entry_reg <= r_queue_entry;
    event_r_send_entry_reg  <= r_send_entry;
    event_b_queue_entry_reg <= b_queue_entry;
    event_b_send_entry_reg  <= b_send_entry;
  end

  assign head_bypass = head_bypass_reg | late_bypass;

  // ---------------------------------------------------------------------------
  // Same-ID chain link, one cycle after acceptance
  // ---------------------------------------------------------------------------
  // The predecessor is the tail of the chain of the new request's ID and
  // channel: the one valid entry of that key without a successor. Entries
  // accepted in this cycle are written at its end, so they are never seen.
  reg                    link_valid_reg;
  reg  [    ENTRY_W-1:0] link_entry_reg;
  reg                    link_write_reg;
  reg  [       ID_W-1:0] link_id_reg;

  wire [REQ_ENTRIES-1:0] link_match;
  wire                   link_found;
  wire                   link_pred_picked;
  wire                   link_pred_sent;
  wire                   link_head_drain;
  wire                   link_head_bypass;
  wire [REQ_ENTRIES-1:0] link_select;


  assign link_found       = |link_match;
  assign link_pred_picked = |(link_match & picked_reg);
  assign link_pred_sent   = |(link_match & sent_reg);
  assign link_head_drain  = !link_found || link_pred_picked;
  assign link_head_bypass = !link_found || link_pred_sent;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_valid_reg <= 1'b0;
    end else begin
      link_valid_reg <= alloc_valid;
    end
  end

  always @(posedge clk) begin
    link_entry_reg <= alloc_entry;
    link_write_reg <= alloc_write;
    link_id_reg    <= alloc_id;
  end

  reg     [ENTRY_W-1:0] link_pred;
  integer               link_index;
  always @* begin
    link_pred = {ENTRY_W{1'b0}};
    for (link_index = 0; link_index < REQ_ENTRIES; link_index = link_index + 1) begin
      if (link_match[link_index]) begin
        link_pred = link_pred | link_index[ENTRY_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      has_pred_reg <= {REQ_ENTRIES{1'b0}};
    end else begin
      has_pred_reg <= (has_pred_reg & ~alloc_hit) |
          ((link_valid_reg && link_found) ? link_select : {REQ_ENTRIES{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (link_valid_reg) begin
      pred_reg[link_entry_reg*ENTRY_W+:ENTRY_W] <= link_pred;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry state update
  // ---------------------------------------------------------------------------
  genvar e;
  generate
    for (e = 0; e < REQ_ENTRIES; e = e + 1) begin : g_entry
      localparam [ENTRY_W-1:0] INDEX = e;

      assign link_match[e] = link_valid_reg && valid_reg[e] && !succ_valid_reg[e] &&
          (write_reg[e] == link_write_reg) && (id_reg[e*ID_W+:ID_W] == link_id_reg) &&
          (link_entry_reg != INDEX);

      assign link_select[e] = (link_entry_reg == INDEX);
      assign alloc_hit[e] = alloc_valid && (alloc_entry == INDEX);
      assign take_hit[e] = take_valid && (take_entry == INDEX);
      assign werr_hit[e] = werr_valid && (werr_entry == INDEX);
      assign pick_hit[e] = (r_pick_valid && (r_pick_entry == INDEX)) ||
          (b_pick_valid && (b_pick_entry == INDEX));
      assign send_hit[e] = (r_send_valid && (r_send_entry == INDEX)) ||
          (b_send_valid && (b_send_entry == INDEX));
      assign free_hit[e] = (r_free_valid && (r_free_entry == INDEX)) ||
          (b_free_valid && (b_free_entry == INDEX));
      wire [ENTRY_W-1:0] my_pred = pred_reg[e*ENTRY_W+:ENTRY_W];

      assign late_bypass[e] = has_pred_reg[e] &&
          ((event_r_send_reg && (event_r_send_entry_reg == my_pred)) ||
           (event_b_send_reg && (event_b_send_entry_reg == my_pred)));
      assign late_drain[e] = late_bypass[e] || (has_pred_reg[e] &&
          ((event_r_queue_reg && (event_r_queue_entry_reg == my_pred)) ||
           (event_b_queue_reg && (event_b_queue_entry_reg == my_pred))));
      assign bypass_notify[e] = late_bypass[e] ||
          (link_valid_reg && link_head_bypass && (link_entry_reg == INDEX));
      assign drain_notify[e] = bypass_notify[e] || late_drain[e] ||
          (link_valid_reg && link_head_drain && (link_entry_reg == INDEX));

      assign entry_key[e*KEY_W+:KEY_W] = {lc_reg[e], ~rank_reg[e*ENTRY_W+:ENTRY_W]};
      assign entry_key_next[e*KEY_W+:KEY_W] = {lc_held[e], ~rank_held[e*ENTRY_W+:ENTRY_W]};
      // Releases keep the order of the remaining entries, so the pick sorts on
      // the registered ranks and classes. A class change reaches the order
      // a cycle after the keys.
      assign entry_order[e*KEY_W+:KEY_W] = {lc_reg[e], ~rank_reg[e*ENTRY_W+:ENTRY_W]};
    end
  endgenerate

  always @* begin
    valid_next = (valid_reg & ~free_hit) | alloc_hit;
    ready_next = (ready_reg | werr_hit | (take_sent ? {REQ_ENTRIES{1'b0}} : take_hit)) & ~alloc_hit;
    picked_next = (picked_reg | pick_hit | send_hit) & ~alloc_hit;
    sent_next = (sent_reg | send_hit) & ~alloc_hit;
    head_drain_next = (head_drain_reg | drain_notify) & ~alloc_hit;
    head_bypass_next = (head_bypass_reg | bypass_notify) & ~alloc_hit;
    succ_valid_next = (succ_valid_reg | link_match) & ~alloc_hit;

    // A refused read is answered from the table alone
    if (alloc_error && !alloc_write) begin
      ready_next = ready_next | alloc_hit;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg       <= {REQ_ENTRIES{1'b0}};
      ready_reg       <= {REQ_ENTRIES{1'b0}};
      picked_reg      <= {REQ_ENTRIES{1'b0}};
      sent_reg        <= {REQ_ENTRIES{1'b0}};
      head_drain_reg  <= {REQ_ENTRIES{1'b0}};
      head_bypass_reg <= {REQ_ENTRIES{1'b0}};
      succ_valid_reg  <= {REQ_ENTRIES{1'b0}};
    end else begin
      valid_reg       <= valid_next;
      ready_reg       <= ready_next;
      picked_reg      <= picked_next;
      sent_reg        <= sent_next;
      head_drain_reg  <= head_drain_next;
      head_bypass_reg <= head_bypass_next;
      succ_valid_reg  <= succ_valid_next;
    end
  end

  // Request fields
  always @(posedge clk) begin
    for (i = 0; i < REQ_ENTRIES; i = i + 1) begin
      if (alloc_hit[i]) begin
        write_reg[i]               <= alloc_write;
        error_reg[i]               <= alloc_error;
        counted_reg[i]             <= alloc_counted;
        id_reg[i*ID_W+:ID_W]       <= alloc_id;
        part_reg[i*PART_W+:PART_W] <= alloc_partition;
        len_reg[i*8+:8]            <= alloc_len;
        resp_reg[i*2+:2]           <= alloc_error ? `HW_L2_RESP_SLVERR : `HW_L2_RESP_OKAY;
      end else if (take_hit[i]) begin
        resp_reg[i*2+:2] <= take_resp;
      end

      if (link_match[i]) begin
        succ_reg[i*ENTRY_W+:ENTRY_W] <= link_entry_reg;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Latency class of each entry, from the current configuration
  // ---------------------------------------------------------------------------
  wire [PART_SPAN-1:0] lc_by_part;

  genvar p;
  generate
    for (p = 0; p < PART_SPAN; p = p + 1) begin : g_lc_pad
      if (p < NUM_PARTITIONS) begin : g_used
        assign lc_by_part[p] = cfg_latency_class[p];
      end else begin : g_unused
        assign lc_by_part[p] = 1'b0;
      end
    end
  endgenerate

  // The next keys of held entries leave the allocation out, which is never a
  // candidate, to keep the address handshake off the pick's first stage
  always @* begin
    for (i = 0; i < REQ_ENTRIES; i = i + 1) begin
      lc_held[i] = lc_by_part[part_reg[i*PART_W+:PART_W]];
      lc_next[i] = alloc_hit[i] ? lc_by_part[alloc_partition] : lc_held[i];
    end
  end

  always @(posedge clk) begin
    lc_reg <= lc_next;
  end

  // ---------------------------------------------------------------------------
  // Ages
  // ---------------------------------------------------------------------------
  // The rank of a valid entry is the number of older valid entries, so the
  // oldest has rank 0. A release lowers every younger rank by one, and up to
  // two entries (one R, one B) are released per cycle.
  wire [ENTRY_W-1:0] r_free_rank;
  wire [ENTRY_W-1:0] b_free_rank;
  wire [  ENTRY_W:0] release_count;
  reg  [ENTRY_W-1:0] rank;

  assign r_free_rank   = rank_reg[r_free_entry*ENTRY_W+:ENTRY_W];
  assign b_free_rank   = rank_reg[b_free_entry*ENTRY_W+:ENTRY_W];
  assign release_count = {{ENTRY_W{1'b0}}, r_free_valid} + {{ENTRY_W{1'b0}}, b_free_valid};

  always @* begin
    for (i = 0; i < REQ_ENTRIES; i = i + 1) begin
      rank = rank_reg[i*ENTRY_W+:ENTRY_W];
      if (r_free_valid && (rank > r_free_rank)) begin
        rank = rank - 1'b1;
      end
      if (b_free_valid && (rank_reg[i*ENTRY_W+:ENTRY_W] > b_free_rank)) begin
        rank = rank - 1'b1;
      end
      rank_held[i*ENTRY_W+:ENTRY_W] = rank;
      if (alloc_hit[i]) begin
        rank = used_reg[ENTRY_W-1:0] - release_count[ENTRY_W-1:0];
      end
      rank_next[i*ENTRY_W+:ENTRY_W] = rank;
    end
  end

  always @(posedge clk) begin
    rank_reg <= rank_next;
  end

  always @* begin
    used_next = used_reg + {{ENTRY_W{1'b0}}, alloc_valid} - release_count;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= {(ENTRY_W + 1) {1'b0}};
    end else begin
      used_reg <= used_next;
    end
  end

  assign free_count_next = ENTRY_COUNT - used_next;

  // ---------------------------------------------------------------------------
  // Free entries
  // ---------------------------------------------------------------------------
  // One free entry is taken out of the free set ahead of time, so the ready
  // outputs come from a register. After reset entry 0 is already taken out.
  // When the free set is empty, an entry released in the same cycle is taken
  // directly, so the ready is high whenever an entry is free after the
  // previous cycle's handshakes and releases.
  reg  [REQ_ENTRIES-1:0] free_reg;
  reg  [REQ_ENTRIES-1:0] free_next;
  reg                    alloc_ready_reg;
  reg                    alloc_ready_next;
  reg  [    ENTRY_W-1:0] alloc_entry_reg;
  reg  [    ENTRY_W-1:0] alloc_entry_next;

  wire                   first_free_valid;
  wire [    ENTRY_W-1:0] first_free;
  // verilator lint_off UNUSEDSIGNAL
  // Every key is zero, so the tree reduces to a find-first of the free set
  wire                   first_free_key;
  // verilator lint_on UNUSEDSIGNAL
  wire                   refill;

  hw_l2_ingress_oldest #(
      .N      (REQ_ENTRIES),
      .KEY_W  (1),
      .INDEX_W(ENTRY_W)
  ) u_first_free (
      .valid     (free_reg),
      .key       ({REQ_ENTRIES{1'b0}}),
      .best_valid(first_free_valid),
      .best_index(first_free),
      .best_key  (first_free_key)
  );

  assign refill = !alloc_ready_reg || alloc_valid;

  always @* begin
    free_next        = free_reg;
    alloc_ready_next = alloc_ready_reg;
    alloc_entry_next = alloc_entry_reg;

    if (r_free_valid) begin
      free_next[r_free_entry] = 1'b1;
    end
    if (b_free_valid) begin
      free_next[b_free_entry] = 1'b1;
    end

    if (refill) begin
      alloc_ready_next = first_free_valid || r_free_valid || b_free_valid;
      if (first_free_valid) begin
        alloc_entry_next = first_free;
      end else if (r_free_valid) begin
        alloc_entry_next = r_free_entry;
      end else begin
        alloc_entry_next = b_free_entry;
      end
      if (alloc_ready_next) begin
        free_next[alloc_entry_next] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg        <= FREE_AFTER_RESET;
      alloc_ready_reg <= 1'b1;
      alloc_entry_reg <= {ENTRY_W{1'b0}};
    end else begin
      free_reg        <= free_next;
      alloc_ready_reg <= alloc_ready_next;
      alloc_entry_reg <= alloc_entry_next;
    end
  end

  assign alloc_ready      = alloc_ready_reg;
  assign alloc_entry      = alloc_entry_reg;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign entry_write      = write_reg;
  assign entry_error      = error_reg;
  assign entry_head       = head_bypass;
  assign entry_id         = id_reg;
  assign entry_len        = len_reg;
  assign entry_resp       = resp_reg;

  assign entry_waiting    = valid_reg & ready_reg & ~picked_reg;
  assign r_candidate      = entry_waiting & ~write_reg & head_drain_reg;
  assign b_candidate      = entry_waiting & write_reg & head_drain_reg;
  assign entry_succ_valid = succ_valid_reg;
  assign entry_succ       = succ_reg;

  assign r_free_counted   = r_free_valid && counted_reg[r_free_entry];
  assign r_free_partition = part_reg[r_free_entry*PART_W+:PART_W];
  assign b_free_counted   = b_free_valid && counted_reg[b_free_entry];
  assign b_free_partition = part_reg[b_free_entry*PART_W+:PART_W];

endmodule
