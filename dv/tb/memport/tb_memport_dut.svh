// =============================================================================
// tb_memport_dut.svh : memory port, DDR model and AXI checker
// =============================================================================

  logic [               MSHRS-1:0] s_rd_pending;
  logic [        MSHRS*PART_W-1:0] s_rd_partition;
  logic [        MSHRS*LINE_W-1:0] s_rd_line;
  wire                             m_rd_issue_valid;
  wire  [              BANK_W-1:0] m_rd_issue_bank;
  wire  [              MSHR_W-1:0] m_rd_issue_mshr;
  logic [             ENTRIES-1:0] s_wr_pending;
  logic [      ENTRIES*PART_W-1:0] s_wr_partition;
  logic [           ENTRIES*2-1:0] s_wr_charge;
  logic [      ENTRIES*LINE_W-1:0] s_wr_line;
  logic [             ENTRIES-1:0] s_wr_forced;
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

  wire                             axi_awvalid;
  wire                             axi_awready;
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
  wire                             axi_wready;
  wire  [              DATA_W-1:0] axi_wdata;
  wire  [              STRB_W-1:0] axi_wstrb;
  wire                             axi_wlast;
  wire                             axi_bvalid;
  wire                             axi_bready;
  wire  [                ID_W-1:0] axi_bid;
  wire  [                     1:0] axi_bresp;
  wire                             axi_arvalid;
  wire                             axi_arready;
  wire  [                ID_W-1:0] axi_arid;
  wire  [          ADDR_WIDTH-1:0] axi_araddr;
  wire  [                     7:0] axi_arlen;
  wire  [                     2:0] axi_arsize;
  wire  [                     1:0] axi_arburst;
  wire                             axi_arlock;
  wire  [                     3:0] axi_arcache;
  wire  [                     2:0] axi_arprot;
  wire  [                     3:0] axi_arqos;
  wire                             axi_rvalid;
  wire                             axi_rready;
  wire  [                ID_W-1:0] axi_rid;
  wire  [              DATA_W-1:0] axi_rdata;
  wire  [                     1:0] axi_rresp;
  wire                             axi_rlast;

  logic [    NUM_PARTITIONS*9-1:0] cfg_bw_min;
  logic [    NUM_PARTITIONS*9-1:0] cfg_bw_max;
  logic [                     7:0] cfg_burst;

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
      .m_axi_wready         (axi_wready),
      .m_axi_wdata          (axi_wdata),
      .m_axi_wstrb          (axi_wstrb),
      .m_axi_wlast          (axi_wlast),
      .m_axi_bvalid         (axi_bvalid),
      .m_axi_bready         (axi_bready),
      .m_axi_bid            (axi_bid),
      .m_axi_bresp          (axi_bresp),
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
      .m_axi_rdata          (axi_rdata),
      .m_axi_rresp          (axi_rresp)
  );

  hw_l2_ddr_model #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .ID_WIDTH  (ID_W),
      .DATA_WIDTH(DATA_W)
  ) u_ddr (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(axi_awvalid),
      .s_axi_awready(axi_awready),
      .s_axi_awid   (axi_awid),
      .s_axi_awaddr (axi_awaddr),
      .s_axi_awlen  (axi_awlen),
      .s_axi_awsize (axi_awsize),
      .s_axi_awburst(axi_awburst),
      .s_axi_wvalid (axi_wvalid),
      .s_axi_wready (axi_wready),
      .s_axi_wdata  (axi_wdata),
      .s_axi_wstrb  (axi_wstrb),
      .s_axi_wlast  (axi_wlast),
      .s_axi_bvalid (axi_bvalid),
      .s_axi_bready (axi_bready),
      .s_axi_bid    (axi_bid),
      .s_axi_bresp  (axi_bresp),
      .s_axi_arvalid(axi_arvalid),
      .s_axi_arready(axi_arready),
      .s_axi_arid   (axi_arid),
      .s_axi_araddr (axi_araddr),
      .s_axi_arlen  (axi_arlen),
      .s_axi_arsize (axi_arsize),
      .s_axi_arburst(axi_arburst),
      .s_axi_rvalid (axi_rvalid),
      .s_axi_rready (axi_rready),
      .s_axi_rid    (axi_rid),
      .s_axi_rdata  (axi_rdata),
      .s_axi_rresp  (axi_rresp),
      .s_axi_rlast  (axi_rlast)
  );

  hw_l2_axi_chk #(
      .ADDR_W    (ADDR_WIDTH),
      .DATA_W    (DATA_W),
      .ID_W      (ID_W),
      .USER_W    (1),
      .ID_ORDERED(1'b1)
  ) u_axi_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(axi_awvalid),
      .awready(axi_awready),
      .awid   (axi_awid),
      .awaddr (axi_awaddr),
      .awlen  (axi_awlen),
      .awsize (axi_awsize),
      .awburst(axi_awburst),
      .awlock (axi_awlock),
      .awuser (1'b0),
      .wvalid (axi_wvalid),
      .wready (axi_wready),
      .wdata  (axi_wdata),
      .wstrb  (axi_wstrb),
      .wlast  (axi_wlast),
      .bvalid (axi_bvalid),
      .bready (axi_bready),
      .bid    (axi_bid),
      .bresp  (axi_bresp),
      .arvalid(axi_arvalid),
      .arready(axi_arready),
      .arid   (axi_arid),
      .araddr (axi_araddr),
      .arlen  (axi_arlen),
      .arsize (axi_arsize),
      .arburst(axi_arburst),
      .arlock (axi_arlock),
      .aruser (1'b0),
      .rvalid (axi_rvalid),
      .rready (axi_rready),
      .rid    (axi_rid),
      .rdata  (axi_rdata),
      .rresp  (axi_rresp),
      .rlast  (axi_rlast)
  );
