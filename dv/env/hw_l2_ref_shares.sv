// =============================================================================
// hw_l2_ref_shares.sv : regulator shares per window, expected and measured
// =============================================================================

package hw_l2_ref_shares_pkg;

  localparam int SHARE_PARTITIONS = 64;
  localparam int LINE_BYTES = 64;

  typedef struct {
    int unsigned     index;
    longint unsigned bytes[SHARE_PARTITIONS];
    longint unsigned total;
  } share_window_t;

  class hw_l2_ref_shares;

    // -------------------------------------------------------------------------
    // Settings of the test
    // -------------------------------------------------------------------------
    int unsigned   window_cycles;
    int unsigned   burst_lines;
    int unsigned   share_min        [SHARE_PARTITIONS];
    int unsigned   share_max        [SHARE_PARTITIONS];
    bit            backlogged       [SHARE_PARTITIONS];

    // -------------------------------------------------------------------------
    // Measurement
    // -------------------------------------------------------------------------
    bit            running;
    int unsigned   cycles_in_window;
    share_window_t current;
    share_window_t closed           [               $];

    function new(input int unsigned window = 8192);
      window_cycles = window;
      burst_lines   = 8;
      for (int p = 0; p < SHARE_PARTITIONS; p++) begin
        share_min[p]  = 0;
        share_max[p]  = 256;
        backlogged[p] = 0;
      end
      running = 0;
      closed.delete();
    endfunction

    function automatic void set_share(input int unsigned partition, input int unsigned minimum,
                                      input int unsigned maximum);
      share_min[partition] = minimum;
      share_max[partition] = maximum;
    endfunction

    // -------------------------------------------------------------------------
    // Windows of the memory port, one call per cycle
    // -------------------------------------------------------------------------
    function automatic void clear_current(input int unsigned index);
      current.index = index;
      current.total = 0;
      for (int p = 0; p < SHARE_PARTITIONS; p++) current.bytes[p] = 0;
      cycles_in_window = 0;
    endfunction

    function automatic void start();
      closed.delete();
      clear_current(0);
      running = 1;
    endfunction

    function automatic void stop();
      running = 0;
    endfunction

    // Lines issued on AR and AW in this cycle, with their charged partitions
    function automatic void cycle_tick(input bit read_valid, input int unsigned read_partition,
                                       input bit write_valid, input int unsigned write_partition);
      if (!running) return;
      if (read_valid) begin
        current.bytes[read_partition] += LINE_BYTES;
        current.total += LINE_BYTES;
      end
      if (write_valid) begin
        current.bytes[write_partition] += LINE_BYTES;
        current.total += LINE_BYTES;
      end
      cycles_in_window++;
      if (cycles_in_window == window_cycles) begin
        closed.push_back(current);
        clear_current(current.index + 1);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Expected bytes of the backlogged partitions in a window of D bytes
    // -------------------------------------------------------------------------
    // Levels a water-filling: each amount is cut at a common level so that the
    // cut amounts sum to the total, or kept whole when they sum to less.
    function automatic void water_fill(ref real amount[SHARE_PARTITIONS],
                                       ref bit member[SHARE_PARTITIONS], input real total,
                                       ref real result[SHARE_PARTITIONS]);
      real sum;
      real left;
      int  count;
      bit  settled[SHARE_PARTITIONS];
      sum = 0.0;
      for (int p = 0; p < SHARE_PARTITIONS; p++) begin
        result[p]  = 0.0;
        settled[p] = !member[p];
        if (member[p]) sum += amount[p];
      end
      if (sum <= total) begin
        for (int p = 0; p < SHARE_PARTITIONS; p++) if (member[p]) result[p] = amount[p];
        return;
      end

      // Settle every amount below the level of those left, until none is
      left = total;
      forever begin
        real level;
        bit  changed;
        count = 0;
        for (int p = 0; p < SHARE_PARTITIONS; p++) if (!settled[p]) count++;
        if (count == 0) return;
        level   = left / real'(count);
        changed = 0;
        for (int p = 0; p < SHARE_PARTITIONS; p++) begin
          if (!settled[p] && amount[p] <= level) begin
            result[p] = amount[p];
            left -= amount[p];
            settled[p] = 1;
            changed    = 1;
          end
        end
        if (!changed) begin
          for (int p = 0; p < SHARE_PARTITIONS; p++) if (!settled[p]) result[p] = level;
          return;
        end
      end
    endfunction

    // D is the bytes of the window, of which other_bytes were issued by
    // partitions that are not backlogged
    function automatic void expected(
        input real total_bytes, input real other_bytes, input int unsigned cycles,
        output real guaranteed[SHARE_PARTITIONS], output real bytes[SHARE_PARTITIONS],
        output real cap[SHARE_PARTITIONS]);
      real owed    [SHARE_PARTITIONS];
      real headroom[SHARE_PARTITIONS];
      real excess  [SHARE_PARTITIONS];
      real rest;

      // Guaranteed bytes, capped by the maximum refill over the window
      for (int p = 0; p < SHARE_PARTITIONS; p++) begin
        cap[p]  = real'(share_max[p]) * real'(cycles) / 8.0;
        owed[p] = real'(share_min[p]) * total_bytes / 256.0;
        if (owed[p] > cap[p]) owed[p] = cap[p];
      end
      water_fill(owed, backlogged, total_bytes, guaranteed);

      // The rest, less the bytes of the others, is excess, split equally up
      // to each cap
      rest = total_bytes - other_bytes;
      for (int p = 0; p < SHARE_PARTITIONS; p++) begin
        if (backlogged[p]) rest -= guaranteed[p];
        headroom[p] = cap[p] - guaranteed[p];
        if (headroom[p] < 0.0) headroom[p] = 0.0;
      end
      if (rest < 0.0) rest = 0.0;
      water_fill(headroom, backlogged, rest, excess);
      for (int p = 0; p < SHARE_PARTITIONS; p++)
      bytes[p] = backlogged[p] ? guaranteed[p] + excess[p] : 0.0;
    endfunction

    // Expected bytes of a closed window
    function automatic void expected_window(input share_window_t window, input int unsigned cycles,
                                            output real guaranteed[SHARE_PARTITIONS],
                                            output real bytes[SHARE_PARTITIONS],
                                            output real cap[SHARE_PARTITIONS]);
      real others;
      others = 0.0;
      for (int p = 0; p < SHARE_PARTITIONS; p++)
      if (!backlogged[p]) others += real'(window.bytes[p]);
      expected(real'(window.total), others, cycles, guaranteed, bytes, cap);
    endfunction

  endclass

endpackage
