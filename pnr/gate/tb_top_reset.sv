// =============================================================================
// tb_top_reset.sv : top-level netlist leaving reset from X
// =============================================================================

`include "hw_l2_defs.vh"

module tb_top_reset #(
    parameter int NUM_PARTITIONS = 64,
    parameter int ADDR_WIDTH     = 40,
    parameter int RESET_CYCLES   = 8,
    parameter int CHECK_CYCLES   = 256
);

  localparam int S_ID_W = `HW_L2_S_ID_W;
  localparam int S_USER_W = `HW_L2_S_USER_W;
  localparam int S_DATA_W = `HW_L2_S_DATA_W;
  localparam int S_STRB_W = `HW_L2_S_STRB_W;
  localparam int M_ID_W = `HW_L2_M_ID_W;
  localparam int M_DATA_W = `HW_L2_M_DATA_W;
  localparam int APB_ADDR_W = `HW_L2_APB_ADDR_W;
  localparam int APB_DATA_W = `HW_L2_APB_DATA_W;

  // ===========================================================================
  // Clock, reset and ports
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic                      s_axi_awvalid;
  wire                       s_axi_awready;
  logic [        S_ID_W-1:0] s_axi_awid;
  logic [    ADDR_WIDTH-1:0] s_axi_awaddr;
  logic [               7:0] s_axi_awlen;
  logic [               2:0] s_axi_awsize;
  logic [               1:0] s_axi_awburst;
  logic                      s_axi_awlock;
  logic [               3:0] s_axi_awcache;
  logic [               2:0] s_axi_awprot;
  logic [               3:0] s_axi_awqos;
  logic [      S_USER_W-1:0] s_axi_awuser;
  logic                      s_axi_wvalid;
  wire                       s_axi_wready;
  logic [      S_DATA_W-1:0] s_axi_wdata;
  logic [      S_STRB_W-1:0] s_axi_wstrb;
  logic                      s_axi_wlast;
  wire                       s_axi_bvalid;
  logic                      s_axi_bready;
  wire  [        S_ID_W-1:0] s_axi_bid;
  wire  [               1:0] s_axi_bresp;
  logic                      s_axi_arvalid;
  wire                       s_axi_arready;
  logic [        S_ID_W-1:0] s_axi_arid;
  logic [    ADDR_WIDTH-1:0] s_axi_araddr;
  logic [               7:0] s_axi_arlen;
  logic [               2:0] s_axi_arsize;
  logic [               1:0] s_axi_arburst;
  logic                      s_axi_arlock;
  logic [               3:0] s_axi_arcache;
  logic [               2:0] s_axi_arprot;
  logic [               3:0] s_axi_arqos;
  logic [      S_USER_W-1:0] s_axi_aruser;
  wire                       s_axi_rvalid;
  logic                      s_axi_rready;
  wire  [        S_ID_W-1:0] s_axi_rid;
  wire  [      S_DATA_W-1:0] s_axi_rdata;
  wire  [               1:0] s_axi_rresp;
  wire                       s_axi_rlast;
  wire  [NUM_PARTITIONS-1:0] s_axi_part_full;

  wire                       m_axi_awvalid;
  logic                      m_axi_awready;
  wire  [        M_ID_W-1:0] m_axi_awid;
  wire  [    ADDR_WIDTH-1:0] m_axi_awaddr;
  wire  [               7:0] m_axi_awlen;
  wire  [               2:0] m_axi_awsize;
  wire  [               1:0] m_axi_awburst;
  wire                       m_axi_awlock;
  wire  [               3:0] m_axi_awcache;
  wire  [               2:0] m_axi_awprot;
  wire  [               3:0] m_axi_awqos;
  wire                       m_axi_wvalid;
  logic                      m_axi_wready;
  wire  [      M_DATA_W-1:0] m_axi_wdata;
  wire  [    M_DATA_W/8-1:0] m_axi_wstrb;
  wire                       m_axi_wlast;
  logic                      m_axi_bvalid;
  wire                       m_axi_bready;
  logic [        M_ID_W-1:0] m_axi_bid;
  logic [               1:0] m_axi_bresp;
  wire                       m_axi_arvalid;
  logic                      m_axi_arready;
  wire  [        M_ID_W-1:0] m_axi_arid;
  wire  [    ADDR_WIDTH-1:0] m_axi_araddr;
  wire  [               7:0] m_axi_arlen;
  wire  [               2:0] m_axi_arsize;
  wire  [               1:0] m_axi_arburst;
  wire                       m_axi_arlock;
  wire  [               3:0] m_axi_arcache;
  wire  [               2:0] m_axi_arprot;
  wire  [               3:0] m_axi_arqos;
  logic                      m_axi_rvalid;
  wire                       m_axi_rready;
  logic [        M_ID_W-1:0] m_axi_rid;
  logic [      M_DATA_W-1:0] m_axi_rdata;
  logic [               1:0] m_axi_rresp;
  logic                      m_axi_rlast;

  logic                      s_apb_psel;
  logic                      s_apb_penable;
  logic                      s_apb_pwrite;
  logic [    APB_ADDR_W-1:0] s_apb_paddr;
  logic [    APB_DATA_W-1:0] s_apb_pwdata;
  wire  [    APB_DATA_W-1:0] s_apb_prdata;
  wire                       s_apb_pready;
  wire                       s_apb_pslverr;
  wire                       irq;

  // ===========================================================================
  // Netlist
  // ===========================================================================
  hw_l2_top dut (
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
  // Control outputs
  // ===========================================================================
  wire [12:0] control = {
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_apb_pready,
    s_apb_pslverr,
    irq
  };

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================
  // Every bus is idle with its ready inputs high, and every register of the
  // netlist starts at X.
  int errors = 0;

  initial begin
    rst_n         = 1'b0;
    s_axi_awvalid = 1'b0;
    s_axi_awid    = '0;
    s_axi_awaddr  = '0;
    s_axi_awlen   = '0;
    s_axi_awsize  = '0;
    s_axi_awburst = '0;
    s_axi_awlock  = 1'b0;
    s_axi_awcache = '0;
    s_axi_awprot  = '0;
    s_axi_awqos   = '0;
    s_axi_awuser  = '0;
    s_axi_wvalid  = 1'b0;
    s_axi_wdata   = '0;
    s_axi_wstrb   = '0;
    s_axi_wlast   = 1'b0;
    s_axi_bready  = 1'b1;
    s_axi_arvalid = 1'b0;
    s_axi_arid    = '0;
    s_axi_araddr  = '0;
    s_axi_arlen   = '0;
    s_axi_arsize  = '0;
    s_axi_arburst = '0;
    s_axi_arlock  = 1'b0;
    s_axi_arcache = '0;
    s_axi_arprot  = '0;
    s_axi_arqos   = '0;
    s_axi_aruser  = '0;
    s_axi_rready  = 1'b1;
    m_axi_awready = 1'b1;
    m_axi_wready  = 1'b1;
    m_axi_bvalid  = 1'b0;
    m_axi_bid     = '0;
    m_axi_bresp   = '0;
    m_axi_arready = 1'b1;
    m_axi_rvalid  = 1'b0;
    m_axi_rid     = '0;
    m_axi_rdata   = '0;
    m_axi_rresp   = '0;
    m_axi_rlast   = 1'b0;
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b0;
    s_apb_paddr   = '0;
    s_apb_pwdata  = '0;

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      if ($isunknown(control) || $isunknown(s_axi_part_full)) begin
        $error("cycle %0d after reset: control outputs %b, s_axi_part_full %b", cycle, control,
               s_axi_part_full);
        errors++;
      end
      @(negedge clk);
    end

    if (errors == 0) $display("PASS: every control output known for %0d cycles", CHECK_CYCLES);
    else $display("FAIL: %0d cycles with an unknown control output", errors);
    $finish;
  end

endmodule
