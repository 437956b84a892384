// =============================================================================
// tb_memport_regulator.sv : directed regulator cases against the share rule
// =============================================================================

`include "hw_l2_defs.vh"

module tb_memport_regulator #(
    parameter int NUM_BANKS      = 4,
    parameter int MSHRS_PER_BANK = 16,
    parameter int WBB_ENTRIES    = 16,
    parameter int NUM_PARTITIONS = 64,
    parameter int ADDR_WIDTH     = 40
);

  // ===========================================================================
  // Widths and limits
  // ===========================================================================
  localparam int LINE_W = ADDR_WIDTH - `HW_L2_OFFSET_W;
  localparam int BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int PART_W = `HW_L2_PART_W;
  localparam int MSHR_W = `HW_L2_M_INDEX_W;
  localparam int WBB_W = `HW_L2_M_INDEX_W;
  localparam int ID_W = `HW_L2_M_ID_W;
  localparam int READS = NUM_BANKS * MSHRS_PER_BANK;
  localparam int WRITES = NUM_BANKS * WBB_ENTRIES;
  localparam int DATA_W = `HW_L2_M_DATA_W;
  localparam int STRB_W = `HW_L2_M_STRB_W;
  localparam int ROW_W = `HW_L2_S_DATA_W;
  localparam int ROW_STRB_W = `HW_L2_S_STRB_W;
  localparam int WINDOW = 8192;
  localparam int LINE_BYTES = 64;
  localparam int QUEUE_DEPTH = 256;
  localparam int STALL_LIMIT = 20000;
  localparam real TOLERANCE = 0.05;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [               READS-1:0] s_rd_pending;
  logic [        READS*PART_W-1:0] s_rd_partition;
  logic [        READS*LINE_W-1:0] s_rd_line;
  wire                             m_rd_issue_valid;
  wire  [              BANK_W-1:0] m_rd_issue_bank;
  wire  [              MSHR_W-1:0] m_rd_issue_mshr;
  logic [              WRITES-1:0] s_wr_pending;
  logic [       WRITES*PART_W-1:0] s_wr_partition;
  logic [            WRITES*2-1:0] s_wr_charge;
  logic [       WRITES*LINE_W-1:0] s_wr_line;
  logic [              WRITES-1:0] s_wr_forced;
  logic [           NUM_BANKS-1:0] s_wr_force;
  logic [     NUM_BANKS*WBB_W-1:0] s_wr_force_entry;
  wire                             m_wr_issue_valid;
  wire  [              BANK_W-1:0] m_wr_issue_bank;
  wire  [               WBB_W-1:0] m_wr_issue_entry;
  wire  [           NUM_BANKS-1:0] m_wdat_req_valid;
  logic [           NUM_BANKS-1:0] m_wdat_req_ready;
  wire  [               WBB_W-1:0] m_wdat_req_entry;
  logic [           NUM_BANKS-1:0] s_wdat_valid;
  logic [     NUM_BANKS*ROW_W-1:0] s_wdat_data;
  logic [NUM_BANKS*ROW_STRB_W-1:0] s_wdat_strb;
  wire  [           NUM_BANKS-1:0] m_fill_valid;
  wire  [              MSHR_W-1:0] m_fill_mshr;
  wire                             m_fill_beat;
  wire  [              DATA_W-1:0] m_fill_data;
  wire  [                     1:0] m_fill_resp;
  wire  [           NUM_BANKS-1:0] m_wr_done_valid;
  wire  [               WBB_W-1:0] m_wr_done_entry;
  wire  [                     1:0] m_wr_done_resp;
  wire                             m_werr_valid;
  wire  [              LINE_W-1:0] m_werr_line;
  wire  [                     1:0] m_werr_resp;
  wire                             m_charge_rd_valid;
  wire  [              PART_W-1:0] m_charge_rd_partition;
  wire                             m_charge_wr_valid;
  wire  [              PART_W-1:0] m_charge_wr_partition;
  logic [    NUM_PARTITIONS*9-1:0] cfg_bw_min;
  logic [    NUM_PARTITIONS*9-1:0] cfg_bw_max;
  logic [                     7:0] cfg_burst;

  wire                             axi_awvalid;
  logic                            axi_awready;
  wire  [                ID_W-1:0] axi_awid;
  wire  [          ADDR_WIDTH-1:0] axi_awaddr;
  wire  [                     7:0] axi_awlen;
  wire  [                     2:0] axi_awsize;
  wire  [                     1:0] axi_awburst;
  wire                             axi_awlock;
  wire  [                     3:0] axi_awcache;
  wire  [                     2:0] axi_awprot;
  wire  [                     3:0] axi_awqos;
  wire                             axi_wvalid;
  wire  [              DATA_W-1:0] axi_wdata;
  wire  [              STRB_W-1:0] axi_wstrb;
  wire                             axi_wlast;
  logic                            axi_bvalid;
  wire                             axi_bready;
  logic [                ID_W-1:0] axi_bid;
  wire                             axi_arvalid;
  logic                            axi_arready;
  wire  [                ID_W-1:0] axi_arid;
  wire  [          ADDR_WIDTH-1:0] axi_araddr;
  wire  [                     7:0] axi_arlen;
  wire  [                     2:0] axi_arsize;
  wire  [                     1:0] axi_arburst;
  wire                             axi_arlock;
  wire  [                     3:0] axi_arcache;
  wire  [                     2:0] axi_arprot;
  wire  [                     3:0] axi_arqos;
  logic                            axi_rvalid;
  wire                             axi_rready;
  logic [                ID_W-1:0] axi_rid;
  logic                            axi_rlast;

  hw_l2_memport #(
      .NUM_BANKS     (NUM_BANKS),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .WBB_ENTRIES   (WBB_ENTRIES),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .ADDR_WIDTH    (ADDR_WIDTH)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_rd_pending         (s_rd_pending),
      .s_rd_partition       (s_rd_partition),
      .s_rd_line            (s_rd_line),
      .m_rd_issue_valid     (m_rd_issue_valid),
      .m_rd_issue_bank      (m_rd_issue_bank),
      .m_rd_issue_mshr      (m_rd_issue_mshr),
      .s_wr_pending         (s_wr_pending),
      .s_wr_partition       (s_wr_partition),
      .s_wr_charge          (s_wr_charge),
      .s_wr_line            (s_wr_line),
      .s_wr_forced          (s_wr_forced),
      .s_wr_force           (s_wr_force),
      .s_wr_force_entry     (s_wr_force_entry),
      .m_wr_issue_valid     (m_wr_issue_valid),
      .m_wr_issue_bank      (m_wr_issue_bank),
      .m_wr_issue_entry     (m_wr_issue_entry),
      .m_wdat_req_valid     (m_wdat_req_valid),
      .m_wdat_req_ready     (m_wdat_req_ready),
      .m_wdat_req_entry     (m_wdat_req_entry),
      .s_wdat_valid         (s_wdat_valid),
      .s_wdat_data          (s_wdat_data),
      .s_wdat_strb          (s_wdat_strb),
      .m_fill_valid         (m_fill_valid),
      .m_fill_mshr          (m_fill_mshr),
      .m_fill_beat          (m_fill_beat),
      .m_fill_data          (m_fill_data),
      .m_fill_resp          (m_fill_resp),
      .m_wr_done_valid      (m_wr_done_valid),
      .m_wr_done_entry      (m_wr_done_entry),
      .m_wr_done_resp       (m_wr_done_resp),
      .m_werr_valid         (m_werr_valid),
      .m_werr_line          (m_werr_line),
      .m_werr_resp          (m_werr_resp),
      .m_charge_rd_valid    (m_charge_rd_valid),
      .m_charge_rd_partition(m_charge_rd_partition),
      .m_charge_wr_valid    (m_charge_wr_valid),
      .m_charge_wr_partition(m_charge_wr_partition),
      .cfg_bw_min           (cfg_bw_min),
      .cfg_bw_max           (cfg_bw_max),
      .cfg_burst            (cfg_burst),
      .m_axi_awvalid        (axi_awvalid),
      .m_axi_awready        (axi_awready),
      .m_axi_awid           (axi_awid),
      .m_axi_awaddr         (axi_awaddr),
      .m_axi_awlen          (axi_awlen),
      .m_axi_awsize         (axi_awsize),
      .m_axi_awburst        (axi_awburst),
      .m_axi_awlock         (axi_awlock),
      .m_axi_awcache        (axi_awcache),
      .m_axi_awprot         (axi_awprot),
      .m_axi_awqos          (axi_awqos),
      .m_axi_wvalid         (axi_wvalid),
      .m_axi_wready         (1'b1),
      .m_axi_wdata          (axi_wdata),
      .m_axi_wstrb          (axi_wstrb),
      .m_axi_wlast          (axi_wlast),
      .m_axi_bvalid         (axi_bvalid),
      .m_axi_bready         (axi_bready),
      .m_axi_bid            (axi_bid),
      .m_axi_bresp          (`HW_L2_RESP_OKAY),
      .m_axi_arvalid        (axi_arvalid),
      .m_axi_arready        (axi_arready),
      .m_axi_arid           (axi_arid),
      .m_axi_araddr         (axi_araddr),
      .m_axi_arlen          (axi_arlen),
      .m_axi_arsize         (axi_arsize),
      .m_axi_arburst        (axi_arburst),
      .m_axi_arlock         (axi_arlock),
      .m_axi_arcache        (axi_arcache),
      .m_axi_arprot         (axi_arprot),
      .m_axi_arqos          (axi_arqos),
      .m_axi_rvalid         (axi_rvalid),
      .m_axi_rready         (axi_rready),
      .m_axi_rid            (axi_rid),
      .m_axi_rlast          (axi_rlast),
      .m_axi_rdata          ({DATA_W{1'b0}}),
      .m_axi_rresp          (`HW_L2_RESP_OKAY)
  );

  // ===========================================================================
  // Scenario settings
  // ===========================================================================
  int     share_min        [NUM_PARTITIONS];
  int     share_max        [NUM_PARTITIONS];
  int     burst;
  int     ar_every;
  int     aw_every;
  int     latency;
  int     read_owner       [         READS];
  int     write_owner      [        WRITES];
  bit     reads_on         [NUM_PARTITIONS];
  bit     writes_on        [NUM_PARTITIONS];
  bit     writes_forced    [NUM_PARTITIONS];
  bit     checked          [NUM_PARTITIONS];
  int     next_read_slot;
  int     next_write_slot;

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  longint cycle;
  int     checks;
  int     failures;
  longint last_issue_cycle;
  int     read_lines       [NUM_PARTITIONS];
  int     write_lines      [NUM_PARTITIONS];
  longint last_read_cycle  [NUM_PARTITIONS];
  longint last_write_cycle [NUM_PARTITIONS];

  // Current segment (settings constant) and window
  int     segment_lines    [NUM_PARTITIONS];
  bit     segment_backlog  [NUM_PARTITIONS];
  int     segment_cycles;
  int     window_lines     [NUM_PARTITIONS];
  bit     window_backlog   [NUM_PARTITIONS];
  bit     last_backlog     [NUM_PARTITIONS];
  real    window_expected  [NUM_PARTITIONS];
  int     window_cycles;
  int     windows_closed;

  // ===========================================================================
  // Miss-side model
  // ===========================================================================
  typedef enum logic [1:0] {
    SLOT_IDLE,
    SLOT_PENDING,
    SLOT_ISSUED
  } slot_state_t;

  slot_state_t                 read_state   [         READS];
  slot_state_t                 write_state  [        WRITES];
  int                          line_count;
  logic        [NUM_BANKS-1:0] wdat_due;

  bit                          has_candidate[NUM_PARTITIONS];
  bit                          writes_busy  [NUM_PARTITIONS];

  // Slots and payloads driven from the model state
  always_comb begin
    for (int c = 0; c < READS; c++) begin
      s_rd_pending[c] = read_state[c] == SLOT_PENDING;
      s_rd_partition[c*PART_W+:PART_W] = PART_W'(read_owner[c] < 0 ? 0 : read_owner[c]);
    end
    for (int c = 0; c < WRITES; c++) begin
      s_wr_pending[c] = write_state[c] == SLOT_PENDING;
      s_wr_partition[c*PART_W+:PART_W] = PART_W'(write_owner[c] < 0 ? 0 : write_owner[c]);
      s_wr_forced[c] = s_wr_pending[c] && write_owner[c] >= 0 && writes_forced[write_owner[c]];
      s_wr_charge[c*2+:2] = `HW_L2_CHARGE_FILL_WB;
    end
  end

  assign s_wr_force       = '0;
  assign s_wr_force_entry = '0;
  assign m_wdat_req_ready = '1;
  assign s_wdat_data      = '0;
  assign s_wdat_strb      = '1;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < READS; c++) read_state[c] <= SLOT_IDLE;
      for (int c = 0; c < WRITES; c++) write_state[c] <= SLOT_IDLE;
      s_wdat_valid <= '0;
      line_count   <= 0;
    end else begin
      // Backlog of the cycle just ended
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        has_candidate[p] = 1'b0;
        writes_busy[p]   = 1'b0;
      end
      for (int c = 0; c < READS; c++) begin
        if (read_owner[c] >= 0 && read_state[c] == SLOT_PENDING)
          has_candidate[read_owner[c]] = 1'b1;
      end
      for (int c = 0; c < WRITES; c++) begin
        if (write_owner[c] >= 0 && write_state[c] == SLOT_PENDING) begin
          has_candidate[write_owner[c]] = 1'b1;
        end
        if (write_owner[c] >= 0 && write_state[c] != SLOT_IDLE) writes_busy[write_owner[c]] = 1'b1;
      end
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (!has_candidate[p]) segment_backlog[p] = 1'b0;
      end
      segment_cycles++;

      // Issue events, fills and write responses
      if (m_rd_issue_valid) begin
        read_state[int'(m_rd_issue_bank)*MSHRS_PER_BANK+int'(m_rd_issue_mshr)] <= SLOT_ISSUED;
      end
      if (m_wr_issue_valid) begin
        write_state[int'(m_wr_issue_bank)*WBB_ENTRIES+int'(m_wr_issue_entry)] <= SLOT_ISSUED;
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (m_fill_valid[b] && m_fill_beat) begin
          read_state[b*MSHRS_PER_BANK+int'(m_fill_mshr)] <= SLOT_IDLE;
        end
        if (m_wr_done_valid[b]) begin
          write_state[b*WBB_ENTRIES+int'(m_wr_done_entry)] <= SLOT_IDLE;
        end
      end

      // Idle slots of an active partition ask again
      for (int c = 0; c < READS; c++) begin
        if (read_state[c] == SLOT_IDLE && read_owner[c] >= 0 && reads_on[read_owner[c]]) begin
          read_state[c] <= SLOT_PENDING;
          s_rd_line[c*LINE_W+:LINE_W] <= LINE_W'({line_count, 8'(c)});
        end
      end
      for (int c = 0; c < WRITES; c++) begin
        if (write_state[c] == SLOT_IDLE && write_owner[c] >= 0 && writes_on[write_owner[c]]) begin
          write_state[c] <= SLOT_PENDING;
          s_wr_line[c*LINE_W+:LINE_W] <= LINE_W'({line_count, 8'(c), 1'b1});
        end
      end
      line_count   <= line_count + 1;

      // Write data one cycle after its request
      s_wdat_valid <= m_wdat_req_valid;
    end
  end

  // ===========================================================================
  // Memory model: AR and AW accepted at fixed intervals, fixed latency
  // ===========================================================================
  int     read_queue_id [QUEUE_DEPTH];
  longint read_queue_due[QUEUE_DEPTH];
  int     read_head;
  int     read_tail;
  bit     read_second;
  int     aw_queue_id   [QUEUE_DEPTH];
  int     aw_head;
  int     aw_tail;
  int     b_queue_id    [QUEUE_DEPTH];
  longint b_queue_due   [QUEUE_DEPTH];
  int     b_head;
  int     b_tail;
  int     w_ahead;
  longint ar_next;
  longint aw_next;

  always_comb begin
    axi_arready = rst_n && cycle >= ar_next;
    axi_awready = rst_n && cycle >= aw_next;
    axi_rvalid  = rst_n && read_head != read_tail && read_queue_due[read_head%QUEUE_DEPTH] <= cycle;
    axi_rid     = ID_W'(read_queue_id[read_head%QUEUE_DEPTH]);
    axi_rlast   = read_second;
    axi_bvalid  = rst_n && b_head != b_tail && b_queue_due[b_head%QUEUE_DEPTH] <= cycle;
    axi_bid     = ID_W'(b_queue_id[b_head%QUEUE_DEPTH]);
  end

  function automatic int read_slot(logic [ID_W-1:0] id);
    return int'(id[ID_W-1:MSHR_W]) * MSHRS_PER_BANK + int'(id[MSHR_W-1:0]);
  endfunction

  function automatic int write_slot(logic [ID_W-1:0] id);
    return int'(id[ID_W-1:WBB_W]) * WBB_ENTRIES + int'(id[WBB_W-1:0]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle       <= 0;
      read_head   <= 0;
      read_tail   <= 0;
      read_second <= 1'b0;
      aw_head     <= 0;
      aw_tail     <= 0;
      b_head      <= 0;
      b_tail      <= 0;
      w_ahead     <= 0;
      ar_next     <= 0;
      aw_next     <= 0;
    end else begin
      cycle <= cycle + 1;

      if (axi_arvalid && axi_arready) begin
        int partition;
        partition = read_owner[read_slot(axi_arid)];
        read_queue_id[read_tail%QUEUE_DEPTH]  <= int'(axi_arid);
        read_queue_due[read_tail%QUEUE_DEPTH] <= cycle + latency;
        read_tail                             <= read_tail + 1;
        ar_next                               <= cycle + ar_every;
        segment_lines[partition]++;
        window_lines[partition]++;
        read_lines[partition]++;
        last_read_cycle[partition] = cycle;
        last_issue_cycle = cycle;
      end

      if (axi_rvalid && axi_rready) begin
        read_second <= !read_second;
        if (read_second) read_head <= read_head + 1;
      end

      if (axi_awvalid && axi_awready) begin
        int partition;
        partition = write_owner[write_slot(axi_awid)];
        aw_queue_id[aw_tail%QUEUE_DEPTH] <= int'(axi_awid);
        aw_tail                          <= aw_tail + 1;
        aw_next                          <= cycle + aw_every;
        segment_lines[partition]++;
        window_lines[partition]++;
        write_lines[partition]++;
        last_write_cycle[partition] = cycle;
        last_issue_cycle = cycle;
      end

      // Write data can finish before its AW is accepted, so each B waits
      // for both halves of its write
      if ((axi_wvalid && axi_wlast) || w_ahead > 0) begin
        if (aw_head != aw_tail) begin
          b_queue_id[b_tail%QUEUE_DEPTH]  <= aw_queue_id[aw_head%QUEUE_DEPTH];
          b_queue_due[b_tail%QUEUE_DEPTH] <= cycle + latency;
          b_tail                          <= b_tail + 1;
          aw_head                         <= aw_head + 1;
          w_ahead                         <= w_ahead - 1 + int'(axi_wvalid && axi_wlast);
        end else begin
          w_ahead <= w_ahead + int'(axi_wvalid && axi_wlast);
        end
      end

      if (axi_bvalid && axi_bready) begin
        b_head <= b_head + 1;
      end

      if (cycle - last_issue_cycle > STALL_LIMIT) begin
        $error("regulator: no line issued for %0d cycles", STALL_LIMIT);
        $finish;
      end
    end
  end

  // ===========================================================================
  // Owed AR turns, from the selection rule of the specification
  // ===========================================================================
  // Every partition here has a zero minimum and is not forced, so each of its
  // issues is excess. A write adds a turn up to the limit. On AR the
  // round-robin runs from the partition after the last excess winner and
  // passes over the partitions that owe, each paying one, unless every
  // candidate owes. Then the turn is served as usual and each pays one.
  localparam int OWED_LIMIT = 15;

  bit owed_check_on;
  int owed_model   [NUM_PARTITIONS];
  int excess_last;
  int owed_turns;
  int owed_first_read;

  function automatic int pending_reads(int partition);
    int count;
    count = 0;
    for (int c = 0; c < READS; c++) begin
      if (read_owner[c] == partition && read_state[c] == SLOT_PENDING) count++;
    end
    return count;
  endfunction

  function automatic int excess_turn();
    bit ready     [NUM_PARTITIONS];
    bit fresh_any;
    int winner;
    fresh_any = 1'b0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      ready[p] = reads_on[p] && share_min[p] == 0;
      if (ready[p] && owed_model[p] == 0) fresh_any = 1'b1;
    end
    winner = -1;
    for (int k = 1; k <= NUM_PARTITIONS && winner < 0; k++) begin
      int q;
      q = (excess_last + k) % NUM_PARTITIONS;
      if (ready[q] && (!fresh_any || owed_model[q] == 0)) winner = q;
      else if (ready[q] && owed_model[q] > 0) owed_model[q]--;
    end
    if (!fresh_any) begin
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (ready[p]) owed_model[p]--;
      end
    end
    if (winner >= 0) excess_last = winner;
    return winner;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_awvalid && axi_awready) begin
        int partition;
        partition = write_owner[write_slot(axi_awid)];
        if (share_min[partition] == 0 && !writes_forced[partition] &&
            owed_model[partition] < OWED_LIMIT)
          owed_model[partition]++;
      end
      if (axi_arvalid && axi_arready) begin
        int partition;
        int expected;
        partition = read_owner[read_slot(axi_arid)];
        if (owed_check_on) begin
          for (int p = 0; p < NUM_PARTITIONS; p++) begin
            if (reads_on[p])
              expect_true(pending_reads(p) > 0, $sformatf(
                          "partition %0d had no read candidate at AR turn %0d", p, owed_turns));
          end
          expected = excess_turn();
          expect_true(partition == expected, $sformatf(
                      "AR turn %0d went to partition %0d, the owed-turn rule gives %0d",
                      owed_turns,
                      partition,
                      expected
                      ));
          if (partition == 0 && owed_first_read < 0) owed_first_read = owed_turns;
          owed_turns++;
        end else if (share_min[partition] == 0) begin
          excess_last = partition;
        end
      end
    end
  end

  // ===========================================================================
  // Expected shares, from the rule of the specification
  // ===========================================================================

  // Level at which sum over p of min(demand[p], level) equals total
  function automatic real water_level(real demand[NUM_PARTITIONS], bit member[NUM_PARTITIONS],
                                      real total);
    real low;
    real high;
    low  = 0.0;
    high = 0.0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (member[p] && demand[p] > high) high = demand[p];
    end
    for (int step = 0; step < 100; step++) begin
      real middle;
      real sum;
      middle = (low + high) / 2.0;
      sum    = 0.0;
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (member[p]) sum += (demand[p] < middle) ? demand[p] : middle;
      end
      if (sum > total) high = middle;
      else low = middle;
    end
    return low;
  endfunction

  // Bytes of each backlogged partition over a stretch of t cycles in which
  // the port issued d bytes and the other partitions other bytes
  function automatic void share_rule(real d, real t, real other, bit member[NUM_PARTITIONS],
                                     output real expected[NUM_PARTITIONS]);
    real owed           [NUM_PARTITIONS];
    real cap            [NUM_PARTITIONS];
    real room           [NUM_PARTITIONS];
    real guaranteed     [NUM_PARTITIONS];
    real owed_sum;
    real room_sum;
    real guaranteed_sum;
    real excess;

    owed_sum = 0.0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      cap[p]  = real'(share_max[p]) * t / 8.0;
      owed[p] = real'(share_min[p]) * d / 256.0;
      if (owed[p] > cap[p]) owed[p] = cap[p];
      if (member[p]) owed_sum += owed[p];
    end

    if (owed_sum <= d) begin
      for (int p = 0; p < NUM_PARTITIONS; p++) guaranteed[p] = owed[p];
    end else begin
      real level;
      level = water_level(owed, member, d);
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        guaranteed[p] = (owed[p] < level) ? owed[p] : level;
      end
    end

    guaranteed_sum = 0.0;
    room_sum       = 0.0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      room[p] = cap[p] - guaranteed[p];
      if (member[p]) begin
        guaranteed_sum += guaranteed[p];
        room_sum += room[p];
      end
    end
    excess = d - guaranteed_sum - other;
    if (excess < 0.0) excess = 0.0;

    if (room_sum <= excess) begin
      for (int p = 0; p < NUM_PARTITIONS; p++) expected[p] = guaranteed[p] + room[p];
    end else begin
      real level;
      level = water_level(room, member, excess);
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        expected[p] = guaranteed[p] + ((room[p] < level) ? room[p] : level);
      end
    end
  endfunction

  // ===========================================================================
  // Windows and segments
  // ===========================================================================

  function automatic void open_segment();
    segment_cycles = 0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      segment_lines[p]   = 0;
      segment_backlog[p] = 1'b1;
    end
  endfunction

  function automatic void close_segment();
    real expected[NUM_PARTITIONS];
    real issued;
    real other;
    issued = 0.0;
    other  = 0.0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      issued += real'(segment_lines[p] * LINE_BYTES);
      if (!segment_backlog[p]) other += real'(segment_lines[p] * LINE_BYTES);
    end
    share_rule(issued, real'(segment_cycles), other, segment_backlog, expected);
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (segment_backlog[p]) window_expected[p] += expected[p];
      else window_backlog[p] = 1'b0;
    end
    window_cycles += segment_cycles;
    open_segment();
  endfunction

  function automatic void open_window();
    window_cycles = 0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      window_lines[p]    = 0;
      window_backlog[p]  = 1'b1;
      window_expected[p] = 0.0;
    end
    open_segment();
  endfunction

  function automatic void close_window(bit check);
    close_segment();
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (checked[p]) begin
        real expected_lines;
        real error;
        expected_lines = window_expected[p] / real'(LINE_BYTES);
        error = (expected_lines > 0.0) ?
            (real'(window_lines[p]) - expected_lines) / expected_lines : 0.0;
        $display("window %0d partition %0d: %0d lines, expected %0.1f, %0.2f%%%s", windows_closed,
                 p, window_lines[p], expected_lines, 100.0 * error,
                 !window_backlog[p] ? " (not backlogged)" : (check ? "" : " (warm-up)"));
        if (check && window_backlog[p]) begin
          checks++;
          if (error > TOLERANCE || error < -TOLERANCE) begin
            failures++;
            $error("regulator: window %0d partition %0d off its share by %0.2f%%", windows_closed,
                   p, 100.0 * error);
          end
        end
      end
    end
    last_backlog = window_backlog;
    windows_closed++;
    open_window();
  endfunction

  // Runs whole windows at the next clock edge boundary
  task automatic run_windows(int count, int skip);
    for (int w = 0; w < count; w++) begin
      repeat (WINDOW) @(posedge clk);
      #1;
      close_window(w >= skip);
    end
  endtask

  // Settings written between edges take effect from the next edge, and the
  // expected figure is split there
  task automatic set_share(int partition, int minimum, int maximum);
    close_segment();
    share_min[partition] = minimum;
    share_max[partition] = maximum;
    cfg_bw_min[partition*9+:9] = 9'(minimum);
    cfg_bw_max[partition*9+:9] = 9'(maximum);
  endtask

  // ===========================================================================
  // Scenario building blocks
  // ===========================================================================

  function automatic void add_partition(int partition, int minimum, int maximum, int reads,
                                        int writes);
    share_min[partition] = minimum;
    share_max[partition] = maximum;
    cfg_bw_min[partition*9+:9] = 9'(minimum);
    cfg_bw_max[partition*9+:9] = 9'(maximum);
    checked[partition] = 1'b1;
    reads_on[partition] = reads > 0;
    writes_on[partition] = writes > 0;
    // Slots are spread over the banks
    for (int k = 0; k < reads && next_read_slot < READS; k++) begin
      int slot;
      slot = (next_read_slot % NUM_BANKS) * MSHRS_PER_BANK + next_read_slot / NUM_BANKS;
      read_owner[slot] = partition;
      next_read_slot++;
    end
    for (int k = 0; k < writes && next_write_slot < WRITES; k++) begin
      int slot;
      slot = (next_write_slot % NUM_BANKS) * WBB_ENTRIES + next_write_slot / NUM_BANKS;
      write_owner[slot] = partition;
      next_write_slot++;
    end
  endfunction

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $error("regulator: %s", what);
    end
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================

  // Burst depth of one line, two reading partitions at 75% and 25%
  task automatic case_burst1();
    burst = 1;
    add_partition(0, 192, 256, 32, 0);
    add_partition(1, 64, 256, 32, 0);
    cfg_burst = 8'(burst);
    run_windows(4, 1);
  endtask

  // Burst depth of two, reads and writes on both channels
  task automatic case_burst2();
    burst    = 2;
    aw_every = ar_every;
    add_partition(0, 192, 256, 32, 32);
    add_partition(1, 64, 256, 32, 32);
    cfg_burst = 8'(burst);
    run_windows(4, 1);
  endtask

  // Debt from forced lines while held, then a share of 64/256 beside three
  // partitions at 64/256
  task automatic case_forced_debt();
    aw_every = 2;
    add_partition(0, 0, 16, 8, 32);
    add_partition(1, 64, 256, 16, 0);
    add_partition(2, 64, 256, 16, 0);
    add_partition(3, 64, 256, 16, 0);
    writes_forced[0] = 1'b1;
    while (write_lines[0] < 10000) @(posedge clk);
    #1;
    writes_on[0] = 1'b0;
    do @(posedge clk); while (writes_busy[0]);
    #1;
    $display("forced lines of partition 0: %0d, cycle %0d", write_lines[0], cycle);
    open_window();
    set_share(0, 64, 256);
    run_windows(2, 0);
  endtask

  // A partition at maximum 8 with 16,384 forced lines issues a read soon
  // after the last one
  task automatic case_forced_recover();
    longint last_forced;
    longint bound;
    int     early_reads;
    aw_every = 2;
    add_partition(0, 0, 8, 8, 32);
    add_partition(1, 0, 256, 16, 0);
    add_partition(2, 0, 256, 16, 0);
    add_partition(3, 0, 256, 16, 0);
    writes_forced[0] = 1'b1;
    while (write_lines[0] < 1000) @(posedge clk);
    early_reads = read_lines[0];
    while (write_lines[0] < 16384) @(posedge clk);
    #1;
    writes_on[0] = 1'b0;
    do @(posedge clk); while (writes_busy[0]);
    last_forced = last_write_cycle[0];
    expect_true(read_lines[0] == early_reads, "partition 0 read while its forced debt was owed");
    while (last_read_cycle[0] <= last_forced) @(posedge clk);
    // The maximum bucket climbs from minus B to one line at MAX eighths per
    // cycle; the pick and the port add a few cycles. The forced lines taken
    // beyond the minimum bucket owe the 15 AR turns, and each is paid once
    // per round of the three other readers.
    bound = 512 * ((burst > 4 ? burst : 4) + 1) / share_max[0] + 16 + 15 * 3 * ar_every;
    $display("first read %0d cycles after the last forced line, bound %0d",
             last_read_cycle[0] - last_forced, bound);
    expect_true(last_read_cycle[0] - last_forced <= bound,
                "partition 0 held too long after its forced lines");
  endtask

  // A partition at minimum 0 whose writes are all forced, beside one at 192
  task automatic case_forced_min0();
    aw_every = 32;
    add_partition(0, 192, 256, 32, 0);
    add_partition(1, 0, 256, 16, 16);
    writes_forced[1] = 1'b1;
    run_windows(4, 1);
  endtask

  // Wake-up of a small share at the start of a window
  task automatic case_wake(bit four);
    if (four) begin
      add_partition(0, 8, 8, 16, 0);
      add_partition(1, 83, 83, 16, 0);
      add_partition(2, 83, 83, 16, 0);
      add_partition(3, 82, 82, 16, 0);
    end else begin
      add_partition(0, 4, 4, 4, 0);
      for (int p = 1; p < 15; p++) add_partition(p, 16, 16, 4, 0);
      add_partition(15, 28, 28, 4, 0);
    end
    // The first candidate of partition 0 is seen in the first cycle of the
    // window after the idle time
    reads_on[0] = 1'b0;
    run_windows(1, 1);
    repeat (WINDOW - 1) @(posedge clk);
    #1;
    reads_on[0] = 1'b1;
    @(posedge clk);
    #1;
    close_window(1'b0);
    run_windows(2, 0);
  endtask

  // Steady state with two partitions at 2/256
  task automatic case_small_share();
    int shares[8] = '{128, 64, 32, 16, 8, 4, 2, 2};
    for (int p = 0; p < 8; p++) add_partition(p, shares[p], shares[p], 8, 0);
    run_windows(5, 2);
  endtask

  // One partition without a candidate for a cycle
  task automatic case_not_backlogged();
    add_partition(0, 128, 256, 16, 0);
    add_partition(1, 64, 256, 16, 0);
    add_partition(2, 64, 256, 16, 0);
    run_windows(1, 0);
    fork
      run_windows(1, 0);
      begin
        repeat (3000) @(posedge clk);
        #1;
        reads_on[2] = 1'b0;
        do @(posedge clk); while (has_candidate[2]);
        #1;
        reads_on[2] = 1'b1;
      end
    join
    expect_true(!last_backlog[2], "partition 2 kept a candidate in every cycle");
    run_windows(1, 0);
  endtask

  // Minimum rewritten within a window
  task automatic case_rewrite();
    add_partition(0, 0, 256, 16, 0);
    add_partition(1, 64, 256, 16, 0);
    add_partition(2, 64, 256, 16, 0);
    add_partition(3, 64, 256, 16, 0);
    run_windows(1, 1);
    fork
      run_windows(2, 0);
      begin
        repeat (WINDOW / 2 + 1) @(posedge clk);
        #1;
        set_share(0, 256, 256);
        repeat (WINDOW) @(posedge clk);
        #1;
        set_share(0, 0, 256);
      end
    join
    run_windows(1, 0);
  endtask

  // A write-only partition reaches the owed-turn limit, then reads beside a
  // partition that owes nothing
  task automatic case_owed_turns();
    aw_every = 4;
    add_partition(0, 0, 256, 16, 16);
    add_partition(1, 0, 256, 16, 0);
    checked[0]   = 1'b0;
    checked[1]   = 1'b0;
    reads_on[0]  = 1'b0;
    writes_on[0] = 1'b0;

    // Partition 1 alone leaves the excess round-robin just after itself
    while (read_lines[1] < 32) @(posedge clk);
    #1;
    reads_on[1] = 1'b0;
    repeat (4 * latency) @(posedge clk);

    writes_on[0] = 1'b1;
    while (write_lines[0] < OWED_LIMIT + 8) @(posedge clk);
    #1;
    writes_on[0] = 1'b0;
    do @(posedge clk); while (writes_busy[0]);
    #1;
    $display("partition 0 issued %0d excess writes, owes %0d AR turns in the model",
             write_lines[0], owed_model[0]);
    expect_true(read_lines[0] == 0, "partition 0 read while its reads were off");

    owed_check_on = 1'b1;
    reads_on[0]   = 1'b1;
    reads_on[1]   = 1'b1;
    while (owed_turns < 4 * OWED_LIMIT) @(posedge clk);
    #1;
    $display("first read of partition 0 at AR turn %0d", owed_first_read);
    expect_true(owed_first_read >= 0, "partition 0 never read");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  string test_case;

  initial begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      share_min[p]        = 0;
      share_max[p]        = 256;
      reads_on[p]         = 1'b0;
      writes_on[p]        = 1'b0;
      writes_forced[p]    = 1'b0;
      checked[p]          = 1'b0;
      read_lines[p]       = 0;
      write_lines[p]      = 0;
      last_read_cycle[p]  = -1;
      last_write_cycle[p] = -1;
    end
    for (int c = 0; c < READS; c++) read_owner[c] = -1;
    for (int c = 0; c < WRITES; c++) write_owner[c] = -1;
    next_read_slot   = 0;
    next_write_slot  = 0;
    cfg_bw_min       = '0;
    cfg_bw_max       = {NUM_PARTITIONS{9'd256}};
    burst            = 8;
    cfg_burst        = 8'd8;
    latency          = 10;
    checks           = 0;
    windows_closed   = 0;
    failures         = 0;
    last_issue_cycle = 0;
    owed_check_on    = 1'b0;
    excess_last      = NUM_PARTITIONS - 1;
    owed_turns       = 0;
    owed_first_read  = -1;
    for (int p = 0; p < NUM_PARTITIONS; p++) owed_model[p] = 0;
    s_rd_line = '0;
    s_wr_line = '0;
    if (!$value$plusargs("rate=%d", ar_every)) ar_every = 2;
    aw_every = 1 << 30;
    if (!$value$plusargs("case=%s", test_case)) test_case = "burst1";

    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    open_window();

    case (test_case)
      "burst1":         case_burst1();
      "burst2":         case_burst2();
      "forced_debt":    case_forced_debt();
      "forced_recover": case_forced_recover();
      "forced_min0":    case_forced_min0();
      "wake_a":         case_wake(1'b0);
      "wake_b":         case_wake(1'b1);
      "small_share":    case_small_share();
      "not_backlogged": case_not_backlogged();
      "rewrite":        case_rewrite();
      "owed_turns":     case_owed_turns();
      default: begin
        failures++;
        $error("regulator: unknown case %s", test_case);
      end
    endcase

    $display("%0d passed, %0d failed", checks - failures, failures);
    $finish;
  end

endmodule
