// =============================================================================
// hw_l2_ingress_quota.v : per-partition entry counts and full flags
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_ingress_quota #(
    parameter integer NUM_PARTITIONS = 64,
    parameter integer REQ_ENTRIES    = 128,
    // Derived widths
    parameter integer ENTRY_W        = $clog2(REQ_ENTRIES),
    parameter integer PART_W         = `HW_L2_PART_W
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // Entries taken and released
    input  wire                        alloc_counted,
    input  wire [          PART_W-1:0] alloc_partition,
    input  wire                        r_free_counted,
    input  wire [          PART_W-1:0] r_free_partition,
    input  wire                        b_free_counted,
    input  wire [          PART_W-1:0] b_free_partition,
    input  wire [           ENTRY_W:0] free_count_next,
    // Configuration
    input  wire [  NUM_PARTITIONS-1:0] cfg_latency_class,
    input  wire [8*NUM_PARTITIONS-1:0] cfg_req_limit,
    input  wire [                 7:0] cfg_req_reserve,
    // Flags
    output wire [  NUM_PARTITIONS-1:0] part_full
);

  localparam integer COUNT_W = ENTRY_W + 1;
  localparam [1:0] MARGIN = 2'd2;

  // Free entries at or below the reserve plus the margin
  localparam integer WIDE_W = 9;

  wire [WIDE_W-1:0] free_wide;
  wire              reserve_low;

  assign free_wide   = {{(WIDE_W - COUNT_W) {1'b0}}, free_count_next};
  assign reserve_low = free_wide <= ({1'b0, cfg_req_reserve} + {7'd0, MARGIN});

  reg [NUM_PARTITIONS-1:0] part_full_reg;

  genvar p;
  generate
    for (p = 0; p < NUM_PARTITIONS; p = p + 1) begin : g_part
      localparam [PART_W-1:0] PART = p;

      reg  [COUNT_W-1:0] count_reg;
      reg  [COUNT_W-1:0] count_next;
      wire               inc;
      wire               dec_r;
      wire               dec_b;
      wire [ WIDE_W-1:0] count_wide;
      wire               limit_reached;

      assign inc   = alloc_counted && (alloc_partition == PART);
      assign dec_r = r_free_counted && (r_free_partition == PART);
      assign dec_b = b_free_counted && (b_free_partition == PART);

      always @* begin
        count_next = count_reg + {{(COUNT_W - 1) {1'b0}}, inc} - {{(COUNT_W - 1) {1'b0}}, dec_r} -
            {{(COUNT_W - 1) {1'b0}}, dec_b};
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {COUNT_W{1'b0}};
        end else begin
          count_reg <= count_next;
        end
      end

      // Count plus margin at or above the limit, in nine bits
      assign count_wide    = {{(WIDE_W - COUNT_W) {1'b0}}, count_next};
      assign limit_reached = (count_wide + {7'd0, MARGIN}) >= {1'b0, cfg_req_limit[p*8+:8]};

      always @(posedge clk) begin
        if (!rst_n) begin
          part_full_reg[p] <= 1'b0;
        end else begin
          part_full_reg[p] <= limit_reached || (!cfg_latency_class[p] && reserve_low);
        end
      end
    end
  endgenerate

  assign part_full = part_full_reg;

endmodule
