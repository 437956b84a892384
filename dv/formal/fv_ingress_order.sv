// =============================================================================
// fv_ingress_order.sv : ingress per-ID order, no loss or duplicate
// =============================================================================

`include "hw_l2_defs.vh"

module fv_ingress_order #(
    parameter int NUM_BANKS      = 1,
    parameter int SETS_PER_BANK  = 4,
    parameter int NUM_PARTITIONS = 4,
    parameter int REQ_ENTRIES    = 8,
    parameter int ADDR_WIDTH     = 40,
    parameter int LINE_W         = ADDR_WIDTH - `HW_L2_OFFSET_W,
    parameter int SET_W          = $clog2(SETS_PER_BANK),
    parameter int TAG_W          = LINE_W - SET_W,
    parameter int ENTRY_W        = $clog2(REQ_ENTRIES),
    parameter int PART_W         = `HW_L2_PART_W,
    parameter int GROUP_W        = `HW_L2_GROUP_W,
    parameter int GROUPS         = `HW_L2_NUM_GROUPS,
    parameter int ID_W           = `HW_L2_S_ID_W,
    parameter int USER_W         = `HW_L2_S_USER_W,
    parameter int DATA_W         = `HW_L2_S_DATA_W,
    parameter int STRB_W         = `HW_L2_S_STRB_W,
    parameter int SEQ_W          = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_axi_awvalid,
    input logic [             ID_W-1:0] s_axi_awid,
    input logic [       ADDR_WIDTH-1:0] s_axi_awaddr,
    input logic [                  7:0] s_axi_awlen,
    input logic [                  2:0] s_axi_awsize,
    input logic [                  1:0] s_axi_awburst,
    input logic [           USER_W-1:0] s_axi_awuser,
    input logic                         s_axi_wvalid,
    input logic                         s_axi_wlast,
    input logic                         s_axi_bready,
    input logic                         s_axi_arvalid,
    input logic [             ID_W-1:0] s_axi_arid,
    input logic [       ADDR_WIDTH-1:0] s_axi_araddr,
    input logic [                  7:0] s_axi_arlen,
    input logic [                  2:0] s_axi_arsize,
    input logic [                  1:0] s_axi_arburst,
    input logic [           USER_W-1:0] s_axi_aruser,
    input logic                         s_axi_rready,
    input logic                         s_wdb_rd_en,
    input logic [          ENTRY_W-1:0] s_wdb_rd_entry,
    input logic [        NUM_BANKS-1:0] s_rsp_valid,
    input logic [NUM_BANKS*ENTRY_W-1:0] s_rsp_entry,
    input logic [                  1:0] rsp_resp_any,
    input logic [   NUM_PARTITIONS-1:0] cfg_latency_class,
    input logic [ 8*NUM_PARTITIONS-1:0] cfg_req_limit,
    input logic [                  7:0] cfg_req_reserve,
    input logic [    PART_W*GROUPS-1:0] cfg_group_partition,
    input logic [           GROUPS-1:0] cfg_group_enable,
    input logic [             ID_W-1:0] watch_id,
    input logic [            SEQ_W-1:0] watch_mark
);

  logic                      s_axi_awready;
  logic                      s_axi_wready;
  logic                      s_axi_bvalid;
  logic [          ID_W-1:0] s_axi_bid;
  logic [               1:0] s_axi_bresp;
  logic                      s_axi_arready;
  logic                      s_axi_rvalid;
  logic [          ID_W-1:0] s_axi_rid;
  logic [        DATA_W-1:0] s_axi_rdata;
  logic [               1:0] s_axi_rresp;
  logic                      s_axi_rlast;
  logic [NUM_PARTITIONS-1:0] s_axi_part_full;
  logic                      m_req_valid;
  logic [       ENTRY_W-1:0] m_req_entry;
  logic                      m_req_write;
  logic [        PART_W-1:0] m_req_partition;
  logic [          ID_W-1:0] m_req_id;
  logic [        LINE_W-1:0] m_req_line;
  logic                      m_req_bank;
  logic [         SET_W-1:0] m_req_set;
  logic [         TAG_W-1:0] m_req_tag;
  logic                      m_wdata_valid;
  logic [       ENTRY_W-1:0] m_wdata_entry;
  logic [        DATA_W-1:0] s_wdb_rd_data;
  logic [        STRB_W-1:0] s_wdb_rd_strb;
  logic [     NUM_BANKS-1:0] s_rsp_ready;
  logic [   NUM_BANKS*2-1:0] s_rsp_resp;
  logic [        DATA_W-1:0] s_rsp_data;
  logic                      m_done_valid;
  logic [       ENTRY_W-1:0] m_done_entry;
  logic                      m_act_valid;
  logic [        PART_W-1:0] m_act_partition;
  logic                      m_mon_valid;
  logic [       GROUP_W-1:0] m_mon_group;
  logic                      m_mon_bank;
  logic [         SET_W-1:0] m_mon_set;
  logic [         TAG_W-1:0] m_mon_tag;

  // Write data never steers the order, so it is tied to zero to keep the write
  // data buffer out of the proof
  hw_l2_ingress #(
      .NUM_BANKS     (NUM_BANKS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .REQ_ENTRIES   (REQ_ENTRIES),
      .ADDR_WIDTH    (ADDR_WIDTH)
  ) u_ingress (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axi_awvalid      (s_axi_awvalid),
      .s_axi_awready      (s_axi_awready),
      .s_axi_awid         (s_axi_awid),
      .s_axi_awaddr       (s_axi_awaddr),
      .s_axi_awlen        (s_axi_awlen),
      .s_axi_awsize       (s_axi_awsize),
      .s_axi_awburst      (s_axi_awburst),
      .s_axi_awlock       (1'b0),
      .s_axi_awcache      (4'd0),
      .s_axi_awprot       (3'd0),
      .s_axi_awqos        (4'd0),
      .s_axi_awuser       (s_axi_awuser),
      .s_axi_wvalid       (s_axi_wvalid),
      .s_axi_wready       (s_axi_wready),
      .s_axi_wdata        ('0),
      .s_axi_wstrb        ('0),
      .s_axi_wlast        (s_axi_wlast),
      .s_axi_bvalid       (s_axi_bvalid),
      .s_axi_bready       (s_axi_bready),
      .s_axi_bid          (s_axi_bid),
      .s_axi_bresp        (s_axi_bresp),
      .s_axi_arvalid      (s_axi_arvalid),
      .s_axi_arready      (s_axi_arready),
      .s_axi_arid         (s_axi_arid),
      .s_axi_araddr       (s_axi_araddr),
      .s_axi_arlen        (s_axi_arlen),
      .s_axi_arsize       (s_axi_arsize),
      .s_axi_arburst      (s_axi_arburst),
      .s_axi_arlock       (1'b0),
      .s_axi_arcache      (4'd0),
      .s_axi_arprot       (3'd0),
      .s_axi_arqos        (4'd0),
      .s_axi_aruser       (s_axi_aruser),
      .s_axi_rvalid       (s_axi_rvalid),
      .s_axi_rready       (s_axi_rready),
      .s_axi_rid          (s_axi_rid),
      .s_axi_rdata        (s_axi_rdata),
      .s_axi_rresp        (s_axi_rresp),
      .s_axi_rlast        (s_axi_rlast),
      .s_axi_part_full    (s_axi_part_full),
      .m_req_valid        (m_req_valid),
      .m_req_entry        (m_req_entry),
      .m_req_write        (m_req_write),
      .m_req_partition    (m_req_partition),
      .m_req_id           (m_req_id),
      .m_req_line         (m_req_line),
      .m_req_bank         (m_req_bank),
      .m_req_set          (m_req_set),
      .m_req_tag          (m_req_tag),
      .m_wdata_valid      (m_wdata_valid),
      .m_wdata_entry      (m_wdata_entry),
      .s_wdb_rd_en        (s_wdb_rd_en),
      .s_wdb_rd_entry     (s_wdb_rd_entry),
      .s_wdb_rd_data      (s_wdb_rd_data),
      .s_wdb_rd_strb      (s_wdb_rd_strb),
      .s_rsp_valid        (s_rsp_valid),
      .s_rsp_ready        (s_rsp_ready),
      .s_rsp_entry        (s_rsp_entry),
      .s_rsp_resp         (s_rsp_resp),
      .s_rsp_data         (s_rsp_data),
      .m_done_valid       (m_done_valid),
      .m_done_entry       (m_done_entry),
      .m_act_valid        (m_act_valid),
      .m_act_partition    (m_act_partition),
      .m_mon_valid        (m_mon_valid),
      .m_mon_group        (m_mon_group),
      .m_mon_bank         (m_mon_bank),
      .m_mon_set          (m_mon_set),
      .m_mon_tag          (m_mon_tag),
      .cfg_latency_class  (cfg_latency_class),
      .cfg_req_limit      (cfg_req_limit),
      .cfg_req_reserve    (cfg_req_reserve),
      .cfg_group_partition(cfg_group_partition),
      .cfg_group_enable   (cfg_group_enable)
  );

  // ===========================================================================
  // Reset and the watched ID
  // ===========================================================================
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  logic [ ID_W-1:0] watch_id_reg;
  logic [SEQ_W-1:0] watch_mark_reg;
  always_ff @(posedge clk) begin
    watch_id_reg   <= watch_id;
    watch_mark_reg <= watch_mark;
  end
  always_comb if (started) assume (watch_id == watch_id_reg && watch_mark == watch_mark_reg);

  // Requests of the watched ID pass the protocol checks, so every one of them
  // reaches the bank model and takes a sequence number there
  always_comb begin
    if (s_axi_arvalid && s_axi_arid == watch_id)
      assume (s_axi_arlen == 8'd0 && s_axi_arsize == `HW_L2_SIZE_LINE &&
              s_axi_arburst == `HW_L2_BURST_INCR &&
              s_axi_aruser[`HW_L2_USER_PART_LSB+:PART_W] < NUM_PARTITIONS);
    if (s_axi_awvalid && s_axi_awid == watch_id)
      assume (s_axi_awlen == 8'd0 && s_axi_awsize == `HW_L2_SIZE_LINE &&
              s_axi_awburst == `HW_L2_BURST_INCR &&
              s_axi_awuser[`HW_L2_USER_PART_LSB+:PART_W] < NUM_PARTITIONS);
  end

  // ===========================================================================
  // Bank model
  // ===========================================================================
  logic [REQ_ENTRIES-1:0] pending_reg;
  logic [REQ_ENTRIES-1:0] write_reg;
  logic [REQ_ENTRIES-1:0] wdata_reg;
  logic [REQ_ENTRIES-1:0] watched_reg;
  logic [      SEQ_W-1:0] seq_reg                                 [REQ_ENTRIES];
  logic [      SEQ_W-1:0] r_present_reg;
  logic [      SEQ_W-1:0] b_present_reg;

  wire                    take = s_rsp_valid[0] && s_rsp_ready[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_reg   <= '0;
      wdata_reg     <= '0;
      r_present_reg <= '0;
      b_present_reg <= '0;
    end else begin
      if (take) pending_reg[s_rsp_entry] <= 1'b0;
      if (m_wdata_valid) wdata_reg[m_wdata_entry] <= 1'b1;
      if (m_req_valid) begin
        pending_reg[m_req_entry] <= 1'b1;
        write_reg[m_req_entry]   <= m_req_write;
        wdata_reg[m_req_entry]   <= m_wdata_valid && m_wdata_entry == m_req_entry;
        watched_reg[m_req_entry] <= m_req_id == watch_id;
        seq_reg[m_req_entry]     <= m_req_write ? b_present_reg : r_present_reg;
        if (m_req_id == watch_id && m_req_write) b_present_reg <= b_present_reg + 1'b1;
        if (m_req_id == watch_id && !m_req_write) r_present_reg <= r_present_reg + 1'b1;
      end
    end
  end

  // A response is offered only for a presented entry, and a write only after
  // its data was reported
  always_comb
    if (s_rsp_valid[0])
      assume (pending_reg[s_rsp_entry] && (!write_reg[s_rsp_entry] || wdata_reg[s_rsp_entry]));

  // Watched reads carry their sequence number in the data. Watched writes
  // carry SLVERR for the marked sequence number only, so any swap of two
  // writes shows on B for some choice of the mark.
  always_comb begin
    s_rsp_data = '0;
    s_rsp_resp = rsp_resp_any;
    if (watched_reg[s_rsp_entry]) begin
      s_rsp_data[SEQ_W:0] = {1'b1, seq_reg[s_rsp_entry]};
      if (write_reg[s_rsp_entry])
        s_rsp_resp = (seq_reg[s_rsp_entry] == watch_mark) ? `HW_L2_RESP_SLVERR : `HW_L2_RESP_OKAY;
      else s_rsp_resp = `HW_L2_RESP_OKAY;
    end
  end

  // ===========================================================================
  // Upstream counts of the watched ID
  // ===========================================================================
  logic [SEQ_W-1:0] r_accept_reg;
  logic [SEQ_W-1:0] b_accept_reg;
  logic [SEQ_W-1:0] r_sent_reg;
  logic [SEQ_W-1:0] b_sent_reg;

  wire ar_watched = s_axi_arvalid && s_axi_arready && s_axi_arid == watch_id;
  wire aw_watched = s_axi_awvalid && s_axi_awready && s_axi_awid == watch_id;
  wire r_watched = s_axi_rvalid && s_axi_rready && s_axi_rlast && s_axi_rid == watch_id;
  wire b_watched = s_axi_bvalid && s_axi_bready && s_axi_bid == watch_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_accept_reg <= '0;
      b_accept_reg <= '0;
      r_sent_reg   <= '0;
      b_sent_reg   <= '0;
    end else begin
      if (ar_watched) r_accept_reg <= r_accept_reg + 1'b1;
      if (aw_watched) b_accept_reg <= b_accept_reg + 1'b1;
      if (r_watched) r_sent_reg <= r_sent_reg + 1'b1;
      if (b_watched) b_sent_reg <= b_sent_reg + 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      if (r_watched) begin
        a_r_outstanding : assert (r_accept_reg != r_sent_reg);
        a_r_in_order : assert (s_axi_rdata[SEQ_W:0] == {1'b1, r_sent_reg});
      end
      if (b_watched) begin
        a_b_outstanding : assert (b_accept_reg != b_sent_reg);
        a_b_in_order :
        assert (s_axi_bresp == ((b_sent_reg == watch_mark) ? `HW_L2_RESP_SLVERR : `HW_L2_RESP_OKAY));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_r_third : cover (r_watched && r_sent_reg == 2);
      c_b_marked : cover (b_watched && b_sent_reg == 2 && watch_mark == 2);
    end
  end

endmodule
