// =============================================================================
// tb_top.sv : top-level testbench of the L2 cache
// =============================================================================


module tb_top
  import hw_l2_traffic_pkg::*;
  import hw_l2_ddr_pkg::*;
  import hw_l2_ref_pkg::*;
  import hw_l2_bank_chk_pkg::*;
#(
    parameter int NUM_BANKS      = 4,
    parameter int NUM_WAYS       = 16,
    parameter int SETS_PER_BANK  = 64,
    parameter int NUM_PARTITIONS = 64,
    parameter int SAMPLED_SETS   = 16,
    parameter int MSHRS_PER_BANK = 16,
    parameter int MSHR_TARGETS   = 4,
    parameter int WBB_ENTRIES    = 16,
    parameter int REQ_ENTRIES    = 128,
    parameter int ADDR_WIDTH     = 40,
    parameter int EPOCH_CYCLES   = 4096
);

  localparam int CLOCK_PERIOD = 10;
  localparam int NUM_CORES = 8;
  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int SET_BITS = $clog2(SETS_PER_BANK);
  localparam int LINE_W = ADDR_WIDTH - 6;
  localparam int TAG_BITS = LINE_W - BANK_BITS - SET_BITS;
  localparam logic [NUM_WAYS-1:0] ALL_WAYS = '1;
  // Cycles from reset to INIT_DONE, with two for the register read
  localparam longint INIT_BOUND = longint'(SETS_PER_BANK) + 4 * longint'(SAMPLED_SETS) + 18;

  // Register offsets
  localparam logic [15:0] REG_STATUS = 16'h0020;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] REG_ECC_ERR_ADDR_L = 16'h0080;
  localparam logic [15:0] REG_ECC_ERR_ADDR_H = 16'h0084;
  localparam logic [15:0] REG_ECC_ERR_LOC = 16'h0088;
  localparam logic [15:0] REG_ECC_ERR_COUNT = 16'h008C;
  localparam logic [15:0] REG_ECC_CORR_COUNT = 16'h0090;
  localparam logic [15:0] REG_MEM_WERR_ADDR_L = 16'h00A0;
  localparam logic [15:0] REG_MEM_WERR_ADDR_H = 16'h00A4;
  localparam logic [15:0] REG_MEM_WERR_RESP = 16'h00A8;
  localparam logic [15:0] REG_MEM_WERR_COUNT = 16'h00AC;
  localparam logic [15:0] REG_MASK_COMMIT = 16'h0110;
  localparam logic [15:0] REG_PART_BASE = 16'h1000;
  localparam logic [15:0] REG_PART_STRIDE = 16'h0020;
  localparam logic [15:0] PART_MASK = 16'h0000;
  localparam logic [15:0] PART_SHADOW = 16'h0004;
  localparam logic [15:0] PART_CTRL = 16'h0008;
  localparam logic [15:0] PART_MSHR = 16'h000C;
  localparam logic [15:0] PART_REQ_LIMIT = 16'h0010;
  localparam int STATUS_MAINT_DONE = 0;
  localparam int STATUS_UNCORR_ERR = 1;
  localparam int STATUS_INIT_DONE = 8;

  // ===========================================================================
  // Clock, reset and ports
  // ===========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  logic                      s_axi_awvalid;
  logic                      s_axi_awready;
  logic [               7:0] s_axi_awid;
  logic [    ADDR_WIDTH-1:0] s_axi_awaddr;
  logic [               7:0] s_axi_awlen;
  logic [               2:0] s_axi_awsize;
  logic [               1:0] s_axi_awburst;
  logic                      s_axi_awlock;
  logic [               3:0] s_axi_awcache;
  logic [               2:0] s_axi_awprot;
  logic [               3:0] s_axi_awqos;
  logic [               7:0] s_axi_awuser;
  logic                      s_axi_wvalid;
  logic                      s_axi_wready;
  logic [             511:0] s_axi_wdata;
  logic [              63:0] s_axi_wstrb;
  logic                      s_axi_wlast;
  logic                      s_axi_bvalid;
  logic                      s_axi_bready;
  logic [               7:0] s_axi_bid;
  logic [               1:0] s_axi_bresp;
  logic                      s_axi_arvalid;
  logic                      s_axi_arready;
  logic [               7:0] s_axi_arid;
  logic [    ADDR_WIDTH-1:0] s_axi_araddr;
  logic [               7:0] s_axi_arlen;
  logic [               2:0] s_axi_arsize;
  logic [               1:0] s_axi_arburst;
  logic                      s_axi_arlock;
  logic [               3:0] s_axi_arcache;
  logic [               2:0] s_axi_arprot;
  logic [               3:0] s_axi_arqos;
  logic [               7:0] s_axi_aruser;
  logic                      s_axi_rvalid;
  logic                      s_axi_rready;
  logic [               7:0] s_axi_rid;
  logic [             511:0] s_axi_rdata;
  logic [               1:0] s_axi_rresp;
  logic                      s_axi_rlast;
  logic [NUM_PARTITIONS-1:0] s_axi_part_full;

  logic                      m_axi_awvalid;
  logic                      m_axi_awready;
  logic [               5:0] m_axi_awid;
  logic [    ADDR_WIDTH-1:0] m_axi_awaddr;
  logic [               7:0] m_axi_awlen;
  logic [               2:0] m_axi_awsize;
  logic [               1:0] m_axi_awburst;
  logic                      m_axi_awlock;
  logic [               3:0] m_axi_awcache;
  logic [               2:0] m_axi_awprot;
  logic [               3:0] m_axi_awqos;
  logic                      m_axi_wvalid;
  logic                      m_axi_wready;
  logic [             255:0] m_axi_wdata;
  logic [              31:0] m_axi_wstrb;
  logic                      m_axi_wlast;
  logic                      m_axi_bvalid;
  logic                      m_axi_bready;
  logic [               5:0] m_axi_bid;
  logic [               1:0] m_axi_bresp;
  logic                      m_axi_arvalid;
  logic                      m_axi_arready;
  logic [               5:0] m_axi_arid;
  logic [    ADDR_WIDTH-1:0] m_axi_araddr;
  logic [               7:0] m_axi_arlen;
  logic [               2:0] m_axi_arsize;
  logic [               1:0] m_axi_arburst;
  logic                      m_axi_arlock;
  logic [               3:0] m_axi_arcache;
  logic [               2:0] m_axi_arprot;
  logic [               3:0] m_axi_arqos;
  logic                      m_axi_rvalid;
  logic                      m_axi_rready;
  logic [               5:0] m_axi_rid;
  logic [             255:0] m_axi_rdata;
  logic [               1:0] m_axi_rresp;
  logic                      m_axi_rlast;

  logic                      s_apb_psel;
  logic                      s_apb_penable;
  logic                      s_apb_pwrite;
  logic [              15:0] s_apb_paddr;
  logic [              31:0] s_apb_pwdata;
  logic [              31:0] s_apb_prdata;
  logic                      s_apb_pready;
  logic                      s_apb_pslverr;
  logic                      irq;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  hw_l2_top #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_WAYS      (NUM_WAYS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .SAMPLED_SETS  (SAMPLED_SETS),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .MSHR_TARGETS  (MSHR_TARGETS),
      .WBB_ENTRIES   (WBB_ENTRIES),
      .REQ_ENTRIES   (REQ_ENTRIES),
      .ADDR_WIDTH    (ADDR_WIDTH),
      .EPOCH_CYCLES  (EPOCH_CYCLES)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awlock   (s_axi_awlock),
      .s_axi_awcache  (s_axi_awcache),
      .s_axi_awprot   (s_axi_awprot),
      .s_axi_awqos    (s_axi_awqos),
      .s_axi_awuser   (s_axi_awuser),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_arlock   (s_axi_arlock),
      .s_axi_arcache  (s_axi_arcache),
      .s_axi_arprot   (s_axi_arprot),
      .s_axi_arqos    (s_axi_arqos),
      .s_axi_aruser   (s_axi_aruser),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_part_full(s_axi_part_full),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awqos    (m_axi_awqos),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arqos    (m_axi_arqos),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_pslverr  (s_apb_pslverr),
      .irq            (irq)
  );

  // ===========================================================================
  // Coherence unit, DDR controller and APB host
  // ===========================================================================
  hw_l2_cu_model #(
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .ADDR_W        (ADDR_WIDTH),
      .ID_W          (8),
      .USER_W        (8),
      .DATA_W        (512)
  ) u_cu (
      .clk      (clk),
      .rst_n    (rst_n),
      .awvalid  (s_axi_awvalid),
      .awready  (s_axi_awready),
      .awid     (s_axi_awid),
      .awaddr   (s_axi_awaddr),
      .awlen    (s_axi_awlen),
      .awsize   (s_axi_awsize),
      .awburst  (s_axi_awburst),
      .awlock   (s_axi_awlock),
      .awcache  (s_axi_awcache),
      .awprot   (s_axi_awprot),
      .awqos    (s_axi_awqos),
      .awuser   (s_axi_awuser),
      .wvalid   (s_axi_wvalid),
      .wready   (s_axi_wready),
      .wdata    (s_axi_wdata),
      .wstrb    (s_axi_wstrb),
      .wlast    (s_axi_wlast),
      .bvalid   (s_axi_bvalid),
      .bready   (s_axi_bready),
      .bid      (s_axi_bid),
      .bresp    (s_axi_bresp),
      .arvalid  (s_axi_arvalid),
      .arready  (s_axi_arready),
      .arid     (s_axi_arid),
      .araddr   (s_axi_araddr),
      .arlen    (s_axi_arlen),
      .arsize   (s_axi_arsize),
      .arburst  (s_axi_arburst),
      .arlock   (s_axi_arlock),
      .arcache  (s_axi_arcache),
      .arprot   (s_axi_arprot),
      .arqos    (s_axi_arqos),
      .aruser   (s_axi_aruser),
      .rvalid   (s_axi_rvalid),
      .rready   (s_axi_rready),
      .rid      (s_axi_rid),
      .rdata    (s_axi_rdata),
      .rresp    (s_axi_rresp),
      .rlast    (s_axi_rlast),
      .part_full(s_axi_part_full)
  );

  hw_l2_ddr_model #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .ID_WIDTH  (6),
      .DATA_WIDTH(256)
  ) u_ddr (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(m_axi_awvalid),
      .s_axi_awready(m_axi_awready),
      .s_axi_awid   (m_axi_awid),
      .s_axi_awaddr (m_axi_awaddr),
      .s_axi_awlen  (m_axi_awlen),
      .s_axi_awsize (m_axi_awsize),
      .s_axi_awburst(m_axi_awburst),
      .s_axi_wvalid (m_axi_wvalid),
      .s_axi_wready (m_axi_wready),
      .s_axi_wdata  (m_axi_wdata),
      .s_axi_wstrb  (m_axi_wstrb),
      .s_axi_wlast  (m_axi_wlast),
      .s_axi_bvalid (m_axi_bvalid),
      .s_axi_bready (m_axi_bready),
      .s_axi_bid    (m_axi_bid),
      .s_axi_bresp  (m_axi_bresp),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_arid   (m_axi_arid),
      .s_axi_araddr (m_axi_araddr),
      .s_axi_arlen  (m_axi_arlen),
      .s_axi_arsize (m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_rvalid (m_axi_rvalid),
      .s_axi_rready (m_axi_rready),
      .s_axi_rid    (m_axi_rid),
      .s_axi_rdata  (m_axi_rdata),
      .s_axi_rresp  (m_axi_rresp),
      .s_axi_rlast  (m_axi_rlast)
  );

  // The host drives the APB bus except in the first-access test, which needs
  // an access phase in the first cycle after reset
  logic        host_psel;
  logic        host_penable;
  logic        host_pwrite;
  logic [15:0] host_paddr;
  logic [31:0] host_pwdata;
  logic        direct_apb;
  logic        direct_psel;
  logic        direct_penable;
  logic        direct_pwrite;
  logic [15:0] direct_paddr;
  logic [31:0] direct_pwdata;

  initial begin
    direct_apb     = 1'b0;
    direct_psel    = 1'b0;
    direct_penable = 1'b0;
    direct_pwrite  = 1'b0;
    direct_paddr   = '0;
    direct_pwdata  = '0;
  end

  assign s_apb_psel    = direct_apb ? direct_psel : host_psel;
  assign s_apb_penable = direct_apb ? direct_penable : host_penable;
  assign s_apb_pwrite  = direct_apb ? direct_pwrite : host_pwrite;
  assign s_apb_paddr   = direct_apb ? direct_paddr : host_paddr;
  assign s_apb_pwdata  = direct_apb ? direct_pwdata : host_pwdata;

  hw_l2_apb_host #(
      .ADDR_W(16),
      .DATA_W(32)
  ) u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (host_psel),
      .penable(host_penable),
      .pwrite (host_pwrite),
      .paddr  (host_paddr),
      .pwdata (host_pwdata),
      .prdata (s_apb_prdata),
      .pready (s_apb_pready),
      .pslverr(s_apb_pslverr)
  );

  // ===========================================================================
  // Scoreboard and protocol checkers
  // ===========================================================================
  hw_l2_scoreboard #(
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .NUM_WAYS      (NUM_WAYS),
      .ADDR_WIDTH    (ADDR_WIDTH)
  ) u_sb (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awuser (s_axi_awuser),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_aruser (s_axi_aruser),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // Slave port: per-ID order of R and B
  hw_l2_axi_chk #(
      .ADDR_W    (ADDR_WIDTH),
      .DATA_W    (512),
      .ID_W      (8),
      .USER_W    (8),
      .ID_ORDERED(1'b1)
  ) u_slave_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axi_awvalid),
      .awready(s_axi_awready),
      .awid   (s_axi_awid),
      .awaddr (s_axi_awaddr),
      .awlen  (s_axi_awlen),
      .awsize (s_axi_awsize),
      .awburst(s_axi_awburst),
      .awlock (s_axi_awlock),
      .awuser (s_axi_awuser),
      .wvalid (s_axi_wvalid),
      .wready (s_axi_wready),
      .wdata  (s_axi_wdata),
      .wstrb  (s_axi_wstrb),
      .wlast  (s_axi_wlast),
      .bvalid (s_axi_bvalid),
      .bready (s_axi_bready),
      .bid    (s_axi_bid),
      .bresp  (s_axi_bresp),
      .arvalid(s_axi_arvalid),
      .arready(s_axi_arready),
      .arid   (s_axi_arid),
      .araddr (s_axi_araddr),
      .arlen  (s_axi_arlen),
      .arsize (s_axi_arsize),
      .arburst(s_axi_arburst),
      .arlock (s_axi_arlock),
      .aruser (s_axi_aruser),
      .rvalid (s_axi_rvalid),
      .rready (s_axi_rready),
      .rid    (s_axi_rid),
      .rdata  (s_axi_rdata),
      .rresp  (s_axi_rresp),
      .rlast  (s_axi_rlast)
  );

  // Master port: one request per ID outstanding, so ID order holds too
  hw_l2_axi_chk #(
      .ADDR_W    (ADDR_WIDTH),
      .DATA_W    (256),
      .ID_W      (6),
      .USER_W    (1),
      .ID_ORDERED(1'b1)
  ) u_master_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock (m_axi_awlock),
      .awuser (1'b0),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock (m_axi_arlock),
      .aruser (1'b0),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  hw_l2_apb_chk #(
      .ADDR_W(16),
      .DATA_W(32)
  ) u_apb_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (s_apb_psel),
      .penable(s_apb_penable),
      .pwrite (s_apb_pwrite),
      .paddr  (s_apb_paddr),
      .pwdata (s_apb_pwdata),
      .prdata (s_apb_prdata),
      .pready (s_apb_pready),
      .pslverr(s_apb_pslverr)
  );

  // ===========================================================================
  // Result counting
  // ===========================================================================
  int unsigned checks_passed;
  int unsigned checks_failed;
  longint      cycle;
  string       test_name;

  function automatic void fail(input string message);
    /*verilator no_inline_task*/
    checks_failed++;
    $error("tb_top: cycle %0d: %s", cycle, message);
    if (checks_failed >= 200) $fatal(1, "tb_top: too many failures");
  endfunction

  function automatic void check(input bit condition, input string message);
    /*verilator no_inline_task*/
    if (condition) checks_passed++;
    else fail(message);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Reference address map (section on the address map of the specification)
  // ===========================================================================
  function automatic int bank_of(input logic [63:0] addr);
    /*verilator no_inline_task*/
    int bank;
    bank = 0;
    if (BANK_BITS == 0) return 0;
    for (int j = 0; j < BANK_BITS; j++) begin
      bit value;
      value = 0;
      for (int i = 0; 6 + j + BANK_BITS * i <= 5 + BANK_BITS + SET_BITS; i++)
      value ^= addr[6+j+BANK_BITS*i];
      bank |= int'(value) << j;
    end
    return bank;
  endfunction

  function automatic int set_of(input logic [63:0] addr);
    /*verilator no_inline_task*/
    return int'((addr >> (6 + BANK_BITS)) & ((64'd1 << SET_BITS) - 1));
  endfunction

  function automatic logic [63:0] tag_of(input logic [63:0] addr);
    /*verilator no_inline_task*/
    return (addr & ((64'd1 << ADDR_WIDTH) - 1)) >> (6 + BANK_BITS + SET_BITS);
  endfunction

  // Byte address of the line with the given bank, set and tag
  function automatic logic [63:0] line_addr(input int bank, input int set, input logic [63:0] tag);
    /*verilator no_inline_task*/
    logic [63:0] field;
    field = 0;
    bank  = bank % NUM_BANKS;
    set   = set % SETS_PER_BANK;
    for (int j = 0; j < BANK_BITS; j++) begin
      bit value;
      value = bank[j];
      for (int m = 0; m < SET_BITS; m++) if (m % BANK_BITS == j) value ^= set[m];
      field[j] = value;
    end
    return (((tag << SET_BITS) | 64'(set)) << (BANK_BITS + 6)) | (field << 6);
  endfunction

  // Tags of partition p's private lines
  function automatic logic [63:0] part_tag(input int partition, input int index);
    /*verilator no_inline_task*/
    return (64'(partition) << 12) | 64'(index & 12'hFFF);
  endfunction

  function automatic logic [63:0] line_of(input logic [63:0] addr);
    /*verilator no_inline_task*/
    return addr >> 6;
  endfunction

  // ===========================================================================
  // Memory side monitor
  // ===========================================================================
  // Counts memory reads and writes per line, checks the fixed fields, the
  // ordering rules of the master port and the miss slots per partition
  int unsigned            mem_reads       [logic [63:0]];
  int unsigned            mem_writes      [logic [63:0]];
  logic            [63:0] mem_last_strobes[logic [63:0]];
  int unsigned            mem_strobed     [logic [63:0]];
  int unsigned            write_out       [logic [63:0]];
  logic            [63:0] ar_id_line      [64];
  bit                     ar_id_busy      [64];
  int unsigned            ar_id_beats     [64];
  logic            [63:0] aw_id_line      [64];
  bit                     aw_id_busy      [64];
  logic            [63:0] aw_line_queue   [ $];
  logic            [63:0] w_strobe_queue  [ $];
  logic            [63:0] w_strobes_now;
  int unsigned            w_beat_now;
  int                     ar_id_part      [64];
  int unsigned            reads_out       [ 4]           [64];
  int unsigned            total_reads;
  int unsigned            total_writes;
  longint unsigned        r_beats;
  longint unsigned        w_beats;

  // Partition of each line's last upstream request
  int                     line_part       [logic [63:0]];
  bit                     quota_check;
  int unsigned            quota_limit     [64];
  logic            [63:0] written_lines   [logic [63:0]];

  function automatic void clear_memory_side();
    /*verilator no_inline_task*/
    // Writes abandoned by a reset never get their W beats
    foreach (aw_line_queue[i])
    mem_strobed[aw_line_queue[i]] = mem_strobed.exists(aw_line_queue[i]) ?
        mem_strobed[aw_line_queue[i]] + 1 : 1;
    write_out.delete();
    aw_line_queue.delete();
    w_strobe_queue.delete();
    w_strobes_now = '0;
    w_beat_now = 0;
    foreach (ar_id_busy[i]) begin
      ar_id_busy[i]  = 0;
      aw_id_busy[i]  = 0;
      ar_id_beats[i] = 0;
    end
    foreach (reads_out[b, p]) reads_out[b][p] = 0;
  endfunction

  initial begin
    clear_memory_side();
    quota_check = 1'b1;
    foreach (quota_limit[p]) quota_limit[p] = MSHRS_PER_BANK;
    total_reads = 0;
    total_writes = 0;
    r_beats = 0;
    w_beats = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_memory_side();
    end else begin
      // Upstream requests name the partition of their line
      if (s_axi_arvalid && s_axi_arready)
        line_part[line_of(64'(s_axi_araddr))] = int'(s_axi_aruser[5:0]);
      if (s_axi_awvalid && s_axi_awready) begin
        line_part[line_of(64'(s_axi_awaddr))] = int'(s_axi_awuser[5:0]);
        if (s_axi_awlen == 0 && s_axi_awsize == 3'd6 && s_axi_awburst inside {2'b01, 2'b10} &&
            int'(s_axi_awuser[5:0]) < NUM_PARTITIONS)
          written_lines[line_of(64'(s_axi_awaddr))] = 64'(s_axi_awaddr);
      end

      // Memory reads
      if (m_axi_arvalid && m_axi_arready) begin
        logic [63:0] line;
        int part;
        int bank;
        line = line_of(64'(m_axi_araddr));
        total_reads++;
        mem_reads[line] = mem_reads.exists(line) ? mem_reads[line] + 1 : 1;
        if (m_axi_araddr[5:0] != 0 || m_axi_arlen != 8'd1 || m_axi_arsize != 3'd5 ||
            m_axi_arburst != 2'b01 || m_axi_arcache != 4'b0011 || m_axi_arprot != 0 ||
            m_axi_arlock != 0 || m_axi_arqos != 0)
          fail($sformatf("memory AR of line %h with wrong fixed fields", line));
        if (write_out.exists(line) && write_out[line] != 0)
          fail($sformatf("memory read of line %h while a write of it is outstanding", line));
        if (ar_id_busy[m_axi_arid])
          fail($sformatf("memory ARID %0h reused while outstanding", m_axi_arid));
        if (NUM_BANKS < 4 && int'(m_axi_arid[5:4]) >= NUM_BANKS)
          fail($sformatf("memory ARID %0h names bank %0d", m_axi_arid, m_axi_arid[5:4]));
        ar_id_busy[m_axi_arid] = 1;
        ar_id_beats[m_axi_arid] = 0;
        ar_id_line[m_axi_arid] = line;
        part = line_part.exists(line) ? line_part[line] : -1;
        bank = int'(m_axi_arid[5:4]);
        ar_id_part[m_axi_arid] = part;
        if (part >= 0) begin
          reads_out[bank][part]++;
          if (quota_check && reads_out[bank][part] > quota_limit[part])
            fail($sformatf(
                 "partition %0d has %0d memory reads outstanding in bank %0d, maximum %0d",
                 part,
                 reads_out[bank][part],
                 bank,
                 quota_limit[part]
                 ));
        end
      end

      // Memory writes, W beats paired in AW order
      if (m_axi_awvalid && m_axi_awready) begin
        logic [63:0] line;
        line = line_of(64'(m_axi_awaddr));
        total_writes++;
        mem_writes[line] = mem_writes.exists(line) ? mem_writes[line] + 1 : 1;
        if (m_axi_awaddr[5:0] != 0 || m_axi_awlen != 8'd1 || m_axi_awsize != 3'd5 ||
            m_axi_awburst != 2'b01 || m_axi_awcache != 4'b0011 || m_axi_awprot != 0 ||
            m_axi_awlock != 0 || m_axi_awqos != 0)
          fail($sformatf("memory AW of line %h with wrong fixed fields", line));
        if (write_out.exists(line) && write_out[line] != 0)
          fail($sformatf("two memory writes of line %h outstanding together", line));
        if (aw_id_busy[m_axi_awid])
          fail($sformatf("memory AWID %0h reused while outstanding", m_axi_awid));
        write_out[line] = write_out.exists(line) ? write_out[line] + 1 : 1;
        aw_id_busy[m_axi_awid] = 1;
        aw_id_line[m_axi_awid] = line;
        aw_line_queue.push_back(line);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_beats++;
        w_strobes_now[w_beat_now*32+:32] = m_axi_wstrb;
        if (w_beat_now == 1 && !m_axi_wlast) fail("memory W second beat without WLAST");
        w_beat_now++;
        if (w_beat_now == 2) begin
          w_strobe_queue.push_back(w_strobes_now);
          w_beat_now = 0;
          w_strobes_now = '0;
        end
      end
      while (aw_line_queue.size() != 0 && w_strobe_queue.size() != 0) begin
        logic [63:0] line;
        line = aw_line_queue.pop_front();
        mem_last_strobes[line] = w_strobe_queue.pop_front();
        mem_strobed[line] = mem_strobed.exists(line) ? mem_strobed[line] + 1 : 1;
      end

      // Responses
      if (m_axi_rvalid && m_axi_rready) begin
        r_beats++;
        if (!ar_id_busy[m_axi_rid]) fail($sformatf("memory R of idle ID %0h", m_axi_rid));
        else begin
          ar_id_beats[m_axi_rid]++;
          if (ar_id_beats[m_axi_rid] == 2) begin
            ar_id_busy[m_axi_rid] = 0;
            if (ar_id_part[m_axi_rid] >= 0 && reads_out[m_axi_rid[5:4]][ar_id_part[m_axi_rid]] > 0)
              reads_out[m_axi_rid[5:4]][ar_id_part[m_axi_rid]]--;
          end
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (!aw_id_busy[m_axi_bid]) fail($sformatf("memory B of idle ID %0h", m_axi_bid));
        else begin
          aw_id_busy[m_axi_bid] = 0;
          if (write_out.exists(aw_id_line[m_axi_bid]) && write_out[aw_id_line[m_axi_bid]] > 0)
            write_out[aw_id_line[m_axi_bid]]--;
        end
      end
    end
  end

  function automatic bit memory_quiet();
    /*verilator no_inline_task*/
    foreach (ar_id_busy[i]) if (ar_id_busy[i] || aw_id_busy[i]) return 0;
    return !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid;
  endfunction

  // Wait until no memory transfer has been in flight for a while
  task automatic drain_memory(input int unsigned limit = 50000);
    /*verilator no_inline_task*/
    int unsigned quiet;
    int unsigned waited;
    quiet  = 0;
    waited = 0;
    while (quiet < 64) begin
      @(posedge clk);
      waited++;
      if (memory_quiet()) quiet++;
      else quiet = 0;
      if (waited > limit) begin
        fail($sformatf("memory transfers still in flight after %0d cycles", limit));
        return;
      end
    end
  endtask

  function automatic int unsigned reads_of(input logic [63:0] addr);
    /*verilator no_inline_task*/
    logic [63:0] line;
    line = line_of(addr);
    return mem_reads.exists(line) ? mem_reads[line] : 0;
  endfunction

  function automatic int unsigned writes_of(input logic [63:0] addr);
    /*verilator no_inline_task*/
    logic [63:0] line;
    line = line_of(addr);
    return mem_writes.exists(line) ? mem_writes[line] : 0;
  endfunction

  // Memory writes of the line whose W beats have both arrived
  function automatic int unsigned strobed_writes_of(input logic [63:0] addr);
    /*verilator no_inline_task*/
    logic [63:0] line;
    line = line_of(addr);
    return mem_strobed.exists(line) ? mem_strobed[line] : 0;
  endfunction

  // ===========================================================================
  // Outputs held during reset
  // ===========================================================================
  // Registered outputs clear at the first reset edge, so the rule applies
  // from the second cycle of a reset on
  int unsigned reset_cycles;

  always @(posedge clk) begin
    if (rst_n) begin
      reset_cycles <= 0;
    end else begin
      reset_cycles <= reset_cycles + 1;
      if (reset_cycles >= 1 && (s_axi_awready !== 1'b0 || s_axi_wready !== 1'b0 ||
                                s_axi_arready !== 1'b0 || m_axi_rready !== 1'b0 ||
                                m_axi_bready !== 1'b0 || s_apb_pready !== 1'b0 ||
                                s_apb_pslverr !== 1'b0 || irq !== 1'b0 || s_axi_part_full !== '0 ||
                                s_axi_bvalid !== 1'b0 || s_axi_rvalid !== 1'b0 ||
                                m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 ||
                                m_axi_arvalid !== 1'b0))
        fail("an output is not at its reset value while rst_n is low");
    end
  end

  // ===========================================================================
  // Upstream monitor: handshake times and read latency
  // ===========================================================================
  longint          ar_time_queue     [256]         [$];
  // A read is sampled when its partition is the one measured (or any, -1) and
  // no older read of its ID was outstanding at its handshake
  bit              ar_sampled        [256]         [$];
  int              latency_partition;
  longint          first_beat_time   [256];
  bit              r_in_burst        [256];
  bit              collect_latency;
  int unsigned     latency_samples   [  $];
  longint unsigned s_r_beats;
  // Handshake time of each read, by line, for entry-time measurements
  longint          read_handshake    [logic [63:0]][$];

  localparam int REQ_RESERVE_RESET = 8;

  // Cycles a read of the watched partition waited at AR while that partition
  // held fewer entries than the reset REQ_RESERVE. A latency-class read beyond
  // the reserve waits for an entry like any other, so those cycles are not
  // counted.
  int          watch_partition;
  int unsigned watch_held;
  bit          ar_watched      [256][$];
  int unsigned ar_wait;
  int unsigned worst_ar_wait;

  initial begin
    collect_latency = 0;
    latency_partition = -1;
    s_r_beats = 0;
    watch_partition = -1;
    watch_held = 0;
    ar_wait = 0;
    worst_ar_wait = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (ar_time_queue[id]) begin
        ar_time_queue[id].delete();
        ar_sampled[id].delete();
        ar_watched[id].delete();
        r_in_burst[id] = 0;
      end
      watch_held = 0;
    end else begin
      if (s_axi_arvalid && !s_axi_arready && watch_held < REQ_RESERVE_RESET) ar_wait++;
      if (s_axi_arvalid && s_axi_arready) begin
        if (int'(s_axi_aruser[5:0]) == watch_partition && ar_wait > worst_ar_wait)
          worst_ar_wait = ar_wait;
        ar_wait = 0;
        ar_watched[s_axi_arid].push_back(int'(s_axi_aruser[5:0]) == watch_partition);
        if (int'(s_axi_aruser[5:0]) == watch_partition) watch_held++;
        // Decided at the handshake, so reads already in flight when the
        // collection starts (of any partition) never count
        ar_sampled[s_axi_arid].push_back(
            collect_latency && ar_time_queue[s_axi_arid].size() == 0 &&
                                          (latency_partition < 0 ||
                                           int'(s_axi_aruser[5:0]) == latency_partition));
        ar_time_queue[s_axi_arid].push_back(cycle);
        read_handshake[line_of(64'(s_axi_araddr))].push_back(longint'($time));
      end
      if (s_axi_rvalid && s_axi_rready) begin
        s_r_beats++;
        if (!r_in_burst[s_axi_rid]) first_beat_time[s_axi_rid] = cycle;
        r_in_burst[s_axi_rid] = !s_axi_rlast;
        if (s_axi_rlast && ar_watched[s_axi_rid].size() != 0) begin
          if (ar_watched[s_axi_rid].pop_front()) watch_held--;
        end
        if (s_axi_rlast && ar_time_queue[s_axi_rid].size() != 0) begin
          longint start;
          bit sampled;
          start   = ar_time_queue[s_axi_rid].pop_front();
          sampled = ar_sampled[s_axi_rid].pop_front();
          if (collect_latency && sampled)
            latency_samples.push_back(int'(first_beat_time[s_axi_rid] - start));
        end
      end
    end
  end

  // ===========================================================================
  // Request building and issue
  // ===========================================================================
  hw_l2_core_gen cores  [NUM_CORES];
  int unsigned   issued;

  function automatic logic [511:0] random_line();
    /*verilator no_inline_task*/
    logic [511:0] data;
    for (int word = 0; word < 16; word++) data[word*32+:32] = $urandom;
    return data;
  endfunction

  function automatic logic [63:0] random_strobes();
    /*verilator no_inline_task*/
    logic [63:0] strobes;
    strobes = {$urandom, $urandom};
    if (strobes == '1) strobes[0] = 1'b0;
    return strobes;
  endfunction

  function automatic hw_l2_axi_txn make_txn(input bit write, input int id, input logic [63:0] addr,
                                            input int partition, input logic [511:0] data,
                                            input logic [63:0] strobes);
    /*verilator no_inline_task*/
    hw_l2_axi_txn txn;
    txn            = new();
    txn.write      = write;
    txn.id         = 8'(id);
    txn.addr       = addr & ((64'd1 << ADDR_WIDTH) - 1);
    txn.len        = 0;
    txn.size       = 3'd6;
    txn.burst      = 2'b01;
    txn.lock       = 0;
    txn.user       = {2'($urandom % 4), 6'(partition)};
    txn.error_kind = 0;
    if (write) begin
      txn.wdata.push_back(data);
      txn.wstrb.push_back(strobes);
    end
    return txn;
  endfunction

  // Requests of one core leave in the order they are queued
  task automatic read_req(input int core, input int id, input logic [63:0] addr,
                          input int partition);
    /*verilator no_inline_task*/
    cores[core].directed.push_back(make_txn(0, id, addr, partition, '0, '0));
    issued++;
  endtask

  task automatic write_req(input int core, input int id, input logic [63:0] addr,
                           input int partition, input logic [63:0] strobes);
    /*verilator no_inline_task*/
    cores[core].directed.push_back(make_txn(1, id, addr, partition, random_line(), strobes));
    issued++;
  endtask

  function automatic bit cores_idle();
    /*verilator no_inline_task*/
    foreach (cores[c]) begin
      if (cores[c].directed.size() != 0 || cores[c].head != null || cores[c].outstanding != 0)
        return 0;
    end
    return u_cu.ar_txn == null && u_cu.aw_txn == null;
  endfunction

  // Wait until every request queued so far has its response
  task automatic drain(input int unsigned limit = 200000);
    /*verilator no_inline_task*/
    int unsigned quiet;
    int unsigned waited;
    quiet  = 0;
    waited = 0;
    while (quiet < 4) begin
      @(posedge clk);
      waited++;
      if (cores_idle()) quiet++;
      else quiet = 0;
      if (waited > limit) begin
        fail($sformatf("requests still outstanding after %0d cycles", limit));
        return;
      end
    end
  endtask

  // Wait until one core has no request left
  task automatic drain_core(input int core, input int unsigned limit = 100000);
    /*verilator no_inline_task*/
    int unsigned waited;
    waited = 0;
    while (cores[core].directed.size() != 0 || cores[core].head != null ||
           cores[core].outstanding != 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("core %0d still busy after %0d cycles", core, limit));
        return;
      end
    end
  endtask

  task automatic wait_cycles(input int unsigned count);
    /*verilator no_inline_task*/
    repeat (count) @(posedge clk);
  endtask

  function automatic void setup_cores();
    /*verilator no_inline_task*/
    for (int core = 0; core < NUM_CORES; core++) begin
      cores[core]                 = new(core);
      cores[core].num_partitions  = NUM_PARTITIONS;
      cores[core].addr_width      = ADDR_WIDTH;
      cores[core].enabled         = 0;
      cores[core].max_outstanding = 16;
      cores[core].id_base         = core * 16;
      cores[core].id_count        = 16;
      cores[core].partitions.delete();
      cores[core].partitions.push_back(core % NUM_PARTITIONS);
      u_cu.cores.push_back(cores[core]);
    end
  endfunction

  // Random traffic of every core
  task automatic random_traffic(input int unsigned rate, input int unsigned read_pct,
                                input int unsigned loop_lines, input int unsigned zipf_lines);
    /*verilator no_inline_task*/
    foreach (cores[c]) begin
      cores[c].rate_pct           = rate;
      cores[c].read_pct           = read_pct;
      cores[c].loop_lines         = loop_lines;
      cores[c].zipf_lines         = zipf_lines;
      cores[c].stream_stride      = 1 + c % 3;
      cores[c].partial_strobe_pct = 40;
      cores[c].enabled            = 1;
    end
  endtask

  task automatic stop_traffic();
    /*verilator no_inline_task*/
    foreach (cores[c]) cores[c].enabled = 0;
  endtask

  // Read every written line again once the block is quiet
  task automatic read_back(input int unsigned limit = 4096);
    /*verilator no_inline_task*/
    int unsigned count;
    count = 0;
    drain();
    foreach (written_lines[line]) begin
      int core;
      int part;
      core = count % NUM_CORES;
      part = line_part.exists(line) ? line_part[line] : 0;
      read_req(core, core * 16 + (count / NUM_CORES) % 16, written_lines[line], part);
      count++;
      if (count >= limit) break;
    end
    drain();
    check(count != 0 || issued == 0, "read-back found no written line");
  endtask

  // ===========================================================================
  // APB access
  // ===========================================================================
  function automatic logic [15:0] part_reg(input int partition, input logic [15:0] offset);
    /*verilator no_inline_task*/
    return REG_PART_BASE + REG_PART_STRIDE * 16'(partition) + offset;
  endfunction

  logic        [NUM_WAYS-1:0] live_mask  [64];
  logic        [NUM_WAYS-1:0] shadow_mask[64];
  int unsigned                mshr_min   [64];
  int unsigned                mshr_max   [64];

  initial begin
    for (int p = 0; p < 64; p++) begin
      live_mask[p]   = ALL_WAYS;
      shadow_mask[p] = ALL_WAYS;
      mshr_min[p]    = 0;
      mshr_max[p]    = MSHRS_PER_BANK;
    end
  end

  task automatic apb_write(input logic [15:0] address, input logic [31:0] data,
                           input bit expect_error = 0);
    /*verilator no_inline_task*/
    u_apb.write(address, data, expect_error);
  endtask

  task automatic apb_read(input logic [15:0] address, output logic [31:0] data,
                          input bit expect_error = 0);
    /*verilator no_inline_task*/
    u_apb.read(address, data, expect_error);
  endtask

  task automatic apb_expect(input logic [15:0] address, input logic [31:0] expected,
                            input logic [31:0] mask, input string what);
    /*verilator no_inline_task*/
    logic [31:0] data;
    u_apb.read(address, data, 0);
    check(((data ^ expected) & mask) == 0, $sformatf(
          "%s at 0x%h reads 0x%h, expected 0x%h under 0x%h", what, address, data, expected, mask));
  endtask

  // Cycle the last reset ended, and whether INIT_DONE has been seen since
  longint reset_end_cycle;
  bit     init_seen;

  task automatic wait_init_done();
    /*verilator no_inline_task*/
    logic [31:0] data;
    int unsigned polls;
    polls = 0;
    do begin
      u_apb.read(REG_STATUS, data, 0);
      polls++;
      // The bit must be set by the bound of the interface's reset section
      if (!data[STATUS_INIT_DONE] && !init_seen)
        check(cycle - reset_end_cycle <= INIT_BOUND, $sformatf(
              "STATUS.INIT_DONE still clear %0d cycles after reset", cycle - reset_end_cycle));
      if (polls > 2000) begin
        fail("STATUS.INIT_DONE never set");
        return;
      end
    end while (!data[STATUS_INIT_DONE]);
    init_seen = 1;
  endtask

  task automatic set_shadow(input int partition, input logic [NUM_WAYS-1:0] mask);
    /*verilator no_inline_task*/
    apb_write(part_reg(partition, PART_SHADOW), 32'(mask));
    shadow_mask[partition] = mask;
  endtask

  // Commit the shadow masks and wait for the switch
  task automatic commit_masks();
    /*verilator no_inline_task*/
    logic [31:0] data;
    int unsigned polls;
    apb_write(REG_MASK_COMMIT, 32'h1);
    polls = 0;
    do begin
      u_apb.read(REG_MASK_COMMIT, data, 0);
      polls++;
      if (polls > 1000) begin
        fail("MASK_COMMIT.PENDING stays set");
        return;
      end
    end while (data[1]);
    for (int p = 0; p < NUM_PARTITIONS; p++) live_mask[p] = shadow_mask[p];
  endtask

  task automatic set_mask_now(input int partition, input logic [NUM_WAYS-1:0] mask);
    /*verilator no_inline_task*/
    set_shadow(partition, mask);
    commit_masks();
  endtask

  // A write that would raise the sum of minima above the MSHRs of a bank is
  // refused, and the model predicts which
  task automatic set_mshr(input int partition, input int unsigned minimum,
                          input int unsigned maximum, input bit idle = 1);
    /*verilator no_inline_task*/
    int unsigned sum;
    bit refuse;
    sum = 0;
    for (int p = 0; p < NUM_PARTITIONS; p++) if (p != partition) sum += mshr_min[p];
    refuse = (sum + minimum > MSHRS_PER_BANK) || minimum > maximum || maximum < 1 ||
        maximum > MSHRS_PER_BANK;
    apb_write(part_reg(partition, PART_MSHR), (32'(maximum) << 8) | 32'(minimum), refuse);
    if (!refuse) begin
      mshr_min[partition] = minimum;
      mshr_max[partition] = maximum;
      // Slots already held drain under the old maximum
      if (idle || maximum > quota_limit[partition]) quota_limit[partition] = maximum;
      mshr_cap[partition] = quota_limit[partition];
    end
  endtask

  task automatic set_ctrl(input int partition, input bit latency, input bit strict,
                          input int unsigned weight);
    /*verilator no_inline_task*/
    apb_write(part_reg(partition, PART_CTRL),
              (32'(weight) << 8) | (32'(strict) << 1) | 32'(latency));
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================
  int unsigned resets;

  task automatic reset_block(input int unsigned length);
    /*verilator no_inline_task*/
    rst_n = 1'b0;
    repeat (length) @(posedge clk);
    #1 rst_n = 1'b1;
    resets++;
    reset_end_cycle = cycle;
    init_seen = 0;
    for (int p = 0; p < 64; p++) begin
      live_mask[p]   = ALL_WAYS;
      shadow_mask[p] = ALL_WAYS;
      mshr_min[p]    = 0;
      mshr_max[p]    = MSHRS_PER_BANK;
      quota_limit[p] = MSHRS_PER_BANK;
      mshr_cap[p]    = 0;
    end
  endtask

  // ===========================================================================
  // Entry time of a read miss into an MSHR
  // ===========================================================================
  // The bank checkers log every allocation. A read's entry time is the first
  // allocation of its partition, set and tag at or after its handshake.
  function automatic int entry_time(input logic [63:0] addr, input int partition,
                                    input longint handshake);
    /*verilator no_inline_task*/
    foreach (alloc_log[i]) begin
      if (alloc_log[i].time_stamp >= handshake && alloc_log[i].partition == partition &&
          alloc_log[i].bank == bank_of(
              addr
          ) && alloc_log[i].set == longint'(set_of(
              addr
          )) && alloc_log[i].tag == tag_of(
              addr
          ))
        return int'((alloc_log[i].time_stamp - handshake) / longint'(CLOCK_PERIOD));
    end
    return -1;
  endfunction

  // Allocations of a partition's line between two times
  function automatic int allocations_of(input logic [63:0] addr, input int partition,
                                        input longint from_time, input longint to_time);
    /*verilator no_inline_task*/
    int count;
    count = 0;
    foreach (alloc_log[i]) begin
      if (alloc_log[i].time_stamp >= from_time && alloc_log[i].time_stamp <= to_time &&
          alloc_log[i].partition == partition && alloc_log[i].bank == bank_of(
              addr
          ) && alloc_log[i].set == longint'(set_of(
              addr
          )) && alloc_log[i].tag == tag_of(
              addr
          ))
        count++;
    end
    return count;
  endfunction

  // ===========================================================================
  // Data array error injection
  // ===========================================================================
  // The injector bound into each bank flips the bits between two edges. Bit
  // 64i + k is bit k of word i, and 512 + 8i + k bit k of its check bits.
  task automatic flip_data_bits(input int bank, input int set, input int way, input int bit_a,
                                input int bit_b);
    /*verilator no_inline_task*/
    tb_top_inject_pkg::flip_t flip;
    int unsigned expected;
    flip.bank = bank;
    flip.row = set * NUM_WAYS + way;
    flip.bit_index = bit_a;
    tb_top_inject_pkg::pending.push_back(flip);
    expected = tb_top_inject_pkg::applied + 1;
    if (bit_b >= 0) begin
      flip.bit_index = bit_b;
      tb_top_inject_pkg::pending.push_back(flip);
      expected++;
    end
    wait_cycles(2);
    check(tb_top_inject_pkg::applied == expected && tb_top_inject_pkg::pending.size() == 0,
          $sformatf("no injector of bank %0d took the bit flips", bank));
  endtask

  // ===========================================================================
  // Test sequences
  // ===========================================================================
  `include "tb_top_tests.svh"
  `include "tb_top_tests_maint.svh"
  `include "tb_top_tests_perf.svh"
  `include "tb_top_tests_bound.svh"

  // ===========================================================================
  // Main
  // ===========================================================================
  int unsigned watchdog_cycles;

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    issued = 0;
    resets = 0;
    checks_passed = 0;
    checks_failed = 0;
    record_allocations = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "top_smoke";
    setup_cores();
    repeat (8) @(posedge clk);
    #1 rst_n = 1'b1;
    reset_end_cycle = cycle;
    init_seen = 0;
    if (is_perf_test(test_name)) run_perf_test(test_name);
    else if (is_maint_test(test_name)) run_maint_test(test_name);
    else if (is_bound_test(test_name)) run_bound_test(test_name);
    else if (is_share_test(test_name)) run_share_test(test_name);
    else if (is_drain_test(test_name)) run_drain_test(test_name);
    else if (is_cover_test(test_name)) run_cover_test(test_name);
    else if (is_write_back_share_test(test_name)) run_write_back_share_test(test_name);
    else if (is_share_wb2_test(test_name)) run_share_wb2_test(test_name);
    else if (is_share_min0_test(test_name)) run_share_min0_test(test_name);
    else if (is_window_test(test_name)) run_window_test(test_name);
    else if (is_window_write_test(test_name)) run_window_write_test(test_name);
    else run_test(test_name);
    finish_test();
  end

  initial begin
    watchdog_cycles = 120000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "tb_top: watchdog, test %s still running after %0d cycles", test_name,
           watchdog_cycles);
  end

  // A test is random once any core has generated traffic of its own, or
  // when it draws its requests at random to overlap deeply on a few lines
  bit random_stimulus;

  function automatic bit drawn_at_random(input string name);
    /*verilator no_inline_task*/
    return name inside {"top_overlap_order", "top_supersede"};
  endfunction

  // Keep the coherence-unit logs short in long runs, and note random traffic
  always @(posedge clk) begin
    foreach (cores[c]) if (cores[c] != null && cores[c].enabled) random_stimulus = 1'b1;
    if (u_cu.done_log.size() > 4096) u_cu.done_log.delete();
    if (u_cu.accepted_log.size() > 4096) u_cu.accepted_log.delete();
    if (alloc_log.size() > 200000) alloc_log.delete();
  end

  task automatic finish_test();
    /*verilator no_inline_task*/
    drain();
    check(u_sb.violations() == 0, $sformatf(
          "reference model found %0d violations", u_sb.violations()));
    check(u_sb.outstanding() == 0 || resets != 0, $sformatf(
          "%0d requests never answered", u_sb.outstanding()));
    check(u_sb.responses_checked() != 0, "no response was checked");
    check(placement_errors == 0, $sformatf("placement checker reported %0d errors", placement_errors
          ));
    check(occupancy_errors == 0, $sformatf("occupancy checker reported %0d errors", occupancy_errors
          ));
    check(u_apb.unexpected_errors == 0, "unexpected PSLVERR results");

    // A directed test must be judged by the exact model, so any merge or
    // loosening fails it. Random tests report the counts only.
    if (drawn_at_random(test_name)) random_stimulus = 1'b1;
    $display("tb_top: %s: reference model merged %0d times, loosened %0d times (%s stimulus)",
             test_name, u_sb.merges(), u_sb.loosenings(), random_stimulus ? "random" : "directed");
    $display("tb_top: %s: reference model peak on one line: %s", test_name, u_sb.peaks());
    if (!random_stimulus)
      check(u_sb.merges() == 0 && u_sb.loosenings() == 0, $sformatf(
            "directed test loosened the reference model: %0d merges, %0d loosenings",
            u_sb.merges(), u_sb.loosenings()));
    // The bank checkers must have seen the traffic, or they are not bound.
    // A netlist keeps no bank to bind them to.
`ifndef HW_L2_NETLIST
    check(
        allocations != 0 && occupancy_events != 0, $sformatf(
        "bank checkers saw %0d allocations and %0d occupancy events", allocations, occupancy_events
        ));
`endif
    $display(
        "tb_top: %s: %0d responses checked, %0d memory reads, %0d memory writes, %0d installs, %0d resets",
        test_name, u_sb.responses_checked(), total_reads, total_writes, installs, resets);
    corner_report();
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $finish;
  endtask

  // ===========================================================================
  // Later test sequences
  // ===========================================================================
  // These come after the processes above, so their own processes leave the
  // random streams of the earlier tests' stimulus as they were.
  `include "tb_top_tests_share.svh"
  `include "tb_top_tests_drain.svh"
  `include "tb_top_tests_cover.svh"
  `include "tb_top_tests_checks.svh"
  `include "tb_top_tests_share_wb.svh"
  `include "tb_top_tests_share_wb2.svh"
  `include "tb_top_tests_share_min0.svh"
  `include "tb_top_tests_window.svh"
  `include "tb_top_tests_window2.svh"

endmodule
