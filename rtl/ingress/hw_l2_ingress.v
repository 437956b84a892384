// =============================================================================
// hw_l2_ingress.v : AXI4 slave, request table and response order
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_ingress #(
    parameter integer NUM_BANKS      = 4,
    parameter integer SETS_PER_BANK  = 1024,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer REQ_ENTRIES    = 128,
    parameter integer ADDR_WIDTH     = 40,
    // Derived widths
    parameter integer LINE_W         = ADDR_WIDTH - `HW_L2_OFFSET_W,
    parameter integer BANK_BITS      = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0,
    parameter integer BANK_W         = (NUM_BANKS > 1) ? BANK_BITS : 1,
    parameter integer SET_W          = $clog2(SETS_PER_BANK),
    parameter integer TAG_W          = LINE_W - BANK_BITS - SET_W,
    parameter integer ENTRY_W        = $clog2(REQ_ENTRIES),
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer GROUP_W        = `HW_L2_GROUP_W,
    parameter integer ID_W           = `HW_L2_S_ID_W,
    parameter integer USER_W         = `HW_L2_S_USER_W,
    parameter integer DATA_W         = `HW_L2_S_DATA_W,
    parameter integer STRB_W         = `HW_L2_S_STRB_W
) (
    input  wire                                clk,
    input  wire                                rst_n,
    // AXI4 slave: write address
    input  wire                                s_axi_awvalid,
    output wire                                s_axi_awready,
    input  wire [                    ID_W-1:0] s_axi_awid,
    // verilator lint_off UNUSEDSIGNAL
    // Address bits 5:0 select a byte within the line and are ignored
    input  wire [              ADDR_WIDTH-1:0] s_axi_awaddr,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [                         7:0] s_axi_awlen,
    input  wire [                         2:0] s_axi_awsize,
    input  wire [                         1:0] s_axi_awburst,
    // verilator lint_off UNUSEDSIGNAL
    // Exclusives are performed as normal accesses, and cache, protection and QoS
    // attributes are accepted and ignored
    input  wire                                s_axi_awlock,
    input  wire [                         3:0] s_axi_awcache,
    input  wire [                         2:0] s_axi_awprot,
    input  wire [                         3:0] s_axi_awqos,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [                  USER_W-1:0] s_axi_awuser,
    // AXI4 slave: write data
    input  wire                                s_axi_wvalid,
    output wire                                s_axi_wready,
    input  wire [                  DATA_W-1:0] s_axi_wdata,
    input  wire [                  STRB_W-1:0] s_axi_wstrb,
    // verilator lint_off UNUSEDSIGNAL
    // The beat count comes from AWLEN, so WLAST is not checked
    input  wire                                s_axi_wlast,
    // verilator lint_on UNUSEDSIGNAL
    // AXI4 slave: write response
    output wire                                s_axi_bvalid,
    input  wire                                s_axi_bready,
    output wire [                    ID_W-1:0] s_axi_bid,
    output wire [                         1:0] s_axi_bresp,
    // AXI4 slave: read address
    input  wire                                s_axi_arvalid,
    output wire                                s_axi_arready,
    input  wire [                    ID_W-1:0] s_axi_arid,
    // verilator lint_off UNUSEDSIGNAL
    // Address bits 5:0 are ignored, as on the write address channel
    input  wire [              ADDR_WIDTH-1:0] s_axi_araddr,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [                         7:0] s_axi_arlen,
    input  wire [                         2:0] s_axi_arsize,
    input  wire [                         1:0] s_axi_arburst,
    // verilator lint_off UNUSEDSIGNAL
    // Same attributes as on the write address channel
    input  wire                                s_axi_arlock,
    input  wire [                         3:0] s_axi_arcache,
    input  wire [                         2:0] s_axi_arprot,
    input  wire [                         3:0] s_axi_arqos,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [                  USER_W-1:0] s_axi_aruser,
    // AXI4 slave: read data
    output wire                                s_axi_rvalid,
    input  wire                                s_axi_rready,
    output wire [                    ID_W-1:0] s_axi_rid,
    output wire [                  DATA_W-1:0] s_axi_rdata,
    output wire [                         1:0] s_axi_rresp,
    output wire                                s_axi_rlast,
    // Request table flow control
    output wire [          NUM_PARTITIONS-1:0] s_axi_part_full,
    // Requests to admission
    output wire                                m_req_valid,
    output wire [                 ENTRY_W-1:0] m_req_entry,
    output wire                                m_req_write,
    output wire [                  PART_W-1:0] m_req_partition,
    output wire [                    ID_W-1:0] m_req_id,
    output wire [                  LINE_W-1:0] m_req_line,
    output wire [                  BANK_W-1:0] m_req_bank,
    output wire [                   SET_W-1:0] m_req_set,
    output wire [                   TAG_W-1:0] m_req_tag,
    output wire                                m_wdata_valid,
    output wire [                 ENTRY_W-1:0] m_wdata_entry,
    // Write data buffer read port
    input  wire                                s_wdb_rd_en,
    input  wire [                 ENTRY_W-1:0] s_wdb_rd_entry,
    output wire [                  DATA_W-1:0] s_wdb_rd_data,
    output wire [                  STRB_W-1:0] s_wdb_rd_strb,
    // Bank responses
    input  wire [               NUM_BANKS-1:0] s_rsp_valid,
    output wire [               NUM_BANKS-1:0] s_rsp_ready,
    input  wire [       NUM_BANKS*ENTRY_W-1:0] s_rsp_entry,
    input  wire [             NUM_BANKS*2-1:0] s_rsp_resp,
    input  wire [        NUM_BANKS*DATA_W-1:0] s_rsp_data,
    // Completions
    output wire                                m_done_valid,
    output wire [                 ENTRY_W-1:0] m_done_entry,
    // Monitor feed and activity
    output wire                                m_act_valid,
    output wire [                  PART_W-1:0] m_act_partition,
    output wire                                m_mon_valid,
    output wire [                 GROUP_W-1:0] m_mon_group,
    output wire [                  BANK_W-1:0] m_mon_bank,
    output wire [                   SET_W-1:0] m_mon_set,
    output wire [                   TAG_W-1:0] m_mon_tag,
    // Configuration
    input  wire [          NUM_PARTITIONS-1:0] cfg_latency_class,
    input  wire [        8*NUM_PARTITIONS-1:0] cfg_req_limit,
    input  wire [                         7:0] cfg_req_reserve,
    input  wire [PART_W*`HW_L2_NUM_GROUPS-1:0] cfg_group_partition,
    input  wire [       `HW_L2_NUM_GROUPS-1:0] cfg_group_enable
);

  localparam integer KEY_W = ENTRY_W + 1;
  localparam integer ROW_W = DATA_W + STRB_W;
  localparam [PART_W:0] PART_LIMIT = NUM_PARTITIONS[PART_W:0];

  // ---------------------------------------------------------------------------
  // Acceptance and AR/AW alternation
  // ---------------------------------------------------------------------------
  // One address channel has the turn and only its ready is raised, so
  // neither ready depends on a valid. After a handshake the turn passes to
  // the other channel if that one is valid, and without a handshake it moves
  // to the only valid channel. AR has the turn after reset.
  reg                ar_turn_reg;

  wire               alloc_ready;
  wire [ENTRY_W-1:0] alloc_entry;
  wire               ar_handshake;
  wire               aw_handshake;
  wire               accept;

  assign s_axi_arready = rst_n && alloc_ready && ar_turn_reg;
  assign s_axi_awready = rst_n && alloc_ready && !ar_turn_reg;
  assign ar_handshake  = s_axi_arvalid && s_axi_arready;
  assign aw_handshake  = s_axi_awvalid && s_axi_awready;
  assign accept        = ar_handshake || aw_handshake;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_turn_reg <= 1'b1;
    end else if (ar_handshake) begin
      ar_turn_reg <= !s_axi_awvalid;
    end else if (aw_handshake) begin
      ar_turn_reg <= s_axi_arvalid;
    end else if (s_axi_arvalid != s_axi_awvalid) begin
      ar_turn_reg <= s_axi_arvalid;
    end
  end

  // Accepted request
  wire [   ID_W-1:0] acc_id;
  wire [ LINE_W-1:0] acc_line;
  wire [        7:0] acc_len;
  wire [        2:0] acc_size;
  wire [        1:0] acc_burst;
  wire [ USER_W-1:0] acc_user;
  wire [ PART_W-1:0] acc_partition;
  wire [GROUP_W-1:0] acc_group;
  wire               acc_counted;
  wire               acc_error;
  wire               acc_monitored;
  wire [ BANK_W-1:0] acc_bank;
  wire [  SET_W-1:0] acc_set;
  wire [  TAG_W-1:0] acc_tag;

  assign acc_id = aw_handshake ? s_axi_awid : s_axi_arid;
  assign acc_line      = aw_handshake ? s_axi_awaddr[ADDR_WIDTH-1:`HW_L2_OFFSET_W] :
                                        s_axi_araddr[ADDR_WIDTH-1:`HW_L2_OFFSET_W];
  assign acc_len = aw_handshake ? s_axi_awlen : s_axi_arlen;
  assign acc_size = aw_handshake ? s_axi_awsize : s_axi_arsize;
  assign acc_burst = aw_handshake ? s_axi_awburst : s_axi_arburst;
  assign acc_user = aw_handshake ? s_axi_awuser : s_axi_aruser;
  assign acc_partition = acc_user[`HW_L2_USER_PART_LSB+:PART_W];
  assign acc_group = acc_user[`HW_L2_USER_GROUP_LSB+:GROUP_W];

  // Protocol checks
  assign acc_counted = {1'b0, acc_partition} < PART_LIMIT;
  assign acc_error     = (acc_len != 8'd0) || (acc_size != `HW_L2_SIZE_LINE) ||
      (acc_burst == `HW_L2_BURST_FIXED) || (acc_burst == `HW_L2_BURST_RESERVED) || !acc_counted;

  // Monitor group bound to the request's partition
  assign acc_monitored = cfg_group_enable[acc_group] &&
      (cfg_group_partition[acc_group*PART_W+:PART_W] == acc_partition);

  hw_l2_addr_map #(
      .NUM_BANKS    (NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .ADDR_WIDTH   (ADDR_WIDTH)
  ) u_addr_map (
      .line(acc_line),
      .bank(acc_bank),
      .set (acc_set),
      .tag (acc_tag)
  );

  // ---------------------------------------------------------------------------
  // Request to admission, activity and monitor feed
  // ---------------------------------------------------------------------------
  reg               req_valid_reg;
  reg [ENTRY_W-1:0] req_entry_reg;
  reg               req_write_reg;
  reg [ PART_W-1:0] req_partition_reg;
  reg [   ID_W-1:0] req_id_reg;
  reg [ LINE_W-1:0] req_line_reg;
  reg [ BANK_W-1:0] req_bank_reg;
  reg [  SET_W-1:0] req_set_reg;
  reg [  TAG_W-1:0] req_tag_reg;
  reg               mon_valid_reg;
  reg [GROUP_W-1:0] mon_group_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      mon_valid_reg <= 1'b0;
    end else begin
      req_valid_reg <= accept && !acc_error;
      mon_valid_reg <= accept && !acc_error && acc_monitored;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      req_entry_reg     <= alloc_entry;
      req_write_reg     <= aw_handshake;
      req_partition_reg <= acc_partition;
      req_id_reg        <= acc_id;
      req_line_reg      <= acc_line;
      req_bank_reg      <= acc_bank;
      req_set_reg       <= acc_set;
      req_tag_reg       <= acc_tag;
      mon_group_reg     <= acc_group;
    end
  end

  assign m_req_valid     = req_valid_reg;
  assign m_req_entry     = req_entry_reg;
  assign m_req_write     = req_write_reg;
  assign m_req_partition = req_partition_reg;
  assign m_req_id        = req_id_reg;
  assign m_req_line      = req_line_reg;
  assign m_req_bank      = req_bank_reg;
  assign m_req_set       = req_set_reg;
  assign m_req_tag       = req_tag_reg;

  assign m_act_valid     = req_valid_reg;
  assign m_act_partition = req_partition_reg;
  assign m_mon_valid     = mon_valid_reg;
  assign m_mon_group     = mon_group_reg;
  assign m_mon_bank      = req_bank_reg;
  assign m_mon_set       = req_set_reg;
  assign m_mon_tag       = req_tag_reg;

  // ---------------------------------------------------------------------------
  // Request table
  // ---------------------------------------------------------------------------
  wire [        REQ_ENTRIES-1:0] entry_write;
  wire [        REQ_ENTRIES-1:0] entry_error;
  wire [        REQ_ENTRIES-1:0] entry_head;
  wire [   REQ_ENTRIES*ID_W-1:0] entry_id;
  wire [      REQ_ENTRIES*8-1:0] entry_len;
  wire [      REQ_ENTRIES*2-1:0] entry_resp;
  wire [  REQ_ENTRIES*KEY_W-1:0] entry_key;
  wire [  REQ_ENTRIES*KEY_W-1:0] entry_key_next;
  wire [  REQ_ENTRIES*KEY_W-1:0] entry_order;
  wire [        REQ_ENTRIES-1:0] r_candidate;
  wire [        REQ_ENTRIES-1:0] b_candidate;
  wire [        REQ_ENTRIES-1:0] entry_waiting;
  wire [        REQ_ENTRIES-1:0] entry_succ_valid;
  wire [REQ_ENTRIES*ENTRY_W-1:0] entry_succ;
  wire [              ENTRY_W:0] free_count_next;
  wire                           r_free_counted;
  wire [             PART_W-1:0] r_free_partition;
  wire                           b_free_counted;
  wire [             PART_W-1:0] b_free_partition;

  wire                           take_valid;
  wire [            ENTRY_W-1:0] take_entry;
  wire [                    1:0] take_resp;
  wire                           take_sent;
  wire                           werr_valid;
  wire [            ENTRY_W-1:0] werr_entry;
  wire                           r_pick_valid;
  wire [            ENTRY_W-1:0] r_pick_entry;
  wire                           r_queue_valid;
  wire [            ENTRY_W-1:0] r_queue_entry;
  wire                           r_send_valid;
  wire [            ENTRY_W-1:0] r_send_entry;
  wire                           r_free_valid;
  wire [            ENTRY_W-1:0] r_free_entry;
  wire                           b_pick_valid;
  wire [            ENTRY_W-1:0] b_pick_entry;
  wire                           b_queue_valid;
  wire [            ENTRY_W-1:0] b_queue_entry;
  wire                           b_send_valid;
  wire [            ENTRY_W-1:0] b_send_entry;
  wire                           b_free_valid;
  wire [            ENTRY_W-1:0] b_free_entry;

  hw_l2_ingress_table #(
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .REQ_ENTRIES   (REQ_ENTRIES),
      .ENTRY_W       (ENTRY_W),
      .KEY_W         (KEY_W),
      .PART_W        (PART_W),
      .ID_W          (ID_W)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_ready      (alloc_ready),
      .alloc_entry      (alloc_entry),
      .alloc_valid      (accept),
      .alloc_write      (aw_handshake),
      .alloc_id         (acc_id),
      .alloc_partition  (acc_partition),
      .alloc_counted    (acc_counted),
      .alloc_len        (acc_len),
      .alloc_error      (acc_error),
      .cfg_latency_class(cfg_latency_class),
      .take_valid       (take_valid),
      .take_entry       (take_entry),
      .take_resp        (take_resp),
      .take_sent        (take_sent),
      .werr_valid       (werr_valid),
      .werr_entry       (werr_entry),
      .r_pick_valid     (r_pick_valid),
      .r_pick_entry     (r_pick_entry),
      .r_queue_valid    (r_queue_valid),
      .r_queue_entry    (r_queue_entry),
      .r_send_valid     (r_send_valid),
      .r_send_entry     (r_send_entry),
      .r_free_valid     (r_free_valid),
      .r_free_entry     (r_free_entry),
      .b_pick_valid     (b_pick_valid),
      .b_pick_entry     (b_pick_entry),
      .b_queue_valid    (b_queue_valid),
      .b_queue_entry    (b_queue_entry),
      .b_send_valid     (b_send_valid),
      .b_send_entry     (b_send_entry),
      .b_free_valid     (b_free_valid),
      .b_free_entry     (b_free_entry),
      .entry_write      (entry_write),
      .entry_error      (entry_error),
      .entry_head       (entry_head),
      .entry_id         (entry_id),
      .entry_len        (entry_len),
      .entry_resp       (entry_resp),
      .entry_key        (entry_key),
      .entry_key_next   (entry_key_next),
      .entry_order      (entry_order),
      .r_candidate      (r_candidate),
      .b_candidate      (b_candidate),
      .entry_waiting    (entry_waiting),
      .entry_succ_valid (entry_succ_valid),
      .entry_succ       (entry_succ),
      .free_count_next  (free_count_next),
      .r_free_counted   (r_free_counted),
      .r_free_partition (r_free_partition),
      .b_free_counted   (b_free_counted),
      .b_free_partition (b_free_partition)
  );

  // ---------------------------------------------------------------------------
  // Partition flow control
  // ---------------------------------------------------------------------------
  wire [NUM_PARTITIONS-1:0] part_full;

  hw_l2_ingress_quota #(
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .REQ_ENTRIES   (REQ_ENTRIES),
      .ENTRY_W       (ENTRY_W),
      .PART_W        (PART_W)
  ) u_quota (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_counted    (accept && acc_counted),
      .alloc_partition  (acc_partition),
      .r_free_counted   (r_free_counted),
      .r_free_partition (r_free_partition),
      .b_free_counted   (b_free_counted),
      .b_free_partition (b_free_partition),
      .free_count_next  (free_count_next),
      .cfg_latency_class(cfg_latency_class),
      .cfg_req_limit    (cfg_req_limit),
      .cfg_req_reserve  (cfg_req_reserve),
      .part_full        (part_full)
  );

  assign s_axi_part_full = rst_n ? part_full : {NUM_PARTITIONS{1'b0}};

  // ---------------------------------------------------------------------------
  // W channel: beats in AW order
  // ---------------------------------------------------------------------------
  wire               w_order_valid;
  wire [ENTRY_W-1:0] w_entry;
  // verilator lint_off UNUSEDSIGNAL
  // The FIFO has a slot for every entry, so its full flag and count are only
  // checked by assertions
  wire               w_order_ready;
  wire [  ENTRY_W:0] w_order_count;
  // verilator lint_on UNUSEDSIGNAL
  wire [        7:0] w_len;
  wire               w_error;
  wire               w_handshake;
  wire               w_last;
  wire               w_pop;
  reg  [        7:0] w_beat_reg;

  hw_fifo #(
      .WIDTH      (ENTRY_W),
      .DEPTH      (REQ_ENTRIES),
      .COUNT_WIDTH(ENTRY_W + 1)
  ) u_w_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_handshake),
      .s_ready(w_order_ready),
      .s_data (alloc_entry),
      .m_valid(w_order_valid),
      .m_ready(w_pop),
      .m_data (w_entry),
      .count  (w_order_count)
  );

  assign w_len        = entry_len[w_entry*8+:8];
  assign w_error      = entry_error[w_entry];
  assign s_axi_wready = rst_n && w_order_valid;
  assign w_handshake  = s_axi_wvalid && s_axi_wready;
  assign w_last       = (w_beat_reg == w_len);
  assign w_pop        = w_handshake && w_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_beat_reg <= 8'd0;
    end else if (w_pop) begin
      w_beat_reg <= 8'd0;
    end else if (w_handshake) begin
      w_beat_reg <= w_beat_reg + 8'd1;
    end
  end

  assign werr_valid = w_pop && w_error;
  assign werr_entry = w_entry;

  // Write data buffer
  wire               wdb_wr_en;
  wire [  ROW_W-1:0] wdb_rd_row;
  reg                wdata_valid_reg;
  reg  [ENTRY_W-1:0] wdata_entry_reg;

  assign wdb_wr_en = w_handshake && !w_error;

  hw_ram_1r1w #(
      .WIDTH     (ROW_W),
      .DEPTH     (REQ_ENTRIES),
      .ADDR_WIDTH(ENTRY_W)
  ) u_wdb (
      .clk    (clk),
      .rd_en  (s_wdb_rd_en),
      .rd_addr(s_wdb_rd_entry),
      .rd_data(wdb_rd_row),
      .wr_en  (wdb_wr_en),
      .wr_addr(w_entry),
      .wr_data({s_axi_wstrb, s_axi_wdata})
  );

  assign s_wdb_rd_data = wdb_rd_row[DATA_W-1:0];
  assign s_wdb_rd_strb = wdb_rd_row[ROW_W-1:DATA_W];

  // The beat is reported once it can be read back
  always @(posedge clk) begin
    if (!rst_n) begin
      wdata_valid_reg <= 1'b0;
    end else begin
      wdata_valid_reg <= wdb_wr_en;
    end
  end

  always @(posedge clk) begin
    wdata_entry_reg <= w_entry;
  end

  assign m_wdata_valid = wdata_valid_reg;
  assign m_wdata_entry = wdata_entry_reg;

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  hw_l2_ingress_resp #(
      .NUM_BANKS  (NUM_BANKS),
      .REQ_ENTRIES(REQ_ENTRIES),
      .BANK_W     (BANK_W),
      .ENTRY_W    (ENTRY_W),
      .KEY_W      (KEY_W),
      .ID_W       (ID_W),
      .DATA_W     (DATA_W)
  ) u_resp (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_rsp_valid     (s_rsp_valid),
      .s_rsp_ready     (s_rsp_ready),
      .s_rsp_entry     (s_rsp_entry),
      .s_rsp_resp      (s_rsp_resp),
      .s_rsp_data      (s_rsp_data),
      .m_done_valid    (m_done_valid),
      .m_done_entry    (m_done_entry),
      .entry_write     (entry_write),
      .entry_error     (entry_error),
      .entry_head      (entry_head),
      .entry_id        (entry_id),
      .entry_len       (entry_len),
      .entry_resp      (entry_resp),
      .entry_key       (entry_key),
      .entry_key_next  (entry_key_next),
      .entry_order     (entry_order),
      .r_candidate     (r_candidate),
      .b_candidate     (b_candidate),
      .entry_waiting   (entry_waiting),
      .entry_succ_valid(entry_succ_valid),
      .entry_succ      (entry_succ),
      .take_valid      (take_valid),
      .take_entry      (take_entry),
      .take_resp       (take_resp),
      .take_sent       (take_sent),
      .r_pick_valid    (r_pick_valid),
      .r_pick_entry    (r_pick_entry),
      .r_queue_valid   (r_queue_valid),
      .r_queue_entry   (r_queue_entry),
      .r_send_valid    (r_send_valid),
      .r_send_entry    (r_send_entry),
      .r_free_valid    (r_free_valid),
      .r_free_entry    (r_free_entry),
      .b_pick_valid    (b_pick_valid),
      .b_pick_entry    (b_pick_entry),
      .b_queue_valid   (b_queue_valid),
      .b_queue_entry   (b_queue_entry),
      .b_send_valid    (b_send_valid),
      .b_send_entry    (b_send_entry),
      .b_free_valid    (b_free_valid),
      .b_free_entry    (b_free_entry),
      .s_axi_rvalid    (s_axi_rvalid),
      .s_axi_rready    (s_axi_rready),
      .s_axi_rid       (s_axi_rid),
      .s_axi_rdata     (s_axi_rdata),
      .s_axi_rresp     (s_axi_rresp),
      .s_axi_rlast     (s_axi_rlast),
      .s_axi_bvalid    (s_axi_bvalid),
      .s_axi_bready    (s_axi_bready),
      .s_axi_bid       (s_axi_bid),
      .s_axi_bresp     (s_axi_bresp)
  );

endmodule
