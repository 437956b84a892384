// =============================================================================
// hw_l2_umon_part.v : per-partition occupancy, lookup and byte counters
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_umon_part #(
    parameter integer NUM_BANKS      = 4,
    parameter integer NUM_WAYS       = 16,
    parameter integer SETS_PER_BANK  = 1024,
    parameter integer NUM_PARTITIONS = 64,
    // Derived widths
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer COUNT_W        = 32
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // Occupancy events
    input  wire [       NUM_BANKS-1:0] s_occ_valid,
    input  wire [       NUM_BANKS-1:0] s_occ_old_valid,
    input  wire [NUM_BANKS*PART_W-1:0] s_occ_old_owner,
    input  wire [       NUM_BANKS-1:0] s_occ_new_valid,
    input  wire [NUM_BANKS*PART_W-1:0] s_occ_new_owner,
    // Lookup counts
    input  wire [       NUM_BANKS-1:0] s_count_valid,
    input  wire [NUM_BANKS*PART_W-1:0] s_count_partition,
    input  wire [       NUM_BANKS-1:0] s_count_miss,
    // Charges
    input  wire                        s_charge_rd_valid,
    input  wire [          PART_W-1:0] s_charge_rd_partition,
    input  wire                        s_charge_wr_valid,
    input  wire [          PART_W-1:0] s_charge_wr_partition,
    // Counter read
    input  wire [  NUM_PARTITIONS-1:0] rd_select,
    input  wire [                 1:0] rd_word,
    output reg  [         COUNT_W-1:0] rd_value
);

  // Occupancy never exceeds the line count, and bytes come in whole lines
  localparam integer LINES = NUM_BANKS * SETS_PER_BANK * NUM_WAYS;
  localparam integer OCC_W = $clog2(LINES + 1);
  localparam integer LINE_COUNT_W = COUNT_W - `HW_L2_OFFSET_W;
  localparam integer EVENT_W = $clog2(NUM_BANKS + 1);

  localparam [1:0] WORD_OCCUPANCY = 2'd0;
  localparam [1:0] WORD_ACCESSES = 2'd1;
  localparam [1:0] WORD_MISSES = 2'd2;

  // ===========================================================================
  // Counters of each partition
  // ===========================================================================
  wire [NUM_PARTITIONS*COUNT_W-1:0] occupancy_words;
  wire [NUM_PARTITIONS*COUNT_W-1:0] accesses_words;
  wire [NUM_PARTITIONS*COUNT_W-1:0] misses_words;
  wire [NUM_PARTITIONS*COUNT_W-1:0] bytes_words;

  genvar p;
  genvar b;
  generate
    for (p = 0; p < NUM_PARTITIONS; p = p + 1) begin : g_part
      localparam [PART_W-1:0] PART = p;

      wire    [NUM_BANKS-1:0] gained;
      wire    [NUM_BANKS-1:0] lost;
      wire    [NUM_BANKS-1:0] looked_up;
      wire    [NUM_BANKS-1:0] missed;
      reg     [  EVENT_W-1:0] gained_count;
      reg     [  EVENT_W-1:0] lost_count;
      reg     [  EVENT_W-1:0] looked_up_count;
      reg     [  EVENT_W-1:0] missed_count;
      wire    [          1:0] charged_count;
      integer                 i;

      for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
        assign gained[b] = s_occ_valid[b] && s_occ_new_valid[b] &&
            (s_occ_new_owner[b*PART_W+:PART_W] == PART);
        assign lost[b] = s_occ_valid[b] && s_occ_old_valid[b] &&
            (s_occ_old_owner[b*PART_W+:PART_W] == PART);
        assign looked_up[b] = s_count_valid[b] && (s_count_partition[b*PART_W+:PART_W] == PART);
        assign missed[b] = looked_up[b] && s_count_miss[b];
      end

      always @* begin
        gained_count    = {EVENT_W{1'b0}};
        lost_count      = {EVENT_W{1'b0}};
        looked_up_count = {EVENT_W{1'b0}};
        missed_count    = {EVENT_W{1'b0}};
        for (i = 0; i < NUM_BANKS; i = i + 1) begin
          gained_count    = gained_count + {{(EVENT_W - 1) {1'b0}}, gained[i]};
          lost_count      = lost_count + {{(EVENT_W - 1) {1'b0}}, lost[i]};
          looked_up_count = looked_up_count + {{(EVENT_W - 1) {1'b0}}, looked_up[i]};
          missed_count    = missed_count + {{(EVENT_W - 1) {1'b0}}, missed[i]};
        end
      end

      assign charged_count = {1'b0, s_charge_rd_valid && (s_charge_rd_partition == PART)} +
          {1'b0, s_charge_wr_valid && (s_charge_wr_partition == PART)};

      // Only occupancy must follow the tag writes within a cycle, so the
      // other steps are registered ahead of their adders
      reg [EVENT_W-1:0] looked_up_reg;
      reg [EVENT_W-1:0] missed_reg;
      reg [        1:0] charged_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          looked_up_reg <= {EVENT_W{1'b0}};
          missed_reg    <= {EVENT_W{1'b0}};
          charged_reg   <= 2'd0;
        end else begin
          looked_up_reg <= looked_up_count;
          missed_reg    <= missed_count;
          charged_reg   <= charged_count;
        end
      end

      reg [OCC_W-1:0] occupancy_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          occupancy_reg <= {OCC_W{1'b0}};
        end else begin
          occupancy_reg <= occupancy_reg + {{(OCC_W - EVENT_W) {1'b0}}, gained_count} -
              {{(OCC_W - EVENT_W) {1'b0}}, lost_count};
        end
      end

      wire [     COUNT_W-1:0] accesses_value;
      wire [     COUNT_W-1:0] misses_value;
      wire [LINE_COUNT_W-1:0] lines_value;

      // Partition counters take no snapshot
      // verilator lint_off PINCONNECTEMPTY
      hw_l2_umon_counter #(
          .WIDTH (COUNT_W),
          .STEP_W(EVENT_W)
      ) u_accesses (
          .clk       (clk),
          .rst_n     (rst_n),
          .step      (looked_up_reg),
          .clear     (1'b0),
          .value     (accesses_value),
          .value_next()
      );

      hw_l2_umon_counter #(
          .WIDTH (COUNT_W),
          .STEP_W(EVENT_W)
      ) u_misses (
          .clk       (clk),
          .rst_n     (rst_n),
          .step      (missed_reg),
          .clear     (1'b0),
          .value     (misses_value),
          .value_next()
      );

      hw_l2_umon_counter #(
          .WIDTH (LINE_COUNT_W),
          .STEP_W(2)
      ) u_bytes (
          .clk       (clk),
          .rst_n     (rst_n),
          .step      (charged_reg),
          .clear     (1'b0),
          .value     (lines_value),
          .value_next()
      );
      // verilator lint_on PINCONNECTEMPTY

      assign occupancy_words[p*COUNT_W+:COUNT_W] = {{(COUNT_W - OCC_W) {1'b0}}, occupancy_reg};
      assign accesses_words[p*COUNT_W+:COUNT_W]  = accesses_value;
      assign misses_words[p*COUNT_W+:COUNT_W]    = misses_value;
      assign bytes_words[p*COUNT_W+:COUNT_W]     = {lines_value, {`HW_L2_OFFSET_W{1'b0}}};
    end
  endgenerate

  // ===========================================================================
  // Read select
  // ===========================================================================
  // One-hot AND-OR trees keep the address fan-out off the adders' paths
  reg     [COUNT_W-1:0] occupancy_selected;
  reg     [COUNT_W-1:0] accesses_selected;
  reg     [COUNT_W-1:0] misses_selected;
  reg     [COUNT_W-1:0] bytes_selected;
  integer               q;

  always @* begin
    occupancy_selected = {COUNT_W{1'b0}};
    accesses_selected  = {COUNT_W{1'b0}};
    misses_selected    = {COUNT_W{1'b0}};
    bytes_selected     = {COUNT_W{1'b0}};
    for (q = 0; q < NUM_PARTITIONS; q = q + 1) begin
      if (rd_select[q]) begin
        occupancy_selected = occupancy_selected | occupancy_words[q*COUNT_W+:COUNT_W];
        accesses_selected  = accesses_selected | accesses_words[q*COUNT_W+:COUNT_W];
        misses_selected    = misses_selected | misses_words[q*COUNT_W+:COUNT_W];
        bytes_selected     = bytes_selected | bytes_words[q*COUNT_W+:COUNT_W];
      end
    end
  end

  always @* begin
    case (rd_word)
      WORD_OCCUPANCY: rd_value = occupancy_selected;
      WORD_ACCESSES:  rd_value = accesses_selected;
      WORD_MISSES:    rd_value = misses_selected;
      default:        rd_value = bytes_selected;
    endcase
  end

endmodule
