// =============================================================================
// hw_l2_admit_quota_chk.sv : assertions for miss-slot counts and grants
// =============================================================================

module hw_l2_admit_quota_chk #(
    parameter int NUM_PARTITIONS = 64,
    parameter int MSHRS_PER_BANK = 16,
    parameter int COUNT_W        = 5,
    parameter int POOL_W         = 12
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     take_grant,
    input logic        [                       5:0] take_partition,
    input logic                                     out_grant,
    input logic                                     out_alloc,
    input logic        [                       5:0] out_partition,
    input logic                                     free_valid,
    input logic        [                       5:0] free_partition,
    input logic        [NUM_PARTITIONS*COUNT_W-1:0] min_applied,
    input logic                                     min_change_valid,
    input logic        [NUM_PARTITIONS*COUNT_W-1:0] cfg_mshr_max,
    input logic        [        NUM_PARTITIONS-1:0] port_waiting,
    input logic        [        NUM_PARTITIONS-1:0] latency_class,
    input logic        [        NUM_PARTITIONS-1:0] urgent,
    input logic        [        NUM_PARTITIONS-1:0] grant_now,
    input logic        [NUM_PARTITIONS*COUNT_W-1:0] held_reg,
    input logic        [NUM_PARTITIONS*COUNT_W-1:0] granted_reg,
    input logic        [               COUNT_W-1:0] total_reg,
    input logic signed [                POOL_W-1:0] pool_reg,
    input logic        [NUM_PARTITIONS*COUNT_W-1:0] used_reg,
    input logic                                     turn_valid,
    input logic        [                       5:0] turn_partition,
    input logic                                     turn_blocked,
    input logic        [        NUM_PARTITIONS-1:0] pool_open_reg,
    input logic        [        NUM_PARTITIONS-1:0] pool_open_two_reg,
    input logic                                     total_free_reg,
    input logic                                     total_free_two_reg
);

  logic rst_n_q;
  logic rules_off;

  always_ff @(posedge clk) rst_n_q <= rst_n;
  assign rules_off = !rst_n || !rst_n_q;

  int held_ref   [NUM_PARTITIONS];
  int granted_ref[NUM_PARTITIONS];

  function automatic int used(int p);
    used = int'(held_reg[p*COUNT_W+:COUNT_W]) + int'(granted_reg[p*COUNT_W+:COUNT_W]);
  endfunction

  // Reference counts: held are allocations less frees, granted are grants
  // taken less outcomes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        held_ref[p]    <= 0;
        granted_ref[p] <= 0;
      end
    end else begin
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        held_ref[p] <= held_ref[p] + int'(out_alloc && (int'(out_partition) == p)) -
            int'(free_valid && (int'(free_partition) == p));
        granted_ref[p] <= granted_ref[p] + int'(take_grant && (int'(take_partition) == p)) -
            int'(out_grant && (int'(out_partition) == p));
      end
      if (free_valid && (int'(free_partition) < NUM_PARTITIONS) &&
          (held_ref[free_partition] == 0)) begin
        $error("admit: MSHR freed for partition %0d, which holds none", free_partition);
      end
    end
  end

  // Counts, total and pool against their definitions
  always_ff @(posedge clk) begin
    if (!rules_off) begin
      automatic int total = 0;
      automatic int reserved = 0;
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        automatic int minimum = int'(min_applied[p*COUNT_W+:COUNT_W]);
        if (int'(held_reg[p*COUNT_W+:COUNT_W]) != held_ref[p]) begin
          $error("admit: partition %0d holds %0d slots, allocations less frees give %0d", p,
                 held_reg[p*COUNT_W+:COUNT_W], held_ref[p]);
        end
        if (int'(granted_reg[p*COUNT_W+:COUNT_W]) != granted_ref[p]) begin
          $error("admit: partition %0d has %0d grants, takes less outcomes give %0d", p,
                 granted_reg[p*COUNT_W+:COUNT_W], granted_ref[p]);
        end
        total += used(p);
        reserved += (used(p) > minimum) ? used(p) : minimum;
      end
      if (int'(total_reg) != total) begin
        $error("admit: total %0d, sum of held and granted %0d", total_reg, total);
      end
      if (total > MSHRS_PER_BANK) begin
        $error("admit: %0d slots held or granted, more than the %0d MSHRs", total, MSHRS_PER_BANK);
      end
      if (int'(pool_reg) != MSHRS_PER_BANK - reserved) begin
        $error("admit: pool %0d, definition gives %0d", pool_reg, MSHRS_PER_BANK - reserved);
      end
    end
  end

  // A grant needs an MSHR free after the outstanding grants, stays below the
  // maximum decided on in the previous cycle and, above the minimum, needs a
  // positive pool and fewer than two MSHRs waiting for the memory port
  logic [NUM_PARTITIONS*COUNT_W-1:0] max_q;
  logic [NUM_PARTITIONS*COUNT_W-1:0] min_q;
  logic [NUM_PARTITIONS-1:0] waiting_q;
  logic min_change_q;
  always_ff @(posedge clk) begin
    max_q        <= cfg_mshr_max;
    min_q        <= min_applied;
    waiting_q    <= port_waiting;
    min_change_q <= min_change_valid;
  end

  always_ff @(posedge clk) begin
    if (!rules_off && take_grant) begin
      automatic int p = int'(take_partition);
      if (int'(total_reg) >= MSHRS_PER_BANK) begin
        $error("admit: grant to partition %0d with no MSHR free after the grants", p);
      end
      if (used(p) >= int'(max_q[p*COUNT_W+:COUNT_W])) begin
        $error("admit: grant takes partition %0d to %0d slots, maximum %0d", p, used(p) + 1,
               max_q[p*COUNT_W+:COUNT_W]);
      end
      if ((used(
              p
          ) >= int'(min_q[p*COUNT_W+:COUNT_W])) &&
              (waiting_q[p] || ((pool_reg <= 0) && !min_change_q))) begin
        $error("admit: grant above the minimum of partition %0d without pool or port room", p);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Concurrent forms of the grant and pool rules
  // ---------------------------------------------------------------------------
  logic [NUM_PARTITIONS-1:0] latency_q;
  always_ff @(posedge clk) latency_q <= latency_class;

  // Terms as signals, so the assertions see sampled values. The urgency
  // check skips the first cycle after reset, whose urgency was still reset.
  int                        take_used;
  int                        take_max;
  int                        take_min;
  logic                      take_waiting;
  int                        pool_expected;
  logic [NUM_PARTITIONS-1:0] urgent_expected;
  logic [NUM_PARTITIONS-1:0] reserved_room;

  always_comb begin
    automatic int p = int'(take_partition);
    automatic int reserved = 0;
    take_used    = 0;
    take_max     = 0;
    take_min     = 0;
    take_waiting = 1'b0;
    if (p < NUM_PARTITIONS) begin
      take_used    = used(p);
      take_max     = int'(max_q[p*COUNT_W+:COUNT_W]);
      take_min     = int'(min_q[p*COUNT_W+:COUNT_W]);
      take_waiting = waiting_q[p];
    end
    for (int q = 0; q < NUM_PARTITIONS; q++) begin
      automatic int minimum = int'(min_applied[q*COUNT_W+:COUNT_W]);
      reserved += (used(q) > minimum) ? used(q) : minimum;
      urgent_expected[q] = latency_q[q] || (used(q) < minimum);
      reserved_room[q] = (used(q) < minimum) && (used(q) < int'(cfg_mshr_max[q*COUNT_W+:COUNT_W]));
    end
    pool_expected = MSHRS_PER_BANK - reserved;
  end

  a_grant_slot :
  assert property (@(posedge clk) disable iff (rules_off) take_grant |-> int'(total_reg) < MSHRS_PER_BANK)
  else $error("admit: grant with every MSHR held or granted");

  a_grant_max :
  assert property (@(posedge clk) disable iff (rules_off) take_grant |-> take_used < take_max)
  else $error("admit: grant at the maximum of partition %0d", take_partition);

  a_grant_pool :
  assert property (@(posedge clk) disable iff (rules_off)
      take_grant && !min_change_q && take_used >= take_min |-> pool_reg > 0 && !take_waiting)
  else $error("admit: grant above the minimum of partition %0d without pool", take_partition);

  // The registered used count and the grant terms against the counts
  logic [NUM_PARTITIONS-1:0] used_copy_ok;
  always_comb begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      used_copy_ok[p] = int'(used_reg[p*COUNT_W+:COUNT_W]) == used(p);
    end
  end

  a_used_copy :
  assert property (@(posedge clk) disable iff (rules_off) &used_copy_ok)
  else $error("admit: used count copy %b differs from held plus granted", used_copy_ok);

  a_pool_terms :
  assert property (@(posedge clk) disable iff (rules_off)
      total_free_reg == (int'(total_reg) < MSHRS_PER_BANK) &&
      total_free_two_reg == (int'(total_reg) + 1 < MSHRS_PER_BANK))
  else
    $error(
        "admit: registered pool or total terms differ from the pool %0d and total %0d",
        pool_reg,
        total_reg
    );

  // Pool turn: the terms follow the turn kept after the previous cycle, and a
  // take granted from the pool while another partition kept the turn two
  // cycles before leaves a pool slot for that partition
  logic       turn_q;
  logic [5:0] turn_partition_q;
  logic       turn_qq;
  logic [5:0] turn_partition_qq;
  always_ff @(posedge clk) begin
    turn_q            <= turn_valid && !turn_blocked && rst_n;
    turn_partition_q  <= turn_partition;
    turn_qq           <= turn_q;
    turn_partition_qq <= turn_partition_q;
  end

  logic [NUM_PARTITIONS-1:0] pool_open_expected;
  logic [NUM_PARTITIONS-1:0] pool_open_two_expected;
  always_comb begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      automatic logic other = turn_q && (int'(turn_partition_q) != p);
      pool_open_expected[p]     = (pool_reg >= 1) && (!other || (pool_reg >= 2));
      pool_open_two_expected[p] = (pool_reg >= 2) && (!other || (pool_reg >= 3));
    end
  end

  a_pool_open_terms :
  assert property (@(posedge clk) disable iff (rules_off)
      pool_open_reg == pool_open_expected && pool_open_two_reg == pool_open_two_expected)
  else
    $error(
        "admit: pool terms %b and %b, pool %0d and turn give %b and %b",
        pool_open_reg,
        pool_open_two_reg,
        pool_reg,
        pool_open_expected,
        pool_open_two_expected
    );

  a_turn_hold :
  assert property (@(posedge clk) disable iff (rules_off)
      take_grant && !min_change_q && take_used >= take_min && turn_qq &&
      turn_partition_qq != take_partition |-> pool_reg >= 2)
  else $error("admit: pool grant to partition %0d took the slot held for partition %0d", take_partition,
              turn_partition_qq);

  a_pool_definition :
  assert property (@(posedge clk) disable iff (rules_off) int'(pool_reg) == pool_expected)
  else $error("admit: pool %0d, definition gives %0d", pool_reg, pool_expected);

  a_urgent_class :
  assert property (@(posedge clk) disable iff (rules_off) rst_n_q |-> urgent == urgent_expected)
  else $error("admit: urgent %b, latency class and minima give %b", urgent, urgent_expected);

  // A partition below its minimum has a grant while the pool is not negative,
  // unless a take or free of the same cycle moves the counts
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_reserved
    a_reserved_grant :
    assert property (@(posedge clk) disable iff (rules_off)
        !take_grant && !free_valid && pool_expected >= 0 && reserved_room[p] |-> grant_now[p])
    else $error("admit: partition %0d below its minimum has no grant", p);
  end

endmodule

bind hw_l2_admit_quota hw_l2_admit_quota_chk #(
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .MSHRS_PER_BANK(MSHRS_PER_BANK),
    .COUNT_W       (COUNT_W),
    .POOL_W        (POOL_W)
) u_hw_l2_admit_quota_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .take_grant        (take_grant),
    .take_partition    (take_partition),
    .out_grant         (out_grant),
    .out_alloc         (out_alloc),
    .out_partition     (out_partition),
    .free_valid        (free_valid),
    .free_partition    (free_partition),
    .min_applied       (min_applied),
    .min_change_valid  (min_change_valid),
    .cfg_mshr_max      (cfg_mshr_max),
    .port_waiting      (port_waiting),
    .latency_class     (cfg_latency_class),
    .urgent            (urgent),
    .grant_now         (grant_now),
    .held_reg          (held_reg),
    .granted_reg       (granted_reg),
    .total_reg         (total_reg),
    .pool_reg          (pool_reg),
    .used_reg          (used_reg),
    .turn_valid        (turn_valid),
    .turn_partition    (turn_partition),
    .turn_blocked      (turn_blocked),
    .pool_open_reg     (pool_open_reg),
    .pool_open_two_reg (pool_open_two_reg),
    .total_free_reg    (total_free_reg),
    .total_free_two_reg(total_free_two_reg)
);
