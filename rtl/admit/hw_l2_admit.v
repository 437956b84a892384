// =============================================================================
// hw_l2_admit.v : admission, miss-slot grants and bank dispatch
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_admit #(
    parameter integer NUM_BANKS      = 4,
    // verilator lint_off UNUSEDPARAM
    // Kept so that every unit takes the same build parameters
    parameter integer NUM_WAYS       = 16,
    parameter integer WBB_ENTRIES    = 16,
    // verilator lint_on UNUSEDPARAM
    parameter integer SETS_PER_BANK  = 1024,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer MSHRS_PER_BANK = 16,
    parameter integer REQ_ENTRIES    = 128,
    parameter integer ADDR_WIDTH     = 40,
    // Derived widths
    parameter integer LINE_W         = ADDR_WIDTH - `HW_L2_OFFSET_W,
    parameter integer BANK_BITS      = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0,
    parameter integer BANK_W         = (NUM_BANKS > 1) ? BANK_BITS : 1,
    parameter integer SET_W          = $clog2(SETS_PER_BANK),
    parameter integer TAG_W          = LINE_W - BANK_BITS - SET_W,
    parameter integer ENTRY_W        = $clog2(REQ_ENTRIES),
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer ID_W           = `HW_L2_S_ID_W,
    parameter integer OP_W           = `HW_L2_OP_W,
    parameter integer OUT_W          = `HW_L2_OUT_W,
    parameter integer INDEX_W        = `HW_L2_M_INDEX_W,
    parameter integer WIN_SLOTS      = `HW_L2_WIN_SLOTS,
    parameter integer COUNT_W        = `HW_L2_COUNT_W,
    parameter integer WEIGHT_W       = 4
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    // Requests from ingress
    input  wire                                 s_req_valid,
    input  wire [                  ENTRY_W-1:0] s_req_entry,
    input  wire                                 s_req_write,
    input  wire [                   PART_W-1:0] s_req_partition,
    input  wire [                     ID_W-1:0] s_req_id,
    // verilator lint_off UNUSEDSIGNAL
    // The line is carried as bank, set and tag, which decode it one to one
    input  wire [                   LINE_W-1:0] s_req_line,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [                   BANK_W-1:0] s_req_bank,
    input  wire [                    SET_W-1:0] s_req_set,
    input  wire [                    TAG_W-1:0] s_req_tag,
    input  wire                                 s_wdata_valid,
    input  wire [                  ENTRY_W-1:0] s_wdata_entry,
    // Write data buffer read
    output reg                                  m_wdb_rd_en,
    output reg  [                  ENTRY_W-1:0] m_wdb_rd_entry,
    // Completions from ingress
    input  wire                                 s_done_valid,
    input  wire [                  ENTRY_W-1:0] s_done_entry,
    // Dispatch to the banks
    output wire [                NUM_BANKS-1:0] m_op_valid,
    input  wire [                NUM_BANKS-1:0] m_op_ready,
    output wire [        NUM_BANKS*ENTRY_W-1:0] m_op_entry,
    output wire [           NUM_BANKS*OP_W-1:0] m_op_code,
    output wire [         NUM_BANKS*PART_W-1:0] m_op_partition,
    output wire [          NUM_BANKS*SET_W-1:0] m_op_set,
    output wire [          NUM_BANKS*TAG_W-1:0] m_op_tag,
    output wire [                NUM_BANKS-1:0] m_op_grant,
    output wire [                NUM_BANKS-1:0] m_op_latency,
    output wire [                NUM_BANKS-1:0] m_op_urgent,
    // Lookup outcomes
    input  wire [                NUM_BANKS-1:0] s_out_valid,
    input  wire [        NUM_BANKS*ENTRY_W-1:0] s_out_entry,
    input  wire [          NUM_BANKS*OUT_W-1:0] s_out_code,
    input  wire [        NUM_BANKS*INDEX_W-1:0] s_out_index,
    // Same-set window export
    input  wire [      NUM_BANKS*WIN_SLOTS-1:0] s_window_valid,
    input  wire [NUM_BANKS*WIN_SLOTS*SET_W-1:0] s_window_set,
    // Slot state from the miss units
    input  wire [                NUM_BANKS-1:0] s_free_valid,
    input  wire [         NUM_BANKS*PART_W-1:0] s_free_partition,
    // verilator lint_off UNUSEDSIGNAL
    // The freed MSHR is reported for checkers only
    input  wire [        NUM_BANKS*INDEX_W-1:0] s_free_mshr,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [ NUM_BANKS*NUM_PARTITIONS-1:0] s_port_waiting,
    input  wire [                NUM_BANKS-1:0] s_wbb_free,
    // Early wake
    input  wire [                NUM_BANKS-1:0] s_wake_valid,
    input  wire [         NUM_BANKS*PART_W-1:0] s_wake_partition,
    // Releases
    input  wire [                NUM_BANKS-1:0] s_release_mshr_valid,
    input  wire [        NUM_BANKS*INDEX_W-1:0] s_release_mshr,
    input  wire [                NUM_BANKS-1:0] s_release_wbb_valid,
    input  wire [        NUM_BANKS*INDEX_W-1:0] s_release_wbb,
    // Configuration
    input  wire [           NUM_PARTITIONS-1:0] cfg_latency_class,
    input  wire [  NUM_PARTITIONS*WEIGHT_W-1:0] cfg_weight,
    input  wire [   NUM_PARTITIONS*COUNT_W-1:0] cfg_mshr_min,
    input  wire [   NUM_PARTITIONS*COUNT_W-1:0] cfg_mshr_max,
    input  wire                                 cfg_init_done
);


  // Bit of a per-partition vector, for any partition count
  function part_bit;
    input [NUM_PARTITIONS-1:0] vector;
    input [PART_W-1:0] partition;
    begin
      part_bit = |(vector & ({{(NUM_PARTITIONS - 1) {1'b0}}, 1'b1} << partition));
    end
  endfunction

  localparam integer GROUP_SIZE = (REQ_ENTRIES > 16) ? 16 : REQ_ENTRIES;
  localparam integer NUM_GROUPS = REQ_ENTRIES / GROUP_SIZE;
  localparam integer NUM_CANDS = NUM_GROUPS + 1;
  localparam integer CAND_W = 2 * ENTRY_W + 2 * PART_W + SET_W + OP_W + 1;
  localparam integer FLIGHT_W = ENTRY_W + PART_W + 2;
  localparam integer FLIGHT_DEPTH = WIN_SLOTS;
  localparam integer FLIGHT_COUNT_W = $clog2(FLIGHT_DEPTH + 1);
  localparam integer RESERVE_LATE = 16;
  localparam integer RESERVE_AGE_W = 5;
  localparam integer FLAG_IDLE = 16;
  localparam integer WRITE_CLAIM = 16;

  // ---------------------------------------------------------------------------
  // Configuration copies
  // ---------------------------------------------------------------------------
  // Copies for the pick, not reset, so that no control register output reaches
  // the pick in the cycle it changes
  reg [         NUM_PARTITIONS-1:0] latency_class_reg;
  reg [NUM_PARTITIONS*WEIGHT_W-1:0] weight_reg;
  reg [ NUM_PARTITIONS*COUNT_W-1:0] mshr_max_reg;

  always @(posedge clk) begin
    latency_class_reg <= cfg_latency_class;
    weight_reg        <= cfg_weight;
    mshr_max_reg      <= cfg_mshr_max;
  end

  // ---------------------------------------------------------------------------
  // Applied minima
  // ---------------------------------------------------------------------------
  // A changed minimum is applied to the pools one partition per cycle, lowest
  // first, so every pool moves by one term at a time. The change reaches only
  // registers of the quota units, never the pick of its own cycle.
  reg  [NUM_PARTITIONS*COUNT_W-1:0] min_applied_reg;
  wire [        NUM_PARTITIONS-1:0] min_differs;
  wire [        NUM_PARTITIONS-1:0] min_first;
  wire [                PART_W-1:0] min_change_partition;
  wire                              min_change_valid;
  wire [               COUNT_W-1:0] min_change_value;

  genvar part;
  generate
    for (part = 0; part < NUM_PARTITIONS; part = part + 1) begin : g_min
      assign min_differs[part] = (cfg_mshr_min[part*COUNT_W+:COUNT_W] !=
          min_applied_reg[part*COUNT_W+:COUNT_W]);
    end
  endgenerate

  assign min_first = min_differs & (~min_differs + {{(NUM_PARTITIONS - 1) {1'b0}}, 1'b1});
  assign min_change_valid = |min_differs;

  // Minima padded to every partition number
  localparam integer PART_SLOTS = 1 << PART_W;

  wire [PART_SLOTS*COUNT_W-1:0] min_all;

  generate
    if (PART_SLOTS > NUM_PARTITIONS) begin : g_pad
      assign min_all = {{((PART_SLOTS - NUM_PARTITIONS) * COUNT_W) {1'b0}}, cfg_mshr_min};
    end else begin : g_full
      assign min_all = cfg_mshr_min;
    end
  endgenerate

  assign min_change_value = min_all[min_change_partition*COUNT_W+:COUNT_W];

  hw_l2_admit_encode #(
      .N      (NUM_PARTITIONS),
      .INDEX_W(PART_W)
  ) u_min_encode (
      .select(min_first),
      .index (min_change_partition)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      min_applied_reg <= {(NUM_PARTITIONS * COUNT_W) {1'b0}};
    end else if (min_change_valid) begin
      min_applied_reg[min_change_partition*COUNT_W+:COUNT_W] <= min_change_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-bank state
  // ---------------------------------------------------------------------------
  wire [                  NUM_BANKS-1:0] taken;
  wire [                  NUM_BANKS-1:0] pick_valid;
  wire [          NUM_BANKS*ENTRY_W-1:0] pick_entry;
  wire [                  NUM_BANKS-1:0] drop_valid;
  wire [          NUM_BANKS*ENTRY_W-1:0] drop_entry;
  wire [           NUM_BANKS*PART_W-1:0] rr_base;
  wire [           NUM_BANKS*PART_W-1:0] idle_base;
  wire [           NUM_BANKS*PART_W-1:0] take_base;
  wire [                  NUM_BANKS-1:0] take_moves;
  wire [                  NUM_BANKS-1:0] write_want;
  wire [                  NUM_BANKS-1:0] write_hold;
  wire [                  NUM_BANKS-1:0] write_urgent;
  wire [                  NUM_BANKS-1:0] write_hold_urgent;
  wire [                  NUM_BANKS-1:0] write_request;
  wire [                  NUM_BANKS-1:0] write_allow;
  wire [                  NUM_BANKS-1:0] write_turn;
  wire [                  NUM_BANKS-1:0] out_lookup;
  wire [   NUM_BANKS*NUM_PARTITIONS-1:0] grant_possible;
  // verilator lint_off UNUSEDSIGNAL
  // The grant of the actual take is seen by the checker only
  wire [   NUM_BANKS*NUM_PARTITIONS-1:0] grant_now;
  // verilator lint_on UNUSEDSIGNAL
  wire [   NUM_BANKS*NUM_PARTITIONS-1:0] grant_hold;
  wire [   NUM_BANKS*NUM_PARTITIONS-1:0] grant_load;
  wire [   NUM_BANKS*NUM_PARTITIONS-1:0] urgent_vector;
  reg  [   NUM_BANKS*NUM_PARTITIONS-1:0] woken_reg;
  reg  [                  NUM_BANKS-1:0] turn_valid_reg;
  reg  [          NUM_BANKS*ENTRY_W-1:0] turn_entry_reg;
  reg  [           NUM_BANKS*PART_W-1:0] turn_partition_reg;
  wire [                  NUM_BANKS-1:0] pass_valid;
  wire [           NUM_BANKS*PART_W-1:0] pass_base;
  wire [           NUM_BANKS*PART_W-1:0] pass_limit;
  reg  [                  NUM_BANKS-1:0] reserve_valid_reg;
  reg  [          NUM_BANKS*ENTRY_W-1:0] reserve_entry_reg;
  reg  [           NUM_BANKS*PART_W-1:0] reserve_partition_reg;
  reg  [            NUM_BANKS*SET_W-1:0] reserve_set_reg;
  reg  [                  NUM_BANKS-1:0] reserve_due_reg;
  reg  [                  NUM_BANKS-1:0] reserve_write_reg;
  reg  [                  NUM_BANKS-1:0] write_closed_reg;
  reg  [                  NUM_BANKS-1:0] write_claim_reg;
  wire [                  NUM_BANKS-1:0] write_claim_due;
  reg  [                  NUM_BANKS-1:0] reserve_stall_reg;
  wire [                  NUM_BANKS-1:0] reserve_hold;
  wire [                  NUM_BANKS-1:0] reserve_solo;
  wire [                  NUM_BANKS-1:0] reserve_late;
  reg  [                  NUM_BANKS-1:0] urgent_take_reg;
  reg  [            NUM_BANKS*SET_W-1:0] urgent_take_set_reg;

  // Group winners and the newest request, per bank
  wire [       NUM_GROUPS*NUM_BANKS-1:0] group_urgent_valid;
  wire [NUM_GROUPS*NUM_BANKS*CAND_W-1:0] group_urgent_cand;
  wire [       NUM_GROUPS*NUM_BANKS-1:0] group_urgent_more;
  wire [       NUM_GROUPS*NUM_BANKS-1:0] group_second_more;
  wire [       NUM_GROUPS*NUM_BANKS-1:0] group_second_valid;
  wire [NUM_GROUPS*NUM_BANKS*CAND_W-1:0] group_second_cand;
  wire [       NUM_GROUPS*NUM_BANKS-1:0] group_normal_valid;
  wire [NUM_GROUPS*NUM_BANKS*CAND_W-1:0] group_normal_cand;
  wire [       NUM_GROUPS*NUM_BANKS-1:0] group_later_valid;
  wire [NUM_GROUPS*NUM_BANKS*CAND_W-1:0] group_later_cand;
  wire [       NUM_GROUPS*NUM_BANKS-1:0] group_next_valid;
  wire [NUM_GROUPS*NUM_BANKS*CAND_W-1:0] group_next_cand;
  wire [       NUM_GROUPS*NUM_BANKS-1:0] group_normal_alone;
  wire [       NUM_GROUPS*NUM_BANKS-1:0] group_later_alone;
  wire [       NUM_GROUPS*NUM_BANKS-1:0] group_next_alone;

  wire [                  NUM_BANKS-1:0] m_op_valid_int;
  wire [                  NUM_BANKS-1:0] op_is_write;

  assign m_op_valid = m_op_valid_int;
  assign taken = m_op_valid_int & m_op_ready;

  // ---------------------------------------------------------------------------
  // Newest request
  // ---------------------------------------------------------------------------
  // A request presented in cycle 1 is a candidate of the second pick stage in
  // cycle 2, beside the group winners, so an unloaded lookup is taken in
  // cycle 3. It is younger than every other entry.
  wire               alloc_free;
  wire [ENTRY_W-1:0] alloc_rank;
  wire [ENTRY_W-1:0] done_rank;

  reg                newest_valid_reg;
  reg                newest_urgent_reg;
  reg                newest_held_reg;
  reg  [ BANK_W-1:0] newest_bank_reg;
  reg  [ CAND_W-1:0] newest_cand_reg;

  // A one-bank build carries a zero bank bit
  localparam integer BANK_LAST = NUM_BANKS - 1;
  localparam [BANK_W-1:0] BANK_MASK = BANK_LAST[BANK_W-1:0];

  wire    [        BANK_W-1:0] newest_bank = s_req_bank & BANK_MASK;
  reg     [NUM_PARTITIONS-1:0] newest_bank_urgent;
  reg     [        PART_W-1:0] newest_base;
  reg                          newest_late;
  reg     [         SET_W-1:0] newest_reserve_set;
  integer                      newest_index;
  always @* begin
    newest_bank_urgent = {NUM_PARTITIONS{1'b0}};
    newest_base = {PART_W{1'b0}};
    newest_late = 1'b0;
    newest_reserve_set = {SET_W{1'b0}};
    for (newest_index = 0; newest_index < NUM_BANKS; newest_index = newest_index + 1) begin
      if (newest_bank == newest_index[BANK_W-1:0]) begin
        newest_bank_urgent = urgent_vector[newest_index*NUM_PARTITIONS+:NUM_PARTITIONS];
        newest_base = rr_base[newest_index*PART_W+:PART_W];
        newest_late = reserve_late[newest_index];
        newest_reserve_set = reserve_set_reg[newest_index*SET_W+:SET_W];
      end
    end
  end

  wire [PART_W-1:0] newest_rel = s_req_partition - newest_base;

  always @(posedge clk) begin
    if (!rst_n) begin
      newest_valid_reg <= 1'b0;
    end else begin
      newest_valid_reg <= s_req_valid && alloc_free && cfg_init_done;
    end
  end

  always @(posedge clk) begin
    newest_urgent_reg <= part_bit(newest_bank_urgent, s_req_partition);
    newest_held_reg <= newest_late && (newest_reserve_set == s_req_set);
    newest_bank_reg <= newest_bank;
    newest_cand_reg <= {
      s_req_entry,
      alloc_rank,
      newest_rel,
      s_req_partition,
      s_req_set,
      {1'b0, 1'b0, s_req_write},
      1'b0
    };
  end

  // ---------------------------------------------------------------------------
  // Entry table
  // ---------------------------------------------------------------------------
  wire [        REQ_ENTRIES-1:0] req_urgent;
  wire [        REQ_ENTRIES-1:0] req_normal;
  wire [        REQ_ENTRIES-1:0] entry_woken;
  wire [        REQ_ENTRIES-1:0] entry_ready;
  wire [          NUM_BANKS-1:0] present_wbb;
  wire [        REQ_ENTRIES-1:0] entry_retry;
  wire [        REQ_ENTRIES-1:0] entry_held;
  wire [        REQ_ENTRIES-1:0] entry_watch;
  wire [REQ_ENTRIES*ENTRY_W-1:0] entry_rank;
  wire [ REQ_ENTRIES*BANK_W-1:0] entry_bank;
  wire [ REQ_ENTRIES*PART_W-1:0] entry_part;
  wire [  REQ_ENTRIES*SET_W-1:0] entry_set;
  wire [   REQ_ENTRIES*OP_W-1:0] entry_op;

  hw_l2_admit_table #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .REQ_ENTRIES   (REQ_ENTRIES),
      .BANK_W        (BANK_W),
      .SET_W         (SET_W),
      .TAG_W         (TAG_W),
      .ENTRY_W       (ENTRY_W),
      .PART_W        (PART_W),
      .ID_W          (ID_W),
      .WIN_SLOTS     (WIN_SLOTS),
      .INDEX_W       (INDEX_W)
  ) u_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (cfg_init_done),
      .alloc_valid       (s_req_valid),
      .alloc_entry       (s_req_entry),
      .alloc_write       (s_req_write),
      .alloc_partition   (s_req_partition),
      .alloc_id          (s_req_id),
      .alloc_bank        (s_req_bank),
      .alloc_set         (s_req_set),
      .alloc_tag         (s_req_tag),
      .alloc_free        (alloc_free),
      .alloc_rank        (alloc_rank),
      .wdata_valid       (s_wdata_valid),
      .wdata_entry       (s_wdata_entry),
      .pick_valid        (pick_valid),
      .pick_entry        (pick_entry),
      .drop_valid        (drop_valid),
      .drop_entry        (drop_entry),
      .take_valid        (taken),
      .take_entry        (m_op_entry),
      .take_code         (m_op_code),
      .take_grant        (m_op_grant),
      .out_valid         (s_out_valid),
      .out_entry         (s_out_entry),
      .out_code          (s_out_code),
      .out_index         (s_out_index),
      .out_lookup        (out_lookup),
      .release_mshr_valid(s_release_mshr_valid),
      .release_mshr      (s_release_mshr),
      .release_wbb_valid (s_release_wbb_valid),
      .release_wbb       (s_release_wbb),
      .done_valid        (s_done_valid),
      .done_entry        (s_done_entry),
      .done_rank         (done_rank),
      .urgent_vector     (urgent_vector),
      .grant_vector      (grant_possible),
      .woken_vector      (woken_reg),
      .wake_valid        (s_wake_valid),
      .wake_partition    (s_wake_partition),
      .free_valid        (s_free_valid),
      .free_partition    (s_free_partition),
      .wbb_free          (s_wbb_free),
      .window_valid      (s_window_valid),
      .window_set        (s_window_set),
      .disp_valid        (m_op_valid_int),
      .disp_set          (m_op_set),
      .pass_valid        (pass_valid),
      .pass_base         (pass_base),
      .pass_limit        (pass_limit),
      .reserve_valid     (reserve_valid_reg),
      .reserve_set       (reserve_set_reg),
      .reserve_partition (reserve_partition_reg),
      .reserve_entry     (reserve_entry_reg),
      .reserve_hold      (reserve_hold),
      .reserve_late      (reserve_late),
      .reserve_due       (reserve_solo),
      .urgent_take       (urgent_take_reg),
      .urgent_take_set   (urgent_take_set_reg),
      .write_closed      (write_closed_reg),
      .req_urgent        (req_urgent),
      .req_normal        (req_normal),
      .entry_woken       (entry_woken),
      .entry_ready       (entry_ready),
      .entry_retry       (entry_retry),
      .entry_held        (entry_held),
      .entry_watch       (entry_watch),
      .entry_rank        (entry_rank),
      .entry_bank        (entry_bank),
      .entry_part        (entry_part),
      .entry_set         (entry_set),
      .entry_op          (entry_op),
      .present_tag       (m_op_tag),
      .present_wbb       (present_wbb)
  );

  // Completion of the previous cycle, which ages the ranks of group winners
  reg               done_valid_reg;
  reg [ENTRY_W-1:0] done_rank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= s_done_valid;
    end
  end

  always @(posedge clk) begin
    done_rank_reg <= done_rank;
  end

  // ---------------------------------------------------------------------------
  // First pick stage
  // ---------------------------------------------------------------------------
  genvar group;
  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_group
      localparam integer FIRST = group * GROUP_SIZE;

      hw_l2_admit_group #(
          .NUM_BANKS  (NUM_BANKS),
          .REQ_ENTRIES(REQ_ENTRIES),
          .GROUP_SIZE (GROUP_SIZE),
          .FIRST_ENTRY(FIRST),
          .BANK_W     (BANK_W),
          .SET_W      (SET_W),
          .ENTRY_W    (ENTRY_W),
          .PART_W     (PART_W),
          .OP_W       (OP_W),
          .CAND_W     (CAND_W)
      ) u_group (
          .clk         (clk),
          .rst_n       (rst_n),
          .req_urgent  (req_urgent[FIRST+:GROUP_SIZE]),
          .req_normal  (req_normal[FIRST+:GROUP_SIZE]),
          .entry_woken (entry_woken[FIRST+:GROUP_SIZE]),
          .entry_ready (entry_ready[FIRST+:GROUP_SIZE]),
          .entry_retry (entry_retry[FIRST+:GROUP_SIZE]),
          .entry_rank  (entry_rank[FIRST*ENTRY_W+:GROUP_SIZE*ENTRY_W]),
          .entry_bank  (entry_bank[FIRST*BANK_W+:GROUP_SIZE*BANK_W]),
          .entry_part  (entry_part[FIRST*PART_W+:GROUP_SIZE*PART_W]),
          .entry_set   (entry_set[FIRST*SET_W+:GROUP_SIZE*SET_W]),
          .entry_op    (entry_op[FIRST*OP_W+:GROUP_SIZE*OP_W]),
          .bank_taken  (taken),
          .idle_base   (idle_base),
          .take_base   (take_base),
          .take_moves  (take_moves),
          .urgent_valid(group_urgent_valid[group*NUM_BANKS+:NUM_BANKS]),
          .urgent_cand (group_urgent_cand[group*NUM_BANKS*CAND_W+:NUM_BANKS*CAND_W]),
          .urgent_more (group_urgent_more[group*NUM_BANKS+:NUM_BANKS]),
          .second_valid(group_second_valid[group*NUM_BANKS+:NUM_BANKS]),
          .second_cand (group_second_cand[group*NUM_BANKS*CAND_W+:NUM_BANKS*CAND_W]),
          .second_more (group_second_more[group*NUM_BANKS+:NUM_BANKS]),
          .normal_valid(group_normal_valid[group*NUM_BANKS+:NUM_BANKS]),
          .normal_cand (group_normal_cand[group*NUM_BANKS*CAND_W+:NUM_BANKS*CAND_W]),
          .later_valid (group_later_valid[group*NUM_BANKS+:NUM_BANKS]),
          .later_cand  (group_later_cand[group*NUM_BANKS*CAND_W+:NUM_BANKS*CAND_W]),
          .next_valid  (group_next_valid[group*NUM_BANKS+:NUM_BANKS]),
          .next_cand   (group_next_cand[group*NUM_BANKS*CAND_W+:NUM_BANKS*CAND_W]),
          .normal_alone(group_normal_alone[group*NUM_BANKS+:NUM_BANKS]),
          .later_alone (group_later_alone[group*NUM_BANKS+:NUM_BANKS]),
          .next_alone  (group_next_alone[group*NUM_BANKS+:NUM_BANKS])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // One write per cycle over all banks
  // ---------------------------------------------------------------------------
  // A write op that waits at its bank input keeps the write slot, and its own
  // bank may replace it. Otherwise one new write is loaded, in turn. An urgent
  // write takes the slot from a waiting write that is not urgent, because the
  // reserved-minimum bound cannot wait for another bank's input.
  wire any_urgent_hold = |write_hold_urgent;
  wire any_urgent_want = |write_urgent;
  wire any_claim = |write_claim_reg;
  wire keep_holder = any_urgent_hold || (!any_urgent_want && (|write_hold)) || any_claim;

  // While a bank claims the slot for a weighted write, no other bank loads
  // a write, and the claiming bank may load one once no held write waits.
  // The claim enters only the hold terms, to keep it off the arbiter.
  wire [NUM_BANKS-1:0] claim_allow = write_claim_reg & {NUM_BANKS{~(|write_hold)}};

  assign write_request = any_urgent_want ? write_urgent : write_want;

  hw_arb_rr #(
      .N(NUM_BANKS)
  ) u_write_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(write_request),
      .accept (!keep_holder && (|write_request)),
      .grant  (write_turn)
  );

  assign write_allow = keep_holder ? (write_hold | claim_allow) : write_turn;

  // Write data read in the cycle after the take
  reg [ENTRY_W-1:0] write_taken_entry;
  integer bank_index;
  always @* begin
    write_taken_entry = {ENTRY_W{1'b0}};
    for (bank_index = 0; bank_index < NUM_BANKS; bank_index = bank_index + 1) begin
      if (taken[bank_index] && op_is_write[bank_index]) begin
        write_taken_entry = write_taken_entry | m_op_entry[bank_index*ENTRY_W+:ENTRY_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_wdb_rd_en <= 1'b0;
    end else begin
      m_wdb_rd_en <= |(taken & op_is_write);
    end
  end

  always @(posedge clk) begin
    m_wdb_rd_entry <= write_taken_entry;
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  genvar bank;
  genvar index;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK = bank;

      wire [OP_W-1:0] op_code = m_op_code[bank*OP_W+:OP_W];

      assign op_is_write[bank] = (op_code == `HW_L2_OP_WRITE) || (op_code == `HW_L2_OP_MOVE_WRITE);

      // Urgent writes waiting at the other bank inputs keep the write slot
      reg [NUM_BANKS-1:0] urgent_write_others;
      always @* begin
        urgent_write_others       = write_hold_urgent;
        urgent_write_others[bank] = 1'b0;
      end

      // Candidates: group winners, then the newest request
      wire [NUM_CANDS-1:0] urgent_valid;
      wire [NUM_CANDS*CAND_W-1:0] urgent_cand;
      wire [NUM_CANDS-1:0] urgent_more;
      wire [NUM_CANDS-1:0] normal_valid;
      wire [NUM_CANDS*CAND_W-1:0] normal_cand;
      wire [NUM_CANDS-1:0] normal_alone;
      wire [NUM_CANDS-1:0] next_valid;
      wire [NUM_CANDS*CAND_W-1:0] next_cand;
      wire [NUM_CANDS-1:0] next_alone;
      wire newest_here = newest_valid_reg && (newest_bank_reg == BANK);

      // A group whose urgent or normal winner is in the dispatch register
      // offers the entry after it instead
      for (index = 0; index < NUM_GROUPS; index = index + 1) begin : g_cand
        wire [CAND_W-1:0] first = group_urgent_cand[(index*NUM_BANKS+bank)*CAND_W+:CAND_W];
        wire first_loaded = m_op_valid_int[bank] &&
            (first[CAND_W-1-:ENTRY_W] == m_op_entry[bank*ENTRY_W+:ENTRY_W]);
        assign urgent_valid[index] = first_loaded ? group_second_valid[index*NUM_BANKS+bank] :
            group_urgent_valid[index*NUM_BANKS+bank];
        assign urgent_cand[index*CAND_W+:CAND_W] = first_loaded ?
            group_second_cand[(index*NUM_BANKS+bank)*CAND_W+:CAND_W] : first;
        assign urgent_more[index] = first_loaded ? group_second_more[index*NUM_BANKS+bank] :
            group_urgent_more[index*NUM_BANKS+bank];
        wire [CAND_W-1:0] normal_first = group_normal_cand[(index*NUM_BANKS+bank)*CAND_W+:CAND_W];
        wire normal_loaded = m_op_valid_int[bank] &&
            (normal_first[CAND_W-1-:ENTRY_W] == m_op_entry[bank*ENTRY_W+:ENTRY_W]);
        assign normal_valid[index] = normal_loaded ? group_later_valid[index*NUM_BANKS+bank] :
            group_normal_valid[index*NUM_BANKS+bank];
        assign normal_cand[index*CAND_W+:CAND_W] = normal_loaded ?
            group_later_cand[(index*NUM_BANKS+bank)*CAND_W+:CAND_W] : normal_first;
        assign normal_alone[index] = normal_loaded ? group_later_alone[index*NUM_BANKS+bank] :
            group_normal_alone[index*NUM_BANKS+bank];
        assign next_valid[index] = group_next_valid[index*NUM_BANKS+bank];
        assign next_cand[index*CAND_W+:CAND_W] =
            group_next_cand[(index*NUM_BANKS+bank)*CAND_W+:CAND_W];
        assign next_alone[index] = group_next_alone[index*NUM_BANKS+bank];
      end
      assign urgent_valid[NUM_GROUPS] = newest_here && newest_urgent_reg && !newest_held_reg;
      assign urgent_more[NUM_GROUPS] = 1'b0;
      assign normal_valid[NUM_GROUPS] = newest_here && !newest_urgent_reg;
      assign urgent_cand[NUM_GROUPS*CAND_W+:CAND_W] = newest_cand_reg;
      assign normal_cand[NUM_GROUPS*CAND_W+:CAND_W] = newest_cand_reg;
      assign normal_alone[NUM_GROUPS] = 1'b0;
      assign next_valid[NUM_GROUPS] = normal_valid[NUM_GROUPS];
      assign next_cand[NUM_GROUPS*CAND_W+:CAND_W] = newest_cand_reg;
      assign next_alone[NUM_GROUPS] = 1'b0;

      // Second pick stage and dispatch register
      hw_l2_admit_pick #(
          .NUM_PARTITIONS(NUM_PARTITIONS),
          .REQ_ENTRIES   (REQ_ENTRIES),
          .NUM_CANDS     (NUM_CANDS),
          .SET_W         (SET_W),
          .ENTRY_W       (ENTRY_W),
          .PART_W        (PART_W),
          .OP_W          (OP_W),
          .WIN_SLOTS     (WIN_SLOTS),
          .WEIGHT_W      (WEIGHT_W),
          .CAND_W        (CAND_W)
      ) u_pick (
          .clk              (clk),
          .rst_n            (rst_n),
          .init_done        (cfg_init_done),
          .urgent_valid     (urgent_valid),
          .urgent_cand      (urgent_cand),
          .urgent_more      (urgent_more),
          .normal_valid     (normal_valid),
          .normal_cand      (normal_cand),
          .normal_alone     (normal_alone),
          .next_valid       (next_valid),
          .next_cand        (next_cand),
          .next_alone       (next_alone),
          .done_valid       (done_valid_reg),
          .done_rank        (done_rank_reg),
          .window_valid     (s_window_valid[bank*WIN_SLOTS+:WIN_SLOTS]),
          .window_set       (s_window_set[bank*WIN_SLOTS*SET_W+:WIN_SLOTS*SET_W]),
          .reserve_valid    (reserve_hold[bank]),
          .reserve_set      (reserve_set_reg[bank*SET_W+:SET_W]),
          .reserve_partition(reserve_partition_reg[bank*PART_W+:PART_W]),
          .reserve_entry    (reserve_entry_reg[bank*ENTRY_W+:ENTRY_W]),
          .reserve_due      (reserve_solo[bank]),
          .reserve_late     (reserve_late[bank]),
          .grant_hold       (grant_hold[bank*NUM_PARTITIONS+:NUM_PARTITIONS]),
          .grant_load       (grant_load[bank*NUM_PARTITIONS+:NUM_PARTITIONS]),
          .urgent_now       (urgent_vector[bank*NUM_PARTITIONS+:NUM_PARTITIONS]),
          .write_allow      (write_allow[bank]),
          .write_blocked    (|urgent_write_others),
          .write_closed     (write_closed_reg[bank]),
          .wbb_free         (s_wbb_free[bank]),
          .held_wbb         (present_wbb[bank]),
          .write_want       (write_want[bank]),
          .write_urgent     (write_urgent[bank]),
          .write_hold       (write_hold[bank]),
          .write_hold_urgent(write_hold_urgent[bank]),
          .cfg_weight       (weight_reg),
          .cfg_latency_class(latency_class_reg),
          .m_op_valid       (m_op_valid_int[bank]),
          .m_op_ready       (m_op_ready[bank]),
          .m_op_entry       (m_op_entry[bank*ENTRY_W+:ENTRY_W]),
          .m_op_code        (m_op_code[bank*OP_W+:OP_W]),
          .m_op_partition   (m_op_partition[bank*PART_W+:PART_W]),
          .m_op_set         (m_op_set[bank*SET_W+:SET_W]),
          .m_op_grant       (m_op_grant[bank]),
          .m_op_latency     (m_op_latency[bank]),
          .m_op_urgent      (m_op_urgent[bank]),
          .pick_valid       (pick_valid[bank]),
          .pick_entry       (pick_entry[bank*ENTRY_W+:ENTRY_W]),
          .drop_valid       (drop_valid[bank]),
          .drop_entry       (drop_entry[bank*ENTRY_W+:ENTRY_W]),
          .rr_base          (rr_base[bank*PART_W+:PART_W]),
          .idle_base        (idle_base[bank*PART_W+:PART_W]),
          .take_base        (take_base[bank*PART_W+:PART_W]),
          .take_moves       (take_moves[bank]),
          .pass_valid       (pass_valid[bank]),
          .pass_base        (pass_base[bank*PART_W+:PART_W]),
          .pass_limit       (pass_limit[bank*PART_W+:PART_W])
      );

      // Ops in flight, in take order, to pair with their outcomes
      wire [FLIGHT_W-1:0] flight_head;
      wire flight_head_valid;
      // verilator lint_off UNUSEDSIGNAL
      // Occupancy and the push handshake are seen by the checker only
      wire [FLIGHT_COUNT_W-1:0] flight_count;
      wire flight_ready;
      // verilator lint_on UNUSEDSIGNAL

      hw_fifo #(
          .WIDTH(FLIGHT_W),
          .DEPTH(FLIGHT_DEPTH)
      ) u_flight (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(taken[bank]),
          .s_ready(flight_ready),
          .s_data({
            m_op_grant[bank],
            (op_code == `HW_L2_OP_READ) || (op_code == `HW_L2_OP_WRITE),
            m_op_partition[bank*PART_W+:PART_W],
            m_op_entry[bank*ENTRY_W+:ENTRY_W]
          }),
          .m_valid(flight_head_valid),
          .m_ready(s_out_valid[bank]),
          .m_data(flight_head),
          .count(flight_count)
      );

      wire head_grant = flight_head_valid && flight_head[FLIGHT_W-1];
      wire out_grant = s_out_valid[bank] && head_grant;
      wire out_alloc = out_grant && (s_out_code[bank*OUT_W+:OUT_W] == `HW_L2_OUT_ALLOC);
      assign out_lookup[bank] = flight_head_valid && flight_head[FLIGHT_W-2];

      // Pool turns of retried requests
      // A retried request that reaches the pick through the request table
      // comes one cycle after a fresh or woken op of another partition, so
      // the bank's retried entries take turns at a held pool slot.
      wire [REQ_ENTRIES-1:0] turn_request;
      wire [REQ_ENTRIES-1:0] turn_select;
      wire [ENTRY_W-1:0] turn_select_entry;
      reg [PART_W-1:0] turn_select_partition;
      wire [ENTRY_W-1:0] turn_entry = turn_entry_reg[bank*ENTRY_W+:ENTRY_W];
      wire [PART_W-1:0] turn_partition = turn_partition_reg[bank*PART_W+:PART_W];
      wire turn_blocked;

      for (index = 0; index < REQ_ENTRIES; index = index + 1) begin : g_turn
        assign turn_request[index] = entry_retry[index] &&
            ((NUM_BANKS == 1) || (entry_bank[index*BANK_W+:BANK_W] == BANK));
      end

      hw_arb_rr #(
          .N(REQ_ENTRIES)
      ) u_turn_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .request(turn_request),
          .accept (!turn_valid_reg[bank]),
          .grant  (turn_select)
      );

      hw_l2_admit_encode #(
          .N(REQ_ENTRIES)
      ) u_turn_encode (
          .select(turn_select),
          .index (turn_select_entry)
      );

      integer turn_index;
      always @* begin
        turn_select_partition = {PART_W{1'b0}};
        for (turn_index = 0; turn_index < REQ_ENTRIES; turn_index = turn_index + 1) begin
          if (turn_select[turn_index]) begin
            turn_select_partition = turn_select_partition | entry_part[turn_index*PART_W+:PART_W];
          end
        end
      end

      // A turn ends when its partition takes a granted op here, when its
      // entry leaves the retry state, or when its partition cannot be granted
      // for a reason the pool does not cure. The pool terms drop the hold in
      // the cycle of the end, so that the next pick is not held for a turn
      // that has already ended.
      wire turn_taken = taken[bank] && m_op_grant[bank] &&
          (m_op_partition[bank*PART_W+:PART_W] == turn_partition);
      wire turn_kept = turn_valid_reg[bank] && !turn_taken && entry_retry[turn_entry];
      wire turn_end = !turn_kept || turn_blocked;

      always @(posedge clk) begin
        if (!rst_n) begin
          turn_valid_reg[bank] <= 1'b0;
        end else if (!turn_valid_reg[bank]) begin
          turn_valid_reg[bank] <= |turn_request;
        end else if (turn_end) begin
          turn_valid_reg[bank] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          turn_entry_reg[bank*ENTRY_W+:ENTRY_W]   <= {ENTRY_W{1'b0}};
          turn_partition_reg[bank*PART_W+:PART_W] <= {PART_W{1'b0}};
        end else if (!turn_valid_reg[bank]) begin
          turn_entry_reg[bank*ENTRY_W+:ENTRY_W]   <= turn_select_entry;
          turn_partition_reg[bank*PART_W+:PART_W] <= turn_select_partition;
        end
      end

      // Set reservation
      // A request that a take passed over while its set was in the window
      // keeps that set from the weighted requests of other partitions until
      // it is taken or is no longer ready in the weighted class, so the
      // window drains before its partition next comes first. Flagged
      // requests take the reservation in turn, in entry order from the last
      // holder, so one partition cannot keep it round after round.
      wire [REQ_ENTRIES-1:0] reserve_request;
      wire [REQ_ENTRIES-1:0] reserve_select;
      wire [ENTRY_W-1:0] reserve_select_entry;
      reg [PART_W-1:0] reserve_select_partition;
      reg [SET_W-1:0] reserve_select_set;
      wire [ENTRY_W-1:0] reserve_entry = reserve_entry_reg[bank*ENTRY_W+:ENTRY_W];

      for (index = 0; index < REQ_ENTRIES; index = index + 1) begin : g_reserve
        assign reserve_request[index] = entry_watch[index] && entry_held[index] &&
            ((NUM_BANKS == 1) || (entry_bank[index*BANK_W+:BANK_W] == BANK));
      end

      hw_arb_rr #(
          .N(REQ_ENTRIES)
      ) u_reserve_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .request(reserve_request),
          .accept (!reserve_valid_reg[bank]),
          .grant  (reserve_select)
      );

      hw_l2_admit_encode #(
          .N(REQ_ENTRIES)
      ) u_reserve_encode (
          .select(reserve_select),
          .index (reserve_select_entry)
      );

      integer reserve_index;
      reg reserve_select_write;
      always @* begin
        reserve_select_partition = {PART_W{1'b0}};
        reserve_select_set = {SET_W{1'b0}};
        reserve_select_write = 1'b0;
        for (
            reserve_index = 0; reserve_index < REQ_ENTRIES; reserve_index = reserve_index + 1
        ) begin
          if (reserve_select[reserve_index]) begin
            reserve_select_partition = reserve_select_partition |
                entry_part[reserve_index*PART_W+:PART_W];
            reserve_select_set = reserve_select_set | entry_set[reserve_index*SET_W+:SET_W];
            reserve_select_write = reserve_select_write | entry_op[reserve_index*OP_W];
          end
        end
      end

      wire [ENTRY_W-1:0] taken_entry = m_op_entry[bank*ENTRY_W+:ENTRY_W];
      // The take is matched against the one-hot grant rather than its index,
      // because the index encode lies on the reservation's longest path.
      wire [REQ_ENTRIES-1:0] taken_onehot = {{(REQ_ENTRIES - 1) {1'b0}}, 1'b1} << taken_entry;
      wire select_taken = taken[bank] && (|(reserve_select & taken_onehot));
      wire reserve_taken = taken[bank] && (taken_entry == reserve_entry);
      wire reserve_start = (|reserve_request) && !select_taken;
      wire reserve_kept = entry_held[reserve_entry] && !reserve_taken;

      always @(posedge clk) begin
        if (!rst_n) begin
          reserve_valid_reg[bank] <= 1'b0;
        end else if (!reserve_valid_reg[bank]) begin
          reserve_valid_reg[bank] <= reserve_start;
        end else begin
          reserve_valid_reg[bank] <= reserve_kept;
        end
      end

      // Due reservation
      // Once the reserved set is out of the window and off the bank input,
      // the holder is the only request of the bank offered to the pick until
      // the reservation ends. The state is registered, so the pick and the
      // request table see it one cycle after the set is free.
      wire [SET_W-1:0] reserve_set = reserve_set_reg[bank*SET_W+:SET_W];
      reg reserve_busy;
      integer reserve_slot;
      always @* begin
        reserve_busy = m_op_valid_int[bank] && (m_op_set[bank*SET_W+:SET_W] == reserve_set);
        for (reserve_slot = 0; reserve_slot < WIN_SLOTS; reserve_slot = reserve_slot + 1) begin
          if (s_window_valid[bank*WIN_SLOTS+reserve_slot] &&
              (s_window_set[(bank*WIN_SLOTS+reserve_slot)*SET_W+:SET_W] == reserve_set)) begin
            reserve_busy = 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          reserve_due_reg[bank] <= 1'b0;
        end else begin
          reserve_due_reg[bank] <= reserve_valid_reg[bank] && reserve_kept &&
              (reserve_due_reg[bank] || !reserve_busy);
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          reserve_entry_reg[bank*ENTRY_W+:ENTRY_W]   <= {ENTRY_W{1'b0}};
          reserve_partition_reg[bank*PART_W+:PART_W] <= {PART_W{1'b0}};
          reserve_set_reg[bank*SET_W+:SET_W]         <= {SET_W{1'b0}};
          reserve_write_reg[bank]                    <= 1'b0;
        end else if (!reserve_valid_reg[bank]) begin
          reserve_entry_reg[bank*ENTRY_W+:ENTRY_W]   <= reserve_select_entry;
          reserve_partition_reg[bank*PART_W+:PART_W] <= reserve_select_partition;
          reserve_set_reg[bank*SET_W+:SET_W]         <= reserve_select_set;
          reserve_write_reg[bank]                    <= reserve_select_write;
        end
      end

      // Write slot closed to the weighted class
      // A weighted write cannot be loaded while an urgent write of another
      // bank keeps the write slot. The weighted class passes over writes in
      // the cycle after one in which such a write was at its input, and a
      // reservation held by a write holds nothing then. The urgent writes
      // are taken from the dispatch registers to keep the write arbiter's
      // nets unloaded.
      reg write_others;
      integer other_bank;
      always @* begin
        write_others = 1'b0;
        for (other_bank = 0; other_bank < NUM_BANKS; other_bank = other_bank + 1) begin
          if ((other_bank != bank) && m_op_valid_int[other_bank] && m_op_urgent[other_bank] &&
              (m_op_code[other_bank*OP_W+:OP_W] == `HW_L2_OP_WRITE)) begin
            write_others = 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          write_closed_reg[bank] <= 1'b0;
        end else begin
          write_closed_reg[bank] <= write_others;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          reserve_stall_reg[bank] <= 1'b0;
        end else begin
          reserve_stall_reg[bank] <= write_others &&
              (reserve_valid_reg[bank] ? reserve_write_reg[bank] : reserve_select_write);
        end
      end

      // Write slot claim
      // A weighted write passed over for WRITE_CLAIM cycles in a row claims
      // the write slot, or it would wait for as long as urgent writes of
      // other banks keep coming. The claim stands until a write of the bank
      // is taken or no weighted write waits. One bank claims at a time, the
      // lowest-numbered first.
      localparam [NUM_BANKS-1:0] LOWER_BANKS = (1 << bank) - 1;
      reg write_waiting;
      reg write_waiting_reg;
      integer write_index;
      always @* begin
        write_waiting = 1'b0;
        for (write_index = 0; write_index < REQ_ENTRIES; write_index = write_index + 1) begin
          if (entry_held[write_index] && entry_op[write_index*OP_W] &&
              ((NUM_BANKS == 1) || (entry_bank[write_index*BANK_W+:BANK_W] == BANK))) begin
            write_waiting = 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          write_waiting_reg <= 1'b0;
        end else begin
          write_waiting_reg <= write_waiting;
        end
      end

      reg [RESERVE_AGE_W-1:0] closed_age_reg;
      wire claim_start = write_claim_due[bank] && !(|write_claim_reg) &&
          !(|(write_claim_due & LOWER_BANKS));
      wire claim_served = taken[bank] && op_is_write[bank];

      always @(posedge clk) begin
        if (!rst_n || !(write_closed_reg[bank] && write_waiting_reg) || claim_start) begin
          closed_age_reg <= {RESERVE_AGE_W{1'b0}};
        end else if (!write_claim_due[bank]) begin
          closed_age_reg <= closed_age_reg + 1'b1;
        end
      end

      assign write_claim_due[bank] = (closed_age_reg == WRITE_CLAIM[RESERVE_AGE_W-1:0]);

      always @(posedge clk) begin
        if (!rst_n) begin
          write_claim_reg[bank] <= 1'b0;
        end else if (write_claim_reg[bank]) begin
          write_claim_reg[bank] <= write_waiting_reg && !claim_served;
        end else begin
          write_claim_reg[bank] <= claim_start;
        end
      end

      assign reserve_hold[bank] = reserve_valid_reg[bank] && !reserve_stall_reg[bank];
      assign reserve_solo[bank] = reserve_due_reg[bank] && !reserve_stall_reg[bank];

      // Urgent lookups of the reserved set are held only from RESERVE_LATE
      // cycles after the reservation starts. Most reserved requests are taken
      // in the weighted order by then, and the latency class keeps its set.
      reg [RESERVE_AGE_W-1:0] reserve_age_reg;

      always @(posedge clk) begin
        if (!rst_n || !reserve_valid_reg[bank]) begin
          reserve_age_reg <= {RESERVE_AGE_W{1'b0}};
        end else if (reserve_age_reg != RESERVE_LATE[RESERVE_AGE_W-1:0]) begin
          reserve_age_reg <= reserve_age_reg + 1'b1;
        end
      end

      assign reserve_late[bank] = reserve_hold[bank] &&
          (reserve_age_reg == RESERVE_LATE[RESERVE_AGE_W-1:0]);

      // Urgent take of an idle weighted class
      // An urgent take flags the weighted requests of its set only once the
      // bank has taken no weighted-class op for FLAG_IDLE cycles. While the
      // weighted class takes ops, its own passes flag a waiting request, and
      // flagging on every urgent take reserved sets that needed no
      // reservation and stopped the class for their due picks.
      reg [RESERVE_AGE_W-1:0] weighted_idle_reg;

      always @(posedge clk) begin
        if (!rst_n || (taken[bank] && !m_op_urgent[bank])) begin
          weighted_idle_reg <= {RESERVE_AGE_W{1'b0}};
        end else if (weighted_idle_reg != FLAG_IDLE[RESERVE_AGE_W-1:0]) begin
          weighted_idle_reg <= weighted_idle_reg + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          urgent_take_reg[bank] <= 1'b0;
        end else begin
          urgent_take_reg[bank] <= taken[bank] && m_op_urgent[bank] &&
              (weighted_idle_reg == FLAG_IDLE[RESERVE_AGE_W-1:0]);
        end
      end

      always @(posedge clk) begin
        urgent_take_set_reg[bank*SET_W+:SET_W] <= m_op_set[bank*SET_W+:SET_W];
      end

      // Miss-slot accounting
      hw_l2_admit_quota #(
          .NUM_PARTITIONS(NUM_PARTITIONS),
          .MSHRS_PER_BANK(MSHRS_PER_BANK),
          .PART_W        (PART_W),
          .COUNT_W       (COUNT_W)
      ) u_quota (
          .clk                 (clk),
          .rst_n               (rst_n),
          .take_grant          (taken[bank] && m_op_grant[bank]),
          .take_partition      (m_op_partition[bank*PART_W+:PART_W]),
          .pend_grant          (m_op_valid_int[bank] && m_op_grant[bank]),
          .out_grant           (out_grant),
          .out_alloc           (out_alloc),
          .out_partition       (flight_head[ENTRY_W+:PART_W]),
          .free_valid          (s_free_valid[bank]),
          .free_partition      (s_free_partition[bank*PART_W+:PART_W]),
          .min_applied         (min_applied_reg),
          .min_change_valid    (min_change_valid),
          .min_change_partition(min_change_partition),
          .min_change_value    (min_change_value),
          .cfg_mshr_max        (mshr_max_reg),
          .cfg_latency_class   (cfg_latency_class),
          .port_waiting        (s_port_waiting[bank*NUM_PARTITIONS+:NUM_PARTITIONS]),
          .turn_valid          (turn_kept),
          .turn_partition      (turn_partition),
          .turn_blocked        (turn_blocked),
          .grant_now           (grant_now[bank*NUM_PARTITIONS+:NUM_PARTITIONS]),
          .grant_possible      (grant_possible[bank*NUM_PARTITIONS+:NUM_PARTITIONS]),
          .urgent              (urgent_vector[bank*NUM_PARTITIONS+:NUM_PARTITIONS]),
          .grant_hold          (grant_hold[bank*NUM_PARTITIONS+:NUM_PARTITIONS]),
          .grant_load          (grant_load[bank*NUM_PARTITIONS+:NUM_PARTITIONS])
      );

      // Early wake: retried requests of the partition stand at the second stage
      // until a free makes their grant possible
      for (index = 0; index < NUM_PARTITIONS; index = index + 1) begin : g_wake
        localparam [PART_W-1:0] PART = index;
        wire wake = s_wake_valid[bank] && (s_wake_partition[bank*PART_W+:PART_W] == PART);
        wire free = s_free_valid[bank] && (s_free_partition[bank*PART_W+:PART_W] == PART);

        always @(posedge clk) begin
          if (!rst_n) begin
            woken_reg[bank*NUM_PARTITIONS+index] <= 1'b0;
          end else if (wake) begin
            woken_reg[bank*NUM_PARTITIONS+index] <= 1'b1;
          end else if (free) begin
            woken_reg[bank*NUM_PARTITIONS+index] <= 1'b0;
          end
        end
      end
    end
  endgenerate

endmodule
