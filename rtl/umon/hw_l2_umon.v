// =============================================================================
// hw_l2_umon.v : utility monitors and partition counters
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_umon #(
    parameter integer NUM_BANKS      = 4,
    parameter integer NUM_WAYS       = 16,
    parameter integer SETS_PER_BANK  = 1024,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer SAMPLED_SETS   = 32,
    parameter integer ADDR_WIDTH     = 40,
    // Derived widths
    parameter integer LINE_W         = ADDR_WIDTH - `HW_L2_OFFSET_W,
    parameter integer BANK_BITS      = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0,
    parameter integer BANK_W         = (NUM_BANKS > 1) ? BANK_BITS : 1,
    parameter integer SET_W          = $clog2(SETS_PER_BANK),
    parameter integer TAG_W          = LINE_W - BANK_BITS - SET_W,
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer GROUP_W        = `HW_L2_GROUP_W,
    parameter integer NUM_GROUPS     = `HW_L2_NUM_GROUPS,
    parameter integer COUNT_W        = 32,
    parameter integer COUNTER_ADDR_W = 11
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Monitor feed
    input  wire                                   s_mon_valid,
    input  wire [                    GROUP_W-1:0] s_mon_group,
    // verilator lint_off UNUSEDSIGNAL
    // The bank is one unused bit in a one-bank build
    input  wire [                     BANK_W-1:0] s_mon_bank,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [                      SET_W-1:0] s_mon_set,
    input  wire [                      TAG_W-1:0] s_mon_tag,
    // Occupancy events
    input  wire [                  NUM_BANKS-1:0] s_occ_valid,
    input  wire [                  NUM_BANKS-1:0] s_occ_old_valid,
    input  wire [           NUM_BANKS*PART_W-1:0] s_occ_old_owner,
    input  wire [                  NUM_BANKS-1:0] s_occ_new_valid,
    input  wire [           NUM_BANKS*PART_W-1:0] s_occ_new_owner,
    // Lookup counts
    input  wire [                  NUM_BANKS-1:0] s_count_valid,
    input  wire [           NUM_BANKS*PART_W-1:0] s_count_partition,
    input  wire [                  NUM_BANKS-1:0] s_count_miss,
    // Charges
    input  wire                                   s_charge_rd_valid,
    input  wire [                     PART_W-1:0] s_charge_rd_partition,
    input  wire                                   s_charge_wr_valid,
    input  wire [                     PART_W-1:0] s_charge_wr_partition,
    // Configuration
    input  wire [          PART_W*NUM_GROUPS-1:0] cfg_group_partition,
    input  wire [                 NUM_GROUPS-1:0] cfg_group_enable,
    input  wire [                 NUM_GROUPS-1:0] s_group_clear,
    input  wire                                   cfg_init_done,
    // Epochs and snapshots
    input  wire                                   s_epoch_valid,
    output wire                                   m_snap_valid,
    output wire [NUM_GROUPS*NUM_WAYS*COUNT_W-1:0] m_snap_hits,
    output wire [                 NUM_GROUPS-1:0] m_snap_enable,
    output wire [          NUM_GROUPS*PART_W-1:0] m_snap_partition,
    // Counter read port
    input  wire                                   s_counter_rd_valid,
    input  wire [             COUNTER_ADDR_W-1:0] s_counter_rd_addr,
    output wire [                    COUNT_W-1:0] s_counter_rd_data,
    // Initialization
    output wire                                   m_umon_init_done
);

  // ===========================================================================
  // Sampling geometry
  // ===========================================================================
  localparam integer TOTAL_SETS = NUM_BANKS * SETS_PER_BANK;
  localparam integer RATIO = (TOTAL_SETS > SAMPLED_SETS) ? TOTAL_SETS / SAMPLED_SETS : 1;
  localparam integer RATIO_BITS = $clog2(RATIO);
  localparam integer GLOBAL_W = SET_W + BANK_BITS;
  localparam integer SHADOW_W = GLOBAL_W - RATIO_BITS;
  localparam integer SHADOW_SETS = 1 << SHADOW_W;
  localparam integer ROWS = NUM_GROUPS * SHADOW_SETS;
  localparam integer ROW_ADDR_W = GROUP_W + SHADOW_W;
  localparam integer SCALED_W = SHADOW_W + RATIO_BITS;

  // Shadow rows
  localparam integer POS_W = $clog2(NUM_WAYS);
  localparam integer ENTRY_W = 1 + TAG_W + POS_W;
  localparam integer ROW_W = NUM_WAYS * ENTRY_W;

  // Counter read map, word offsets from the partition counter base
  localparam integer GROUP_WORD_W = 6;
  localparam [COUNTER_ADDR_W-1:0] MONITOR_BASE = 11'h400;

  // ===========================================================================
  // Global set index and sampled-set rule
  // ===========================================================================
  wire [GLOBAL_W-1:0] global_set;
  wire [SHADOW_W-1:0] shadow_set;
  wire                sampled;

  generate
    if (BANK_BITS > 0) begin : g_banked
      assign global_set = {s_mon_set, s_mon_bank[BANK_BITS-1:0]};
    end else begin : g_one_bank
      assign global_set = s_mon_set;
    end

    if (RATIO_BITS > 0) begin : g_ratio
      // verilator lint_off UNUSEDSIGNAL
      // Only the product modulo the ratio is compared
      wire [SCALED_W-1:0] scaled;
      // verilator lint_on UNUSEDSIGNAL
      localparam [SCALED_W-1:0] SAMPLE_STEP = 29;

      assign shadow_set = global_set[GLOBAL_W-1:RATIO_BITS];
      assign scaled     = {{(SCALED_W - SHADOW_W) {1'b0}}, shadow_set} * SAMPLE_STEP;
      assign sampled    = (global_set[RATIO_BITS-1:0] == scaled[RATIO_BITS-1:0]);
    end else begin : g_every_set
      assign shadow_set = global_set;
      assign sampled    = 1'b1;
    end
  endgenerate

  // ===========================================================================
  // Shadow tag initialization
  // ===========================================================================
  reg                   init_active_reg;
  reg                   init_done_reg;
  reg  [ROW_ADDR_W-1:0] init_row_reg;
  wire [     ROW_W-1:0] init_row_data;

  localparam integer LAST_ROW_INDEX = ROWS - 1;
  localparam [ROW_ADDR_W-1:0] LAST_ROW = LAST_ROW_INDEX[ROW_ADDR_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      init_active_reg <= 1'b1;
      init_done_reg   <= 1'b0;
      init_row_reg    <= {ROW_ADDR_W{1'b0}};
    end else if (init_active_reg) begin
      init_row_reg <= init_row_reg + {{(ROW_ADDR_W - 1) {1'b0}}, 1'b1};
      if (init_row_reg == LAST_ROW) begin
        init_active_reg <= 1'b0;
        init_done_reg   <= 1'b1;
      end
    end
  end

  // Every way invalid, positions numbered by way
  genvar w;
  generate
    for (w = 0; w < NUM_WAYS; w = w + 1) begin : g_init_way
      localparam [POS_W-1:0] POSITION = w;
      assign init_row_data[w*ENTRY_W+:ENTRY_W] = {1'b0, {TAG_W{1'b0}}, POSITION};
    end
  endgenerate

  assign m_umon_init_done = init_done_reg;

  // ===========================================================================
  // Stage 0: filter and shadow read
  // ===========================================================================
  // Accesses of a group are dropped in the cycle of its clear and the next,
  // because the feed still carries requests accepted under the old binding.
  reg  [NUM_GROUPS-1:0] clear_d1_reg;
  wire                  dropped;
  wire                  take;
  wire [ROW_ADDR_W-1:0] row_addr;

  reg                   s1_valid_reg;
  reg  [ROW_ADDR_W-1:0] s1_row_reg;
  reg  [   GROUP_W-1:0] s1_group_reg;
  reg  [     TAG_W-1:0] s1_tag_reg;
  reg  [           3:0] s1_forward_reg;
  reg                   s2_valid_reg;
  reg  [ROW_ADDR_W-1:0] s2_row_reg;
  reg  [   GROUP_W-1:0] s2_group_reg;
  reg  [     TAG_W-1:0] s2_tag_reg;
  reg  [           1:0] s2_forward_reg;
  reg  [     ROW_W-1:0] s2_read_reg;
  reg                   s3_valid_reg;
  reg  [ROW_ADDR_W-1:0] s3_row_reg;
  reg  [   GROUP_W-1:0] s3_group_reg;
  reg  [     TAG_W-1:0] s3_tag_reg;
  reg  [  NUM_WAYS-1:0] s3_match_reg;
  reg  [     ROW_W-1:0] s3_data_reg;
  reg                   s4_valid_reg;
  reg  [ROW_ADDR_W-1:0] s4_row_reg;
  reg  [NUM_GROUPS-1:0] s4_access_reg;
  reg  [  NUM_WAYS-1:0] s4_hit_position_reg;
  reg  [     ROW_W-1:0] s4_data_reg;
  reg  [     ROW_W-1:0] s5_data_reg;

  wire [           3:0] forward;
  wire                  ram_rd_en;
  wire [     ROW_W-1:0] ram_rd_data;

  assign dropped    = s_group_clear[s_mon_group] || clear_d1_reg[s_mon_group];
  assign take       = s_mon_valid && cfg_init_done && init_done_reg && sampled && !dropped;
  assign row_addr   = {s_mon_group, shadow_set};

  // A row is written four cycles after its read, so the read misses the
  // updates of the four accesses ahead of it (bit 0 the nearest). The two
  // oldest rows are taken at the read register and the next at the compare.
  // The nearest is updated while this access compares, so the compare runs
  // on that access's input row and its result is corrected as it is
  // registered. A read that one of the three older rows replaces is skipped,
  // because it could meet the write of the access four ahead, for which the
  // RAM returns undefined data.
  assign forward[0] = s1_valid_reg && (s1_row_reg == row_addr);
  assign forward[1] = s2_valid_reg && (s2_row_reg == row_addr);
  assign forward[2] = s3_valid_reg && (s3_row_reg == row_addr);
  assign forward[3] = s4_valid_reg && (s4_row_reg == row_addr);
  assign ram_rd_en  = take && !(|forward[3:1]);

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg   <= 1'b0;
      s1_row_reg     <= {ROW_ADDR_W{1'b0}};
      s1_group_reg   <= {GROUP_W{1'b0}};
      s1_tag_reg     <= {TAG_W{1'b0}};
      s1_forward_reg <= 4'b0000;
    end else begin
      s1_valid_reg <= take;
      if (take) begin
        s1_row_reg     <= row_addr;
        s1_group_reg   <= s_mon_group;
        s1_tag_reg     <= s_mon_tag;
        s1_forward_reg <= forward;
      end
    end
  end

  // ===========================================================================
  // Stage 1: read data register
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg   <= 1'b0;
      s2_row_reg     <= {ROW_ADDR_W{1'b0}};
      s2_group_reg   <= {GROUP_W{1'b0}};
      s2_tag_reg     <= {TAG_W{1'b0}};
      s2_forward_reg <= 2'b00;
    end else begin
      s2_valid_reg <= s1_valid_reg;
      if (s1_valid_reg) begin
        s2_row_reg     <= s1_row_reg;
        s2_group_reg   <= s1_group_reg;
        s2_tag_reg     <= s1_tag_reg;
        s2_forward_reg <= s1_forward_reg[1:0];
      end
    end
  end

  // Row data is used only behind the valid bits of its stage
  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_read_reg <= s1_forward_reg[2] ? s4_data_reg : s1_forward_reg[3] ? s5_data_reg : ram_rd_data;
    end
  end

  // ===========================================================================
  // Stage 2: tag compare
  // ===========================================================================
  wire [   ROW_W-1:0] compare_row;
  wire [NUM_WAYS-1:0] compare_match;
  wire [NUM_WAYS-1:0] corrected_match;
  wire                same_tag;

  wire [   ROW_W-1:0] updated_row;
  wire [NUM_WAYS-1:0] lookup_target;
  wire                lookup_hit;
  wire [   POS_W-1:0] lookup_position;

  assign compare_row = s2_forward_reg[1] ? s4_data_reg : s2_read_reg;

  hw_l2_umon_match #(
      .NUM_WAYS(NUM_WAYS),
      .TAG_W   (TAG_W)
  ) u_match (
      .row  (compare_row),
      .tag  (s2_tag_reg),
      .match(compare_match)
  );

  // With the nearest access ahead on the same row, the compare saw that
  // access's input row. Only its target way changed tag, so the match there
  // is the equality of the two tags and the other ways keep their result.
  // Its updated row is registered in place of the compared one.
  assign same_tag = (s2_tag_reg == s3_tag_reg);
  assign corrected_match = (lookup_target & {NUM_WAYS{same_tag}}) | (~lookup_target & compare_match);

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
      s3_row_reg   <= {ROW_ADDR_W{1'b0}};
      s3_group_reg <= {GROUP_W{1'b0}};
      s3_tag_reg   <= {TAG_W{1'b0}};
      s3_match_reg <= {NUM_WAYS{1'b0}};
    end else begin
      s3_valid_reg <= s2_valid_reg;
      if (s2_valid_reg) begin
        s3_row_reg   <= s2_row_reg;
        s3_group_reg <= s2_group_reg;
        s3_tag_reg   <= s2_tag_reg;
        s3_match_reg <= s2_forward_reg[0] ? corrected_match : compare_match;
      end
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_data_reg <= s2_forward_reg[0] ? updated_row : compare_row;
    end
  end

  // ===========================================================================
  // Stage 3: LRU update
  // ===========================================================================
  hw_l2_umon_lru #(
      .NUM_WAYS(NUM_WAYS),
      .TAG_W   (TAG_W)
  ) u_lru (
      .row         (s3_data_reg),
      .tag         (s3_tag_reg),
      .match       (s3_match_reg),
      .new_row     (updated_row),
      .target      (lookup_target),
      .hit         (lookup_hit),
      .hit_position(lookup_position)
  );

  // Counter steps are decoded here, so each group counter steps from two
  // register bits
  wire [NUM_GROUPS-1:0] s3_group_onehot;
  wire [  NUM_WAYS-1:0] lookup_position_onehot;

  genvar d;
  generate
    for (d = 0; d < NUM_GROUPS; d = d + 1) begin : g_group_decode
      localparam [GROUP_W-1:0] GROUP = d;
      assign s3_group_onehot[d] = (s3_group_reg == GROUP);
    end
    for (d = 0; d < NUM_WAYS; d = d + 1) begin : g_position_decode
      localparam [POS_W-1:0] POSITION = d;
      assign lookup_position_onehot[d] = lookup_hit && (lookup_position == POSITION);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg        <= 1'b0;
      s4_row_reg          <= {ROW_ADDR_W{1'b0}};
      s4_access_reg       <= {NUM_GROUPS{1'b0}};
      s4_hit_position_reg <= {NUM_WAYS{1'b0}};
    end else begin
      s4_valid_reg  <= s3_valid_reg;
      s4_access_reg <= {NUM_GROUPS{s3_valid_reg}} & s3_group_onehot;
      if (s3_valid_reg) begin
        s4_row_reg          <= s3_row_reg;
        s4_hit_position_reg <= lookup_position_onehot;
      end
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      s4_data_reg <= updated_row;
    end
    if (s4_valid_reg) begin
      s5_data_reg <= s4_data_reg;
    end
  end

  // ===========================================================================
  // Stage 4: shadow write-back
  // ===========================================================================
  wire                  ram_wr_en;
  wire [ROW_ADDR_W-1:0] ram_wr_addr;
  wire [     ROW_W-1:0] ram_wr_data;

  assign ram_wr_en   = init_active_reg || s4_valid_reg;
  assign ram_wr_addr = init_active_reg ? init_row_reg : s4_row_reg;
  assign ram_wr_data = init_active_reg ? init_row_data : s4_data_reg;

  hw_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_shadow (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(row_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // ===========================================================================
  // Epoch, clear and binding delays
  // ===========================================================================
  // The epoch pulse and the clears are delayed to meet the access of their
  // own cycle in stage 4. The binding is taken one cycle before the epoch
  // pulse, which is the one the snapshot counts were gathered under.
  reg                         epoch_d1_reg;
  reg                         epoch_d2_reg;
  reg                         epoch_d3_reg;
  reg                         epoch_d4_reg;
  reg [       NUM_GROUPS-1:0] clear_d2_reg;
  reg [       NUM_GROUPS-1:0] clear_d3_reg;
  reg [       NUM_GROUPS-1:0] clear_d4_reg;
  reg [NUM_GROUPS*PART_W-1:0] partition_d1_reg;
  reg [NUM_GROUPS*PART_W-1:0] partition_d2_reg;
  reg [NUM_GROUPS*PART_W-1:0] partition_d3_reg;
  reg [NUM_GROUPS*PART_W-1:0] partition_d4_reg;
  reg [NUM_GROUPS*PART_W-1:0] partition_d5_reg;
  reg [       NUM_GROUPS-1:0] enable_d1_reg;
  reg [       NUM_GROUPS-1:0] enable_d2_reg;
  reg [       NUM_GROUPS-1:0] enable_d3_reg;
  reg [       NUM_GROUPS-1:0] enable_d4_reg;
  reg [       NUM_GROUPS-1:0] enable_d5_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_d1_reg     <= 1'b0;
      epoch_d2_reg     <= 1'b0;
      epoch_d3_reg     <= 1'b0;
      epoch_d4_reg     <= 1'b0;
      clear_d1_reg     <= {NUM_GROUPS{1'b0}};
      clear_d2_reg     <= {NUM_GROUPS{1'b0}};
      clear_d3_reg     <= {NUM_GROUPS{1'b0}};
      clear_d4_reg     <= {NUM_GROUPS{1'b0}};
      partition_d1_reg <= {(NUM_GROUPS * PART_W) {1'b0}};
      partition_d2_reg <= {(NUM_GROUPS * PART_W) {1'b0}};
      partition_d3_reg <= {(NUM_GROUPS * PART_W) {1'b0}};
      partition_d4_reg <= {(NUM_GROUPS * PART_W) {1'b0}};
      partition_d5_reg <= {(NUM_GROUPS * PART_W) {1'b0}};
      enable_d1_reg    <= {NUM_GROUPS{1'b0}};
      enable_d2_reg    <= {NUM_GROUPS{1'b0}};
      enable_d3_reg    <= {NUM_GROUPS{1'b0}};
      enable_d4_reg    <= {NUM_GROUPS{1'b0}};
      enable_d5_reg    <= {NUM_GROUPS{1'b0}};
    end else begin
      epoch_d1_reg     <= s_epoch_valid;
      epoch_d2_reg     <= epoch_d1_reg;
      epoch_d3_reg     <= epoch_d2_reg;
      epoch_d4_reg     <= epoch_d3_reg;
      clear_d1_reg     <= s_group_clear;
      clear_d2_reg     <= clear_d1_reg;
      clear_d3_reg     <= clear_d2_reg;
      clear_d4_reg     <= clear_d3_reg;
      partition_d1_reg <= cfg_group_partition;
      partition_d2_reg <= partition_d1_reg;
      partition_d3_reg <= partition_d2_reg;
      partition_d4_reg <= partition_d3_reg;
      partition_d5_reg <= partition_d4_reg;
      enable_d1_reg    <= cfg_group_enable;
      enable_d2_reg    <= enable_d1_reg;
      enable_d3_reg    <= enable_d2_reg;
      enable_d4_reg    <= enable_d3_reg;
      enable_d5_reg    <= enable_d4_reg;
    end
  end

  // ===========================================================================
  // Counter read request
  // ===========================================================================
  // The request is registered and the word selected in the next cycle,
  // because the select over every counter does not fit behind the request.
  // The selects are registered one-hot, so no address bit fans out to every
  // counter. The value is held until the next read.
  localparam integer GROUP_WORDS = 1 << GROUP_WORD_W;

  // Partition rows at word 0x000 to 0x0FF, group rows of 0x40 words at 0x400
  wire part_region = (s_counter_rd_addr[COUNTER_ADDR_W-1:PART_W+2] ==
                      {(COUNTER_ADDR_W - PART_W - 2) {1'b0}});
  wire group_region = (s_counter_rd_addr[COUNTER_ADDR_W-1:GROUP_WORD_W+GROUP_W] ==
                       MONITOR_BASE[COUNTER_ADDR_W-1:GROUP_WORD_W+GROUP_W]);

  reg rd_valid_reg;
  reg [GROUP_W-1:0] rd_group_reg;
  reg [1:0] rd_part_word_reg;
  reg rd_part_region_reg;
  reg rd_group_region_reg;
  reg [NUM_PARTITIONS-1:0] rd_part_select_reg;
  reg [GROUP_WORDS-1:0] rd_word_select_reg;
  wire [NUM_PARTITIONS-1:0] part_select;
  wire [GROUP_WORDS-1:0] word_select;

  genvar r;
  generate
    for (r = 0; r < NUM_PARTITIONS; r = r + 1) begin : g_part_select
      localparam [PART_W-1:0] PART = r;
      assign part_select[r] = (s_counter_rd_addr[PART_W+1:2] == PART);
    end
    for (r = 0; r < GROUP_WORDS; r = r + 1) begin : g_word_select
      localparam [GROUP_WORD_W-1:0] WORD = r;
      assign word_select[r] = (s_counter_rd_addr[GROUP_WORD_W-1:0] == WORD);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg        <= 1'b0;
      rd_group_reg        <= {GROUP_W{1'b0}};
      rd_part_word_reg    <= 2'b00;
      rd_part_region_reg  <= 1'b0;
      rd_group_region_reg <= 1'b0;
      rd_part_select_reg  <= {NUM_PARTITIONS{1'b0}};
      rd_word_select_reg  <= {GROUP_WORDS{1'b0}};
    end else begin
      rd_valid_reg <= s_counter_rd_valid;
      if (s_counter_rd_valid) begin
        rd_group_reg        <= s_counter_rd_addr[GROUP_WORD_W+:GROUP_W];
        rd_part_word_reg    <= s_counter_rd_addr[1:0];
        rd_part_region_reg  <= part_region;
        rd_group_region_reg <= group_region;
        rd_part_select_reg  <= part_select;
        rd_word_select_reg  <= word_select;
      end
    end
  end

  // ===========================================================================
  // Stage 4: group counters and snapshot
  // ===========================================================================
  localparam integer GROUP_HITS_W = NUM_WAYS * COUNT_W;

  reg  [ NUM_GROUPS*PART_W-1:0] snap_partition_reg;
  reg  [        NUM_GROUPS-1:0] snap_enable_reg;
  reg                           snap_valid_reg;
  wire [NUM_GROUPS*COUNT_W-1:0] group_values;
  wire [        NUM_GROUPS-1:0] clear_pending;

  assign clear_pending = s_group_clear | clear_d1_reg | clear_d2_reg | clear_d3_reg | clear_d4_reg;


  genvar g;
  generate
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin : g_group
      hw_l2_umon_group #(
          .NUM_WAYS(NUM_WAYS),
          .COUNT_W (COUNT_W),
          .WORD_W  (GROUP_WORD_W)
      ) u_group (
          .clk          (clk),
          .rst_n        (rst_n),
          .access       (s4_access_reg[g]),
          .hit_position (s4_hit_position_reg),
          .snapshot     (epoch_d4_reg),
          .clear        (clear_d4_reg[g]),
          .clear_pending(clear_pending[g]),
          .snap_hits    (m_snap_hits[g*GROUP_HITS_W+:GROUP_HITS_W]),
          .rd_select    (rd_word_select_reg),
          .rd_value     (group_values[g*COUNT_W+:COUNT_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_valid_reg     <= 1'b0;
      snap_partition_reg <= {(NUM_GROUPS * PART_W) {1'b0}};
      snap_enable_reg    <= {NUM_GROUPS{1'b0}};
    end else begin
      snap_valid_reg <= epoch_d4_reg;
      if (epoch_d4_reg) begin
        snap_partition_reg <= partition_d5_reg;
        snap_enable_reg    <= enable_d5_reg;
      end
    end
  end

  assign m_snap_valid     = snap_valid_reg;
  assign m_snap_partition = snap_partition_reg;
  assign m_snap_enable    = snap_enable_reg;

  // ===========================================================================
  // Partition counters
  // ===========================================================================
  wire [COUNT_W-1:0] part_value;

  hw_l2_umon_part #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_WAYS      (NUM_WAYS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .COUNT_W       (COUNT_W)
  ) u_part (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_occ_valid          (s_occ_valid),
      .s_occ_old_valid      (s_occ_old_valid),
      .s_occ_old_owner      (s_occ_old_owner),
      .s_occ_new_valid      (s_occ_new_valid),
      .s_occ_new_owner      (s_occ_new_owner),
      .s_count_valid        (s_count_valid),
      .s_count_partition    (s_count_partition),
      .s_count_miss         (s_count_miss),
      .s_charge_rd_valid    (s_charge_rd_valid),
      .s_charge_rd_partition(s_charge_rd_partition),
      .s_charge_wr_valid    (s_charge_wr_valid),
      .s_charge_wr_partition(s_charge_wr_partition),
      .rd_select            (rd_part_select_reg),
      .rd_word              (rd_part_word_reg),
      .rd_value             (part_value)
  );

  // ===========================================================================
  // Counter read port
  // ===========================================================================
  wire    [GROUP_W-1:0] read_group;
  reg     [COUNT_W-1:0] group_selected;
  reg     [GROUP_W-1:0] group_index;
  reg     [COUNT_W-1:0] rd_data_reg;
  integer               h;

  assign read_group = rd_group_reg;

  always @* begin
    group_selected = {COUNT_W{1'b0}};
    for (h = 0; h < NUM_GROUPS; h = h + 1) begin
      group_index = h[GROUP_W-1:0];
      if (read_group == group_index) begin
        group_selected = group_selected | group_values[h*COUNT_W+:COUNT_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_data_reg <= {COUNT_W{1'b0}};
    end else if (rd_valid_reg) begin
      rd_data_reg <= ({COUNT_W{rd_part_region_reg}} & part_value) |
          ({COUNT_W{rd_group_region_reg}} & group_selected);
    end
  end

  assign s_counter_rd_data = rd_data_reg;

endmodule
