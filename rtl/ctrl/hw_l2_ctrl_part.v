// =============================================================================
// hw_l2_ctrl_part.v : partition configuration table and live masks
// =============================================================================

`include "hw_l2_defs.vh"
`include "hw_l2_ctrl_map.vh"

module hw_l2_ctrl_part #(
    parameter integer NUM_WAYS       = 16,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer MSHRS_PER_BANK = 16,
    parameter integer REQ_ENTRIES    = 128,
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer COUNT_W        = `HW_L2_COUNT_W
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // Row select in the setup phase
    input  wire                               select_capture,
    input  wire [                 PART_W-1:0] select_partition,
    // Read and write in the access phase
    input  wire                               wr_valid,
    input  wire [      `HW_L2_CTRL_ROW_W-1:0] wr_word,
    // verilator lint_off UNUSEDSIGNAL
    // The top bits of a row word are reserved
    input  wire [      `HW_L2_APB_DATA_W-1:0] wr_data,
    // verilator lint_on UNUSEDSIGNAL
    output reg  [      `HW_L2_APB_DATA_W-1:0] rd_data,
    output wire                               mshr_sum_over,
    // Allocator apply and mask commit
    input  wire                               load_shadow,
    input  wire [NUM_PARTITIONS*NUM_WAYS-1:0] load_mask,
    input  wire                               commit_switch,
    output wire                               removes_strict,
    output wire [NUM_PARTITIONS*NUM_WAYS-1:0] shadow_mask,
    // Configuration
    output wire [NUM_PARTITIONS*NUM_WAYS-1:0] cfg_part_mask,
    output wire [         NUM_PARTITIONS-1:0] cfg_latency_class,
    output wire [         NUM_PARTITIONS-1:0] cfg_strict,
    output wire [       4*NUM_PARTITIONS-1:0] cfg_weight,
    output wire [ COUNT_W*NUM_PARTITIONS-1:0] cfg_mshr_min,
    output wire [ COUNT_W*NUM_PARTITIONS-1:0] cfg_mshr_max,
    output wire [       8*NUM_PARTITIONS-1:0] cfg_req_limit,
    output wire [       9*NUM_PARTITIONS-1:0] cfg_bw_min,
    output wire [       9*NUM_PARTITIONS-1:0] cfg_bw_max,
    output wire [ COUNT_W*NUM_PARTITIONS-1:0] cfg_floor,
    output wire [ COUNT_W*NUM_PARTITIONS-1:0] cfg_ceiling
);

  localparam integer NW = NUM_WAYS;
  localparam integer WEIGHT_W = 4;
  localparam integer LIMIT_W = 8;
  localparam integer SHARE_W = 9;
  localparam integer SUM_W = 10;
  localparam [SUM_W-1:0] SUM_LIMIT = MSHRS_PER_BANK[SUM_W-1:0];

  localparam [WEIGHT_W-1:0] WEIGHT_RESET = 4'd1;
  localparam [COUNT_W-1:0] MSHR_MAX_RESET = MSHRS_PER_BANK[COUNT_W-1:0];
  localparam [LIMIT_W-1:0] LIMIT_RESET = REQ_ENTRIES[LIMIT_W-1:0];
  localparam [SHARE_W-1:0] SHARE_FULL = 9'd256;
  localparam [COUNT_W-1:0] CEILING_RESET = NUM_WAYS[COUNT_W-1:0];

  // ===========================================================================
  // Write fields
  // ===========================================================================
  wire    [            NW-1:0] field_mask = wr_data[NW-1:0];
  wire                         field_latency = wr_data[0];
  wire                         field_strict = wr_data[1];
  wire    [      WEIGHT_W-1:0] field_weight = wr_data[11:8];
  wire    [       COUNT_W-1:0] field_mshr_min = wr_data[COUNT_W-1:0];
  wire    [       COUNT_W-1:0] field_mshr_max = wr_data[8+:COUNT_W];
  wire    [       LIMIT_W-1:0] field_limit = wr_data[7:0];
  wire    [       SHARE_W-1:0] field_bw_min = wr_data[8:0];
  wire    [       SHARE_W-1:0] field_bw_max = wr_data[24:16];
  wire    [       COUNT_W-1:0] field_floor = wr_data[COUNT_W-1:0];
  wire    [       COUNT_W-1:0] field_ceiling = wr_data[8+:COUNT_W];

  wire                         write_shadow = wr_valid && (wr_word == `HW_L2_CTRL_ROW_SHADOW);
  wire                         write_ctrl = wr_valid && (wr_word == `HW_L2_CTRL_ROW_CTRL);
  wire                         write_mshr = wr_valid && (wr_word == `HW_L2_CTRL_ROW_MSHR);
  wire                         write_limit = wr_valid && (wr_word == `HW_L2_CTRL_ROW_REQ_LIMIT);
  wire                         write_bw = wr_valid && (wr_word == `HW_L2_CTRL_ROW_BW);
  wire                         write_alloc = wr_valid && (wr_word == `HW_L2_CTRL_ROW_ALLOC);

  // ===========================================================================
  // Row select
  // ===========================================================================
  // The row is decoded to one hot in the setup phase, so the access phase
  // reads and writes it from flops and the APB input delay stays off the
  // 64-row select.
  reg     [NUM_PARTITIONS-1:0] select_reg;
  integer                      s;

  always @(posedge clk) begin
    if (!rst_n) begin
      select_reg <= {NUM_PARTITIONS{1'b0}};
    end else if (select_capture) begin
      for (s = 0; s < NUM_PARTITIONS; s = s + 1) begin
        select_reg[s] <= (select_partition == s[PART_W-1:0]);
      end
    end
  end

  // ===========================================================================
  // Rows
  // ===========================================================================
  wire [NUM_PARTITIONS-1:0] removes;

  genvar p;
  generate
    for (p = 0; p < NUM_PARTITIONS; p = p + 1) begin : g_row
      wire                row_select = select_reg[p];

      reg  [      NW-1:0] mask_reg;
      reg  [      NW-1:0] shadow_reg;
      reg                 latency_reg;
      reg                 strict_reg;
      reg  [WEIGHT_W-1:0] weight_reg;
      reg  [ COUNT_W-1:0] mshr_min_reg;
      reg  [ COUNT_W-1:0] mshr_max_reg;
      reg  [ LIMIT_W-1:0] limit_reg;
      reg  [ SHARE_W-1:0] bw_min_reg;
      reg  [ SHARE_W-1:0] bw_max_reg;
      reg  [ COUNT_W-1:0] floor_reg;
      reg  [ COUNT_W-1:0] ceiling_reg;

      // Live mask, changed only by a commit
      always @(posedge clk) begin
        if (!rst_n) begin
          mask_reg <= {NW{1'b1}};
        end else if (commit_switch) begin
          mask_reg <= shadow_reg;
        end
      end

      // Shadow mask, loaded whole by an allocator apply
      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_reg <= {NW{1'b1}};
        end else begin
          if (load_shadow) begin
            shadow_reg <= load_mask[p*NW+:NW];
          end else if (row_select && write_shadow) begin
            shadow_reg <= field_mask;
          end
        end
      end

      // Settings
      always @(posedge clk) begin
        if (!rst_n) begin
          latency_reg  <= 1'b0;
          strict_reg   <= 1'b0;
          weight_reg   <= WEIGHT_RESET;
          mshr_min_reg <= {COUNT_W{1'b0}};
          mshr_max_reg <= MSHR_MAX_RESET;
          limit_reg    <= LIMIT_RESET;
          bw_min_reg   <= {SHARE_W{1'b0}};
          bw_max_reg   <= SHARE_FULL;
          floor_reg    <= {COUNT_W{1'b0}};
          ceiling_reg  <= CEILING_RESET;
        end else if (row_select) begin
          if (write_ctrl) begin
            latency_reg <= field_latency;
            strict_reg  <= field_strict;
            weight_reg  <= field_weight;
          end
          if (write_mshr) begin
            mshr_min_reg <= field_mshr_min;
            mshr_max_reg <= field_mshr_max;
          end
          if (write_limit) begin
            limit_reg <= field_limit;
          end
          if (write_bw) begin
            bw_min_reg <= field_bw_min;
            bw_max_reg <= field_bw_max;
          end
          if (write_alloc) begin
            floor_reg   <= field_floor;
            ceiling_reg <= field_ceiling;
          end
        end
      end

      // A commit of this shadow takes ways from a strict partition
      assign removes[p]                        = strict_reg && |(mask_reg & ~shadow_reg);

      assign cfg_part_mask[p*NW+:NW]           = mask_reg;
      assign shadow_mask[p*NW+:NW]             = shadow_reg;
      assign cfg_latency_class[p]              = latency_reg;
      assign cfg_strict[p]                     = strict_reg;
      assign cfg_weight[p*WEIGHT_W+:WEIGHT_W]  = weight_reg;
      assign cfg_mshr_min[p*COUNT_W+:COUNT_W]  = mshr_min_reg;
      assign cfg_mshr_max[p*COUNT_W+:COUNT_W]  = mshr_max_reg;
      assign cfg_req_limit[p*LIMIT_W+:LIMIT_W] = limit_reg;
      assign cfg_bw_min[p*SHARE_W+:SHARE_W]    = bw_min_reg;
      assign cfg_bw_max[p*SHARE_W+:SHARE_W]    = bw_max_reg;
      assign cfg_floor[p*COUNT_W+:COUNT_W]     = floor_reg;
      assign cfg_ceiling[p*COUNT_W+:COUNT_W]   = ceiling_reg;
    end
  endgenerate

  assign removes_strict = |removes;

  // ===========================================================================
  // Row read
  // ===========================================================================
  reg     [      NW-1:0] row_mask;
  reg     [      NW-1:0] row_shadow;
  reg                    row_latency;
  reg                    row_strict;
  reg     [WEIGHT_W-1:0] row_weight;
  reg     [ COUNT_W-1:0] row_mshr_min;
  reg     [ COUNT_W-1:0] row_mshr_max;
  reg     [ LIMIT_W-1:0] row_limit;
  reg     [ SHARE_W-1:0] row_bw_min;
  reg     [ SHARE_W-1:0] row_bw_max;
  reg     [ COUNT_W-1:0] row_floor;
  reg     [ COUNT_W-1:0] row_ceiling;

  integer                i;

  // The select is an AND-OR over the rows, so a partition at or above
  // NUM_PARTITIONS reads zero instead of indexing past the table.
  always @* begin
    row_mask     = {NW{1'b0}};
    row_shadow   = {NW{1'b0}};
    row_latency  = 1'b0;
    row_strict   = 1'b0;
    row_weight   = {WEIGHT_W{1'b0}};
    row_mshr_min = {COUNT_W{1'b0}};
    row_mshr_max = {COUNT_W{1'b0}};
    row_limit    = {LIMIT_W{1'b0}};
    row_bw_min   = {SHARE_W{1'b0}};
    row_bw_max   = {SHARE_W{1'b0}};
    row_floor    = {COUNT_W{1'b0}};
    row_ceiling  = {COUNT_W{1'b0}};
    for (i = 0; i < NUM_PARTITIONS; i = i + 1) begin
      if (select_reg[i]) begin
        row_mask     = row_mask | cfg_part_mask[i*NW+:NW];
        row_shadow   = row_shadow | shadow_mask[i*NW+:NW];
        row_latency  = row_latency | cfg_latency_class[i];
        row_strict   = row_strict | cfg_strict[i];
        row_weight   = row_weight | cfg_weight[i*WEIGHT_W+:WEIGHT_W];
        row_mshr_min = row_mshr_min | cfg_mshr_min[i*COUNT_W+:COUNT_W];
        row_mshr_max = row_mshr_max | cfg_mshr_max[i*COUNT_W+:COUNT_W];
        row_limit    = row_limit | cfg_req_limit[i*LIMIT_W+:LIMIT_W];
        row_bw_min   = row_bw_min | cfg_bw_min[i*SHARE_W+:SHARE_W];
        row_bw_max   = row_bw_max | cfg_bw_max[i*SHARE_W+:SHARE_W];
        row_floor    = row_floor | cfg_floor[i*COUNT_W+:COUNT_W];
        row_ceiling  = row_ceiling | cfg_ceiling[i*COUNT_W+:COUNT_W];
      end
    end
  end

  always @* begin
    rd_data = {`HW_L2_APB_DATA_W{1'b0}};
    case (wr_word)
      `HW_L2_CTRL_ROW_MASK: rd_data[NW-1:0] = row_mask;
      `HW_L2_CTRL_ROW_SHADOW: rd_data[NW-1:0] = row_shadow;
      `HW_L2_CTRL_ROW_CTRL: begin
        rd_data[0]    = row_latency;
        rd_data[1]    = row_strict;
        rd_data[11:8] = row_weight;
      end
      `HW_L2_CTRL_ROW_MSHR: begin
        rd_data[0+:COUNT_W] = row_mshr_min;
        rd_data[8+:COUNT_W] = row_mshr_max;
      end
      `HW_L2_CTRL_ROW_REQ_LIMIT: rd_data[7:0] = row_limit;
      `HW_L2_CTRL_ROW_BW: begin
        rd_data[8:0]   = row_bw_min;
        rd_data[24:16] = row_bw_max;
      end
      `HW_L2_CTRL_ROW_ALLOC: begin
        rd_data[0+:COUNT_W] = row_floor;
        rd_data[8+:COUNT_W] = row_ceiling;
      end
      default: rd_data = {`HW_L2_APB_DATA_W{1'b0}};
    endcase
  end

  // ===========================================================================
  // Sum of the reserved minima
  // ===========================================================================
  // A running sum avoids an adder tree over every row. A PART_MSHR write
  // replaces the row's minimum, so the candidate is the sum less the old
  // value plus the full 8-bit field written.
  reg [COUNT_W-1:0] min_sum_reg;
  wire [  SUM_W-1:0] min_sum_candidate = {{(SUM_W - COUNT_W) {1'b0}}, min_sum_reg} -
      {{(SUM_W - COUNT_W) {1'b0}}, row_mshr_min} + {{(SUM_W - 8) {1'b0}}, wr_data[7:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      min_sum_reg <= {COUNT_W{1'b0}};
    end else if (write_mshr) begin
      min_sum_reg <= min_sum_candidate[COUNT_W-1:0];
    end
  end

  assign mshr_sum_over = (min_sum_candidate > SUM_LIMIT);

endmodule
