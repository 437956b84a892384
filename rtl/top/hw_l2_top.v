// =============================================================================
// hw_l2_top.v : Highworth-L2 shared cache, unit wiring
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_top #(
    parameter integer        NUM_BANKS      = 4,
    parameter integer        NUM_WAYS       = 16,
    parameter integer        SETS_PER_BANK  = 1024,
    parameter integer        NUM_PARTITIONS = 64,
    parameter integer        SAMPLED_SETS   = 32,
    parameter integer        MSHRS_PER_BANK = 16,
    parameter integer        MSHR_TARGETS   = 4,
    parameter integer        WBB_ENTRIES    = 16,
    parameter integer        REQ_ENTRIES    = 128,
    parameter integer        ADDR_WIDTH     = 40,
    parameter         [31:0] EPOCH_CYCLES   = 32'd1048576
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // AXI4 slave: write address
    input  wire                         s_axi_awvalid,
    output wire                         s_axi_awready,
    input  wire [    `HW_L2_S_ID_W-1:0] s_axi_awid,
    input  wire [       ADDR_WIDTH-1:0] s_axi_awaddr,
    input  wire [                  7:0] s_axi_awlen,
    input  wire [                  2:0] s_axi_awsize,
    input  wire [                  1:0] s_axi_awburst,
    input  wire                         s_axi_awlock,
    input  wire [                  3:0] s_axi_awcache,
    input  wire [                  2:0] s_axi_awprot,
    input  wire [                  3:0] s_axi_awqos,
    input  wire [  `HW_L2_S_USER_W-1:0] s_axi_awuser,
    // AXI4 slave: write data
    input  wire                         s_axi_wvalid,
    output wire                         s_axi_wready,
    input  wire [  `HW_L2_S_DATA_W-1:0] s_axi_wdata,
    input  wire [  `HW_L2_S_STRB_W-1:0] s_axi_wstrb,
    input  wire                         s_axi_wlast,
    // AXI4 slave: write response
    output wire                         s_axi_bvalid,
    input  wire                         s_axi_bready,
    output wire [    `HW_L2_S_ID_W-1:0] s_axi_bid,
    output wire [                  1:0] s_axi_bresp,
    // AXI4 slave: read address
    input  wire                         s_axi_arvalid,
    output wire                         s_axi_arready,
    input  wire [    `HW_L2_S_ID_W-1:0] s_axi_arid,
    input  wire [       ADDR_WIDTH-1:0] s_axi_araddr,
    input  wire [                  7:0] s_axi_arlen,
    input  wire [                  2:0] s_axi_arsize,
    input  wire [                  1:0] s_axi_arburst,
    input  wire                         s_axi_arlock,
    input  wire [                  3:0] s_axi_arcache,
    input  wire [                  2:0] s_axi_arprot,
    input  wire [                  3:0] s_axi_arqos,
    input  wire [  `HW_L2_S_USER_W-1:0] s_axi_aruser,
    // AXI4 slave: read data
    output wire                         s_axi_rvalid,
    input  wire                         s_axi_rready,
    output wire [    `HW_L2_S_ID_W-1:0] s_axi_rid,
    output wire [  `HW_L2_S_DATA_W-1:0] s_axi_rdata,
    output wire [                  1:0] s_axi_rresp,
    output wire                         s_axi_rlast,
    // Request table flow control
    output wire [   NUM_PARTITIONS-1:0] s_axi_part_full,
    // AXI4 master: write address
    output wire                         m_axi_awvalid,
    input  wire                         m_axi_awready,
    output wire [    `HW_L2_M_ID_W-1:0] m_axi_awid,
    output wire [       ADDR_WIDTH-1:0] m_axi_awaddr,
    output wire [                  7:0] m_axi_awlen,
    output wire [                  2:0] m_axi_awsize,
    output wire [                  1:0] m_axi_awburst,
    output wire                         m_axi_awlock,
    output wire [                  3:0] m_axi_awcache,
    output wire [                  2:0] m_axi_awprot,
    output wire [                  3:0] m_axi_awqos,
    // AXI4 master: write data
    output wire                         m_axi_wvalid,
    input  wire                         m_axi_wready,
    output wire [  `HW_L2_M_DATA_W-1:0] m_axi_wdata,
    output wire [  `HW_L2_M_STRB_W-1:0] m_axi_wstrb,
    output wire                         m_axi_wlast,
    // AXI4 master: write response
    input  wire                         m_axi_bvalid,
    output wire                         m_axi_bready,
    input  wire [    `HW_L2_M_ID_W-1:0] m_axi_bid,
    input  wire [                  1:0] m_axi_bresp,
    // AXI4 master: read address
    output wire                         m_axi_arvalid,
    input  wire                         m_axi_arready,
    output wire [    `HW_L2_M_ID_W-1:0] m_axi_arid,
    output wire [       ADDR_WIDTH-1:0] m_axi_araddr,
    output wire [                  7:0] m_axi_arlen,
    output wire [                  2:0] m_axi_arsize,
    output wire [                  1:0] m_axi_arburst,
    output wire                         m_axi_arlock,
    output wire [                  3:0] m_axi_arcache,
    output wire [                  2:0] m_axi_arprot,
    output wire [                  3:0] m_axi_arqos,
    // AXI4 master: read data
    input  wire                         m_axi_rvalid,
    output wire                         m_axi_rready,
    input  wire [    `HW_L2_M_ID_W-1:0] m_axi_rid,
    input  wire [  `HW_L2_M_DATA_W-1:0] m_axi_rdata,
    input  wire [                  1:0] m_axi_rresp,
    input  wire                         m_axi_rlast,
    // APB3 slave
    input  wire                         s_apb_psel,
    input  wire                         s_apb_penable,
    input  wire                         s_apb_pwrite,
    input  wire [`HW_L2_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`HW_L2_APB_DATA_W-1:0] s_apb_pwdata,
    output wire [`HW_L2_APB_DATA_W-1:0] s_apb_prdata,
    output wire                         s_apb_pready,
    output wire                         s_apb_pslverr,
    // Interrupt
    output wire                         irq
);

  // ===========================================================================
  // Derived widths
  // ===========================================================================
  localparam integer LINE_W = ADDR_WIDTH - `HW_L2_OFFSET_W;
  localparam integer BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;
  localparam integer BANK_W = (NUM_BANKS > 1) ? BANK_BITS : 1;
  localparam integer SET_W = $clog2(SETS_PER_BANK);
  localparam integer TAG_W = LINE_W - BANK_BITS - SET_W;
  localparam integer WAY_W = $clog2(NUM_WAYS);
  localparam integer ENTRY_W = $clog2(REQ_ENTRIES);
  localparam integer PART_W = `HW_L2_PART_W;
  localparam integer GROUP_W = `HW_L2_GROUP_W;
  localparam integer NUM_GROUPS = `HW_L2_NUM_GROUPS;
  localparam integer INDEX_W = `HW_L2_M_INDEX_W;
  localparam integer COUNT_W = `HW_L2_COUNT_W;
  localparam integer WIN_SLOTS = `HW_L2_WIN_SLOTS;
  localparam integer POISON_W = `HW_L2_POISON_W;
  localparam integer DATA_W = `HW_L2_S_DATA_W;
  localparam integer WAIT_W = $clog2(MSHRS_PER_BANK + 1);
  localparam integer STRB_W = `HW_L2_S_STRB_W;
  localparam integer ID_W = `HW_L2_S_ID_W;
  localparam integer OP_W = `HW_L2_OP_W;
  localparam integer OUT_W = `HW_L2_OUT_W;
  localparam integer CHARGE_W = `HW_L2_CHARGE_W;
  localparam integer WEIGHT_W = 4;

  // ===========================================================================
  // Ingress and admission
  // ===========================================================================
  wire                                       req_valid;
  wire [                        ENTRY_W-1:0] req_entry;
  wire                                       req_write;
  wire [                         PART_W-1:0] req_partition;
  wire [                           ID_W-1:0] req_id;
  wire [                         LINE_W-1:0] req_line;
  wire [                         BANK_W-1:0] req_bank;
  wire [                          SET_W-1:0] req_set;
  wire [                          TAG_W-1:0] req_tag;
  wire                                       wdata_valid;
  wire [                        ENTRY_W-1:0] wdata_entry;
  wire                                       wdb_rd_en;
  wire [                        ENTRY_W-1:0] wdb_rd_entry;
  wire [                         DATA_W-1:0] wdb_rd_data;
  wire [                         STRB_W-1:0] wdb_rd_strb;
  wire                                       done_valid;
  wire [                        ENTRY_W-1:0] done_entry;

  // Bank responses
  wire [                      NUM_BANKS-1:0] rsp_valid;
  wire [                      NUM_BANKS-1:0] rsp_ready;
  wire [              NUM_BANKS*ENTRY_W-1:0] rsp_entry;
  wire [                    NUM_BANKS*2-1:0] rsp_resp;
  wire [               NUM_BANKS*DATA_W-1:0] rsp_data;

  // Dispatch
  wire [                      NUM_BANKS-1:0] op_valid;
  wire [                      NUM_BANKS-1:0] op_ready;
  wire [              NUM_BANKS*ENTRY_W-1:0] op_entry;
  wire [                 NUM_BANKS*OP_W-1:0] op_code;
  wire [               NUM_BANKS*PART_W-1:0] op_partition;
  wire [                NUM_BANKS*SET_W-1:0] op_set;
  wire [                NUM_BANKS*TAG_W-1:0] op_tag;
  wire [                      NUM_BANKS-1:0] op_grant;
  wire [                      NUM_BANKS-1:0] op_latency;
  wire [                      NUM_BANKS-1:0] op_urgent;

  // Outcomes and window export
  wire [                      NUM_BANKS-1:0] out_valid;
  wire [              NUM_BANKS*ENTRY_W-1:0] out_entry;
  wire [                NUM_BANKS*OUT_W-1:0] out_code;
  wire [              NUM_BANKS*INDEX_W-1:0] out_index;
  wire [            NUM_BANKS*WIN_SLOTS-1:0] window_valid;
  wire [      NUM_BANKS*WIN_SLOTS*SET_W-1:0] window_set;

  // Slot state, wake and releases
  wire [                      NUM_BANKS-1:0] free_valid;
  wire [               NUM_BANKS*PART_W-1:0] free_partition;
  wire [              NUM_BANKS*INDEX_W-1:0] free_mshr;
  wire [       NUM_BANKS*NUM_PARTITIONS-1:0] port_waiting;
  wire [NUM_BANKS*NUM_PARTITIONS*WAIT_W-1:0] wait_count;
  wire [                 NUM_PARTITIONS-1:0] share_hold;
  wire [               2*NUM_PARTITIONS-1:0] share_owed;
  wire [                      NUM_BANKS-1:0] wbb_free;
  wire [                      NUM_BANKS-1:0] wake_valid;
  wire [               NUM_BANKS*PART_W-1:0] wake_partition;
  wire [                      NUM_BANKS-1:0] release_mshr_valid;
  wire [              NUM_BANKS*INDEX_W-1:0] release_mshr;
  wire [                      NUM_BANKS-1:0] release_wbb_valid;
  wire [              NUM_BANKS*INDEX_W-1:0] release_wbb;

  // Monitor feed, occupancy, lookup counts and charges to the utility monitors
  wire                                       mon_valid;
  wire [                        GROUP_W-1:0] mon_group;
  wire [                         BANK_W-1:0] mon_bank;
  wire [                          SET_W-1:0] mon_set;
  wire [                          TAG_W-1:0] mon_tag;
  wire [                      NUM_BANKS-1:0] occ_valid;
  wire [                      NUM_BANKS-1:0] occ_old_valid;
  wire [               NUM_BANKS*PART_W-1:0] occ_old_owner;
  wire [                      NUM_BANKS-1:0] occ_new_valid;
  wire [               NUM_BANKS*PART_W-1:0] occ_new_owner;
  wire [                      NUM_BANKS-1:0] count_valid;
  wire [               NUM_BANKS*PART_W-1:0] count_partition;
  wire [                      NUM_BANKS-1:0] count_miss;
  wire                                       charge_rd_valid;
  wire [                         PART_W-1:0] charge_rd_partition;
  wire                                       charge_wr_valid;
  wire [                         PART_W-1:0] charge_wr_partition;
  wire [                     NUM_GROUPS-1:0] group_clear;
  wire [               9*NUM_PARTITIONS-1:0] cfg_bw_min;
  wire [               9*NUM_PARTITIONS-1:0] cfg_bw_max;
  wire [                                7:0] cfg_burst;

  // Activity and settings of the allocator
  wire                                       act_valid;
  wire [                         PART_W-1:0] act_partition;
  wire [         COUNT_W*NUM_PARTITIONS-1:0] cfg_floor;
  wire [         COUNT_W*NUM_PARTITIONS-1:0] cfg_ceiling;
  wire                                       cfg_alloc_enable;
  wire                                       cfg_alloc_mode;
  wire [                               31:0] cfg_epoch_length;
  wire                                       epoch_restart;

  // ===========================================================================
  // Memory port and miss units
  // ===========================================================================
  localparam integer RD_CANDIDATES = NUM_BANKS * MSHRS_PER_BANK;
  localparam integer WR_CANDIDATES = NUM_BANKS * WBB_ENTRIES;

  wire [          RD_CANDIDATES-1:0] rd_pending;
  wire [   RD_CANDIDATES*PART_W-1:0] rd_partition;
  wire [   RD_CANDIDATES*LINE_W-1:0] rd_line;
  wire                               rd_issue_valid;
  wire [                 BANK_W-1:0] rd_issue_bank;
  wire [                INDEX_W-1:0] rd_issue_mshr;
  wire [          WR_CANDIDATES-1:0] wr_pending;
  wire [   WR_CANDIDATES*PART_W-1:0] wr_partition;
  wire [ WR_CANDIDATES*CHARGE_W-1:0] wr_charge;
  wire [   WR_CANDIDATES*LINE_W-1:0] wr_line;
  wire [          WR_CANDIDATES-1:0] wr_forced;
  wire [              NUM_BANKS-1:0] wr_force;
  wire [      NUM_BANKS*INDEX_W-1:0] wr_force_entry;
  wire                               wr_issue_valid;
  wire [                 BANK_W-1:0] wr_issue_bank;
  wire [                INDEX_W-1:0] wr_issue_entry;
  wire [              NUM_BANKS-1:0] wdat_req_valid;
  wire [              NUM_BANKS-1:0] wdat_req_ready;
  wire [                INDEX_W-1:0] wdat_req_entry;
  wire [              NUM_BANKS-1:0] wdat_valid;
  wire [       NUM_BANKS*DATA_W-1:0] wdat_data;
  wire [       NUM_BANKS*STRB_W-1:0] wdat_strb;
  wire [              NUM_BANKS-1:0] mem_fill_valid;
  wire [                INDEX_W-1:0] mem_fill_mshr;
  wire                               mem_fill_beat;
  wire [        `HW_L2_M_DATA_W-1:0] mem_fill_data;
  wire [                        1:0] mem_fill_resp;
  wire [              NUM_BANKS-1:0] wr_done_valid;
  wire [                INDEX_W-1:0] wr_done_entry;
  wire [                        1:0] wr_done_resp;
  wire                               werr_valid;
  wire [                 LINE_W-1:0] werr_line;
  wire [                        1:0] werr_resp;

  // ===========================================================================
  // Control unit settings and reports
  // ===========================================================================
  wire [         NUM_PARTITIONS-1:0] cfg_latency_class;
  wire [         NUM_PARTITIONS-1:0] cfg_strict;
  wire [NUM_PARTITIONS*WEIGHT_W-1:0] cfg_weight;
  wire [ COUNT_W*NUM_PARTITIONS-1:0] cfg_mshr_min;
  wire [ COUNT_W*NUM_PARTITIONS-1:0] cfg_mshr_max;
  wire [       8*NUM_PARTITIONS-1:0] cfg_req_limit;
  wire [NUM_WAYS*NUM_PARTITIONS-1:0] cfg_part_mask;
  wire [                        7:0] cfg_req_reserve;
  wire [      PART_W*NUM_GROUPS-1:0] cfg_group_partition;
  wire [             NUM_GROUPS-1:0] cfg_group_enable;
  wire                               cfg_init_done;
  wire                               commit_hold;
  wire [              NUM_BANKS-1:0] commit_drained;
  wire [              NUM_BANKS-1:0] ecc_valid;
  wire [       NUM_BANKS*LINE_W-1:0] ecc_line;
  wire [        NUM_BANKS*SET_W-1:0] ecc_set;
  wire [        NUM_BANKS*WAY_W-1:0] ecc_way;
  wire [              NUM_BANKS-1:0] ecc_corr_valid;
  wire [              NUM_BANKS-1:0] bank_init_done;

  // Walker set ops and completion marks
  wire [              NUM_BANKS-1:0] walk_valid;
  wire [              NUM_BANKS-1:0] walk_ready;
  wire [        NUM_BANKS*SET_W-1:0] walk_set;
  wire [      `HW_L2_MAINT_OP_W-1:0] walk_op;
  wire [         `HW_L2_SCOPE_W-1:0] walk_rule;
  wire [                  WAY_W-1:0] walk_way;
  wire [                 LINE_W-1:0] walk_base;
  wire [                 LINE_W-1:0] walk_limit;
  wire [                 PART_W-1:0] walk_partition;
  wire [              NUM_BANKS-1:0] walk_done_valid;
  wire [              NUM_BANKS-1:0] walk_done_again;
  wire                               mark_valid;
  wire                               mark_clean;
  wire [              NUM_BANKS-1:0] mark_busy;

  // Counter reads
  wire                               counter_rd_valid;
  wire [                       10:0] counter_rd_addr;
  wire [                       31:0] counter_rd_data;

  // Allocator epochs, runs and apply
  wire                               epoch_valid;
  wire                               run_start;
  wire                               run_done;
  wire                               run_infeasible;
  wire                               running;
  wire [NUM_WAYS*NUM_PARTITIONS-1:0] result_mask;
  wire                               apply_valid;
  wire                               apply_ready;

  // ===========================================================================
  // Ingress
  // ===========================================================================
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
      .s_axi_awlock       (s_axi_awlock),
      .s_axi_awcache      (s_axi_awcache),
      .s_axi_awprot       (s_axi_awprot),
      .s_axi_awqos        (s_axi_awqos),
      .s_axi_awuser       (s_axi_awuser),
      .s_axi_wvalid       (s_axi_wvalid),
      .s_axi_wready       (s_axi_wready),
      .s_axi_wdata        (s_axi_wdata),
      .s_axi_wstrb        (s_axi_wstrb),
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
      .s_axi_arlock       (s_axi_arlock),
      .s_axi_arcache      (s_axi_arcache),
      .s_axi_arprot       (s_axi_arprot),
      .s_axi_arqos        (s_axi_arqos),
      .s_axi_aruser       (s_axi_aruser),
      .s_axi_rvalid       (s_axi_rvalid),
      .s_axi_rready       (s_axi_rready),
      .s_axi_rid          (s_axi_rid),
      .s_axi_rdata        (s_axi_rdata),
      .s_axi_rresp        (s_axi_rresp),
      .s_axi_rlast        (s_axi_rlast),
      .s_axi_part_full    (s_axi_part_full),
      .m_req_valid        (req_valid),
      .m_req_entry        (req_entry),
      .m_req_write        (req_write),
      .m_req_partition    (req_partition),
      .m_req_id           (req_id),
      .m_req_line         (req_line),
      .m_req_bank         (req_bank),
      .m_req_set          (req_set),
      .m_req_tag          (req_tag),
      .m_wdata_valid      (wdata_valid),
      .m_wdata_entry      (wdata_entry),
      .s_wdb_rd_en        (wdb_rd_en),
      .s_wdb_rd_entry     (wdb_rd_entry),
      .s_wdb_rd_data      (wdb_rd_data),
      .s_wdb_rd_strb      (wdb_rd_strb),
      .s_rsp_valid        (rsp_valid),
      .s_rsp_ready        (rsp_ready),
      .s_rsp_entry        (rsp_entry),
      .s_rsp_resp         (rsp_resp),
      .s_rsp_data         (rsp_data),
      .m_done_valid       (done_valid),
      .m_done_entry       (done_entry),
      .m_act_valid        (act_valid),
      .m_act_partition    (act_partition),
      .m_mon_valid        (mon_valid),
      .m_mon_group        (mon_group),
      .m_mon_bank         (mon_bank),
      .m_mon_set          (mon_set),
      .m_mon_tag          (mon_tag),
      .cfg_latency_class  (cfg_latency_class),
      .cfg_req_limit      (cfg_req_limit),
      .cfg_req_reserve    (cfg_req_reserve),
      .cfg_group_partition(cfg_group_partition),
      .cfg_group_enable   (cfg_group_enable)
  );

  // ===========================================================================
  // Admission
  // ===========================================================================
  hw_l2_admit #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_WAYS      (NUM_WAYS),
      .WBB_ENTRIES   (WBB_ENTRIES),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .REQ_ENTRIES   (REQ_ENTRIES),
      .ADDR_WIDTH    (ADDR_WIDTH)
  ) u_admit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_req_valid         (req_valid),
      .s_req_entry         (req_entry),
      .s_req_write         (req_write),
      .s_req_partition     (req_partition),
      .s_req_id            (req_id),
      .s_req_line          (req_line),
      .s_req_bank          (req_bank),
      .s_req_set           (req_set),
      .s_req_tag           (req_tag),
      .s_wdata_valid       (wdata_valid),
      .s_wdata_entry       (wdata_entry),
      .m_wdb_rd_en         (wdb_rd_en),
      .m_wdb_rd_entry      (wdb_rd_entry),
      .s_done_valid        (done_valid),
      .s_done_entry        (done_entry),
      .m_op_valid          (op_valid),
      .m_op_ready          (op_ready),
      .m_op_entry          (op_entry),
      .m_op_code           (op_code),
      .m_op_partition      (op_partition),
      .m_op_set            (op_set),
      .m_op_tag            (op_tag),
      .m_op_grant          (op_grant),
      .m_op_latency        (op_latency),
      .m_op_urgent         (op_urgent),
      .s_out_valid         (out_valid),
      .s_out_entry         (out_entry),
      .s_out_code          (out_code),
      .s_out_index         (out_index),
      .s_window_valid      (window_valid),
      .s_window_set        (window_set),
      .s_free_valid        (free_valid),
      .s_free_partition    (free_partition),
      .s_free_mshr         (free_mshr),
      .s_port_waiting      (port_waiting),
      .s_wbb_free          (wbb_free),
      .s_wake_valid        (wake_valid),
      .s_wake_partition    (wake_partition),
      .s_release_mshr_valid(release_mshr_valid),
      .s_release_mshr      (release_mshr),
      .s_release_wbb_valid (release_wbb_valid),
      .s_release_wbb       (release_wbb),
      .cfg_latency_class   (cfg_latency_class),
      .cfg_weight          (cfg_weight),
      .cfg_mshr_min        (cfg_mshr_min),
      .cfg_mshr_max        (cfg_mshr_max),
      .cfg_init_done       (cfg_init_done)
  );

  // ===========================================================================
  // Banks and miss units
  // ===========================================================================
  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      // CAM request and results
      wire                     cam_valid;
      wire [        SET_W-1:0] cam_set;
      wire [        TAG_W-1:0] cam_tag;
      wire [       PART_W-1:0] cam_partition;
      wire                     cam_wbb_need;
      wire                     cam_mark;
      wire                     cam_mark_clean;
      wire                     cam_live_valid;
      wire [      INDEX_W-1:0] cam_live_mshr;
      wire                     cam_live_target_free;
      wire                     cam_noinstall_valid;
      wire [      INDEX_W-1:0] cam_noinstall_mshr;
      wire                     cam_noinstall_target_free;
      wire                     cam_victim_valid;
      wire [      INDEX_W-1:0] cam_victim_mshr;
      wire [        WAY_W-1:0] cam_victim_way;
      wire                     cam_wbb_valid;
      wire [      INDEX_W-1:0] cam_wbb_entry;
      wire                     cam_wbb_full;
      wire                     cam_wbb_granted;

      // Next MSHR and allocation
      wire                     next_mshr_valid;
      wire [      INDEX_W-1:0] next_mshr;
      wire                     alloc_valid;
      wire [      INDEX_W-1:0] alloc_mshr;
      wire [      ENTRY_W-1:0] alloc_entry;
      wire                     alloc_write;
      wire                     alloc_latency;
      wire [       PART_W-1:0] alloc_partition;
      wire [        SET_W-1:0] alloc_set;
      wire [        TAG_W-1:0] alloc_tag;
      wire                     alloc_bypass;
      wire [        WAY_W-1:0] alloc_way;
      wire                     alloc_supersede;
      wire                     alloc_victim_valid;
      wire [        TAG_W-1:0] alloc_victim_tag;
      wire                     alloc_victim_dirty;
      wire [ `HW_L2_SRC_W-1:0] alloc_source;
      wire [      INDEX_W-1:0] alloc_copy_mshr;
      wire [       DATA_W-1:0] alloc_wdata;
      wire [       STRB_W-1:0] alloc_wstrb;

      // Merge, victim update and WBB wait notice
      wire                     merge_valid;
      wire [      INDEX_W-1:0] merge_mshr;
      wire [      ENTRY_W-1:0] merge_entry;
      wire                     merge_latency;
      wire                     merge_write;
      wire [       DATA_W-1:0] merge_wdata;
      wire [       STRB_W-1:0] merge_wstrb;
      wire                     victim_dirty_valid;
      wire [      INDEX_W-1:0] victim_dirty_mshr;
      wire                     wbb_wait_valid;
      wire                     wbb_wait_retry;
      wire [      INDEX_W-1:0] wbb_wait_entry;
      wire [       PART_W-1:0] wbb_wait_partition;

      // Victim copy and forwarding read
      wire                     copy_valid;
      wire [      INDEX_W-1:0] copy_mshr;
      wire [       DATA_W-1:0] copy_data;
      wire [     POISON_W-1:0] copy_poison;
      wire                     forward_valid;
      wire [      INDEX_W-1:0] forward_entry;
      wire [       DATA_W-1:0] forward_data;
      wire [     POISON_W-1:0] forward_poison;

      // Fill op and completion
      wire                     fill_op_valid;
      wire                     fill_op_ready;
      wire [      INDEX_W-1:0] fill_op_mshr;
      wire [        SET_W-1:0] fill_op_set;
      wire [        TAG_W-1:0] fill_op_tag;
      wire [       PART_W-1:0] fill_op_partition;
      wire                     fill_op_has_way;
      wire [        WAY_W-1:0] fill_op_way;
      wire                     fill_op_error;
      wire                     fill_op_dirty;
      wire                     fill_op_clean;
      wire                     fill_op_victim_valid;
      wire [        TAG_W-1:0] fill_op_victim_tag;
      wire                     fill_op_victim_dirty;
      wire [       DATA_W-1:0] fill_op_data;
      wire [     POISON_W-1:0] fill_op_poison;
      wire                     fill_done_valid;
      wire [      INDEX_W-1:0] fill_done_mshr;
      wire                     fill_done_installed;

      // WBB push
      wire                     wbb_push_valid;
      wire [`HW_L2_PUSH_W-1:0] wbb_push_kind;
      wire [      INDEX_W-1:0] wbb_push_mshr;
      wire [        SET_W-1:0] wbb_push_set;
      wire [        TAG_W-1:0] wbb_push_tag;
      wire [       PART_W-1:0] wbb_push_partition;
      wire [       DATA_W-1:0] wbb_push_data;
      wire [       STRB_W-1:0] wbb_push_strb;
      wire [     POISON_W-1:0] wbb_push_poison;
      wire [              1:0] wbb_cancel;

      // Answers
      wire                     answer_valid;
      wire                     answer_ready;
      wire [      ENTRY_W-1:0] answer_entry;
      wire [              1:0] answer_resp;
      wire [       DATA_W-1:0] answer_data;
      wire                     answer_latency;

      hw_l2_bank #(
          .NUM_BANKS     (NUM_BANKS),
          .BANK_INDEX    (bank),
          .NUM_WAYS      (NUM_WAYS),
          .SETS_PER_BANK (SETS_PER_BANK),
          .NUM_PARTITIONS(NUM_PARTITIONS),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .MSHR_TARGETS  (MSHR_TARGETS),
          .WBB_ENTRIES   (WBB_ENTRIES),
          .REQ_ENTRIES   (REQ_ENTRIES),
          .ADDR_WIDTH    (ADDR_WIDTH)
      ) u_bank (
          .clk                        (clk),
          .rst_n                      (rst_n),
          // Dispatch and write data
          .s_op_valid                 (op_valid[bank]),
          .s_op_ready                 (op_ready[bank]),
          .s_op_entry                 (op_entry[bank*ENTRY_W+:ENTRY_W]),
          .s_op_code                  (op_code[bank*OP_W+:OP_W]),
          .s_op_partition             (op_partition[bank*PART_W+:PART_W]),
          .s_op_set                   (op_set[bank*SET_W+:SET_W]),
          .s_op_tag                   (op_tag[bank*TAG_W+:TAG_W]),
          .s_op_grant                 (op_grant[bank]),
          .s_op_latency               (op_latency[bank]),
          .s_op_urgent                (op_urgent[bank]),
          .s_op_wdata                 (wdb_rd_data),
          .s_op_wstrb                 (wdb_rd_strb),
          // Outcomes and window export
          .m_out_valid                (out_valid[bank]),
          .m_out_entry                (out_entry[bank*ENTRY_W+:ENTRY_W]),
          .m_out_code                 (out_code[bank*OUT_W+:OUT_W]),
          .m_out_index                (out_index[bank*INDEX_W+:INDEX_W]),
          .m_window_valid             (window_valid[bank*WIN_SLOTS+:WIN_SLOTS]),
          .m_window_set               (window_set[bank*WIN_SLOTS*SET_W+:WIN_SLOTS*SET_W]),
          // Response port
          .m_rsp_valid                (rsp_valid[bank]),
          .m_rsp_ready                (rsp_ready[bank]),
          .m_rsp_entry                (rsp_entry[bank*ENTRY_W+:ENTRY_W]),
          .m_rsp_resp                 (rsp_resp[bank*2+:2]),
          .m_rsp_data                 (rsp_data[bank*DATA_W+:DATA_W]),
          // CAM
          .m_cam_valid                (cam_valid),
          .m_cam_set                  (cam_set),
          .m_cam_tag                  (cam_tag),
          .m_cam_partition            (cam_partition),
          .m_cam_wbb_need             (cam_wbb_need),
          .m_cam_mark                 (cam_mark),
          .m_cam_mark_clean           (cam_mark_clean),
          .m_cam_live_valid           (cam_live_valid),
          .m_cam_live_mshr            (cam_live_mshr),
          .m_cam_live_target_free     (cam_live_target_free),
          .m_cam_noinstall_valid      (cam_noinstall_valid),
          .m_cam_noinstall_mshr       (cam_noinstall_mshr),
          .m_cam_noinstall_target_free(cam_noinstall_target_free),
          .m_cam_victim_valid         (cam_victim_valid),
          .m_cam_victim_mshr          (cam_victim_mshr),
          .m_cam_victim_way           (cam_victim_way),
          .m_cam_wbb_valid            (cam_wbb_valid),
          .m_cam_wbb_entry            (cam_wbb_entry),
          .m_cam_wbb_full             (cam_wbb_full),
          .m_cam_wbb_granted          (cam_wbb_granted),
          // Allocation
          .s_next_mshr_valid          (next_mshr_valid),
          .s_next_mshr                (next_mshr),
          .m_alloc_valid              (alloc_valid),
          .m_alloc_mshr               (alloc_mshr),
          .m_alloc_entry              (alloc_entry),
          .m_alloc_write              (alloc_write),
          .m_alloc_latency            (alloc_latency),
          .m_alloc_partition          (alloc_partition),
          .m_alloc_set                (alloc_set),
          .m_alloc_tag                (alloc_tag),
          .m_alloc_bypass             (alloc_bypass),
          .m_alloc_way                (alloc_way),
          .m_alloc_supersede          (alloc_supersede),
          .m_alloc_victim_valid       (alloc_victim_valid),
          .m_alloc_victim_tag         (alloc_victim_tag),
          .m_alloc_victim_dirty       (alloc_victim_dirty),
          .m_alloc_source             (alloc_source),
          .m_alloc_copy_mshr          (alloc_copy_mshr),
          .m_alloc_wdata              (alloc_wdata),
          .m_alloc_wstrb              (alloc_wstrb),
          // Merge, victim update, WBB wait
          .m_merge_valid              (merge_valid),
          .m_merge_mshr               (merge_mshr),
          .m_merge_entry              (merge_entry),
          .m_merge_latency            (merge_latency),
          .m_merge_write              (merge_write),
          .m_merge_wdata              (merge_wdata),
          .m_merge_wstrb              (merge_wstrb),
          .m_victim_dirty_valid       (victim_dirty_valid),
          .m_victim_dirty_mshr        (victim_dirty_mshr),
          .m_wbb_wait_valid           (wbb_wait_valid),
          .m_wbb_wait_retry           (wbb_wait_retry),
          .m_wbb_wait_entry           (wbb_wait_entry),
          .m_wbb_wait_partition       (wbb_wait_partition),
          // Copy and forwarding
          .m_copy_valid               (copy_valid),
          .m_copy_mshr                (copy_mshr),
          .m_copy_data                (copy_data),
          .m_copy_poison              (copy_poison),
          .m_forward_valid            (forward_valid),
          .m_forward_entry            (forward_entry),
          .m_forward_data             (forward_data),
          .m_forward_poison           (forward_poison),
          // Fill op and completion
          .s_fill_op_valid            (fill_op_valid),
          .s_fill_op_ready            (fill_op_ready),
          .s_fill_op_mshr             (fill_op_mshr),
          .s_fill_op_set              (fill_op_set),
          .s_fill_op_tag              (fill_op_tag),
          .s_fill_op_partition        (fill_op_partition),
          .s_fill_op_has_way          (fill_op_has_way),
          .s_fill_op_way              (fill_op_way),
          .s_fill_op_error            (fill_op_error),
          .s_fill_op_dirty            (fill_op_dirty),
          .s_fill_op_clean            (fill_op_clean),
          .s_fill_op_victim_valid     (fill_op_victim_valid),
          .s_fill_op_victim_tag       (fill_op_victim_tag),
          .s_fill_op_victim_dirty     (fill_op_victim_dirty),
          .s_fill_op_data             (fill_op_data),
          .s_fill_op_poison           (fill_op_poison),
          .m_fill_done_valid          (fill_done_valid),
          .m_fill_done_mshr           (fill_done_mshr),
          .m_fill_done_installed      (fill_done_installed),
          // WBB push
          .m_wbb_push_valid           (wbb_push_valid),
          .m_wbb_push_kind            (wbb_push_kind),
          .m_wbb_push_mshr            (wbb_push_mshr),
          .m_wbb_push_set             (wbb_push_set),
          .m_wbb_push_tag             (wbb_push_tag),
          .m_wbb_push_partition       (wbb_push_partition),
          .m_wbb_push_data            (wbb_push_data),
          .m_wbb_push_strb            (wbb_push_strb),
          .m_wbb_push_poison          (wbb_push_poison),
          .m_wbb_cancel               (wbb_cancel),
          // Answers
          .s_answer_valid             (answer_valid),
          .s_answer_ready             (answer_ready),
          .s_answer_entry             (answer_entry),
          .s_answer_resp              (answer_resp),
          .s_answer_data              (answer_data),
          .s_answer_latency           (answer_latency),
          // Occupancy and lookup counts
          .m_occ_valid                (occ_valid[bank]),
          .m_occ_old_valid            (occ_old_valid[bank]),
          .m_occ_old_owner            (occ_old_owner[bank*PART_W+:PART_W]),
          .m_occ_new_valid            (occ_new_valid[bank]),
          .m_occ_new_owner            (occ_new_owner[bank*PART_W+:PART_W]),
          .m_count_valid              (count_valid[bank]),
          .m_count_partition          (count_partition[bank*PART_W+:PART_W]),
          .m_count_miss               (count_miss[bank]),
          // Walker
          .s_walk_valid               (walk_valid[bank]),
          .s_walk_ready               (walk_ready[bank]),
          .s_walk_set                 (walk_set[bank*SET_W+:SET_W]),
          .s_walk_op                  (walk_op),
          .s_walk_rule                (walk_rule),
          .s_walk_way                 (walk_way),
          .s_walk_base                (walk_base),
          .s_walk_limit               (walk_limit),
          .s_walk_partition           (walk_partition),
          .s_walk_done_valid          (walk_done_valid[bank]),
          .s_walk_done_again          (walk_done_again[bank]),
          // Commit, configuration, errors, initialization
          .s_commit_hold              (commit_hold),
          .s_commit_drained           (commit_drained[bank]),
          .cfg_part_mask              (cfg_part_mask),
          .cfg_strict                 (cfg_strict),
          .m_ecc_valid                (ecc_valid[bank]),
          .m_ecc_line                 (ecc_line[bank*LINE_W+:LINE_W]),
          .m_ecc_set                  (ecc_set[bank*SET_W+:SET_W]),
          .m_ecc_way                  (ecc_way[bank*WAY_W+:WAY_W]),
          .m_ecc_corr_valid           (ecc_corr_valid[bank]),
          .m_bank_init_done           (bank_init_done[bank])
      );

      hw_l2_miss #(
          .NUM_BANKS     (NUM_BANKS),
          .BANK_INDEX    (bank),
          .NUM_WAYS      (NUM_WAYS),
          .SETS_PER_BANK (SETS_PER_BANK),
          .NUM_PARTITIONS(NUM_PARTITIONS),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .MSHR_TARGETS  (MSHR_TARGETS),
          .WBB_ENTRIES   (WBB_ENTRIES),
          .REQ_ENTRIES   (REQ_ENTRIES),
          .ADDR_WIDTH    (ADDR_WIDTH)
      ) u_miss (
          .clk(clk),
          .rst_n(rst_n),
          // CAM
          .s_cam_valid(cam_valid),
          .s_cam_set(cam_set),
          .s_cam_tag(cam_tag),
          .s_cam_partition(cam_partition),
          .s_cam_wbb_need(cam_wbb_need),
          .s_cam_mark(cam_mark),
          .s_cam_mark_clean(cam_mark_clean),
          .s_cam_live_valid(cam_live_valid),
          .s_cam_live_mshr(cam_live_mshr),
          .s_cam_live_target_free(cam_live_target_free),
          .s_cam_noinstall_valid(cam_noinstall_valid),
          .s_cam_noinstall_mshr(cam_noinstall_mshr),
          .s_cam_noinstall_target_free(cam_noinstall_target_free),
          .s_cam_victim_valid(cam_victim_valid),
          .s_cam_victim_mshr(cam_victim_mshr),
          .s_cam_victim_way(cam_victim_way),
          .s_cam_wbb_valid(cam_wbb_valid),
          .s_cam_wbb_entry(cam_wbb_entry),
          .s_cam_wbb_full(cam_wbb_full),
          .s_cam_wbb_granted(cam_wbb_granted),
          // Allocation
          .m_next_mshr_valid(next_mshr_valid),
          .m_next_mshr(next_mshr),
          .s_alloc_valid(alloc_valid),
          .s_alloc_mshr(alloc_mshr),
          .s_alloc_entry(alloc_entry),
          .s_alloc_write(alloc_write),
          .s_alloc_latency(alloc_latency),
          .s_alloc_partition(alloc_partition),
          .s_alloc_set(alloc_set),
          .s_alloc_tag(alloc_tag),
          .s_alloc_bypass(alloc_bypass),
          .s_alloc_way(alloc_way),
          .s_alloc_supersede(alloc_supersede),
          .s_alloc_victim_valid(alloc_victim_valid),
          .s_alloc_victim_tag(alloc_victim_tag),
          .s_alloc_victim_dirty(alloc_victim_dirty),
          .s_alloc_source(alloc_source),
          .s_alloc_copy_mshr(alloc_copy_mshr),
          .s_alloc_wdata(alloc_wdata),
          .s_alloc_wstrb(alloc_wstrb),
          // Merge, victim update, WBB wait
          .s_merge_valid(merge_valid),
          .s_merge_mshr(merge_mshr),
          .s_merge_entry(merge_entry),
          .s_merge_latency(merge_latency),
          .s_merge_write(merge_write),
          .s_merge_wdata(merge_wdata),
          .s_merge_wstrb(merge_wstrb),
          .s_victim_dirty_valid(victim_dirty_valid),
          .s_victim_dirty_mshr(victim_dirty_mshr),
          .s_wbb_wait_valid(wbb_wait_valid),
          .s_wbb_wait_retry(wbb_wait_retry),
          .s_wbb_wait_entry(wbb_wait_entry),
          .s_wbb_wait_partition(wbb_wait_partition),
          // Copy and forwarding
          .s_copy_valid(copy_valid),
          .s_copy_mshr(copy_mshr),
          .s_copy_data(copy_data),
          .s_copy_poison(copy_poison),
          .s_forward_valid(forward_valid),
          .s_forward_entry(forward_entry),
          .s_forward_data(forward_data),
          .s_forward_poison(forward_poison),
          // Fill op and completion
          .m_fill_op_valid(fill_op_valid),
          .m_fill_op_ready(fill_op_ready),
          .m_fill_op_mshr(fill_op_mshr),
          .m_fill_op_set(fill_op_set),
          .m_fill_op_tag(fill_op_tag),
          .m_fill_op_partition(fill_op_partition),
          .m_fill_op_has_way(fill_op_has_way),
          .m_fill_op_way(fill_op_way),
          .m_fill_op_error(fill_op_error),
          .m_fill_op_dirty(fill_op_dirty),
          .m_fill_op_clean(fill_op_clean),
          .m_fill_op_victim_valid(fill_op_victim_valid),
          .m_fill_op_victim_tag(fill_op_victim_tag),
          .m_fill_op_victim_dirty(fill_op_victim_dirty),
          .m_fill_op_data(fill_op_data),
          .m_fill_op_poison(fill_op_poison),
          .s_fill_done_valid(fill_done_valid),
          .s_fill_done_mshr(fill_done_mshr),
          .s_fill_done_installed(fill_done_installed),
          // WBB push
          .s_wbb_push_valid(wbb_push_valid),
          .s_wbb_push_kind(wbb_push_kind),
          .s_wbb_push_mshr(wbb_push_mshr),
          .s_wbb_push_set(wbb_push_set),
          .s_wbb_push_tag(wbb_push_tag),
          .s_wbb_push_partition(wbb_push_partition),
          .s_wbb_push_data(wbb_push_data),
          .s_wbb_push_strb(wbb_push_strb),
          .s_wbb_push_poison(wbb_push_poison),
          .s_wbb_cancel(wbb_cancel),
          // Answers
          .m_answer_valid(answer_valid),
          .m_answer_ready(answer_ready),
          .m_answer_entry(answer_entry),
          .m_answer_resp(answer_resp),
          .m_answer_data(answer_data),
          .m_answer_latency(answer_latency),
          // Slot state, wake and releases
          .m_free_valid(free_valid[bank]),
          .m_free_partition(free_partition[bank*PART_W+:PART_W]),
          .m_free_mshr(free_mshr[bank*INDEX_W+:INDEX_W]),
          .m_port_waiting(port_waiting[bank*NUM_PARTITIONS+:NUM_PARTITIONS]),
          .m_wbb_free(wbb_free[bank]),
          .m_wake_valid(wake_valid[bank]),
          .m_wake_partition(wake_partition[bank*PART_W+:PART_W]),
          .m_release_mshr_valid(release_mshr_valid[bank]),
          .m_release_mshr(release_mshr[bank*INDEX_W+:INDEX_W]),
          .m_release_wbb_valid(release_wbb_valid[bank]),
          .m_release_wbb(release_wbb[bank*INDEX_W+:INDEX_W]),
          // Share hold
          .m_wait_count(wait_count[bank*NUM_PARTITIONS*WAIT_W+:NUM_PARTITIONS*WAIT_W]),
          .s_share_hold(share_hold),
          .s_share_owed(share_owed),
          // Read candidates
          .m_rd_pending(rd_pending[bank*MSHRS_PER_BANK+:MSHRS_PER_BANK]),
          .m_rd_partition(rd_partition[bank*MSHRS_PER_BANK*PART_W+:MSHRS_PER_BANK*PART_W]),
          .m_rd_line(rd_line[bank*MSHRS_PER_BANK*LINE_W+:MSHRS_PER_BANK*LINE_W]),
          .s_rd_issue_valid(rd_issue_valid),
          .s_rd_issue_bank(rd_issue_bank),
          .s_rd_issue_mshr(rd_issue_mshr),
          // Write candidates
          .m_wr_pending(wr_pending[bank*WBB_ENTRIES+:WBB_ENTRIES]),
          .m_wr_partition(wr_partition[bank*WBB_ENTRIES*PART_W+:WBB_ENTRIES*PART_W]),
          .m_wr_charge(wr_charge[bank*WBB_ENTRIES*CHARGE_W+:WBB_ENTRIES*CHARGE_W]),
          .m_wr_line(wr_line[bank*WBB_ENTRIES*LINE_W+:WBB_ENTRIES*LINE_W]),
          .m_wr_forced(wr_forced[bank*WBB_ENTRIES+:WBB_ENTRIES]),
          .m_wr_force(wr_force[bank]),
          .m_wr_force_entry(wr_force_entry[bank*INDEX_W+:INDEX_W]),
          .s_wr_issue_valid(wr_issue_valid),
          .s_wr_issue_bank(wr_issue_bank),
          .s_wr_issue_entry(wr_issue_entry),
          // Write data
          .s_wdat_req_valid(wdat_req_valid[bank]),
          .s_wdat_req_ready(wdat_req_ready[bank]),
          .s_wdat_req_entry(wdat_req_entry),
          .m_wdat_valid(wdat_valid[bank]),
          .m_wdat_data(wdat_data[bank*DATA_W+:DATA_W]),
          .m_wdat_strb(wdat_strb[bank*STRB_W+:STRB_W]),
          // Memory read beats and write responses
          .s_fill_valid(mem_fill_valid[bank]),
          .s_fill_mshr(mem_fill_mshr),
          .s_fill_beat(mem_fill_beat),
          .s_fill_data(mem_fill_data),
          .s_fill_resp(mem_fill_resp),
          .s_wr_done_valid(wr_done_valid[bank]),
          .s_wr_done_entry(wr_done_entry),
          .s_wr_done_resp(wr_done_resp),
          // Completion marks
          .s_mark_valid(mark_valid),
          .s_mark_clean(mark_clean),
          .m_mark_busy(mark_busy[bank])
      );
    end
  endgenerate

  // ===========================================================================
  // Share hold of miss slots
  // ===========================================================================
  hw_l2_miss_share #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .MSHRS_PER_BANK(MSHRS_PER_BANK)
  ) u_share (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_wait_count         (wait_count),
      .s_take_valid         (op_valid),
      .s_take_ready         (op_ready),
      .s_take_code          (op_code),
      .s_take_partition     (op_partition),
      .s_take_grant         (op_grant),
      .s_charge_rd_valid    (charge_rd_valid),
      .s_charge_rd_partition(charge_rd_partition),
      .s_charge_wr_valid    (charge_wr_valid),
      .s_charge_wr_partition(charge_wr_partition),
      .cfg_bw_min           (cfg_bw_min),
      .m_share_hold         (share_hold),
      .m_share_owed         (share_owed)
  );

  // ===========================================================================
  // Memory port
  // ===========================================================================
  hw_l2_memport #(
      .NUM_BANKS     (NUM_BANKS),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .WBB_ENTRIES   (WBB_ENTRIES),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .ADDR_WIDTH    (ADDR_WIDTH)
  ) u_memport (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_rd_pending         (rd_pending),
      .s_rd_partition       (rd_partition),
      .s_rd_line            (rd_line),
      .m_rd_issue_valid     (rd_issue_valid),
      .m_rd_issue_bank      (rd_issue_bank),
      .m_rd_issue_mshr      (rd_issue_mshr),
      .s_wr_pending         (wr_pending),
      .s_wr_partition       (wr_partition),
      .s_wr_charge          (wr_charge),
      .s_wr_line            (wr_line),
      .s_wr_forced          (wr_forced),
      .s_wr_force           (wr_force),
      .s_wr_force_entry     (wr_force_entry),
      .m_wr_issue_valid     (wr_issue_valid),
      .m_wr_issue_bank      (wr_issue_bank),
      .m_wr_issue_entry     (wr_issue_entry),
      .m_wdat_req_valid     (wdat_req_valid),
      .m_wdat_req_ready     (wdat_req_ready),
      .m_wdat_req_entry     (wdat_req_entry),
      .s_wdat_valid         (wdat_valid),
      .s_wdat_data          (wdat_data),
      .s_wdat_strb          (wdat_strb),
      .m_fill_valid         (mem_fill_valid),
      .m_fill_mshr          (mem_fill_mshr),
      .m_fill_beat          (mem_fill_beat),
      .m_fill_data          (mem_fill_data),
      .m_fill_resp          (mem_fill_resp),
      .m_wr_done_valid      (wr_done_valid),
      .m_wr_done_entry      (wr_done_entry),
      .m_wr_done_resp       (wr_done_resp),
      .m_werr_valid         (werr_valid),
      .m_werr_line          (werr_line),
      .m_werr_resp          (werr_resp),
      .m_charge_rd_valid    (charge_rd_valid),
      .m_charge_rd_partition(charge_rd_partition),
      .m_charge_wr_valid    (charge_wr_valid),
      .m_charge_wr_partition(charge_wr_partition),
      .cfg_bw_min           (cfg_bw_min),
      .cfg_bw_max           (cfg_bw_max),
      .cfg_burst            (cfg_burst),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awlock         (m_axi_awlock),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_awqos          (m_axi_awqos),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arlock         (m_axi_arlock),
      .m_axi_arcache        (m_axi_arcache),
      .m_axi_arprot         (m_axi_arprot),
      .m_axi_arqos          (m_axi_arqos),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp)
  );

  // ===========================================================================
  // Utility monitors
  // ===========================================================================
  wire                              umon_init_done;
  // Snapshots to the allocator
  wire                              snap_valid;
  wire [NUM_GROUPS*NUM_WAYS*32-1:0] snap_hits;
  wire [            NUM_GROUPS-1:0] snap_enable;
  wire [     NUM_GROUPS*PART_W-1:0] snap_partition;

  hw_l2_umon #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_WAYS      (NUM_WAYS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .SAMPLED_SETS  (SAMPLED_SETS),
      .ADDR_WIDTH    (ADDR_WIDTH)
  ) u_umon (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_mon_valid          (mon_valid),
      .s_mon_group          (mon_group),
      .s_mon_bank           (mon_bank),
      .s_mon_set            (mon_set),
      .s_mon_tag            (mon_tag),
      .s_occ_valid          (occ_valid),
      .s_occ_old_valid      (occ_old_valid),
      .s_occ_old_owner      (occ_old_owner),
      .s_occ_new_valid      (occ_new_valid),
      .s_occ_new_owner      (occ_new_owner),
      .s_count_valid        (count_valid),
      .s_count_partition    (count_partition),
      .s_count_miss         (count_miss),
      .s_charge_rd_valid    (charge_rd_valid),
      .s_charge_rd_partition(charge_rd_partition),
      .s_charge_wr_valid    (charge_wr_valid),
      .s_charge_wr_partition(charge_wr_partition),
      .cfg_group_partition  (cfg_group_partition),
      .cfg_group_enable     (cfg_group_enable),
      .s_group_clear        (group_clear),
      .cfg_init_done        (cfg_init_done),
      .s_epoch_valid        (epoch_valid),
      .m_snap_valid         (snap_valid),
      .m_snap_hits          (snap_hits),
      .m_snap_enable        (snap_enable),
      .m_snap_partition     (snap_partition),
      .s_counter_rd_valid   (counter_rd_valid),
      .s_counter_rd_addr    (counter_rd_addr),
      .s_counter_rd_data    (counter_rd_data),
      .m_umon_init_done     (umon_init_done)
  );

  // ===========================================================================
  // Allocation engine
  // ===========================================================================
  hw_l2_alloc #(
      .NUM_WAYS      (NUM_WAYS),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_act_valid     (act_valid),
      .s_act_partition (act_partition),
      .m_epoch_valid   (epoch_valid),
      .s_snap_valid    (snap_valid),
      .s_snap_hits     (snap_hits),
      .s_snap_enable   (snap_enable),
      .s_snap_partition(snap_partition),
      .cfg_part_mask   (cfg_part_mask),
      .cfg_floor       (cfg_floor),
      .cfg_ceiling     (cfg_ceiling),
      .cfg_alloc_enable(cfg_alloc_enable),
      .cfg_alloc_mode  (cfg_alloc_mode),
      .cfg_epoch_length(cfg_epoch_length),
      .s_epoch_restart (epoch_restart),
      .m_run_start     (run_start),
      .m_run_done      (run_done),
      .m_run_infeasible(run_infeasible),
      .m_running       (running),
      .m_result_mask   (result_mask),
      .m_apply_valid   (apply_valid),
      .m_apply_ready   (apply_ready)
  );

  // ===========================================================================
  // Control unit
  // ===========================================================================
  hw_l2_ctrl #(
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
  ) u_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .irq                (irq),
      .cfg_latency_class  (cfg_latency_class),
      .cfg_strict         (cfg_strict),
      .cfg_weight         (cfg_weight),
      .cfg_mshr_min       (cfg_mshr_min),
      .cfg_mshr_max       (cfg_mshr_max),
      .cfg_req_limit      (cfg_req_limit),
      .cfg_part_mask      (cfg_part_mask),
      .cfg_bw_min         (cfg_bw_min),
      .cfg_bw_max         (cfg_bw_max),
      .cfg_floor          (cfg_floor),
      .cfg_ceiling        (cfg_ceiling),
      .cfg_req_reserve    (cfg_req_reserve),
      .cfg_burst          (cfg_burst),
      .cfg_group_partition(cfg_group_partition),
      .cfg_group_enable   (cfg_group_enable),
      .cfg_alloc_enable   (cfg_alloc_enable),
      .cfg_alloc_mode     (cfg_alloc_mode),
      .cfg_epoch_length   (cfg_epoch_length),
      .cfg_init_done      (cfg_init_done),
      .m_epoch_restart    (epoch_restart),
      .m_group_clear      (group_clear),
      .m_commit_hold      (commit_hold),
      .m_commit_drained   (commit_drained),
      .m_walk_valid       (walk_valid),
      .m_walk_ready       (walk_ready),
      .m_walk_set         (walk_set),
      .m_walk_op          (walk_op),
      .m_walk_rule        (walk_rule),
      .m_walk_way         (walk_way),
      .m_walk_base        (walk_base),
      .m_walk_limit       (walk_limit),
      .m_walk_partition   (walk_partition),
      .m_walk_done_valid  (walk_done_valid),
      .m_walk_done_again  (walk_done_again),
      .m_mark_valid       (mark_valid),
      .m_mark_clean       (mark_clean),
      .m_mark_busy        (mark_busy),
      .m_counter_rd_valid (counter_rd_valid),
      .m_counter_rd_addr  (counter_rd_addr),
      .m_counter_rd_data  (counter_rd_data),
      .s_epoch_valid      (epoch_valid),
      .s_run_start        (run_start),
      .s_run_done         (run_done),
      .s_run_infeasible   (run_infeasible),
      .s_running          (running),
      .s_result_mask      (result_mask),
      .s_apply_valid      (apply_valid),
      .s_apply_ready      (apply_ready),
      .s_ecc_valid        (ecc_valid),
      .s_ecc_line         (ecc_line),
      .s_ecc_set          (ecc_set),
      .s_ecc_way          (ecc_way),
      .s_ecc_corr_valid   (ecc_corr_valid),
      .s_werr_valid       (werr_valid),
      .s_werr_line        (werr_line),
      .s_werr_resp        (werr_resp),
      .s_bank_init_done   (bank_init_done),
      .s_umon_init_done   (umon_init_done)
  );

endmodule
