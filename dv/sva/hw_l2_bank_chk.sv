// =============================================================================
// hw_l2_bank_chk.sv : assertions for the bank pipeline
// =============================================================================

module hw_l2_bank_chk #(
    parameter int NUM_WAYS       = 16,
    parameter int SETS_PER_BANK  = 1024,
    parameter int NUM_PARTITIONS = 64,
    parameter int ENTRY_W        = 7,
    parameter int SET_W          = 10,
    parameter int PART_W         = 6,
    parameter int TAG_ROW_W      = 480,
    parameter int ENT_W          = 30,
    parameter int TAG_W          = 22,
    parameter int RSP_SLOTS      = 7
) (
    input logic                               clk,
    input logic                               rst_n,
    // Takes
    input logic                               op_valid,
    input logic                               op_urgent,
    input logic                               fill_valid,
    input logic                               walk_valid,
    input logic                               take_op,
    input logic                               take_fill,
    input logic                               take_walk,
    input logic [                  SET_W-1:0] op_set,
    input logic [                  SET_W-1:0] fill_set,
    input logic [                  SET_W-1:0] walk_set,
    input logic [                ENTRY_W-1:0] op_entry,
    input logic [                 PART_W-1:0] op_partition,
    input logic [NUM_WAYS*NUM_PARTITIONS-1:0] cfg_part_mask,
    // Outcomes
    input logic                               out_valid,
    input logic [                ENTRY_W-1:0] out_entry,
    // Arrays
    input logic                               init_busy,
    input logic                               rrpv_we,
    input logic [                  SET_W-1:0] rrpv_addr,
    input logic [             NUM_WAYS*2-1:0] rrpv_new,
    input logic [             NUM_WAYS*2-1:0] rrpv_old,
    input logic                               tag_we,
    input logic [              TAG_ROW_W-1:0] tag_new,
    input logic [              TAG_ROW_W-1:0] tag_old,
    input logic                               occ_valid,
    input logic                               occ_old_valid,
    input logic                               occ_new_valid,
    input logic [                 PART_W-1:0] occ_new_owner,
    input logic [                 PART_W-1:0] occ_old_owner,
    input logic                               data_en,
    input logic                               data_we,
    input logic [                      575:0] data_wdata,
    input logic [                       31:0] data_addr,
    input logic                               push_valid,
    input logic [                  SET_W-1:0] push_set,
    input logic                               copy_valid,
    // Responses
    input logic                               queue_push,
    input logic                               queue_ready,
    input logic [    $clog2(RSP_SLOTS+1)-1:0] slots_used,
    // Commit and init
    input logic                               commit_hold,
    input logic                               commit_drained,
    input logic                               init_done
);

  logic rst_n_q;
  logic rules_off;

  always_ff @(posedge clk) rst_n_q <= rst_n;
  assign rules_off = !rst_n || !rst_n_q;

  // ===========================================================================
  // Yield to urgent lookups of the same set
  // ===========================================================================
  // A waiting fill or walker op may be taken while an urgent lookup of its set
  // is presented only when it was already waiting at an earlier urgent take of
  // that set.
  logic fill_saw_urgent;
  logic walk_saw_urgent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_saw_urgent <= 1'b0;
      walk_saw_urgent <= 1'b0;
    end else begin
      if (!fill_valid || take_fill) fill_saw_urgent <= 1'b0;
      else if (take_op && op_urgent && (op_set == fill_set)) fill_saw_urgent <= 1'b1;
      if (!walk_valid || take_walk) walk_saw_urgent <= 1'b0;
      else if (take_op && op_urgent && (op_set == walk_set)) walk_saw_urgent <= 1'b1;
    end
  end

  a_fill_yields :
  assert property (@(posedge clk) disable iff (rules_off)
      (take_fill && op_valid && op_urgent && (op_set == fill_set)) |-> fill_saw_urgent)
  else $error("hw_l2_bank: fill taken ahead of an urgent lookup of its set");

  a_walk_yields :
  assert property (@(posedge clk) disable iff (rules_off)
      (take_walk && op_valid && op_urgent && (op_set == walk_set)) |-> walk_saw_urgent)
  else $error("hw_l2_bank: walker op taken ahead of an urgent lookup of its set");

  // ===========================================================================
  // Wait of an urgent lookup at the input
  // ===========================================================================
  // An urgent lookup is taken within nine cycles of its first presentation.
  // The count restarts when another entry is presented. It applies only when
  // no urgent lookup of its set was taken in the 32 cycles before, because a
  // fill kept by such a take may go first, only while the spare response
  // slot is free, and not behind a commit hold that began before it.
  localparam int URGENT_WAIT = 9;
  localparam int SET_QUIET = 32;

  logic               urgent_hist_valid[SET_QUIET];
  logic [  SET_W-1:0] urgent_hist_set  [SET_QUIET];
  logic               set_quiet;
  logic               urgent_new;
  logic               urgent_counted;
  logic               urgent_waiting_q;
  logic               hold_q;
  logic [ENTRY_W-1:0] urgent_entry_q;
  int                 urgent_wait;

  always_comb begin
    set_quiet = 1'b1;
    for (int k = 0; k < SET_QUIET; k++) begin
      if (urgent_hist_valid[k] && urgent_hist_set[k] == op_set) set_quiet = 1'b0;
    end
  end

  assign urgent_new = op_valid && op_urgent && !(urgent_waiting_q && urgent_entry_q == op_entry);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < SET_QUIET; k++) urgent_hist_valid[k] <= 1'b0;
      urgent_waiting_q <= 1'b0;
      hold_q           <= 1'b0;
      urgent_counted   <= 1'b0;
      urgent_wait      <= 0;
    end else begin
      for (int k = SET_QUIET - 1; k > 0; k--) begin
        urgent_hist_valid[k] <= urgent_hist_valid[k-1];
        urgent_hist_set[k]   <= urgent_hist_set[k-1];
      end
      urgent_hist_valid[0] <= take_op && op_urgent;
      urgent_hist_set[0] <= op_set;

      urgent_waiting_q <= op_valid && op_urgent && !take_op;
      hold_q <= commit_hold;
      urgent_entry_q <= op_entry;
      if (urgent_new) begin
        urgent_wait <= 1;
        urgent_counted <= set_quiet && init_done && (int'(slots_used) < RSP_SLOTS) &&
            !(commit_hold && hold_q);
      end else if (op_valid && op_urgent) begin
        urgent_wait    <= urgent_wait + 1;
        urgent_counted <= urgent_counted && (int'(slots_used) < RSP_SLOTS);
      end
    end
  end

  a_urgent_wait :
  assert property (@(posedge clk) disable iff (rules_off)
      (take_op && op_urgent && !urgent_new && urgent_counted && (int'(slots_used) < RSP_SLOTS))
      |-> (urgent_wait <= URGENT_WAIT))
  else $error("hw_l2_bank: urgent lookup taken %0d cycles after its presentation", urgent_wait);

  c_urgent_long_wait :
  cover property (@(posedge clk) disable iff (rules_off)
      take_op && op_urgent && !urgent_new && urgent_counted && (urgent_wait >= 6));

  // ===========================================================================
  // Take history
  // ===========================================================================
  localparam int DEPTH = 6;

  logic                take;
  logic [   SET_W-1:0] take_set;
  logic [   DEPTH-1:0] hist_valid;
  logic [   DEPTH-1:0] hist_op;
  logic [   SET_W-1:0] hist_set   [DEPTH];
  logic [ ENTRY_W-1:0] hist_entry [DEPTH];
  logic [NUM_WAYS-1:0] hist_mask  [DEPTH];

  assign take     = take_op || take_fill || take_walk;
  assign take_set = take_fill ? fill_set : take_walk ? walk_set : op_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hist_valid <= '0;
      hist_op    <= '0;
    end else begin
      hist_valid <= {hist_valid[DEPTH-2:0], take};
      hist_op    <= {hist_op[DEPTH-2:0], take_op};
    end
    for (int k = DEPTH - 1; k > 0; k--) begin
      hist_set[k]   <= hist_set[k-1];
      hist_entry[k] <= hist_entry[k-1];
      hist_mask[k]  <= hist_mask[k-1];
    end
    hist_set[0]   <= take_set;
    hist_entry[0] <= op_entry;
    hist_mask[0]  <= cfg_part_mask[op_partition*NUM_WAYS+:NUM_WAYS];
  end

  // ===========================================================================
  // Same-set window at the bank input
  // ===========================================================================
  // hist index k holds the op taken k+1 cycles ago
  logic window_hit;

  always_comb begin
    window_hit = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (hist_valid[k] && hist_set[k] == take_set) window_hit = 1'b1;
    end
    // An op taken five cycles ago still writes its set in this cycle
    if (hist_valid[4] && hist_set[4] == take_set &&
        ((data_we && data_en && (data_addr / NUM_WAYS) == 32'(take_set)) || (push_valid && push_set == take_set) || copy_valid))
      window_hit = 1'b1;
  end

  a_one_take :
  assert property (@(posedge clk) disable iff (rules_off) $onehot0({take_op, take_fill, take_walk}))
  else $error("hw_l2_bank: two ops taken in one cycle");

  a_window :
  assert property (@(posedge clk) disable iff (rules_off) take |-> !window_hit)
  else $error("hw_l2_bank: op of set %0d taken inside its window", take_set);

  // ===========================================================================
  // Outcomes: one per admission op, in take order, four cycles after the take
  // ===========================================================================
  a_outcome_order :
  assert property (@(posedge clk) disable iff (rules_off)
      (out_valid == hist_op[3]) && (!out_valid || out_entry == hist_entry[3]))
  else $error("hw_l2_bank: outcome out of order or missing");

  // ===========================================================================
  // Replacement confined to the requester's mask
  // ===========================================================================
  logic [NUM_WAYS-1:0] rrpv_changed;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) rrpv_changed[w] = rrpv_new[w*2+:2] != rrpv_old[w*2+:2];
  end

  a_rrpv_in_mask :
  assert property (@(posedge clk) disable iff (rules_off)
      (rrpv_we && !init_busy && hist_op[3]) |-> ((rrpv_changed & ~hist_mask[3]) == '0))
  else $error("hw_l2_bank: replacement state changed outside the mask");

  a_rrpv_lookup_only :
  assert property (@(posedge clk) disable iff (rules_off) (rrpv_we && !init_busy) |-> hist_op[3])
  else $error("hw_l2_bank: replacement written by a fill or walker op");

  // ===========================================================================
  // Installs only in a way of the owner's mask
  // ===========================================================================
  logic [NUM_WAYS-1:0] tag_changed;
  logic                install_in_mask;

  always_comb begin
    install_in_mask = 1'b1;
    for (int w = 0; w < NUM_WAYS; w++) begin
      tag_changed[w] = tag_new[w*ENT_W+:ENT_W] != tag_old[w*ENT_W+:ENT_W];
      if (tag_changed[w] && !cfg_part_mask[occ_new_owner*NUM_WAYS+w]) install_in_mask = 1'b0;
    end
  end

  a_one_way_per_tag_write :
  assert property (@(posedge clk) disable iff (rules_off) (tag_we && !init_busy) |-> $onehot0(
      tag_changed
  ))
  else $error("hw_l2_bank: tag write changed more than one way");

  a_install_in_mask :
  assert property (@(posedge clk) disable iff (rules_off)
      (occ_valid && occ_new_valid && !occ_old_valid) |-> install_in_mask)
  else $error("hw_l2_bank: line installed outside its owner's mask");

  // ===========================================================================
  // Occupancy event describes the tag write
  // ===========================================================================
  // The monitor counts lines from these events alone, so an event must carry
  // the valid bit and owner of the changed way before and after the write.
  localparam int OWN_W = ENT_W - TAG_W - 2;

  logic              old_line_valid;
  logic              new_line_valid;
  logic [PART_W-1:0] old_line_owner;
  logic [PART_W-1:0] new_line_owner;

  always_comb begin
    old_line_valid = 1'b0;
    new_line_valid = 1'b0;
    old_line_owner = '0;
    new_line_owner = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (tag_changed[w]) begin
        old_line_valid = tag_old[w*ENT_W+TAG_W+1];
        new_line_valid = tag_new[w*ENT_W+TAG_W+1];
        old_line_owner = PART_W'(tag_old[w*ENT_W+TAG_W+2+:OWN_W]);
        new_line_owner = PART_W'(tag_new[w*ENT_W+TAG_W+2+:OWN_W]);
      end
    end
  end

  a_occ_event_exact :
  assert property (@(posedge clk) disable iff (rules_off) (tag_we && !init_busy && |tag_changed) |->
      (occ_valid && occ_old_valid == old_line_valid && occ_new_valid == new_line_valid &&
       (!old_line_valid || occ_old_owner == old_line_owner) &&
       (!new_line_valid || occ_new_owner == new_line_owner)))
  else $error("hw_l2_bank: occupancy event does not match the tag write");

  a_occ_event_quiet :
  assert property (@(posedge clk) disable iff (rules_off)
      (occ_valid && !(tag_we && !init_busy && |tag_changed)) |->
      (occ_old_valid == occ_new_valid && (!occ_old_valid || occ_old_owner == occ_new_owner)))
  else $error("hw_l2_bank: occupancy event without a change of any way");

  // ===========================================================================
  // SECDED: every data write is encoded
  // ===========================================================================
  `include "hw_secded_columns.vh"

  function automatic logic [7:0] check_of(input logic [63:0] data);
    check_of = '0;
    for (int i = 0; i < SECDED_DATA_WIDTH; i++) begin
      if (data[i]) check_of ^= SECDED_COLUMNS[SECDED_CHECK_WIDTH*i+:SECDED_CHECK_WIDTH];
    end
  endfunction

  // A poisoned word carries its check code with the two low bits flipped
  logic [7:0] check_ok;

  always_comb begin
    for (int word = 0; word < 8; word++) begin
      check_ok[word] = (data_wdata[512+word*8+:8] == check_of(data_wdata[word*64+:64])) ||
          (data_wdata[512+word*8+:8] == (check_of(data_wdata[word*64+:64]) ^ 8'h03));
    end
  end

  a_data_encoded :
  assert property (@(posedge clk) disable iff (rules_off) (data_en && data_we) |-> (&check_ok[7:0]))
  else $error("hw_l2_bank: data row written without its check bits");

  // ===========================================================================
  // Response queue
  // ===========================================================================
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (rules_off) queue_push |-> queue_ready)
  else $error("hw_l2_bank: response queue overflow");

  a_slots_in_range :
  assert property (@(posedge clk) disable iff (rules_off) int'(slots_used) <= RSP_SLOTS)
  else $error("hw_l2_bank: response slots over the limit");

  // ===========================================================================
  // Initialization walk
  // ===========================================================================
  int init_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) init_cycles <= 0;
    else if (!init_done) init_cycles <= init_cycles + 1;
  end

  a_init_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      init_done
  ) |-> (init_cycles == SETS_PER_BANK))
  else $error("hw_l2_bank: init walk took %0d cycles", init_cycles);

  a_no_take_in_init :
  assert property (@(posedge clk) disable iff (rules_off) !init_done |-> !take)
  else $error("hw_l2_bank: op taken during the init walk");

  // ===========================================================================
  // Commit drain
  // ===========================================================================
  a_hold_stops_fills :
  assert property (@(posedge clk) disable iff (rules_off) commit_hold |-> !take_fill && !take_walk)
  else $error("hw_l2_bank: fill or walker op taken under a commit hold");

  a_drained_after_writes :
  assert property (@(posedge clk) disable iff (rules_off)
      commit_drained && commit_hold |-> !take && (hist_valid[3:0] == '0) || !$past(
      commit_hold
  ))
  else $error("hw_l2_bank: drained with a tag write still to come");

  a_drained_only_after_hold :
  assert property (@(posedge clk) disable iff (rules_off) commit_drained |-> $past(commit_hold))
  else $error("hw_l2_bank: drained flag without a hold in the cycle before");

endmodule

bind hw_l2_bank hw_l2_bank_chk #(
    .NUM_WAYS      (NUM_WAYS),
    .SETS_PER_BANK (SETS_PER_BANK),
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .ENTRY_W       (ENTRY_W),
    .SET_W         (SET_W),
    .PART_W        (PART_W),
    .TAG_ROW_W     (NUM_WAYS * (TAG_W + 2 + ((NUM_PARTITIONS > 1) ? $clog2(NUM_PARTITIONS) : 1))),
    .ENT_W         (TAG_W + 2 + ((NUM_PARTITIONS > 1) ? $clog2(NUM_PARTITIONS) : 1)),
    .TAG_W         (TAG_W),
    .RSP_SLOTS     (7)
) u_hw_l2_bank_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .op_valid      (s_op_valid),
    .op_urgent     (s_op_urgent),
    .fill_valid    (s_fill_op_valid),
    .walk_valid    (s_walk_valid),
    .take_op       (s_op_ready),
    .take_fill     (s_fill_op_ready),
    .take_walk     (s_walk_ready),
    .op_set        (s_op_set),
    .fill_set      (s_fill_op_set),
    .walk_set      (s_walk_set),
    .op_entry      (s_op_entry),
    .op_partition  (s_op_partition),
    .cfg_part_mask (cfg_part_mask),
    .out_valid     (m_out_valid),
    .out_entry     (m_out_entry),
    .init_busy     (u_front.init_busy_reg),
    .rrpv_we       (u_front.u_rrpv_ram.wr_en),
    .rrpv_addr     (u_front.u_rrpv_ram.wr_addr),
    .rrpv_new      (u_front.u_rrpv_ram.wr_data),
    .rrpv_old      (u_front.u_rrpv_ram.mem[u_front.u_rrpv_ram.wr_addr]),
    .tag_we        (u_front.u_tag_ram.en && u_front.u_tag_ram.we),
    .tag_new       (u_front.u_tag_ram.wdata),
    .tag_old       (u_front.u_tag_ram.mem[u_front.u_tag_ram.addr]),
    .occ_valid     (m_occ_valid),
    .occ_old_valid (m_occ_old_valid),
    .occ_new_valid (m_occ_new_valid),
    .occ_new_owner (m_occ_new_owner),
    .occ_old_owner (m_occ_old_owner),
    .data_en       (u_data_ram.en),
    .data_we       (u_data_ram.we),
    .data_wdata    (u_data_ram.wdata),
    .data_addr     (32'(u_data_ram.addr)),
    .push_valid    (m_wbb_push_valid),
    .push_set      (m_wbb_push_set),
    .copy_valid    (m_copy_valid),
    .queue_push    (u_back.u_resp.queue_push),
    .queue_ready   (u_back.u_resp.queue_ready),
    .slots_used    (u_back.u_resp.slots_used_reg),
    .commit_hold   (s_commit_hold),
    .commit_drained(s_commit_drained),
    .init_done     (m_bank_init_done)
);
