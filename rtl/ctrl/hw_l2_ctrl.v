// =============================================================================
// hw_l2_ctrl.v : control unit, registers, commit and maintenance
// =============================================================================

`include "hw_l2_defs.vh"
`include "hw_l2_ctrl_map.vh"

module hw_l2_ctrl #(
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
    parameter         [31:0] EPOCH_CYCLES   = 32'd1048576,
    // Derived widths
    parameter integer        LINE_W         = ADDR_WIDTH - `HW_L2_OFFSET_W,
    parameter integer        BANK_W         = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1,
    parameter integer        SET_W          = $clog2(SETS_PER_BANK),
    parameter integer        WAY_W          = $clog2(NUM_WAYS),
    parameter integer        PART_W         = `HW_L2_PART_W,
    parameter integer        COUNT_W        = `HW_L2_COUNT_W
) (
    input  wire                                clk,
    input  wire                                rst_n,
    // APB3 slave
    input  wire                                s_apb_psel,
    input  wire                                s_apb_penable,
    input  wire                                s_apb_pwrite,
    input  wire [       `HW_L2_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [       `HW_L2_APB_DATA_W-1:0] s_apb_pwdata,
    output wire [       `HW_L2_APB_DATA_W-1:0] s_apb_prdata,
    output wire                                s_apb_pready,
    output wire                                s_apb_pslverr,
    output wire                                irq,
    // Partition settings
    output wire [          NUM_PARTITIONS-1:0] cfg_latency_class,
    output wire [          NUM_PARTITIONS-1:0] cfg_strict,
    output wire [        4*NUM_PARTITIONS-1:0] cfg_weight,
    output wire [  COUNT_W*NUM_PARTITIONS-1:0] cfg_mshr_min,
    output wire [  COUNT_W*NUM_PARTITIONS-1:0] cfg_mshr_max,
    output wire [        8*NUM_PARTITIONS-1:0] cfg_req_limit,
    output wire [ NUM_WAYS*NUM_PARTITIONS-1:0] cfg_part_mask,
    output wire [        9*NUM_PARTITIONS-1:0] cfg_bw_min,
    output wire [        9*NUM_PARTITIONS-1:0] cfg_bw_max,
    output wire [  COUNT_W*NUM_PARTITIONS-1:0] cfg_floor,
    output wire [  COUNT_W*NUM_PARTITIONS-1:0] cfg_ceiling,
    // Global settings
    output wire [                         7:0] cfg_req_reserve,
    output wire [                         7:0] cfg_burst,
    output wire [PART_W*`HW_L2_NUM_GROUPS-1:0] cfg_group_partition,
    output wire [       `HW_L2_NUM_GROUPS-1:0] cfg_group_enable,
    output wire                                cfg_alloc_enable,
    output wire                                cfg_alloc_mode,
    output wire [                        31:0] cfg_epoch_length,
    output wire                                cfg_init_done,
    output wire                                m_epoch_restart,
    output wire [       `HW_L2_NUM_GROUPS-1:0] m_group_clear,
    // Mask commit
    output wire                                m_commit_hold,
    input  wire [               NUM_BANKS-1:0] m_commit_drained,
    // Walker set ops
    output wire [               NUM_BANKS-1:0] m_walk_valid,
    input  wire [               NUM_BANKS-1:0] m_walk_ready,
    output wire [         NUM_BANKS*SET_W-1:0] m_walk_set,
    output wire [       `HW_L2_MAINT_OP_W-1:0] m_walk_op,
    output wire [          `HW_L2_SCOPE_W-1:0] m_walk_rule,
    output wire [                   WAY_W-1:0] m_walk_way,
    output wire [                  LINE_W-1:0] m_walk_base,
    output wire [                  LINE_W-1:0] m_walk_limit,
    output wire [                  PART_W-1:0] m_walk_partition,
    input  wire [               NUM_BANKS-1:0] m_walk_done_valid,
    input  wire [               NUM_BANKS-1:0] m_walk_done_again,
    // Completion marks
    output wire                                m_mark_valid,
    output wire                                m_mark_clean,
    input  wire [               NUM_BANKS-1:0] m_mark_busy,
    // Counter read
    output wire                                m_counter_rd_valid,
    output wire [                        10:0] m_counter_rd_addr,
    input  wire [                        31:0] m_counter_rd_data,
    // Allocator runs and apply
    input  wire                                s_epoch_valid,
    input  wire                                s_run_start,
    input  wire                                s_run_done,
    input  wire                                s_run_infeasible,
    input  wire                                s_running,
    input  wire [ NUM_WAYS*NUM_PARTITIONS-1:0] s_result_mask,
    input  wire                                s_apply_valid,
    output wire                                s_apply_ready,
    // Error reports
    input  wire [               NUM_BANKS-1:0] s_ecc_valid,
    input  wire [        NUM_BANKS*LINE_W-1:0] s_ecc_line,
    input  wire [         NUM_BANKS*SET_W-1:0] s_ecc_set,
    input  wire [         NUM_BANKS*WAY_W-1:0] s_ecc_way,
    input  wire [               NUM_BANKS-1:0] s_ecc_corr_valid,
    input  wire                                s_werr_valid,
    input  wire [                  LINE_W-1:0] s_werr_line,
    input  wire [                         1:0] s_werr_resp,
    // Initialization
    input  wire [               NUM_BANKS-1:0] s_bank_init_done,
    input  wire                                s_umon_init_done
);

  localparam integer ADDR_W = `HW_L2_APB_ADDR_W;
  localparam integer DATA_W = `HW_L2_APB_DATA_W;

  // ===========================================================================
  // APB request decode and capture
  // ===========================================================================
  // The request is decoded and checked in its setup phase and captured with
  // the result, so the access phase starts from flops. A write completes in
  // the first access cycle and takes effect at its closing edge. Only an APB
  // write changes a checked field, and none can complete between the two
  // phases. Rules on the commit, BUSY, the held result and the minima sum
  // are checked in the access phase.
  wire              setup = s_apb_psel && !s_apb_penable;
  wire              mshr_sum_over;
  wire              setup_part_hit;
  wire              setup_counter_hit;
  wire              setup_error;
  wire              setup_pending_check;
  wire              setup_busy_check;
  wire              setup_apply_check;
  wire              setup_sum_check;
  wire [DATA_W-1:0] part_rd_data;
  wire              commit_switch;

  hw_l2_ctrl_decode #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_WAYS      (NUM_WAYS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .REQ_ENTRIES   (REQ_ENTRIES)
  ) u_decode (
      .req_addr     (s_apb_paddr),
      .req_write    (s_apb_pwrite),
      .req_wdata    (s_apb_pwdata),
      .part_hit     (setup_part_hit),
      .counter_hit  (setup_counter_hit),
      .error        (setup_error),
      .pending_check(setup_pending_check),
      .busy_check   (setup_busy_check),
      .apply_check  (setup_apply_check),
      .sum_check    (setup_sum_check)
  );

  reg              active_reg;
  reg              write_reg;
  reg [ADDR_W-1:0] addr_reg;
  // Writes decode their own copy of the address, taken only by writes, so
  // the read select does not load the write enables
  reg [ADDR_W-1:0] write_addr_reg;
  // The result row has its own copy, taken only for that block, so the
  // 64-row select does not load the other read decodes
  reg [PART_W-1:0] result_row_reg;
  reg [DATA_W-1:0] wdata_reg;
  reg              part_hit_reg;
  reg              counter_read_reg;
  reg              error_reg;
  reg              pending_check_reg;
  reg              busy_check_reg;
  reg              apply_check_reg;
  reg              sum_check_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg        <= 1'b0;
      write_reg         <= 1'b0;
      addr_reg          <= {ADDR_W{1'b0}};
      write_addr_reg    <= {ADDR_W{1'b0}};
      result_row_reg    <= {PART_W{1'b0}};
      wdata_reg         <= {DATA_W{1'b0}};
      part_hit_reg      <= 1'b0;
      counter_read_reg  <= 1'b0;
      error_reg         <= 1'b0;
      pending_check_reg <= 1'b0;
      busy_check_reg    <= 1'b0;
      apply_check_reg   <= 1'b0;
      sum_check_reg     <= 1'b0;
    end else begin
      active_reg       <= setup;
      counter_read_reg <= setup && !s_apb_pwrite && setup_counter_hit && !setup_error;
      if (setup) begin
        write_reg         <= s_apb_pwrite;
        addr_reg          <= s_apb_paddr;
        wdata_reg         <= s_apb_pwdata;
        part_hit_reg      <= setup_part_hit;
        error_reg         <= setup_error;
        pending_check_reg <= setup_pending_check;
        busy_check_reg    <= setup_busy_check;
        apply_check_reg   <= setup_apply_check;
        sum_check_reg     <= setup_sum_check;
      end
      if (setup && s_apb_pwrite) begin
        write_addr_reg <= s_apb_paddr;
      end
      if (setup && (s_apb_paddr[ADDR_W-1:8] == `HW_L2_CTRL_RESULT_TAG)) begin
        result_row_reg <= s_apb_paddr[7:2];
      end
    end
  end

  wire commit_pending;
  wire maint_busy;
  wire result_ready;
  wire access = active_reg && s_apb_psel && s_apb_penable;
  wire error = error_reg || (pending_check_reg && commit_pending) ||
      (busy_check_reg && maint_busy) || (apply_check_reg && !result_ready);
  wire write_accept = access && write_reg && !error;
  wire apply_write = write_accept && apply_check_reg;

  // A PART_MSHR write takes one wait state, like a read. Its minima sum is
  // formed from the row in the first access cycle and registered, and the
  // write completes and lands in the second.
  reg mshr_done_reg;
  reg mshr_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mshr_done_reg  <= 1'b0;
      mshr_error_reg <= 1'b0;
    end else begin
      mshr_done_reg  <= access && write_reg && sum_check_reg;
      mshr_error_reg <= error_reg || mshr_sum_over;
    end
  end

  wire mshr_write = mshr_done_reg && !mshr_error_reg;
  wire part_write = (write_accept && part_hit_reg && !sum_check_reg) || mshr_write;

  // Any completing write that could start a commit or change a shadow row
  wire commit_write = access && pending_check_reg;

  // ===========================================================================
  // Partition table
  // ===========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker for the one-cycle switch
  wire [NUM_WAYS*NUM_PARTITIONS-1:0] shadow_mask;
  // verilator lint_on UNUSEDSIGNAL
  wire apply_now;
  wire removes_strict;

  hw_l2_ctrl_part #(
      .NUM_WAYS      (NUM_WAYS),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .REQ_ENTRIES   (REQ_ENTRIES),
      .PART_W        (PART_W),
      .COUNT_W       (COUNT_W)
  ) u_part (
      .clk              (clk),
      .rst_n            (rst_n),
      .select_capture   (setup),
      .select_partition (s_apb_paddr[10:5]),
      .wr_valid         (part_write),
      .wr_word          (addr_reg[4:2]),
      .wr_data          (wdata_reg),
      .rd_data          (part_rd_data),
      .mshr_sum_over    (mshr_sum_over),
      .load_shadow      (apply_now),
      .load_mask        (s_result_mask),
      .commit_switch    (commit_switch),
      .removes_strict   (removes_strict),
      .shadow_mask      (shadow_mask),
      .cfg_part_mask    (cfg_part_mask),
      .cfg_latency_class(cfg_latency_class),
      .cfg_strict       (cfg_strict),
      .cfg_weight       (cfg_weight),
      .cfg_mshr_min     (cfg_mshr_min),
      .cfg_mshr_max     (cfg_mshr_max),
      .cfg_req_limit    (cfg_req_limit),
      .cfg_bw_min       (cfg_bw_min),
      .cfg_bw_max       (cfg_bw_max),
      .cfg_floor        (cfg_floor),
      .cfg_ceiling      (cfg_ceiling)
  );

  // ===========================================================================
  // Mask commit
  // ===========================================================================
  wire commit_write_start;
  wire commit_start = commit_write_start || apply_now;

  hw_l2_ctrl_commit #(
      .NUM_BANKS(NUM_BANKS)
  ) u_commit (
      .clk             (clk),
      .rst_n           (rst_n),
      .commit_start    (commit_start),
      .commit_pending  (commit_pending),
      .commit_switch   (commit_switch),
      .m_commit_hold   (m_commit_hold),
      .m_commit_drained(m_commit_drained)
  );

  // ===========================================================================
  // Allocator status, results and apply
  // ===========================================================================
  wire [DATA_W-1:0] alloc_rd_data;

  hw_l2_ctrl_alloc #(
      .NUM_WAYS      (NUM_WAYS),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .PART_W        (PART_W)
  ) u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .apply_write     (apply_write),
      .commit_write    (commit_write),
      .req_addr        (addr_reg),
      .result_row      (result_row_reg),
      .rd_data         (alloc_rd_data),
      .result_ready    (result_ready),
      .s_epoch_valid   (s_epoch_valid),
      .cfg_alloc_mode  (cfg_alloc_mode),
      .s_run_start     (s_run_start),
      .s_run_done      (s_run_done),
      .s_run_infeasible(s_run_infeasible),
      .s_running       (s_running),
      .s_result_mask   (s_result_mask),
      .s_apply_valid   (s_apply_valid),
      .s_apply_ready   (s_apply_ready),
      .commit_pending  (commit_pending),
      .apply_now       (apply_now)
  );

  // ===========================================================================
  // Maintenance and sweeper
  // ===========================================================================
  wire [DATA_W-1:0] maint_rd_data;
  wire              maint_done_event;
  reg               sweep_ask_reg;

  // A switch that takes ways from a strict partition asks for a sweep pass
  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_ask_reg <= 1'b0;
    end else begin
      sweep_ask_reg <= commit_switch && removes_strict;
    end
  end

  hw_l2_ctrl_maint #(
      .NUM_BANKS    (NUM_BANKS),
      .NUM_WAYS     (NUM_WAYS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .ADDR_WIDTH   (ADDR_WIDTH),
      .LINE_W       (LINE_W),
      .BANK_W       (BANK_W),
      .SET_W        (SET_W),
      .WAY_W        (WAY_W),
      .PART_W       (PART_W)
  ) u_maint (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_valid         (write_accept),
      .wr_addr          (write_addr_reg),
      .req_addr         (addr_reg),
      .req_wdata        (wdata_reg),
      .rd_data          (maint_rd_data),
      .init_done        (cfg_init_done),
      .sweep_ask        (sweep_ask_reg),
      .maint_busy       (maint_busy),
      .maint_done_event (maint_done_event),
      .m_walk_valid     (m_walk_valid),
      .m_walk_ready     (m_walk_ready),
      .m_walk_set       (m_walk_set),
      .m_walk_op        (m_walk_op),
      .m_walk_rule      (m_walk_rule),
      .m_walk_way       (m_walk_way),
      .m_walk_base      (m_walk_base),
      .m_walk_limit     (m_walk_limit),
      .m_walk_partition (m_walk_partition),
      .m_walk_done_valid(m_walk_done_valid),
      .m_walk_done_again(m_walk_done_again),
      .m_mark_valid     (m_mark_valid),
      .m_mark_clean     (m_mark_clean),
      .m_mark_busy      (m_mark_busy)
  );

  // ===========================================================================
  // Error logs
  // ===========================================================================
  wire [DATA_W-1:0] errlog_rd_data;
  wire              uncorr_event;

  hw_l2_ctrl_errlog #(
      .NUM_BANKS (NUM_BANKS),
      .ADDR_WIDTH(ADDR_WIDTH),
      .LINE_W    (LINE_W),
      .BANK_W    (BANK_W),
      .SET_W     (SET_W),
      .WAY_W     (WAY_W)
  ) u_errlog (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_ecc_valid     (s_ecc_valid),
      .s_ecc_line      (s_ecc_line),
      .s_ecc_set       (s_ecc_set),
      .s_ecc_way       (s_ecc_way),
      .s_ecc_corr_valid(s_ecc_corr_valid),
      .s_werr_valid    (s_werr_valid),
      .s_werr_line     (s_werr_line),
      .s_werr_resp     (s_werr_resp),
      .req_addr        (addr_reg),
      .rd_data         (errlog_rd_data),
      .uncorr_event    (uncorr_event)
  );

  // ===========================================================================
  // Global registers
  // ===========================================================================
  wire [DATA_W-1:0] global_rd_data;
  wire              irq_out;

  hw_l2_ctrl_global #(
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
      .EPOCH_CYCLES  (EPOCH_CYCLES),
      .PART_W        (PART_W)
  ) u_global (
      .clk                (clk),
      .rst_n              (rst_n),
      .wr_valid           (write_accept),
      .wr_addr            (write_addr_reg),
      .req_addr           (addr_reg),
      .req_wdata          (wdata_reg),
      .rd_data            (global_rd_data),
      .maint_done_event   (maint_done_event),
      .uncorr_event       (uncorr_event),
      .s_epoch_valid      (s_epoch_valid),
      .s_bank_init_done   (s_bank_init_done),
      .s_umon_init_done   (s_umon_init_done),
      .commit_pending     (commit_pending),
      .commit_start       (commit_write_start),
      .irq                (irq_out),
      .cfg_req_reserve    (cfg_req_reserve),
      .cfg_burst          (cfg_burst),
      .cfg_epoch_length   (cfg_epoch_length),
      .cfg_alloc_enable   (cfg_alloc_enable),
      .cfg_alloc_mode     (cfg_alloc_mode),
      .cfg_group_partition(cfg_group_partition),
      .cfg_group_enable   (cfg_group_enable),
      .cfg_init_done      (cfg_init_done),
      .m_epoch_restart    (m_epoch_restart),
      .m_group_clear      (m_group_clear)
  );

  // ===========================================================================
  // APB response
  // ===========================================================================
  // A read takes one wait state. Its data is selected in the first access
  // cycle and returned from a register in the second, so the register read
  // mux has a whole cycle and none of it reaches the APB outputs. Counters
  // and monitor registers sit in umon, which is asked from a register in the
  // first access cycle, so their reads take two. Umon registers the request
  // and holds the value from the third cycle, and PRDATA takes it from there
  // to give umon's select a whole cycle.
  wire [DATA_W-1:0] rd_data = part_hit_reg ? part_rd_data :
      (global_rd_data | errlog_rd_data | maint_rd_data | alloc_rd_data);

  reg read_done_reg;
  reg read_error_reg;
  reg counter_wait_reg;
  reg counter_done_reg;
  reg [DATA_W-1:0] read_data_reg;
  // PREADY of the next cycle, from the same terms as the done flags
  reg ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_done_reg    <= 1'b0;
      read_error_reg   <= 1'b0;
      counter_wait_reg <= 1'b0;
      counter_done_reg <= 1'b0;
      read_data_reg    <= {DATA_W{1'b0}};
      ready_reg        <= 1'b0;
    end else begin
      read_done_reg <= (access && !write_reg && !counter_read_reg) || counter_wait_reg;
      read_error_reg <= error_reg && !counter_wait_reg;
      counter_wait_reg <= access && counter_read_reg;
      counter_done_reg <= counter_wait_reg;
      read_data_reg <= error_reg ? {DATA_W{1'b0}} : rd_data;
      ready_reg <= (setup && s_apb_pwrite && !setup_sum_check) ||
          (access && write_reg && sum_check_reg) ||
          (access && !write_reg && !counter_read_reg) || counter_wait_reg;
    end
  end

  assign m_counter_rd_valid = counter_read_reg;
  assign m_counter_rd_addr  = addr_reg[12:2];

  // The response outputs follow rst_n directly, so they are low from the
  // first cycle of a reset rather than from its first edge.
  wire write_done = active_reg && write_reg && !sum_check_reg;

  assign s_apb_pready = rst_n && ready_reg;
  assign s_apb_pslverr = rst_n && ((write_done && error) || (mshr_done_reg && mshr_error_reg) ||
                                   (read_done_reg && read_error_reg));
  assign s_apb_prdata = !read_done_reg ? {DATA_W{1'b0}} :
      counter_done_reg ? m_counter_rd_data : read_data_reg;
  assign irq = rst_n && irq_out;

endmodule
