// =============================================================================
// tb_ctrl.sv : control unit register testbench with map model
// =============================================================================

`include "hw_l2_defs.vh"
`include "hw_l2_regs_defs.svh"

module tb_ctrl #(
    parameter int          NUM_BANKS      = 4,
    parameter int          NUM_WAYS       = 16,
    parameter int          SETS_PER_BANK  = 1024,
    parameter int          NUM_PARTITIONS = 64,
    parameter int          SAMPLED_SETS   = 32,
    parameter int          MSHRS_PER_BANK = 16,
    parameter int          MSHR_TARGETS   = 4,
    parameter int          WBB_ENTRIES    = 16,
    parameter int          REQ_ENTRIES    = 128,
    parameter int          ADDR_WIDTH     = 40,
    parameter logic [31:0] EPOCH_CYCLES   = 32'd1048576
);

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int NB = NUM_BANKS;
  localparam int NW = NUM_WAYS;
  localparam int NP = NUM_PARTITIONS;
  localparam int LINE_W = ADDR_WIDTH - 6;
  localparam int SET_W = $clog2(SETS_PER_BANK);
  localparam int WAY_W = $clog2(NUM_WAYS);
  localparam int PART_W = `HW_L2_PART_W;
  localparam int COUNT_W = `HW_L2_COUNT_W;
  localparam int GROUPS = `HW_L2_NUM_GROUPS;
  localparam int WATCHDOG = 3000000;
  localparam int LOW_W = 26;
  localparam int HIGH_W = LINE_W - LOW_W;
  localparam logic [SET_W-1:0] LAST_SET = SET_W'(SETS_PER_BANK - 1);

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                     psel = 1'b0;
  logic                     penable = 1'b0;
  logic                     pwrite = 1'b0;
  logic [             15:0] paddr = '0;
  logic [             31:0] pwdata = '0;
  wire  [             31:0] prdata;
  wire                      pready;
  wire                      pslverr;
  wire                      irq;

  wire  [           NP-1:0] cfg_latency_class;
  wire  [           NP-1:0] cfg_strict;
  wire  [         4*NP-1:0] cfg_weight;
  wire  [   COUNT_W*NP-1:0] cfg_mshr_min;
  wire  [   COUNT_W*NP-1:0] cfg_mshr_max;
  wire  [         8*NP-1:0] cfg_req_limit;
  wire  [        NW*NP-1:0] cfg_part_mask;
  wire  [         9*NP-1:0] cfg_bw_min;
  wire  [         9*NP-1:0] cfg_bw_max;
  wire  [   COUNT_W*NP-1:0] cfg_floor;
  wire  [   COUNT_W*NP-1:0] cfg_ceiling;
  wire  [              7:0] cfg_req_reserve;
  wire  [              7:0] cfg_burst;
  wire  [PART_W*GROUPS-1:0] cfg_group_partition;
  wire  [       GROUPS-1:0] cfg_group_enable;
  wire                      cfg_alloc_enable;
  wire                      cfg_alloc_mode;
  wire  [             31:0] cfg_epoch_length;
  wire                      cfg_init_done;
  wire                      m_epoch_restart;
  wire  [       GROUPS-1:0] m_group_clear;
  wire                      m_commit_hold;
  logic [           NB-1:0] m_commit_drained;
  logic                     s_epoch_valid = 1'b0;
  logic [           NB-1:0] s_ecc_valid = '0;
  logic [    NB*LINE_W-1:0] s_ecc_line = '0;
  logic [     NB*SET_W-1:0] s_ecc_set = '0;
  logic [     NB*WAY_W-1:0] s_ecc_way = '0;
  logic [           NB-1:0] s_ecc_corr_valid = '0;
  logic                     s_werr_valid = 1'b0;
  logic [       LINE_W-1:0] s_werr_line = '0;
  logic [              1:0] s_werr_resp = '0;
  logic [           NB-1:0] s_bank_init_done = '0;
  logic                     s_umon_init_done = 1'b0;

  wire  [           NB-1:0] m_walk_valid;
  wire  [           NB-1:0] m_walk_ready;
  wire  [     NB*SET_W-1:0] m_walk_set;
  wire  [              1:0] m_walk_op;
  wire  [              1:0] m_walk_rule;
  wire  [        WAY_W-1:0] m_walk_way;
  wire  [       LINE_W-1:0] m_walk_base;
  wire  [       LINE_W-1:0] m_walk_limit;
  wire  [       PART_W-1:0] m_walk_partition;
  logic [           NB-1:0] m_walk_done_valid = '0;
  logic [           NB-1:0] m_walk_done_again = '0;
  wire                      m_mark_valid;
  wire                      m_mark_clean;
  logic [           NB-1:0] m_mark_busy = '0;
  wire                      m_counter_rd_valid;
  wire  [             10:0] m_counter_rd_addr;
  logic [             31:0] m_counter_rd_data = '0;
  logic                     s_run_start = 1'b0;
  logic                     s_run_done = 1'b0;
  logic                     s_run_infeasible = 1'b0;
  logic                     s_running = 1'b0;
  logic [        NW*NP-1:0] s_result_mask = '0;
  logic                     s_apply_valid = 1'b0;
  wire                      s_apply_ready;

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
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_psel         (psel),
      .s_apb_penable      (penable),
      .s_apb_pwrite       (pwrite),
      .s_apb_paddr        (paddr),
      .s_apb_pwdata       (pwdata),
      .s_apb_prdata       (prdata),
      .s_apb_pready       (pready),
      .s_apb_pslverr      (pslverr),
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
      .m_epoch_restart    (m_epoch_restart),
      .m_group_clear      (m_group_clear),
      .m_commit_hold      (m_commit_hold),
      .m_commit_drained   (m_commit_drained),
      .m_walk_valid       (m_walk_valid),
      .m_walk_ready       (m_walk_ready),
      .m_walk_set         (m_walk_set),
      .m_walk_op          (m_walk_op),
      .m_walk_rule        (m_walk_rule),
      .m_walk_way         (m_walk_way),
      .m_walk_base        (m_walk_base),
      .m_walk_limit       (m_walk_limit),
      .m_walk_partition   (m_walk_partition),
      .m_walk_done_valid  (m_walk_done_valid),
      .m_walk_done_again  (m_walk_done_again),
      .m_mark_valid       (m_mark_valid),
      .m_mark_clean       (m_mark_clean),
      .m_mark_busy        (m_mark_busy),
      .m_counter_rd_valid (m_counter_rd_valid),
      .m_counter_rd_addr  (m_counter_rd_addr),
      .m_counter_rd_data  (m_counter_rd_data),
      .s_epoch_valid      (s_epoch_valid),
      .s_run_start        (s_run_start),
      .s_run_done         (s_run_done),
      .s_run_infeasible   (s_run_infeasible),
      .s_running          (s_running),
      .s_result_mask      (s_result_mask),
      .s_apply_valid      (s_apply_valid),
      .s_apply_ready      (s_apply_ready),
      .s_ecc_valid        (s_ecc_valid),
      .s_ecc_line         (s_ecc_line),
      .s_ecc_set          (s_ecc_set),
      .s_ecc_way          (s_ecc_way),
      .s_ecc_corr_valid   (s_ecc_corr_valid),
      .s_werr_valid       (s_werr_valid),
      .s_werr_line        (s_werr_line),
      .s_werr_resp        (s_werr_resp),
      .s_bank_init_done   (s_bank_init_done),
      .s_umon_init_done   (s_umon_init_done)
  );

  hw_l2_apb_chk #(
      .ADDR_W(16),
      .DATA_W(32)
  ) u_apb_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // ===========================================================================
  // Results
  // ===========================================================================
  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("%0t: %s", $time, what);
    end
  endtask

  // ===========================================================================
  // Bank drain models
  // ===========================================================================
  // Each bank raises drained a random number of cycles after it sees the
  // hold. drain_stall keeps every bank busy for the directed commit cases.
  int unsigned drain_max = 6;
  bit          drain_stall = 1'b0;

  for (genvar b = 0; b < NB; b++) begin : g_bank
    int unsigned wait_count;
    always @(posedge clk) begin
      if (!rst_n) begin
        m_commit_drained[b] <= 1'b0;
        wait_count = 0;
      end else if (!m_commit_hold) begin
        m_commit_drained[b] <= 1'b0;
        wait_count = $urandom_range(drain_max, 0);
      end else if (!drain_stall) begin
        if (wait_count == 0) m_commit_drained[b] <= 1'b1;
        else wait_count--;
      end
    end
  end

  int unsigned accesses = 0;
  int unsigned refused = 0;
  int unsigned switches = 0;
  int unsigned maint_starts = 0;
  int unsigned maint_jobs = 0;
  int unsigned sweep_jobs = 0;
  int unsigned set_ops = 0;
  int unsigned applies = 0;
  int unsigned counter_reads = 0;

  // ===========================================================================
  // Bank walker, miss unit marks, umon counters and allocator models
  // ===========================================================================
  // Each bank takes a set op after a random delay and reports it done after
  // a random latency, asking for the set again now and then. The miss units
  // hold their mark busy for a random time after the marks. Umon answers a
  // counter read with a value derived from its address. The allocator runs
  // at random, ends feasible or not, and asks to apply in automatic mode.
  int unsigned ready_pct = 70;
  int unsigned again_pct = 15;
  int unsigned walk_latency_max = 3;
  int unsigned mark_max = 6;
  int unsigned alloc_pct = 0;
  logic [NB-1:0] ready_roll = '0;

  assign m_walk_ready = m_walk_valid & ready_roll;

  always @(negedge clk) begin
    for (int b = 0; b < NB; b++) ready_roll[b] = $urandom_range(99, 0) < ready_pct;
  end

  for (genvar b = 0; b < NB; b++) begin : g_walk_bank
    bit outstanding;
    int unsigned countdown;
    always @(posedge clk) begin
      if (!rst_n) begin
        m_walk_done_valid[b] <= 1'b0;
        m_walk_done_again[b] <= 1'b0;
        outstanding = 0;
      end else begin
        m_walk_done_valid[b] <= 1'b0;
        m_walk_done_again[b] <= 1'b0;
        if (outstanding) begin
          if (countdown == 0) begin
            m_walk_done_valid[b] <= 1'b1;
            m_walk_done_again[b] <= $urandom_range(99, 0) < again_pct;
            outstanding = 0;
          end else countdown--;
        end
        if (m_walk_valid[b] && m_walk_ready[b]) begin
          outstanding = 1;
          countdown   = $urandom_range(walk_latency_max, 0);
        end
      end
    end
  end

  // Often no bank has marked items, so the earliest completion is seen
  int unsigned mark_left[NB];

  always @(posedge clk) begin
    if (!rst_n) begin
      m_mark_busy <= '0;
      for (int b = 0; b < NB; b++) mark_left[b] = 0;
    end else begin
      automatic bit quiet = $urandom_range(99, 0) < 40;
      for (int b = 0; b < NB; b++) begin
        if (m_mark_valid) mark_left[b] = quiet ? 0 : $urandom_range(mark_max, 0);
        else if (mark_left[b] != 0) mark_left[b]--;
        m_mark_busy[b] <= (mark_left[b] != 0);
      end
    end
  end

  function automatic logic [31:0] counter_value(input logic [10:0] word);
    return (32'h9E37_79B9 * (32'(word) + 1)) ^ 32'h5A5A_0000;
  endfunction

  always @(posedge clk) begin
    if (m_counter_rd_valid) m_counter_rd_data <= counter_value(m_counter_rd_addr);
  end

  bit          alloc_mode_seen;
  int unsigned run_left;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_run_start      <= 1'b0;
      s_run_done       <= 1'b0;
      s_run_infeasible <= 1'b0;
      s_running        <= 1'b0;
      s_apply_valid    <= 1'b0;
      s_result_mask    <= '0;
      alloc_mode_seen = 0;
      run_left = 0;
    end else begin
      s_run_start      <= 1'b0;
      s_run_done       <= 1'b0;
      s_run_infeasible <= 1'b0;
      if (s_epoch_valid) alloc_mode_seen = cfg_alloc_mode;
      if (s_apply_valid && s_apply_ready) s_apply_valid <= 1'b0;
      if (run_left != 0) begin
        run_left--;
        if (run_left == 0) begin
          automatic bit infeasible = $urandom_range(3, 0) == 0;
          s_running        <= 1'b0;
          s_run_done       <= 1'b1;
          s_run_infeasible <= infeasible;
          if (!infeasible) begin
            for (int p = 0; p < NP; p++) s_result_mask[p*NW+:NW] <= NW'($urandom);
            if (alloc_mode_seen) s_apply_valid <= 1'b1;
          end
        end
      end else if (alloc_pct != 0 && $urandom_range(999, 0) < alloc_pct) begin
        s_run_start <= 1'b1;
        s_running   <= 1'b1;
        run_left = $urandom_range(20, 1);
      end
    end
  end

  // ===========================================================================
  // Register model
  // ===========================================================================
  // Written from the register map. Reset values come from the C header, with
  // the fields that the map gives by a parameter name replaced by the
  // parameter. The model state of a cycle is read before it is updated for
  // the next one.
  function automatic logic [31:0] put(input logic [31:0] value, input logic [31:0] mask,
                                      input logic [31:0] shift, input logic [31:0] field);
    return (value & ~mask) | ((field << shift) & mask);
  endfunction

  function automatic bit flag(input logic [31:0] value, input logic [31:0] mask);
    return (value & mask) != 0;
  endfunction

  function automatic logic [31:0] get(input logic [31:0] value, input logic [31:0] mask,
                                      input logic [31:0] shift);
    return (value & mask) >> shift;
  endfunction

  localparam logic [31:0] WAYS_ALL = (32'd1 << NW) - 1;
  localparam int RESERVE_RESET = (REQ_ENTRIES / 4 < 8) ? REQ_ENTRIES / 4 : 8;

  logic        [         31:0] m_mask            [    NP];
  logic        [         31:0] m_shadow          [    NP];
  logic        [         31:0] m_ctrl            [    NP];
  logic        [         31:0] m_mshr            [    NP];
  logic        [         31:0] m_limit           [    NP];
  logic        [         31:0] m_bw              [    NP];
  logic        [         31:0] m_alloc           [    NP];
  logic        [         31:0] m_mon             [GROUPS];
  logic        [         31:0] m_irq_enable;
  logic        [         31:0] m_reserve;
  logic        [         31:0] m_burst;
  logic        [         31:0] m_epoch_length;
  logic        [         31:0] m_epoch_count;
  logic        [         31:0] m_alloc_ctrl;
  bit                          m_maint_done;
  bit                          m_uncorr;
  bit                          m_init_done;
  bit                          m_pending;
  bit                          m_switched;
  bit                          m_irq;
  bit                          m_restart;
  logic        [   GROUPS-1:0] m_clear;
  logic        [   LINE_W-1:0] m_ecc_line;
  logic        [         31:0] m_ecc_loc;
  logic        [         31:0] m_ecc_count;
  logic        [         31:0] m_corr_count;
  logic        [   LINE_W-1:0] m_werr_line;
  logic        [          1:0] m_werr_resp;
  logic        [         31:0] m_werr_count;

  // Maintenance operands, BUSY and the sweep
  logic        [          1:0] m_maint_op;
  logic        [          1:0] m_maint_scope;
  logic        [         31:0] m_maint_set;
  logic        [         31:0] m_maint_way;
  logic        [   LINE_W-1:0] m_maint_base;
  logic        [   LINE_W-1:0] m_maint_limit;
  logic        [         31:0] m_maint_part;
  bit                          m_busy;
  bit                          m_sweep_wanted;
  bit                          m_ask;
  bit                          m_ask_prev;
  bit                          m_ask_prev2;
  bit                          m_maint_skipped;

  // The job on the walker bus
  bit                          j_active;
  bit                          j_sweep;
  bit                          j_marked;
  int unsigned                 j_mark_cycle;
  int unsigned                 j_last_done_cycle;
  logic        [          1:0] j_op;
  logic        [          1:0] j_rule;
  logic        [    WAY_W-1:0] j_way;
  logic        [   LINE_W-1:0] j_base;
  logic        [   LINE_W-1:0] j_limit;
  logic        [   PART_W-1:0] j_part;
  bit                          w_in              [    NB];
  bit                          w_busy            [    NB];
  bit                          w_repeat          [    NB];
  bit                          w_finished        [    NB];
  logic        [    SET_W-1:0] w_next            [    NB];
  logic        [    SET_W-1:0] w_last            [    NB];
  bit                          w_single;

  // Allocator status
  bit                          m_mode;
  bit                          m_ready;
  bit                          m_infeasible;

  // Read expected in the first access cycle and checked at completion
  int unsigned                 rd_waiting;
  bit                          rd_error;
  logic        [         31:0] rd_expected;
  logic        [         15:0] rd_addr;
  int unsigned                 cycle;

  // Error reports as presented, applied one cycle later as the unit does
  logic        [       NB-1:0] d_ecc_valid;
  logic        [NB*LINE_W-1:0] d_ecc_line;
  logic        [ NB*SET_W-1:0] d_ecc_set;
  logic        [ NB*WAY_W-1:0] d_ecc_way;
  logic        [       NB-1:0] d_corr_valid;
  logic                        d_werr_valid;
  bit                          d_epoch_valid;
  logic        [   LINE_W-1:0] d_werr_line;
  logic        [          1:0] d_werr_resp;

  function automatic void model_reset();
    for (int p = 0; p < NP; p++) begin
      m_mask[p] = `C_HW_L2_PART_MASK_RESET & WAYS_ALL;
      m_shadow[p] = `C_HW_L2_PART_SHADOW_RESET & WAYS_ALL;
      m_ctrl[p] = `C_HW_L2_PART_CTRL_RESET;
      m_mshr[p] = put(
          `C_HW_L2_PART_MSHR_RESET,
          `C_HW_L2_PART_MSHR_MAX_MASK,
          `C_HW_L2_PART_MSHR_MAX_SHIFT,
          MSHRS_PER_BANK
      );
      m_limit[p] = put(
          `C_HW_L2_PART_REQ_LIMIT_RESET,
          `C_HW_L2_PART_REQ_LIMIT_LIMIT_MASK,
          `C_HW_L2_PART_REQ_LIMIT_LIMIT_SHIFT,
          REQ_ENTRIES
      );
      m_bw[p] = `C_HW_L2_PART_BW_RESET;
      m_alloc[p] = put(
          `C_HW_L2_PART_ALLOC_RESET,
          `C_HW_L2_PART_ALLOC_CEILING_MASK,
          `C_HW_L2_PART_ALLOC_CEILING_SHIFT,
          NW
      );
    end
    for (int g = 0; g < GROUPS; g++) m_mon[g] = `C_HW_L2_MON_CTRL_RESET;
    m_irq_enable = `C_HW_L2_IRQ_ENABLE_RESET;
    m_reserve = put(
        `C_HW_L2_REQ_RESERVE_RESET,
        `C_HW_L2_REQ_RESERVE_ENTRIES_MASK,
        `C_HW_L2_REQ_RESERVE_ENTRIES_SHIFT,
        RESERVE_RESET
    );
    m_burst = `C_HW_L2_REG_BURST_RESET;
    m_epoch_length = EPOCH_CYCLES;
    m_epoch_count = 0;
    m_alloc_ctrl = `C_HW_L2_ALLOC_CTRL_RESET;
    m_maint_done = flag(`C_HW_L2_STATUS_RESET, `C_HW_L2_STATUS_MAINT_DONE_MASK);
    m_uncorr = flag(`C_HW_L2_STATUS_RESET, `C_HW_L2_STATUS_UNCORR_ERR_MASK);
    m_init_done = flag(`C_HW_L2_STATUS_RESET, `C_HW_L2_STATUS_INIT_DONE_MASK);
    m_pending = flag(`C_HW_L2_MASK_COMMIT_RESET, `C_HW_L2_MASK_COMMIT_PENDING_MASK);
    m_switched = 0;
    m_irq = 0;
    m_restart = 0;
    m_clear = '0;
    m_ecc_line = '0;
    m_ecc_loc = 0;
    m_ecc_count = 0;
    m_corr_count = 0;
    m_werr_line = '0;
    m_werr_resp = '0;
    m_werr_count = 0;
    d_ecc_valid = '0;
    d_corr_valid = '0;
    d_werr_valid = 1'b0;
    d_epoch_valid = 0;
    m_maint_op = 0;
    m_maint_scope = 0;
    m_maint_set = 0;
    m_maint_way = 0;
    m_maint_base = '0;
    m_maint_limit = '0;
    m_maint_part = 0;
    m_busy = 0;
    m_sweep_wanted = 0;
    m_ask = 0;
    m_ask_prev = 0;
    m_ask_prev2 = 0;
    m_maint_skipped = 0;
    j_active = 0;
    j_marked = 0;
    for (int b = 0; b < NB; b++) begin
      w_in[b] = 0;
      w_busy[b] = 0;
      w_repeat[b] = 0;
      w_finished[b] = 0;
    end
    m_mode = 0;
    m_ready = 0;
    m_infeasible = 0;
    rd_waiting = 0;
  endfunction

  function automatic logic [31:0] addr_low(input logic [LINE_W-1:0] line);
    return {line[25:0], 6'd0};
  endfunction

  function automatic logic [31:0] addr_high(input logic [LINE_W-1:0] line);
    logic [63:0] wide;
    wide = 64'(line) << 6;
    return wide[63:32];
  endfunction

  // Expected response of one access from the model state of its access cycle
  function automatic void model_access(input logic [15:0] address, input bit write,
                                       input logic [31:0] data, output bit error,
                                       output logic [31:0] rdata);
    logic [31:0] addr = 32'(address);
    bit mapped = 0;
    bit read_only = 0;
    bit bad_field = 0;
    int p;
    int word;
    int g;
    logic [31:0] lo;
    logic [31:0] hi;
    rdata = 0;
    if (addr[1:0] != 0) begin
      error = 1;
      return;
    end
    if (addr < 32'h0200) begin
      mapped = 1;
      case (addr)
        `C_HW_L2_ID: begin
          read_only = 1;
          rdata = `C_HW_L2_ID_VALUE;
        end
        `C_HW_L2_VERSION: begin
          read_only = 1;
          rdata = `C_HW_L2_VERSION_RESET;
        end
        `C_HW_L2_PARAM_CACHE: begin
          read_only = 1;
          rdata = `C_HW_L2_PARAM_CACHE_RESET;
          rdata = put(rdata, `C_HW_L2_PARAM_CACHE_BANKS_MASK, `C_HW_L2_PARAM_CACHE_BANKS_SHIFT, NB);
          rdata = put(rdata, `C_HW_L2_PARAM_CACHE_WAYS_MASK, `C_HW_L2_PARAM_CACHE_WAYS_SHIFT, NW);
          rdata = put(rdata, `C_HW_L2_PARAM_CACHE_PARTITIONS_MASK,
                      `C_HW_L2_PARAM_CACHE_PARTITIONS_SHIFT, NP);
          rdata = put(
              rdata,
              `C_HW_L2_PARAM_CACHE_SAMPLED_SETS_MASK,
              `C_HW_L2_PARAM_CACHE_SAMPLED_SETS_SHIFT,
              SAMPLED_SETS
          );
        end
        `C_HW_L2_PARAM_MISS: begin
          read_only = 1;
          rdata = `C_HW_L2_PARAM_MISS_RESET;
          rdata = put(rdata, `C_HW_L2_PARAM_MISS_SET_BITS_MASK, `C_HW_L2_PARAM_MISS_SET_BITS_SHIFT,
                      SET_W);
          rdata = put(rdata, `C_HW_L2_PARAM_MISS_MSHRS_MASK, `C_HW_L2_PARAM_MISS_MSHRS_SHIFT,
                      MSHRS_PER_BANK);
          rdata = put(
              rdata,
              `C_HW_L2_PARAM_MISS_TARGETS_MASK,
              `C_HW_L2_PARAM_MISS_TARGETS_SHIFT,
              MSHR_TARGETS
          );
          rdata =
              put(rdata, `C_HW_L2_PARAM_MISS_WBB_MASK, `C_HW_L2_PARAM_MISS_WBB_SHIFT, WBB_ENTRIES);
        end
        `C_HW_L2_PARAM_PORT: begin
          read_only = 1;
          rdata = `C_HW_L2_PARAM_PORT_RESET;
          rdata = put(
              rdata,
              `C_HW_L2_PARAM_PORT_REQ_ENTRIES_MASK,
              `C_HW_L2_PARAM_PORT_REQ_ENTRIES_SHIFT,
              REQ_ENTRIES
          );
          rdata = put(
              rdata,
              `C_HW_L2_PARAM_PORT_ADDR_WIDTH_MASK,
              `C_HW_L2_PARAM_PORT_ADDR_WIDTH_SHIFT,
              ADDR_WIDTH
          );
        end
        `C_HW_L2_PARAM_EPOCH: begin
          read_only = 1;
          rdata = put(
              `C_HW_L2_PARAM_EPOCH_RESET,
              `C_HW_L2_PARAM_EPOCH_CYCLES_MASK,
              `C_HW_L2_PARAM_EPOCH_CYCLES_SHIFT,
              EPOCH_CYCLES
          );
        end
        `C_HW_L2_STATUS: begin
          rdata = put(
              0,
              `C_HW_L2_STATUS_MAINT_DONE_MASK,
              `C_HW_L2_STATUS_MAINT_DONE_SHIFT,
              32'(m_maint_done)
          );
          rdata = put(
              rdata,
              `C_HW_L2_STATUS_UNCORR_ERR_MASK,
              `C_HW_L2_STATUS_UNCORR_ERR_SHIFT,
              32'(m_uncorr)
          );
          rdata = put(
              rdata,
              `C_HW_L2_STATUS_INIT_DONE_MASK,
              `C_HW_L2_STATUS_INIT_DONE_SHIFT,
              32'(m_init_done)
          );
        end
        `C_HW_L2_IRQ_ENABLE: rdata = m_irq_enable;
        `C_HW_L2_MAINT_CTRL: begin
          rdata =
              put(0, `C_HW_L2_MAINT_CTRL_OP_MASK, `C_HW_L2_MAINT_CTRL_OP_SHIFT, 32'(m_maint_op));
          rdata = put(
              rdata,
              `C_HW_L2_MAINT_CTRL_SCOPE_MASK,
              `C_HW_L2_MAINT_CTRL_SCOPE_SHIFT,
              32'(m_maint_scope)
          );
          bad_field = (flag(data, `C_HW_L2_MAINT_CTRL_START_MASK) &&
                       get(data, `C_HW_L2_MAINT_CTRL_OP_MASK, `C_HW_L2_MAINT_CTRL_OP_SHIFT) == 0) ||
              get(data, `C_HW_L2_MAINT_CTRL_SCOPE_MASK, `C_HW_L2_MAINT_CTRL_SCOPE_SHIFT) == 3;
        end
        `C_HW_L2_MAINT_STATUS: begin
          read_only = 1;
          rdata = put(0, `C_HW_L2_MAINT_STATUS_BUSY_MASK, `C_HW_L2_MAINT_STATUS_BUSY_SHIFT,
                      32'(m_busy));
          rdata = put(
              rdata,
              `C_HW_L2_MAINT_STATUS_SWEEP_BUSY_MASK,
              `C_HW_L2_MAINT_STATUS_SWEEP_BUSY_SHIFT,
              32'(m_sweep_wanted || (j_active && j_sweep))
          );
        end
        `C_HW_L2_MAINT_SET: begin
          rdata = m_maint_set;
          bad_field = get(data, `C_HW_L2_MAINT_SET_SET_MASK, `C_HW_L2_MAINT_SET_SET_SHIFT) >=
              SETS_PER_BANK ||
              get(data, `C_HW_L2_MAINT_SET_BANK_MASK, `C_HW_L2_MAINT_SET_BANK_SHIFT) >= NB;
        end
        `C_HW_L2_MAINT_WAY: begin
          rdata = m_maint_way;
          bad_field = get(data, `C_HW_L2_MAINT_WAY_WAY_MASK, `C_HW_L2_MAINT_WAY_WAY_SHIFT) >= NW;
        end
        `C_HW_L2_MAINT_BASE_L: rdata = addr_low(m_maint_base);
        `C_HW_L2_MAINT_BASE_H: rdata = 32'(m_maint_base >> LOW_W);
        `C_HW_L2_MAINT_LIMIT_L: rdata = addr_low(m_maint_limit);
        `C_HW_L2_MAINT_LIMIT_H: rdata = 32'(m_maint_limit >> LOW_W);
        `C_HW_L2_MAINT_PART: begin
          rdata = m_maint_part;
          bad_field = get(data, `C_HW_L2_MAINT_PART_PART_MASK, `C_HW_L2_MAINT_PART_PART_SHIFT) >=
              NP;
        end
        `C_HW_L2_ECC_ERR_ADDR_L: begin
          read_only = 1;
          rdata = addr_low(m_ecc_line);
        end
        `C_HW_L2_ECC_ERR_ADDR_H: begin
          read_only = 1;
          rdata = addr_high(m_ecc_line);
        end
        `C_HW_L2_ECC_ERR_LOC: begin
          read_only = 1;
          rdata = m_ecc_loc;
        end
        `C_HW_L2_ECC_ERR_COUNT: begin
          read_only = 1;
          rdata = m_ecc_count;
        end
        `C_HW_L2_ECC_CORR_COUNT: begin
          read_only = 1;
          rdata = m_corr_count;
        end
        `C_HW_L2_MEM_WERR_ADDR_L: begin
          read_only = 1;
          rdata = addr_low(m_werr_line);
        end
        `C_HW_L2_MEM_WERR_ADDR_H: begin
          read_only = 1;
          rdata = addr_high(m_werr_line);
        end
        `C_HW_L2_MEM_WERR_RESP: begin
          read_only = 1;
          rdata = put(
              0,
              `C_HW_L2_MEM_WERR_RESP_RESP_MASK,
              `C_HW_L2_MEM_WERR_RESP_RESP_SHIFT,
              32'(m_werr_resp)
          );
        end
        `C_HW_L2_MEM_WERR_COUNT: begin
          read_only = 1;
          rdata = m_werr_count;
        end
        `C_HW_L2_REQ_RESERVE: begin
          rdata = m_reserve;
          bad_field = get(data, `C_HW_L2_REQ_RESERVE_ENTRIES_MASK,
                          `C_HW_L2_REQ_RESERVE_ENTRIES_SHIFT) > REQ_ENTRIES - 3;
        end
        `C_HW_L2_REG_BURST: begin
          rdata = m_burst;
          bad_field = get(data, `C_HW_L2_REG_BURST_LINES_MASK, `C_HW_L2_REG_BURST_LINES_SHIFT) == 0;
        end
        `C_HW_L2_EPOCH_LENGTH: begin
          rdata = m_epoch_length;
          bad_field = data < `C_HW_L2_EPOCH_LENGTH_MIN;
        end
        `C_HW_L2_EPOCH_COUNT: begin
          read_only = 1;
          rdata = m_epoch_count;
        end
        `C_HW_L2_ALLOC_CTRL: rdata = m_alloc_ctrl;
        `C_HW_L2_ALLOC_STATUS: begin
          read_only = 1;
          rdata = put(
              0,
              `C_HW_L2_ALLOC_STATUS_RESULT_READY_MASK,
              `C_HW_L2_ALLOC_STATUS_RESULT_READY_SHIFT,
              32'(m_ready)
          );
          rdata = put(
              rdata,
              `C_HW_L2_ALLOC_STATUS_INFEASIBLE_MASK,
              `C_HW_L2_ALLOC_STATUS_INFEASIBLE_SHIFT,
              32'(m_infeasible)
          );
          rdata = put(
              rdata,
              `C_HW_L2_ALLOC_STATUS_RUNNING_MASK,
              `C_HW_L2_ALLOC_STATUS_RUNNING_SHIFT,
              32'(s_running)
          );
        end
        `C_HW_L2_ALLOC_APPLY:
        bad_field = flag(data, `C_HW_L2_ALLOC_APPLY_APPLY_MASK) && (!m_ready || m_pending);
        `C_HW_L2_MASK_COMMIT: begin
          rdata = put(
              0,
              `C_HW_L2_MASK_COMMIT_PENDING_MASK,
              `C_HW_L2_MASK_COMMIT_PENDING_SHIFT,
              32'(m_pending)
          );
          bad_field = m_pending;
        end
        default: mapped = 0;
      endcase
      if (addr >= `C_HW_L2_MAINT_CTRL && addr <= `C_HW_L2_MAINT_PART && m_busy) bad_field = 1;
    end else if (addr >= `C_HW_L2_ALLOC_RESULT_BASE &&
                 addr < `C_HW_L2_ALLOC_RESULT_BASE + 4 * `C_HW_L2_MAX_PARTITIONS) begin
      p = (addr - `C_HW_L2_ALLOC_RESULT_BASE) / 4;
      mapped = p < NP;
      read_only = 1;
      if (mapped) rdata = 32'(s_result_mask[p*NW+:NW]);
    end else if (addr >= `C_HW_L2_PART_BASE &&
                 addr < `C_HW_L2_PART_BASE + `C_HW_L2_PART_STRIDE * `C_HW_L2_MAX_PARTITIONS) begin
      p = (addr - `C_HW_L2_PART_BASE) / `C_HW_L2_PART_STRIDE;
      word = (addr - `C_HW_L2_PART_BASE) % `C_HW_L2_PART_STRIDE;
      mapped = p < NP && word != 'h1C;
      if (mapped) begin
        case (word)
          0: begin
            read_only = 1;
            rdata = m_mask[p];
          end
          4: begin
            rdata = m_shadow[p];
            bad_field = m_pending;
          end
          8: begin
            rdata = m_ctrl[p];
            bad_field =
                get(data, `C_HW_L2_PART_CTRL_WEIGHT_MASK, `C_HW_L2_PART_CTRL_WEIGHT_SHIFT) == 0;
          end
          'hC: begin
            int unsigned lo_min, hi_max, sum;
            rdata  = m_mshr[p];
            lo_min = get(data, `C_HW_L2_PART_MSHR_MIN_MASK, `C_HW_L2_PART_MSHR_MIN_SHIFT);
            hi_max = get(data, `C_HW_L2_PART_MSHR_MAX_MASK, `C_HW_L2_PART_MSHR_MAX_SHIFT);
            sum    = lo_min;
            for (int q = 0; q < NP; q++)
            if (q != p) sum += get(m_mshr[q], `C_HW_L2_PART_MSHR_MIN_MASK, 0);
            bad_field = hi_max < 1 || hi_max > MSHRS_PER_BANK || lo_min > hi_max ||
                sum > MSHRS_PER_BANK;
          end
          'h10: begin
            int unsigned limit;
            rdata = m_limit[p];
            limit =
                get(data, `C_HW_L2_PART_REQ_LIMIT_LIMIT_MASK, `C_HW_L2_PART_REQ_LIMIT_LIMIT_SHIFT);
            bad_field = limit < `C_HW_L2_PART_REQ_LIMIT_MIN || limit > REQ_ENTRIES;
          end
          'h14: begin
            int unsigned lo_share, hi_share;
            rdata = m_bw[p];
            lo_share = get(data, `C_HW_L2_PART_BW_MIN_MASK, `C_HW_L2_PART_BW_MIN_SHIFT);
            hi_share = get(data, `C_HW_L2_PART_BW_MAX_MASK, `C_HW_L2_PART_BW_MAX_SHIFT);
            bad_field = hi_share < 1 || hi_share > `C_HW_L2_PART_BW_FULL_SHARE ||
                lo_share > hi_share;
          end
          'h18: begin
            int unsigned floor_ways, ceiling_ways;
            rdata = m_alloc[p];
            floor_ways = get(data, `C_HW_L2_PART_ALLOC_FLOOR_MASK, `C_HW_L2_PART_ALLOC_FLOOR_SHIFT);
            ceiling_ways =
                get(data, `C_HW_L2_PART_ALLOC_CEILING_MASK, `C_HW_L2_PART_ALLOC_CEILING_SHIFT);
            bad_field = ceiling_ways < 1 || ceiling_ways > NW || floor_ways > ceiling_ways;
          end
          default: mapped = 0;
        endcase
      end
    end else if (addr >= `C_HW_L2_CNT_BASE &&
                 addr < `C_HW_L2_CNT_BASE + `C_HW_L2_CNT_STRIDE * `C_HW_L2_MAX_PARTITIONS) begin
      p = (addr - `C_HW_L2_CNT_BASE) / `C_HW_L2_CNT_STRIDE;
      mapped = p < NP;
      read_only = 1;
      rdata = counter_value(11'(addr >> 2));
    end else if (addr >= `C_HW_L2_MON_BASE &&
                 addr < `C_HW_L2_MON_BASE + `C_HW_L2_MON_STRIDE * `C_HW_L2_NUM_GROUPS) begin
      g = (addr - `C_HW_L2_MON_BASE) / `C_HW_L2_MON_STRIDE;
      word = (addr - `C_HW_L2_MON_BASE) % `C_HW_L2_MON_STRIDE;
      read_only = 1;
      if (word == 0) begin
        read_only = 0;
        mapped = 1;
        rdata = m_mon[g];
        bad_field = get(data, `C_HW_L2_MON_CTRL_PART_MASK, `C_HW_L2_MON_CTRL_PART_SHIFT) >= NP;
      end else if (word == 4 || word == 8 || (word >= 'h40 && word < 'h40 + 4 * NW) ||
                   (word >= 'h80 && word < 'h80 + 4 * NW)) begin
        mapped = 1;
        rdata  = counter_value(11'(addr >> 2));
      end
    end
    error = !mapped || (write && (read_only || bad_field));
    if (error || write) rdata = 0;
  endfunction

  // Effect of an accepted write on the model
  function automatic void model_write(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] addr = 32'(address);
    int p;
    int word;
    int g;
    if (addr == `C_HW_L2_STATUS) begin
      if (flag(data, `C_HW_L2_STATUS_MAINT_DONE_MASK)) m_maint_done = 0;
      if (flag(data, `C_HW_L2_STATUS_UNCORR_ERR_MASK)) m_uncorr = 0;
    end
    if (addr == `C_HW_L2_IRQ_ENABLE)
      m_irq_enable = data & (`C_HW_L2_IRQ_ENABLE_MAINT_DONE_MASK |
                             `C_HW_L2_IRQ_ENABLE_UNCORR_ERR_MASK);
    if (addr == `C_HW_L2_REQ_RESERVE) m_reserve = data & `C_HW_L2_REQ_RESERVE_ENTRIES_MASK;
    if (addr == `C_HW_L2_REG_BURST) m_burst = data & `C_HW_L2_REG_BURST_LINES_MASK;
    if (addr == `C_HW_L2_EPOCH_LENGTH) begin
      m_epoch_length = data;
      m_restart = 1;
    end
    if (addr == `C_HW_L2_ALLOC_CTRL)
      m_alloc_ctrl = data & (`C_HW_L2_ALLOC_CTRL_ENABLE_MASK | `C_HW_L2_ALLOC_CTRL_MODE_MASK);
    if (addr == `C_HW_L2_MASK_COMMIT && flag(data, `C_HW_L2_MASK_COMMIT_COMMIT_MASK)) m_pending = 1;
    if (addr == `C_HW_L2_ALLOC_APPLY && flag(data, `C_HW_L2_ALLOC_APPLY_APPLY_MASK)) begin
      for (int q = 0; q < NP; q++) m_shadow[q] = 32'(s_result_mask[q*NW+:NW]);
      m_pending = 1;
      m_ready   = 0;
    end
    if (addr == `C_HW_L2_MAINT_CTRL) begin
      m_maint_op = 2'(get(data, `C_HW_L2_MAINT_CTRL_OP_MASK, `C_HW_L2_MAINT_CTRL_OP_SHIFT));
      m_maint_scope =
          2'(get(data, `C_HW_L2_MAINT_CTRL_SCOPE_MASK, `C_HW_L2_MAINT_CTRL_SCOPE_SHIFT));
      if (flag(data, `C_HW_L2_MAINT_CTRL_START_MASK)) begin
        m_busy = 1;
        maint_starts++;
      end
    end
    if (addr == `C_HW_L2_MAINT_SET)
      m_maint_set = data & (`C_HW_L2_MAINT_SET_SET_MASK | `C_HW_L2_MAINT_SET_BANK_MASK);
    if (addr == `C_HW_L2_MAINT_WAY) m_maint_way = data & `C_HW_L2_MAINT_WAY_WAY_MASK;
    if (addr == `C_HW_L2_MAINT_PART) m_maint_part = data & `C_HW_L2_MAINT_PART_PART_MASK;
    if (addr == `C_HW_L2_MAINT_BASE_L) m_maint_base[LOW_W-1:0] = data[31:6];
    if (addr == `C_HW_L2_MAINT_BASE_H) m_maint_base[LINE_W-1:LOW_W] = data[HIGH_W-1:0];
    if (addr == `C_HW_L2_MAINT_LIMIT_L) m_maint_limit[LOW_W-1:0] = data[31:6];
    if (addr == `C_HW_L2_MAINT_LIMIT_H) m_maint_limit[LINE_W-1:LOW_W] = data[HIGH_W-1:0];
    if (addr >= `C_HW_L2_PART_BASE && addr < `C_HW_L2_PART_BASE + `C_HW_L2_PART_STRIDE * NP) begin
      p = (addr - `C_HW_L2_PART_BASE) / `C_HW_L2_PART_STRIDE;
      word = (addr - `C_HW_L2_PART_BASE) % `C_HW_L2_PART_STRIDE;
      case (word)
        4: m_shadow[p] = data & WAYS_ALL;
        8:
        m_ctrl[p] = data & (`C_HW_L2_PART_CTRL_LATENCY_MASK | `C_HW_L2_PART_CTRL_STRICT_MASK |
                            `C_HW_L2_PART_CTRL_WEIGHT_MASK);
        'hC: m_mshr[p] = data & (`C_HW_L2_PART_MSHR_MIN_MASK | `C_HW_L2_PART_MSHR_MAX_MASK);
        'h10: m_limit[p] = data & `C_HW_L2_PART_REQ_LIMIT_LIMIT_MASK;
        'h14: m_bw[p] = data & (`C_HW_L2_PART_BW_MIN_MASK | `C_HW_L2_PART_BW_MAX_MASK);
        'h18:
        m_alloc[p] = data & (`C_HW_L2_PART_ALLOC_FLOOR_MASK | `C_HW_L2_PART_ALLOC_CEILING_MASK);
        default: ;
      endcase
    end
    if (addr >= `C_HW_L2_MON_BASE && addr < `C_HW_L2_MON_BASE + `C_HW_L2_MON_STRIDE * GROUPS &&
        (addr - `C_HW_L2_MON_BASE) % `C_HW_L2_MON_STRIDE == 0) begin
      logic [31:0] value;
      g = (addr - `C_HW_L2_MON_BASE) / `C_HW_L2_MON_STRIDE;
      value = data & (`C_HW_L2_MON_CTRL_ENABLE_MASK | `C_HW_L2_MON_CTRL_PART_MASK);
      m_clear[g] = value != m_mon[g];
      m_mon[g] = value;
    end
  endfunction

  // ===========================================================================
  // Cycle checks and model update
  // ===========================================================================

  function automatic bit counter_mapped(input logic [15:0] address);
    logic [31:0] addr = 32'(address);
    int word;
    if (addr[1:0] != 0) return 0;
    if (addr >= `C_HW_L2_CNT_BASE &&
        addr < `C_HW_L2_CNT_BASE + `C_HW_L2_CNT_STRIDE * `C_HW_L2_MAX_PARTITIONS)
      return (addr - `C_HW_L2_CNT_BASE) / `C_HW_L2_CNT_STRIDE < NP;
    if (addr >= `C_HW_L2_MON_BASE && addr < `C_HW_L2_MON_BASE + `C_HW_L2_MON_STRIDE * GROUPS) begin
      word = (addr - `C_HW_L2_MON_BASE) % `C_HW_L2_MON_STRIDE;
      return word == 4 || word == 8 || (word >= 'h40 && word < 'h40 + 4 * NW) ||
          (word >= 'h80 && word < 'h80 + 4 * NW);
    end
    return 0;
  endfunction

  // A PART_MSHR write waits one cycle for its minima sum, as a read does
  function automatic bit slow_write(input logic [15:0] address);
    return address[15:11] == 5'b00010 && int'(address[10:5]) < NP && address[4:2] == 3'd3;
  endfunction

  // Writes that hold off an automatic apply, whatever their response
  function automatic bit commit_related(input logic [15:0] address, input logic [31:0] data);
    logic [15:0] word = {address[15:2], 2'b00};
    return (word == 16'(`C_HW_L2_MASK_COMMIT)) ||
        (word == 16'(`C_HW_L2_ALLOC_APPLY) && data[0]) ||
        (address[15:11] == 5'b00010 && address[4:2] == 3'd1);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      check(!pready && !pslverr && !irq, "APB response or irq active in reset");
      model_reset();
    end else begin
      bit                exp_error;
      logic [      31:0] exp_rdata;
      bit                next_irq;
      logic [GROUPS-1:0] next_clear;
      bit                next_restart;
      bit                maint_set;
      bit                uncorr_set;
      bit                removes;
      bit                commit_write;
      bit                exp_apply_ready;
      bit                job_done;
      bit                mode_now;

      cycle++;
      mode_now = m_alloc_ctrl[1];

      // Outputs of this cycle against the model
      for (int p = 0; p < NP; p++) begin
        check(cfg_part_mask[p*NW+:NW] == m_mask[p][NW-1:0], $sformatf("PART_MASK(%0d) output", p));
        if (cfg_latency_class[p] != m_ctrl[p][0] || cfg_strict[p] != m_ctrl[p][1] ||
            cfg_weight[p*4+:4] != m_ctrl[p][11:8] ||
            cfg_mshr_min[p*COUNT_W+:COUNT_W] != m_mshr[p][COUNT_W-1:0] ||
            cfg_mshr_max[p*COUNT_W+:COUNT_W] != m_mshr[p][8+:COUNT_W] ||
            cfg_req_limit[p*8+:8] != m_limit[p][7:0] || cfg_bw_min[p*9+:9] != m_bw[p][8:0] ||
            cfg_bw_max[p*9+:9] != m_bw[p][24:16] ||
            cfg_floor[p*COUNT_W+:COUNT_W] != m_alloc[p][4:0] ||
            cfg_ceiling[p*COUNT_W+:COUNT_W] != m_alloc[p][12:8])
          check(0, $sformatf("partition %0d settings differ from the model", p));
      end
      for (int g = 0; g < GROUPS; g++) begin
        check(
            cfg_group_enable[g] == m_mon[g][0] &&
              cfg_group_partition[g*PART_W+:PART_W] == m_mon[g][13:8],
            $sformatf("MON_CTRL(%0d) outputs", g));
      end
      check(m_group_clear == m_clear, "group clear pulses");
      check(m_epoch_restart == m_restart, "epoch restart pulse");
      check(
          cfg_req_reserve == m_reserve[7:0] && cfg_burst == m_burst[7:0] &&
            cfg_epoch_length == m_epoch_length && cfg_alloc_enable == m_alloc_ctrl[0] &&
            cfg_alloc_mode == m_alloc_ctrl[1],
          "global settings");
      check(cfg_init_done == m_init_done, "init done output");
      check(irq == m_irq, $sformatf("irq %0b, expected %0b", irq, m_irq));

      // Next-cycle pulses and irq from the state of this cycle
      next_irq = (m_maint_done && m_irq_enable[0]) || (m_uncorr && m_irq_enable[1]);
      next_clear = '0;
      next_restart = 0;
      m_clear = '0;
      m_restart = 0;

      // Status events seen this cycle (reports one cycle old)
      maint_set = 0;
      uncorr_set = (|d_ecc_valid) || d_werr_valid;

      // A switch in this cycle that takes ways from a strict partition
      removes = 0;
      if (m_commit_hold && (&m_commit_drained)) begin
        for (int p = 0; p < NP; p++)
        if (m_ctrl[p][1] && |(m_mask[p][NW-1:0] & ~m_shadow[p][NW-1:0])) removes = 1;
      end

      // Job start: the first set op after the walker went idle
      job_done = 0;
      if (!j_active && |m_walk_valid) begin
        check(m_init_done, "walk started before initialization ended");
        j_active = 1;
        j_marked = 0;
        j_sweep = (m_walk_rule == `HW_L2_SCOPE_SWEEP);
        j_op = m_walk_op;
        j_rule = m_walk_rule;
        j_way = m_walk_way;
        j_base = m_walk_base;
        j_limit = m_walk_limit;
        j_part = m_walk_partition;
        j_last_done_cycle = cycle;
        if (j_sweep) begin
          check(m_sweep_wanted, "sweep pass that no commit asked for");
          check(j_op == `HW_L2_MAINT_CLEAN_INV, "sweep pass that does not clean and invalidate");
          if (m_busy) begin
            check(!m_maint_skipped, "operation waited for a second sweep pass");
            m_maint_skipped = 1;
          end
          // The pass was taken two cycles ago, so only later requests stay
          m_sweep_wanted = m_ask_prev || m_ask_prev2;
        end else begin
          check(m_busy, "operation on the walker without a start");
          check(
              j_op == m_maint_op && j_rule == m_maint_scope && j_way == WAY_W'(m_maint_way) &&
                  j_base == m_maint_base && j_limit == m_maint_limit &&
                  j_part == PART_W'(m_maint_part),
              "operation operands differ from the registers");
          m_maint_skipped = 0;
        end
        w_single = !j_sweep && (j_rule == `HW_L2_SCOPE_SET_WAY);
        for (int b = 0; b < NB; b++) begin
          w_in[b] = !w_single || (b == int'(m_maint_set[17:16]));
          w_next[b] = w_single ? SET_W'(m_maint_set) : '0;
          w_repeat[b] = 0;
          w_finished[b] = !w_in[b];
          w_busy[b] = 0;
        end
      end

      // Set ops, done reports and marks of the running job
      if (j_active) begin
        check(
            m_walk_op == j_op && m_walk_rule == j_rule && m_walk_way == j_way &&
                m_walk_base == j_base && m_walk_limit == j_limit && m_walk_partition == j_part,
            "walker operands changed during a job");
        for (int b = 0; b < NB; b++) begin
          if (w_busy[b]) check(!m_walk_valid[b], $sformatf("bank %0d sent a second set op", b));
          if (m_walk_valid[b])
            check(w_in[b] && !w_finished[b], $sformatf("bank %0d sent a set op past its walk", b));
          if (m_walk_valid[b] && m_walk_ready[b]) begin
            automatic logic [SET_W-1:0] want = w_repeat[b] ? w_last[b] : w_next[b];
            check(m_walk_set[b*SET_W+:SET_W] == want, $sformatf(
                  "bank %0d set op for set %0d, expected %0d", b, m_walk_set[b*SET_W+:SET_W], want
                  ));
            w_last[b] = m_walk_set[b*SET_W+:SET_W];
            w_busy[b] = 1;
            set_ops++;
          end
          if (m_walk_done_valid[b]) begin
            w_busy[b] = 0;
            j_last_done_cycle = cycle;
            if (m_walk_done_again[b]) w_repeat[b] = 1;
            else begin
              w_repeat[b] = 0;
              if (w_single || w_last[b] == LAST_SET) w_finished[b] = 1;
              else w_next[b] = w_last[b] + 1'b1;
            end
          end
        end
        if (m_mark_valid) begin
          automatic bit walked = 1;
          for (int b = 0; b < NB; b++) walked &= w_finished[b] && !w_busy[b];
          check(walked && !j_marked, "marks before the walk ended, or twice");
          check(cycle - j_last_done_cycle <= 3, "marks later than three cycles after the walk");
          check(m_mark_clean == (j_op != `HW_L2_MAINT_INVAL), "mark clean flag");
          j_marked = 1;
          j_mark_cycle = cycle;
        end
        if (j_marked && cycle >= j_mark_cycle + 2 && m_mark_busy == '0) job_done = 1;
      end else begin
        check(!m_mark_valid, "marks with no job");
      end

      // Counter reads go to umon in the first access cycle
      if (psel && penable && rd_waiting == 0 && !pwrite && counter_mapped(paddr)) begin
        check(m_counter_rd_valid && m_counter_rd_addr == paddr[12:2], "counter read request");
        counter_reads++;
      end else check(!m_counter_rd_valid, "counter read request without a counter read");

      // APB access: a write completes at once, a read after one wait state
      // and a counter read after two
      commit_write = 0;
      if (psel && penable && rd_waiting == 0) begin
        model_access(paddr, pwrite, pwdata, exp_error, exp_rdata);
        accesses++;
        if (exp_error) refused++;
        if (pwrite && !slow_write(paddr)) begin
          check(pready, "write not completed in its first access cycle");
          check(pslverr == exp_error, $sformatf(
                "write 0x%04h data 0x%08h PSLVERR %0b, expected %0b",
                paddr,
                pwdata,
                pslverr,
                exp_error
                ));
          commit_write = commit_related(paddr, pwdata);
          if (!exp_error) model_write(paddr, pwdata);
          next_clear   = m_clear;
          next_restart = m_restart;
        end else begin
          check(!pready, "read completed without its wait state");
          rd_waiting  = (!pwrite && counter_mapped(paddr)) ? 2 : 1;
          rd_error    = exp_error;
          rd_expected = exp_rdata;
          rd_addr     = paddr;
        end
      end else if (psel && penable && rd_waiting == 2) begin
        check(!pready, "counter read completed without its second wait state");
        rd_waiting = 1;
      end else if (psel && penable) begin
        check(pready, "access not completed after its wait states");
        check(pslverr == rd_error, $sformatf(
              "%s 0x%04h PSLVERR %0b, expected %0b",
              pwrite ? "write" : "read",
              rd_addr,
              pslverr,
              rd_error
              ));
        if (!pwrite)
          check(prdata == rd_expected, $sformatf(
                "read 0x%04h gave 0x%08h, expected 0x%08h", rd_addr, prdata, rd_expected));
        else if (!rd_error) model_write(paddr, pwdata);
        rd_waiting = 0;
      end else begin
        check(!pready, "PREADY outside an access");
      end
      m_clear = next_clear;
      m_restart = next_restart;

      // Automatic apply, held off by a pending commit or a commit write
      exp_apply_ready = s_apply_valid && !m_pending && !commit_write;
      check(s_apply_ready == exp_apply_ready, "automatic apply ready");
      if (exp_apply_ready) begin
        for (int q = 0; q < NP; q++) m_shadow[q] = 32'(s_result_mask[q*NW+:NW]);
        m_pending = 1;
        applies++;
      end

      // Allocator status, with the mode sampled at the epoch end
      if (s_run_done && !s_run_infeasible && !m_mode) m_ready = 1;
      else if (s_run_start) m_ready = 0;
      if (s_run_done && s_run_infeasible) m_infeasible = 1;
      else if (s_run_start) m_infeasible = 0;
      if (s_epoch_valid) m_mode = mode_now;

      // Commit: masks switch on the edge that ends a drained hold
      if (m_switched) begin
        m_pending  = 0;
        m_switched = 0;
      end
      if (m_commit_hold && (&m_commit_drained)) begin
        for (int p = 0; p < NP; p++) m_mask[p] = m_shadow[p];
        m_switched = 1;
        switches++;
      end

      // Job end: BUSY drops and MAINT_DONE rises, or the pass ends
      if (job_done) begin
        j_active = 0;
        j_marked = 0;
        if (j_sweep) sweep_jobs++;
        else begin
          maint_set = 1;
          m_busy = 0;
          maint_jobs++;
        end
      end

      // Sweep requests reach the walker two cycles after the switch
      m_sweep_wanted = m_sweep_wanted || m_ask;
      m_ask_prev2 = m_ask_prev;
      m_ask_prev = m_ask;
      m_ask = removes;

      // Sticky bits: an event wins over a clear in the same cycle
      if (maint_set) m_maint_done = 1;
      if (uncorr_set) m_uncorr = 1;
      m_irq = next_irq;

      // Error logs, lowest bank first
      if (|d_ecc_valid) begin
        for (int b = NB - 1; b >= 0; b--) begin
          if (d_ecc_valid[b]) begin
            m_ecc_line = d_ecc_line[b*LINE_W+:LINE_W];
            m_ecc_loc = {
              4'd0, 4'(d_ecc_way[b*WAY_W+:WAY_W]), 6'd0, 2'(b), 16'(d_ecc_set[b*SET_W+:SET_W])
            };
          end
        end
        m_ecc_count += $countones(d_ecc_valid);
      end
      m_corr_count += $countones(d_corr_valid);
      if (d_werr_valid) begin
        m_werr_line = d_werr_line;
        m_werr_resp = d_werr_resp;
        m_werr_count++;
      end
      d_ecc_valid  = s_ecc_valid;
      d_ecc_line   = s_ecc_line;
      d_ecc_set    = s_ecc_set;
      d_ecc_way    = s_ecc_way;
      d_corr_valid = s_ecc_corr_valid;
      d_werr_valid = s_werr_valid;
      d_werr_line  = s_werr_line;
      d_werr_resp  = s_werr_resp;

      // EPOCH_COUNT moves two cycles after the epoch pulse
      if (d_epoch_valid) m_epoch_count++;
      d_epoch_valid = s_epoch_valid;
      if ((&s_bank_init_done) && s_umon_init_done) m_init_done = 1;
    end
  end

  // ===========================================================================
  // APB driver
  // ===========================================================================
  // Requests change on the falling edge. A transfer may follow the previous
  // one at once (setup in the cycle after the access) or after idle cycles.
  int unsigned back_to_back_pct = 30;
  // Set by a reset in mid-traffic: the transfer in flight is dropped
  bit          abort = 1'b0;

  // A transfer ends on the falling edge after its access with the bus idle.
  // A call in that same time step may start its setup at once, which makes
  // the two transfers back to back.
  time         last_end = 0;

  task automatic apb(input bit write, input logic [31:0] addr, input logic [31:0] data = 0);
    if (abort) return;
    if (!($time == last_end && $urandom_range(99, 0) < back_to_back_pct)) begin
      repeat ($urandom_range(
          2, 1
      )) begin
        @(negedge clk);
        if (abort) return;
      end
    end
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr[15:0];
    pwdata  = write ? data : $urandom;
    @(negedge clk);
    if (abort) return;
    penable = 1'b1;
    do begin
      @(posedge clk);
      if (abort) return;
    end while (!pready);
    @(negedge clk);
    if (abort) return;
    psel     = 1'b0;
    penable  = 1'b0;
    last_end = $time;
  endtask

  task automatic apb_idle();
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  localparam logic [31:0] GLOBAL_WORDS[34] = '{
      32'h0000,
      32'h0004,
      32'h0008,
      32'h000C,
      32'h0010,
      32'h0014,
      32'h0020,
      32'h0024,
      32'h0040,
      32'h0044,
      32'h0048,
      32'h004C,
      32'h0050,
      32'h0054,
      32'h0058,
      32'h005C,
      32'h0060,
      32'h0080,
      32'h0084,
      32'h0088,
      32'h008C,
      32'h0090,
      32'h00A0,
      32'h00A4,
      32'h00A8,
      32'h00AC,
      32'h00C0,
      32'h00C4,
      32'h00C8,
      32'h00CC,
      32'h0100,
      32'h0104,
      32'h0108,
      32'h0110
  };

  function automatic logic [31:0] part_word(input int p, input int offset);
    return 32'(`C_HW_L2_PART_BASE + `C_HW_L2_PART_STRIDE * p + offset);
  endfunction

  function automatic logic [15:0] random_addr();
    int kind = $urandom_range(99, 0);
    int p = $urandom_range(NP > 60 ? 63 : NP + 3, 0);
    if (kind < 25) return GLOBAL_WORDS[$urandom_range(33, 0)][15:0];
    if (kind < 70) return part_word(p, 4 * $urandom_range(7, 0)) [15:0];
    if (kind < 75) return 16'(`C_HW_L2_ALLOC_RESULT_BASE + 4 * p);
    if (kind < 80) return 16'(`C_HW_L2_CNT_BASE + 16 * p + 4 * $urandom_range(3, 0));
    if (kind < 90)
      return 16'(`C_HW_L2_MON_BASE + 'h100 * $urandom_range(3, 0) + 4 * $urandom_range(63, 0));
    if (kind < 95) return 16'($urandom_range(16'hFFFF, 0)) & 16'hFFFC;
    return 16'($urandom_range(16'hFFFF, 0));
  endfunction

  // Mostly legal field values, so writes land as well as fail
  function automatic logic [31:0] random_data(input logic [15:0] address);
    logic [31:0] addr = 32'(address);
    int word = addr % `C_HW_L2_PART_STRIDE;
    if ($urandom_range(9, 0) == 0) return $urandom;
    if (addr >= `C_HW_L2_PART_BASE && addr < `C_HW_L2_PART_BASE + 32'h0800) begin
      case (word)
        4: return $urandom;
        8: return ($urandom_range(15, 0) << 8) | $urandom_range(3, 0);
        'hC: begin
          int hi = $urandom_range(MSHRS_PER_BANK, 0);
          return (hi << 8) | $urandom_range(hi < 3 ? hi : 3, 0);
        end
        'h10: return $urandom_range(REQ_ENTRIES + 1, 2);
        'h14: begin
          int hi = $urandom_range(257, 0);
          return (hi << 16) | $urandom_range(hi, 0);
        end
        'h18: begin
          int hi = $urandom_range(NW + 1, 0);
          return (hi << 8) | $urandom_range(hi, 0);
        end
        default: return $urandom;
      endcase
    end
    case (addr)
      `C_HW_L2_STATUS: return $urandom_range(3, 0);
      `C_HW_L2_IRQ_ENABLE: return $urandom_range(3, 0);
      `C_HW_L2_REQ_RESERVE: return $urandom_range(REQ_ENTRIES - 2, 0);
      `C_HW_L2_REG_BURST: return $urandom_range(255, 0);
      `C_HW_L2_EPOCH_LENGTH: return $urandom_range(1000, 250);
      `C_HW_L2_MASK_COMMIT: return $urandom_range(1, 0);
      `C_HW_L2_ALLOC_APPLY: return $urandom_range(1, 0);
      `C_HW_L2_MAINT_CTRL:
      return ($urandom_range(1, 0) << 31) | ($urandom_range(3, 0) << 4) | $urandom_range(3, 0);
      `C_HW_L2_MAINT_SET: return ($urandom_range(3, 0) << 16) | $urandom_range(SETS_PER_BANK, 0);
      `C_HW_L2_MAINT_WAY: return $urandom_range(15, 0);
      `C_HW_L2_MAINT_PART: return $urandom_range(63, 0);
      default: begin
        if (addr >= `C_HW_L2_MON_BASE) return ($urandom_range(NP, 0) << 8) | $urandom_range(1, 0);
        return $urandom;
      end
    endcase
  endfunction

  // Random report and event traffic while enabled
  int unsigned event_pct = 0;
  bit          werr_now = 1'b0;
  bit          epoch_now = 1'b0;

  always @(negedge clk) begin
    s_ecc_valid      <= '0;
    s_ecc_corr_valid <= '0;
    s_werr_valid     <= werr_now;
    s_werr_resp      <= 2'd2;
    s_epoch_valid    <= epoch_now;
    if (event_pct != 0) begin
      for (int b = 0; b < NB; b++) begin
        s_ecc_valid[b]               <= $urandom_range(99, 0) < event_pct;
        s_ecc_corr_valid[b]          <= $urandom_range(99, 0) < event_pct;
        s_ecc_line[b*LINE_W+:LINE_W] <= LINE_W'({$urandom, $urandom});
        s_ecc_set[b*SET_W+:SET_W]    <= SET_W'($urandom);
        s_ecc_way[b*WAY_W+:WAY_W]    <= WAY_W'($urandom_range(NW - 1, 0));
      end
      s_werr_valid  <= $urandom_range(99, 0) < event_pct;
      s_werr_line   <= LINE_W'({$urandom, $urandom});
      s_werr_resp   <= 2'($urandom_range(3, 1));
      s_epoch_valid <= $urandom_range(99, 0) < event_pct;
    end
  end

  task automatic reset_pulse(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    s_bank_init_done = '0;
    s_umon_init_done = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Every word of every block, mapped or not
  task automatic sweep_reads();
    for (int a = 0; a < 'h200; a += 4) apb(0, 32'(a));
    for (int a = 'h400; a < 'h500; a += 4) apb(0, 32'(a));
    for (int a = 'h1000; a < 'h1800; a += 4) apb(0, 32'(a));
    for (int a = 'h2000; a < 'h2400; a += 4) apb(0, 32'(a));
    for (int a = 'h3000; a < 'h3400; a += 4) apb(0, 32'(a));
    apb(0, 32'h0201);
    apb(0, 32'h1002);
    apb(0, 32'h3403);
    apb(0, 32'hFFFC);
  endtask

  task automatic random_traffic(input int count);
    for (int i = 0; i < count && !abort; i++) begin
      logic [15:0] addr = random_addr();
      if ($urandom_range(1, 0) != 0) apb(1, 32'(addr), random_data(addr));
      else apb(0, 32'(addr));
    end
  endtask

  // Directed commit: hold the drain, refuse shadow and commit writes while
  // pending, then release and see every mask switch together
  task automatic commit_case();
    int p = $urandom_range(NP - 1, 0);
    drain_stall = 1'b1;
    apb(1, part_word(p, 4), $urandom);
    apb(1, `C_HW_L2_MASK_COMMIT, 1);
    apb(0, `C_HW_L2_MASK_COMMIT);
    apb(1, part_word((p + 1) % NP, 4), $urandom);
    apb(1, `C_HW_L2_MASK_COMMIT, 1);
    apb(1, `C_HW_L2_MASK_COMMIT, 0);
    apb(0, part_word(p, 0));
    repeat ($urandom_range(20, 1)) @(negedge clk);
    check(m_commit_hold, "hold held while a bank is not drained");
    drain_stall = 1'b0;
    while (m_commit_hold) @(negedge clk);
    apb(0, part_word(p, 0));
    apb(0, `C_HW_L2_MASK_COMMIT);
    apb(0, `C_HW_L2_MASK_COMMIT);
  endtask

  // Status bit cleared by a write in the cycle its event arrives stays set
  task automatic w1c_collision();
    apb(1, `C_HW_L2_IRQ_ENABLE, 3);
    @(negedge clk);
    werr_now = 1'b1;
    @(negedge clk);
    werr_now = 1'b0;
    repeat (3) @(negedge clk);
    // The write's access cycle meets the registered report
    fork
      apb(1, `C_HW_L2_STATUS, 3);
      begin
        @(negedge clk);
        werr_now = 1'b1;
        @(negedge clk);
        werr_now = 1'b0;
      end
    join
    repeat (3) @(negedge clk);
    apb(0, `C_HW_L2_STATUS);
    apb(1, `C_HW_L2_STATUS, 3);
    apb(0, `C_HW_L2_STATUS);
  endtask

  // Walker idle: no operation pending or running and no pass wanted
  task automatic wait_walker_idle();
    int unsigned waited = 0;
    while (m_busy || m_sweep_wanted || j_active || m_ask || m_ask_prev) begin
      @(negedge clk);
      waited++;
      if (waited % 2000 == 0) apb(0, `C_HW_L2_MAINT_STATUS);
    end
  endtask

  // One operation with random operands, writes refused while it runs, then
  // the done status and its interrupt
  task automatic maint_case(input int op, input int scope);
    logic [31:0] low = $urandom;
    wait_walker_idle();
    apb(1, `C_HW_L2_IRQ_ENABLE, 1);
    apb(1, `C_HW_L2_MAINT_SET, ($urandom_range(NB - 1, 0) << 16) | $urandom_range(
        SETS_PER_BANK - 1, 0));
    apb(1, `C_HW_L2_MAINT_WAY, $urandom_range(NW - 1, 0));
    apb(1, `C_HW_L2_MAINT_PART, $urandom_range(NP - 1, 0));
    apb(1, `C_HW_L2_MAINT_BASE_L, low);
    apb(1, `C_HW_L2_MAINT_BASE_H, $urandom);
    apb(1, `C_HW_L2_MAINT_LIMIT_L, low + $urandom_range(1 << 20, 0));
    apb(1, `C_HW_L2_MAINT_LIMIT_H, $urandom);
    apb(0, `C_HW_L2_MAINT_BASE_H);
    apb(1, `C_HW_L2_MAINT_CTRL, 32'h8000_0000 | (scope << 4) | op);
    apb(0, `C_HW_L2_MAINT_STATUS);
    apb(1, `C_HW_L2_MAINT_WAY, 0);
    apb(1, `C_HW_L2_MAINT_CTRL, 32'h8000_0001);
    apb(0, `C_HW_L2_MAINT_CTRL);
    wait_walker_idle();
    apb(0, `C_HW_L2_MAINT_STATUS);
    apb(0, `C_HW_L2_STATUS);
    apb(1, `C_HW_L2_STATUS, 1);
    apb(0, `C_HW_L2_STATUS);
  endtask

  // A commit that takes ways from a strict partition starts a pass. An
  // operation started during it waits for that pass, and a second commit
  // during the pass asks for one more, which runs after the operation.
  task automatic sweep_case();
    int p = $urandom_range(NP - 1, 0);
    int unsigned sweeps = sweep_jobs;
    int unsigned jobs = maint_jobs;
    wait_walker_idle();
    while (m_pending) @(negedge clk);
    apb(1, part_word(p, 4), 32'hFFFF);
    apb(1, `C_HW_L2_MASK_COMMIT, 1);
    while (m_pending) @(negedge clk);
    apb(1, part_word(p, 8), 32'h0000_0102);
    apb(1, part_word(p, 4), 32'h0000_0003);
    apb(1, `C_HW_L2_MASK_COMMIT, 1);
    while (!(j_active && j_sweep)) @(negedge clk);
    apb(0, `C_HW_L2_MAINT_STATUS);
    apb(1, `C_HW_L2_MAINT_CTRL, 32'h8000_0023);
    while (m_pending) @(negedge clk);
    apb(1, part_word(p, 4), 32'h0000_0001);
    apb(1, `C_HW_L2_MASK_COMMIT, 1);
    apb(0, `C_HW_L2_MAINT_STATUS);
    wait_walker_idle();
    apb(0, `C_HW_L2_MAINT_STATUS);
    check(sweep_jobs >= sweeps + 2 && maint_jobs >= jobs + 1, $sformatf(
          "sweep case ran %0d passes and %0d operations", sweep_jobs - sweeps, maint_jobs - jobs));
  endtask

  // Allocator results in software and automatic mode
  task automatic alloc_case();
    int unsigned applies_before = applies;
    apb(1, `C_HW_L2_ALLOC_CTRL, 1);
    @(negedge clk);
    epoch_now = 1'b1;
    @(negedge clk);
    epoch_now = 1'b0;
    alloc_pct = 200;
    for (int i = 0; i < 40; i++) begin
      apb(0, `C_HW_L2_ALLOC_STATUS);
      apb(0, 32'(`C_HW_L2_ALLOC_RESULT_BASE + 4 * $urandom_range(NP - 1, 0)));
      if (m_ready && !m_pending) apb(1, `C_HW_L2_ALLOC_APPLY, 1);
    end
    apb(1, `C_HW_L2_ALLOC_CTRL, 3);
    @(negedge clk);
    epoch_now = 1'b1;
    @(negedge clk);
    epoch_now = 1'b0;
    for (int i = 0; i < 40; i++) begin
      apb(0, `C_HW_L2_ALLOC_STATUS);
      apb(1, part_word($urandom_range(NP - 1, 0), 4), $urandom);
      apb(1, `C_HW_L2_MASK_COMMIT, $urandom_range(1, 0));
    end
    alloc_pct = 0;
    while (s_running || s_apply_valid) @(negedge clk);
    check(applies > applies_before, "no automatic apply taken");
  endtask

  initial begin
    int unsigned cycles;
    int unsigned resets;
    int unsigned storm;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 3000;
    if (!$value$plusargs("resets=%d", resets)) resets = 3;
    if (!$value$plusargs("storm=%d", storm)) storm = 0;
    if (!$value$plusargs("drain_max=%d", drain_max)) drain_max = 6;
    void'($value$plusargs("back_to_back=%d", back_to_back_pct));

    // Reset values of every register, before any event, and an operation
    // started during initialization
    reset_pulse(4);
    sweep_reads();
    apb(1, `C_HW_L2_MAINT_PART, NP - 1);
    apb(1, `C_HW_L2_MAINT_CTRL, 32'h8000_0021);
    repeat (20) @(negedge clk);

    // Initialization done, bank by bank
    for (int b = 0; b < NB; b++) begin
      repeat ($urandom_range(5, 0)) @(negedge clk);
      s_bank_init_done[b] = 1'b1;
      apb(0, `C_HW_L2_STATUS);
    end
    s_umon_init_done = 1'b1;
    apb(0, `C_HW_L2_STATUS);
    apb(0, `C_HW_L2_STATUS);

    // Every operation on every scope, sweeps and allocator results
    for (int op = 1; op < 4; op++) for (int scope = 0; scope < 3; scope++) maint_case(op, scope);
    sweep_case();
    alloc_case();

    // Access types and ranges under random traffic
    random_traffic(cycles);
    commit_case();
    w1c_collision();

    // Error reports and epochs under traffic
    event_pct = 10;
    random_traffic(cycles / 2);
    commit_case();
    event_pct = 0;
    repeat (3) @(negedge clk);
    for (int a = 'h80; a < 'hB0; a += 4) apb(0, 32'(a));

    // Report storm: the error counts pass 2^16 while they are read
    if (storm != 0) begin
      event_pct = 100;
      for (int i = 0; i < storm / 8; i++) begin
        apb(0, `C_HW_L2_ECC_ERR_COUNT);
        apb(0, `C_HW_L2_ECC_CORR_COUNT);
      end
      event_pct = 0;
      repeat (3) @(negedge clk);
      for (int a = 'h80; a < 'hB0; a += 4) apb(0, 32'(a));
      check(m_corr_count > 32'h1_0000, $sformatf("storm reached %0d reports", m_corr_count));
    end

    // Resets in mid-traffic, each followed by an access at once
    for (int r = 0; r < resets; r++) begin
      event_pct = 5;
      fork
        random_traffic(cycles);
        begin
          repeat ($urandom_range(400, 20)) @(negedge clk);
          abort = 1'b1;
          rst_n = 1'b0;
          psel = 1'b0;
          penable = 1'b0;
        end
      join
      event_pct = 0;
      reset_pulse($urandom_range(3, 1));
      abort = 1'b0;
      apb(0, GLOBAL_WORDS[$urandom_range(33, 0)]);
      s_bank_init_done = '1;
      s_umon_init_done = 1'b1;
      random_traffic(50);
    end
    sweep_reads();
    apb_idle();
    repeat (4) @(negedge clk);

    check(
        accesses > cycles && refused > 0 && switches > 0 && maint_jobs >= 10 &&
            sweep_jobs >= 2 && applies > 0 && counter_reads > 0,
        $sformatf(
        "coverage: %0d accesses, %0d refused, %0d commits, %0d operations, %0d passes, %0d applies",
        accesses,
        refused,
        switches,
        maint_jobs,
        sweep_jobs,
        applies
        ));
    $display("tb_ctrl: %0d accesses, %0d refused, %0d commits", accesses, refused, switches);
    $display("tb_ctrl: %0d operations of %0d started, %0d sweep passes, %0d set ops, %0d applies",
             maint_jobs, maint_starts, sweep_jobs, set_ops, applies);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test not finished after %0d cycles", WATCHDOG);
  end

endmodule
