// =============================================================================
// tb_ingress.sv : ingress unit testbench with bank-side model
// =============================================================================

`include "hw_l2_defs.vh"

module tb_ingress
  import hw_l2_traffic_pkg::*;
#(
    parameter int NUM_BANKS      = 4,
    parameter int NUM_PARTITIONS = 64,
    parameter int REQ_ENTRIES    = 128,
    parameter int SETS_PER_BANK  = 1024,
    parameter int ADDR_WIDTH     = 40
);

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int DATA_W = `HW_L2_S_DATA_W;
  localparam int STRB_W = `HW_L2_S_STRB_W;
  localparam int ID_W = `HW_L2_S_ID_W;
  localparam int USER_W = `HW_L2_S_USER_W;
  localparam int PART_W = `HW_L2_PART_W;
  localparam int LINE_W = ADDR_WIDTH - `HW_L2_OFFSET_W;
  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int BANK_W = (BANK_BITS < 1) ? 1 : BANK_BITS;
  localparam int SET_W = $clog2(SETS_PER_BANK);
  localparam int TAG_W = LINE_W - BANK_BITS - SET_W;
  localparam int ENTRY_W = $clog2(REQ_ENTRIES);
  localparam int NUM_IDS = 1 << ID_W;
  localparam int NUM_CORES = 8;

  localparam logic [1:0] OKAY = `HW_L2_RESP_OKAY;
  localparam logic [1:0] SLVERR = `HW_L2_RESP_SLVERR;
  localparam logic [1:0] DECERR = `HW_L2_RESP_DECERR;

  // ===========================================================================
  // Clock, reset and signals
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                                s_axi_awvalid;
  logic                                s_axi_awready;
  logic [                    ID_W-1:0] s_axi_awid;
  logic [              ADDR_WIDTH-1:0] s_axi_awaddr;
  logic [                         7:0] s_axi_awlen;
  logic [                         2:0] s_axi_awsize;
  logic [                         1:0] s_axi_awburst;
  logic                                s_axi_awlock;
  logic [                         3:0] s_axi_awcache;
  logic [                         2:0] s_axi_awprot;
  logic [                         3:0] s_axi_awqos;
  logic [                  USER_W-1:0] s_axi_awuser;
  logic                                s_axi_wvalid;
  logic                                s_axi_wready;
  logic [                  DATA_W-1:0] s_axi_wdata;
  logic [                  STRB_W-1:0] s_axi_wstrb;
  logic                                s_axi_wlast;
  logic                                s_axi_bvalid;
  logic                                s_axi_bready;
  logic [                    ID_W-1:0] s_axi_bid;
  logic [                         1:0] s_axi_bresp;
  logic                                s_axi_arvalid;
  logic                                s_axi_arready;
  logic [                    ID_W-1:0] s_axi_arid;
  logic [              ADDR_WIDTH-1:0] s_axi_araddr;
  logic [                         7:0] s_axi_arlen;
  logic [                         2:0] s_axi_arsize;
  logic [                         1:0] s_axi_arburst;
  logic                                s_axi_arlock;
  logic [                         3:0] s_axi_arcache;
  logic [                         2:0] s_axi_arprot;
  logic [                         3:0] s_axi_arqos;
  logic [                  USER_W-1:0] s_axi_aruser;
  logic                                s_axi_rvalid;
  logic                                s_axi_rready;
  logic [                    ID_W-1:0] s_axi_rid;
  logic [                  DATA_W-1:0] s_axi_rdata;
  logic [                         1:0] s_axi_rresp;
  logic                                s_axi_rlast;
  logic [          NUM_PARTITIONS-1:0] s_axi_part_full;

  logic                                m_req_valid;
  logic [                 ENTRY_W-1:0] m_req_entry;
  logic                                m_req_write;
  logic [                  PART_W-1:0] m_req_partition;
  logic [                    ID_W-1:0] m_req_id;
  logic [                  LINE_W-1:0] m_req_line;
  logic [                  BANK_W-1:0] m_req_bank;
  logic [                   SET_W-1:0] m_req_set;
  logic [                   TAG_W-1:0] m_req_tag;
  logic                                m_wdata_valid;
  logic [                 ENTRY_W-1:0] m_wdata_entry;

  logic                                s_wdb_rd_en;
  logic [                 ENTRY_W-1:0] s_wdb_rd_entry;
  logic [                  DATA_W-1:0] s_wdb_rd_data;
  logic [                  STRB_W-1:0] s_wdb_rd_strb;

  logic [               NUM_BANKS-1:0] s_rsp_valid;
  logic [               NUM_BANKS-1:0] s_rsp_ready;
  logic [       NUM_BANKS*ENTRY_W-1:0] s_rsp_entry;
  logic [             NUM_BANKS*2-1:0] s_rsp_resp;
  logic [        NUM_BANKS*DATA_W-1:0] s_rsp_data;

  logic                                m_done_valid;
  logic [                 ENTRY_W-1:0] m_done_entry;

  logic                                m_act_valid;
  logic [                  PART_W-1:0] m_act_partition;
  logic                                m_mon_valid;
  logic [          `HW_L2_GROUP_W-1:0] m_mon_group;
  logic [                  BANK_W-1:0] m_mon_bank;
  logic [                   SET_W-1:0] m_mon_set;
  logic [                   TAG_W-1:0] m_mon_tag;

  logic [          NUM_PARTITIONS-1:0] cfg_latency_class;
  logic [        8*NUM_PARTITIONS-1:0] cfg_req_limit;
  logic [                         7:0] cfg_req_reserve;
  logic [PART_W*`HW_L2_NUM_GROUPS-1:0] cfg_group_partition;
  logic [       `HW_L2_NUM_GROUPS-1:0] cfg_group_enable;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  hw_l2_ingress #(
      .NUM_BANKS     (NUM_BANKS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .REQ_ENTRIES   (REQ_ENTRIES),
      .ADDR_WIDTH    (ADDR_WIDTH)
  ) u_dut (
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
  // Coherence-unit model and protocol checker
  // ===========================================================================
  hw_l2_cu_model #(
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .ADDR_W        (ADDR_WIDTH),
      .ID_W          (ID_W),
      .USER_W        (USER_W),
      .DATA_W        (DATA_W)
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

  // The interface specification holds every valid low in every reset cycle.
  hw_l2_axi_chk #(
      .ADDR_W    (ADDR_WIDTH),
      .DATA_W    (DATA_W),
      .ID_W      (ID_W),
      .USER_W    (USER_W),
      .ID_ORDERED(1'b1),
      .RESET_LAG (0)
  ) u_axi_chk (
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

  // ===========================================================================
  // Result counting
  // ===========================================================================
  int unsigned checks_passed;
  int unsigned checks_failed;
  longint      cycle;

  function automatic void fail(string message);
    checks_failed++;
    $error("cycle %0d: %s", cycle, message);
    if (checks_failed >= 100) $fatal(1, "too many failures");
  endfunction

  // The message is formatted only on a failure
  `define TB_CHECK(condition, message) \
    if (condition) checks_passed++; \
    else fail(message)

  // ===========================================================================
  // Reference address map
  // ===========================================================================
  // The bank is the XOR of every BANK_BITS-wide field of the line address up
  // to the top of the set index. The top field may be narrower.
  function automatic logic [BANK_W-1:0] model_bank(logic [LINE_W-1:0] line);
    logic [BANK_W-1:0] bank;
    bank = '0;
    if (BANK_BITS > 0) begin
      for (int lsb = 0; lsb < BANK_BITS + SET_W; lsb += (BANK_BITS > 0 ? BANK_BITS : 1)) begin
        for (int bit_index = 0; bit_index < BANK_BITS; bit_index++) begin
          if (lsb + bit_index < BANK_BITS + SET_W) bank[bit_index] ^= line[lsb+bit_index];
        end
      end
    end
    return bank;
  endfunction

  function automatic logic [SET_W-1:0] model_set(logic [LINE_W-1:0] line);
    return line[BANK_BITS+:SET_W];
  endfunction

  function automatic logic [TAG_W-1:0] model_tag(logic [LINE_W-1:0] line);
    return line[LINE_W-1-:TAG_W];
  endfunction

  // ===========================================================================
  // Test settings
  // ===========================================================================
  string       test_name;
  int unsigned run_cycles = 20000;
  int unsigned watchdog_cycles = 400000;
  int unsigned rsp_pct = 30;  // chance per cycle that an idle bank answers
  int unsigned rsp_error_pct = 3;  // bank responses other than OKAY
  int unsigned fixed_latency = 0;  // answer the oldest after this many cycles
  int unsigned wdb_pct = 60;  // chance per cycle of a write dispatch
  int          throttled_partition = -1;
  bit          throttle_release = 1'b0;
  int unsigned reset_count = 0;
  bit          measure_throughput = 1'b0;
  int unsigned latency_grant_bound = 4;
  bit          trace = 1'b0;
  longint      order_slack = 8;
  bit          reserved_burst = 1'b1;

  // ===========================================================================
  // Scoreboard records
  // ===========================================================================
  class request_record;
    int unsigned                  seq;
    longint                       accept_cycle;
    bit                           write;
    bit          [      ID_W-1:0] id;
    bit          [ADDR_WIDTH-1:0] addr;
    bit          [           7:0] len;
    bit          [           2:0] size;
    bit          [           1:0] burst;
    bit                           lock;
    bit          [    USER_W-1:0] user;
    bit                           legal;
    bit                           latency;
    int                           entry           = -1;
    int                           bank            = 0;
    bit          [    DATA_W-1:0] wdata;
    bit          [    STRB_W-1:0] wstrb;
    int unsigned                  w_beats;
    longint                       w_done_cycle    = -1;
    bit                           wdata_reported;
    bit                           dispatched;
    bit                           wdb_checked;
    bit                           bank_loaded;
    bit                           taken;
    longint                       taken_cycle     = -1;
    bit          [    DATA_W-1:0] rsp_data;
    bit          [           1:0] rsp_resp;
    int unsigned                  beats_out;
    longint                       first_out_cycle = -1;
    longint                       front_cycle     = -1;
    bit                           done;

    function int partition();
      return int'(user[PART_W-1:0]);
    endfunction

    function longint free_since();
      longint ready_cycle;
      ready_cycle = legal ? taken_cycle + 1 : accept_cycle + 1;
      return (front_cycle > ready_cycle) ? front_cycle : ready_cycle;
    endfunction
  endclass

  request_record by_entry[REQ_ENTRIES];
  request_record read_queue[NUM_IDS][$];
  request_record write_queue[NUM_IDS][$];
  request_record outstanding[$];
  request_record w_owner_queue[$];
  request_record pending_accept;
  request_record present_queue[NUM_BANKS][$];
  request_record taken_last;
  request_record bypass_r;
  request_record bypass_b;
  request_record wdb_pending;
  request_record wdb_reading;

  typedef struct {
    bit [DATA_W-1:0] data;
    bit [STRB_W-1:0] strb;
    longint          cycle;
  } w_beat_t;
  w_beat_t                                           w_beats                [             $];

  int unsigned                                       accepted_total;
  int unsigned                                       held_total;
  int unsigned                                       held_unflagged;
  int unsigned                                       held_partition         [NUM_PARTITIONS];
  bit                                                ar_turn_model;
  bit                                                reset_previous = 1'b1;
  int unsigned                                       response_sequence;
  longint                                            last_cfg_change = -100;

  // Bank response registers
  logic                                              bank_valid             [     NUM_BANKS];
  request_record                                     bank_record            [     NUM_BANKS];

  // Measurements
  int unsigned                                       responses_total;
  int unsigned                                       bypass_clean;
  int unsigned                                       bypass_clean_fast;
  int unsigned                                       bypass_draining;
  int unsigned                                       bypass_draining_fast;
  int unsigned                                       rsp_idle_cycles;
  int unsigned                                       latency_first_checks;
  int unsigned                                       oldest_first_checks;
  int unsigned                                       latency_waits_max;
  int unsigned                                       throughput_beats;
  int unsigned                                       latency_presented;
  int unsigned                                       mon_reports;
  int unsigned                                       max_held_throttled;
  int unsigned                                       phase_one_held;
  int unsigned                                       ar_wait_cycles;
  longint                                            last_r_stall = -100;
  longint                                            last_b_stall = -100;
  int unsigned                                       order_checks;
  int unsigned                                       first_cycle_accesses;

  // ===========================================================================
  // Configuration helpers
  // ===========================================================================
  logic          [9*NUM_PARTITIONS+8+4*PART_W+4-1:0] cfg_previous;

  function automatic int limit_of(int partition_index);
    return int'(cfg_req_limit[partition_index*8+:8]);
  endfunction

  function automatic bit expected_full(int partition_index);
    int unsigned free_entries;
    free_entries = REQ_ENTRIES - held_total;
    if (held_partition[partition_index] + 2 >= limit_of(partition_index)) return 1'b1;
    if (!cfg_latency_class[partition_index] && free_entries <= 32'(cfg_req_reserve) + 2)
      return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit expect_monitor(bit [USER_W-1:0] user, output int group);
    group = int'(user[7:6]);
    return cfg_group_enable[group] && cfg_group_partition[group*PART_W+:PART_W] == user[5:0];
  endfunction

  function automatic bit [DATA_W-1:0] response_data(int entry, bit [LINE_W-1:0] line,
                                                    int unsigned serial);
    bit [DATA_W-1:0] data;
    for (int word = 0; word < DATA_W / 32; word++)
    data[word*32+:32] = (32'(entry) * 32'h9E37_79B1) ^ (32'(line) * 32'h85EB_CA6B) ^
          (serial * 32'hC2B2_AE35) ^ (32'(word) * 32'h27D4_EB2F) ^ 32'(line >> 32);
    return data;
  endfunction

  // A class change applies to decisions from the next cycle, and a request
  // accepted before it may be served in either class.
  function automatic bit class_known(request_record record);
    return record.legal && record.latency == cfg_latency_class[record.partition()];
  endfunction

  function automatic bit record_is_front(request_record record);
    if (record.write)
      return write_queue[record.id].size() != 0 && write_queue[record.id][0] == record;
    return read_queue[record.id].size() != 0 && read_queue[record.id][0] == record;
  endfunction

  // Another response of the channel is in ingress and may leave first
  function automatic bit other_pending(request_record record);
    foreach (outstanding[index]) begin
      request_record other;
      other = outstanding[index];
      if (other == record || other.write != record.write || other.done) continue;
      if (other.legal && !other.taken) continue;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void reset_models();
    for (int entry = 0; entry < REQ_ENTRIES; entry++) by_entry[entry] = null;
    for (int id = 0; id < NUM_IDS; id++) begin
      read_queue[id].delete();
      write_queue[id].delete();
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) present_queue[bank].delete();
    for (int partition_index = 0; partition_index < NUM_PARTITIONS; partition_index++)
    held_partition[partition_index] = 0;
    outstanding.delete();
    w_owner_queue.delete();
    w_beats.delete();
    pending_accept = null;
    taken_last     = null;
    bypass_r       = null;
    bypass_b       = null;
    wdb_pending    = null;
    wdb_reading    = null;
    held_total     = 0;
    held_unflagged = 0;
    ar_turn_model  = 1'b1;
  endfunction

  function automatic void release_record(request_record record);
    record.done = 1'b1;
    held_total--;
    if (record.partition() < NUM_PARTITIONS) held_partition[record.partition()]--;
    else held_unflagged--;
    if (record.entry >= 0 && by_entry[record.entry] == record) by_entry[record.entry] = null;
    foreach (outstanding[index]) begin
      if (outstanding[index] == record) begin
        outstanding.delete(index);
        break;
      end
    end
    responses_total++;
  endfunction

  // W beats belong to writes in AW order and may arrive first
  function automatic void pair_w_beats();
    while (w_owner_queue.size() != 0 && w_beats.size() != 0) begin
      request_record owner;
      owner = w_owner_queue[0];
      if (owner.w_beats == 0) begin
        owner.wdata = w_beats[0].data;
        owner.wstrb = w_beats[0].strb;
      end
      owner.w_beats++;
      if (owner.w_beats == 32'(owner.len) + 1) begin
        owner.w_done_cycle = w_beats[0].cycle;
        void'(w_owner_queue.pop_front());
      end
      void'(w_beats.pop_front());
    end
  endfunction

  // ===========================================================================
  // Scoreboard and bank-side model
  // ===========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if ({cfg_latency_class, cfg_req_limit, cfg_req_reserve, cfg_group_partition, cfg_group_enable}
        != cfg_previous)
      last_cfg_change = cycle;
    cfg_previous <= {
      cfg_latency_class, cfg_req_limit, cfg_req_reserve, cfg_group_partition, cfg_group_enable
    };

    if (!rst_n) begin
      // ---------------------------------------------------------------------
      // Reset: readies low, ingress outputs idle
      // ---------------------------------------------------------------------
      `TB_CHECK(!s_axi_awready && !s_axi_arready && !s_axi_wready && s_rsp_ready == '0,
                "a ready is high in reset");
      if (cycle != 0)
        `TB_CHECK(!s_axi_rvalid && !s_axi_bvalid && s_axi_part_full == '0,
                  "RVALID, BVALID or s_axi_part_full high in reset");
      if (!reset_previous) begin
        `TB_CHECK(!m_req_valid && !m_done_valid && !m_wdata_valid && !m_act_valid && !m_mon_valid,
                  "an ingress valid stays high after the first reset cycle");
      end
      reset_models();
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_valid[bank] <= 1'b0;
        bank_record[bank] = null;
      end
      s_wdb_rd_en    <= 1'b0;
      reset_previous <= 1'b0;
    end else begin
      reset_previous <= 1'b1;
      scoreboard_cycle();
      bank_model_cycle();
    end
  end

  // ---------------------------------------------------------------------------
  // One cycle of checks, in the order the design sees the events
  // ---------------------------------------------------------------------------
  task automatic scoreboard_cycle();
    request_record record;
    int group;
    bit ar_handshake;
    bit aw_handshake;
    int taken_count;
    int taken_bank;

    if (trace)
      $display(
          "%0d: ar %0d/%0d id %h  aw %0d/%0d id %h  w %0d/%0d  r %0d/%0d id %h last %0d  b %0d/%0d  req %0d e %0d  rsp %b/%b done %0d",
          cycle,
          s_axi_arvalid,
          s_axi_arready,
          s_axi_arid,
          s_axi_awvalid,
          s_axi_awready,
          s_axi_awid,
          s_axi_wvalid,
          s_axi_wready,
          s_axi_rvalid,
          s_axi_rready,
          s_axi_rid,
          s_axi_rlast,
          s_axi_bvalid,
          s_axi_bready,
          m_req_valid,
          m_req_entry,
          s_rsp_valid,
          s_rsp_ready,
          m_done_valid
      );

    // -------------------------------------------------------------------------
    // Presentation of the request accepted in the previous cycle
    // -------------------------------------------------------------------------
    `TB_CHECK(m_act_valid == m_req_valid, "m_act_valid differs from m_req_valid");
    // An unsupported request that is presented anyway is failed once and then
    // followed as a supported one, so the rest of the run still checks.
    if (pending_accept != null && !pending_accept.legal && m_req_valid) begin
      fail($sformatf(
           "unsupported request %0d (len %0d size %0d burst %0d partition %0d) presented",
           pending_accept.seq,
           pending_accept.len,
           pending_accept.size,
           pending_accept.burst,
           pending_accept.partition()
           ));
      pending_accept.legal = 1'b1;
    end
    if (pending_accept != null && pending_accept.legal) begin
      record = pending_accept;
      `TB_CHECK(m_req_valid, $sformatf(
                "request %0d not presented in the cycle after its handshake", record.seq));
      if (m_req_valid) begin
        `TB_CHECK(
            m_req_write == record.write && m_req_id == record.id &&
                  m_req_partition == record.user[PART_W-1:0] &&
                  m_req_line == record.addr[ADDR_WIDTH-1:6],
            $sformatf(
            "request %0d presented with write %0d id 0x%0h partition %0d line 0x%0h",
            record.seq,
            m_req_write,
            m_req_id,
            m_req_partition,
            m_req_line
            ));
        `TB_CHECK(m_req_bank == model_bank(m_req_line) && m_req_set == model_set(m_req_line
                  ) && m_req_tag == model_tag(m_req_line), $sformatf(
                  "line 0x%0h decoded to bank %0d set 0x%0h tag 0x%0h, expected %0d 0x%0h 0x%0h",
                  m_req_line,
                  m_req_bank,
                  m_req_set,
                  m_req_tag,
                  model_bank(
                      m_req_line
                  ),
                  model_set(
                      m_req_line
                  ),
                  model_tag(
                      m_req_line
                  )
                  ));
        `TB_CHECK(m_act_partition == record.user[PART_W-1:0], "m_act_partition wrong");
        `TB_CHECK(int'(m_req_entry) < REQ_ENTRIES && by_entry[m_req_entry] == null, $sformatf(
                  "entry %0d given to request %0d while still held", m_req_entry, record.seq));
        record.entry = int'(m_req_entry);
        record.bank = (NUM_BANKS == 1) ? 0 : int'(model_bank(m_req_line));
        by_entry[record.entry] = record;
        present_queue[record.bank].push_back(record);
        if (cycle - last_cfg_change > 3) begin
          if (expect_monitor(record.user, group)) begin
            `TB_CHECK(
                m_mon_valid && int'(m_mon_group) == group && m_mon_bank == m_req_bank &&
                      m_mon_set == m_req_set && m_mon_tag == m_req_tag,
                $sformatf("request %0d not reported to monitor group %0d", record.seq, group));
            mon_reports++;
          end else begin
            `TB_CHECK(!m_mon_valid, $sformatf("request %0d reported to a monitor", record.seq));
          end
        end
      end
    end else begin
      `TB_CHECK(!m_req_valid,
                "request presented without a supported handshake in the cycle before");
      `TB_CHECK(!m_mon_valid, "monitor report without a presented request");
    end
    pending_accept = null;

    // -------------------------------------------------------------------------
    // Write data reports
    // -------------------------------------------------------------------------
    if (m_wdata_valid) begin
      record = by_entry[m_wdata_entry];
      `TB_CHECK(
          record != null && record.write && !record.wdata_reported &&
                record.w_done_cycle >= 0 && record.w_done_cycle < cycle,
          $sformatf("m_wdata for entry %0d without a held write whose beat was taken", m_wdata_entry
          ));
      if (record != null) record.wdata_reported = 1'b1;
    end

    // -------------------------------------------------------------------------
    // Completion reports, one cycle after the response handshake
    // -------------------------------------------------------------------------
    if (taken_last != null) begin
      `TB_CHECK(m_done_valid && int'(m_done_entry) == taken_last.entry, $sformatf(
                "no m_done for entry %0d taken in the previous cycle", taken_last.entry));
    end else begin
      `TB_CHECK(!m_done_valid, "m_done without a response taken in the previous cycle");
    end
    taken_last = null;

    // -------------------------------------------------------------------------
    // Write data buffer read, data of the read issued in the previous cycle
    // -------------------------------------------------------------------------
    if (wdb_reading != null) begin
      `TB_CHECK(s_wdb_rd_data == wdb_reading.wdata && s_wdb_rd_strb == wdb_reading.wstrb, $sformatf(
                "write data buffer entry %0d holds other data or strobes than request %0d",
                wdb_reading.entry,
                wdb_reading.seq
                ));
      wdb_reading.wdb_checked = 1'b1;
    end
    wdb_reading = wdb_pending;
    wdb_pending = null;

    // -------------------------------------------------------------------------
    // Bank responses taken
    // -------------------------------------------------------------------------
    taken_count = 0;
    taken_bank  = -1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (s_rsp_ready[bank]) begin
        taken_count++;
        taken_bank = bank;
        `TB_CHECK(bank_valid[bank], $sformatf("s_rsp_ready of bank %0d without a valid", bank));
      end
    end
    `TB_CHECK(taken_count <= 1, "more than one bank response taken in a cycle");
    if (taken_count == 0 && s_rsp_valid != '0) rsp_idle_cycles++;
    if (taken_bank >= 0 && bank_valid[taken_bank]) begin
      record = bank_record[taken_bank];
      if (cycle - last_cfg_change > 3 && class_known(record)) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          request_record other;
          if (!bank_valid[bank] || bank == taken_bank) continue;
          other = bank_record[bank];
          if (!class_known(other)) continue;
          `TB_CHECK(!(other.latency && !record.latency), $sformatf(
                    "bank response of request %0d taken before latency-class request %0d",
                    record.seq,
                    other.seq
                    ));
          if (other.latency == record.latency)
            `TB_CHECK(other.seq > record.seq, $sformatf(
                      "bank response of request %0d taken before older request %0d",
                      record.seq,
                      other.seq));
        end
      end
      record.taken       = 1'b1;
      record.taken_cycle = cycle;
      taken_last         = record;
    end

    // -------------------------------------------------------------------------
    // Address channels: alternation, free entries and partition flags
    // -------------------------------------------------------------------------
    ar_handshake = s_axi_arvalid && s_axi_arready;
    aw_handshake = s_axi_awvalid && s_axi_awready;
    // AR has the turn after reset. After a handshake the turn passes to the
    // other channel if it is valid, and without one it moves to the only
    // valid channel.
    if (!reset_previous && (s_axi_arvalid || s_axi_awvalid)) begin
      first_cycle_accesses++;
      if (s_axi_arvalid) `TB_CHECK(ar_handshake, "AR in the first cycle after reset not accepted");
    end
    `TB_CHECK(!(s_axi_arready && s_axi_awready), "ARREADY and AWREADY high together");
    `TB_CHECK(!(ar_handshake && aw_handshake), "AR and AW accepted in the same cycle");
    if (ar_handshake || aw_handshake)
      `TB_CHECK(ar_handshake == ar_turn_model, "request accepted on the channel without the turn");
    if (REQ_ENTRIES - held_total >= 4) begin
      if (s_axi_arvalid && ar_turn_model)
        `TB_CHECK(s_axi_arready, "ARREADY low with the turn and free entries");
      if (s_axi_awvalid && !ar_turn_model)
        `TB_CHECK(s_axi_awready, "AWREADY low with the turn and free entries");
    end
    if (ar_handshake) ar_turn_model = !s_axi_awvalid;
    else if (aw_handshake) ar_turn_model = s_axi_arvalid;
    else if (s_axi_arvalid != s_axi_awvalid) ar_turn_model = s_axi_arvalid;
    if (held_total >= REQ_ENTRIES)
      `TB_CHECK(!ar_handshake && !aw_handshake, "request accepted into a full table");

    if (reset_previous && cycle - last_cfg_change > 3) begin
      for (int partition_index = 0; partition_index < NUM_PARTITIONS; partition_index++) begin
        `TB_CHECK(s_axi_part_full[partition_index] == expected_full(partition_index), $sformatf(
                  "s_axi_part_full[%0d] is %0d with %0d held of limit %0d and %0d free",
                  partition_index,
                  s_axi_part_full[partition_index],
                  held_partition[partition_index],
                  limit_of(
                      partition_index
                  ),
                  REQ_ENTRIES - held_total
                  ));
      end
    end

    // -------------------------------------------------------------------------
    // In-order bypass: a response taken alone in the previous cycle
    // -------------------------------------------------------------------------
    if (bypass_r != null) begin
      `TB_CHECK(s_axi_rvalid && s_axi_rid == bypass_r.id && s_axi_rdata == bypass_r.rsp_data,
                $sformatf(
                "read %0d taken alone with R free is not on R in the next cycle", bypass_r.seq));
      if (s_axi_rvalid && s_axi_rid == bypass_r.id) bypass_clean_fast++;
    end
    if (bypass_b != null) begin
      `TB_CHECK(s_axi_bvalid && s_axi_bid == bypass_b.id, $sformatf(
                "write %0d taken alone with B free is not on B in the next cycle", bypass_b.seq));
      if (s_axi_bvalid && s_axi_bid == bypass_b.id) bypass_clean_fast++;
    end
    bypass_r = null;
    bypass_b = null;

    // -------------------------------------------------------------------------
    // Responses appearing on R and B
    // -------------------------------------------------------------------------
    if (s_axi_rvalid) check_first_appearance(1'b0, s_axi_rid);
    if (s_axi_bvalid) check_first_appearance(1'b1, s_axi_bid);
    if (s_axi_rvalid && !s_axi_rready) last_r_stall = cycle;
    if (s_axi_bvalid && !s_axi_bready) last_b_stall = cycle;

    // -------------------------------------------------------------------------
    // Handshakes of this cycle
    // -------------------------------------------------------------------------
    if (ar_handshake || aw_handshake) begin
      record = new();
      record.seq = accepted_total++;
      record.accept_cycle = cycle;
      record.write = aw_handshake;
      record.id = aw_handshake ? s_axi_awid : s_axi_arid;
      record.addr = aw_handshake ? s_axi_awaddr : s_axi_araddr;
      record.len = aw_handshake ? s_axi_awlen : s_axi_arlen;
      record.size = aw_handshake ? s_axi_awsize : s_axi_arsize;
      record.burst = aw_handshake ? s_axi_awburst : s_axi_arburst;
      record.lock = aw_handshake ? s_axi_awlock : s_axi_arlock;
      record.user = aw_handshake ? s_axi_awuser : s_axi_aruser;
      record.legal        = record.len == 0 && record.size == 3'd6 &&
          (record.burst == 2'b01 || record.burst == 2'b10) &&
          record.partition() < NUM_PARTITIONS;
      record.latency = record.partition() < NUM_PARTITIONS && cfg_latency_class[record.partition()];
      held_total++;
      if (record.partition() < NUM_PARTITIONS) begin
        held_partition[record.partition()]++;
        if (record.partition() == throttled_partition &&
            held_partition[record.partition()] > max_held_throttled)
          max_held_throttled = held_partition[record.partition()];
        if (cycle - last_cfg_change > 3)
          `TB_CHECK(held_partition[record.partition()] <= limit_of(record.partition()), $sformatf(
                    "partition %0d holds %0d entries over its limit %0d",
                    record.partition(),
                    held_partition[record.partition()],
                    limit_of(
                        record.partition()
                    )));
      end
      // Requests outside the partition range are never flagged and may use
      // the reserve, so they are left out of the count.
      if (!record.latency && record.partition() < NUM_PARTITIONS && cycle - last_cfg_change > 3)
        `TB_CHECK(
            held_total - held_unflagged <= REQ_ENTRIES - 32'(cfg_req_reserve) ||
                      32'(cfg_req_reserve) >= REQ_ENTRIES,
            $sformatf("request of partition %0d took a reserved entry", record.partition()));
      if (record.partition() >= NUM_PARTITIONS) held_unflagged++;
      if (record.write) begin
        if (write_queue[record.id].size() == 0) record.front_cycle = cycle + 1;
        write_queue[record.id].push_back(record);
        w_owner_queue.push_back(record);
      end else begin
        if (read_queue[record.id].size() == 0) record.front_cycle = cycle + 1;
        read_queue[record.id].push_back(record);
      end
      outstanding.push_back(record);
      pending_accept = record;
      if (trace)
        $display(
            "   accept %0d: write %0d id %h addr %h len %0d size %0d burst %0d user %h legal %0d",
            record.seq,
            record.write,
            record.id,
            record.addr,
            record.len,
            record.size,
            record.burst,
            record.user,
            record.legal
        );
      if (record.latency && !record.write) begin
        latency_presented++;
        if (ar_wait_cycles > latency_waits_max) latency_waits_max = ar_wait_cycles;
      end
    end

    // cycles a read waits while the table has room
    if (s_axi_arvalid && !s_axi_arready) begin
      if (REQ_ENTRIES - held_total >= 2) ar_wait_cycles++;
    end else begin
      ar_wait_cycles = 0;
    end

    if (s_axi_wvalid && s_axi_wready) begin
      w_beat_t beat;
      beat.data  = s_axi_wdata;
      beat.strb  = s_axi_wstrb;
      beat.cycle = cycle;
      w_beats.push_back(beat);
    end
    pair_w_beats();

    if (s_axi_rvalid && s_axi_rready) check_r_beat();
    if (s_axi_bvalid && s_axi_bready) check_b();

    // -------------------------------------------------------------------------
    // Bypass candidates for the next cycle
    // -------------------------------------------------------------------------
    if (taken_last != null && !taken_last.done && record_is_front(
            taken_last
        ) && !other_pending(
            taken_last
        )) begin
      if (!taken_last.write) begin
        if (!s_axi_rvalid) begin
          bypass_clean++;
          bypass_r = taken_last;
        end else if (s_axi_rready && s_axi_rlast) begin
          bypass_draining++;
        end
      end else begin
        if (!s_axi_bvalid) begin
          bypass_clean++;
          bypass_b = taken_last;
        end else if (s_axi_bready) begin
          bypass_draining++;
        end
      end
    end

    if (measure_throughput && cycle >= 2000 && cycle < 12000 && s_axi_rvalid && s_axi_rready)
      throughput_beats++;
  endtask

  // ---------------------------------------------------------------------------
  // A response shown for the first time: latency class first, then oldest
  // ---------------------------------------------------------------------------
  task automatic check_first_appearance(bit write, bit [ID_W-1:0] id);
    request_record record;
    if (write) begin
      if (write_queue[id].size() == 0) return;
      record = write_queue[id][0];
    end else begin
      if (read_queue[id].size() == 0) return;
      record = read_queue[id][0];
    end
    if (record.first_out_cycle >= 0) return;
    record.first_out_cycle = cycle;
    if (trace) begin
      $write("   out %s %0d (lat %0d):", write ? "B" : "R", record.seq, record.latency);
      foreach (outstanding[index])
      if (outstanding[index].write == write && outstanding[index].legal && outstanding[index].taken &&
            outstanding[index].first_out_cycle < 0 && record_is_front(
              outstanding[index]
          ))
        $write(
            " %0d/%0d/%0d",
            outstanding[index].seq,
            outstanding[index].latency,
            outstanding[index].free_since()
        );
      $write("\n");
    end
    // A response may wait in a staging register behind a stalled channel, so
    // the order is judged only after a stretch without stalls.
    if (!class_known(record) || cycle - last_cfg_change <= 8) return;
    if (cycle - (write ? last_b_stall : last_r_stall) <= order_slack) return;
    order_checks++;
    foreach (outstanding[index]) begin
      request_record other;
      other = outstanding[index];
      if (other == record || other.write != write || !other.legal || !other.taken) continue;
      if (other.first_out_cycle >= 0 || !record_is_front(other)) continue;
      if (other.free_since() > cycle - order_slack || !class_known(other)) continue;
      if (other.latency && !record.latency) begin
        latency_first_checks++;
        fail($sformatf(
             "%s of request %0d (taken %0d) left before latency-class request %0d, free since %0d",
             write ? "B" : "R",
             record.seq,
             record.taken_cycle,
             other.seq,
             other.free_since()
             ));
      end else if (other.latency == record.latency && other.seq < record.seq) begin
        oldest_first_checks++;
        fail($sformatf(
             "%s of request %0d (taken %0d) left before older request %0d, free since %0d",
             write ? "B" : "R",
             record.seq,
             record.taken_cycle,
             other.seq,
             other.free_since()
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // R beat against the oldest read of its ID
  // ---------------------------------------------------------------------------
  task automatic check_r_beat();
    request_record record;
    if (read_queue[s_axi_rid].size() == 0) begin
      fail($sformatf("R beat for ID 0x%0h with no read outstanding", s_axi_rid));
      return;
    end
    record = read_queue[s_axi_rid][0];
    foreach (outstanding[index]) begin
      request_record other;
      other = outstanding[index];
      if (other != record && !other.write && !other.legal && other.beats_out != 0)
        fail($sformatf(
             "R beat of request %0d inside the error burst of request %0d", record.seq, other.seq));
    end
    if (record.legal) begin
      `TB_CHECK(record.taken && record.taken_cycle < cycle, $sformatf(
                "R for request %0d before its bank response was taken", record.seq));
      `TB_CHECK(
          (s_axi_rdata == record.rsp_data || record.rsp_resp == DECERR) &&
                    s_axi_rresp == record.rsp_resp && s_axi_rlast,
          $sformatf(
          "R for request %0d (ID 0x%0h) has resp %0d last %0d and other data than the bank gave",
          record.seq,
          record.id,
          s_axi_rresp,
          s_axi_rlast
          ));
      record.beats_out = 1;
    end else begin
      `TB_CHECK(
          s_axi_rresp == SLVERR && s_axi_rdata == '0 && s_axi_rlast == (record.beats_out == 32'(record.len)),
          $sformatf(
          "error beat %0d of read %0d has resp %0d last %0d or nonzero data",
          record.beats_out,
          record.seq,
          s_axi_rresp,
          s_axi_rlast
          ));
      record.beats_out++;
    end
    if (s_axi_rlast || record.beats_out > 32'(record.len)) begin
      void'(read_queue[s_axi_rid].pop_front());
      if (read_queue[s_axi_rid].size() != 0) read_queue[s_axi_rid][0].front_cycle = cycle + 1;
      release_record(record);
    end
  endtask

  // ---------------------------------------------------------------------------
  // B against the oldest write of its ID
  // ---------------------------------------------------------------------------
  task automatic check_b();
    request_record record;
    if (write_queue[s_axi_bid].size() == 0) begin
      fail($sformatf("B for ID 0x%0h with no write outstanding", s_axi_bid));
      return;
    end
    record = write_queue[s_axi_bid].pop_front();
    if (write_queue[s_axi_bid].size() != 0) write_queue[s_axi_bid][0].front_cycle = cycle + 1;
    `TB_CHECK(record.w_done_cycle >= 0 && record.w_done_cycle < cycle, $sformatf(
              "B for write %0d before its last W beat", record.seq));
    if (record.legal) begin
      `TB_CHECK(record.taken && record.taken_cycle < cycle && s_axi_bresp == record.rsp_resp,
                $sformatf(
                "B for write %0d resp %0d, bank gave %0d (taken %0d)",
                record.seq,
                s_axi_bresp,
                record.rsp_resp,
                record.taken
                ));
    end else begin
      `TB_CHECK(s_axi_bresp == SLVERR, $sformatf(
                "B for unsupported write %0d resp %0d", record.seq, s_axi_bresp));
    end
    release_record(record);
  endtask

  // ---------------------------------------------------------------------------
  // Bank side: write data dispatch and responses
  // ---------------------------------------------------------------------------
  task automatic bank_model_cycle();
    request_record candidates[$];
    request_record choice;

    // write dispatch through the write data buffer read port
    s_wdb_rd_en <= 1'b0;
    if (($urandom % 100) < wdb_pct) begin
      foreach (outstanding[index]) begin
        request_record record;
        record = outstanding[index];
        if (record.legal && record.write && record.entry >= 0 && record.wdata_reported &&
            !record.dispatched &&
            (record.partition() != throttled_partition || throttle_release))
          candidates.push_back(record);
      end
      if (candidates.size() != 0) begin
        choice = candidates[$urandom%candidates.size()];
        choice.dispatched = 1'b1;
        s_wdb_rd_en    <= 1'b1;
        s_wdb_rd_entry <= ENTRY_W'(choice.entry);
        wdb_pending = choice;
      end
    end

    // responses, from registers
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bank_valid[bank] && s_rsp_ready[bank]) begin
        bank_valid[bank] <= 1'b0;
        bank_record[bank] = null;
      end
      if (bank_record[bank] != null) continue;
      candidates.delete();
      for (int index = 0; index < present_queue[bank].size(); index++) begin
        request_record record;
        record = present_queue[bank][index];
        if (record.partition() == throttled_partition && !throttle_release) continue;
        if (record.write && !record.wdb_checked) continue;
        if (fixed_latency != 0 && cycle < record.accept_cycle + longint'(fixed_latency)) continue;
        candidates.push_back(record);
        if (fixed_latency != 0) break;
      end
      if (candidates.size() == 0) continue;
      if (fixed_latency == 0 && ($urandom % 100) >= rsp_pct) continue;
      choice = candidates[(fixed_latency!=0)?0 : $urandom%candidates.size()];
      for (int index = 0; index < present_queue[bank].size(); index++) begin
        if (present_queue[bank][index] == choice) begin
          present_queue[bank].delete(index);
          break;
        end
      end
      choice.bank_loaded = 1'b1;
      choice.rsp_data =
          response_data(choice.entry, choice.addr[ADDR_WIDTH-1:6], response_sequence++);
      choice.rsp_resp = OKAY;
      if (($urandom % 100) < rsp_error_pct) choice.rsp_resp = ($urandom % 2 != 0) ? SLVERR : DECERR;
      bank_record[bank] = choice;
      bank_valid[bank]                   <= 1'b1;
      s_rsp_entry[bank*ENTRY_W+:ENTRY_W] <= ENTRY_W'(choice.entry);
      s_rsp_resp[bank*2+:2]              <= choice.rsp_resp;
      s_rsp_data[bank*DATA_W+:DATA_W]    <= choice.rsp_data;
    end
  endtask

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) s_rsp_valid[bank] = bank_valid[bank];
  end

  // ===========================================================================
  // Test sequences
  // ===========================================================================
  hw_l2_core_gen cores[NUM_CORES];

  function automatic void setup_cores(int unsigned rate, int unsigned read_share,
                                      int unsigned limit, int unsigned ids);
    for (int core = 0; core < NUM_CORES; core++) begin
      cores[core]                 = new(core);
      cores[core].num_partitions  = NUM_PARTITIONS;
      cores[core].addr_width      = ADDR_WIDTH;
      cores[core].rate_pct        = rate;
      cores[core].read_pct        = read_share;
      cores[core].max_outstanding = limit;
      cores[core].id_base         = core * 32;
      cores[core].id_count        = ids;
      cores[core].reserved_burst  = reserved_burst;
      cores[core].partitions.delete();
      cores[core].partitions.push_back(core % NUM_PARTITIONS);
      cores[core].partitions.push_back((core + 8) % NUM_PARTITIONS);
      cores[core].partitions.push_back((core * 7 + 3) % NUM_PARTITIONS);
      u_cu.cores.push_back(cores[core]);
    end
  endfunction

  task automatic reset_pulse(int unsigned length);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic int unsigned cu_outstanding();
    int unsigned total;
    total = 0;
    foreach (cores[core]) total += cores[core].outstanding;
    return total;
  endfunction

  task automatic drain(int unsigned limit);
    int unsigned waited;
    foreach (cores[core]) cores[core].enabled = 1'b0;
    throttle_release = 1'b1;
    waited = 0;
    while ((outstanding.size() != 0 || cu_outstanding() != 0 || s_axi_arvalid || s_axi_awvalid) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    `TB_CHECK(outstanding.size() == 0 && cu_outstanding() == 0, $sformatf(
              "%0d requests still outstanding after the drain", outstanding.size()));
  endtask

  task automatic directed_request(int core, bit write, bit [7:0] id, bit [63:0] addr,
                                  bit [7:0] user, bit [7:0] len = 0, bit [2:0] size = 6,
                                  bit [1:0] burst = 1, bit lock = 0);
    hw_l2_axi_txn txn;
    txn = new();
    txn.write = write;
    txn.id = id;
    txn.addr = addr;
    txn.user = user;
    txn.len = len;
    txn.size = size;
    txn.burst = burst;
    txn.lock = lock;
    txn.error_kind = (len != 0 || size != 6 || burst == 0 || burst == 3 ||
                      int'(user[5:0]) >= NUM_PARTITIONS) ? 1 : 0;
    if (write) begin
      for (int beat = 0; beat <= int'(len); beat++) begin
        txn.wdata.push_back(cores[core].random_data());
        txn.wstrb.push_back(cores[core].random_strobes());
      end
    end
    cores[core].directed.push_back(txn);
  endtask

  initial begin
    int unsigned seed_offset;
    int unsigned reserve;
    if (!$value$plusargs("test=%s", test_name)) test_name = "ingress_random";
    void'($value$plusargs("cycles=%d", run_cycles));
    trace = $test$plusargs("trace");
    void'($value$plusargs("order_slack=%d", order_slack));
    if ($test$plusargs("no_reserved_burst")) reserved_burst = 1'b0;

    // defaults
    cfg_latency_class = '0;
    cfg_req_reserve   = (REQ_ENTRIES >= 64) ? 8'd8 : 8'd2;
    for (int p = 0; p < NUM_PARTITIONS; p++) cfg_req_limit[p*8+:8] = 8'(REQ_ENTRIES);
    cfg_group_enable = 4'b1111;
    for (int g = 0; g < 4; g++)
    cfg_group_partition[g*PART_W+:PART_W] = PART_W'((g * 3 + 1) % NUM_PARTITIONS);
    bank_valid     = '{default: 1'b0};
    s_wdb_rd_en    = 1'b0;
    s_wdb_rd_entry = '0;
    s_rsp_entry    = '0;
    s_rsp_resp     = '0;
    s_rsp_data     = '0;

    setup_cores(40, 60, 24, 4);
    foreach (cores[core]) cores[core].lock_pct = 5;
    u_cu.rready_pct  = 70;
    u_cu.bready_pct  = 70;
    u_cu.w_delay_max = 3;

    case (test_name)
      "ingress_smoke": begin
        run_cycles = 400;
        foreach (cores[core]) cores[core].enabled = 1'b0;
        directed_request(0, 0, 8'h01, 64'h40, 8'h00);
        directed_request(0, 1, 8'h01, 64'h40, 8'h00);
        directed_request(0, 0, 8'h01, 64'h40, 8'h00);
        directed_request(1, 0, 8'h21, 64'h1000, 8'h41, 0, 6, 1, 1);
        directed_request(1, 1, 8'h21, 64'h1040, 8'h81, 0, 6, 2, 1);
        directed_request(2, 0, 8'h41, 64'h2000, 8'h02, 3);
        directed_request(2, 1, 8'h41, 64'h2000, 8'h02, 2);
        directed_request(3, 0, 8'h61, 64'h3000, 8'h03, 0, 5);
        directed_request(3, 1, 8'h61, 64'h3000, 8'h03, 0, 6, 0);
        directed_request(3, 0, 8'h62, 64'h3040, 8'h03, 0, 6, 3);
        directed_request(4, 0, 8'h81, 64'h4000, 8'hC4);
        directed_request(4, 0, 8'h81, 64'h4040, 8'hC4);
        directed_request(5, 1, 8'hA1, 64'h5000, 8'h05);
        if (NUM_PARTITIONS < 64) directed_request(6, 0, 8'hC1, 64'h6000, 8'h3F);
        u_cu.rready_pct = 100;
        u_cu.bready_pct = 100;
      end
      "ingress_random": begin
        foreach (cores[core]) cores[core].error_pct = 2;
        foreach (cores[core]) cores[core].error_mask = 15;
        cfg_latency_class[1] = 1'b1;
        cfg_latency_class[NUM_PARTITIONS-1] = 1'b1;
        reset_count = 1;
      end
      "ingress_errors": begin
        foreach (cores[core]) begin
          cores[core].error_pct  = 35;
          cores[core].error_mask = 15;
        end
        run_cycles = 8000;
      end
      "ingress_order": begin
        // two IDs per core and late, scattered bank answers
        foreach (cores[core]) cores[core].id_count = 2;
        rsp_pct = 8;
        run_cycles = 12000;
      end
      "ingress_backpressure": begin
        u_cu.rready_pct = 15;
        u_cu.bready_pct = 15;
        u_cu.w_delay_max = 12;
        u_cu.w_pct = 40;
        run_cycles = 10000;
      end
      "ingress_priority": begin
        // responses pile up behind a slow R and B, half of them latency-class
        for (int p = 0; p < NUM_PARTITIONS; p += 2) cfg_latency_class[p] = 1'b1;
        foreach (cores[core]) cores[core].id_count = 16;
        u_cu.ready_block = 40;
        rsp_pct = 60;
        rsp_error_pct = 0;
        run_cycles = 10000;
      end
      "ingress_bypass": begin
        foreach (cores[core]) begin
          cores[core].rate_pct = 3;
          cores[core].id_count = 32;
        end
        u_cu.rready_pct = 100;
        u_cu.bready_pct = 100;
        rsp_pct = 50;
        run_cycles = 10000;
      end
      "ingress_throughput": begin
        foreach (cores[core]) begin
          cores[core].rate_pct = 100;
          cores[core].read_pct = 100;
          cores[core].id_count = 32;
          cores[core].max_outstanding = 32;
          cores[core].loop_weight = 0;
          cores[core].zipf_weight = 0;
          cores[core].stream_weight = 1;
          cores[core].lock_pct = 0;
        end
        u_cu.rready_pct = 100;
        fixed_latency = 8;
        rsp_error_pct = 0;
        measure_throughput = 1'b1;
        run_cycles = 12500;
      end
      "ingress_part_full": begin
        // partition 1 is never answered until the release and fills the table,
        // while latency-class partition 2 keeps reading
        throttled_partition  = 1;
        cfg_latency_class[2] = 1'b1;
        for (int core = 0; core < NUM_CORES - 1; core++) begin
          cores[core].partitions.delete();
          cores[core].partitions.push_back(1);
          cores[core].rate_pct = 100;
          cores[core].max_outstanding = REQ_ENTRIES;
          cores[core].read_pct = 70;
        end
        cores[NUM_CORES-1].partitions.delete();
        cores[NUM_CORES-1].partitions.push_back(2);
        cores[NUM_CORES-1].latency_class = 1'b1;
        cores[NUM_CORES-1].rate_pct = 30;
        cores[NUM_CORES-1].read_pct = 100;
        cores[NUM_CORES-1].max_outstanding = 4;
        u_cu.rready_pct = 100;
        u_cu.bready_pct = 100;
        run_cycles = 6000;
      end
      "ingress_reset": begin
        reset_count = 6;
        foreach (cores[core]) cores[core].error_pct = 5;
        run_cycles = 12000;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    // first reset
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    fork
      begin
        // configuration changes and resets in mid-traffic
        int unsigned interval;
        interval = run_cycles / (reset_count + 1);
        for (int index = 0; index < int'(reset_count); index++) begin
          repeat ($urandom_range(interval, interval / 2)) @(posedge clk);
          reset_pulse($urandom_range(4, 1));
        end
      end
      begin
        if (test_name == "ingress_part_full") begin
          repeat (run_cycles / 2) @(posedge clk);
          // release, then a lowered limit for the second half
          phase_one_held = max_held_throttled;
          for (int core = 0; core < NUM_CORES - 1; core++) cores[core].enabled = 1'b0;
          throttle_release = 1'b1;
          for (int wait_cycles = 0; wait_cycles < 3000 && held_partition[1] != 0; wait_cycles++)
          @(posedge clk);
          throttle_release = 1'b0;
          cfg_req_limit[1*8+:8] = 8'(REQ_ENTRIES / 4 > 3 ? REQ_ENTRIES / 4 : 3);
          max_held_throttled = 0;
          repeat (4) @(posedge clk);
          for (int core = 0; core < NUM_CORES - 1; core++) cores[core].enabled = 1'b1;
        end
        if (test_name == "ingress_random") begin
          repeat (run_cycles / 3) @(posedge clk);
          cfg_latency_class[3] = 1'b1;
          cfg_req_limit[0+:8]  = 8'(REQ_ENTRIES / 2);
          cfg_group_enable     = 4'b0101;
        end
      end
      begin
        repeat (run_cycles) @(posedge clk);
      end
    join

    drain(20000);

    // =========================================================================
    // Results
    // =========================================================================
    `TB_CHECK(
        u_cu.accepted_count == accepted_total || reset_count != 0, $sformatf(
        "master counted %0d accepted requests, scoreboard %0d", u_cu.accepted_count, accepted_total
        ));
    `TB_CHECK(responses_total > 0 || test_name == "ingress_smoke", "no response completed");

    // the master's own record of unsupported requests
    foreach (u_cu.done_log[index]) begin
      hw_l2_axi_txn txn;
      txn = u_cu.done_log[index];
      if (txn.error_kind == 0) continue;
      `TB_CHECK(txn.resp.size() == (txn.write ? 1 : int'(txn.len) + 1) && txn.resp[0] == SLVERR,
                $sformatf(
                "master saw %0d responses, first %0d, for unsupported %s",
                txn.resp.size(),
                txn.resp[0],
                txn.image()
                ));
    end
    if (test_name == "ingress_smoke")
      `TB_CHECK(responses_total >= 13, "directed requests not all answered");
    $display("responses %0d, accepted %0d", responses_total, accepted_total);
    $display(
        "in-order bypass: %0d of %0d with R or B empty on R or B in the next cycle, %0d more behind a draining register",
        bypass_clean_fast, bypass_clean, bypass_draining);
    $display("cycles with a bank response valid and none taken: %0d", rsp_idle_cycles);
    $display("responses checked for latency class and age order on R and B: %0d", order_checks);
    $display("monitor reports checked: %0d", mon_reports);
    $display("requests presented in the first cycle after a reset: %0d", first_cycle_accesses);
    if (reset_count != 0)
      `TB_CHECK(first_cycle_accesses != 0, "no access in the first cycle after a reset");
    if (test_name == "ingress_throughput") begin
      $display("throughput: %0d R beats in 10000 cycles (%0.3f per cycle)", throughput_beats,
               real'(throughput_beats) / 10000.0);
      `TB_CHECK(throughput_beats >= 9000, "read throughput below 0.9 responses per cycle");
    end
    if (test_name == "ingress_bypass")
      `TB_CHECK(bypass_clean > 100, "too few clean bypass cases measured");
    if (test_name == "ingress_part_full") begin
      $display(
          "throttled partition held at most %0d entries, then %0d under limit %0d; latency-class reads accepted %0d, longest wait %0d cycles",
          phase_one_held, max_held_throttled, limit_of(1), latency_presented, latency_waits_max);
      `TB_CHECK(phase_one_held + 10 >= REQ_ENTRIES - 32'(cfg_req_reserve),
                "the throttled partition never filled the table");
      `TB_CHECK(max_held_throttled + 2 >= limit_of(1) && max_held_throttled <= limit_of(1),
                "the throttled partition did not reach its lowered limit");
      `TB_CHECK(latency_presented > 20, "too few latency-class reads");
      `TB_CHECK(latency_waits_max <= latency_grant_bound, $sformatf(
                "a latency-class read waited %0d cycles for ARREADY", latency_waits_max));
    end
    if (checks_failed != 0) $error("%0d checks failed", checks_failed);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $finish;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  initial begin
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, watchdog_cycles);
  end

endmodule
