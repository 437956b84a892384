// =============================================================================
// hw_l2_umon_chk.sv : utility monitor handshakes, shadow rows and bounds
// =============================================================================

module hw_l2_umon_chk #(
    parameter int NUM_BANKS      = 4,
    parameter int NUM_WAYS       = 16,
    parameter int SETS_PER_BANK  = 1024,
    parameter int NUM_PARTITIONS = 64,
    parameter int TAG_W          = 22,
    parameter int ROWS           = 128,
    parameter int ROW_ADDR_W     = 7,
    parameter int COUNT_W        = 32
) (
    input logic                                 clk,
    input logic                                 rst_n,
    // Handshakes
    input logic                                 cfg_init_done,
    input logic                                 m_umon_init_done,
    input logic                                 s_epoch_valid,
    input logic                                 m_snap_valid,
    input logic [      4*NUM_WAYS*COUNT_W-1:0] m_snap_hits,
    input logic [                         3:0] m_snap_enable,
    input logic [                        23:0] m_snap_partition,
    input logic                                 s_counter_rd_valid,
    input logic [                 COUNT_W-1:0] s_counter_rd_data,
    // Shadow RAM ports
    input logic                                 ram_rd_en,
    input logic [              ROW_ADDR_W-1:0] row_addr,
    input logic                                 ram_wr_en,
    input logic [              ROW_ADDR_W-1:0] ram_wr_addr,
    input logic [NUM_WAYS*(1+TAG_W+$clog2(NUM_WAYS))-1:0] ram_wr_data,
    // Counters
    input logic [   NUM_PARTITIONS*COUNT_W-1:0] occupancy_words,
    input logic [                4*COUNT_W-1:0] live_accesses,
    input logic [       4*NUM_WAYS*COUNT_W-1:0] live_hits,
    input logic [                4*COUNT_W-1:0] snap_accesses
);

  localparam int POS_W = $clog2(NUM_WAYS);
  localparam int ENTRY_W = 1 + TAG_W + POS_W;
  localparam int LINES = NUM_BANKS * SETS_PER_BANK * NUM_WAYS;
  localparam int SNAP_LIMIT = 8;

  // ===========================================================================
  // Initialization
  // ===========================================================================
  int reset_age;

  always @(posedge clk) begin
    if (!rst_n) reset_age <= 0;
    else if (reset_age < ROWS + 8) reset_age <= reset_age + 1;
  end

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) m_umon_init_done |=> m_umon_init_done)
  else $error("umon: init done fell without a reset");

  a_init_walk_length :
  assert property (@(posedge clk) disable iff (!rst_n) (reset_age > ROWS + 1) |-> m_umon_init_done)
  else $error("umon: shadow initialization longer than one row per cycle");

  a_init_before_use :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_init_done |-> m_umon_init_done)
  else $error("umon: init done given to umon before its own walk ended");

  a_no_read_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) ram_rd_en |-> cfg_init_done)
  else $error("umon: shadow read before initialization");

  // ===========================================================================
  // Epoch and snapshot
  // ===========================================================================
  int epoch_age;

  always @(posedge clk) begin
    if (!rst_n) epoch_age <= -1;
    else if (s_epoch_valid) epoch_age <= 0;
    else if (m_snap_valid) epoch_age <= -1;
    else if (epoch_age >= 0) epoch_age <= epoch_age + 1;
  end

  a_snap_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_age < SNAP_LIMIT)
  else $error("umon: no snapshot within %0d cycles of the epoch pulse", SNAP_LIMIT);

  a_snap_after_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) m_snap_valid |-> (epoch_age >= 0))
  else $error("umon: snapshot without an epoch pulse");

  // A reset clears the snapshot registers at its first edge
  a_snap_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_snap_valid && $past(rst_n) |->
      $stable(m_snap_hits) && $stable(m_snap_enable) && $stable(m_snap_partition))
  else $error("umon: snapshot outputs changed without a snapshot");

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_counter_rd_valid |=> ##1 !$isunknown(s_counter_rd_data))
  else $error("umon: unknown counter read data");

  // ===========================================================================
  // Shadow RAM
  // ===========================================================================
  a_no_read_of_written_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ram_rd_en && ram_wr_en) |-> (row_addr != ram_wr_addr))
  else $error("umon: shadow row %0d read in the cycle it is written", row_addr);

  // Every written row holds each LRU position once, valid ways ahead of
  // invalid ones, and no tag twice
  function automatic string row_fault(input logic [NUM_WAYS*ENTRY_W-1:0] row);
    bit [NUM_WAYS-1:0] seen;
    int                valid_ways;
    seen       = '0;
    valid_ways = 0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      int position = int'(row[w*ENTRY_W+:POS_W]);
      if (position >= NUM_WAYS) return $sformatf("way %0d position %0d out of range", w, position);
      if (seen[position]) return $sformatf("position %0d held twice", position);
      seen[position] = 1'b1;
      if (row[w*ENTRY_W+ENTRY_W-1]) valid_ways++;
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      int position = int'(row[w*ENTRY_W+:POS_W]);
      bit valid = row[w*ENTRY_W+ENTRY_W-1];
      if (valid != (position < valid_ways)) return $sformatf("way %0d valid %0b at position %0d", w, valid, position);
      for (int v = w + 1; v < NUM_WAYS; v++) begin
        if (valid && row[v*ENTRY_W+ENTRY_W-1] &&
            (row[w*ENTRY_W+POS_W+:TAG_W] == row[v*ENTRY_W+POS_W+:TAG_W])) begin
          return $sformatf("ways %0d and %0d hold one tag", w, v);
        end
      end
    end
    return "";
  endfunction

  always @(posedge clk) begin
    if (rst_n && ram_wr_en) begin
      string fault;
      fault = row_fault(ram_wr_data);
      a_row_is_lru_stack :
      assert (fault == "")
      else $error("umon: shadow row %0d written with %s", ram_wr_addr, fault);
    end
  end

  // ===========================================================================
  // Counter bounds
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        a_occupancy_bound :
        assert (occupancy_words[p*COUNT_W+:COUNT_W] <= LINES)
        else $error("umon: occupancy of partition %0d is %0d, above %0d lines", p,
                    occupancy_words[p*COUNT_W+:COUNT_W], LINES);
      end
      for (int g = 0; g < 4; g++) begin
        for (int k = 0; k < NUM_WAYS; k++) begin
          a_hits_within_accesses :
          assert (live_hits[(g*NUM_WAYS+k)*COUNT_W+:COUNT_W] <= live_accesses[g*COUNT_W+:COUNT_W])
          else $error("umon: group %0d hits at position %0d exceed its accesses", g, k);
          a_snap_hits_within_accesses :
          assert (m_snap_hits[(g*NUM_WAYS+k)*COUNT_W+:COUNT_W] <= snap_accesses[g*COUNT_W+:COUNT_W])
          else $error("umon: group %0d snapshot hits at position %0d exceed its accesses", g, k);
        end
      end
    end
  end

endmodule

bind hw_l2_umon hw_l2_umon_chk #(
    .NUM_BANKS     (NUM_BANKS),
    .NUM_WAYS      (NUM_WAYS),
    .SETS_PER_BANK (SETS_PER_BANK),
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .TAG_W         (TAG_W),
    .ROWS          (ROWS),
    .ROW_ADDR_W    (ROW_ADDR_W),
    .COUNT_W       (COUNT_W)
) u_umon_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_init_done     (cfg_init_done),
    .m_umon_init_done  (m_umon_init_done),
    .s_epoch_valid     (s_epoch_valid),
    .m_snap_valid      (m_snap_valid),
    .m_snap_hits       (m_snap_hits),
    .m_snap_enable     (m_snap_enable),
    .m_snap_partition  (m_snap_partition),
    .s_counter_rd_valid(s_counter_rd_valid),
    .s_counter_rd_data (s_counter_rd_data),
    .ram_rd_en         (ram_rd_en),
    .row_addr          (row_addr),
    .ram_wr_en         (ram_wr_en),
    .ram_wr_addr       (ram_wr_addr),
    .ram_wr_data       (ram_wr_data),
    .occupancy_words   (u_part.occupancy_words),
    .live_accesses     ({
      g_group[3].u_group.accesses_value,
      g_group[2].u_group.accesses_value,
      g_group[1].u_group.accesses_value,
      g_group[0].u_group.accesses_value
    }),
    .live_hits         ({
      g_group[3].u_group.hits_flat,
      g_group[2].u_group.hits_flat,
      g_group[1].u_group.hits_flat,
      g_group[0].u_group.hits_flat
    }),
    .snap_accesses     ({
      g_group[3].u_group.accesses_snap_reg,
      g_group[2].u_group.accesses_snap_reg,
      g_group[1].u_group.accesses_snap_reg,
      g_group[0].u_group.accesses_snap_reg
    })
);
