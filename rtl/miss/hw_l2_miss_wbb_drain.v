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
  // Waiter choice
  // ===========================================================================
  // The waiter is chosen one cycle ahead of the entry it forces, so the oldest
  // entry search starts from flops
  reg                 fill_waiting;
  reg [    MSHRS-1:0] fill_short;
  reg [   PART_W-1:0] fill_wait_part;
  reg [MSHR_BITS-1:0] fill_wait_mshr;
  reg [          1:0] drain_pick_kind;
  reg                 drain_pick_valid;
  reg [   PART_W-1:0] drain_pick_part;

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      fill_short[i] = fill_eligible[i] && (fill_two[i] ? !free_two : !free_one);
    end
    fill_waiting   = |fill_short;
    fill_wait_part = {PART_W{1'b0}};
    fill_wait_mshr = {MSHR_BITS{1'b0}};
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (fill_short[i]) begin
        fill_wait_part = mshr_partition[i*PART_W+:PART_W];
        fill_wait_mshr = i[MSHR_BITS-1:0];
      end
    end

    // Rotating choice among the three kinds of waiter
    drain_pick_valid = 1'b0;
    drain_pick_kind  = WAITER_FILL;
    drain_pick_part  = {PART_W{1'b0}};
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
            if (walk_wait) begin
              drain_pick_valid = 1'b1;
              drain_pick_kind  = WAITER_WALK;
            end
          end
          default: begin
            if (around_wait) begin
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
