// =============================================================================
// hw_l2_miss_wbb_drain.v : drain waiter choice and forced write-backs
// =============================================================================

module hw_l2_miss_wbb_drain #(
    parameter integer MSHRS      = 16,
    parameter integer ENTRIES    = 16,
    parameter integer PART_W     = 6,
    parameter integer MSHR_BITS  = $clog2(MSHRS),
    parameter integer ENTRY_BITS = $clog2(ENTRIES)
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Entry views
    input  wire [        ENTRIES-1:0] pending,
    input  wire [        ENTRIES-1:0] mark,
    input  wire [ ENTRIES*PART_W-1:0] entry_partition,
    input  wire [ENTRIES*ENTRIES-1:0] block_flat,
    input  wire [ENTRIES*ENTRIES-1:0] older_flat,
    // Waiters
    input  wire [          MSHRS-1:0] fill_eligible,
    input  wire [          MSHRS-1:0] fill_two,
    input  wire [   MSHRS*PART_W-1:0] mshr_partition,
    input  wire                       free_one,
    input  wire                       free_two,
    input  wire [                1:0] drain_turn,
    input  wire                       walk_wait,
    input  wire                       around_wait,
    input  wire [         PART_W-1:0] around_part,
    input  wire                       pick_taken,
    output reg                        pick_valid_reg,
    output reg  [                1:0] pick_kind_reg,
    output reg  [         PART_W-1:0] pick_part_reg,
    output reg  [      MSHR_BITS-1:0] pick_mshr_reg,
    // Drain and waits
    input  wire                       drain_force,
    input  wire [     ENTRY_BITS-1:0] drain_entry,
    input  wire [        ENTRIES-1:0] wait_force,
    input  wire                       wait_valid,
    input  wire                       wait_retry,
    input  wire [     ENTRY_BITS-1:0] wait_entry,
    input  wire [         PART_W-1:0] wait_partition,
    input  wire [        ENTRIES-1:0] mem_wait,
    input  wire [ ENTRIES*PART_W-1:0] mem_wait_partition,
    // Memory port
    output wire [        ENTRIES-1:0] wr_forced,
    output wire                       wr_force,
    output wire [     ENTRY_BITS-1:0] wr_force_entry
);

  localparam [1:0] WAITER_FILL = 2'd0;
  localparam [1:0] WAITER_WALK = 2'd1;
  localparam [1:0] WAITER_AROUND = 2'd2;

  integer              i;
  integer              j;

  reg     [PART_W-1:0] wait_part_reg[0:ENTRIES-1];

  function [ENTRIES-1:0] oldest;
    input [ENTRIES-1:0] request;
    input [ENTRIES*ENTRIES-1:0] order;
    integer k;
    begin
      for (k = 0; k < ENTRIES; k = k + 1) begin
        oldest[k] = request[k] && ((request & order[k*ENTRIES+:ENTRIES]) == {ENTRIES{1'b0}});
      end
    end
  endfunction

  function [ENTRY_BITS-1:0] encode;
    input [ENTRIES-1:0] onehot;
    integer k;
    begin
      encode = {ENTRY_BITS{1'b0}};
      for (k = 0; k < ENTRIES; k = k + 1) begin
        if (onehot[k]) begin
          encode = encode | k[ENTRY_BITS-1:0];
        end
      end
    end
  endfunction

  // ===========================================================================
  // Partitions with entries to force
  // ===========================================================================
  // A waiter can be served when some pending entry is charged to another
  // partition. Comparing each waiter with the first pending entry alone is
  // enough, given a flag for pending entries that all share its partition.
  wire [ENTRIES-1:0] pending_first;
  reg  [ PART_W-1:0] first_part;
  reg                pending_shared;
  wire               pending_any;

  assign pending_first = pending & ~(pending -{{(ENTRIES - 1) {1'b0}}, 1'b1});
  assign pending_any   = |pending;

  always @* begin
    first_part = {PART_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (pending_first[i]) begin
        first_part = first_part | entry_partition[i*PART_W+:PART_W];
      end
    end
    pending_shared = 1'b1;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (pending[i] && (entry_partition[i*PART_W+:PART_W] != first_part)) begin
        pending_shared = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Waiter choice
  // ===========================================================================
  // The waiter is chosen one cycle ahead of the entry it forces, so the oldest
  // entry search starts from flops. A waiter whose only pending entries are
  // its own partition's is passed over, so it never holds up the waiters
  // behind it.
  reg [MSHR_BITS-1:0] fill_last_reg;
  reg [    MSHRS-1:0] fill_ready;
  reg [    MSHRS-1:0] fill_after;
  reg                 fill_waiting;
  reg [   PART_W-1:0] fill_wait_part;
  reg [MSHR_BITS-1:0] fill_wait_mshr;
  reg                 walk_ready;
  reg                 around_ready;
  reg [          1:0] drain_pick_kind;
  reg                 drain_pick_valid;
  reg [   PART_W-1:0] drain_pick_part;

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      fill_ready[i] = fill_eligible[i] && (fill_two[i] ? !free_two : !free_one) && pending_any &&
          (!pending_shared || (mshr_partition[i*PART_W+:PART_W] != first_part));
      fill_after[i] = fill_ready[i] && (i > fill_last_reg);
    end
    fill_waiting   = |fill_ready;

    // Fills round-robin from the MSHR after the one served last
    fill_wait_part = {PART_W{1'b0}};
    fill_wait_mshr = {MSHR_BITS{1'b0}};
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (fill_ready[i] && !(|fill_after)) begin
        fill_wait_part = mshr_partition[i*PART_W+:PART_W];
        fill_wait_mshr = i[MSHR_BITS-1:0];
      end
    end
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (fill_after[i]) begin
        fill_wait_part = mshr_partition[i*PART_W+:PART_W];
        fill_wait_mshr = i[MSHR_BITS-1:0];
      end
    end
    walk_ready = walk_wait && pending_any;
    around_ready = around_wait && pending_any && (!pending_shared || (around_part != first_part));

    // Rotating choice among the three kinds of waiter
    drain_pick_valid = 1'b0;
    drain_pick_kind = WAITER_FILL;
    drain_pick_part = {PART_W{1'b0}};
    for (i = 0; i < 3; i = i + 1) begin
      if (!drain_pick_valid) begin
        case ((drain_turn + i[1:0]) % 3)
          0: begin
            if (fill_waiting) begin
              drain_pick_valid = 1'b1;
              drain_pick_kind  = WAITER_FILL;
              drain_pick_part  = fill_wait_part;
            end
          end
          1: begin
            if (walk_ready) begin
              drain_pick_valid = 1'b1;
              drain_pick_kind  = WAITER_WALK;
            end
          end
          default: begin
            if (around_ready) begin
              drain_pick_valid = 1'b1;
              drain_pick_kind  = WAITER_AROUND;
              drain_pick_part  = around_part;
            end
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_last_reg <= {MSHR_BITS{1'b0}};
    end else if (pick_taken && (pick_kind_reg == WAITER_FILL)) begin
      fill_last_reg <= pick_mshr_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      pick_kind_reg  <= WAITER_FILL;
      pick_part_reg  <= {PART_W{1'b0}};
      pick_mshr_reg  <= {MSHR_BITS{1'b0}};
    end else begin
      pick_valid_reg <= drain_pick_valid;
      pick_kind_reg  <= drain_pick_kind;
      pick_part_reg  <= drain_pick_part;
      pick_mshr_reg  <= fill_wait_mshr;
    end
  end

  // ===========================================================================
  // Partition of each released data movement's wait
  // ===========================================================================
  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (wait_valid && !wait_retry && (wait_entry == i[ENTRY_BITS-1:0])) begin
        wait_part_reg[i] <= wait_partition;
      end
    end
  end

  // ===========================================================================
  // Entries to force
  // ===========================================================================
  // An entry is forced when it is marked, drained, or ahead of a waiter of
  // another partition, itself included.
  reg [ENTRIES-1:0] force_raw;

  always @* begin
    force_raw = mark;
    if (drain_force) begin
      force_raw[drain_entry] = 1'b1;
    end
    for (i = 0; i < ENTRIES; i = i + 1) begin
      for (j = 0; j < ENTRIES; j = j + 1) begin
        if (mem_wait[i] && ((i == j) || block_flat[i*ENTRIES+j]) &&
            (entry_partition[j*PART_W+:PART_W] != mem_wait_partition[i*PART_W+:PART_W])) begin
          force_raw[j] = 1'b1;
        end
        if (wait_force[i] && ((i == j) || block_flat[i*ENTRIES+j]) &&
            (entry_partition[j*PART_W+:PART_W] != wait_part_reg[i])) begin
          force_raw[j] = 1'b1;
        end
      end
    end
  end

  reg  [ENTRIES-1:0] forced_reg;
  wire [ENTRIES-1:0] forced_now;
  wire [ENTRIES-1:0] forced_oldest;

  always @(posedge clk) begin
    if (!rst_n) begin
      forced_reg <= {ENTRIES{1'b0}};
    end else begin
      forced_reg <= force_raw & pending;
    end
  end

  assign forced_now     = forced_reg & pending;
  assign forced_oldest  = oldest(forced_now, older_flat);
  assign wr_forced      = forced_now;
  assign wr_force       = |forced_now;
  assign wr_force_entry = encode(forced_oldest);

endmodule
