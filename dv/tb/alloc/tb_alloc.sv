// =============================================================================
// tb_alloc.sv : allocation engine testbench with its own allocation model
// =============================================================================

`include "hw_l2_defs.vh"

module tb_alloc #(
    parameter int NUM_WAYS       = 16,
    parameter int NUM_PARTITIONS = 64
);

  // ===========================================================================
  // Widths and limits
  // ===========================================================================
  localparam int PART_W = `HW_L2_PART_W;
  localparam int COUNT_W = `HW_L2_COUNT_W;
  localparam int GROUPS = `HW_L2_NUM_GROUPS;
  localparam int HIT_W = 32;
  localparam int RUN_LIMIT = 256;
  localparam int SNAP_DELAY_MAX = 8;
  localparam int LENGTH_MIN = 256;

  typedef logic [NUM_WAYS-1:0] mask_t;
  typedef mask_t masks_t[NUM_PARTITIONS];
  typedef int counts_t[NUM_PARTITIONS];

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                               s_act_valid;
  logic [                 PART_W-1:0] s_act_partition;
  wire                                m_epoch_valid;
  logic                               s_snap_valid;
  logic [  GROUPS*NUM_WAYS*HIT_W-1:0] s_snap_hits;
  logic [                 GROUPS-1:0] s_snap_enable;
  logic [          GROUPS*PART_W-1:0] s_snap_partition;
  logic [NUM_WAYS*NUM_PARTITIONS-1:0] cfg_part_mask;
  logic [ COUNT_W*NUM_PARTITIONS-1:0] cfg_floor;
  logic [ COUNT_W*NUM_PARTITIONS-1:0] cfg_ceiling;
  logic                               cfg_alloc_enable;
  logic                               cfg_alloc_mode;
  logic [                       31:0] cfg_epoch_length;
  logic                               s_epoch_restart;
  wire                                m_run_start;
  wire                                m_run_done;
  wire                                m_run_infeasible;
  wire                                m_running;
  wire  [NUM_WAYS*NUM_PARTITIONS-1:0] m_result_mask;
  wire                                m_apply_valid;
  logic                               m_apply_ready;

  hw_l2_alloc #(
      .NUM_WAYS      (NUM_WAYS),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_act_valid     (s_act_valid),
      .s_act_partition (s_act_partition),
      .m_epoch_valid   (m_epoch_valid),
      .s_snap_valid    (s_snap_valid),
      .s_snap_hits     (s_snap_hits),
      .s_snap_enable   (s_snap_enable),
      .s_snap_partition(s_snap_partition),
      .cfg_part_mask   (cfg_part_mask),
      .cfg_floor       (cfg_floor),
      .cfg_ceiling     (cfg_ceiling),
      .cfg_alloc_enable(cfg_alloc_enable),
      .cfg_alloc_mode  (cfg_alloc_mode),
      .cfg_epoch_length(cfg_epoch_length),
      .s_epoch_restart (s_epoch_restart),
      .m_run_start     (m_run_start),
      .m_run_done      (m_run_done),
      .m_run_infeasible(m_run_infeasible),
      .m_running       (m_running),
      .m_result_mask   (m_result_mask),
      .m_apply_valid   (m_apply_valid),
      .m_apply_ready   (m_apply_ready)
  );

  // ===========================================================================
  // Test knobs
  // ===========================================================================
  int epochs = 40;
  int length_min = 256;
  int length_max = 400;
  int mode_sel = 2;  // 0 software, 1 automatic, 2 either
  int enable_pct = 90;
  int act_pct = 60;
  int active_max = NUM_WAYS / 2;
  int over_pct = 10;
  int floor_pct = 3;
  int ceiling_pct = 20;
  int tie_pct = 30;
  int bind_pct = 70;
  int restart_pct = 0;
  int end_restart_pct = 0;
  int resets = 0;
  int ready_pct = 70;
  int overlap_pct = 5;
  int soft_apply_pct = 70;
  int min_infeasible = 0;
  int min_applies = 0;
  int min_withdraws = 0;
  int min_run_resets = 0;
  int run_resets;
  int max_cycles;

  // ===========================================================================
  // Reference model of one run
  // ===========================================================================
  function automatic int popcount(mask_t value);
    popcount = 0;
    for (int way = 0; way < NUM_WAYS; way++) popcount += value[way];
  endfunction

  // Greedy hand-out and mask layout, over partitions in index order
  function automatic void model_run(
      input logic [NUM_PARTITIONS-1:0] active, input counts_t floors, input counts_t ceilings,
      input masks_t old_masks, input logic [GROUPS*NUM_WAYS*HIT_W-1:0] hits,
      input logic [GROUPS-1:0] group_enable, input logic [GROUPS*PART_W-1:0] group_partition,
      output bit infeasible, output counts_t counts, output masks_t new_masks);
    int    sum;
    int    group_of[NUM_PARTITIONS];
    int    best;
    logic [HIT_W-1:0] best_gain;
    logic [HIT_W-1:0] gain;
    mask_t taken;
    int    need;

    sum = 0;
    for (int part = 0; part < NUM_PARTITIONS; part++) begin
      counts[part] = 0;
      new_masks[part] = '0;
      group_of[part] = -1;
      if (active[part] || floors[part] != 0) begin
        counts[part] = (floors[part] > 1) ? floors[part] : 1;
        sum += counts[part];
      end
    end
    infeasible = (sum > NUM_WAYS);
    if (infeasible) return;

    for (int group = GROUPS - 1; group >= 0; group--) begin
      int bound_part = int'(group_partition[group*PART_W+:PART_W]);
      if (group_enable[group] && bound_part < NUM_PARTITIONS) group_of[bound_part] = group;
    end

    for (int way = 0; way < NUM_WAYS - sum; way++) begin
      best = -1;
      best_gain = '0;
      for (int part = 0; part < NUM_PARTITIONS; part++) begin
        if (counts[part] > 0 && group_of[part] >= 0 && counts[part] < ceilings[part]) begin
          gain = hits[(group_of[part]*NUM_WAYS+counts[part])*HIT_W+:HIT_W];
          if (best < 0 || gain > best_gain) begin
            best = part;
            best_gain = gain;
          end
        end
      end
      if (best < 0) begin
        for (int part = 0; part < NUM_PARTITIONS && best < 0; part++) begin
          if (counts[part] > 0 && counts[part] < ceilings[part]) best = part;
        end
      end
      if (best >= 0) counts[best]++;
    end

    taken = '0;
    for (int part = 0; part < NUM_PARTITIONS; part++) begin
      need = counts[part];
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (need > 0 && old_masks[part][way] && !taken[way]) begin
          new_masks[part][way] = 1'b1;
          taken[way] = 1'b1;
          need--;
        end
      end
    end
    for (int part = 0; part < NUM_PARTITIONS; part++) begin
      need = counts[part] - popcount(new_masks[part]);
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (need > 0 && !taken[way]) begin
          new_masks[part][way] = 1'b1;
          taken[way] = 1'b1;
          need--;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================
  longint                                    cycle;
  int                                        errors;
  int                                        checks;
  int                                        epochs_seen;
  int                                        runs_checked;
  int                                        runs_feasible;
  int                                        runs_infeasible;
  int                                        applies_seen;
  int                                        withdraws;
  int                                        stable_checks;
  int                                        reset_count;
  int                                        first_access_checks;

  // Timer and activity
  int unsigned                               position;
  logic        [         NUM_PARTITIONS-1:0] act_set;

  // Run expected from the last epoch end
  bit                                        pending_enable;
  bit                                        pending_mode;
  logic        [         NUM_PARTITIONS-1:0] pending_active;
  longint                                    epoch_end_cycle;
  longint                                    start_due;

  // Run in progress
  bit                                        run_open;
  bit                                        run_mode;
  bit                                        run_infeasible;
  counts_t                                   run_counts;
  masks_t                                    run_masks;
  masks_t                                    run_old;
  counts_t                                   run_floors;
  counts_t                                   run_ceilings;
  logic        [         NUM_PARTITIONS-1:0] run_active;
  longint                                    run_epoch_cycle;

  // Results and apply
  logic        [NUM_WAYS*NUM_PARTITIONS-1:0] result_expected;
  bit                                        apply_expected;

  // Partition that the first cycle after a reset reports
  int                                        first_part;
  bit                                        first_pending;
  bit                                        first_access_due;
  int                                        resets_released;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic masks_t unpack_masks(logic [NUM_WAYS*NUM_PARTITIONS-1:0] flat);
    for (int part = 0; part < NUM_PARTITIONS; part++)
    unpack_masks[part] = flat[part*NUM_WAYS+:NUM_WAYS];
  endfunction

  function automatic logic [NUM_WAYS*NUM_PARTITIONS-1:0] pack_masks(masks_t masks);
    for (int part = 0; part < NUM_PARTITIONS; part++)
    pack_masks[part*NUM_WAYS+:NUM_WAYS] = masks[part];
  endfunction

  function automatic counts_t unpack_counts(logic [COUNT_W*NUM_PARTITIONS-1:0] flat);
    for (int part = 0; part < NUM_PARTITIONS; part++)
    unpack_counts[part] = int'(flat[part*COUNT_W+:COUNT_W]);
  endfunction

  task automatic fail(string message);
    checks++;
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Properties of a result that hold whatever the gains were
  task automatic check_layout();
    mask_t seen;
    bit    disjoint_old;
    int    total;
    seen = '0;
    disjoint_old = 1'b1;
    total = 0;
    for (int part = 0; part < NUM_PARTITIONS; part++) begin
      if ((seen & run_old[part]) != '0) disjoint_old = 1'b0;
      seen |= run_old[part];
    end

    seen = '0;
    for (int part = 0; part < NUM_PARTITIONS; part++) begin
      mask_t got = m_result_mask[part*NUM_WAYS+:NUM_WAYS];
      int    got_count = popcount(got);
      bit    is_active = run_active[part] || run_floors[part] != 0;
      int    low = (run_floors[part] > 1) ? run_floors[part] : 1;
      total += got_count;
      if ((seen & got) != '0)
        fail($sformatf("partition %0d mask %h overlaps a lower one", part, got));
      seen |= got;
      if (!is_active && got != '0) fail($sformatf("inactive partition %0d got %h", part, got));
      if (is_active && got_count < low)
        fail($sformatf("partition %0d got %0d ways below its floor %0d", part, got_count, low));
      if (is_active && got_count > low && got_count > run_ceilings[part])
        fail($sformatf(
             "partition %0d got %0d ways above its ceiling %0d", part, got_count, run_ceilings[part]
             ));
      if (disjoint_old && is_active) begin
        if (got_count >= popcount(run_old[part]) && (run_old[part] & ~got) != '0)
          fail($sformatf(
               "partition %0d gained ways but lost old ways (%h to %h)", part, run_old[part], got));
        if (got_count < popcount(run_old[part]) && (got & ~run_old[part]) != '0)
          fail($sformatf(
               "partition %0d lost ways but took new ones (%h to %h)", part, run_old[part], got));
      end
    end
    if (total > NUM_WAYS) fail($sformatf("%0d ways handed out", total));
    if (disjoint_old) stable_checks++;
  endtask

  // ===========================================================================
  // Stimulus state owned by the driver
  // ===========================================================================
  logic [NUM_PARTITIONS-1:0] epoch_pool;
  int snap_countdown;
  logic [GROUPS*NUM_WAYS*HIT_W-1:0] next_hits;
  logic [GROUPS-1:0] next_enable;
  logic [GROUPS*PART_W-1:0] next_partition;
  int commit_countdown;
  logic [NUM_WAYS*NUM_PARTITIONS-1:0] commit_masks;
  int soft_countdown;
  bit in_reset;

  function automatic int pick_from(logic [NUM_PARTITIONS-1:0] pool);
    int options[$];
    for (int part = 0; part < NUM_PARTITIONS; part++) if (pool[part]) options.push_back(part);
    if (options.size() == 0) return $urandom_range(NUM_PARTITIONS - 1);
    return options[$urandom_range(options.size()-1)];
  endfunction

  task automatic new_pool();
    int size;
    epoch_pool = '0;
    if ($urandom_range(99) < over_pct) size = NUM_WAYS + 1 + $urandom_range(3);
    else size = $urandom_range(active_max);
    if (size > NUM_PARTITIONS) size = NUM_PARTITIONS;
    while ($countones(epoch_pool) < size) epoch_pool[$urandom_range(NUM_PARTITIONS-1)] = 1'b1;
  endtask

  logic [COUNT_W*NUM_PARTITIONS-1:0] drawn_floor;
  logic [COUNT_W*NUM_PARTITIONS-1:0] drawn_ceiling;
  logic                              drawn_enable;
  logic                              drawn_mode;

  task automatic draw_settings();
    for (int part = 0; part < NUM_PARTITIONS; part++) begin
      automatic int ceiling = NUM_WAYS;
      automatic int floor = 0;
      if ($urandom_range(99) < ceiling_pct) ceiling = 1 + $urandom_range(NUM_WAYS - 1);
      if ($urandom_range(99) < floor_pct) floor = $urandom_range(ceiling < 4 ? ceiling : 4);
      drawn_ceiling[part*COUNT_W+:COUNT_W] = COUNT_W'(ceiling);
      drawn_floor[part*COUNT_W+:COUNT_W]   = COUNT_W'(floor);
    end
    drawn_enable = ($urandom_range(99) < enable_pct);
    drawn_mode   = (mode_sel == 2) ? 1'($urandom_range(1)) : 1'(mode_sel);
  endtask

  task automatic new_settings();
    draw_settings();
    cfg_ceiling      = drawn_ceiling;
    cfg_floor        = drawn_floor;
    cfg_alloc_enable = drawn_enable;
    cfg_alloc_mode   = drawn_mode;
  endtask

  task automatic new_snapshot();
    bit ties = ($urandom_range(99) < tie_pct);
    for (int index = 0; index < GROUPS * NUM_WAYS; index++)
      next_hits[index*HIT_W+:HIT_W] = ties ? HIT_W'($urandom_range(3)) : HIT_W'($urandom);
    for (int group = 0; group < GROUPS; group++) begin
      automatic
      int
      part = ($urandom_range(
          3
      ) == 0) ? $urandom_range(
          NUM_PARTITIONS - 1
      ) : pick_from(
          epoch_pool
      );
      if ($urandom_range(7) == 0 && group > 0)
        part = int'(next_partition[(group-1)*PART_W+:PART_W]);
      next_enable[group] = ($urandom_range(99) < bind_pct);
      next_partition[group*PART_W+:PART_W] = PART_W'(part);
    end
  endtask

  task automatic reset_inputs();
    s_act_valid      = 1'b0;
    s_act_partition  = '0;
    s_snap_valid     = 1'b0;
    s_epoch_restart  = 1'b0;
    m_apply_ready    = 1'b0;
    cfg_part_mask    = '1;
    snap_countdown   = 0;
    commit_countdown = 0;
    soft_countdown   = 0;
  endtask

  // ===========================================================================
  // Driver: inputs change at the falling edge
  // ===========================================================================
  initial begin
    void'($value$plusargs("epochs=%d", epochs));
    void'($value$plusargs("length_min=%d", length_min));
    void'($value$plusargs("length_max=%d", length_max));
    void'($value$plusargs("mode=%d", mode_sel));
    void'($value$plusargs("enable_pct=%d", enable_pct));
    void'($value$plusargs("act_pct=%d", act_pct));
    void'($value$plusargs("active_max=%d", active_max));
    void'($value$plusargs("over_pct=%d", over_pct));
    void'($value$plusargs("floor_pct=%d", floor_pct));
    void'($value$plusargs("ceiling_pct=%d", ceiling_pct));
    void'($value$plusargs("tie_pct=%d", tie_pct));
    void'($value$plusargs("bind_pct=%d", bind_pct));
    void'($value$plusargs("restart_pct=%d", restart_pct));
    void'($value$plusargs("end_restart_pct=%d", end_restart_pct));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("overlap_pct=%d", overlap_pct));
    void'($value$plusargs("soft_apply_pct=%d", soft_apply_pct));
    void'($value$plusargs("min_infeasible=%d", min_infeasible));
    void'($value$plusargs("min_applies=%d", min_applies));
    void'($value$plusargs("min_withdraws=%d", min_withdraws));
    void'($value$plusargs("min_run_resets=%d", min_run_resets));
    if (length_min < LENGTH_MIN) length_min = LENGTH_MIN;
    if (length_max < length_min) length_max = length_min;
    max_cycles = (epochs + 4) * length_max * 4;

    reset_inputs();
    next_hits = '0;
    next_enable = '0;
    next_partition = '0;
    s_snap_hits = '0;
    s_snap_enable = '0;
    s_snap_partition = '0;
    cfg_epoch_length = 32'(length_min + $urandom_range(length_max - length_min));
    new_pool();
    new_settings();
    new_snapshot();
    in_reset = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    first_pending = 1'b1;
    first_part = pick_from(epoch_pool);

    forever begin
      if (!first_pending) @(negedge clk);
      s_act_valid     = 1'b0;
      s_snap_valid    = 1'b0;
      s_epoch_restart = 1'b0;

      // Reset in mid-run or mid-epoch. The resets still owed to runs are
      // kept for them, so the count does not depend on the random stream.
      if (resets > 0 && !in_reset && $urandom_range(m_running ? 300 : 4000) == 0 &&
          (m_running || resets > min_run_resets - run_resets)) begin
        resets--;
        if (m_running) run_resets++;
        rst_n    = 1'b0;
        in_reset = 1'b1;
        reset_inputs();
        repeat (1 + $urandom_range(3)) @(negedge clk);
        rst_n = 1'b1;
        in_reset = 1'b0;
        first_pending = 1'b1;
        first_part = pick_from(epoch_pool);
      end

      // An access in the first cycle after reset
      if (first_pending) begin
        first_pending   = 1'b0;
        s_act_valid     = 1'b1;
        s_act_partition = PART_W'(first_part);
        if ($urandom_range(3) == 0) begin
          cfg_epoch_length = 32'(length_min + $urandom_range(length_max - length_min));
          s_epoch_restart  = 1'b1;
        end
      end else if ($urandom_range(99) < act_pct) begin
        s_act_valid     = 1'b1;
        s_act_partition = PART_W'(pick_from(epoch_pool));
      end

      // Epoch length written, sometimes in the last cycle of an epoch
      if (!s_epoch_restart) begin
        if ((position == cfg_epoch_length - 1 && $urandom_range(
                99
            ) < end_restart_pct) || $urandom_range(
                9999
            ) < restart_pct) begin
          cfg_epoch_length = 32'(length_min + $urandom_range(length_max - length_min));
          s_epoch_restart  = 1'b1;
        end
      end

      // Monitor snapshot within eight cycles of the epoch end
      if (snap_countdown > 0) begin
        snap_countdown--;
        if (snap_countdown == 0) begin
          s_snap_valid     = 1'b1;
          s_snap_hits      = next_hits;
          s_snap_enable    = next_enable;
          s_snap_partition = next_partition;
        end
      end

      // Settings change at any time and runs latch them
      if ($urandom_range(199) == 0) new_settings();
      if ($urandom_range(999) < 2) begin
        for (int part = 0; part < NUM_PARTITIONS; part++) begin
          automatic int ceiling = int'(cfg_ceiling[part*COUNT_W+:COUNT_W]);
          if ($urandom_range(99) < floor_pct)
            cfg_floor[part*COUNT_W+:COUNT_W] = COUNT_W'($urandom_range(ceiling < 4 ? ceiling : 4));
        end
      end

      // Commit of an automatic apply, then the switch
      if (commit_countdown > 0) begin
        m_apply_ready = 1'b0;
        commit_countdown--;
        if (commit_countdown == 0) cfg_part_mask = commit_masks;
      end else begin
        m_apply_ready = ($urandom_range(99) < ready_pct);
        // Software apply or a software mask write
        if (soft_countdown > 0) begin
          soft_countdown--;
          if (soft_countdown == 0) cfg_part_mask = m_result_mask;
        end else if ($urandom_range(9999) < overlap_pct) begin
          for (int part = 0; part < NUM_PARTITIONS; part++)
          cfg_part_mask[part*NUM_WAYS+:NUM_WAYS] = NUM_WAYS'($urandom) & NUM_WAYS'($urandom);
        end
      end
    end
  end

  // ===========================================================================
  // Driver reactions at the rising edge
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      if (m_epoch_valid) begin
        snap_countdown = 1 + $urandom_range(SNAP_DELAY_MAX - 1);
        new_snapshot();
        new_pool();
        // Written after the edge, because the engine and the model both sample
        // the enable at this edge and a blocking write races with them
        if ($urandom_range(3) == 0) begin
          draw_settings();
          cfg_ceiling      <= drawn_ceiling;
          cfg_floor        <= drawn_floor;
          cfg_alloc_enable <= drawn_enable;
          cfg_alloc_mode   <= drawn_mode;
        end
      end
      if (m_apply_valid && m_apply_ready && commit_countdown == 0) begin
        commit_masks = m_result_mask;
        commit_countdown = 1 + $urandom_range(4);
      end
      if (m_run_done && !m_run_infeasible && !m_apply_valid && $urandom_range(99) < soft_apply_pct)
        soft_countdown = 1 + $urandom_range(40);
    end
  end

  // ===========================================================================
  // Checker and model, sampled at the rising edge
  // ===========================================================================
  bit reset_seen;

  always @(posedge clk) begin
    cycle++;
    if (cycle > max_cycles) begin
      fail("cycle watchdog expired");
      $finish;
    end

    if (!rst_n) begin
      // Outputs are low from the first edge of a reset
      if (reset_seen) begin
        if (m_epoch_valid || m_run_start || m_run_done || m_running || m_apply_valid)
          fail("a valid output is high during reset");
        if (m_result_mask != '0) fail("result not cleared by reset");
      end
      reset_seen      = 1'b1;
      position        = 0;
      act_set         = '0;
      pending_enable  = 1'b0;
      start_due       = -1;
      run_open        = 1'b0;
      result_expected = '0;
      apply_expected  = 1'b0;
      reset_count++;
      first_access_due = 1'b1;
    end else begin
      int unsigned effective;
      bit end_now;

      reset_seen = 1'b0;

      // Epoch timer
      effective = s_epoch_restart ? 0 : position;
      end_now = (effective == cfg_epoch_length - 1);
      checks += 2;
      if (m_epoch_valid !== end_now)
        fail($sformatf(
             "epoch end %0b, expected %0b at position %0d of %0d",
             m_epoch_valid,
             end_now,
             effective,
             cfg_epoch_length
             ));
      position = end_now ? 0 : effective + 1;

      // Activity
      if (first_access_due) begin
        resets_released++;
        if (s_act_valid) first_access_checks++;
        first_access_due = 1'b0;
      end
      if (s_act_valid && s_act_partition < NUM_PARTITIONS) act_set[s_act_partition] = 1'b1;

      // Apply handshake state for this cycle
      if (m_run_done && !m_run_infeasible && run_open) begin
        if (apply_expected && !run_mode) withdraws++;
        apply_expected = run_mode;
      end
      if (m_apply_valid !== apply_expected)
        fail($sformatf("apply valid %0b, expected %0b", m_apply_valid, apply_expected));

      // Run start
      if (m_run_start) begin
        if (start_due != cycle) fail("run started when none was due");
        if (run_open) fail("run started inside a run");
        run_open        = 1'b1;
        run_mode        = pending_mode;
        run_active      = pending_active;
        run_epoch_cycle = epoch_end_cycle;
        run_old         = unpack_masks(cfg_part_mask);
        run_floors      = unpack_counts(cfg_floor);
        run_ceilings    = unpack_counts(cfg_ceiling);
        model_run(run_active, run_floors, run_ceilings, run_old, s_snap_hits, s_snap_enable,
                  s_snap_partition, run_infeasible, run_counts, run_masks);
        start_due = -1;
      end else if (start_due == cycle) begin
        fail("run did not start after the snapshot");
        start_due = -1;
      end

      if (run_open && !m_running) fail("running low inside a run");
      if (!run_open && m_running && !m_run_start) fail("running high outside a run");

      // Run end
      if (m_run_done) begin
        if (!run_open) fail("run done without a start");
        else begin
          if (cycle - run_epoch_cycle > RUN_LIMIT)
            fail($sformatf("run ended %0d cycles after the epoch end", cycle - run_epoch_cycle));
          if (m_run_infeasible !== run_infeasible)
            fail($sformatf("infeasible %0b, expected %0b", m_run_infeasible, run_infeasible));
          if (!run_infeasible) begin
            automatic logic [NUM_WAYS*NUM_PARTITIONS-1:0] packed_expected = pack_masks(run_masks);
            if (m_result_mask !== packed_expected) begin
              for (int part = 0; part < NUM_PARTITIONS; part++)
              if (m_result_mask[part*NUM_WAYS+:NUM_WAYS] !== run_masks[part])
                fail($sformatf(
                     "partition %0d mask %h, expected %h (old %h, count %0d)",
                     part,
                     m_result_mask[part*NUM_WAYS+:NUM_WAYS],
                     run_masks[part],
                     run_old[part],
                     run_counts[part]
                     ));
            end
            check_layout();
            result_expected = packed_expected;
            runs_feasible++;
          end else begin
            runs_infeasible++;
          end
          runs_checked++;
          checks++;
        end
        run_open = 1'b0;
      end

      if (m_result_mask !== result_expected) fail("result changed outside a feasible run end");

      if (m_apply_valid && m_apply_ready) begin
        applies_seen++;
        apply_expected = 1'b0;
      end

      // Epoch end: the run it asks for starts after the snapshot
      if (end_now) begin
        epochs_seen++;
        pending_enable  = cfg_alloc_enable;
        pending_mode    = cfg_alloc_mode;
        pending_active  = act_set;
        act_set         = '0;
        epoch_end_cycle = cycle;
      end
      if (s_snap_valid && pending_enable && !end_now) begin
        pending_enable = 1'b0;
        start_due      = cycle + 1;
      end

      // The run goes on past its epochs until the wanted counts are seen,
      // within the cycle watchdog
      if (epochs_seen >= epochs && counts_met() && !run_open && !m_run_done) finish_test();
    end
  end

  function automatic bit counts_met();
    return runs_infeasible >= min_infeasible && run_resets >= min_run_resets &&
        withdraws >= min_withdraws && applies_seen >= min_applies;
  endfunction

  task automatic finish_test();
    if (first_access_checks != resets_released || resets_released == 0)
      fail($sformatf(
           "%0d of %0d resets had an access in their first cycle",
           first_access_checks,
           resets_released
           ));
    if (runs_checked == 0) fail("no run was checked");
    if (runs_infeasible < min_infeasible)
      fail($sformatf("%0d infeasible runs, at least %0d wanted", runs_infeasible, min_infeasible));
    if (run_resets < min_run_resets)
      fail($sformatf("%0d resets inside a run, at least %0d wanted", run_resets, min_run_resets));
    if (withdraws < min_withdraws)
      fail($sformatf("%0d withdrawn applies, at least %0d wanted", withdraws, min_withdraws));
    if (applies_seen < min_applies)
      fail($sformatf("%0d applies, at least %0d wanted", applies_seen, min_applies));
    $display(
        "epochs %0d runs %0d feasible %0d infeasible %0d applies %0d withdrawn %0d stable %0d resets %0d",
        epochs_seen, runs_checked, runs_feasible, runs_infeasible, applies_seen, withdraws,
        stable_checks, resets_released);
    $display("%0d passed, %0d failed", checks - errors, errors);
    $finish;
  endtask

endmodule
