// =============================================================================
// tb_admit.sv : admission testbench with bank and miss-unit models
// =============================================================================

`include "hw_l2_defs.vh"

module tb_admit #(
    parameter int NUM_BANKS      = 4,
    parameter int SETS_PER_BANK  = 1024,
    parameter int NUM_PARTITIONS = 64,
    parameter int MSHRS_PER_BANK = 16,
    parameter int MSHR_TARGETS   = 4,
    parameter int WBB_ENTRIES    = 16,
    parameter int REQ_ENTRIES    = 128,
    parameter int ADDR_WIDTH     = 40
);

  // ===========================================================================
  // Widths and codes
  // ===========================================================================
  localparam int LINE_W = ADDR_WIDTH - `HW_L2_OFFSET_W;
  localparam int BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;
  localparam int BANK_W = (NUM_BANKS > 1) ? BANK_BITS : 1;
  localparam int SET_W = $clog2(SETS_PER_BANK);
  localparam int TAG_W = LINE_W - BANK_BITS - SET_W;
  localparam int ENTRY_W = $clog2(REQ_ENTRIES);
  localparam int PART_W = `HW_L2_PART_W;
  localparam int ID_W = `HW_L2_S_ID_W;
  localparam int MSHR_W = 4;
  localparam int WBB_W = 4;
  localparam int COUNT_W = `HW_L2_COUNT_W;
  localparam int OP_W = `HW_L2_OP_W;
  localparam int OUT_W = `HW_L2_OUT_W;
  localparam int WIN = `HW_L2_WIN_SLOTS;
  localparam int NB = NUM_BANKS;
  localparam int NP = NUM_PARTITIONS;
  localparam int NE = REQ_ENTRIES;
  localparam int NM = MSHRS_PER_BANK;
  localparam int NW = WBB_ENTRIES;

  localparam int OP_READ = `HW_L2_OP_READ;
  localparam int OP_WRITE = `HW_L2_OP_WRITE;
  localparam int OP_MOVE_READ = `HW_L2_OP_MOVE_READ;
  localparam int OP_MOVE_WRITE = `HW_L2_OP_MOVE_WRITE;

  localparam int OUT_HIT = `HW_L2_OUT_HIT;
  localparam int OUT_MERGE = `HW_L2_OUT_MERGE;
  localparam int OUT_WAIT_MSHR = `HW_L2_OUT_WAIT_MSHR;
  localparam int OUT_WAIT_WBB = `HW_L2_OUT_WAIT_WBB;
  localparam int OUT_ALLOC = `HW_L2_OUT_ALLOC;
  localparam int OUT_RETRY = `HW_L2_OUT_RETRY;
  localparam int OUT_RETRY_WBB = `HW_L2_OUT_RETRY_WBB;
  localparam int OUT_DONE = `HW_L2_OUT_DONE;

  // Scheduling state of an entry in the model
  localparam int ST_FREE = 0;
  localparam int ST_PEND = 1;
  localparam int ST_FLIGHT = 2;
  localparam int ST_RETRY = 3;
  localparam int ST_RETRY_WBB = 4;
  localparam int ST_WAIT_M = 5;
  localparam int ST_WAIT_W = 6;
  localparam int ST_REL = 7;
  localparam int ST_RESP = 8;

  // MSHR state in the miss-unit model
  localparam int MS_FREE = 0;
  localparam int MS_PORT = 1;
  localparam int MS_MEM = 2;
  localparam int MS_LINE = 3;
  localparam int MS_FILL = 4;
  localparam int MS_ANSWER = 5;
  localparam int MS_FREEQ = 6;

  // Outcome kinds a directed test can force on a dispatch
  localparam int F_NAT = 0;
  localparam int F_HIT = 1;
  localparam int F_MISS = 2;
  localparam int F_WAITW = 3;

  // Bank window lengths: no window ends later than five cycles after its take
  localparam int WIN_MAX = 5;
  localparam int FILL_LEN = 3;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                         s_req_valid;
  logic [          ENTRY_W-1:0] s_req_entry;
  logic                         s_req_write;
  logic [           PART_W-1:0] s_req_partition;
  logic [             ID_W-1:0] s_req_id;
  logic [           LINE_W-1:0] s_req_line;
  logic [           BANK_W-1:0] s_req_bank;
  logic [            SET_W-1:0] s_req_set;
  logic [            TAG_W-1:0] s_req_tag;
  logic                         s_wdata_valid;
  logic [          ENTRY_W-1:0] s_wdata_entry;
  wire                          m_wdb_rd_en;
  wire  [          ENTRY_W-1:0] m_wdb_rd_entry;
  logic                         s_done_valid;
  logic [          ENTRY_W-1:0] s_done_entry;

  wire  [               NB-1:0] m_op_valid;
  logic [               NB-1:0] m_op_ready;
  wire  [       NB*ENTRY_W-1:0] m_op_entry;
  wire  [          NB*OP_W-1:0] m_op_code;
  wire  [        NB*PART_W-1:0] m_op_partition;
  wire  [         NB*SET_W-1:0] m_op_set;
  wire  [         NB*TAG_W-1:0] m_op_tag;
  wire  [               NB-1:0] m_op_grant;
  wire  [               NB-1:0] m_op_latency;
  wire  [               NB-1:0] m_op_urgent;

  logic [               NB-1:0] s_out_valid;
  logic [       NB*ENTRY_W-1:0] s_out_entry;
  logic [         NB*OUT_W-1:0] s_out_code;
  logic [               NB*4-1:0] s_out_index;
  logic [           NB*WIN-1:0] s_window_valid;
  logic [     NB*WIN*SET_W-1:0] s_window_set;

  logic [               NB-1:0] s_free_valid;
  logic [        NB*PART_W-1:0] s_free_partition;
  logic [        NB*MSHR_W-1:0] s_free_mshr;
  logic [            NB*NP-1:0] s_port_waiting;
  logic [               NB-1:0] s_wbb_free;
  logic [               NB-1:0] s_wake_valid;
  logic [        NB*PART_W-1:0] s_wake_partition;
  logic [               NB-1:0] s_release_mshr_valid;
  logic [        NB*MSHR_W-1:0] s_release_mshr;
  logic [               NB-1:0] s_release_wbb_valid;
  logic [         NB*WBB_W-1:0] s_release_wbb;

  logic [               NP-1:0] cfg_latency_class;
  logic [             4*NP-1:0] cfg_weight;
  logic [       COUNT_W*NP-1:0] cfg_mshr_min;
  logic [       COUNT_W*NP-1:0] cfg_mshr_max;
  logic                         cfg_init_done;

  hw_l2_admit #(
      .NUM_BANKS     (NUM_BANKS),
      .WBB_ENTRIES   (WBB_ENTRIES),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .REQ_ENTRIES   (REQ_ENTRIES),
      .ADDR_WIDTH    (ADDR_WIDTH)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_req_valid         (s_req_valid),
      .s_req_entry         (s_req_entry),
      .s_req_write         (s_req_write),
      .s_req_partition     (s_req_partition),
      .s_req_id            (s_req_id),
      .s_req_line          (s_req_line),
      .s_req_bank          (s_req_bank),
      .s_req_set           (s_req_set),
      .s_req_tag           (s_req_tag),
      .s_wdata_valid       (s_wdata_valid),
      .s_wdata_entry       (s_wdata_entry),
      .m_wdb_rd_en         (m_wdb_rd_en),
      .m_wdb_rd_entry      (m_wdb_rd_entry),
      .s_done_valid        (s_done_valid),
      .s_done_entry        (s_done_entry),
      .m_op_valid          (m_op_valid),
      .m_op_ready          (m_op_ready),
      .m_op_entry          (m_op_entry),
      .m_op_code           (m_op_code),
      .m_op_partition      (m_op_partition),
      .m_op_set            (m_op_set),
      .m_op_tag            (m_op_tag),
      .m_op_grant          (m_op_grant),
      .m_op_latency        (m_op_latency),
      .m_op_urgent         (m_op_urgent),
      .s_out_valid         (s_out_valid),
      .s_out_entry         (s_out_entry),
      .s_out_code          (s_out_code),
      .s_out_index         (s_out_index),
      .s_window_valid      (s_window_valid),
      .s_window_set        (s_window_set),
      .s_free_valid        (s_free_valid),
      .s_free_partition    (s_free_partition),
      .s_free_mshr         (s_free_mshr),
      .s_port_waiting      (s_port_waiting),
      .s_wbb_free          (s_wbb_free),
      .s_wake_valid        (s_wake_valid),
      .s_wake_partition    (s_wake_partition),
      .s_release_mshr_valid(s_release_mshr_valid),
      .s_release_mshr      (s_release_mshr),
      .s_release_wbb_valid (s_release_wbb_valid),
      .s_release_wbb       (s_release_wbb),
      .cfg_latency_class   (cfg_latency_class),
      .cfg_weight          (cfg_weight),
      .cfg_mshr_min        (cfg_mshr_min),
      .cfg_mshr_max        (cfg_mshr_max),
      .cfg_init_done       (cfg_init_done)
  );

  // ===========================================================================
  // Results
  // ===========================================================================
  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;
  string test_name = "admit_random";

  task automatic fail(input string msg);
    checks_failed++;
    $error("[%0t] %s: %s", $time, test_name, msg);
    if (checks_failed >= 50) $fatal(1, "too many failures");
  endtask

  `define CHECK(condition, msg) \
    if (condition) checks_passed++; \
    else fail($sformatf msg);

  // ===========================================================================
  // Knobs (plusargs)
  // ===========================================================================
  int run_cycles = 20000;
  int watchdog_cycles = 200000;
  int request_watchdog = 20000;
  int req_pct = 60;  // chance of a new request per cycle
  int write_pct = 30;
  int wdata_delay = 4;  // W beat arrives up to this many cycles after the request
  int active_parts = 8;  // partitions used by random traffic
  int latency_parts = 1;  // of those, latency-class at start
  int num_sets = 8;  // sets per bank used by random traffic
  int num_tags = 6;  // tags per set
  int num_ids = 4;
  int part_cap = 1000;  // outstanding requests per partition
  int hit_pct = 50;  // valid line survives a lookup
  int wbb_wait_pct = 5;
  int wbb_busy_pct = 5;  // chance per cycle the WBB level drops
  int stall_pct = 10;  // random stall of non-urgent ops
  int fill_pct = 60;  // chance a ready fill takes the input
  int walk_pct = 2;  // chance per cycle the walker gets a set op
  int hold_pct = 30;  // ops that hold the input for an extra access
  int commit_pct = 0;  // chance per cycle of a commit hold
  int port_max = 8;  // cycles an MSHR waits for the memory port
  int lat_min = 10;
  int lat_max = 60;
  int err_pct = 5;
  int done_delay = 4;
  int cfg_period = 0;  // quota and class rewrites every so many cycles
  int resets = 0;
  int init_cycles = 24;
  int pick_slack = 4;  // cycles a request must stay eligible before a pick order check
  int check_bound = 1;
  int min_start = 0;  // reserved minimum of partitions 1 and 2 at start
  int force_hit = 0;  // every random request hits
  longint trace_serial = 0;
  int order_check = 1;  // oldest first within a partition, no idle bank beside an urgent request

  // ===========================================================================
  // Model state
  // ===========================================================================
  int cyc = 0;
  longint serial_next = 1;
  bit in_reset = 1'b1;
  int reset_count = 0;
  int init_left = 0;
  bit init_lvl = 1'b0;
  bit init_prev = 1'b0;
  bit driver_on = 1'b0;
  bit first_after_reset = 1'b0;
  int first_after_reset_sent = 0;

  // Entries
  bit e_valid[NE];
  longint e_serial[NE];
  int e_arr[NE];
  bit e_write[NE];
  int e_part[NE];
  int e_id[NE];
  logic [LINE_W-1:0] e_line[NE];
  int e_bank[NE];
  int e_set[NE];
  logic [TAG_W-1:0] e_tag[NE];
  bit e_wdata[NE];
  int e_wdue[NE];
  int e_wcyc[NE];
  int e_ps[NE];
  longint e_ps_ser[NE];
  int e_li[NE];
  longint e_li_ser[NE];
  bit e_eff[NE];
  int e_st[NE];
  int e_code[NE];
  int e_widx[NE];
  int e_takes[NE];
  int e_first_take[NE];
  int e_run_u[NE];
  int e_run_n[NE];
  bit e_bnd[NE];
  bit e_bnd_a[NE];
  int e_reuse[NE];
  int e_force_n[NE];
  int e_force[NE][4];
  int e_rel_cyc[NE];
  int e_done_cyc[NE];
  int e_pres[NE];
  bit urg_lookup_n[NE];

  // The order of a bank is judged one cycle late where a departure can
  // excuse it, once the departure flag of its own cycle is visible in the
  // checker's history
  bit order_pending[NB];
  string order_message[NB];
  bit write_elsewhere_prev[NB];
  bit [2:0] urgent_write_history[NB];

  // Cycle in which a ready entry of the weighted class was last blocked by
  // the window or the op at the input, and the group of 16 it stands in
  int e_block_cyc[NE];
  bit e_disp_prev[NE];
  localparam int PICK_GROUP = (NE > 16) ? 16 : NE;

  // Wake bits of the partitions, and the last cycle in which a woken retried
  // request without a grant stood in a group of 16 beside a ready request of
  // its bank, when the weighted class may present nothing
  bit woken[NB][NP];
  int woken_stall_cyc[NB];

  // Last cycle in which each partition was urgent in each bank
  int last_urgent_cyc[NB][NP];

  // Configuration, current and previous cycle
  int c_lat[NP];
  int c_w[NP];
  int c_min[NP];
  int c_max[NP];
  int p_lat[NP];
  int q_lat[NP];

  // Minimum and maximum on the bus, by age in cycles (0 = this cycle). A
  // change applies to grants within four cycles of the output changing.
  localparam int CFG_AGES = 5;
  int h_min[CFG_AGES][NP];
  int h_max[CFG_AGES][NP];

  // Slot accounting of the model
  int held[NB][NP];
  int gout[NB][NP];
  int gtot[NB];
  int nfree[NB];

  // Bank pipeline
  typedef struct {
    int due;
    int e;
    int code;
    bit grant;
    int out;
    int idx;
    bit lookup;
  } op_t;
  op_t pipe[NB][$];

  int win_set[NB][$];
  int win_take[NB][$];
  int win_end[NB][$];
  int exp_cur[NB][$];
  int exp_prev[NB][$];
  int blk_set[NB][16];
  int blk_n[NB];
  bit rdy_base[NB];
  bit rdy_stall[NB];
  int prev_reserve_entry[NB];
  bit urg_lookup[NE];
  int hold_until[NB];
  int commit_until = 0;
  bit fill_take[NB];
  int fill_mshr[NB];
  bit walk_take[NB];
  bit walk_pend[NB];
  int walk_set[NB];
  int urg_wait[NB];
  int urg_wait_set[NB];
  int last_take_set[NB];
  int last_take_cyc[NB];
  int adm_take_set[NB];
  bit prev_pres_valid[NB];
  bit cont_pres[NB];
  int prev_pres_entry[NB];
  int adm_take_cyc[NB];
  int last_urg_take[NB];
  int last_write_take_entry = -1;
  int last_write_take_cyc = -10;
  int urg_lookup_take[longint];

  // Miss units
  int ms_st[NB][NM];
  int ms_part[NB][NM];
  logic [LINE_W-1:0] ms_line[NB][NM];
  int ms_set[NB][NM];
  int ms_t[NB][NM];
  bit ms_err[NB][NM];
  int ms_tgt[NB][NM][$];
  int ms_ntgt[NB][NM];
  int wb_rel[NB][NW];
  int rel_m[NB][$];
  int rel_w[NB][$];
  int free_q[NB][$];
  int wake_q[NB][$];
  bit pw_cur[NB][NP];
  bit pw_prev[NB][NP];
  bit wbbf_state[NB];
  bit wbbf_cur[NB];
  bit wbbf_prev[NB];
  bit wbbf_prev2[NB];

  // Cache contents by bank and line
  bit cache[longint];
  int pend[longint];

  typedef struct {
    int e;
    longint ser;
    int due;
  } done_t;
  done_t done_q[$];

  // Urgency snapshots by bank and partition
  bit urg_pre_prev[NB][NP];
  bit urg_post_prev[NB][NP];
  bit urg_pre_cur[NB][NP];
  bit urg_post_prev2[NB][NP];

  // Statistics
  int stat_takes[NB][NP];
  int stat_nonurg_takes[NB][NP];
  int stat_requests = 0;
  int stat_done = 0;
  int stat_outcomes[8];
  int stat_grants = 0;
  int stat_bound_samples = 0;
  int stat_bound_worst = 0;
  int stat_bound_all_worst = 0;
  int stat_pres_lat_worst = 0;
  int stat_pres_lat_samples = 0;
  int stat_wake_take = 0;
  int stat_retry_redispatch = 0;
  int stat_urgent_waits = 0;
  int stat_cfg_writes = 0;
  int stat_req_latency_worst = 0;
  int stat_first_cycle_req = 0;
  int wrr_measure_from = 0;
  int last_cfg_cyc = 0;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic int urand(input int lo, input int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(input int pct);
    return int'($urandom % 100) < pct;
  endfunction

  // Line address from bank, set and tag (bank field recovered from the hash)
  function automatic logic [LINE_W-1:0] line_of(input int bank, input int set,
                                               input logic [TAG_W-1:0] tag);
    logic [LINE_W-1:0] line;
    logic [SET_W-1:0] set_bits;
    int field;
    set_bits = SET_W'(set);
    field = bank;
    if (BANK_BITS > 0)
      for (int m = 0; m < SET_W; m++) if (set_bits[m]) field ^= (1 << (m % BANK_BITS));
    line = '0;
    line = LINE_W'(tag);
    line = (line << SET_W) | LINE_W'(set);
    if (BANK_BITS > 0) line = (line << BANK_BITS) | LINE_W'(field);
    return line;
  endfunction

  function automatic longint key_of(input int bank, input logic [LINE_W-1:0] line);
    return (longint'(line) << 3) | longint'(bank);
  endfunction

  function automatic int hg(input int b, input int p);
    return held[b][p] + gout[b][p];
  endfunction

  function automatic int pool_of(input int b, input int age);
    int pool;
    int mn;
    pool = nfree[b] - gtot[b];
    for (int q = 0; q < NP; q++) begin
      mn = h_min[age][q];
      if (mn > hg(b, q)) pool -= mn - hg(b, q);
    end
    return pool;
  endfunction

  function automatic bit grant_ok(input int b, input int p, input int age, input bit pw);
    int mx;
    int mn;
    mx = h_max[age][p];
    mn = h_min[age][p];
    if (nfree[b] - gtot[b] < 1) return 0;
    if (hg(b, p) >= mx) return 0;
    if (hg(b, p) < mn) return 1;
    return pool_of(b, age) > 0 && !pw;
  endfunction

  function automatic bit urgent_bp(input int b, input int p);
    return c_lat[p] != 0 || hg(b, p) < c_min[p];
  endfunction

  function automatic bit ps_released(input int e);
    int q;
    q = e_ps[e];
    if (q < 0) return 1;
    if (!e_valid[q] || e_serial[q] != e_ps_ser[e]) return 1;
    return e_eff[q];
  endfunction

  function automatic bit li_released(input int e);
    int q;
    q = e_li[e];
    if (q < 0) return 1;
    return !e_valid[q] || e_serial[q] != e_li_ser[e];
  endfunction

  function automatic bit is_lookup_code(input int code);
    return code == OP_READ || code == OP_WRITE;
  endfunction

  // Next dispatch of the entry is a lookup (READ or WRITE)
  function automatic bit is_lookup_state(input int e);
    return e_st[e] == ST_PEND || (e_st[e] == ST_RETRY && is_lookup_code(e_code[e]));
  endfunction

  // The last pool slot of bank b may be held for a retried request of
  // another partition than p. The model does not follow the turn itself, so
  // such a request of p is judged neither ready nor late.
  function automatic bit turn_elsewhere(input int b, input int p);
    if (hg(b, p) < c_min[p] || pool_of(b, 0) >= 2) return 0;
    for (int u = 0; u < NE; u++) if (e_valid[u] && e_bank[u] == b && e_part[u] != p && e_st[u] == ST_RETRY) return 1;
    return 0;
  endfunction

  // Dispatchable in the model, window not considered
  function automatic bit dispatchable(input int e);
    int b;
    int p;
    if (!e_valid[e] || !init_lvl) return 0;
    b = e_bank[e];
    p = e_part[e];
    case (e_st[e])
      ST_PEND: return ps_released(e) && li_released(e) && (!e_write[e] || e_wdata[e]);
      ST_RETRY:
      if (e_code[e] == OP_MOVE_WRITE) return 1;
      else return grant_ok(b, p, 0, pw_cur[b][p]) && !turn_elsewhere(b, p);
      ST_RETRY_WBB: return wbbf_cur[b];
      ST_REL: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic bit in_list(ref int list[$], input int value);
    foreach (list[i]) if (list[i] == value) return 1;
    return 0;
  endfunction

  // ===========================================================================
  // Reset of every model
  // ===========================================================================
  task automatic model_reset();
    for (int e = 0; e < NE; e++) begin
      e_valid[e] = 0;
      e_st[e] = ST_FREE;
      e_reuse[e] = 0;
      e_run_u[e] = 0;
      e_block_cyc[e] = -10;
      e_disp_prev[e] = 0;
      e_run_n[e] = 0;
      e_force_n[e] = 0;
      urg_lookup[e] <= 1'b0;
    end
    for (int b = 0; b < NB; b++) begin
      for (int p = 0; p < NP; p++) begin
        held[b][p] = 0;
        gout[b][p] = 0;
        last_urgent_cyc[b][p] = -10;
        pw_cur[b][p] = 0;
        pw_prev[b][p] = 0;
      end
      gtot[b] = 0;
      nfree[b] = NM;
      order_pending[b] = 0;
      write_elsewhere_prev[b] = 0;
      urgent_write_history[b] = 0;
      woken_stall_cyc[b] = -10;
      for (int p = 0; p < NP; p++) woken[b][p] = 0;
      pipe[b].delete();
      win_set[b].delete();
      win_take[b].delete();
      win_end[b].delete();
      exp_cur[b].delete();
      exp_prev[b].delete();
      blk_n[b] <= 0;
      rdy_base[b] <= 1'b0;
      rdy_stall[b] <= 1'b0;
      prev_reserve_entry[b] = -1;
      hold_until[b] = 0;
      fill_take[b] = 0;
      walk_take[b] = 0;
      walk_pend[b] = 0;
      urg_wait[b] = 0;
      last_take_cyc[b] = -10;
      adm_take_cyc[b] = -10;
      last_urg_take[b] = -100;
      for (int m = 0; m < NM; m++) begin
        ms_st[b][m] = MS_FREE;
        ms_tgt[b][m].delete();
        ms_ntgt[b][m] = 0;
      end
      for (int w = 0; w < NW; w++) wb_rel[b][w] = 0;
      rel_m[b].delete();
      rel_w[b].delete();
      free_q[b].delete();
      wake_q[b].delete();
      wbbf_state[b] = 0;
      wbbf_cur[b] = 0;
      wbbf_prev[b] = 0;
    end
    cache.delete();
    pend.delete();
    done_q.delete();
    urg_lookup_take.delete();
    commit_until = 0;
    last_write_take_cyc = -10;
    init_lvl = 0;
    init_prev = 0;
    init_left = init_cycles;
  endtask

  // ===========================================================================
  // Ready of each bank input, from the plan of the cycle and the set presented
  // ===========================================================================
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      logic r;
      int set;
      int entry;
      r = rdy_base[b];
      set = int'(m_op_set[b*SET_W+:SET_W]);
      entry = int'(m_op_entry[b*ENTRY_W+:ENTRY_W]);
      if ($isunknown(m_op_entry[b*ENTRY_W+:ENTRY_W]) || $isunknown(m_op_set[b*SET_W+:SET_W]))
        r = 1'b0;
      else begin
        if (rdy_stall[b] && !urg_lookup[entry]) r = 1'b0;
        for (int k = 0; k < 16; k++) if (k < blk_n[b] && blk_set[b][k] == set) r = 1'b0;
      end
      m_op_ready[b] = r;
    end
  end

  // ===========================================================================
  // Observation of one cycle: checks, takes and eligibility
  // ===========================================================================
  function automatic bit write_elsewhere(input int b);
    for (int k = 0; k < NB; k++)
      if (k != b && m_op_valid[k] &&
          (int'(m_op_code[k*OP_W+:OP_W]) == OP_WRITE || int'(m_op_code[k*OP_W+:OP_W]) == OP_MOVE_WRITE))
        return 1;
    return 0;
  endfunction

  // The admission checker asserts the exact urgent order and marks the cycles
  // in which one of the stated departures of that order was taken. The
  // eligibility runs of this model are not told about them, so its urgent
  // order check skips a bank for the few cycles after such a departure.
  function automatic bit recent_departure(input int b);
    logic [7:0] history;
    history = dut.u_hw_l2_admit_chk.departure_history[b];
    for (int age = 0; age <= pick_slack && age < 8; age++) if (history[age]) return 1;
    return 0;
  endfunction

  // A set reservation of the bank for another partition holds a request
  // back like the window does, exactly while it stands, and a due
  // reservation holds every other request of the bank. The due state is the
  // checker's own.
  function automatic bit reserved_other(input int e, input bit urgent);
    int b;
    b = e_bank[e];
    if (urgent) return dut.u_hw_l2_admit_chk.reserve_holds(b, e);
    if (!dut.u_hw_l2_admit_chk.reserve_hold[b] ||
        int'(dut.u_hw_l2_admit_chk.reserve_entry[b*ENTRY_W+:ENTRY_W]) == e) return 0;
    if (dut.u_hw_l2_admit_chk.reserve_solo[b]) return 1;
    return int'(dut.u_hw_l2_admit_chk.reserve_set[b*SET_W+:SET_W]) == e_set[e] &&
        int'(dut.u_hw_l2_admit_chk.reserve_partition[b*PART_W+:PART_W]) != e_part[e];
  endfunction

  // Entry holding the set reservation of the bank, or -1
  function automatic int reserve_holder(input int b);
    if (!dut.u_hw_l2_admit_chk.reserve_valid[b]) return -1;
    return int'(dut.u_hw_l2_admit_chk.reserve_entry[b*ENTRY_W+:ENTRY_W]);
  endfunction

  // A group winner blocked at the pick by a window the request table had not
  // seen hides the rest of its group for that cycle
  function automatic bit group_blocked(input int b, input int u);
    int first;
    first = (u / PICK_GROUP) * PICK_GROUP;
    for (int g = first; g < first + PICK_GROUP; g++)
      if (g != u && e_valid[g] && e_bank[g] == b && e_block_cyc[g] >= cyc - 2) return 1;
    return 0;
  endfunction

  task automatic check_presentations();
    int nwrites;
    nwrites = 0;
    for (int b = 0; b < NB; b++) begin
      if (order_pending[b] && !dut.u_hw_l2_admit_chk.departure_history[b][0]) fail(order_message[b]);
      order_pending[b] = 0;
    end
    for (int b = 0; b < NB; b++) begin
      int x;
      int code;
      int set;
      bit x_urg;
      bit x_lookup;
      bit x_urg_any;
      bit x_urg_all;
      bit x_urg_late;
      bit x_stays;
      if (!m_op_valid[b]) begin
        if (trace_serial != 0)
          for (int u = 0; u < NE; u++)
            if (e_valid[u] && e_serial[u] == trace_serial && e_bank[u] == b)
              $display("trace cycle %0d bank %0d: idle | traced st %0d run_u %0d run_n %0d export(prev) %p", cyc, b,
                       e_st[u], e_run_u[u], e_run_n[u], exp_prev[b]);
        // Idle bank while an urgent request has been eligible for a while
        for (int u = 0; u < NE; u++)
          if (order_check && e_valid[u] && e_bank[u] == b && e_run_u[u] >= pick_slack && !recent_departure(b) &&
              !(e_write[u] && write_elsewhere(b))) begin
            order_pending[b] = 1;
            order_message[b] = $sformatf("bank %0d idle in cycle %0d while urgent entry %0d (serial %0d) eligible for %0d cycles",
                                          b, cyc, u, e_serial[u], e_run_u[u]);
            break;
          end
        continue;
      end
      `CHECK(init_lvl, ("bank %0d op presented in cycle %0d before cfg_init_done", b, cyc))
      x = int'(m_op_entry[b*ENTRY_W+:ENTRY_W]);
      code = int'(m_op_code[b*OP_W+:OP_W]);
      set = int'(m_op_set[b*SET_W+:SET_W]);
      if (code == OP_WRITE || code == OP_MOVE_WRITE) nwrites++;
      x_lookup = is_lookup_code(code);
      if (int'(m_op_partition[b*PART_W+:PART_W]) >= NP || x >= NE) begin
        fail($sformatf("bank %0d cycle %0d: op for partition %0d", b, cyc, m_op_partition[b*PART_W+:PART_W]));
        continue;
      end
      x_urg = urg_pre_prev[b][int'(m_op_partition[b*PART_W+:PART_W])] ||
          urg_post_prev[b][int'(m_op_partition[b*PART_W+:PART_W])] ||
          urg_pre_cur[b][int'(m_op_partition[b*PART_W+:PART_W])];
      x_urg_any = x_urg || urg_post_prev2[b][int'(m_op_partition[b*PART_W+:PART_W])];
      x_urg_all = urg_pre_prev[b][int'(m_op_partition[b*PART_W+:PART_W])] &&
          urg_post_prev[b][int'(m_op_partition[b*PART_W+:PART_W])] &&
          urg_pre_cur[b][int'(m_op_partition[b*PART_W+:PART_W])] &&
          urg_post_prev2[b][int'(m_op_partition[b*PART_W+:PART_W])];
      x_urg = x_urg && x_lookup;
      // Admission judges the class of the op at its input from registered
      // counts and latency bits, one cycle behind the model's events
      x_urg_late = x_urg_any && x_lookup;
      if (e_valid[x] && e_takes[x] == 0 && e_pres[x] < 0) e_pres[x] = cyc;
      if (trace_serial != 0)
        for (int u = 0; u < NE; u++)
          if (e_valid[u] && e_serial[u] == trace_serial && e_bank[u] == b) begin
            $display("trace cycle %0d bank %0d: export(prev) %p adm_take %0d@%0d run_n %0d", cyc, b, exp_prev[b],
                     adm_take_set[b], adm_take_cyc[b], e_run_n[u]);
            $display("trace cycle %0d bank %0d: presented entry %0d serial %0d code %0d set %0d ready %0d urg %0d | traced st %0d run_u %0d bnd %0d wait %0d base %0d stall %0d",
                     cyc, b, x, e_valid[x] ? e_serial[x] : 0, m_op_code[b*OP_W+:OP_W], set, m_op_ready[b], x_urg,
                     e_st[u], e_run_u[u], e_bnd[u], urg_wait[b], rdy_base[b], rdy_stall[b]);
          end

      // Only lookups carry the urgent mark
      `CHECK(!m_op_urgent[b] || x_lookup, ("bank %0d cycle %0d: data movement of entry %0d (code %0d) marked urgent",
                                          b, cyc, x, code))

      // An op marked urgent to the bank must be of an urgent partition, and a
      // lookup of a partition urgent for four cycles must be marked
      if (order_check) begin
        `CHECK(!m_op_urgent[b] || x_urg_any, ("bank %0d cycle %0d: op of entry %0d marked urgent, partition %0d is not",
                                        b, cyc, x, m_op_partition[b*PART_W+:PART_W]))
        `CHECK(m_op_urgent[b] || !x_lookup || !x_urg_all,
               ("bank %0d cycle %0d: lookup of entry %0d not marked urgent, partition %0d urgent for four cycles",
                b, cyc, x, m_op_partition[b*PART_W+:PART_W]))
      end

      // Same-set window at the pick
      // An op that stays presented from the previous cycle waits at the
      // input, so only a new pick is checked against the export
      if (!x_urg_late && !(prev_pres_valid[b] && prev_pres_entry[b] == x)) begin
        bit blocked;
        blocked = in_list(exp_prev[b], set) || (adm_take_cyc[b] == cyc - 1 && adm_take_set[b] == set);
        if (blocked)
          $display("window detail: export(cyc-1) %p admission take %0d@%0d prev presented %0d/%0d urg %0d lookup %0d serial %0d",
                   exp_prev[b], adm_take_set[b], adm_take_cyc[b], prev_pres_valid[b], prev_pres_entry[b], x_urg,
                   x_lookup, e_serial[x]);
        `CHECK(!blocked, ("bank %0d cycle %0d: op of entry %0d presented for set %0d, which is in the window",
                          b, cyc, x, set))
      end else if (in_list(exp_prev[b], set)) stat_urgent_waits++;

      // Urgent first, oldest first, oldest within a partition. An urgent
      // lookup goes ahead of older ops of its partition in the weighted
      // class, and a lookup whose partition has just left the urgent class
      // joins the weighted class a cycle later. An op at the input stays
      // while the write that would replace it has no write slot, which the
      // checker marks for urgent writes.
      x_stays = prev_pres_valid[b] && prev_pres_entry[b] == x;
      for (int u = 0; u < NE; u++) begin
        if (u == x || !e_valid[u] || e_bank[u] != b) continue;
        if (e_write[u] && write_elsewhere(b)) continue;
        if (e_run_u[u] >= pick_slack && (!x_urg_late || !e_valid[x] || e_serial[u] < e_serial[x]) &&
            !recent_departure(b)) begin
          if (!order_pending[b])
            order_message[b] = $sformatf("bank %0d cycle %0d: entry %0d (serial %0d, partition %0d, urgent %0d) presented while urgent entry %0d (serial %0d, partition %0d) eligible for %0d cycles",
                                          b, cyc, x, e_serial[x], e_part[x], x_urg, u, e_serial[u], e_part[u], e_run_u[u]);
          order_pending[b] = 1;
        end else if (order_check && !x_urg_late && !(x_stays && (write_elsewhere(b) || write_elsewhere_prev[b])) &&
                     !(x_stays && woken_stall_cyc[b] >= cyc - 2) &&
                     !(x_stays && (reserve_holder(b) == x || prev_reserve_entry[b] == x)) &&
                     !(!x_stays && group_blocked(b, u)) &&
                     !(last_urgent_cyc[b][e_part[u]] >= cyc - 3 && is_lookup_state(u)) && e_valid[x] &&
                     e_part[u] == e_part[x] && e_run_n[u] >= pick_slack && e_serial[u] < e_serial[x]) begin
          string message;
          message = $sformatf("bank %0d cycle %0d: entry %0d (serial %0d) of partition %0d presented while older entry %0d (serial %0d) eligible for %0d cycles",
                              b, cyc, x, e_serial[x], e_part[x], u, e_serial[u], e_run_n[u]);
          if (!x_stays) fail(message);
          else begin
            if (!order_pending[b]) order_message[b] = message;
            order_pending[b] = 1;
          end
        end else checks_passed++;
      end
    end
    `CHECK(nwrites <= 1, ("cycle %0d: %0d write ops presented", cyc, nwrites))

    // A write is bounded only while no urgent write of another bank waits at
    // its input, because the write slot is shared by every bank
    for (int k = 0; k < NB; k++)
      if (m_op_valid[k] && !m_op_ready[k] && m_op_urgent[k] && int'(m_op_code[k*OP_W+:OP_W]) == OP_WRITE)
        for (int e = 0; e < NE; e++)
          if (e_valid[e] && e_write[e] && e_wdata[e] && e_bank[e] != k && e_takes[e] == 0 &&
              !(m_op_valid[e_bank[e]] && int'(m_op_entry[e_bank[e]*ENTRY_W+:ENTRY_W]) == e))
            e_bnd[e] = 0;
    for (int b = 0; b < NB; b++) write_elsewhere_prev[b] = write_elsewhere(b);

    // Urgent writes waiting at the other bank inputs, last three cycles
    for (int b = 0; b < NB; b++) begin
      bit urgent_write;
      urgent_write = 0;
      for (int k = 0; k < NB; k++)
        if (k != b && m_op_valid[k] && m_op_urgent[k] && int'(m_op_code[k*OP_W+:OP_W]) == OP_WRITE)
          urgent_write = 1;
      urgent_write_history[b] = {urgent_write_history[b][1:0], urgent_write};
    end
    for (int b = 0; b < NB; b++) begin
      cont_pres[b] = m_op_valid[b] && prev_pres_valid[b] && prev_pres_entry[b] == int'(m_op_entry[b*ENTRY_W+:ENTRY_W]);
      prev_pres_valid[b] = m_op_valid[b] && !m_op_ready[b];
      prev_pres_entry[b] = int'(m_op_entry[b*ENTRY_W+:ENTRY_W]);
      prev_reserve_entry[b] = reserve_holder(b);
    end
  endtask

  task automatic take_op(input int b);
    int x;
    int code;
    int p;
    bit g;
    bit expect_lookup;
    int exp_code;
    int out;
    int idx;
    int len;
    int kind;
    longint key;
    op_t op;
    bit x_urgent;

    x = int'(m_op_entry[b*ENTRY_W+:ENTRY_W]);
    code = int'(m_op_code[b*OP_W+:OP_W]);
    p = int'(m_op_partition[b*PART_W+:PART_W]);
    g = m_op_grant[b];
    if (p >= NP) begin
      fail($sformatf("bank %0d cycle %0d: op taken for partition %0d", b, cyc, p));
      return;
    end
    x_urgent = urgent_bp(b, p) && is_lookup_code(code);

    // Entry and fields
    if (!e_valid[x]) begin
      fail($sformatf("bank %0d cycle %0d: op taken for free entry %0d", b, cyc, x));
      return;
    end
    `CHECK(e_bank[x] == b && e_part[x] == p && e_set[x] == int'(m_op_set[b*SET_W+:SET_W]) &&
           e_tag[x] == m_op_tag[b*TAG_W+:TAG_W],
           ("bank %0d cycle %0d: op of entry %0d carries wrong bank, partition, set or tag", b, cyc, x))
    `CHECK(m_op_latency[b] == c_lat[p] || m_op_latency[b] == p_lat[p] || m_op_latency[b] == q_lat[p] || cont_pres[b],
           ("bank %0d cycle %0d: latency bit %0d of partition %0d", b, cyc, m_op_latency[b], p))

    // State, code and chains
    case (e_st[x])
      ST_PEND: exp_code = e_write[x] ? OP_WRITE : OP_READ;
      ST_RETRY: exp_code = e_code[x];
      ST_RETRY_WBB: exp_code = OP_MOVE_WRITE;
      ST_REL: exp_code = e_write[x] ? OP_MOVE_WRITE : OP_MOVE_READ;
      default: exp_code = -1;
    endcase
    if (exp_code < 0) begin
      fail($sformatf("bank %0d cycle %0d: entry %0d (serial %0d) taken in state %0d, not dispatchable",
                     b, cyc, x, e_serial[x], e_st[x]));
      return;
    end
    `CHECK(code == exp_code, ("bank %0d cycle %0d: entry %0d op code %0d, expected %0d", b, cyc, x, code, exp_code))
    `CHECK(ps_released(x), ("bank %0d cycle %0d: entry %0d (serial %0d) taken before its partition-and-set predecessor serial %0d took effect",
                            b, cyc, x, e_serial[x], e_ps_ser[x]))
    `CHECK(li_released(x), ("bank %0d cycle %0d: entry %0d (serial %0d) taken before the response of its line-and-ID predecessor serial %0d",
                            b, cyc, x, e_serial[x], e_li_ser[x]))
    if (code == OP_WRITE)
      `CHECK(e_wdata[x] && e_wcyc[x] < cyc, ("bank %0d cycle %0d: write entry %0d taken before its W beat", b, cyc, x))
    if (e_st[x] == ST_RETRY && code != OP_MOVE_WRITE) begin
      stat_retry_redispatch++;
      `CHECK(g, ("bank %0d cycle %0d: retried entry %0d re-dispatched without a grant", b, cyc, x))
    end
    if (e_st[x] == ST_RETRY_WBB)
      `CHECK(wbbf_cur[b] || wbbf_prev[b] || wbbf_prev2[b] || cont_pres[b],
             ("bank %0d cycle %0d: entry %0d re-dispatched while m_wbb_free low (retried in cycle %0d)", b, cyc, x,
              e_rel_cyc[x]))
    if (e_st[x] == ST_REL)
      `CHECK(e_rel_cyc[x] <= cyc, ("bank %0d cycle %0d: entry %0d moved before its release", b, cyc, x))

    // Grant conditions at the take. The minimum and maximum of any of the
    // four cycles before the take are accepted, and the waiting level of the
    // pick cycle too.
    if (g) begin
      bit ok_free;
      bit ok_max;
      bit ok_rule;
      stat_grants++;
      ok_free = nfree[b] - gtot[b] >= 1;
      ok_max = 0;
      for (int age = 0; age < CFG_AGES; age++) ok_max |= hg(b, p) < h_max[age][p];
      ok_rule = 0;
      for (int age = 0; age < CFG_AGES; age++)
        ok_rule |= grant_ok(b, p, age, pw_cur[b][p]) || grant_ok(b, p, age, pw_prev[b][p]);
      `CHECK(ok_free, ("bank %0d cycle %0d: grant to partition %0d with %0d free MSHRs and %0d grants outstanding",
                       b, cyc, p, nfree[b], gtot[b]))
      `CHECK(ok_max, ("bank %0d cycle %0d: grant to partition %0d at held %0d + granted %0d, maximum %0d",
                      b, cyc, p, held[b][p], gout[b][p], c_max[p]))
      if (!(ok_rule || !ok_free || !ok_max))
        begin
          string d;
          d = $sformatf("grant detail cycle %0d: nfree %0d gtot %0d last cfg write %0d:", cyc, nfree[b], gtot[b],
                        last_cfg_cyc);
          for (int q = 0; q < NP; q++)
            if (c_min[q] != 0 || h_min[1][q] != 0 || held[b][q] != 0 || gout[b][q] != 0)
              d = {d, $sformatf(" p%0d min %0d/%0d held %0d gout %0d", q, c_min[q], h_min[1][q], held[b][q], gout[b][q])};
          $display("%s", d);
        end
      `CHECK(ok_rule || !ok_free || !ok_max,
             ("bank %0d cycle %0d: grant to partition %0d breaks the minimum, pool or waiting rule (held+granted %0d, min %0d, pool %0d, waiting %0d)",
              b, cyc, p, hg(b, p), c_min[p], pool_of(b, 0), pw_cur[b][p]))
    end

    // Bound bookkeeping at the first dispatch
    if (e_takes[x] == 0) begin
      e_first_take[x] = cyc;
      e_bnd_a[x] = hg(b, p) < c_min[p] && pool_of(b, 0) >= 0;
    end
    e_takes[x]++;
    if (x_urgent) begin
      last_urg_take[b] = cyc;
      for (int u = 0; u < NE; u++)
        if (e_valid[u] && e_bank[u] == b && e_serial[u] > e_serial[x] && e_takes[u] == 0) e_bnd[u] = 0;
      if (is_lookup_code(code)) urg_lookup_take[longint'(b) * SETS_PER_BANK + e_set[x]] = cyc;
    end

    // Accounting of the take
    if (g) begin
      gout[b][p]++;
      gtot[b]++;
    end
    if (!x_urgent && cyc >= wrr_measure_from) stat_nonurg_takes[b][p]++;
    stat_takes[b][p]++;
    e_st[x] = ST_FLIGHT;
    e_code[x] = code;
    last_take_set[b] = e_set[x];
    last_take_cyc[b] = cyc;
    adm_take_set[b] = e_set[x];
    adm_take_cyc[b] = cyc;
    if (code == OP_WRITE || code == OP_MOVE_WRITE) begin
      last_write_take_entry = x;
      last_write_take_cyc = cyc;
    end

    // Outcome of the bank model, decided at the take
    key = key_of(b, e_line[x]);
    kind = F_NAT;
    if (e_force_n[x] > 0) begin
      kind = e_force[x][0];
      for (int i = 0; i < 3; i++) e_force[x][i] = e_force[x][i+1];
      e_force_n[x]--;
    end
    idx = 0;
    out = OUT_RETRY;
    if (kind == F_NAT && pend.exists(key)) begin
      int m;
      m = pend[key];
      if (m >= 0 && ms_ntgt[b][m] < MSHR_TARGETS) begin
        out = OUT_MERGE;
        idx = m;
        ms_ntgt[b][m]++;
        ms_tgt[b][m].push_back(x);
      end else if (m >= 0) begin
        out = OUT_WAIT_MSHR;
        idx = m;
      end else out = is_lookup_code(code) ? OUT_HIT : OUT_DONE;
    end else if (kind == F_HIT || (kind == F_NAT && cache.exists(key) && chance(hit_pct))) begin
      out = is_lookup_code(code) ? OUT_HIT : OUT_DONE;
    end else begin
      if (cache.exists(key)) cache.delete(key);
      if (kind == F_WAITW || (kind == F_NAT && chance(wbb_wait_pct))) begin
        int w;
        w = -1;
        for (int k = 0; k < NW; k++)
          if (wb_rel[b][k] > cyc + 6 && w < 0) w = k;
        if (w < 0)
          for (int k = 0; k < NW; k++)
            if (wb_rel[b][k] == 0 && w < 0) begin
              w = k;
              wb_rel[b][k] = cyc + urand(6, 6 + lat_max);
            end
        if (w >= 0) begin
          out = OUT_WAIT_WBB;
          idx = w;
        end
      end
      if (out != OUT_WAIT_WBB) begin
        if (code == OP_MOVE_WRITE) out = wbbf_state[b] ? OUT_DONE : OUT_RETRY_WBB;
        else if (g) begin
          out = OUT_ALLOC;
          pend[key] = -1;
        end else out = OUT_RETRY;
      end
    end
    op.due = cyc + 4;
    op.e = x;
    op.code = code;
    op.grant = g;
    op.out = out;
    op.idx = idx;
    op.lookup = is_lookup_code(code);
    pipe[b].push_back(op);

    // Window and input hold of the op
    len = (out == OUT_ALLOC) ? WIN_MAX : urand(3, WIN_MAX);
    win_set[b].push_back(e_set[x]);
    win_take[b].push_back(cyc);
    win_end[b].push_back(cyc + len);
    if (out != OUT_HIT || code != OP_READ)
      if (chance(hold_pct)) hold_until[b] = cyc + urand(1, 2);
  endtask

  task automatic take_fill_and_walk(input int b);
    if (fill_take[b]) begin
      int m;
      m = fill_mshr[b];
      if (ms_st[b][m] == MS_LINE) begin
        ms_st[b][m] = MS_FILL;
        ms_t[b][m] = cyc + FILL_LEN;
        win_set[b].push_back(ms_set[b][m]);
        win_take[b].push_back(cyc);
        win_end[b].push_back(cyc + FILL_LEN + urand(0, 1));
        hold_until[b] = cyc + 1;
        // Lookups taken from now on find the line installed or gone
        if (pend.exists(key_of(b, ms_line[b][m]))) pend.delete(key_of(b, ms_line[b][m]));
        if (!ms_err[b][m]) cache[key_of(b, ms_line[b][m])] = 1;
        last_take_set[b] = ms_set[b][m];
        last_take_cyc[b] = cyc;
      end
    end
    if (walk_take[b]) begin
      win_set[b].push_back(walk_set[b]);
      win_take[b].push_back(cyc);
      win_end[b].push_back(cyc + urand(3, WIN_MAX));
      hold_until[b] = cyc + urand(0, 2);
      walk_pend[b] = 0;
      last_take_set[b] = walk_set[b];
      last_take_cyc[b] = cyc;
    end
  endtask

  // Eligibility runs and bound conditions at the end of a cycle
  task automatic update_runs();
    int oldest_urg_lookup[NB];
    longint oldest_urg_ser[NB];
    longint oldest_urg_any[NB];
    bit disp[NE];
    bit urg[NE];
    bit held[NE];
    for (int b = 0; b < NB; b++) begin
      oldest_urg_lookup[b] = -1;
      oldest_urg_ser[b] = 64'h7fff_ffff_ffff_ffff;
      oldest_urg_any[b] = 64'h7fff_ffff_ffff_ffff;
    end
    for (int e = 0; e < NE; e++) begin
      disp[e] = 0;
      urg[e] = 0;
      held[e] = 0;
      if (!e_valid[e]) continue;
      disp[e] = dispatchable(e);
      // Released data movements are never urgent
      urg[e] = urgent_bp(e_bank[e], e_part[e]) && is_lookup_state(e);
      held[e] = reserved_other(e, urg[e]);
      if (disp[e] && urg[e] && !held[e]) begin
        if (e_serial[e] < oldest_urg_any[e_bank[e]]) oldest_urg_any[e_bank[e]] = e_serial[e];
        if (e_serial[e] < oldest_urg_ser[e_bank[e]]) begin
          oldest_urg_ser[e_bank[e]] = e_serial[e];
          oldest_urg_lookup[e_bank[e]] = e;
        end
      end
    end
    for (int e = 0; e < NE; e++) begin
      bit blocked;
      int b;
      urg_lookup_n[e] = 0;
      if (!e_valid[e]) begin
        e_run_u[e] = 0;
        e_run_n[e] = 0;
        e_disp_prev[e] = 0;
        continue;
      end
      b = e_bank[e];
      // The op at the bank input was picked in an earlier cycle, so its set
      // blocks the others of the set like the window does
      blocked = in_list(exp_cur[b], e_set[e]) || (last_take_cyc[b] == cyc && last_take_set[b] == e_set[e]) ||
          (m_op_valid[b] && int'(m_op_set[b*SET_W+:SET_W]) == e_set[e] && int'(m_op_entry[b*ENTRY_W+:ENTRY_W]) != e);
      if (held[e]) blocked = 1;
      // A weighted write is passed over for up to three cycles after an
      // urgent write of another bank waited at its input
      if (e_write[e] && !urg[e] && urgent_write_history[b] != 0) blocked = 1;
      // The request table releases a set chain a cycle before the model
      // does, so a request blocked in its first dispatchable cycle here may
      // already have won its group
      if (disp[e] && !urg[e] && blocked && (e_run_n[e] > 0 || !e_disp_prev[e])) e_block_cyc[e] = cyc;
      e_disp_prev[e] = disp[e];
      if (disp[e] && urg[e] && !held[e] && (e == oldest_urg_lookup[b] || !blocked)) e_run_u[e]++;
      else e_run_u[e] = 0;
      if (disp[e] && !blocked) e_run_n[e]++;
      else e_run_n[e] = 0;
      urg_lookup_n[e] = urg[e];
      // An older urgent request still to be dispatched spoils the bound of e
      if (e_takes[e] == 0 && oldest_urg_any[b] < e_serial[e]) e_bnd[e] = 0;
      if (e_takes[e] == 0 && dut.u_hw_l2_admit_chk.reserve_late[b] &&
          int'(dut.u_hw_l2_admit_chk.reserve_set[b*SET_W+:SET_W]) == e_set[e]) e_bnd[e] = 0;
      // Judged at the handshake as well as at the dispatch: a request that
      // enters its minimum only later cannot be bounded from its handshake
      if (e_takes[e] == 0 && (hg(b, e_part[e]) >= c_min[e_part[e]] || pool_of(b, 0) < 0)) e_bnd[e] = 0;
      if (!disp[e] && e_st[e] == ST_PEND && !(ps_released(e) && li_released(e))) e_bnd[e] = 0;
    end
    for (int b = 0; b < NB; b++) begin
      for (int p = 0; p < NP; p++)
        if (s_wake_valid[b] && int'(s_wake_partition[b*PART_W+:PART_W]) == p) woken[b][p] = 1;
        else if (s_free_valid[b] && int'(s_free_partition[b*PART_W+:PART_W]) == p) woken[b][p] = 0;
      for (int w = 0; w < NE; w++) begin
        int first;
        if (!e_valid[w] || e_bank[w] != b || e_st[w] != ST_RETRY || !woken[b][e_part[w]] || disp[w]) continue;
        first = (w / PICK_GROUP) * PICK_GROUP;
        for (int g = first; g < first + PICK_GROUP; g++)
          if (g != w && e_valid[g] && e_bank[g] == b && disp[g] && !urg[g]) woken_stall_cyc[b] = cyc;
      end
    end
    for (int b = 0; b < NB; b++)
      for (int p = 0; p < NP; p++) begin
        urg_post_prev2[b][p] = urg_post_prev[b][p];
        urg_post_prev[b][p] = urgent_bp(b, p);
        if (urg_post_prev[b][p]) last_urgent_cyc[b][p] = cyc;
      end
  endtask

  // ===========================================================================
  // Advance to the next cycle: deliveries of every model
  // ===========================================================================
  task automatic deliver_outcomes(input int c);
    for (int b = 0; b < NB; b++) begin
      s_out_valid[b] <= 1'b0;
      if (pipe[b].size() > 0 && pipe[b][0].due == c) begin
        op_t op;
        int x;
        int p;
        op = pipe[b].pop_front();
        x = op.e;
        p = e_part[x];
        if (op.out == OUT_ALLOC) begin
          int m;
          m = -1;
          for (int k = 0; k < NM; k++) if (ms_st[b][k] == MS_FREE && m < 0) m = k;
          if (m < 0) begin
            fail($sformatf("bank %0d cycle %0d: granted miss of entry %0d finds no free MSHR", b, c, x));
            op.out = OUT_RETRY;
            pend.delete(key_of(b, e_line[x]));
          end else begin
            op.idx = m;
            ms_st[b][m] = MS_PORT;
            ms_part[b][m] = p;
            ms_line[b][m] = e_line[x];
            ms_set[b][m] = e_set[x];
            ms_t[b][m] = c + urand(1, port_max);
            ms_err[b][m] = chance(err_pct);
            ms_tgt[b][m].delete();
            ms_tgt[b][m].push_back(x);
            ms_ntgt[b][m] = 1;
            nfree[b]--;
            pend[key_of(b, e_line[x])] = m;
          end
        end
        s_out_valid[b] <= 1'b1;
        s_out_entry[b*ENTRY_W+:ENTRY_W] <= ENTRY_W'(x);
        s_out_code[b*OUT_W+:OUT_W] <= OUT_W'(op.out);
        s_out_index[b*4+:4] <= 4'(op.idx);
        stat_outcomes[op.out]++;

        // Grant returned or turned into a held slot
        if (op.grant) begin
          gout[b][p]--;
          gtot[b]--;
          if (op.out == OUT_ALLOC) held[b][p]++;
        end
        if (op.lookup && (op.out == OUT_HIT || op.out == OUT_MERGE || op.out == OUT_WAIT_MSHR ||
                          op.out == OUT_WAIT_WBB || op.out == OUT_ALLOC))
          e_eff[x] = 1;
        case (op.out)
          OUT_HIT, OUT_DONE: begin
            done_t d;
            e_st[x] = ST_RESP;
            d.e = x;
            d.ser = e_serial[x];
            d.due = c + 2 + urand(0, done_delay);
            done_q.push_back(d);
          end
          OUT_MERGE, OUT_ALLOC: e_st[x] = ST_RESP;
          OUT_WAIT_MSHR, OUT_WAIT_WBB: begin
            e_st[x] = (op.out == OUT_WAIT_MSHR) ? ST_WAIT_M : ST_WAIT_W;
            e_widx[x] = op.idx;
          end
          OUT_RETRY: e_st[x] = ST_RETRY;
          OUT_RETRY_WBB: begin
            e_st[x] = ST_RETRY_WBB;
            e_rel_cyc[x] = c;
          end
          default: ;
        endcase

        // Reserved-minimum bound, from the request (cycle 1) to ALLOC
        if (op.out == OUT_ALLOC) begin
          int start;
          int lat;
          start = e_write[x] && e_wcyc[x] > e_arr[x] ? e_wcyc[x] : e_arr[x];
          lat = c - start;
          if (lat > stat_bound_all_worst) stat_bound_all_worst = lat;
          if (e_bnd[x] && e_bnd_a[x] && e_takes[x] == 1) begin
            stat_bound_samples++;
            if (lat > stat_bound_worst) stat_bound_worst = lat;
            if (check_bound)
              `CHECK(lat <= 15, ("bank %0d: miss of entry %0d (serial %0d, partition %0d) within its minimum entered an MSHR %0d cycles after its request (cycle 1 to %0d)",
                                 b, x, e_serial[x], p, lat, lat + 1))
          end
        end
      end
    end
  endtask

  task automatic run_miss_units(input int c);
    for (int b = 0; b < NB; b++) begin
      bit answered;
      answered = 0;
      for (int m = 0; m < NM; m++) begin
        case (ms_st[b][m])
          MS_PORT:
          if (c >= ms_t[b][m]) begin
            ms_st[b][m] = MS_MEM;
            ms_t[b][m] = c + urand(lat_min, lat_max);
          end
          MS_MEM:
          if (c >= ms_t[b][m]) begin
            ms_st[b][m] = MS_LINE;
            wake_q[b].push_back(ms_part[b][m]);
          end
          MS_FILL:
          if (c >= ms_t[b][m]) begin
            ms_st[b][m] = MS_ANSWER;
            rel_m[b].push_back(m);
          end
          MS_ANSWER:
          if (!answered) begin
            answered = 1;
            if (ms_tgt[b][m].size() > 0) begin
              done_t d;
              d.e = ms_tgt[b][m].pop_front();
              d.ser = e_serial[d.e];
              d.due = c + 1 + urand(0, done_delay);
              done_q.push_back(d);
            end else begin
              ms_st[b][m] = MS_FREEQ;
              free_q[b].push_back(m);
            end
          end
          default: ;
        endcase
      end
      for (int w = 0; w < NW; w++)
        if (wb_rel[b][w] > 0 && c >= wb_rel[b][w]) begin
          rel_w[b].push_back(w);
          wb_rel[b][w] = -1;
        end
    end
  endtask

  task automatic deliver_events(input int c);
    for (int b = 0; b < NB; b++) begin
      // Releases of waits, applied after the outcomes of the cycle
      s_release_mshr_valid[b] <= 1'b0;
      s_release_wbb_valid[b] <= 1'b0;
      if (rel_m[b].size() > 0) begin
        int m;
        m = rel_m[b].pop_front();
        s_release_mshr_valid[b] <= 1'b1;
        s_release_mshr[b*MSHR_W+:MSHR_W] <= MSHR_W'(m);
        for (int e = 0; e < NE; e++)
          if (e_valid[e] && e_bank[e] == b && e_st[e] == ST_WAIT_M && e_widx[e] == m) begin
            e_st[e] = ST_REL;
            e_rel_cyc[e] = c;
          end
      end
      if (rel_w[b].size() > 0) begin
        int w;
        w = rel_w[b].pop_front();
        s_release_wbb_valid[b] <= 1'b1;
        s_release_wbb[b*WBB_W+:WBB_W] <= WBB_W'(w);
        for (int e = 0; e < NE; e++)
          if (e_valid[e] && e_bank[e] == b && e_st[e] == ST_WAIT_W && e_widx[e] == w) begin
            e_st[e] = ST_REL;
            e_rel_cyc[e] = c;
          end
        wb_rel[b][w] = 0;
      end

      // MSHR frees
      s_free_valid[b] <= 1'b0;
      if (free_q[b].size() > 0) begin
        int m;
        m = free_q[b].pop_front();
        s_free_valid[b] <= 1'b1;
        s_free_partition[b*PART_W+:PART_W] <= PART_W'(ms_part[b][m]);
        s_free_mshr[b*MSHR_W+:MSHR_W] <= MSHR_W'(m);
        ms_st[b][m] = MS_FREE;
        held[b][ms_part[b][m]]--;
        nfree[b]++;
      end

      // Early wake
      s_wake_valid[b] <= 1'b0;
      if (wake_q[b].size() > 0) begin
        s_wake_valid[b] <= 1'b1;
        s_wake_partition[b*PART_W+:PART_W] <= PART_W'(wake_q[b].pop_front());
      end
    end

    // Completions, one per cycle, in the order ingress takes them
    s_done_valid <= 1'b0;
    foreach (done_q[i])
      if (done_q[i].due <= c) begin
        int x;
        x = done_q[i].e;
        if (e_valid[x] && e_serial[x] == done_q[i].ser) begin
          int lat;
          s_done_valid <= 1'b1;
          s_done_entry <= ENTRY_W'(x);
          e_valid[x] = 0;
          e_st[x] = ST_FREE;
          e_reuse[x] = c + 2;
          e_done_cyc[x] = c;
          stat_done++;
          lat = c - e_arr[x];
          if (lat > stat_req_latency_worst) stat_req_latency_worst = lat;
        end
        done_q.delete(i);
        break;
      end
  endtask

  task automatic deliver_levels(input int c);
    int cnt;
    for (int b = 0; b < NB; b++) begin
      for (int p = 0; p < NP; p++) begin
        cnt = 0;
        for (int m = 0; m < NM; m++) if (ms_st[b][m] == MS_PORT && ms_part[b][m] == p) cnt++;
        pw_prev[b][p] = pw_cur[b][p];
        pw_cur[b][p] = cnt >= 2;
        s_port_waiting[b*NP+p] <= cnt >= 2;
      end
      wbbf_prev2[b] = wbbf_prev[b];
      wbbf_prev[b] = wbbf_cur[b];
      wbbf_cur[b] = wbbf_state[b];
      s_wbb_free[b] <= wbbf_state[b];
      if (wbbf_state[b]) wbbf_state[b] = !chance(wbb_busy_pct);
      else wbbf_state[b] = chance(20);
    end
  endtask

  task automatic drive_config();
    for (int p = 0; p < NP; p++) begin
      cfg_latency_class[p] <= c_lat[p] != 0;
      cfg_weight[p*4+:4] <= 4'(c_w[p]);
      cfg_mshr_min[p*COUNT_W+:COUNT_W] <= COUNT_W'(c_min[p]);
      cfg_mshr_max[p*COUNT_W+:COUNT_W] <= COUNT_W'(c_max[p]);
      h_min[0][p] = c_min[p];
      h_max[0][p] = c_max[p];
    end
  endtask

  // Random rewrite of one partition's quota, class or weight
  task automatic rewrite_config();
    int p;
    int sum;
    p = urand(0, (active_parts < NP ? active_parts : NP) - 1);
    case (urand(0, 3))
      0: begin
        sum = 0;
        for (int q = 0; q < NP; q++) if (q != p) sum += c_min[q];
        // Keep one MSHR unreserved, or a partition without a minimum never gets a grant
        c_min[p] = urand(0, NM - 1 - sum < c_max[p] ? NM - 1 - sum : c_max[p]);
      end
      1: begin
        c_max[p] = urand(1, NM);
        if (c_min[p] > c_max[p]) c_min[p] = c_max[p];
      end
      2: c_lat[p] = chance(50);
      default: c_w[p] = urand(1, 15);
    endcase
    stat_cfg_writes++;
    last_cfg_cyc = cyc + 1;
  endtask

  // ===========================================================================
  // Request driver
  // ===========================================================================
  typedef struct {
    int part;
    bit write;
    int id;
    int bank;
    int set;
    int tag;
    int force_n;
    int kinds[4];
    int wdelay;
    int entry;  // request table entry, or -1 for any free one
  } req_t;
  req_t script_q[$];
  int last_added = -1;
  int bank_only = -1;
  int part_outstanding[NP];

  function automatic int free_entry(input int c);
    int n;
    int pick;
    n = 0;
    for (int e = 0; e < NE; e++) if (!e_valid[e] && e_reuse[e] <= c) n++;
    if (n == 0) return -1;
    pick = urand(0, n - 1);
    for (int e = 0; e < NE; e++)
      if (!e_valid[e] && e_reuse[e] <= c) begin
        if (pick == 0) return e;
        pick--;
      end
    return -1;
  endfunction

  // Bound conditions known at a handshake in cycle c - 1 (request, or the W
  // beat of a write)
  task automatic bound_at_handshake(input int c, input int x);
    int b;
    longint k;
    b = e_bank[x];
    if (!(init_lvl && hg(b, e_part[x]) < c_min[e_part[x]] && pool_of(b, 0) >= 0 && ps_released(x) &&
          li_released(x) && last_urg_take[b] < c - 2))
      e_bnd[x] = 0;
    k = longint'(b) * SETS_PER_BANK + e_set[x];
    if (urg_lookup_take.exists(k) && urg_lookup_take[k] >= c - 1 - 24) e_bnd[x] = 0;
    // Every older urgent request of the bank taken two cycles before
    for (int q = 0; q < NE; q++)
      if (q != x && e_valid[q] && e_bank[q] == b && e_serial[q] < e_serial[x] && is_lookup_state(q) &&
          urgent_bp(b, e_part[q]) && e_takes[q] == 0)
        e_bnd[x] = 0;
  endtask

  task automatic add_request(input int c, input int x, input req_t r);
    e_valid[x] = 1;
    e_serial[x] = serial_next++;
    e_arr[x] = c;
    e_write[x] = r.write;
    e_part[x] = r.part;
    e_id[x] = r.id;
    e_bank[x] = r.bank;
    e_set[x] = r.set;
    e_tag[x] = TAG_W'(r.tag);
    e_line[x] = line_of(r.bank, r.set, TAG_W'(r.tag));
    e_wdata[x] = 0;
    e_wdue[x] = r.write ? c + r.wdelay : 0;
    e_wcyc[x] = 0;
    e_eff[x] = 0;
    e_st[x] = ST_PEND;
    e_code[x] = r.write ? OP_WRITE : OP_READ;
    e_takes[x] = 0;
    e_pres[x] = -1;
    last_added = x;
    e_run_u[x] = 0;
    e_run_n[x] = 0;
    e_force_n[x] = r.force_n;
    for (int i = 0; i < 4; i++) e_force[x][i] = r.kinds[i];
    e_ps[x] = -1;
    e_li[x] = -1;
    begin
      longint ps_best;
      longint li_best;
      ps_best = 0;
      li_best = 0;
      for (int q = 0; q < NE; q++) begin
        if (q == x || !e_valid[q]) continue;
        if (e_part[q] == r.part && e_bank[q] == r.bank && e_set[q] == r.set && e_serial[q] > ps_best) begin
          ps_best = e_serial[q];
          e_ps[x] = q;
          e_ps_ser[x] = e_serial[q];
        end
        if (e_line[q] == e_line[x] && e_id[q] == r.id && e_write[q] == r.write && e_serial[q] > li_best) begin
          li_best = e_serial[q];
          e_li[x] = q;
          e_li_ser[x] = e_serial[q];
        end
      end
    end
    e_bnd[x] = check_bound;
    bound_at_handshake(c, x);
    e_bnd_a[x] = 0;
    if (e_serial[x] == trace_serial)
      $display("trace cycle %0d: serial %0d arrives in entry %0d part %0d bank %0d set %0d write %0d bnd %0d", c,
               e_serial[x], x, r.part, r.bank, r.set, r.write, e_bnd[x]);
    stat_requests++;
  endtask

  function automatic req_t random_request();
    req_t r;
    int np;
    np = active_parts < NP ? active_parts : NP;
    r.part = urand(0, np - 1);
    for (int tries = 0; tries < 4 && part_outstanding[r.part] >= part_cap; tries++) r.part = urand(0, np - 1);
    r.write = chance(write_pct);
    r.id = urand(0, num_ids - 1);
    r.bank = bank_only >= 0 ? bank_only % NB : urand(0, NB - 1);
    r.set = urand(0, (num_sets < SETS_PER_BANK ? num_sets : SETS_PER_BANK) - 1) *
        (SETS_PER_BANK / (num_sets < SETS_PER_BANK ? num_sets : SETS_PER_BANK));
    r.tag = urand(0, num_tags - 1);
    r.force_n = 0;
    for (int i = 0; i < 4; i++) r.kinds[i] = F_NAT;
    if (force_hit) begin
      r.force_n = 1;
      r.kinds[0] = F_HIT;
    end
    r.wdelay = urand(0, wdata_delay);
    r.entry = -1;
    return r;
  endfunction

  task automatic drive_requests(input int c);
    req_t r;
    int x;
    bit go;
    s_req_valid <= 1'b0;
    s_wdata_valid <= 1'b0;
    for (int p = 0; p < NP; p++) part_outstanding[p] = 0;
    for (int e = 0; e < NE; e++) if (e_valid[e]) part_outstanding[e_part[e]]++;
    go = 0;
    if (script_q.size() > 0) begin
      r = script_q[0];
      go = 1;
    end else if (driver_on && (chance(req_pct) || first_after_reset)) begin
      r = random_request();
      go = part_outstanding[r.part] < part_cap;
    end
    if (go) begin
      if (r.entry < 0) x = free_entry(c);
      else x = (!e_valid[r.entry] && e_reuse[r.entry] <= c) ? r.entry : -1;
      if (x >= 0) begin
        if (script_q.size() > 0) void'(script_q.pop_front());
        add_request(c, x, r);
        if (first_after_reset) stat_first_cycle_req++;
        s_req_valid <= 1'b1;
        s_req_entry <= ENTRY_W'(x);
        s_req_write <= r.write;
        s_req_partition <= PART_W'(r.part);
        s_req_id <= ID_W'(r.id);
        s_req_line <= e_line[x];
        s_req_bank <= BANK_W'(r.bank);
        s_req_set <= SET_W'(r.set);
        s_req_tag <= TAG_W'(r.tag);
      end
    end
    first_after_reset = 0;

    // W arrivals, one per cycle, never before the request
    for (int e = 0; e < NE; e++)
      if (e_valid[e] && e_write[e] && !e_wdata[e] && e_wdue[e] <= c) begin
        s_wdata_valid <= 1'b1;
        s_wdata_entry <= ENTRY_W'(e);
        e_wdata[e] = 1;
        e_wcyc[e] = c;
        if (c > e_arr[e] && e_takes[e] == 0) bound_at_handshake(c, e);
        break;
      end
  endtask

  // Bank input plan of the next cycle: blocked sets, export, fill and walker
  task automatic plan_banks(input int c);
    for (int b = 0; b < NB; b++) begin
      bit hold;
      bit urg_ready;
      int fm;
      // Retire ended windows
      for (int k = win_end[b].size() - 1; k >= 0; k--)
        if (win_end[b][k] < c) begin
          win_set[b].delete(k);
          win_take[b].delete(k);
          win_end[b].delete(k);
        end
      blk_n[b] <= win_set[b].size();
      exp_prev[b] = exp_cur[b];
      exp_cur[b].delete();
      for (int k = 0; k < 16; k++) blk_set[b][k] <= (k < win_set[b].size()) ? win_set[b][k] : -1;
      for (int k = 0; k < win_set[b].size(); k++)
        if (win_end[b][k] >= c + 1 && !in_list(exp_cur[b], win_set[b][k])) exp_cur[b].push_back(win_set[b][k]);
      if (exp_cur[b].size() > WIN) fail($sformatf("bank model exports %0d sets", exp_cur[b].size()));
      for (int k = 0; k < WIN; k++) begin
        s_window_valid[b*WIN+k] <= k < exp_cur[b].size();
        s_window_set[(b*WIN+k)*SET_W+:SET_W] <= (k < exp_cur[b].size()) ? SET_W'(exp_cur[b][k]) : '0;
      end

      // An urgent lookup waiting at the input goes ahead of fills and walker ops
      urg_ready = urg_wait[b] > 0 && !in_list(win_set[b], urg_wait_set[b]);
      hold = hold_until[b] >= c || !init_lvl;
      fm = -1;
      for (int m = 0; m < NM; m++)
        if (ms_st[b][m] == MS_LINE && fm < 0 && !in_list(win_set[b], ms_set[b][m]) &&
            !(urg_wait[b] > 0 && ms_set[b][m] == urg_wait_set[b]))
          fm = m;
      fill_take[b] = !hold && commit_until < c && fm >= 0 && !urg_ready && chance(fill_pct);
      fill_mshr[b] = fm;
      if (!walk_pend[b] && chance(walk_pct)) begin
        walk_pend[b] = 1;
        walk_set[b] = urand(0, (num_sets < SETS_PER_BANK ? num_sets : SETS_PER_BANK) - 1) *
            (SETS_PER_BANK / (num_sets < SETS_PER_BANK ? num_sets : SETS_PER_BANK));
      end
      walk_take[b] = walk_pend[b] && !hold && !fill_take[b] && commit_until < c && !urg_ready &&
          !in_list(win_set[b], walk_set[b]) && !(urg_wait[b] > 0 && walk_set[b] == urg_wait_set[b]) &&
          (c % 8 == 0 || !m_op_valid[b]);
      rdy_base[b] <= init_lvl && !hold && !fill_take[b] && !walk_take[b];
      rdy_stall[b] <= chance(stall_pct) || commit_until >= c;
    end
    for (int e = 0; e < NE; e++) urg_lookup[e] <= urg_lookup_n[e];
  endtask

  // ===========================================================================
  // Main process
  // ===========================================================================
  bit rst_seen_low = 0;
  int rst_low_cycles = 0;
  int rst_cmd = 4;

  always @(posedge clk) begin
    bit rst_next;
    rst_next = rst_cmd == 0;
    if (rst_cmd > 0) rst_cmd--;
    rst_n <= rst_next;
    if (!rst_n) begin
      // Outputs idle from the first edge of a reset
      if (rst_low_cycles > 0) begin
        `CHECK(m_op_valid == '0 && m_wdb_rd_en == 1'b0, ("cycle %0d: dispatch output active during reset", cyc))
      end
      rst_low_cycles++;
      rst_seen_low = 1;
      model_reset();
      s_req_valid <= 1'b0;
      s_wdata_valid <= 1'b0;
      s_done_valid <= 1'b0;
      s_out_valid <= '0;
      s_free_valid <= '0;
      s_wake_valid <= '0;
      s_release_mshr_valid <= '0;
      s_release_wbb_valid <= '0;
      s_window_valid <= '0;
      s_port_waiting <= '0;
      s_wbb_free <= '0;
      cfg_init_done <= 1'b0;
      drive_config();
      // A request in the first cycle after the reset
      if (rst_next && driver_on) begin
        first_after_reset = 1;
        drive_requests(cyc + 1);
      end
      cyc++;
    end else if (rst_seen_low) begin
      int c;
      if (rst_low_cycles > 0) begin
        `CHECK(!$isunknown(m_op_valid) && m_op_valid == '0 && m_wdb_rd_en == 1'b0,
               ("cycle %0d: dispatch output active in the first cycle after reset", cyc))
      end else begin
        `CHECK(!$isunknown(m_op_valid) && !$isunknown(m_wdb_rd_en), ("cycle %0d: unknown valid", cyc))
      end
      rst_low_cycles = 0;

      // Urgency at the start of the cycle
      for (int b = 0; b < NB; b++) for (int p = 0; p < NP; p++) urg_pre_cur[b][p] = urgent_bp(b, p);

      // Checks and takes of this cycle
      check_presentations();
      begin
        bit expect_rd;
        expect_rd = last_write_take_cyc == cyc - 1;
        `CHECK(m_wdb_rd_en == expect_rd && (!expect_rd || int'(m_wdb_rd_entry) == last_write_take_entry),
               ("cycle %0d: write data read %0d entry %0d, expected %0d entry %0d", cyc, m_wdb_rd_en,
                m_wdb_rd_entry, expect_rd, last_write_take_entry))
      end
      for (int b = 0; b < NB; b++) begin
        bit urg_present;
        int x;
        x = int'(m_op_entry[b*ENTRY_W+:ENTRY_W]);
        urg_present = m_op_valid[b] && is_lookup_code(int'(m_op_code[b*OP_W+:OP_W])) &&
            urgent_bp(b, int'(m_op_partition[b*PART_W+:PART_W]));
        if (m_op_valid[b] && m_op_ready[b]) take_op(b);
        take_fill_and_walk(b);
        if (urg_present && !m_op_ready[b]) begin
          urg_wait[b]++;
          urg_wait_set[b] = int'(m_op_set[b*SET_W+:SET_W]);
        end else urg_wait[b] = 0;
      end
      update_runs();
      for (int b = 0; b < NB; b++) for (int p = 0; p < NP; p++) urg_pre_prev[b][p] = urg_pre_cur[b][p];

      // Deliveries of the next cycle
      c = cyc + 1;
      for (int p = 0; p < NP; p++) begin
        q_lat[p] = p_lat[p];
        p_lat[p] = c_lat[p];
        for (int age = CFG_AGES - 1; age > 0; age--) begin
          h_min[age][p] = h_min[age-1][p];
          h_max[age][p] = h_max[age-1][p];
        end
      end
      if (cfg_period > 0 && c % cfg_period == 0 && driver_on) rewrite_config();
      drive_config();
      init_prev = init_lvl;
      if (init_left > 0) init_left--;
      init_lvl = init_left == 0;
      cfg_init_done <= init_lvl;
      if (commit_pct > 0 && chance(commit_pct) && commit_until < c) commit_until = c + urand(1, 4);
      deliver_levels(c);
      deliver_outcomes(c);
      run_miss_units(c);
      deliver_events(c);
      drive_requests(c);
      plan_banks(c);

      // Per-request progress
      if (c % 64 == 0)
        for (int e = 0; e < NE; e++)
          if (e_valid[e] && c - e_arr[e] > request_watchdog)
            $fatal(1, "request watchdog: entry %0d (serial %0d, partition %0d, bank %0d, state %0d, code %0d) has no response after %0d cycles; model: dispatchable %0d for %0d cycles, grant possible %0d, held %0d granted %0d min %0d max %0d free MSHRs %0d pool %0d waiting %0d",
                   e, e_serial[e], e_part[e], e_bank[e], e_st[e], e_code[e], c - e_arr[e], dispatchable(e), e_run_n[e],
                   grant_ok(e_bank[e], e_part[e], 0, pw_cur[e_bank[e]][e_part[e]]), held[e_bank[e]][e_part[e]],
                   gout[e_bank[e]][e_part[e]], c_min[e_part[e]], c_max[e_part[e]], nfree[e_bank[e]],
                   pool_of(e_bank[e], 0), pw_cur[e_bank[e]][e_part[e]]);
      cyc++;
    end
  end

  // ===========================================================================
  // Directed sequences
  // ===========================================================================
  function automatic req_t mk(input int part, input bit write, input int id, input int bank, input int set,
                              input int tag);
    req_t r;
    r.part = part;
    r.write = write;
    r.id = id;
    r.bank = bank % NB;
    r.set = set % SETS_PER_BANK;
    r.tag = tag;
    r.force_n = 0;
    for (int i = 0; i < 4; i++) r.kinds[i] = F_NAT;
    r.wdelay = 0;
    r.entry = -1;
    return r;
  endfunction

  function automatic int entry_of_serial(input longint ser);
    for (int e = 0; e < NE; e++) if (e_valid[e] && e_serial[e] == ser) return e;
    return -1;
  endfunction

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle(input int limit);
    int n;
    n = 0;
    while (n < limit) begin
      bit busy;
      busy = script_q.size() > 0;
      for (int e = 0; e < NE; e++) if (e_valid[e]) busy = 1;
      for (int b = 0; b < NB; b++) for (int m = 0; m < NM; m++) if (ms_st[b][m] != MS_FREE) busy = 1;
      if (!busy) return;
      @(posedge clk);
      n++;
    end
    fail($sformatf("traffic did not drain within %0d cycles", limit));
  endtask

  // Cap of one: R0 allocates, R1 and R2 retry, R0 frees, R1 hits, R2 must go
  task automatic seq_dr3();
    req_t r;
    c_max[3] = 1;
    c_min[3] = 0;
    wait_cycles(2);
    r = mk(3, 0, 1, 0, 16, 100);
    r.force_n = 1;
    r.kinds[0] = F_MISS;
    script_q.push_back(r);
    wait_cycles(12);
    r = mk(3, 0, 2, 0, 32, 101);
    r.force_n = 2;
    r.kinds[0] = F_MISS;
    r.kinds[1] = F_HIT;
    script_q.push_back(r);
    r = mk(3, 0, 3, 0, 48, 102);
    r.force_n = 2;
    r.kinds[0] = F_MISS;
    r.kinds[1] = F_MISS;
    script_q.push_back(r);
    wait_idle(3000);
    `CHECK(stat_outcomes[OUT_RETRY] >= 2, ("retry sequence produced %0d retries", stat_outcomes[OUT_RETRY]))
    c_max[3] = NM;
  endtask

  // A partition retried on an empty pool is woken by another partition's free
  task automatic seq_pool_wake();
    req_t r;
    int other;
    other = 2;
    c_min[1] = NM;
    c_max[1] = NM;
    c_min[other] = 0;
    wait_cycles(2);
    for (int i = 0; i < NM; i++) begin
      r = mk(1, 0, 1, 0, 64 + i * 4, 200 + i);
      r.force_n = 1;
      r.kinds[0] = F_MISS;
      script_q.push_back(r);
    end
    wait_cycles(NM + 4);
    c_min[1] = NM - 2;
    for (int i = 0; i < 3; i++) begin
      r = mk(other, 0, 2, 0, 200 + i * 4, 300 + i);
      r.force_n = 2;
      r.kinds[0] = F_MISS;
      r.kinds[1] = F_MISS;
      script_q.push_back(r);
    end
    wait_idle(4000);
    c_min[1] = 0;
  endtask

  // Every minimum 0 and partition 4 streaming misses that hold every MSHR
  // of bank 0. A miss of partition 5, retried on the empty pool, must enter
  // an MSHR before partition 4 has had turn_limit more allocations there.
  int turn_limit = 32;

  // Stream misses to distinct lines, four beyond the MSHRs of the bank
  task automatic stream_top_up(input int part, inout int tag);
    int outstanding;
    req_t r;
    outstanding = script_q.size();
    for (int e = 0; e < NE; e++) if (e_valid[e] && e_part[e] == part) outstanding++;
    if (outstanding < NM + 4) begin
      r = mk(part, 0, 1, 0, 2 * (tag % 256), tag);
      tag++;
      r.force_n = 4;
      for (int k = 0; k < 4; k++) r.kinds[k] = F_MISS;
      script_q.push_back(r);
    end
  endtask

  task automatic seq_pool_turn();
    int stream;
    int other;
    int tag;
    int stream_allocs;
    int x;
    int retry_cyc;
    int alloc_cyc;
    int n;
    longint ser;
    req_t r;
    stream = 4;
    other = 5;

    // Fixed memory latency and no random holds at the bank input, so that
    // the frees keep the spacing of the stream's allocations
    quiet_banks();
    lat_min = 120;
    lat_max = 120;
    for (int p = 0; p < NP; p++) begin
      c_min[p] = 0;
      c_max[p] = NM;
      c_lat[p] = 0;
    end
    wait_cycles(4);

    // One stream miss every eight cycles until the bank is full, then four
    // more waiting at all times
    tag = 6000;
    for (int i = 0; i < NM + 4; i++) begin
      r = mk(stream, 0, 1, 0, 2 * (tag % 256), tag);
      tag++;
      r.force_n = 4;
      for (int k = 0; k < 4; k++) r.kinds[k] = F_MISS;
      script_q.push_back(r);
      wait_cycles(8);
    end
    n = 0;
    while (held[0][stream] < NM && n++ < 200) begin
      stream_top_up(stream, tag);
      @(posedge clk);
    end
    `CHECK(held[0][stream] == NM, ("partition %0d holds %0d of %0d MSHRs", stream, held[0][stream], NM))

    ser = serial_next;
    r = mk(other, 0, 2, 0, 1, 6900);
    r.force_n = 4;
    for (int k = 0; k < 4; k++) r.kinds[k] = F_MISS;
    script_q.push_back(r);
    x = -1;
    retry_cyc = -1;
    alloc_cyc = -1;
    stream_allocs = 0;
    n = 0;
    while (alloc_cyc < 0 && n++ < 6000) begin
      stream_top_up(stream, tag);
      @(posedge clk);
      #1;
      if (x < 0) x = entry_of_serial(ser);
      if (x >= 0 && retry_cyc < 0 && e_st[x] == ST_RETRY) retry_cyc = cyc;
      if (s_out_valid[0] && int'(s_out_code[0+:OUT_W]) == OUT_ALLOC) begin
        int y;
        y = int'(s_out_entry[0+:ENTRY_W]);
        if (y == x) alloc_cyc = cyc;
        else if (retry_cyc >= 0 && e_valid[y] && e_part[y] == stream) stream_allocs++;
      end
    end
    $display("pool turn: retried in cycle %0d, allocated in cycle %0d (%0d cycles), %0d allocations of partition %0d in between (limit %0d)",
             retry_cyc, alloc_cyc, alloc_cyc - retry_cyc, stream_allocs, stream, turn_limit);
    `CHECK(retry_cyc >= 0, ("miss of partition %0d was never retried", other))
    `CHECK(alloc_cyc >= 0 && stream_allocs <= turn_limit,
           ("miss of partition %0d retried in cycle %0d had no MSHR after %0d allocations of partition %0d (%0d cycles)",
            other, retry_cyc, stream_allocs, stream, cyc - retry_cyc))
    script_q.delete();
    wait_idle(20000);
  endtask

  // Quota rewrites while slots are held
  task automatic seq_quota_rewrite();
    req_t r;
    c_min[4] = 0;
    c_max[4] = NM;
    wait_cycles(2);
    for (int i = 0; i < NM; i++) begin
      r = mk(4, i % 2, 1 + i % 3, 0, 400 + i * 2, 500 + i);
      r.force_n = 1;
      r.kinds[0] = F_MISS;
      r.wdelay = 1;
      script_q.push_back(r);
    end
    wait_cycles(NM + 6);
    // Raise another partition's minimum while partition 4 holds every MSHR
    c_min[5] = 4;
    c_max[5] = 6;
    c_max[4] = 2;
    for (int i = 0; i < 8; i++) begin
      r = mk(5, 0, 4, 0, 600 + i * 2, 700 + i);
      r.force_n = 2;
      r.kinds[0] = F_MISS;
      r.kinds[1] = F_MISS;
      script_q.push_back(r);
      r = mk(4, 0, 5, 0, 800 + i * 2, 900 + i);
      r.force_n = 2;
      r.kinds[0] = F_MISS;
      r.kinds[1] = F_MISS;
      script_q.push_back(r);
    end
    wait_idle(6000);
    c_min[5] = 0;
    c_max[4] = NM;
    c_max[5] = NM;
  endtask

  // Chains: one partition and set, one line and ID, with an error answer
  task automatic seq_chains();
    req_t r;
    int save_err;
    save_err = err_pct;
    err_pct = 100;
    wait_cycles(2);
    for (int i = 0; i < 6; i++) begin
      r = mk(6, i % 3 == 2, 7, 1, 80, 1000 + (i % 2));
      r.force_n = 1;
      r.kinds[0] = (i % 2) ? F_HIT : F_MISS;
      r.wdelay = i;
      script_q.push_back(r);
    end
    for (int i = 0; i < 4; i++) begin
      r = mk(7, i >= 2, 9, 1, 96, 1100);
      r.force_n = 1;
      r.kinds[0] = F_MISS;
      script_q.push_back(r);
    end
    wait_idle(4000);
    err_pct = save_err;
  endtask

  // Unloaded request: presented two cycles after it reaches admission
  task automatic seq_latency();
    req_t r;
    for (int i = 0; i < 8; i++) begin
      int x;
      longint s;
      wait_idle(2000);
      wait_cycles(8);
      s = serial_next;
      r = mk(i % 4, 0, 3, i, 8 * i, 1200 + i);
      r.force_n = 1;
      r.kinds[0] = F_HIT;
      script_q.push_back(r);
      while (serial_next == s) @(posedge clk);
      x = last_added;
      wait_idle(2000);
      stat_pres_lat_samples++;
      if (e_pres[x] - e_arr[x] > stat_pres_lat_worst) stat_pres_lat_worst = e_pres[x] - e_arr[x];
      `CHECK(e_pres[x] > e_arr[x] && e_pres[x] <= e_arr[x] + 2, ("unloaded read of entry %0d reached admission in cycle %0d and was presented in cycle %0d",
                                         x, e_arr[x], e_pres[x]))
    end
  endtask

  // Weighted round-robin: four non-urgent partitions backlogged on bank 0
  task automatic seq_wrr();
    int total;
    real share;
    real expect_share;
    int wsum;
    int weights[4];
    weights[0] = 1;
    weights[1] = 2;
    weights[2] = 3;
    weights[3] = 6;
    wsum = 12;
    for (int p = 0; p < 4; p++) begin
      c_w[p] = weights[p];
      c_lat[p] = 0;
      c_min[p] = 0;
    end
    active_parts = 4;
    hit_pct = 100;
    num_sets = SETS_PER_BANK;
    num_tags = 1000;
    stall_pct = 50;
    walk_pct = 0;
    bank_only = 0;
    force_hit = 1;
    wbb_wait_pct = 0;
    part_cap = NE / 4;
    req_pct = 100;
    driver_on = 1;
    wait_cycles(300);
    wrr_measure_from = cyc;
    for (int p = 0; p < 4; p++) stat_nonurg_takes[0][p] = 0;
    wait_cycles(run_cycles);
    driver_on = 0;
    total = 0;
    for (int p = 0; p < 4; p++) total += stat_nonurg_takes[0][p];
    for (int p = 0; p < 4; p++) begin
      share = total > 0 ? real'(stat_nonurg_takes[0][p]) / real'(total) : 0.0;
      expect_share = real'(weights[p]) / real'(wsum);
      $display("wrr: partition %0d weight %0d takes %0d share %0.3f expected %0.3f", p, weights[p],
               stat_nonurg_takes[0][p], share, expect_share);
      `CHECK(share > expect_share * 0.85 && share < expect_share * 1.15,
             ("partition %0d weight %0d got share %0.3f, expected %0.3f", p, weights[p], share, expect_share))
    end
  endtask

  // ===========================================================================
  // Directed sequences of the pick and pool waits
  // ===========================================================================
  // No bound is specified for the wait of seq_pool_retry_starve, so it
  // allows 64 competing takes, more than four times the longest turn of the
  // round-robin (15 takes). seq_window_lone keeps that limit on the lookups of
  // the streamed set and checks the bound of the set reservation as well.
  localparam int WAIT_BOUND_TAKES = 64;

  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  function automatic int op_entry_at(input int b);
    return int'(m_op_entry[b*ENTRY_W+:ENTRY_W]);
  endfunction

  function automatic int out_entry_at(input int b);
    return int'(s_out_entry[b*ENTRY_W+:ENTRY_W]);
  endfunction

  function automatic bit alloc_at(input int b);
    return s_out_valid[b] && int'(s_out_code[b*OUT_W+:OUT_W]) == OUT_ALLOC;
  endfunction

  function automatic int outstanding_of(input int part);
    int n;
    n = 0;
    for (int e = 0; e < NE; e++) if (e_valid[e] && e_part[e] == part) n++;
    foreach (script_q[i]) if (script_q[i].part == part) n++;
    return n;
  endfunction

  // Free entry of the group of 16 that holds entry near, below or above it
  function automatic int group_entry(input int near, input bit below);
    int first;
    first = (near / PICK_GROUP) * PICK_GROUP;
    if (below) begin
      for (int e = near - 1; e >= first; e--) if (!e_valid[e] && e_reuse[e] <= cyc) return e;
    end else begin
      for (int e = near + 1; e < first + PICK_GROUP; e++) if (!e_valid[e] && e_reuse[e] <= cyc) return e;
    end
    return -1;
  endfunction

  function automatic string relative(input int value, input int base);
    return value - base < 0 ? $sformatf("F-%0d", base - value) : $sformatf("F+%0d", value - base);
  endfunction

  function automatic req_t miss_of(input int part, input int id, input int bank, input int set, input int tag);
    req_t r;
    r = mk(part, 0, id, bank, set, tag);
    r.force_n = 4;
    for (int i = 0; i < 4; i++) r.kinds[i] = F_MISS;
    return r;
  endfunction

  // Bank input and miss units without random holds, so that every step of
  // these sequences falls in a known cycle
  task automatic quiet_banks();
    hold_pct = 0;
    stall_pct = 0;
    walk_pct = 0;
    wbb_wait_pct = 0;
    err_pct = 0;
    fill_pct = 100;
    port_max = 1;
    done_delay = 0;
  endtask

  task automatic wait_serial(input longint ser, input int limit);
    for (int n = 0; n < limit && entry_of_serial(ser) < 0; n++) next_cycle();
  endtask

  // Partition p at a cap of two: its oldest request R, retried and woken, must
  // take the MSHR that frees in cycle F ahead of a younger ready miss Y of its
  // group, picked in F + 1 and allocating in F + 6
  task automatic seq_woken_oldest();
    localparam int P = 5;
    localparam int B = 0;
    int rounds;
    int built;
    int worst;
    rounds = 16;
    void'($value$plusargs("rounds=%d", rounds));
    quiet_banks();
    c_min[P] = 0;
    c_max[P] = 2;
    c_lat[P] = 0;
    wait_cycles(4);
    built = 0;
    worst = 0;

    for (int round = 0; round < rounds; round++) begin
      int offset;
      bit below;
      int set;
      int r_entry;
      int y_entry;
      longint r_serial;
      longint y_serial;
      int wake_cyc;
      int free_cyc;
      int first_alloc;
      int r_alloc;
      int r_pres;
      int r_retry;
      int n;
      // The free follows the wake by five cycles, so Y reaches admission in
      // F - 1, F, F or F + 1
      offset = 3 + (round % 4 + 1) / 2;
      below = (round / 4) % 2;
      set = 16 + 8 * round;

      // Cap filled by two misses. The miss-unit model reads the latency as an
      // MSHR leaves the port wait, so the second miss frees long after the
      // first and its fill stays clear of R's take.
      lat_min = 40;
      lat_max = 40;
      script_q.push_back(miss_of(P, 1, B, set, 3000 + round));
      while (held[B][P] < 1) next_cycle();
      next_cycle();
      next_cycle();
      lat_min = 400;
      lat_max = 400;
      script_q.push_back(miss_of(P, 2, B, set + 1, 3100 + round));
      while (held[B][P] < 2) next_cycle();
      lat_min = 40;
      lat_max = 40;

      // R retried at the cap
      r_serial = serial_next;
      script_q.push_back(miss_of(P, 3, B, set + 2, 3200 + round));
      wait_serial(r_serial, 100);
      r_entry = entry_of_serial(r_serial);
      n = 0;
      while (r_entry >= 0 && e_st[r_entry] != ST_RETRY && n++ < 100) next_cycle();
      if (r_entry < 0 || e_st[r_entry] != ST_RETRY) begin
        fail($sformatf("woken oldest round %0d: R (serial %0d) was not retried at the cap", round, r_serial));
        wait_idle(3000);
        continue;
      end
      r_retry = cyc;

      // Y joins R's group a set time after the wake, while the first free of
      // P, the first allocation of P after it and R's own steps are traced
      wake_cyc = -1;
      n = 0;
      while (wake_cyc < 0 && n++ < 1000) begin
        next_cycle();
        if (s_wake_valid[B] && int'(s_wake_partition[B*PART_W+:PART_W]) == P) wake_cyc = cyc;
      end
      y_serial = 0;
      y_entry = -1;
      free_cyc = -1;
      first_alloc = -1;
      r_alloc = -1;
      r_pres = -1;
      n = 0;
      while (r_alloc < 0 && n < 2000) begin
        if (n == offset) begin
          req_t y;
          y_entry = group_entry(r_entry, below);
          if (y_entry < 0) y_entry = group_entry(r_entry, !below);
          y = miss_of(P, 4, B, set + 3, 3300 + round);
          y.entry = y_entry;
          y_serial = serial_next;
          script_q.push_back(y);
        end
        n++;
        next_cycle();
        if (free_cyc < 0 && s_free_valid[B] && int'(s_free_partition[B*PART_W+:PART_W]) == P) free_cyc = cyc;
        if (free_cyc >= 0 && r_pres < 0 && m_op_valid[B] && op_entry_at(B) == r_entry) r_pres = cyc;
        if (alloc_at(B) && e_valid[out_entry_at(B)] && e_part[out_entry_at(B)] == P) begin
          if (first_alloc < 0) first_alloc = out_entry_at(B);
          if (out_entry_at(B) == r_entry) r_alloc = cyc;
        end
      end
      y_entry = entry_of_serial(y_serial);

      // The case is built when Y reached admission by cycle F, so that it
      // could be picked in F + 1, and was not taken before F + 2
      if (free_cyc >= 0 && y_entry >= 0 && e_arr[y_entry] <= free_cyc &&
          (e_takes[y_entry] == 0 || e_first_take[y_entry] >= free_cyc + 2))
        built++;
      $display("woken oldest round %0d: R entry %0d, Y entry %0d, R retried %0d, wake %0d, free F %0d, Y request %s, Y taken %s, R presented %s, R allocated %s, first allocation entry %0d",
               round, r_entry, y_entry, r_retry, wake_cyc, free_cyc,
               relative(y_entry >= 0 ? e_arr[y_entry] : 0, free_cyc),
               relative(y_entry >= 0 && e_takes[y_entry] > 0 ? e_first_take[y_entry] : 0, free_cyc),
               relative(r_pres, free_cyc), relative(r_alloc, free_cyc), first_alloc);
      `CHECK(free_cyc >= 0 && r_alloc >= 0, ("woken oldest round %0d: no free of partition %0d or no allocation of R", round, P))
      `CHECK(first_alloc == r_entry, ("woken oldest round %0d: entry %0d took the MSHR freed in cycle %0d, not R (entry %0d), which allocated %0d cycles after the free",
                                      round, first_alloc, free_cyc, r_entry, r_alloc - free_cyc))
      `CHECK(r_alloc >= 0 && r_alloc - free_cyc <= 6, ("woken oldest round %0d: R allocated %0d cycles after the free in cycle %0d, bound 6",
                                                      round, r_alloc - free_cyc, free_cyc))
      if (r_alloc - free_cyc > worst) worst = r_alloc - free_cyc;
      wait_idle(3000);
    end
    $display("woken oldest: %0d rounds, %0d with Y ready at the pick of F + 1, worst allocation F + %0d", rounds, built,
             worst);
    `CHECK(built >= rounds / 4, ("woken oldest: only %0d of %0d rounds had Y ready at the pick of F + 1", built, rounds))
    c_max[P] = NM;
  endtask

  // Every minimum 0 and partition Q holding every MSHR of the bank with a
  // stream of misses. R of partition P, retried on the empty pool, must
  // enter an MSHR before Q has had WAIT_BOUND_TAKES more allocations there.
  task automatic seq_pool_retry_starve();
    localparam int P = 2;
    localparam int Q = 3;
    localparam int B = 0;
    int tag;
    int set;
    int q_allocs;
    int r_entry;
    int r_retry;
    int r_alloc;
    int n;
    longint r_serial;
    quiet_banks();
    lat_min = 120;
    lat_max = 120;
    for (int p = 0; p < NP; p++) begin
      c_min[p] = 0;
      c_max[p] = NM;
    end
    c_lat[P] = 0;
    c_lat[Q] = 0;
    wait_cycles(4);
    tag = 4000;
    set = 0;

    // Q takes every MSHR, one every eight cycles. With a fixed memory latency
    // the frees keep that spacing, so no fill holds the bank input in cycle
    // F + 2, where the op of Q picked in F + 1 is taken.
    for (int i = 0; i < NM; i++) begin
      script_q.push_back(miss_of(Q, 5, B, 64 + 2 * (set++ % 64), tag++));
      wait_cycles(8);
    end
    n = 0;
    while (held[B][Q] < NM && n++ < 200) begin
      if (outstanding_of(Q) < NM + 4) script_q.push_back(miss_of(Q, 5, B, 64 + 2 * (set++ % 64), tag++));
      next_cycle();
    end
    `CHECK(held[B][Q] == NM, ("pool retry: partition %0d holds %0d MSHRs", Q, held[B][Q]))

    // R joins and is retried
    r_serial = serial_next;
    script_q.push_back(miss_of(P, 6, B, 8, 4900));
    r_entry = -1;
    r_retry = -1;
    r_alloc = -1;
    q_allocs = 0;
    n = 0;
    while (r_alloc < 0 && q_allocs < WAIT_BOUND_TAKES && n++ < 20000) begin
      if (outstanding_of(Q) < NM + 4) script_q.push_back(miss_of(Q, 5, B, 64 + 2 * (set++ % 64), tag++));
      next_cycle();
      if (r_entry < 0) r_entry = entry_of_serial(r_serial);
      if (r_entry >= 0 && r_retry < 0 && e_st[r_entry] == ST_RETRY) r_retry = cyc;
      if (alloc_at(B) && e_valid[out_entry_at(B)]) begin
        if (out_entry_at(B) == r_entry) r_alloc = cyc;
        else if (r_retry >= 0 && e_part[out_entry_at(B)] == Q) q_allocs++;
      end
    end
    $display("pool retry: R retried in cycle %0d, allocated in cycle %0d, %0d allocations of partition %0d in between",
             r_retry, r_alloc, q_allocs, Q);
    `CHECK(r_retry >= 0, ("pool retry: R (serial %0d) was never retried, the case was not built", r_serial))
    `CHECK(r_alloc >= 0, ("pool retry: R (serial %0d) retried in cycle %0d has no MSHR after %0d allocations of partition %0d in its bank (%0d cycles)",
                          r_serial, r_retry, q_allocs, Q, cyc - r_retry))
    script_q.delete();
    wait_idle(20000);
  endtask

  // One round of the weighted round-robin without partition p: the weights of
  // the partitions with weighted requests in the bank, 0 counting as 1
  function automatic int round_of(input int p, input bit active[NP]);
    int n;
    n = 0;
    for (int q = 0; q < NP; q++) if (q != p && active[q]) n += c_w[q] == 0 ? 1 : c_w[q];
    return n;
  endfunction

  // Case forms of seq_window_lone
  int lone_busy = 0;  // P keeps four hits of its own set S + 1 outstanding

  function automatic int part_set_count(input int part, input int s);
    int n;
    n = 0;
    for (int e = 0; e < NE; e++) if (e_valid[e] && e_part[e] == part && e_set[e] == s) n++;
    foreach (script_q[i]) if (script_q[i].part == part && script_q[i].set == s) n++;
    return n;
  endfunction

  // One cycle of the streams of seq_window_lone: Q keeps four hits to set s
  // outstanding, and the others partitions from Q + 2 fill the rest
  task automatic window_stream_cycle(input int q, input int b, input int s, input int others, ref int tag,
                                     ref int set);
    req_t r;
    bit found;
    found = 0;
    if (script_q.size() == 0) begin
      if (part_set_count(q, s) < 4) begin
        r = mk(q, 0, 7, b, s, tag++);
        found = 1;
      end else if (lone_busy && part_set_count(q + 1, s + 1) < 4) begin
        r = mk(q + 1, 0, 9, b, s + 1, tag++);
        found = 1;
      end
      if (!found && others > 0 && outstanding_of(q + 2 + set % others) < 16) begin
        r = mk(q + 2 + set % others, 0, 8, b, 64 + 2 * (set++ % 64), tag++);
        found = 1;
      end
    end
    if (found) begin
      r.force_n = 1;
      r.kinds[0] = F_HIT;
      script_q.push_back(r);
    end
    next_cycle();
  endtask

  // Partition Q streams hits to set S, and the others partitions from Q + 2
  // stream hits to other sets of the bank. A lone request R of P (Q + 1) to S
  // must be taken before Q has had WAIT_BOUND_TAKES more lookups of S taken,
  // and before the bank has taken two rounds of the weighted round-robin of
  // the other partitions plus 16 ops, counted while P has no older request
  // in the bank. The pointer reaches P only from Q, whose take has just put
  // S in the window, so R needs the set reservation. With +busy=1 P also
  // streams its own set, so its own takes skip R.
  task automatic seq_window_lone();
    localparam int Q = 3;
    localparam int P = Q + 1;
    localparam int B = 0;
    localparam int S = 24;
    int rounds;
    int others;
    int weight;
    int tag;
    int set;
    int starved;
    int worst_takes;
    int worst_cycles;
    rounds = 4;
    others = 1;
    weight = 8;
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("others=%d", others));
    void'($value$plusargs("weight=%d", weight));
    void'($value$plusargs("busy=%d", lone_busy));
    quiet_banks();
    for (int p = Q; p < Q + 2 + others && p < NP; p++) begin
      c_lat[p] = 0;
      c_min[p] = 0;
      c_w[p] = p < Q + 2 ? 1 : weight;
    end
    wait_cycles(4);
    tag = 5000;
    set = 0;
    starved = 0;
    worst_takes = 0;
    worst_cycles = 0;

    for (int round = 0; round < rounds; round++) begin
      req_t r;
      longint r_serial;
      int r_entry;
      int r_take;
      int q_takes;
      int other_takes;
      bit active[NP];
      int n;

      // Streams settle before R
      if (outstanding_of(Q) == 0) repeat (200) window_stream_cycle(Q, B, S, others, tag, set);

      r = mk(P, 0, 6, B, S, 5900 + round);
      r.force_n = 1;
      r.kinds[0] = F_HIT;
      r_serial = serial_next;
      script_q.push_back(r);
      r_entry = -1;
      r_take = -1;
      q_takes = 0;
      other_takes = 0;
      active = '{default: 0};
      n = 0;
      while (r_take < 0 && q_takes < WAIT_BOUND_TAKES && other_takes <= 2 * round_of(P, active) + 16 &&
             n++ < 20000) begin
        window_stream_cycle(Q, B, S, others, tag, set);
        if (r_entry < 0) r_entry = entry_of_serial(r_serial);
        if (r_entry >= 0)
          for (int e = 0; e < NE; e++)
            if (e_valid[e] && e_bank[e] == B && e_part[e] != P && !urgent_bp(B, e_part[e])) active[e_part[e]] = 1;
        if (m_op_valid[B] && m_op_ready[B] && r_entry >= 0) begin
          bit older;
          older = 0;
          for (int e = 0; e < NE; e++)
            if (e_valid[e] && e_part[e] == P && e_bank[e] == B && e_serial[e] < r_serial) older = 1;
          if (op_entry_at(B) == r_entry) r_take = cyc;
          else begin
            if (!m_op_urgent[B] && !older) other_takes++;
            if (int'(m_op_partition[B*PART_W+:PART_W]) == Q && int'(m_op_set[B*SET_W+:SET_W]) == S) q_takes++;
          end
        end
      end
      n = r_entry >= 0 ? (r_take >= 0 ? r_take : cyc) - e_arr[r_entry] : -1;
      $display("window lone round %0d: R requested in cycle %0d, taken in cycle %0d after %0d cycles, %0d lookups of partition %0d to set %0d and %0d weighted ops of other partitions taken meanwhile (bound %0d)",
               round, r_entry >= 0 ? e_arr[r_entry] : -1, r_take, n, q_takes, Q, S, other_takes,
               2 * round_of(P, active) + 16);
      `CHECK(r_take >= 0 && other_takes <= 2 * round_of(P, active) + 16,
             ("window lone round %0d: R (serial %0d, set %0d) not taken after %0d lookups of partition %0d to its set and %0d weighted ops of other partitions, bound %0d (%0d cycles)",
              round, r_serial, S, q_takes, Q, other_takes, 2 * round_of(P, active) + 16, n))
      if (q_takes > worst_takes) worst_takes = q_takes;
      if (n > worst_cycles) worst_cycles = n;

      // R is taken once the streams stop
      if (r_take < 0) begin
        starved++;
        script_q.delete();
        wait_idle(20000);
      end
    end
    $display("window lone: %0d rounds, %0d starved, worst %0d lookups of set %0d taken while R waited, worst wait %0d cycles",
             rounds, starved, worst_takes, S, worst_cycles);
    script_q.delete();
    wait_idle(20000);
    for (int p = Q; p < Q + 2 + others && p < NP; p++) c_w[p] = 1 + (p % 4);
  endtask

  // Streams of seq_window_urgent, one request a cycle in turn: A keeps six
  // hits of set SA outstanding, H twelve hits of other sets and the
  // latency-class partition L four hits of set SU. With +alone=1 only L
  // streams.
  int urgent_alone = 0;

  task automatic window_urgent_cycle(input int a, input int h, input int l, input int b, input int sa,
                                     input int su, inout int turn, ref int tag, ref int set);
    req_t r;
    bit found;
    found = 0;
    if (script_q.size() == 0) begin
      for (int k = 0; k < 3 && !found; k++) begin
        case ((turn + k) % 3)
          0: if (!urgent_alone && part_set_count(a, sa) < 6) begin
            r = mk(a, 0, 16, b, sa, tag++);
            found = 1;
          end
          1: if (!urgent_alone && outstanding_of(h) < 12) begin
            r = mk(h, 0, 48, b, sa + 1 + set++ % 8, tag++);
            found = 1;
          end
          default: if (part_set_count(l, su) < 4) begin
            r = mk(l, 0, 80, b, su, tag++);
            found = 1;
          end
        endcase
      end
      turn++;
    end
    if (found) begin
      r.force_n = 1;
      r.kinds[0] = F_HIT;
      script_q.push_back(r);
    end
    next_cycle();
  endtask

  // The latency-class partition L keeps set SU busy while A keeps set SA
  // busy in the weighted class beside a heavy partition H. A lone read R of
  // partition 7 to SU and, +gap cycles later, a lone read B of partition 4
  // to SA must both be taken within WAIT_BOUND_CYCLES of their arrival.
  // With +lat=0 L streams in the weighted class instead.
  localparam int WAIT_BOUND_CYCLES = 100;

  task automatic seq_window_urgent();
    localparam int A = 3;
    localparam int PB = 4;
    localparam int H = 5;
    localparam int L = 6;
    localparam int PR = 7;
    localparam int BANK = 0;
    localparam int SA = 24;
    localparam int SU = SA + 9;
    int rounds;
    int gap;
    int lat;
    int turn;
    int tag;
    int set;
    int worst_r;
    int worst_b;
    rounds = 4;
    gap = 4;
    lat = 1;
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("gap=%d", gap));
    void'($value$plusargs("lat=%d", lat));
    void'($value$plusargs("alone=%d", urgent_alone));
    quiet_banks();
    for (int p = A; p <= PR; p++) begin
      c_lat[p] = 0;
      c_min[p] = 0;
      c_w[p] = 1;
    end
    c_w[H] = 8;
    c_lat[L] = lat;
    wait_cycles(4);
    turn = 0;
    tag = 7000;
    set = 0;
    worst_r = 0;
    worst_b = 0;

    for (int round = 0; round < rounds; round++) begin
      req_t r;
      longint serial[2];
      int entry[2];
      int arrival[2];
      int take[2];
      int n;

      repeat (200) window_urgent_cycle(A, H, L, BANK, SA, SU, turn, tag, set);

      for (int k = 0; k < 2; k++) begin
        entry[k] = -1;
        arrival[k] = -1;
        take[k] = -1;
        serial[k] = 0;
      end
      n = 0;
      while ((take[0] < 0 || take[1] < 0) && n < 6000) begin
        if (n == 0 || n == gap) begin
          int k;
          k = n == 0 ? 0 : 1;
          while (script_q.size() != 0) next_cycle();
          r = k == 0 ? mk(PR, 0, 120, BANK, SU, 7900 + round) : mk(PB, 0, 121, BANK, SA, 7950 + round);
          r.force_n = 1;
          r.kinds[0] = F_HIT;
          serial[k] = serial_next;
          script_q.push_back(r);
          next_cycle();
        end else begin
          window_urgent_cycle(A, H, L, BANK, SA, SU, turn, tag, set);
        end
        n++;
        for (int k = 0; k < 2; k++) begin
          if (serial[k] != 0 && entry[k] < 0) begin
            entry[k] = entry_of_serial(serial[k]);
            if (entry[k] >= 0) arrival[k] = e_arr[entry[k]];
          end
          if (entry[k] >= 0 && take[k] < 0 && m_op_valid[BANK] && m_op_ready[BANK] &&
              op_entry_at(BANK) == entry[k])
            take[k] = cyc;
        end
        if (take[0] >= 0 && arrival[1] >= 0 && take[1] < 0 && cyc - arrival[1] > WAIT_BOUND_CYCLES) break;
        if (take[1] >= 0 && arrival[0] >= 0 && take[0] < 0 && cyc - arrival[0] > WAIT_BOUND_CYCLES) break;
      end
      for (int k = 0; k < 2; k++) begin
        int wait_cycles_k;
        wait_cycles_k = arrival[k] < 0 ? -1 : (take[k] >= 0 ? take[k] : cyc) - arrival[k];
        $display("window urgent round %0d: %s of partition %0d requested in cycle %0d, taken in cycle %0d after %0d cycles (limit %0d)",
                 round, k == 0 ? "R" : "B", k == 0 ? PR : PB, arrival[k], take[k], wait_cycles_k, WAIT_BOUND_CYCLES);
        `CHECK(take[k] >= 0 && wait_cycles_k <= WAIT_BOUND_CYCLES,
               ("window urgent round %0d: %s (serial %0d) not taken within %0d cycles of its arrival (waited %0d)",
                round, k == 0 ? "R" : "B", serial[k], WAIT_BOUND_CYCLES, wait_cycles_k))
        if (k == 0 && wait_cycles_k > worst_r) worst_r = wait_cycles_k;
        if (k == 1 && wait_cycles_k > worst_b) worst_b = wait_cycles_k;
      end
      if (take[0] < 0 || take[1] < 0) begin
        script_q.delete();
        wait_idle(20000);
      end
    end
    $display("window urgent: %0d rounds, worst wait of R %0d cycles, of B %0d cycles", rounds, worst_r, worst_b);
    script_q.delete();
    wait_idle(20000);
    for (int p = A; p <= PR; p++) begin
      c_lat[p] = 0;
      c_w[p] = 1 + (p % 4);
    end
  endtask

  // ===========================================================================
  // Weighted write without the write slot
  // ===========================================================================
  // Bank 1 is held while an urgent write of partition 6 waits at its input,
  // so that write keeps the write slot. A weighted write W of partition 7 to
  // bank 0 cannot be loaded meanwhile. Reads of partitions 7 and 4 to bank 0
  // behind W must still be taken within SLOT_BOUND_CYCLES of their arrival,
  // and W must be taken within as many cycles of the end of the hold. With
  // +stream=1 bank 1 takes an op in one cycle of three and partition 6 keeps
  // urgent writes coming, and W must be taken within SLOT_BOUND_CYCLES of its
  // arrival.
  localparam int SLOT_BOUND_CYCLES = 100;
  localparam int SLOT_URGENT = 6;

  longint slot_serial[$];
  int slot_entry[$];
  int slot_arrival[$];
  int slot_take[$];
  bit slot_stream;
  int slot_tag;
  int slot_urgent_takes;

  // Arrival and take at bank 0 of every watched request, and the stream of
  // urgent writes to bank 1
  task automatic slot_cycle();
    if (slot_stream && script_q.size() == 0 && outstanding_of(SLOT_URGENT) < 12) begin
      req_t r;
      r = mk(SLOT_URGENT, 1, 96 + slot_tag % 8, 1, 3 + slot_tag % 8, slot_tag);
      slot_tag++;
      r.force_n = 1;
      r.kinds[0] = F_HIT;
      script_q.push_back(r);
    end

    // Bank 1 takes an op in one cycle of three, so its urgent writes wait at
    // the input and keep the write slot
    if (slot_stream && cyc % 3 != 0) hold_until[1] = cyc + 1;
    next_cycle();
    if (m_op_valid[1] && m_op_ready[1] && m_op_urgent[1] && int'(m_op_code[OP_W+:OP_W]) == OP_WRITE)
      slot_urgent_takes++;
    foreach (slot_serial[i]) begin
      if (slot_entry[i] < 0) begin
        slot_entry[i] = entry_of_serial(slot_serial[i]);
        if (slot_entry[i] >= 0) slot_arrival[i] = e_arr[slot_entry[i]];
      end
      if (slot_entry[i] >= 0 && slot_take[i] < 0 && m_op_valid[0] && m_op_ready[0] &&
          op_entry_at(0) == slot_entry[i])
        slot_take[i] = cyc;
    end
  endtask

  function automatic void slot_watch(input req_t r);
    slot_serial.push_back(serial_next + script_q.size());
    slot_entry.push_back(-1);
    slot_arrival.push_back(-1);
    slot_take.push_back(-1);
    script_q.push_back(r);
  endfunction

  task automatic seq_write_slot();
    localparam int PF = 4;
    localparam int PW = 7;
    localparam int SW = 40;
    int hold_cycles;
    int reads;
    int tag;
    int worst;
    int stream;
    int release_cycle;
    req_t r;

    hold_cycles = 1500;
    reads = 40;
    stream = 0;
    void'($value$plusargs("hold=%d", hold_cycles));
    void'($value$plusargs("reads=%d", reads));
    void'($value$plusargs("stream=%d", stream));
    quiet_banks();
    for (int p = PF; p <= PW; p++) begin
      c_lat[p] = 0;
      c_min[p] = 0;
      c_w[p] = 1;
    end
    c_lat[SLOT_URGENT] = 1;
    wait_cycles(4);
    tag = 8000;
    worst = 0;
    slot_stream = 0;
    slot_tag = 9000;
    slot_urgent_takes = 0;
    slot_serial.delete();
    slot_entry.delete();
    slot_arrival.delete();
    slot_take.delete();

    // Urgent writes at the input of bank 1, one held there or a stream
    if (stream != 0) begin
      slot_stream = 1;
      repeat (40) slot_cycle();
    end else begin
      hold_until[1] = cyc + hold_cycles;
      r = mk(SLOT_URGENT, 1, 96, 1, 3, tag++);
      r.force_n = 1;
      r.kinds[0] = F_HIT;
      script_q.push_back(r);
      repeat (20) next_cycle();
      `CHECK(m_op_valid[1] && m_op_urgent[1] && int'(m_op_code[OP_W+:OP_W]) == OP_WRITE,
             ("write slot: no urgent write waits at the input of bank 1 in cycle %0d", cyc))
    end

    // W first, then reads of its own partition and of another to bank 0
    r = mk(PW, 1, 112, 0, SW, tag++);
    r.force_n = 1;
    r.kinds[0] = F_HIT;
    slot_watch(r);
    for (int n = 0; n < reads; n++) begin
      r = mk((n % 2) != 0 ? PF : PW, 0, (n % 2) != 0 ? 64 : 113, 0, SW + 1 + n % 8, tag++);
      r.force_n = 1;
      r.kinds[0] = F_HIT;
      slot_watch(r);
      repeat (20) slot_cycle();
    end
    repeat (SLOT_BOUND_CYCLES) slot_cycle();
    if (stream != 0) begin
      `CHECK(slot_urgent_takes >= reads * 4, ("write slot: only %0d urgent writes of bank 1 taken in %0d cycles",
                                              slot_urgent_takes, reads * 20 + SLOT_BOUND_CYCLES))
      `CHECK(slot_arrival[0] >= 0 && slot_take[0] >= 0 && slot_take[0] - slot_arrival[0] <= SLOT_BOUND_CYCLES,
             ("write slot: W not taken within %0d cycles of its arrival while urgent writes of bank 1 kept coming",
              SLOT_BOUND_CYCLES))
    end else begin
      `CHECK(hold_until[1] > cyc, ("write slot: the hold of bank 1 ended before the reads were judged"))
      `CHECK(slot_entry[0] >= 0 && slot_take[0] < 0,
             ("write slot: W (entry %0d) taken in cycle %0d while the urgent write of bank 1 kept the slot",
              slot_entry[0], slot_take[0]))
    end
    for (int i = 1; i < slot_serial.size(); i++) begin
      int wait_time;
      wait_time = (slot_take[i] >= 0 ? slot_take[i] : cyc) - slot_arrival[i];
      if (wait_time > worst) worst = wait_time;
      `CHECK(slot_arrival[i] >= 0 && slot_take[i] >= 0 && wait_time <= SLOT_BOUND_CYCLES,
             ("write slot: read %0d (serial %0d) of bank 0 not taken within %0d cycles while W waits (waited %0d)",
              i, slot_serial[i], SLOT_BOUND_CYCLES, wait_time))
    end

    // W once bank 1 is released
    slot_stream = 0;
    if (stream != 0) begin
      $display("write slot: %0d reads of bank 0, worst wait %0d cycles (limit %0d), W taken in cycle %0d after its arrival in cycle %0d, %0d urgent writes of bank 1 taken",
               reads, worst, SLOT_BOUND_CYCLES, slot_take[0], slot_arrival[0], slot_urgent_takes);
    end else begin
      hold_until[1] = cyc;
      release_cycle = cyc;
      for (int n = 0; n < 6000 && slot_take[0] < 0; n++) slot_cycle();
      `CHECK(slot_take[0] >= 0 && slot_take[0] - release_cycle <= SLOT_BOUND_CYCLES,
             ("write slot: W not taken within %0d cycles of the end of the hold", SLOT_BOUND_CYCLES))
      $display("write slot: %0d reads of bank 0 taken while W waited, worst wait %0d cycles (limit %0d), W taken %0d cycles after the hold",
               reads, worst, SLOT_BOUND_CYCLES, slot_take[0] - release_cycle);
    end
    script_q.delete();
    wait_idle(20000);
    for (int p = PF; p <= PW; p++) begin
      c_lat[p] = 0;
      c_w[p] = 1 + (p % 4);
    end
  endtask

  // ===========================================================================
  // Test control
  // ===========================================================================
  task automatic do_reset(input int cycles);
    rst_cmd = cycles;
    repeat (cycles + 2) @(posedge clk);
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("req_watchdog=%d", request_watchdog));
    void'($value$plusargs("req_pct=%d", req_pct));
    void'($value$plusargs("write_pct=%d", write_pct));
    void'($value$plusargs("parts=%d", active_parts));
    void'($value$plusargs("lat_parts=%d", latency_parts));
    void'($value$plusargs("sets=%d", num_sets));
    void'($value$plusargs("tags=%d", num_tags));
    void'($value$plusargs("ids=%d", num_ids));
    void'($value$plusargs("part_cap=%d", part_cap));
    void'($value$plusargs("hit_pct=%d", hit_pct));
    void'($value$plusargs("wbb_wait_pct=%d", wbb_wait_pct));
    void'($value$plusargs("wbb_busy_pct=%d", wbb_busy_pct));
    void'($value$plusargs("stall_pct=%d", stall_pct));
    void'($value$plusargs("fill_pct=%d", fill_pct));
    void'($value$plusargs("walk_pct=%d", walk_pct));
    void'($value$plusargs("hold_pct=%d", hold_pct));
    void'($value$plusargs("commit_pct=%d", commit_pct));
    void'($value$plusargs("port_max=%d", port_max));
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("err_pct=%d", err_pct));
    void'($value$plusargs("done_delay=%d", done_delay));
    void'($value$plusargs("cfg_period=%d", cfg_period));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("pick_slack=%d", pick_slack));
    void'($value$plusargs("check_bound=%d", check_bound));
    void'($value$plusargs("min_start=%d", min_start));
    void'($value$plusargs("bank=%d", bank_only));
    void'($value$plusargs("force_hit=%d", force_hit));
    void'($value$plusargs("trace=%d", trace_serial));
    void'($value$plusargs("order_check=%d", order_check));
    void'($value$plusargs("turn_limit=%d", turn_limit));

    // Reset values of the configuration registers
    for (int p = 0; p < NP; p++) begin
      c_lat[p] = (p < latency_parts) ? 1 : 0;
      c_w[p] = 1 + (p % 4);
      c_min[p] = 0;
      c_max[p] = NM;
    end
    if (min_start > 0 && NP > 2) begin
      c_min[1] = min_start;
      c_min[2] = min_start;
    end
    for (int p = 0; p < NP; p++) begin
      p_lat[p] = c_lat[p];
      q_lat[p] = c_lat[p];
      for (int age = 0; age < CFG_AGES; age++) begin
        h_min[age][p] = c_min[p];
        h_max[age][p] = c_max[p];
      end
    end
    s_req_valid = 0;
    s_wdata_valid = 0;
    s_done_valid = 0;
    s_out_valid = '0;
    s_free_valid = '0;
    s_wake_valid = '0;
    s_release_mshr_valid = '0;
    s_release_wbb_valid = '0;
    s_window_valid = '0;
    s_port_waiting = '0;
    s_wbb_free = '0;
    cfg_init_done = 0;
    s_req_entry = '0;
    s_req_write = 0;
    s_req_partition = '0;
    s_req_id = '0;
    s_req_line = '0;
    s_req_bank = '0;
    s_req_set = '0;
    s_req_tag = '0;
    s_wdata_entry = '0;
    s_done_entry = '0;
    s_out_entry = '0;
    s_out_code = '0;
    s_out_index = '0;
    s_window_set = '0;
    s_free_partition = '0;
    s_free_mshr = '0;
    s_wake_partition = '0;
    s_release_mshr = '0;
    s_release_wbb = '0;
    for (int p = 0; p < NP; p++) begin
      cfg_latency_class[p] = c_lat[p] != 0;
      cfg_weight[p*4+:4] = 4'(c_w[p]);
      cfg_mshr_min[p*COUNT_W+:COUNT_W] = COUNT_W'(c_min[p]);
      cfg_mshr_max[p*COUNT_W+:COUNT_W] = COUNT_W'(c_max[p]);
    end
    model_reset();

    rst_n = 1'b0;
    wait_cycles(init_cycles + 8);

    case (test_name)
      "admit_pool_turn": seq_pool_turn();
      "admit_directed": begin
        seq_latency();
        seq_chains();
        seq_dr3();
        seq_pool_wake();
        seq_quota_rewrite();
      end
      "admit_wrr": seq_wrr();
      "admit_woken_oldest": seq_woken_oldest();
      "admit_pool_retry_starve": seq_pool_retry_starve();
      "admit_window_lone": seq_window_lone();
      "admit_window_urgent": seq_window_urgent();
      "admit_write_slot": seq_write_slot();
      "admit_random", "admit_bound", "admit_urgent", "admit_quota": begin
        int slice;
        driver_on = 1;
        slice = resets > 0 ? run_cycles / (resets + 1) : run_cycles;
        for (int i = 0; i <= resets; i++) begin
          wait_cycles(slice);
          if (i < resets) begin
            // Reset in mid-traffic, then a request in the first cycle after it
            reset_count++;
            do_reset(urand(1, 4));
          end
        end
        driver_on = 0;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    wait_idle(request_watchdog);

    // Report
    $display("requests %0d, completions %0d, grants %0d, resets %0d, requests in the first cycle after reset %0d",
             stat_requests, stat_done, stat_grants, reset_count, stat_first_cycle_req);
    $display("outcomes: hit %0d merge %0d wait_mshr %0d wait_wbb %0d alloc %0d retry %0d retry_wbb %0d done %0d",
             stat_outcomes[0], stat_outcomes[1], stat_outcomes[2], stat_outcomes[3], stat_outcomes[4],
             stat_outcomes[5], stat_outcomes[6], stat_outcomes[7]);
    $display("retried re-dispatches %0d, urgent lookups presented in the window %0d, quota rewrites %0d",
             stat_retry_redispatch, stat_urgent_waits, stat_cfg_writes);
    $display("reserved-minimum bound: %0d samples under the conditions, worst %0d cycles from cycle 1 (limit 15), worst of all ALLOC %0d",
             stat_bound_samples, stat_bound_worst, stat_bound_all_worst);
    $display("unloaded presentation latency: %0d samples, worst %0d cycles", stat_pres_lat_samples,
             stat_pres_lat_worst);
    $display("worst request latency %0d cycles", stat_req_latency_worst);
    for (int b = 0; b < NB; b++) begin
      string line;
      line = $sformatf("bank %0d non-urgent takes by partition:", b);
      for (int p = 0; p < NP && p < 8; p++) line = {line, $sformatf(" %0d", stat_nonurg_takes[b][p])};
      $display("%s", line);
    end
    if (test_name == "admit_random" && resets > 0)
      `CHECK(stat_first_cycle_req >= resets, ("only %0d requests in the first cycle after a reset", stat_first_cycle_req))
    if (resets == 0)
      `CHECK(stat_done == stat_requests, ("%0d requests, %0d completions", stat_requests, stat_done))
    `CHECK(stat_requests > 0, ("no request was sent"))
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $finish;
  end

  initial begin
    wait_cycles_wd();
  end

  task automatic wait_cycles_wd();
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, watchdog_cycles);
  endtask

endmodule
