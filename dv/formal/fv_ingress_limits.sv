// =============================================================================
// fv_ingress_limits.sv : request table limits and reserve of ingress
// =============================================================================

`include "hw_l2_defs.vh"

module fv_ingress_limits #(
    parameter int NUM_BANKS      = 1,
    parameter int NUM_PARTITIONS = 4,
    parameter int REQ_ENTRIES    = 8,
    parameter int ENTRY_W        = $clog2(REQ_ENTRIES),
    parameter int PART_W         = `HW_L2_PART_W,
    parameter int ID_W           = `HW_L2_S_ID_W,
    parameter int USER_W         = `HW_L2_S_USER_W,
    parameter int DATA_W         = `HW_L2_S_DATA_W,
    parameter int STRB_W         = `HW_L2_S_STRB_W,
    parameter int COUNT_W        = ENTRY_W + 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_axi_awvalid,
    input logic                         s_axi_awready,
    input logic [             ID_W-1:0] s_axi_awid,
    input logic [           USER_W-1:0] s_axi_awuser,
    input logic [           DATA_W-1:0] s_axi_wdata,
    input logic [           STRB_W-1:0] s_axi_wstrb,
    input logic                         s_axi_bvalid,
    input logic                         s_axi_bready,
    input logic [             ID_W-1:0] s_axi_bid,
    input logic                         s_axi_arvalid,
    input logic                         s_axi_arready,
    input logic [             ID_W-1:0] s_axi_arid,
    input logic [           USER_W-1:0] s_axi_aruser,
    input logic                         s_axi_rvalid,
    input logic                         s_axi_rready,
    input logic [             ID_W-1:0] s_axi_rid,
    input logic                         s_axi_rlast,
    input logic [   NUM_PARTITIONS-1:0] s_axi_part_full,
    input logic                         m_req_valid,
    input logic [          ENTRY_W-1:0] m_req_entry,
    input logic                         m_req_write,
    input logic                         m_wdata_valid,
    input logic [          ENTRY_W-1:0] m_wdata_entry,
    input logic [        NUM_BANKS-1:0] s_rsp_valid,
    input logic [        NUM_BANKS-1:0] s_rsp_ready,
    input logic [NUM_BANKS*ENTRY_W-1:0] s_rsp_entry,
    input logic [           DATA_W-1:0] s_rsp_data,
    input logic [   NUM_PARTITIONS-1:0] cfg_latency_class,
    input logic [ 8*NUM_PARTITIONS-1:0] cfg_req_limit,
    input logic [                  7:0] cfg_req_reserve
);

  // Data never steers the table, so write and read data are held at zero to
  // keep the buffers out of the proof
  always_comb assume (s_axi_wdata == '0 && s_axi_wstrb == '0 && s_rsp_data == '0);

  // ===========================================================================
  // Reset and configuration
  // ===========================================================================
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Limits, reserve and classes are set before traffic and then held
  logic [  NUM_PARTITIONS-1:0] latency_reg;
  logic [8*NUM_PARTITIONS-1:0] limit_reg;
  logic [                 7:0] reserve_reg;
  always_ff @(posedge clk) begin
    latency_reg <= cfg_latency_class;
    limit_reg   <= cfg_req_limit;
    reserve_reg <= cfg_req_reserve;
  end

  always_comb begin
    if (started) begin
      assume (cfg_latency_class == latency_reg);
      assume (cfg_req_limit == limit_reg);
      assume (cfg_req_reserve == reserve_reg);
    end
    assume (cfg_req_reserve <= REQ_ENTRIES - 3);
    for (int p = 0; p < NUM_PARTITIONS; p++)
    assume (cfg_req_limit[p*8+:8] >= 3 && cfg_req_limit[p*8+:8] <= REQ_ENTRIES);
  end

  // ===========================================================================
  // Coherence unit
  // ===========================================================================
  // The partition field repeats the low bits of the ID, so a response names
  // the partition it releases. Partitions at or above NUM_PARTITIONS occur.
  wire [PART_W-1:0] ar_partition = s_axi_aruser[`HW_L2_USER_PART_LSB+:PART_W];
  wire [PART_W-1:0] aw_partition = s_axi_awuser[`HW_L2_USER_PART_LSB+:PART_W];

  logic ar_waiting_reg;
  logic aw_waiting_reg;
  logic [ID_W-1:0] ar_id_reg;
  logic [ID_W-1:0] aw_id_reg;
  logic [USER_W-1:0] ar_user_reg;
  logic [USER_W-1:0] aw_user_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_waiting_reg <= 1'b0;
      aw_waiting_reg <= 1'b0;
    end else begin
      ar_waiting_reg <= s_axi_arvalid && !s_axi_arready;
      aw_waiting_reg <= s_axi_awvalid && !s_axi_awready;
    end
    ar_id_reg   <= s_axi_arid;
    aw_id_reg   <= s_axi_awid;
    ar_user_reg <= s_axi_aruser;
    aw_user_reg <= s_axi_awuser;
  end

  always_comb begin
    if (started) begin
      assume (ar_partition == s_axi_arid[PART_W-1:0]);
      assume (aw_partition == s_axi_awid[PART_W-1:0]);
      if (ar_waiting_reg)
        assume (s_axi_arvalid && s_axi_arid == ar_id_reg && s_axi_aruser == ar_user_reg);
      if (aw_waiting_reg)
        assume (s_axi_awvalid && s_axi_awid == aw_id_reg && s_axi_awuser == aw_user_reg);
      if (s_axi_arvalid && !ar_waiting_reg && ar_partition < NUM_PARTITIONS)
        assume (!s_axi_part_full[ar_partition]);
      if (s_axi_awvalid && !aw_waiting_reg && aw_partition < NUM_PARTITIONS)
        assume (!s_axi_part_full[aw_partition]);
    end
  end

  // ===========================================================================
  // Bank model
  // ===========================================================================
  logic [REQ_ENTRIES-1:0] pending_reg;
  logic [REQ_ENTRIES-1:0] write_reg;
  logic [REQ_ENTRIES-1:0] wdata_reg;

  wire take = s_rsp_valid[0] && s_rsp_ready[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= '0;
      wdata_reg   <= '0;
    end else begin
      if (take) pending_reg[s_rsp_entry] <= 1'b0;
      if (m_wdata_valid) wdata_reg[m_wdata_entry] <= 1'b1;
      if (m_req_valid) begin
        pending_reg[m_req_entry] <= 1'b1;
        write_reg[m_req_entry]   <= m_req_write;
        wdata_reg[m_req_entry]   <= m_wdata_valid && m_wdata_entry == m_req_entry;
      end
    end
  end

  always_comb
    if (s_rsp_valid[0])
      assume (pending_reg[s_rsp_entry] && (!write_reg[s_rsp_entry] || wdata_reg[s_rsp_entry]));


  // ===========================================================================
  // Entries held, counted at the AXI handshakes
  // ===========================================================================
  wire ar_accept = s_axi_arvalid && s_axi_arready;
  wire aw_accept = s_axi_awvalid && s_axi_awready;
  wire r_release = s_axi_rvalid && s_axi_rready && s_axi_rlast;
  wire b_release = s_axi_bvalid && s_axi_bready;

  logic [NUM_PARTITIONS-1:0][COUNT_W-1:0] held_reg;
  logic [COUNT_W-1:0] total_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_reg  <= '0;
      total_reg <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTITIONS; p++)
      held_reg[p] <= held_reg[p] +
          COUNT_W'(ar_accept && ar_partition == p) + COUNT_W'(aw_accept && aw_partition == p) -
          COUNT_W'(r_release && s_axi_rid[PART_W-1:0] == p) -
          COUNT_W'(b_release && s_axi_bid[PART_W-1:0] == p);
      total_reg <= total_reg + COUNT_W'(ar_accept) + COUNT_W'(aw_accept) - COUNT_W'(r_release) -
          COUNT_W'(b_release);
    end
  end

  wire [COUNT_W-1:0] total_next = total_reg + COUNT_W'(ar_accept) + COUNT_W'(aw_accept) -
      COUNT_W'(r_release) - COUNT_W'(b_release);

  // ===========================================================================
  // Properties
  // ===========================================================================
  wire ar_takes_reserve = ar_accept && ar_partition < NUM_PARTITIONS && !cfg_latency_class[ar_partition];
  wire aw_takes_reserve = aw_accept && aw_partition < NUM_PARTITIONS && !cfg_latency_class[aw_partition];

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_table : assert (total_reg <= REQ_ENTRIES);
      if (ar_takes_reserve || aw_takes_reserve)
        a_reserve : assert (REQ_ENTRIES - total_next >= cfg_req_reserve);
    end
  end

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    always_ff @(posedge clk)
      if (started && rst_n)
        a_limit : assert (held_reg[p] <= cfg_req_limit[p*8+:8]);
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // A compliant sender stops one entry short of the limit and of the
      // reserve, because the flag margin of two is one more than needed
      c_limit : cover (held_reg[1] + 1'b1 == cfg_req_limit[15:8] && cfg_req_limit[15:8] > 3);
      c_reserve :
      cover ((ar_takes_reserve || aw_takes_reserve) && REQ_ENTRIES - total_next == cfg_req_reserve + 1 && cfg_req_reserve != 0);
    end
  end

endmodule

bind hw_l2_ingress fv_ingress_limits #(
    .NUM_BANKS     (NUM_BANKS),
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .REQ_ENTRIES   (REQ_ENTRIES)
) u_fv_ingress_limits (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axi_awvalid    (s_axi_awvalid),
    .s_axi_awready    (s_axi_awready),
    .s_axi_awid       (s_axi_awid),
    .s_axi_awuser     (s_axi_awuser),
    .s_axi_wdata      (s_axi_wdata),
    .s_axi_wstrb      (s_axi_wstrb),
    .s_axi_bvalid     (s_axi_bvalid),
    .s_axi_bready     (s_axi_bready),
    .s_axi_bid        (s_axi_bid),
    .s_axi_arvalid    (s_axi_arvalid),
    .s_axi_arready    (s_axi_arready),
    .s_axi_arid       (s_axi_arid),
    .s_axi_aruser     (s_axi_aruser),
    .s_axi_rvalid     (s_axi_rvalid),
    .s_axi_rready     (s_axi_rready),
    .s_axi_rid        (s_axi_rid),
    .s_axi_rlast      (s_axi_rlast),
    .s_axi_part_full  (s_axi_part_full),
    .m_req_valid      (m_req_valid),
    .m_req_entry      (m_req_entry),
    .m_req_write      (m_req_write),
    .m_wdata_valid    (m_wdata_valid),
    .m_wdata_entry    (m_wdata_entry),
    .s_rsp_valid      (s_rsp_valid),
    .s_rsp_ready      (s_rsp_ready),
    .s_rsp_entry      (s_rsp_entry),
    .s_rsp_data       (s_rsp_data),
    .cfg_latency_class(cfg_latency_class),
    .cfg_req_limit    (cfg_req_limit),
    .cfg_req_reserve  (cfg_req_reserve)
);
