// =============================================================================
// hw_l2_umon_group.v : live and snapshot counters of one monitor group
// =============================================================================

module hw_l2_umon_group #(
    parameter integer NUM_WAYS = 16,
    parameter integer COUNT_W  = 32,
    parameter integer WORD_W   = 6
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // Counted access
    input  wire                        access,
    input  wire [        NUM_WAYS-1:0] hit_position,
    // Epoch end and rebinding clear
    input  wire                        snapshot,
    input  wire                        clear,
    input  wire                        clear_pending,
    // Snapshot hits for the allocator
    output wire [NUM_WAYS*COUNT_W-1:0] snap_hits,
    // Counter read
    // verilator lint_off UNUSEDSIGNAL
    // One-hot word select over the whole row, of which only counter words are used
    input  wire [   (1 << WORD_W)-1:0] rd_select,
    // verilator lint_on UNUSEDSIGNAL
    output reg  [         COUNT_W-1:0] rd_value
);

  localparam integer WORD_ACCESSES = 1;
  localparam integer WORD_ACCESSES_SNAP = 2;
  localparam integer WORD_HITS = 16;
  localparam integer WORD_HITS_SNAP = 32;

  // ===========================================================================
  // Accesses
  // ===========================================================================
  // The snapshot takes the count with this cycle's access, before a clear in
  // the same cycle
  wire [COUNT_W-1:0] accesses_value;
  wire [COUNT_W-1:0] accesses_plus;
  reg  [COUNT_W-1:0] accesses_snap_reg;

  hw_l2_umon_counter #(
      .WIDTH   (COUNT_W),
      .STEP_W  (1),
      .SATURATE(1)
  ) u_accesses (
      .clk       (clk),
      .rst_n     (rst_n),
      .step      (access),
      .clear     (snapshot || clear),
      .value     (accesses_value),
      .value_next(accesses_plus)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      accesses_snap_reg <= {COUNT_W{1'b0}};
    end else if (snapshot) begin
      accesses_snap_reg <= accesses_plus;
    end
  end

  // ===========================================================================
  // Hits per LRU position
  // ===========================================================================
  wire [NUM_WAYS*COUNT_W-1:0] hits_flat;

  genvar k;
  generate
    for (k = 0; k < NUM_WAYS; k = k + 1) begin : g_position
      wire [COUNT_W-1:0] hits_plus;
      reg  [COUNT_W-1:0] hits_snap_reg;

      hw_l2_umon_counter #(
          .WIDTH   (COUNT_W),
          .STEP_W  (1),
          .SATURATE(1)
      ) u_hits (
          .clk       (clk),
          .rst_n     (rst_n),
          .step      (access && hit_position[k]),
          .clear     (snapshot || clear),
          .value     (hits_flat[k*COUNT_W+:COUNT_W]),
          .value_next(hits_plus)
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          hits_snap_reg <= {COUNT_W{1'b0}};
        end else if (snapshot) begin
          hits_snap_reg <= hits_plus;
        end
      end

      assign snap_hits[k*COUNT_W+:COUNT_W] = hits_snap_reg;
    end
  endgenerate

  // ===========================================================================
  // Read select
  // ===========================================================================
  integer               k2;

  // Live words read as zero from the rebinding write until the delayed clear
  // lands, so a read right after the write never returns the old counts
  wire    [COUNT_W-1:0] live_mask = {COUNT_W{!clear_pending}};

  always @* begin
    rd_value = {COUNT_W{1'b0}};
    if (rd_select[WORD_ACCESSES]) begin
      rd_value = rd_value | (accesses_value & live_mask);
    end
    if (rd_select[WORD_ACCESSES_SNAP]) begin
      rd_value = rd_value | accesses_snap_reg;
    end
    for (k2 = 0; k2 < NUM_WAYS; k2 = k2 + 1) begin
      if (rd_select[WORD_HITS+k2]) begin
        rd_value = rd_value | (hits_flat[k2*COUNT_W+:COUNT_W] & live_mask);
      end
      if (rd_select[WORD_HITS_SNAP+k2]) begin
        rd_value = rd_value | snap_hits[k2*COUNT_W+:COUNT_W];
      end
    end
  end

endmodule
