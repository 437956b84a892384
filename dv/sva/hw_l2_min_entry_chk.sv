// =============================================================================
// hw_l2_min_entry_chk.sv : reserved-minimum bound, one watched miss per bank
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_min_entry_chk #(
    parameter int NUM_BANKS      = 4,
    parameter int SETS_PER_BANK  = 1024,
    parameter int NUM_PARTITIONS = 64,
    parameter int REQ_ENTRIES    = 128,
    parameter int SET_W          = $clog2(SETS_PER_BANK),
    parameter int TAG_W          = 24,
    parameter int BANK_W         = 2,
    parameter int ENTRY_W        = $clog2(REQ_ENTRIES),
    parameter int PART_W         = `HW_L2_PART_W,
    parameter int ID_W           = `HW_L2_S_ID_W,
    parameter int COUNT_W        = `HW_L2_COUNT_W,
    parameter int OP_W           = `HW_L2_OP_W,
    parameter int OUT_W          = `HW_L2_OUT_W
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         req_valid,
    input logic [          ENTRY_W-1:0] req_entry,
    input logic                         req_write,
    input logic [           PART_W-1:0] req_partition,
    input logic [             ID_W-1:0] req_id,
    input logic [           BANK_W-1:0] req_bank,
    input logic [            SET_W-1:0] req_set,
    input logic [            TAG_W-1:0] req_tag,
    input logic                         wdata_valid,
    input logic [          ENTRY_W-1:0] wdata_entry,
    input logic                         done_valid,
    input logic [          ENTRY_W-1:0] done_entry,
    input logic [        NUM_BANKS-1:0] op_valid,
    input logic [        NUM_BANKS-1:0] op_ready,
    input logic [NUM_BANKS*ENTRY_W-1:0] op_entry,
    input logic [   NUM_BANKS*OP_W-1:0] op_code,
    input logic [  NUM_BANKS*SET_W-1:0] op_set,
    input logic [        NUM_BANKS-1:0] op_urgent,
    input logic [        NUM_BANKS-1:0] out_valid,
    input logic [NUM_BANKS*ENTRY_W-1:0] out_entry,
    input logic [  NUM_BANKS*OUT_W-1:0] out_code,
    input logic                         commit_hold,
    input logic [        NUM_BANKS-1:0] reserve_late,
    input logic [  NUM_BANKS*SET_W-1:0] reserve_set,
    input logic                         init_done
);

  localparam int BOUND = 16;
  localparam int QUIET = 24;
  localparam int AGE_W = 6;
  localparam int SINCE_MAX = (1 << AGE_W) - 1;
  localparam int INDEX_BITS = (NUM_PARTITIONS > 1) ? $clog2(NUM_PARTITIONS) : 1;

  // ===========================================================================
  // Request table as ingress wrote it
  // ===========================================================================
  logic [REQ_ENTRIES-1:0] busy_reg;
  logic [REQ_ENTRIES-1:0][PART_W-1:0] part_reg;
  logic [REQ_ENTRIES-1:0][BANK_W-1:0] bank_reg;
  logic [REQ_ENTRIES-1:0][SET_W-1:0] set_reg;
  logic [REQ_ENTRIES-1:0][TAG_W-1:0] tag_reg;
  logic [REQ_ENTRIES-1:0][ID_W-1:0] id_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= '0;
    end else begin
      if (done_valid) busy_reg[done_entry] <= 1'b0;
      if (req_valid) begin
        busy_reg[req_entry] <= 1'b1;
        part_reg[req_entry] <= req_partition;
        bank_reg[req_entry] <= req_bank;
        set_reg[req_entry]  <= req_set;
        tag_reg[req_entry]  <= req_tag;
        id_reg[req_entry]   <= req_id;
      end
    end
  end

  // Urgent writes that wait at a bank input, for the write slot condition
  logic [NUM_BANKS-1:0] write_waits;
  logic [NUM_BANKS-1:0] write_waits_reg;
  always_comb
    for (int b = 0; b < NUM_BANKS; b++)
      write_waits[b] = op_valid[b] && !op_ready[b] && op_urgent[b] &&
        op_code[b*OP_W+:OP_W] == `HW_L2_OP_WRITE;
  always_ff @(posedge clk) write_waits_reg <= write_waits;

  logic hold_reg;
  always_ff @(posedge clk) hold_reg <= rst_n && commit_hold;

  int checked[NUM_BANKS] = '{default: 0};
  int slowest[NUM_BANKS] = '{default: 0};

  // ===========================================================================
  // One watched miss per bank
  // ===========================================================================
  // Allocations, slot counts and urgency are read from the bank slices of the
  // top and from admission
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_watch
    wire alloc_valid = g_bank[b].alloc_valid;
    wire [ENTRY_W-1:0] alloc_entry = g_bank[b].alloc_entry;
    wire [NUM_PARTITIONS-1:0] urgent = u_admit.g_bank[b].u_quota.urgent;

    // Partitions below their applied minimum while the pool is not negative
    logic [NUM_PARTITIONS-1:0] room;
    logic [NUM_PARTITIONS-1:0] room_reg;
    always_comb
      for (int p = 0; p < NUM_PARTITIONS; p++)
        room[p] = (u_admit.g_bank[b].u_quota.held_reg[p*COUNT_W+:COUNT_W] +
                 u_admit.g_bank[b].u_quota.granted_reg[p*COUNT_W+:COUNT_W]) <
          u_admit.min_applied_reg[p*COUNT_W+:COUNT_W] && u_admit.g_bank[b].u_quota.pool_reg >= 0;
    always_ff @(posedge clk) room_reg <= room;

    wire [ENTRY_W-1:0] b_op_entry = op_entry[b*ENTRY_W+:ENTRY_W];
    wire [SET_W-1:0] b_op_set = op_set[b*SET_W+:SET_W];
    wire [SET_W-1:0] b_reserve_set = reserve_set[b*SET_W+:SET_W];
    wire [OP_W-1:0] b_op_code = op_code[b*OP_W+:OP_W];
    wire [ENTRY_W-1:0] b_out_entry = out_entry[b*ENTRY_W+:ENTRY_W];
    wire [OUT_W-1:0] b_out_code = out_code[b*OUT_W+:OUT_W];
    wire take_lookup = op_valid[b] && op_ready[b] &&
        (b_op_code == `HW_L2_OP_READ || b_op_code == `HW_L2_OP_WRITE);
    wire out_retry = out_valid[b] && (b_out_code == `HW_L2_OUT_RETRY || b_out_code == `HW_L2_OUT_RETRY_WBB);

    // Cycles since the last urgent lookup of each set
    logic [SETS_PER_BANK-1:0][AGE_W-1:0] since_urgent_reg;
    always_ff @(posedge clk) begin
      for (int s = 0; s < SETS_PER_BANK; s++) begin
        if (!rst_n) since_urgent_reg[s] <= AGE_W'(SINCE_MAX);
        else if (take_lookup && op_urgent[b] && b_op_set == s) since_urgent_reg[s] <= '0;
        else if (since_urgent_reg[s] != AGE_W'(SINCE_MAX))
          since_urgent_reg[s] <= since_urgent_reg[s] + 1'b1;
      end
    end

    // Lookups not yet taken, again after a retry
    logic [REQ_ENTRIES-1:0] lookup_due_reg;
    always_ff @(posedge clk) begin
      if (!rst_n) lookup_due_reg <= '0;
      else begin
        if (out_retry) lookup_due_reg[b_out_entry] <= 1'b1;
        if (take_lookup) lookup_due_reg[b_op_entry] <= 1'b0;
        if (req_valid && req_bank == b) lookup_due_reg[req_entry] <= 1'b1;
      end
    end

    logic                   watch_reg;
    logic [      AGE_W-1:0] age_reg;
    logic [    ENTRY_W-1:0] l_entry;
    logic [     PART_W-1:0] l_part;
    logic [      SET_W-1:0] l_set;
    logic                   l_write;
    logic                   l_taken_reg;
    logic                   l_resolved_reg;
    logic                   qualify_reg;
    logic [REQ_ENTRIES-1:0] older_reg;

    wire  [ INDEX_BITS-1:0] l_index = l_part[INDEX_BITS-1:0];
    wire  [ INDEX_BITS-1:0] req_index = req_partition[INDEX_BITS-1:0];
    wire                    other_write_waits = |(write_waits & ~(NUM_BANKS'(1) << b));
    wire                    other_write_waited = |(write_waits_reg & ~(NUM_BANKS'(1) << b));

    // Conditions at the table write
    logic                   clear_start;
    always_comb begin
      clear_start = room_reg[req_index] && room[req_index] && init_done &&
          since_urgent_reg[req_set] > AGE_W'(QUIET + 1) && !(take_lookup && op_urgent[b] && b_op_set == req_set) &&
          !(req_write && (other_write_waited || other_write_waits)) &&
          !(reserve_late[b] && b_reserve_set == req_set);
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        if (busy_reg[e] && !(done_valid && done_entry == e) && bank_reg[e] == req_bank &&
            part_reg[e] == req_partition && set_reg[e] == req_set)
          clear_start = 1'b0;
        if (busy_reg[e] && !(done_valid && done_entry == e) && bank_reg[e] == req_bank &&
            set_reg[e] == req_set && tag_reg[e] == req_tag && id_reg[e] == req_id)
          clear_start = 1'b0;
      end
    end

    // Conditions while the miss waits
    wire  l_take = watch_reg && take_lookup && b_op_entry == l_entry;
    logic urgent_older_due;
    always_comb begin
      urgent_older_due = 1'b0;
      for (int e = 0; e < REQ_ENTRIES; e++)
      if (older_reg[e] && bank_reg[e] == b && lookup_due_reg[e] &&
          urgent[part_reg[e][INDEX_BITS-1:0]])
        urgent_older_due = 1'b1;
    end

    wire other_urgent_of_set = take_lookup && op_urgent[b] && b_op_set == l_set && b_op_entry != l_entry;
    wire set_reserved = reserve_late[b] && b_reserve_set == l_set;
    wire held_early = age_reg == AGE_W'(3) && commit_hold && hold_reg;
    wire clear_wait = (l_taken_reg || room[l_index]) &&
        !(!l_taken_reg && age_reg >= AGE_W'(3) && urgent_older_due) &&
        !(!l_taken_reg && other_urgent_of_set) && !(!l_taken_reg && l_write && other_write_waits) &&
        !(!l_taken_reg && set_reserved) &&
        !held_early;

    // Outcome of the watched lookup
    wire l_alloc = watch_reg && alloc_valid && alloc_entry == l_entry;
    wire l_hit = watch_reg && l_taken_reg && out_valid[b] && b_out_entry == l_entry && !out_retry &&
        b_out_code != `HW_L2_OUT_ALLOC;

    // The next request of the bank whose start conditions hold is watched
    // once the last watch has ended
    wire capture = rst_n && !watch_reg && req_valid && req_bank == b && (!req_write || (wdata_valid && wdata_entry == req_entry)) &&
        clear_start;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        watch_reg <= 1'b0;
      end else if (capture) begin
        watch_reg      <= 1'b1;
        age_reg        <= AGE_W'(2);
        l_entry        <= req_entry;
        l_part         <= req_partition;
        l_set          <= req_set;
        l_write        <= req_write;
        l_taken_reg    <= 1'b0;
        l_resolved_reg <= 1'b0;
        qualify_reg    <= 1'b1;
        older_reg      <= busy_reg & ~(REQ_ENTRIES'(done_valid) << done_entry);
      end else if (watch_reg) begin
        age_reg <= age_reg + 1'b1;
        if (l_take) l_taken_reg <= 1'b1;
        if (l_alloc || l_hit) l_resolved_reg <= 1'b1;
        if (!clear_wait) qualify_reg <= 1'b0;
        if (l_alloc || l_hit || !clear_wait || age_reg == AGE_W'(BOUND)) watch_reg <= 1'b0;
      end
    end

    wire due = watch_reg && age_reg == AGE_W'(BOUND) && qualify_reg && clear_wait;

    // =========================================================================
    // Property
    // =========================================================================
    a_min_entry :
    assert property (@(posedge clk) disable iff (!rst_n) due |-> (l_resolved_reg || l_alloc || l_hit))
    else
      $error(
          "hw_l2_min_entry_chk: bank %0d entry %0d did not enter an MSHR within %0d cycles",
          b,
          l_entry,
          BOUND
      );

    c_min_entry_due :
    cover property (@(posedge clk) disable iff (!rst_n) due);
    c_min_entry_alloc :
    cover property (@(posedge clk) disable iff (!rst_n) watch_reg && qualify_reg && l_alloc);

    // Watched misses that met every condition, for the run summary
    always @(posedge clk) begin
      if (rst_n && watch_reg && qualify_reg && clear_wait && l_alloc) begin
        checked[b]++;
        if (int'(age_reg) > slowest[b]) slowest[b] = int'(age_reg);
      end
    end
  end

  final begin
    int total;
    int worst;
    total = 0;
    worst = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      total += checked[b];
      if (slowest[b] > worst) worst = slowest[b];
    end
    $display(
        "hw_l2_min_entry_chk: %0d watched misses met every condition and entered an MSHR, slowest %0d cycles after the handshake",
        total, worst);
  end

endmodule

bind hw_l2_top hw_l2_min_entry_chk #(
    .NUM_BANKS     (NUM_BANKS),
    .SETS_PER_BANK (SETS_PER_BANK),
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .REQ_ENTRIES   (REQ_ENTRIES),
    .SET_W         (SET_W),
    .TAG_W         (TAG_W),
    .BANK_W        (BANK_W),
    .ENTRY_W       (ENTRY_W)
) u_hw_l2_min_entry_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (req_valid),
    .req_entry    (req_entry),
    .req_write    (req_write),
    .req_partition(req_partition),
    .req_id       (req_id),
    .req_bank     (req_bank),
    .req_set      (req_set),
    .req_tag      (req_tag),
    .wdata_valid  (wdata_valid),
    .wdata_entry  (wdata_entry),
    .done_valid   (done_valid),
    .done_entry   (done_entry),
    .op_valid     (op_valid),
    .op_ready     (op_ready),
    .op_entry     (op_entry),
    .op_code      (op_code),
    .op_set       (op_set),
    .op_urgent    (op_urgent),
    .out_valid    (out_valid),
    .out_entry    (out_entry),
    .out_code     (out_code),
    .commit_hold  (commit_hold),
    .reserve_late (u_admit.reserve_late),
    .reserve_set  (u_admit.reserve_set_reg),
    .init_done    (cfg_init_done)
);
