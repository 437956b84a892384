// =============================================================================
// hw_l2_memport_regulator.v : per-partition minimum and maximum token buckets
// =============================================================================

module hw_l2_memport_regulator #(
    parameter integer NUM_PARTITIONS = 64,
    parameter integer PART_W         = 6,
    parameter integer SHARE_W        = 9,
    parameter integer BURST_W        = 8
) (
    input  wire                              clk,
    input  wire                              rst_n,
    // Settings
    input  wire [SHARE_W*NUM_PARTITIONS-1:0] cfg_bw_min,
    input  wire [SHARE_W*NUM_PARTITIONS-1:0] cfg_bw_max,
    input  wire [               BURST_W-1:0] cfg_burst,
    // Issued lines
    input  wire                              s_rd_valid,
    input  wire [                PART_W-1:0] s_rd_partition,
    input  wire                              s_rd_charge_min,
    input  wire                              s_wr_valid,
    input  wire [                PART_W-1:0] s_wr_partition,
    input  wire                              s_wr_charge_min,
    // Partitions with a candidate left to issue
    input  wire [        NUM_PARTITIONS-1:0] s_backlog,
    // Buckets holding at least one line
    output wire [        NUM_PARTITIONS-1:0] m_min_ok,
    output wire [        NUM_PARTITIONS-1:0] m_max_ok,
    output wire [        NUM_PARTITIONS-1:0] m_min_full,
    // Minimum buckets with room for a forced line
    output wire [        NUM_PARTITIONS-1:0] m_min_room
);

  // Buckets count eighths of a byte, 512 to a line
  localparam integer LINE_SHIFT = 9;
  localparam integer BUCKET_W = BURST_W + LINE_SHIFT + 1;
  localparam integer SUM_W = BUCKET_W + 1;
  localparam [BURST_W-1:0] MIN_DEPTH = 4;
  localparam signed [SUM_W-1:0] ONE_LINE = 512;
  localparam signed [SUM_W-1:0] MIN_TOP = 2048;
  localparam signed [SUM_W-1:0] ROOM_LINES = 2048;
  localparam integer IDLE_W = 6;
  localparam [IDLE_W-1:0] IDLE_FULL = {IDLE_W{1'b1}};

  // ===========================================================================
  // Limits
  // ===========================================================================

  wire       [BURST_W-1:0] depth;
  reg signed [  SUM_W-1:0] top_reg;
  reg signed [  SUM_W-1:0] bottom_reg;
  reg signed [  SUM_W-1:0] room_reg;
  reg                      issue_one_reg;
  reg                      issue_two_reg;

  assign depth = (cfg_burst < MIN_DEPTH) ? MIN_DEPTH : cfg_burst;

  // The limits are registered, so a new depth applies one cycle after the
  // setting changes
  always @(posedge clk) begin
    if (!rst_n) begin
      top_reg    <= MIN_TOP;
      bottom_reg <= -MIN_TOP;
      room_reg   <= ROOM_LINES - MIN_TOP;
    end else begin
      top_reg    <= $signed({2'b00, depth, {LINE_SHIFT{1'b0}}});
      bottom_reg <= -$signed({2'b00, depth, {LINE_SHIFT{1'b0}}});
      room_reg   <= ROOM_LINES - $signed({2'b00, depth, {LINE_SHIFT{1'b0}}});
    end
  end

  // Issue events are decoded per partition a cycle ahead of their use
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_one_reg <= 1'b0;
      issue_two_reg <= 1'b0;
    end else begin
      issue_one_reg <= s_rd_valid ^ s_wr_valid;
      issue_two_reg <= s_rd_valid && s_wr_valid;
    end
  end

  // ===========================================================================
  // Bucket update
  // ===========================================================================

  reg [NUM_PARTITIONS-1:0] min_ok_reg;
  reg [NUM_PARTITIONS-1:0] max_ok_reg;
  reg [NUM_PARTITIONS-1:0] min_full_reg;
  reg [NUM_PARTITIONS-1:0] min_room_reg;

  genvar p;
  generate
    for (p = 0; p < NUM_PARTITIONS; p = p + 1) begin : g_partition
      localparam [PART_W-1:0] THIS_PARTITION = p;

      reg signed  [BUCKET_W-1:0] min_reg;
      reg signed  [BUCKET_W-1:0] max_reg;
      reg signed  [   SUM_W-1:0] min_sum;
      reg signed  [   SUM_W-1:0] max_sum;
      reg signed  [BUCKET_W-1:0] min_next;
      reg signed  [BUCKET_W-1:0] max_next;
      reg signed  [   SUM_W-1:0] min_refill;
      reg signed  [   SUM_W-1:0] min_limit;
      reg         [  IDLE_W-1:0] idle_count_reg;

      wire        [ SHARE_W-1:0] share_min;
      wire        [ SHARE_W-1:0] share_max;
      wire                       rd_hit;
      wire                       wr_hit;
      wire        [         1:0] max_lines;
      wire        [         1:0] min_lines;
      wire signed [   SUM_W-1:0] min_wide;
      wire signed [   SUM_W-1:0] max_wide;
      assign min_wide  = {{(SUM_W - BUCKET_W) {min_reg[BUCKET_W-1]}}, min_reg};
      assign max_wide  = {{(SUM_W - BUCKET_W) {max_reg[BUCKET_W-1]}}, max_reg};

      assign share_min = cfg_bw_min[p*SHARE_W+:SHARE_W];
      assign share_max = cfg_bw_max[p*SHARE_W+:SHARE_W];
      reg rd_hit_reg;
      reg wr_hit_reg;
      reg rd_min_reg;
      reg wr_min_reg;

      assign rd_hit = s_rd_valid && (s_rd_partition == THIS_PARTITION);
      assign wr_hit = s_wr_valid && (s_wr_partition == THIS_PARTITION);

      always @(posedge clk) begin
        if (!rst_n) begin
          rd_hit_reg <= 1'b0;
          wr_hit_reg <= 1'b0;
          rd_min_reg <= 1'b0;
          wr_min_reg <= 1'b0;
        end else begin
          rd_hit_reg <= rd_hit;
          wr_hit_reg <= wr_hit;
          rd_min_reg <= rd_hit && s_rd_charge_min;
          wr_min_reg <= wr_hit && s_wr_charge_min;
        end
      end

      assign max_lines = {1'b0, rd_hit_reg} + {1'b0, wr_hit_reg};
      assign min_lines = {1'b0, rd_min_reg} + {1'b0, wr_min_reg};

      // Every issue on either channel adds MIN/256 of a line
      always @* begin
        if (issue_two_reg) begin
          min_refill = $signed({{(SUM_W - SHARE_W - 2) {1'b0}}, share_min, 2'b00});
        end else if (issue_one_reg) begin
          min_refill = $signed({{(SUM_W - SHARE_W - 1) {1'b0}}, share_min, 1'b0});
        end else begin
          min_refill = {SUM_W{1'b0}};
        end
      end

      // A partition idle for 64 cycles keeps one line of guaranteed bytes at
      // most. Shorter gaps, as between one miss and the next, cut nothing.
      always @(posedge clk) begin
        if (!rst_n) begin
          idle_count_reg <= {IDLE_W{1'b0}};
        end else if (s_backlog[p]) begin
          idle_count_reg <= {IDLE_W{1'b0}};
        end else if (idle_count_reg != IDLE_FULL) begin
          idle_count_reg <= idle_count_reg + 1'b1;
        end
      end

      always @* begin
        min_limit = (idle_count_reg == IDLE_FULL) ? ONE_LINE : top_reg;
        min_sum = min_wide + min_refill -
            $signed({{(SUM_W - LINE_SHIFT - 2) {1'b0}}, min_lines, {LINE_SHIFT{1'b0}}});
        max_sum = max_wide + $signed({{(SUM_W - SHARE_W) {1'b0}}, share_max}) -
            $signed({{(SUM_W - LINE_SHIFT - 2) {1'b0}}, max_lines, {LINE_SHIFT{1'b0}}});
        min_next = clamp(min_sum, bottom_reg, min_limit);
        max_next = clamp(max_sum, bottom_reg, top_reg);
      end

      // Class bits come from the sums, because the clamp never moves a bucket across a line
      always @(posedge clk) begin
        if (!rst_n) begin
          min_reg         <= {BUCKET_W{1'b0}};
          max_reg         <= {BUCKET_W{1'b0}};
          min_ok_reg[p]   <= 1'b0;
          max_ok_reg[p]   <= 1'b0;
          min_full_reg[p] <= 1'b0;
          min_room_reg[p] <= 1'b0;
        end else begin
          min_reg         <= min_next;
          max_reg         <= max_next;
          min_ok_reg[p]   <= (min_sum >= ONE_LINE);
          max_ok_reg[p]   <= (max_sum >= ONE_LINE);
          min_full_reg[p] <= (min_sum > top_reg - ONE_LINE);
          // Four lines cover the forced line and the three other issues the
          // flag can lag, so the bottom clamp never cuts a forced charge.
          min_room_reg[p] <= (min_sum >= room_reg);
        end
      end
    end
  endgenerate

  assign m_min_ok   = min_ok_reg;
  assign m_max_ok   = max_ok_reg;
  assign m_min_full = min_full_reg;
  assign m_min_room = min_room_reg;

  // ===========================================================================
  // Functions
  // ===========================================================================

  // Limits lie within the bucket range, so the result fits a bucket
  function signed [BUCKET_W-1:0] clamp;
    input signed [SUM_W-1:0] value;
    input signed [SUM_W-1:0] low;
    input signed [SUM_W-1:0] high;
    begin
      if (value > high) begin
        clamp = high[BUCKET_W-1:0];
      end else if (value < low) begin
        clamp = low[BUCKET_W-1:0];
      end else begin
        clamp = value[BUCKET_W-1:0];
      end
    end
  endfunction

endmodule
