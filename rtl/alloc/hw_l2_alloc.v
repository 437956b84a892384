// =============================================================================
// hw_l2_alloc.v : allocation engine, greedy way hand-out and mask layout
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_alloc #(
    parameter integer NUM_WAYS       = 16,
    parameter integer NUM_PARTITIONS = 64,
    // Derived widths
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer COUNT_W        = `HW_L2_COUNT_W,
    parameter integer GROUPS         = `HW_L2_NUM_GROUPS,
    parameter integer HIT_W          = 32
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // Activity from ingress
    input  wire                               s_act_valid,
    input  wire [                 PART_W-1:0] s_act_partition,
    // Epochs and snapshots
    output wire                               m_epoch_valid,
    input  wire                               s_snap_valid,
    input  wire [  GROUPS*NUM_WAYS*HIT_W-1:0] s_snap_hits,
    input  wire [                 GROUPS-1:0] s_snap_enable,
    input  wire [          GROUPS*PART_W-1:0] s_snap_partition,
    // Settings
    input  wire [NUM_WAYS*NUM_PARTITIONS-1:0] cfg_part_mask,
    input  wire [ COUNT_W*NUM_PARTITIONS-1:0] cfg_floor,
    input  wire [ COUNT_W*NUM_PARTITIONS-1:0] cfg_ceiling,
    input  wire                               cfg_alloc_enable,
    input  wire                               cfg_alloc_mode,
    input  wire [                       31:0] cfg_epoch_length,
    input  wire                               s_epoch_restart,
    // Results to the control unit
    output wire                               m_run_start,
    output wire                               m_run_done,
    output wire                               m_run_infeasible,
    output wire                               m_running,
    output wire [NUM_WAYS*NUM_PARTITIONS-1:0] m_result_mask,
    output wire                               m_apply_valid,
    input  wire                               m_apply_ready
);

  // ===========================================================================
  // Sizes and states
  // ===========================================================================
  localparam integer INDEX_W = $clog2(NUM_PARTITIONS);
  localparam integer SUM_W = INDEX_W + COUNT_W;
  localparam integer CHUNK = 2;
  localparam integer CHUNKS = (NUM_PARTITIONS + CHUNK - 1) / CHUNK;
  localparam integer CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam integer ROWS_W = NUM_WAYS * NUM_PARTITIONS;
  localparam integer COUNTS_W = COUNT_W * NUM_PARTITIONS;
  localparam integer LOW_W = (NUM_WAYS + 1) / 2;
  localparam integer HIGH_W = NUM_WAYS - LOW_W;
  localparam integer TOP = NUM_PARTITIONS - 1;

  // One-hot states, so every enable comes straight from a flop
  localparam integer STATES = 8;
  localparam integer S_IDLE = 0;
  localparam integer S_LOAD = 1;
  localparam integer S_SUM = 2;
  localparam integer S_CHECK = 3;
  localparam integer S_GREEDY = 4;
  localparam integer S_KEEP = 5;
  localparam integer S_FILL = 6;
  localparam integer S_COPY = 7;

  localparam integer STEPS = 4;
  localparam integer STEP_GAIN = 0;
  localparam integer STEP_PAIR = 1;
  localparam integer STEP_FINAL = 2;
  localparam integer STEP_GIVE = 3;

  localparam [STATES-1:0] IDLE = 1 << S_IDLE;
  localparam [STEPS-1:0] FIRST_STEP = 1 << STEP_GAIN;
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] WAYS = NUM_WAYS[COUNT_W-1:0];
  localparam [SUM_W-1:0] SUM_WAYS = NUM_WAYS[SUM_W-1:0];
  localparam [INDEX_W:0] PASS_LAST = TOP[INDEX_W:0];
  localparam [CHUNK_W:0] SUM_END = CHUNKS[CHUNK_W:0];

  // ===========================================================================
  // Epoch timer and activity
  // ===========================================================================
  wire [NUM_PARTITIONS-1:0] epoch_active;

  hw_l2_alloc_epoch #(
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_epoch (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_epoch_length(cfg_epoch_length),
      .s_epoch_restart (s_epoch_restart),
      .s_act_valid     (s_act_valid),
      .s_act_partition (s_act_partition),
      .m_epoch_valid   (m_epoch_valid),
      .epoch_active    (epoch_active)
  );

  // ===========================================================================
  // Run control registers
  // ===========================================================================
  reg     [        STATES-1:0] state_reg;
  reg     [         STEPS-1:0] step_reg;
  reg                          request_reg;
  reg                          request_auto_reg;
  reg                          auto_reg;
  reg                          start_reg;
  reg                          running_reg;
  reg                          done_reg;
  reg                          infeasible_reg;
  reg                          apply_reg;
  reg     [         INDEX_W:0] index_reg;
  reg     [         CHUNK_W:0] chunk_reg;
  reg     [         SUM_W-1:0] chunk_sum_reg;
  reg     [         SUM_W-1:0] sum_reg;
  reg     [       COUNT_W-1:0] remaining_reg;
  reg     [         LOW_W-1:0] taken_low_reg;
  reg     [        HIGH_W-1:0] taken_high_reg;

  // Rows hold the mask being laid out and the way count of every partition.
  // The layout passes rotate the rows by one partition per cycle, so the
  // partitions in hand always sit in row 0 and the top row, and no row is
  // read through an index.
  reg     [        ROWS_W-1:0] mask_rows_reg;
  reg     [      COUNTS_W-1:0] count_rows_reg;
  reg     [      COUNTS_W-1:0] ceiling_rows_reg;
  reg     [        ROWS_W-1:0] result_reg;

  // Groups as counted, with the count and ceiling of their partition
  reg     [ GROUPS*PART_W-1:0] group_partition_reg;
  reg     [        GROUPS-1:0] group_first_reg;
  reg     [GROUPS*COUNT_W-1:0] group_count_reg;
  reg     [GROUPS*COUNT_W-1:0] group_ceiling_reg;

  wire                         keeping = state_reg[S_KEEP];
  wire                         greedy_give = state_reg[S_GREEDY] && step_reg[STEP_GIVE];

  // ===========================================================================
  // Floors and activity at the run start
  // ===========================================================================
  reg     [      COUNTS_W-1:0] start_counts;
  reg     [       COUNT_W-1:0] floor_value;
  integer                      part;
  integer                      row;
  integer                      search;
  integer                      target;

  always @(*) begin
    for (part = 0; part < NUM_PARTITIONS; part = part + 1) begin
      floor_value = cfg_floor[part*COUNT_W+:COUNT_W];
      if (floor_value != {COUNT_W{1'b0}}) begin
        start_counts[part*COUNT_W+:COUNT_W] = floor_value;
      end else if (epoch_active[part]) begin
        start_counts[part*COUNT_W+:COUNT_W] = COUNT_ONE;
      end else begin
        start_counts[part*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      end
    end
  end

  // ===========================================================================
  // Floor sum, one chunk of partitions per cycle
  // ===========================================================================
  // Padded to a power of two of chunks, so every chunk index reads a row
  localparam integer SLOTS = (1 << CHUNK_W) * CHUNK;

  wire    [SLOTS*COUNT_W-1:0] counts_padded;
  reg     [        SUM_W-1:0] chunk_sum;
  integer                     slot;

  generate
    if (SLOTS > NUM_PARTITIONS) begin : g_pad
      assign counts_padded = {{(SLOTS - NUM_PARTITIONS) * COUNT_W{1'b0}}, count_rows_reg};
    end else begin : g_no_pad
      assign counts_padded = count_rows_reg;
    end
  endgenerate

  always @(*) begin
    chunk_sum = {SUM_W{1'b0}};
    for (slot = 0; slot < CHUNK; slot = slot + 1) begin
      chunk_sum = chunk_sum + {{(SUM_W - COUNT_W) {1'b0}},
                               counts_padded[(chunk_reg[CHUNK_W-1:0]*CHUNK+slot)*COUNT_W+:COUNT_W]};
    end
  end

  // ===========================================================================
  // Bound partitions
  // ===========================================================================
  // A partition bound to several enabled groups is sized from the lowest one,
  // so only that group competes. A binding outside the build matches no row
  // and never becomes eligible.
  reg     [        GROUPS-1:0] group_first;
  reg     [GROUPS*COUNT_W-1:0] group_count_rows;
  reg     [GROUPS*COUNT_W-1:0] group_ceiling_rows;
  reg     [        PART_W-1:0] group_part;
  integer                      group;
  integer                      lower;
  integer                      row_group;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_first[group] = s_snap_enable[group];
      for (lower = 0; lower < group; lower = lower + 1) begin
        if (s_snap_enable[lower] && (s_snap_partition[lower*PART_W+:PART_W] ==
                                     s_snap_partition[group*PART_W+:PART_W])) begin
          group_first[group] = 1'b0;
        end
      end
    end
  end

  // Count and ceiling of each row_group's partition, read once before the greedy
  always @(*) begin
    for (row_group = 0; row_group < GROUPS; row_group = row_group + 1) begin
      group_part = group_partition_reg[row_group*PART_W+:PART_W];
      group_count_rows[row_group*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      group_ceiling_rows[row_group*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      for (row = 0; row < NUM_PARTITIONS; row = row + 1) begin
        if (group_part == row[PART_W-1:0]) begin
          group_count_rows[row_group*COUNT_W+:COUNT_W]   = count_rows_reg[row*COUNT_W+:COUNT_W];
          group_ceiling_rows[row_group*COUNT_W+:COUNT_W] = ceiling_rows_reg[row*COUNT_W+:COUNT_W];
        end
      end
    end
  end

  // ===========================================================================
  // Greedy step 1: marginal gain of every bound bound
  // ===========================================================================
  reg     [GROUPS*HIT_W-1:0] gain;
  reg     [      GROUPS-1:0] eligible;
  reg     [     COUNT_W-1:0] group_count;
  integer                    hit_way;
  integer                    bound;

  always @(*) begin
    for (bound = 0; bound < GROUPS; bound = bound + 1) begin
      group_count = group_count_reg[bound*COUNT_W+:COUNT_W];
      eligible[bound] = group_first_reg[bound] && (group_count != {COUNT_W{1'b0}}) &&
          (group_count < group_ceiling_reg[bound*COUNT_W+:COUNT_W]);

      gain[bound*HIT_W+:HIT_W] = {HIT_W{1'b0}};
      for (hit_way = 0; hit_way < NUM_WAYS; hit_way = hit_way + 1) begin
        if (group_count == hit_way[COUNT_W-1:0]) begin
          gain[bound*HIT_W+:HIT_W] = s_snap_hits[(bound*NUM_WAYS+hit_way)*HIT_W+:HIT_W];
        end
      end
    end
  end

  // Active partitions below their ceiling, for a way that no bound partition
  // can take
  reg [NUM_PARTITIONS-1:0] spare;
  reg [       COUNT_W-1:0] part_count;

  always @(*) begin
    for (search = 0; search < NUM_PARTITIONS; search = search + 1) begin
      part_count = count_rows_reg[search*COUNT_W+:COUNT_W];
      spare[search] = (part_count != {COUNT_W{1'b0}}) &&
          (part_count < ceiling_rows_reg[search*COUNT_W+:COUNT_W]);
    end
  end

  reg [  GROUPS*HIT_W-1:0] gain_reg;
  reg [        GROUPS-1:0] eligible_reg;
  reg [NUM_PARTITIONS-1:0] spare_reg;

  always @(posedge clk) begin
    if (state_reg[S_GREEDY] && step_reg[STEP_GAIN]) begin
      gain_reg     <= gain;
      eligible_reg <= eligible;
      spare_reg    <= spare;
    end
  end

  // ===========================================================================
  // Greedy step 2: best of each pair of groups, lowest spare partition
  // ===========================================================================
  // Largest gain wins and the lower partition wins a tie
  function automatic better;
    input first_valid;
    input [HIT_W-1:0] first_gain;
    input [PART_W-1:0] first_part;
    input second_valid;
    input [HIT_W-1:0] second_gain;
    input [PART_W-1:0] second_part;
    begin
      better = first_valid && (!second_valid || (first_gain > second_gain) ||
                               ((first_gain == second_gain) && (first_part < second_part)));
    end
  endfunction

  localparam integer PAIRS = GROUPS / 2;

  reg     [       PAIRS-1:0] pair_valid;
  reg     [ PAIRS*HIT_W-1:0] pair_gain;
  reg     [PAIRS*PART_W-1:0] pair_part;
  reg     [       PAIRS-1:0] pair_valid_reg;
  reg     [ PAIRS*HIT_W-1:0] pair_gain_reg;
  reg     [PAIRS*PART_W-1:0] pair_part_reg;
  integer                    pair;

  always @(*) begin
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      if (better(
              eligible_reg[2*pair],
              gain_reg[2*pair*HIT_W+:HIT_W],
              group_partition_reg[2*pair*PART_W+:PART_W],
              eligible_reg[2*pair+1],
              gain_reg[(2*pair+1)*HIT_W+:HIT_W],
              group_partition_reg[(2*pair+1)*PART_W+:PART_W]
          )) begin
        pair_valid[pair] = 1'b1;
        pair_gain[pair*HIT_W+:HIT_W] = gain_reg[2*pair*HIT_W+:HIT_W];
        pair_part[pair*PART_W+:PART_W] = group_partition_reg[2*pair*PART_W+:PART_W];
      end else begin
        pair_valid[pair] = eligible_reg[2*pair+1];
        pair_gain[pair*HIT_W+:HIT_W] = gain_reg[(2*pair+1)*HIT_W+:HIT_W];
        pair_part[pair*PART_W+:PART_W] = group_partition_reg[(2*pair+1)*PART_W+:PART_W];
      end
    end
  end

  reg                  spare_found;
  reg     [PART_W-1:0] spare_part;
  integer              lowest;

  always @(*) begin
    spare_found = 1'b0;
    spare_part  = {PART_W{1'b0}};
    for (lowest = NUM_PARTITIONS - 1; lowest >= 0; lowest = lowest - 1) begin
      if (spare_reg[lowest]) begin
        spare_found = 1'b1;
        spare_part  = lowest[PART_W-1:0];
      end
    end
  end

  reg              spare_found_reg;
  reg [PART_W-1:0] spare_part_reg;

  always @(posedge clk) begin
    if (state_reg[S_GREEDY] && step_reg[STEP_PAIR]) begin
      pair_valid_reg  <= pair_valid;
      pair_gain_reg   <= pair_gain;
      pair_part_reg   <= pair_part;
      spare_found_reg <= spare_found;
      spare_part_reg  <= spare_part;
    end
  end

  // ===========================================================================
  // Greedy step 3: best group, or the spare partition
  // ===========================================================================
  reg              winner;
  reg [PART_W-1:0] winner_choice;
  reg              winner_valid;
  reg [PART_W-1:0] winner_part;

  always @(*) begin
    if (better(
            pair_valid_reg[0],
            pair_gain_reg[0+:HIT_W],
            pair_part_reg[0+:PART_W],
            pair_valid_reg[1],
            pair_gain_reg[HIT_W+:HIT_W],
            pair_part_reg[PART_W+:PART_W]
        )) begin
      winner        = 1'b1;
      winner_choice = pair_part_reg[0+:PART_W];
    end else if (pair_valid_reg[1]) begin
      winner        = 1'b1;
      winner_choice = pair_part_reg[PART_W+:PART_W];
    end else begin
      winner        = spare_found_reg;
      winner_choice = spare_part_reg;
    end
  end

  always @(posedge clk) begin
    if (state_reg[S_GREEDY] && step_reg[STEP_FINAL]) begin
      winner_valid <= winner;
      winner_part  <= winner_choice;
    end
  end

  // ===========================================================================
  // Greedy step 4: the winner takes one way
  // ===========================================================================
  integer member;

  always @(posedge clk) begin
    if (state_reg[S_CHECK]) begin
      group_count_reg   <= group_count_rows;
      group_ceiling_reg <= group_ceiling_rows;
    end else if (greedy_give && winner_valid) begin
      for (member = 0; member < GROUPS; member = member + 1) begin
        if (group_partition_reg[member*PART_W+:PART_W] == winner_part) begin
          group_count_reg[member*COUNT_W+:COUNT_W] <=
              group_count_reg[member*COUNT_W+:COUNT_W] + COUNT_ONE;
        end
      end
    end
  end

  // ===========================================================================
  // Layout, lower and upper half of the ways
  // ===========================================================================
  // The keep pass takes a partition's own old ways that no lower partition
  // kept, lowest first, and its count row becomes the shortfall. The fill
  // pass then covers the shortfall from the ways that nobody holds. Each pass
  // handles the lower half of the ways of the partition in row 0 while the
  // upper half of the previous partition, rotated to the top row, is handled
  // in the same cycle. Each half depends only on its own taken ways, so this
  // gives the result of a whole-row pass at half the depth.
  wire [NUM_WAYS-1:0] low_row_mask = mask_rows_reg[0+:NUM_WAYS];
  wire [ COUNT_W-1:0] low_row_count = count_rows_reg[0+:COUNT_W];
  wire [NUM_WAYS-1:0] high_row_mask = mask_rows_reg[TOP*NUM_WAYS+:NUM_WAYS];
  wire [ COUNT_W-1:0] high_row_count = count_rows_reg[TOP*COUNT_W+:COUNT_W];
  wire [   LOW_W-1:0] low_candidates;
  wire [   LOW_W-1:0] low_picked;
  wire [ COUNT_W-1:0] low_remaining;
  wire [  HIGH_W-1:0] high_candidates;
  wire [  HIGH_W-1:0] high_picked;
  wire [ COUNT_W-1:0] shortfall;
  wire [NUM_WAYS-1:0] low_row_next;
  wire [NUM_WAYS-1:0] high_row_next;

  assign low_candidates = keeping ? (low_row_mask[LOW_W-1:0] & ~taken_low_reg) : ~taken_low_reg;
  assign high_candidates = keeping ? (high_row_mask[NUM_WAYS-1:LOW_W] & ~taken_high_reg) :
      ~taken_high_reg;

  assign low_row_next = keeping ? {low_row_mask[NUM_WAYS-1:LOW_W], low_picked} :
      (low_row_mask | {{HIGH_W{1'b0}}, low_picked});
  assign high_row_next = keeping ? {high_picked, high_row_mask[LOW_W-1:0]} :
      (high_row_mask | {high_picked, {LOW_W{1'b0}}});

  hw_l2_alloc_pick #(
      .WIDTH  (LOW_W),
      .COUNT_W(COUNT_W)
  ) u_pick_low (
      .candidates(low_candidates),
      .wanted    (low_row_count),
      .picked    (low_picked),
      .remaining (low_remaining)
  );

  hw_l2_alloc_pick #(
      .WIDTH  (HIGH_W),
      .COUNT_W(COUNT_W)
  ) u_pick_high (
      .candidates(high_candidates),
      .wanted    (high_row_count),
      .picked    (high_picked),
      .remaining (shortfall)
  );

  // The lower half runs for every partition, the upper half one cycle later.
  // Both flags are registers because they steer every row.
  reg  low_active;
  reg  high_active;

  // Row rotation and the in-place write of the top row, decoded a cycle
  // early so that the wide row enables come straight from flops
  reg  rows_shift_reg;
  reg  rows_top_reg;
  wire layout = state_reg[S_KEEP] || state_reg[S_FILL];

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= IDLE;
      step_reg         <= FIRST_STEP;
      request_reg      <= 1'b0;
      request_auto_reg <= 1'b0;
      auto_reg         <= 1'b0;
      start_reg        <= 1'b0;
      running_reg      <= 1'b0;
      done_reg         <= 1'b0;
      infeasible_reg   <= 1'b0;
      apply_reg        <= 1'b0;
      index_reg        <= {INDEX_W + 1{1'b0}};
      low_active       <= 1'b0;
      high_active      <= 1'b0;
      rows_shift_reg   <= 1'b0;
      rows_top_reg     <= 1'b0;
      chunk_reg        <= {CHUNK_W + 1{1'b0}};
      chunk_sum_reg    <= {SUM_W{1'b0}};
      sum_reg          <= {SUM_W{1'b0}};
      remaining_reg    <= {COUNT_W{1'b0}};
      taken_low_reg    <= {LOW_W{1'b0}};
      taken_high_reg   <= {HIGH_W{1'b0}};
      result_reg       <= {ROWS_W{1'b0}};
    end else begin
      start_reg      <= 1'b0;
      done_reg       <= 1'b0;
      rows_shift_reg <= 1'b0;
      rows_top_reg   <= 1'b0;

      if (done_reg) begin
        running_reg <= 1'b0;
      end

      if (m_apply_ready) begin
        apply_reg <= 1'b0;
      end

      // Enable and mode are taken at the epoch end
      if (m_epoch_valid) begin
        request_reg      <= cfg_alloc_enable;
        request_auto_reg <= cfg_alloc_mode;
      end

      if (state_reg[S_IDLE] && request_reg && s_snap_valid && !m_epoch_valid) begin
        state_reg   <= 1 << S_LOAD;
        request_reg <= 1'b0;
        auto_reg    <= request_auto_reg;
        start_reg   <= 1'b1;
        running_reg <= 1'b1;
      end

      if (state_reg[S_LOAD]) begin
        state_reg     <= 1 << S_SUM;
        chunk_reg     <= {CHUNK_W + 1{1'b0}};
        chunk_sum_reg <= {SUM_W{1'b0}};
        sum_reg       <= {SUM_W{1'b0}};
      end

      // Each chunk sum is added in the cycle after it is read, so the pass
      // ends one cycle after the last chunk
      if (state_reg[S_SUM]) begin
        chunk_sum_reg <= chunk_sum;
        sum_reg       <= sum_reg + chunk_sum_reg;
        chunk_reg     <= chunk_reg + 1'b1;
        if (chunk_reg == SUM_END) begin
          state_reg <= 1 << S_CHECK;
        end
      end

      if (state_reg[S_CHECK]) begin
        if (sum_reg > SUM_WAYS) begin
          state_reg      <= IDLE;
          done_reg       <= 1'b1;
          infeasible_reg <= 1'b1;
        end else begin
          state_reg     <= 1 << S_GREEDY;
          step_reg      <= FIRST_STEP;
          remaining_reg <= WAYS - sum_reg[COUNT_W-1:0];
        end
      end

      if (state_reg[S_GREEDY]) begin
        step_reg <= {step_reg[STEPS-2:0], step_reg[STEPS-1]};
        if (step_reg[STEP_GAIN] && remaining_reg == {COUNT_W{1'b0}}) begin
          state_reg      <= 1 << S_KEEP;
          step_reg       <= FIRST_STEP;
          index_reg      <= {INDEX_W + 1{1'b0}};
          low_active     <= 1'b1;
          high_active    <= 1'b0;
          rows_shift_reg <= 1'b1;
          taken_low_reg  <= {LOW_W{1'b0}};
          taken_high_reg <= {HIGH_W{1'b0}};
        end
        if (step_reg[STEP_GIVE]) begin
          remaining_reg <= remaining_reg - COUNT_ONE;
        end
      end

      if (layout) begin
        if (low_active) begin
          taken_low_reg <= taken_low_reg | low_picked;
        end
        if (high_active) begin
          taken_high_reg <= taken_high_reg | high_picked;
        end
        index_reg      <= index_reg + 1'b1;
        low_active     <= (index_reg != PASS_LAST);
        high_active    <= 1'b1;
        rows_shift_reg <= (index_reg != PASS_LAST);
        rows_top_reg   <= (index_reg == PASS_LAST);
        if (!low_active) begin
          index_reg      <= {INDEX_W + 1{1'b0}};
          low_active     <= 1'b1;
          high_active    <= 1'b0;
          rows_shift_reg <= keeping;
          rows_top_reg   <= 1'b0;
          state_reg      <= keeping ? (1 << S_FILL) : (1 << S_COPY);
        end
      end

      if (state_reg[S_COPY]) begin
        state_reg      <= IDLE;
        done_reg       <= 1'b1;
        infeasible_reg <= 1'b0;
        result_reg     <= mask_rows_reg;
        apply_reg      <= auto_reg;
      end
    end
  end

  // ===========================================================================
  // Row storage
  // ===========================================================================
  always @(posedge clk) begin
    if (state_reg[S_LOAD]) begin
      mask_rows_reg       <= cfg_part_mask;
      count_rows_reg      <= start_counts;
      ceiling_rows_reg    <= cfg_ceiling;
      group_partition_reg <= s_snap_partition;
      group_first_reg     <= group_first;
    end

    if (greedy_give && winner_valid) begin
      for (target = 0; target < NUM_PARTITIONS; target = target + 1) begin
        if (winner_part == target[PART_W-1:0]) begin
          count_rows_reg[target*COUNT_W+:COUNT_W] <=
              count_rows_reg[target*COUNT_W+:COUNT_W] + COUNT_ONE;
        end
      end
    end

    // Rows rotate down by one while the lower half runs, and the top row is
    // written in place in the last cycle of a pass
    if (rows_shift_reg) begin
      mask_rows_reg[0+:(TOP-1)*NUM_WAYS] <= mask_rows_reg[NUM_WAYS+:(TOP-1)*NUM_WAYS];
      count_rows_reg[0+:(TOP-1)*COUNT_W] <= count_rows_reg[COUNT_W+:(TOP-1)*COUNT_W];
      mask_rows_reg[TOP*NUM_WAYS+:NUM_WAYS] <= low_row_next;
      count_rows_reg[TOP*COUNT_W+:COUNT_W] <= low_remaining;
      if (high_active) begin
        mask_rows_reg[(TOP-1)*NUM_WAYS+:NUM_WAYS] <= high_row_next;
        count_rows_reg[(TOP-1)*COUNT_W+:COUNT_W]  <= shortfall;
      end else begin
        mask_rows_reg[(TOP-1)*NUM_WAYS+:NUM_WAYS] <= high_row_mask;
        count_rows_reg[(TOP-1)*COUNT_W+:COUNT_W]  <= high_row_count;
      end
    end

    if (rows_top_reg) begin
      mask_rows_reg[TOP*NUM_WAYS+:NUM_WAYS] <= high_row_next;
      count_rows_reg[TOP*COUNT_W+:COUNT_W]  <= shortfall;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign m_run_start      = start_reg;
  assign m_run_done       = done_reg;
  assign m_run_infeasible = infeasible_reg;
  assign m_running        = running_reg;
  assign m_result_mask    = result_reg;
  assign m_apply_valid    = apply_reg;

endmodule
