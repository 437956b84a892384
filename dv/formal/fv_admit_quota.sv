// =============================================================================
// fv_admit_quota.sv : miss-slot grants, counts and pool of one bank
// =============================================================================

module fv_admit_quota #(
    parameter int NUM_PARTITIONS = 4,
    parameter int MSHRS_PER_BANK = 4,
    parameter int PART_W         = 6,
    parameter int COUNT_W        = 5,
    parameter int POOL_W         = 12,
    parameter int INDEX_W        = $clog2(NUM_PARTITIONS)
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     take_grant,
    input logic        [                PART_W-1:0] take_partition,
    input logic                                     out_grant,
    input logic                                     out_alloc,
    input logic        [                PART_W-1:0] out_partition,
    input logic                                     free_valid,
    input logic        [                PART_W-1:0] free_partition,
    input logic        [NUM_PARTITIONS*COUNT_W-1:0] min_applied,
    input logic                                     min_change_valid,
    input logic        [                PART_W-1:0] min_change_partition,
    input logic        [               COUNT_W-1:0] min_change_value,
    input logic        [NUM_PARTITIONS*COUNT_W-1:0] cfg_mshr_max,
    input logic        [        NUM_PARTITIONS-1:0] cfg_latency_class,
    input logic        [        NUM_PARTITIONS-1:0] port_waiting,
    input logic                                     turn_valid,
    input logic        [                PART_W-1:0] turn_partition,
    input logic                                     turn_blocked,
    input logic        [        NUM_PARTITIONS-1:0] grant_now,
    input logic        [        NUM_PARTITIONS-1:0] urgent,
    input logic        [NUM_PARTITIONS*COUNT_W-1:0] held_reg,
    input logic        [NUM_PARTITIONS*COUNT_W-1:0] granted_reg,
    input logic        [               COUNT_W-1:0] total_reg,
    input logic signed [                POOL_W-1:0] pool_reg
);

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  logic live_reg = 1'b0;
  always_ff @(posedge clk) live_reg <= rst_n;
  wire live = started && rst_n && live_reg;

  // ===========================================================================
  // Reference counts from the port events
  // ===========================================================================
  logic [NUM_PARTITIONS-1:0][COUNT_W-1:0] held_ref;
  logic [NUM_PARTITIONS-1:0][COUNT_W-1:0] granted_ref;
  logic [NUM_PARTITIONS-1:0][COUNT_W-1:0] min_ref;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (!rst_n) begin
        held_ref[p]    <= '0;
        granted_ref[p] <= '0;
        min_ref[p]     <= '0;
      end else begin
        held_ref[p] <= held_ref[p] + COUNT_W'(out_alloc && out_partition == p) -
            COUNT_W'(free_valid && free_partition == p);
        granted_ref[p] <= granted_ref[p] + COUNT_W'(take_grant && take_partition == p) -
            COUNT_W'(out_grant && out_partition == p);
        if (min_change_valid && min_change_partition == p) min_ref[p] <= min_change_value;
      end
    end
  end

  // Sums are wide enough that no count can wrap inside them
  localparam int SUM_W = COUNT_W + $clog2(NUM_PARTITIONS) + 2;

  logic [NUM_PARTITIONS-1:0][SUM_W-1:0] used_ref;
  logic [SUM_W-1:0] total_ref;
  logic [SUM_W-1:0] reserved_ref;
  logic [SUM_W-1:0] min_sum;
  logic signed [POOL_W-1:0] pool_ref;

  always_comb begin
    total_ref    = '0;
    reserved_ref = '0;
    min_sum      = '0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      used_ref[p]  = SUM_W'(held_ref[p]) + SUM_W'(granted_ref[p]);
      total_ref    = total_ref + used_ref[p];
      reserved_ref = reserved_ref + ((used_ref[p] > min_ref[p]) ? used_ref[p] : min_ref[p]);
      min_sum      = min_sum + min_ref[p];
    end
    pool_ref = POOL_W'(MSHRS_PER_BANK) - POOL_W'(reserved_ref);
  end

  // ===========================================================================
  // Legal event sequences
  // ===========================================================================
  // Admission registers grant_now with the op it presents, so a take with a
  // grant follows a grant_now of that partition in the cycle before. An
  // outcome needs an outstanding grant and a free needs a held slot. The
  // applied minima move one partition per cycle and the register file refuses
  // minima that sum above the MSHRs.
  logic [NUM_PARTITIONS-1:0] grant_now_reg;
  always_ff @(posedge clk) grant_now_reg <= grant_now;

  logic [SUM_W-1:0] min_sum_next;
  always_comb
    min_sum_next = min_sum - SUM_W'(min_ref[min_change_partition[INDEX_W-1:0]]) +
        SUM_W'(min_change_value);

  always_comb begin
    if (started) begin
      assume (take_partition < NUM_PARTITIONS);
      assume (out_partition < NUM_PARTITIONS);
      assume (free_partition < NUM_PARTITIONS);
      assume (min_change_partition < NUM_PARTITIONS);
      for (int p = 0; p < NUM_PARTITIONS; p++)
      assume (min_applied[p*COUNT_W+:COUNT_W] == min_ref[p]);
      if (!live) assume (!take_grant && !out_grant && !free_valid && !min_change_valid);
      if (take_grant) assume (grant_now_reg[take_partition[INDEX_W-1:0]]);
      if (out_alloc) assume (out_grant);
      if (out_grant) assume (granted_ref[out_partition[INDEX_W-1:0]] != '0);
      if (free_valid) assume (held_ref[free_partition[INDEX_W-1:0]] != '0);
      if (min_change_valid)
        assume (min_change_value <= MSHRS_PER_BANK && min_sum_next <= MSHRS_PER_BANK);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Three tasks share this harness. The count task proves the counts and the
  // grant rules, and the pool and reserved grant tasks take those proved
  // properties as assumptions.
`ifdef FV_COUNTS_ONLY
  localparam bit COUNTS_ASSUMED = 1'b0;
  localparam bit POOL_CHECKED = 1'b0;
  localparam bit RESERVED_CHECKED = 1'b0;
`elsif FV_POOL_ONLY
  localparam bit COUNTS_ASSUMED = 1'b1;
  localparam bit POOL_CHECKED = 1'b1;
  localparam bit RESERVED_CHECKED = 1'b0;
`elsif FV_RESERVED_ONLY
  localparam bit COUNTS_ASSUMED = 1'b1;
  localparam bit POOL_CHECKED = 1'b0;
  localparam bit RESERVED_CHECKED = 1'b1;
`else
  localparam bit COUNTS_ASSUMED = 1'b0;
  localparam bit POOL_CHECKED = 1'b1;
  localparam bit RESERVED_CHECKED = 1'b1;
`endif

  logic [NUM_PARTITIONS*COUNT_W-1:0] max_reg;
  logic [NUM_PARTITIONS*COUNT_W-1:0] min_reg;
  logic [        NUM_PARTITIONS-1:0] waiting_reg;
  logic [        NUM_PARTITIONS-1:0] latency_reg;
  logic                              min_change_reg;
  always_ff @(posedge clk) begin
    max_reg        <= cfg_mshr_max;
    min_reg        <= min_applied;
    waiting_reg    <= port_waiting;
    latency_reg    <= cfg_latency_class;
    min_change_reg <= min_change_valid;
  end

  wire [INDEX_W-1:0] take_index = take_partition[INDEX_W-1:0];
  wire [SUM_W-1:0] take_used = used_ref[take_index];
  wire [COUNT_W-1:0] take_max = max_reg[take_index*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] take_min = min_reg[take_index*COUNT_W+:COUNT_W];

  // Counts and grants
  wire slots_ok = total_ref <= MSHRS_PER_BANK;
  wire minima_ok = min_sum <= MSHRS_PER_BANK;
  wire total_ok = total_reg == total_ref;
  wire grant_slot_ok = !take_grant || total_ref < MSHRS_PER_BANK;
  wire grant_max_ok = !take_grant || take_used < take_max;

  // Pool
  wire pool_ok = pool_reg == pool_ref;
  wire grant_pool_ok = !take_grant || take_used < take_min || min_change_reg ||
      (pool_ref > 0 && !waiting_reg[take_index]);

  // A pool grant while another partition kept the turn two cycles before
  // leaves the last pool slot to that partition
  logic              turn_reg = 1'b0;
  logic [PART_W-1:0] turn_partition_reg;
  logic              turn_old_reg = 1'b0;
  logic [PART_W-1:0] turn_partition_old_reg;
  always_ff @(posedge clk) begin
    turn_reg               <= turn_valid && !turn_blocked && rst_n;
    turn_partition_reg     <= turn_partition;
    turn_old_reg           <= turn_reg;
    turn_partition_old_reg <= turn_partition_reg;
  end

  wire turn_hold_ok = !take_grant || take_used < take_min || min_change_reg || !turn_old_reg ||
      turn_partition_old_reg == take_partition || pool_ref >= 2;

  always_ff @(posedge clk) begin
    if (live) begin
      if (COUNTS_ASSUMED) begin
        assume (slots_ok && minima_ok && total_ok && grant_slot_ok && grant_max_ok);
      end else begin
        a_slots : assert (slots_ok);
        a_minima : assert (minima_ok);
        a_total : assert (total_ok);
        a_grant_slot : assert (grant_slot_ok);
        a_grant_max : assert (grant_max_ok);
      end
      if (POOL_CHECKED) begin
        a_pool : assert (pool_ok);
        a_grant_pool : assert (grant_pool_ok);
        a_turn_hold : assert (turn_hold_ok);
      end
    end
  end

  // A partition below its reserved minimum and below its maximum has a grant
  // whenever the pool is not negative, as long as no take or free changes the
  // counts in the same cycle
  wire quiet = !take_grant && !free_valid;

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    wire reserved_room = used_ref[p] < min_ref[p] && used_ref[p] < cfg_mshr_max[p*COUNT_W+:COUNT_W] &&
        pool_ref >= 0;
    wire reserved_ok = !quiet || !reserved_room || grant_now[p];
    wire held_ok = held_reg[p*COUNT_W+:COUNT_W] == held_ref[p];
    wire granted_ok = granted_reg[p*COUNT_W+:COUNT_W] == granted_ref[p];
    wire urgent_ok = urgent[p] == (latency_reg[p] || used_ref[p] < min_ref[p]);

    always_ff @(posedge clk) begin
      if (live) begin
        if (COUNTS_ASSUMED) begin
          assume (held_ok && granted_ok && urgent_ok);
        end else begin
          a_held : assert (held_ok);
          a_granted : assert (granted_ok);
          a_urgent : assert (urgent_ok);
        end
        if (RESERVED_CHECKED) a_reserved_grant : assert (reserved_ok);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (live) begin
      c_full : cover (take_grant && total_ref == MSHRS_PER_BANK - 1 && take_used >= take_min);
      c_return :
      cover (out_grant && !out_alloc && free_valid && take_grant && take_partition == out_partition);
      c_negative : cover (pool_reg < 0);
      c_reserved_empty_pool : cover (quiet && g_part[1].reserved_room && pool_ref == 0);
      c_turn_hold : cover (turn_old_reg && pool_ref == 1 && take_grant && take_partition == turn_partition_old_reg);
    end
  end

endmodule

bind hw_l2_admit_quota fv_admit_quota #(
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .MSHRS_PER_BANK(MSHRS_PER_BANK),
    .PART_W        (PART_W),
    .COUNT_W       (COUNT_W),
    .POOL_W        (POOL_W)
) u_fv_admit_quota (
    .clk                 (clk),
    .rst_n               (rst_n),
    .take_grant          (take_grant),
    .take_partition      (take_partition),
    .out_grant           (out_grant),
    .out_alloc           (out_alloc),
    .out_partition       (out_partition),
    .free_valid          (free_valid),
    .free_partition      (free_partition),
    .min_applied         (min_applied),
    .min_change_valid    (min_change_valid),
    .min_change_partition(min_change_partition),
    .min_change_value    (min_change_value),
    .cfg_mshr_max        (cfg_mshr_max),
    .cfg_latency_class   (cfg_latency_class),
    .port_waiting        (port_waiting),
    .turn_valid          (turn_valid),
    .turn_partition      (turn_partition),
    .turn_blocked        (turn_blocked),
    .grant_now           (grant_now),
    .urgent              (urgent),
    .held_reg            (held_reg),
    .granted_reg         (granted_reg),
    .total_reg           (total_reg),
    .pool_reg            (pool_reg)
);
