// =============================================================================
// hw_l2_memport.v : memory port, AXI4 master toward DDR
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_memport #(
    parameter integer NUM_BANKS      = 4,
    parameter integer MSHRS_PER_BANK = 16,
    parameter integer WBB_ENTRIES    = 16,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer ADDR_WIDTH     = 40,
    // Derived widths
    parameter integer LINE_W         = ADDR_WIDTH - `HW_L2_OFFSET_W,
    parameter integer BANK_W         = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1,
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer MSHR_W         = `HW_L2_M_INDEX_W,
    parameter integer WBB_W          = `HW_L2_M_INDEX_W,
    parameter integer SHARE_W        = 9
) (
    input  wire                                             clk,
    input  wire                                             rst_n,
    // Read candidates
    input  wire [             NUM_BANKS*MSHRS_PER_BANK-1:0] s_rd_pending,
    input  wire [      NUM_BANKS*MSHRS_PER_BANK*PART_W-1:0] s_rd_partition,
    input  wire [      NUM_BANKS*MSHRS_PER_BANK*LINE_W-1:0] s_rd_line,
    output wire                                             m_rd_issue_valid,
    output wire [                               BANK_W-1:0] m_rd_issue_bank,
    output wire [                               MSHR_W-1:0] m_rd_issue_mshr,
    // Write candidates
    input  wire [                NUM_BANKS*WBB_ENTRIES-1:0] s_wr_pending,
    input  wire [         NUM_BANKS*WBB_ENTRIES*PART_W-1:0] s_wr_partition,
    // verilator lint_off UNUSEDSIGNAL
    // Every write is charged to s_wr_partition, so the charge class changes nothing here
    input  wire [NUM_BANKS*WBB_ENTRIES*`HW_L2_CHARGE_W-1:0] s_wr_charge,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [         NUM_BANKS*WBB_ENTRIES*LINE_W-1:0] s_wr_line,
    input  wire [                NUM_BANKS*WBB_ENTRIES-1:0] s_wr_forced,
    input  wire [                            NUM_BANKS-1:0] s_wr_force,
    input  wire [                      NUM_BANKS*WBB_W-1:0] s_wr_force_entry,
    output wire                                             m_wr_issue_valid,
    output wire [                               BANK_W-1:0] m_wr_issue_bank,
    output wire [                                WBB_W-1:0] m_wr_issue_entry,
    // Write data
    output wire [                            NUM_BANKS-1:0] m_wdat_req_valid,
    input  wire [                            NUM_BANKS-1:0] m_wdat_req_ready,
    output wire [                                WBB_W-1:0] m_wdat_req_entry,
    input  wire [                            NUM_BANKS-1:0] s_wdat_valid,
    input  wire [            NUM_BANKS*`HW_L2_S_DATA_W-1:0] s_wdat_data,
    input  wire [            NUM_BANKS*`HW_L2_S_STRB_W-1:0] s_wdat_strb,
    // Read data and write responses
    output wire [                            NUM_BANKS-1:0] m_fill_valid,
    output wire [                               MSHR_W-1:0] m_fill_mshr,
    output wire                                             m_fill_beat,
    output wire [                      `HW_L2_M_DATA_W-1:0] m_fill_data,
    output wire [                                      1:0] m_fill_resp,
    output wire [                            NUM_BANKS-1:0] m_wr_done_valid,
    output wire [                                WBB_W-1:0] m_wr_done_entry,
    output wire [                                      1:0] m_wr_done_resp,
    // Error log and charges
    output wire                                             m_werr_valid,
    output wire [                               LINE_W-1:0] m_werr_line,
    output wire [                                      1:0] m_werr_resp,
    output wire                                             m_charge_rd_valid,
    output wire [                               PART_W-1:0] m_charge_rd_partition,
    output wire                                             m_charge_wr_valid,
    output wire [                               PART_W-1:0] m_charge_wr_partition,
    // Regulator settings
    input  wire [               SHARE_W*NUM_PARTITIONS-1:0] cfg_bw_min,
    input  wire [               SHARE_W*NUM_PARTITIONS-1:0] cfg_bw_max,
    input  wire [                                      7:0] cfg_burst,
    // AXI4 master, write address
    output wire                                             m_axi_awvalid,
    input  wire                                             m_axi_awready,
    output wire [                        `HW_L2_M_ID_W-1:0] m_axi_awid,
    output wire [                           ADDR_WIDTH-1:0] m_axi_awaddr,
    output wire [                                      7:0] m_axi_awlen,
    output wire [                                      2:0] m_axi_awsize,
    output wire [                                      1:0] m_axi_awburst,
    output wire                                             m_axi_awlock,
    output wire [                                      3:0] m_axi_awcache,
    output wire [                                      2:0] m_axi_awprot,
    output wire [                                      3:0] m_axi_awqos,
    // AXI4 master, write data
    output wire                                             m_axi_wvalid,
    input  wire                                             m_axi_wready,
    output wire [                      `HW_L2_M_DATA_W-1:0] m_axi_wdata,
    output wire [                      `HW_L2_M_STRB_W-1:0] m_axi_wstrb,
    output wire                                             m_axi_wlast,
    // AXI4 master, write response
    input  wire                                             m_axi_bvalid,
    output wire                                             m_axi_bready,
    // verilator lint_off UNUSEDSIGNAL
    // ID bank bits above the bank count are zero in every ID this port issues
    input  wire [                        `HW_L2_M_ID_W-1:0] m_axi_bid,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [                                      1:0] m_axi_bresp,
    // AXI4 master, read address
    output wire                                             m_axi_arvalid,
    input  wire                                             m_axi_arready,
    output wire [                        `HW_L2_M_ID_W-1:0] m_axi_arid,
    output wire [                           ADDR_WIDTH-1:0] m_axi_araddr,
    output wire [                                      7:0] m_axi_arlen,
    output wire [                                      2:0] m_axi_arsize,
    output wire [                                      1:0] m_axi_arburst,
    output wire                                             m_axi_arlock,
    output wire [                                      3:0] m_axi_arcache,
    output wire [                                      2:0] m_axi_arprot,
    output wire [                                      3:0] m_axi_arqos,
    // AXI4 master, read data
    input  wire                                             m_axi_rvalid,
    output wire                                             m_axi_rready,
    // verilator lint_off UNUSEDSIGNAL
    // ID bank bits above the bank count are zero in every ID this port issues
    input  wire [                        `HW_L2_M_ID_W-1:0] m_axi_rid,
    // Beats are counted per ID, so RLAST carries nothing new
    input  wire                                             m_axi_rlast,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [                      `HW_L2_M_DATA_W-1:0] m_axi_rdata,
    input  wire [                                      1:0] m_axi_rresp
);

  localparam integer BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;
  localparam integer MSHR_BITS = $clog2(MSHRS_PER_BANK);
  localparam integer WBB_BITS = $clog2(WBB_ENTRIES);
  localparam integer ID_W = `HW_L2_M_ID_W;
  localparam integer ID_BANK_W = `HW_L2_M_BANK_ID_W;
  // ID tables are indexed by {bank, index}, so they are sized by powers of two
  localparam integer READ_IDS = NUM_BANKS * (1 << MSHR_BITS);
  localparam integer WRITE_IDS = NUM_BANKS * (1 << WBB_BITS);
  localparam integer READ_ID_W = BANK_BITS + MSHR_BITS;
  localparam integer WRITE_ID_W = BANK_BITS + WBB_BITS;
  localparam integer WDATA_SLOTS = 4;
  localparam [1:0] RESP_OKAY = `HW_L2_RESP_OKAY;
  localparam integer READS = NUM_BANKS * MSHRS_PER_BANK;
  localparam integer WRITES = NUM_BANKS * WBB_ENTRIES;
  localparam integer BURST_W = 8;
  localparam integer OWED_W = 4;

  // ===========================================================================
  // Reset gating of the AXI handshakes
  // ===========================================================================

  // The master outputs follow rst_n directly, so no transfer is offered or
  // taken in a reset cycle and RREADY and BREADY are high from the first
  // cycle after reset.
  wire arvalid_out;
  wire awvalid_out;
  wire wvalid_out;

  assign m_axi_arvalid = arvalid_out && rst_n;
  assign m_axi_awvalid = awvalid_out && rst_n;
  assign m_axi_wvalid  = wvalid_out && rst_n;
  assign m_axi_rready  = rst_n;
  assign m_axi_bready  = rst_n;

  // ===========================================================================
  // Issue events
  // ===========================================================================

  wire [NUM_PARTITIONS-1:0] min_ok;
  wire [NUM_PARTITIONS-1:0] max_ok;
  wire [NUM_PARTITIONS-1:0] min_full;
  wire [NUM_PARTITIONS-1:0] min_room;
  wire [NUM_PARTITIONS-1:0] rd_backlog;
  wire [NUM_PARTITIONS-1:0] wr_backlog;
  reg                       rd_issue_valid_reg;
  reg                       wr_issue_valid_reg;
  reg  [        PART_W-1:0] charge_rd_partition_reg;
  reg  [        PART_W-1:0] charge_wr_partition_reg;
  wire [NUM_PARTITIONS-1:0] rd_owed;
  wire [NUM_PARTITIONS-1:0] rd_owed_paid;
  wire [NUM_PARTITIONS-1:0] wr_owed_paid;
  wire [NUM_PARTITIONS-1:0] rd_owed_refund;
  wire [NUM_PARTITIONS-1:0] wr_owed_refund;
  wire                      rd_excess_alone;
  wire                      wr_excess_alone;
  wire                      unused_wr_owed = ^{wr_owed_paid, wr_owed_refund, wr_excess_alone};
  reg                       ar_guaranteed_reg;
  reg                       aw_guaranteed_reg;
  wire                      rd_excess_hold;
  wire                      wr_excess_hold;

  // ===========================================================================
  // Read pick and AR
  // ===========================================================================

  wire                      rd_pick_valid;
  wire                      rd_pick_ready;
  wire [        BANK_W-1:0] rd_pick_bank;
  wire [        MSHR_W-1:0] rd_pick_mshr;
  wire [        PART_W-1:0] rd_pick_partition;
  wire [        LINE_W-1:0] rd_pick_line;
  wire                      rd_pick_charge_min;
  wire                      rd_pick_guaranteed;
  wire                      rd_pick_excess_waiting;
  wire                      rd_issue;

  hw_l2_memport_select #(
      .NUM_BANKS     (NUM_BANKS),
      .ENTRIES       (MSHRS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .BANK_W        (BANK_W),
      .INDEX_W       (MSHR_W),
      .PART_W        (PART_W),
      .PAYLOAD_W     (LINE_W)
  ) u_rd_select (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_pending       (s_rd_pending),
      .s_partition     (s_rd_partition),
      .s_payload       (s_rd_line),
      .s_forced        ({READS{1'b0}}),
      .s_min_ok        (min_ok),
      .s_max_ok        (max_ok),
      .s_min_full      (min_full),
      .s_min_room      (min_room),
      .s_owed          (rd_owed),
      .s_excess_hold   (rd_excess_hold),
      .m_valid         (rd_pick_valid),
      .m_ready         (rd_pick_ready),
      .m_bank          (rd_pick_bank),
      .m_index         (rd_pick_mshr),
      .m_partition     (rd_pick_partition),
      .m_payload       (rd_pick_line),
      .m_charge_min    (rd_pick_charge_min),
      .m_guaranteed    (rd_pick_guaranteed),
      .m_excess_waiting(rd_pick_excess_waiting),
      .m_owed_paid     (rd_owed_paid),
      .m_owed_refund   (rd_owed_refund),
      .m_excess_alone  (rd_excess_alone),
      .m_backlog       (rd_backlog)
  );

  reg                  arvalid_reg;
  reg  [     ID_W-1:0] arid_reg;
  reg  [   LINE_W-1:0] arline_reg;
  reg  [   BANK_W-1:0] rd_issue_bank_reg;
  reg  [   MSHR_W-1:0] rd_issue_mshr_reg;
  wire [ID_BANK_W-1:0] rd_pick_id_bank;

  assign rd_pick_ready = !arvalid_reg || m_axi_arready;
  assign rd_issue      = rd_pick_valid && rd_pick_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid_reg             <= 1'b0;
      arid_reg                <= {ID_W{1'b0}};
      arline_reg              <= {LINE_W{1'b0}};
      rd_issue_valid_reg      <= 1'b0;
      rd_issue_bank_reg       <= {BANK_W{1'b0}};
      rd_issue_mshr_reg       <= {MSHR_W{1'b0}};
      charge_rd_partition_reg <= {PART_W{1'b0}};
    end else begin
      rd_issue_valid_reg <= rd_issue;
      if (rd_issue) begin
        arvalid_reg             <= 1'b1;
        arid_reg                <= {rd_pick_id_bank, rd_pick_mshr};
        arline_reg              <= rd_pick_line;
        rd_issue_bank_reg       <= rd_pick_bank;
        rd_issue_mshr_reg       <= rd_pick_mshr;
        charge_rd_partition_reg <= rd_pick_partition;
      end else if (m_axi_arready) begin
        arvalid_reg <= 1'b0;
      end
    end
  end

  assign arvalid_out           = arvalid_reg;
  assign m_axi_arid            = arid_reg;
  assign m_axi_araddr          = {arline_reg, {`HW_L2_OFFSET_W{1'b0}}};
  assign m_axi_arlen           = `HW_L2_M_LEN_LINE;
  assign m_axi_arsize          = `HW_L2_SIZE_BEAT;
  assign m_axi_arburst         = `HW_L2_BURST_INCR;
  assign m_axi_arlock          = 1'b0;
  assign m_axi_arcache         = `HW_L2_M_CACHE;
  assign m_axi_arprot          = 3'b000;
  assign m_axi_arqos           = 4'b0000;

  assign m_rd_issue_valid      = rd_issue_valid_reg;
  assign m_rd_issue_bank       = rd_issue_bank_reg;
  assign m_rd_issue_mshr       = rd_issue_mshr_reg;
  assign m_charge_rd_valid     = rd_issue_valid_reg;
  assign m_charge_rd_partition = charge_rd_partition_reg;

  // ===========================================================================
  // Write pick and AW
  // ===========================================================================

  wire                 wr_pick_valid;
  wire                 wr_pick_ready;
  wire    [BANK_W-1:0] wr_pick_bank;
  wire    [ WBB_W-1:0] wr_pick_entry;
  wire    [PART_W-1:0] wr_pick_partition;
  wire    [LINE_W-1:0] wr_pick_line;
  wire                 wr_pick_charge_min;
  wire                 wr_pick_guaranteed;
  wire                 wr_pick_excess_waiting;
  wire                 wr_issue;
  wire                 wdata_slot_ready;
  reg     [WRITES-1:0] wr_forced;
  integer              force_bank;
  integer              force_entry;

  // The bank's single forced entry counts as one more forced bit
  always @* begin
    wr_forced = s_wr_forced;
    for (force_bank = 0; force_bank < NUM_BANKS; force_bank = force_bank + 1) begin
      for (force_entry = 0; force_entry < WBB_ENTRIES; force_entry = force_entry + 1) begin
        if (s_wr_force[force_bank] &&
            (s_wr_force_entry[force_bank*WBB_W+:WBB_W] == force_entry[WBB_W-1:0])) begin
          wr_forced[force_bank*WBB_ENTRIES+force_entry] = 1'b1;
        end
      end
    end
  end

  hw_l2_memport_select #(
      .NUM_BANKS     (NUM_BANKS),
      .ENTRIES       (WBB_ENTRIES),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .BANK_W        (BANK_W),
      .INDEX_W       (WBB_W),
      .PART_W        (PART_W),
      .PAYLOAD_W     (LINE_W)
  ) u_wr_select (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_pending       (s_wr_pending),
      .s_partition     (s_wr_partition),
      .s_payload       (s_wr_line),
      .s_forced        (wr_forced),
      .s_min_ok        (min_ok),
      .s_max_ok        (max_ok),
      .s_min_full      (min_full),
      .s_min_room      (min_room),
      .s_owed          ({NUM_PARTITIONS{1'b0}}),
      .s_excess_hold   (wr_excess_hold),
      .m_valid         (wr_pick_valid),
      .m_ready         (wr_pick_ready),
      .m_bank          (wr_pick_bank),
      .m_index         (wr_pick_entry),
      .m_partition     (wr_pick_partition),
      .m_payload       (wr_pick_line),
      .m_charge_min    (wr_pick_charge_min),
      .m_guaranteed    (wr_pick_guaranteed),
      .m_excess_waiting(wr_pick_excess_waiting),
      .m_owed_paid     (wr_owed_paid),
      .m_owed_refund   (wr_owed_refund),
      .m_excess_alone  (wr_excess_alone),
      .m_backlog       (wr_backlog)
  );

  reg                  awvalid_reg;
  reg  [     ID_W-1:0] awid_reg;
  reg  [   LINE_W-1:0] awline_reg;
  reg  [   BANK_W-1:0] wr_issue_bank_reg;
  reg  [    WBB_W-1:0] wr_issue_entry_reg;
  wire [ID_BANK_W-1:0] wr_pick_id_bank;

  // An AW leaves only with a W data slot, which keeps W in AW order
  assign wr_pick_ready = (!awvalid_reg || m_axi_awready) && wdata_slot_ready;
  assign wr_issue      = wr_pick_valid && wr_pick_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg             <= 1'b0;
      awid_reg                <= {ID_W{1'b0}};
      awline_reg              <= {LINE_W{1'b0}};
      wr_issue_valid_reg      <= 1'b0;
      wr_issue_bank_reg       <= {BANK_W{1'b0}};
      wr_issue_entry_reg      <= {WBB_W{1'b0}};
      charge_wr_partition_reg <= {PART_W{1'b0}};
    end else begin
      wr_issue_valid_reg <= wr_issue;
      if (wr_issue) begin
        awvalid_reg             <= 1'b1;
        awid_reg                <= {wr_pick_id_bank, wr_pick_entry};
        awline_reg              <= wr_pick_line;
        wr_issue_bank_reg       <= wr_pick_bank;
        wr_issue_entry_reg      <= wr_pick_entry;
        charge_wr_partition_reg <= wr_pick_partition;
      end else if (m_axi_awready) begin
        awvalid_reg <= 1'b0;
      end
    end
  end

  assign awvalid_out           = awvalid_reg;
  assign m_axi_awid            = awid_reg;
  assign m_axi_awaddr          = {awline_reg, {`HW_L2_OFFSET_W{1'b0}}};
  assign m_axi_awlen           = `HW_L2_M_LEN_LINE;
  assign m_axi_awsize          = `HW_L2_SIZE_BEAT;
  assign m_axi_awburst         = `HW_L2_BURST_INCR;
  assign m_axi_awlock          = 1'b0;
  assign m_axi_awcache         = `HW_L2_M_CACHE;
  assign m_axi_awprot          = 3'b000;
  assign m_axi_awqos           = 4'b0000;

  assign m_wr_issue_valid      = wr_issue_valid_reg;
  assign m_wr_issue_bank       = wr_issue_bank_reg;
  assign m_wr_issue_entry      = wr_issue_entry_reg;
  assign m_charge_wr_valid     = wr_issue_valid_reg;
  assign m_charge_wr_partition = charge_wr_partition_reg;

  // ===========================================================================
  // Excess hold
  // ===========================================================================
  // An unforced guaranteed line in AxVALID holds the excess of the other
  // channel, picked or already won. Holding only after a refused cycle let an
  // excess line reach AxVALID beside the next guaranteed line, and a memory
  // that takes both channels at once then split its bandwidth evenly.
  reg                          excess_turn_reg;
  reg                          excess_shared_reg;
  wire                         rd_excess_backlog;
  wire                         wr_excess_backlog;
  wire    [NUM_PARTITIONS-1:0] backlog_any;
  reg     [NUM_PARTITIONS-1:0] minimum_set;
  integer                      share_part;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_guaranteed_reg <= 1'b0;
      aw_guaranteed_reg <= 1'b0;
    end else begin
      if (rd_issue) begin
        ar_guaranteed_reg <= rd_pick_guaranteed;
      end
      if (wr_issue) begin
        aw_guaranteed_reg <= wr_pick_guaranteed;
      end
    end
  end

  // While two or more partitions have candidates and one of them has a
  // minimum, the channels take the excess in turns whenever both have excess
  // candidates. A memory that prefers one channel would otherwise decide the
  // split. The classes are left out, because a partition with a minimum
  // reads as excess whenever its bucket is short of a line.
  assign backlog_any = rd_backlog | wr_backlog;

  always @* begin
    for (share_part = 0; share_part < NUM_PARTITIONS; share_part = share_part + 1) begin
      minimum_set[share_part] = |cfg_bw_min[share_part*SHARE_W+:SHARE_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      excess_shared_reg <= 1'b0;
      excess_turn_reg   <= 1'b0;
    end else begin
      excess_shared_reg <= (|(backlog_any & minimum_set)) &&
          (|(backlog_any & (backlog_any - 1'b1)));
      if (rd_issue && !rd_pick_guaranteed) begin
        excess_turn_reg <= 1'b1;
      end else if (wr_issue && !wr_pick_guaranteed) begin
        excess_turn_reg <= 1'b0;
      end
    end
  end

  // Excess candidates of each channel, from the registered backlog, or an
  // excess winner picked before its partition's class changed
  assign rd_excess_backlog = (|(rd_backlog & ~min_ok & max_ok)) || rd_pick_excess_waiting;
  assign wr_excess_backlog = (|(wr_backlog & ~min_ok & max_ok)) || wr_pick_excess_waiting;

  assign rd_excess_hold = (awvalid_reg && aw_guaranteed_reg) ||
      (excess_shared_reg && wr_excess_backlog && excess_turn_reg);
  assign wr_excess_hold = (arvalid_reg && ar_guaranteed_reg) ||
      (excess_shared_reg && rd_excess_backlog && !excess_turn_reg);

  // ===========================================================================
  // Excess turns owed on AR
  // ===========================================================================
  // An excess write makes its partition owe one excess turn on AR, and so does
  // an excess read picked while no other partition had an excess read
  // candidate and the turns are shared. Writes issue as their victims come,
  // and a partition short of reads leaves the AR excess to the others, so
  // without this the excess would follow whichever partition had a line
  // ready rather than split equally. A refund never meets a read, because it
  // comes from a forced or guaranteed pick that replaced an unissued winner.
  reg     [OWED_W-1:0] owed_reg   [0:NUM_PARTITIONS-1];
  reg     [       1:0] owed_add   [0:NUM_PARTITIONS-1];
  reg     [  OWED_W:0] owed_raised[0:NUM_PARTITIONS-1];
  integer              owed_part;

  always @* begin
    for (owed_part = 0; owed_part < NUM_PARTITIONS; owed_part = owed_part + 1) begin
      owed_add[owed_part] = {1'b0, wr_issue && !wr_pick_charge_min &&
          (wr_pick_partition == owed_part[PART_W-1:0])} +
          {1'b0, rd_owed_refund[owed_part] || (rd_issue && rd_excess_alone && excess_shared_reg &&
          (rd_pick_partition == owed_part[PART_W-1:0]))};
      owed_raised[owed_part] = {1'b0, owed_reg[owed_part]} +
          {{(OWED_W - 1) {1'b0}}, owed_add[owed_part]} - {{OWED_W{1'b0}}, rd_owed_paid[owed_part]};
    end
  end

  // A payment comes only from a partition that owes, so the count never
  // drops below zero
  always @(posedge clk) begin
    for (owed_part = 0; owed_part < NUM_PARTITIONS; owed_part = owed_part + 1) begin
      if (!rst_n) begin
        owed_reg[owed_part] <= {OWED_W{1'b0}};
      end else if (owed_raised[owed_part][OWED_W]) begin
        owed_reg[owed_part] <= {OWED_W{1'b1}};
      end else begin
        owed_reg[owed_part] <= owed_raised[owed_part][OWED_W-1:0];
      end
    end
  end

  genvar owed_index;
  generate
    for (owed_index = 0; owed_index < NUM_PARTITIONS; owed_index = owed_index + 1) begin : g_owed
      assign rd_owed[owed_index] = |owed_reg[owed_index];
    end
  endgenerate

  // ===========================================================================
  // Regulator
  // ===========================================================================

  // Charges land a cycle after the issue, so the class read at an issue can
  // lack two cycles of charges and ordinary debt reaches three lines.
  hw_l2_memport_regulator #(
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .PART_W        (PART_W),
      .SHARE_W       (SHARE_W),
      .BURST_W       (BURST_W)
  ) u_regulator (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_bw_min     (cfg_bw_min),
      .cfg_bw_max     (cfg_bw_max),
      .cfg_burst      (cfg_burst),
      .s_rd_valid     (rd_issue),
      .s_rd_partition (rd_pick_partition),
      .s_rd_charge_min(rd_pick_charge_min),
      .s_wr_valid     (wr_issue),
      .s_wr_partition (wr_pick_partition),
      .s_wr_charge_min(wr_pick_charge_min),
      .s_backlog      (rd_backlog | wr_backlog),
      .m_min_ok       (min_ok),
      .m_max_ok       (max_ok),
      .m_min_full     (min_full),
      .m_min_room     (min_room)
  );

  // ===========================================================================
  // W data
  // ===========================================================================

  hw_l2_memport_wdata #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_W   (BANK_W),
      .INDEX_W  (WBB_W),
      .SLOTS    (WDATA_SLOTS)
  ) u_wdata (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_alloc_valid   (wr_issue),
      .s_alloc_ready   (wdata_slot_ready),
      .s_alloc_bank    (wr_pick_bank),
      .s_alloc_entry   (wr_pick_entry),
      .m_wdat_req_valid(m_wdat_req_valid),
      .m_wdat_req_ready(m_wdat_req_ready),
      .m_wdat_req_entry(m_wdat_req_entry),
      .s_wdat_valid    (s_wdat_valid),
      .s_wdat_data     (s_wdat_data),
      .s_wdat_strb     (s_wdat_strb),
      .m_axi_wvalid    (wvalid_out),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast)
  );

  // ===========================================================================
  // ID fields
  // ===========================================================================

  wire [   BANK_W-1:0] rid_bank;
  wire [   BANK_W-1:0] bid_bank;
  wire [READ_ID_W-1:0] rid_index;
  wire [WRITE_ID_W-1:0] bid_index;
  wire [WRITE_ID_W-1:0] wr_issue_index;

  // Bank bits above the number of banks stay zero in ARID and AWID
  generate
    if (BANK_BITS == 0) begin : g_one_bank
      assign rd_pick_id_bank = {ID_BANK_W{1'b0}};
      assign wr_pick_id_bank = {ID_BANK_W{1'b0}};
      assign rid_bank        = 1'b0;
      assign bid_bank        = 1'b0;
      assign rid_index       = m_axi_rid[MSHR_BITS-1:0];
      assign bid_index       = m_axi_bid[WBB_BITS-1:0];
      assign wr_issue_index  = wr_issue_entry_reg[WBB_BITS-1:0];
    end else if (BANK_BITS < ID_BANK_W) begin : g_two_banks
      assign rd_pick_id_bank = {{(ID_BANK_W - BANK_BITS) {1'b0}}, rd_pick_bank};
      assign wr_pick_id_bank = {{(ID_BANK_W - BANK_BITS) {1'b0}}, wr_pick_bank};
      assign rid_bank        = m_axi_rid[`HW_L2_M_INDEX_W+:BANK_BITS];
      assign bid_bank        = m_axi_bid[`HW_L2_M_INDEX_W+:BANK_BITS];
      assign rid_index       = {rid_bank, m_axi_rid[MSHR_BITS-1:0]};
      assign bid_index       = {bid_bank, m_axi_bid[WBB_BITS-1:0]};
      assign wr_issue_index  = {wr_issue_bank_reg, wr_issue_entry_reg[WBB_BITS-1:0]};
    end else begin : g_four_banks
      assign rd_pick_id_bank = rd_pick_bank;
      assign wr_pick_id_bank = wr_pick_bank;
      assign rid_bank        = m_axi_rid[`HW_L2_M_INDEX_W+:BANK_BITS];
      assign bid_bank        = m_axi_bid[`HW_L2_M_INDEX_W+:BANK_BITS];
      assign rid_index       = {rid_bank, m_axi_rid[MSHR_BITS-1:0]};
      assign bid_index       = {bid_bank, m_axi_bid[WBB_BITS-1:0]};
      assign wr_issue_index  = {wr_issue_bank_reg, wr_issue_entry_reg[WBB_BITS-1:0]};
    end
  endgenerate

  // ===========================================================================
  // R routing
  // ===========================================================================

  wire                       r_beat;
  reg  [       READ_IDS-1:0] beat_index_reg;
  reg  [      NUM_BANKS-1:0] fill_valid_reg;
  reg  [         MSHR_W-1:0] fill_mshr_reg;
  reg                        fill_beat_reg;
  reg  [`HW_L2_M_DATA_W-1:0] fill_data_reg;
  reg  [                1:0] fill_resp_reg;

  assign r_beat = m_axi_rvalid && m_axi_rready;

  // Two beats per line, in order within one ID
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_index_reg <= {READ_IDS{1'b0}};
    end else if (r_beat) begin
      beat_index_reg[rid_index] <= !beat_index_reg[rid_index];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_reg <= {NUM_BANKS{1'b0}};
      fill_mshr_reg  <= {MSHR_W{1'b0}};
      fill_beat_reg  <= 1'b0;
      fill_resp_reg  <= RESP_OKAY;
    end else begin
      fill_valid_reg <= r_beat ? bank_onehot(rid_bank) : {NUM_BANKS{1'b0}};
      if (r_beat) begin
        fill_mshr_reg <= m_axi_rid[MSHR_W-1:0];
        fill_beat_reg <= beat_index_reg[rid_index];
        fill_resp_reg <= m_axi_rresp;
      end
    end
  end

  always @(posedge clk) begin
    if (r_beat) begin
      fill_data_reg <= m_axi_rdata;
    end
  end

  assign m_fill_valid = fill_valid_reg;
  assign m_fill_mshr  = fill_mshr_reg;
  assign m_fill_beat  = fill_beat_reg;
  assign m_fill_data  = fill_data_reg;
  assign m_fill_resp  = fill_resp_reg;

  // ===========================================================================
  // B routing and write error log
  // ===========================================================================

  wire                 b_response;
  reg  [NUM_BANKS-1:0] wr_done_valid_reg;
  reg  [    WBB_W-1:0] wr_done_entry_reg;
  reg  [          1:0] wr_done_resp_reg;
  reg                  werr_valid_reg;

  assign b_response = m_axi_bvalid && m_axi_bready;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_done_valid_reg <= {NUM_BANKS{1'b0}};
      wr_done_entry_reg <= {WBB_W{1'b0}};
      wr_done_resp_reg  <= RESP_OKAY;
      werr_valid_reg    <= 1'b0;
    end else begin
      wr_done_valid_reg <= b_response ? bank_onehot(bid_bank) : {NUM_BANKS{1'b0}};
      werr_valid_reg    <= b_response && (m_axi_bresp != RESP_OKAY);
      if (b_response) begin
        wr_done_entry_reg <= m_axi_bid[WBB_W-1:0];
        wr_done_resp_reg  <= m_axi_bresp;
      end
    end
  end

  // Line address of every outstanding AW, read back with its B. The line is
  // written from the AW register in the cycle of the issue event, which keeps
  // the pick mux off the RAM input. A B comes after the AW handshake, so it
  // always finds the line written.
  hw_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(WRITE_IDS)
  ) u_write_lines (
      .clk    (clk),
      .rd_en  (b_response),
      .rd_addr(bid_index),
      .rd_data(m_werr_line),
      .wr_en  (wr_issue_valid_reg),
      .wr_addr(wr_issue_index),
      .wr_data(awline_reg)
  );

  assign m_wr_done_valid = wr_done_valid_reg;
  assign m_wr_done_entry = wr_done_entry_reg;
  assign m_wr_done_resp  = wr_done_resp_reg;
  assign m_werr_valid    = werr_valid_reg;
  assign m_werr_resp     = wr_done_resp_reg;

  // ===========================================================================
  // Functions
  // ===========================================================================

  function [NUM_BANKS-1:0] bank_onehot;
    input [BANK_W-1:0] bank;
    integer i;
    begin
      bank_onehot = {NUM_BANKS{1'b0}};
      for (i = 0; i < NUM_BANKS; i = i + 1) begin
        if (bank == i[BANK_W-1:0]) begin
          bank_onehot[i] = 1'b1;
        end
      end
    end
  endfunction

endmodule
