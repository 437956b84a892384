// =============================================================================
// hw_l2_ingress_chk.sv : assertions for the ingress unit
// =============================================================================

module hw_l2_ingress_chk #(
    parameter int NUM_BANKS      = 4,
    parameter int NUM_PARTITIONS = 64,
    parameter int REQ_ENTRIES    = 128,
    parameter int ENTRY_W        = 7,
    parameter int KEY_W          = 8
) (
    input logic                           clk,
    input logic                           rst_n,
    // AXI4 slave
    input logic                           s_axi_arvalid,
    input logic                           s_axi_arready,
    input logic                           s_axi_awvalid,
    input logic                           s_axi_awready,
    input logic [                    5:0] s_axi_ar_part,
    input logic [                    5:0] s_axi_aw_part,
    input logic                           s_axi_wvalid,
    input logic                           s_axi_wready,
    input logic                           s_axi_rvalid,
    input logic                           s_axi_rready,
    input logic [                    7:0] s_axi_rid,
    input logic [                  511:0] s_axi_rdata,
    input logic [                    1:0] s_axi_rresp,
    input logic                           s_axi_rlast,
    input logic                           s_axi_bvalid,
    input logic                           s_axi_bready,
    input logic [                    7:0] s_axi_bid,
    input logic [                    1:0] s_axi_bresp,
    input logic [     NUM_PARTITIONS-1:0] s_axi_part_full,
    // Internal ports
    input logic                           m_req_valid,
    input logic [            ENTRY_W-1:0] m_req_entry,
    input logic                           m_req_write,
    input logic                           m_wdata_valid,
    input logic [            ENTRY_W-1:0] m_wdata_entry,
    input logic [          NUM_BANKS-1:0] s_rsp_valid,
    input logic [          NUM_BANKS-1:0] s_rsp_ready,
    input logic [  NUM_BANKS*ENTRY_W-1:0] s_rsp_entry,
    input logic                           m_done_valid,
    input logic [            ENTRY_W-1:0] m_done_entry,
    input logic                           m_act_valid,
    input logic                           m_mon_valid,
    input logic [     NUM_PARTITIONS-1:0] cfg_latency_class,
    input logic [   8*NUM_PARTITIONS-1:0] cfg_req_limit,
    input logic [                    7:0] cfg_req_reserve,
    // Acceptance
    input logic                           accept,
    input logic                           aw_handshake,
    input logic [            ENTRY_W-1:0] alloc_entry,
    input logic [                    7:0] acc_id,
    input logic [                    5:0] acc_partition,
    input logic                           acc_counted,
    input logic                           acc_error,
    input logic                           w_order_ready,
    // Response events
    input logic                           take_valid,
    input logic [            ENTRY_W-1:0] take_entry,
    input logic                           take_sent,
    input logic                           r_send_valid,
    input logic [            ENTRY_W-1:0] r_send_entry,
    input logic                           b_send_valid,
    input logic [            ENTRY_W-1:0] b_send_entry,
    input logic                           r_free_valid,
    input logic [            ENTRY_W-1:0] r_free_entry,
    input logic                           b_free_valid,
    input logic [            ENTRY_W-1:0] b_free_entry,
    input logic [  REQ_ENTRIES*KEY_W-1:0] entry_key,
    // Table internals
    input logic [        REQ_ENTRIES-1:0] table_valid,
    input logic [              ENTRY_W:0] table_used,
    input logic [        REQ_ENTRIES-1:0] table_free,
    input logic                           table_alloc_ready,
    input logic [REQ_ENTRIES*ENTRY_W-1:0] table_rank,
    input logic                           link_valid,
    input logic [        REQ_ENTRIES-1:0] link_match,
    input logic [            ENTRY_W-1:0] r_entry
);

  // ---------------------------------------------------------------------------
  // Reference state of every entry
  // ---------------------------------------------------------------------------
  logic                  model_valid    [   REQ_ENTRIES];
  logic                  model_write    [   REQ_ENTRIES];
  logic            [7:0] model_id       [   REQ_ENTRIES];
  logic            [5:0] model_part     [   REQ_ENTRIES];
  logic                  model_counted  [   REQ_ENTRIES];
  logic                  model_error    [   REQ_ENTRIES];
  logic                  model_presented[   REQ_ENTRIES];
  logic                  model_wdata    [   REQ_ENTRIES];
  logic                  model_done     [   REQ_ENTRIES];
  logic                  model_sent     [   REQ_ENTRIES];
  longint unsigned       model_seq      [   REQ_ENTRIES];
  longint unsigned       seq;
  int                    part_count     [NUM_PARTITIONS];
  int                    used_count;
  logic                  ar_turn;

  int                    part_count_next[NUM_PARTITIONS];

  always_comb begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      part_count_next[p] = part_count[p] + int'(accept && acc_counted && int'(acc_partition) == p) -
          int'(r_free_valid && model_counted[r_free_entry] && int'(model_part[r_free_entry]) == p) -
          int'(b_free_valid && model_counted[b_free_entry] && int'(model_part[b_free_entry]) == p);
    end
  end

  // The properties are disabled on the reset sampled at the clock edge. The
  // disable condition is read after the edge's nonblocking updates, so a
  // reset released at that edge would otherwise enable a check of values
  // sampled in reset.
  logic rst_n_seen;

  always_ff @(posedge clk) rst_n_seen <= rst_n;

  logic ar_handshake;
  logic r_handshake;
  logic b_handshake;

  assign ar_handshake = s_axi_arvalid && s_axi_arready;
  assign r_handshake  = s_axi_rvalid && s_axi_rready;
  assign b_handshake  = s_axi_bvalid && s_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        model_valid[e]     <= 1'b0;
        model_presented[e] <= 1'b0;
        model_wdata[e]     <= 1'b0;
        model_done[e]      <= 1'b0;
        model_sent[e]      <= 1'b0;
      end
      for (int p = 0; p < NUM_PARTITIONS; p++) part_count[p] <= 0;
      used_count <= 0;
      seq        <= 0;
      ar_turn    <= 1'b1;
    end else begin
      if (r_free_valid) model_valid[r_free_entry] <= 1'b0;
      if (b_free_valid) model_valid[b_free_entry] <= 1'b0;
      for (int p = 0; p < NUM_PARTITIONS; p++) part_count[p] <= part_count_next[p];
      if (accept) begin
        model_valid[alloc_entry]     <= 1'b1;
        model_write[alloc_entry]     <= aw_handshake;
        model_id[alloc_entry]        <= acc_id;
        model_part[alloc_entry]      <= acc_partition;
        model_counted[alloc_entry]   <= acc_counted;
        model_error[alloc_entry]     <= acc_error;
        model_presented[alloc_entry] <= 1'b0;
        model_wdata[alloc_entry]     <= 1'b0;
        model_done[alloc_entry]      <= 1'b0;
        model_sent[alloc_entry]      <= 1'b0;
        model_seq[alloc_entry]       <= seq;
        seq                          <= seq + 1;
      end
      // The turn passes to the other channel when it is valid, and moves to
      // the only valid channel when nothing is taken
      if (ar_handshake) ar_turn <= !s_axi_awvalid;
      else if (aw_handshake) ar_turn <= s_axi_arvalid;
      else if (s_axi_arvalid != s_axi_awvalid) ar_turn <= s_axi_arvalid;
      used_count <= used_count + int'(accept) - int'(r_free_valid) - int'(b_free_valid);
      if (m_req_valid) model_presented[m_req_entry] <= 1'b1;
      if (m_wdata_valid) model_wdata[m_wdata_entry] <= 1'b1;
      if (m_done_valid) model_done[m_done_entry] <= 1'b1;
      if (r_send_valid) model_sent[r_send_entry] <= 1'b1;
      if (b_send_valid) model_sent[b_send_entry] <= 1'b1;
    end
  end

  // Oldest unsent entry of a channel and ID
  function automatic logic older_unsent(input int entry);
    logic found;
    found = 1'b0;
    for (int e = 0; e < REQ_ENTRIES; e++) begin
      if (e != entry && model_valid[e] && !model_sent[e] && model_write[e] == model_write[entry] &&
          model_id[e] == model_id[entry] && model_seq[e] < model_seq[entry]) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axi_arready && !s_axi_awready && !s_axi_wready)
  else $error("ingress: ready high in reset");

  a_no_response_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axi_rvalid && !s_axi_bvalid && s_axi_part_full == '0)
  else $error("ingress: response or flag in reset");

  a_no_bank_take_in_reset :
  assert property (@(posedge clk) !rst_n |-> s_rsp_ready == '0)
  else $error("ingress: bank response taken in reset");

  // ---------------------------------------------------------------------------
  // Acceptance
  // ---------------------------------------------------------------------------
  a_one_request_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) !(ar_handshake && aw_handshake))
  else $error("ingress: AR and AW accepted together");

  a_alternation :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      s_axi_arvalid && s_axi_awvalid && accept |-> ar_handshake == ar_turn)
  else $error("ingress: AR/AW alternation broken");

  a_ready_needs_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      used_count == REQ_ENTRIES |-> !s_axi_arready && !s_axi_awready)
  else $error("ingress: request accepted with the table full");

  // Ready whenever an entry is free after the previous cycle's handshakes and
  // releases, on the channel that has the turn only
  a_ready_when_free :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) used_count < REQ_ENTRIES |->
      s_axi_arready == ar_turn && s_axi_awready == !ar_turn)
  else $error("ingress: ready low with %0d free entries", REQ_ENTRIES - used_count);

  a_one_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) !(s_axi_arready && s_axi_awready))
  else $error("ingress: ARREADY and AWREADY high together");

  a_entry_not_allocated_twice :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) accept |-> !model_valid[alloc_entry])
  else $error("ingress: entry %0d allocated while in use", alloc_entry);

  a_w_order_room :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) aw_handshake |-> w_order_ready)
  else $error("ingress: W order FIFO full at AW");

  a_error_not_presented :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) accept && acc_error |=> !m_req_valid && !m_act_valid && !m_mon_valid)
  else $error("ingress: refused request presented");

  a_good_presented :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) accept && !acc_error |=> m_req_valid && m_req_entry == $past(
      alloc_entry
  ))
  else $error("ingress: request not presented in the next cycle");

  a_request_channel :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      m_req_valid |-> model_valid[m_req_entry] && !model_presented[m_req_entry] &&
      m_req_write == model_write[m_req_entry])
  else $error("ingress: presented request differs from the accepted one");

  a_release_on_handshake :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      b_free_valid == b_handshake && (r_free_valid == (r_handshake && s_axi_rlast)))
  else $error("ingress: entry released without its last handshake");

  a_mon_within_act :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) m_mon_valid |-> m_act_valid && m_req_valid)
  else $error("ingress: monitor feed without a request");

  a_wdata_after_request :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      m_wdata_valid |-> model_valid[m_wdata_entry] && model_write[m_wdata_entry] && !model_wdata[m_wdata_entry] &&
      (model_presented[m_wdata_entry] || (m_req_valid && m_req_entry == m_wdata_entry)))
  else $error("ingress: W beat of entry %0d reported out of turn", m_wdata_entry);

  // ---------------------------------------------------------------------------
  // Free count and ages
  // ---------------------------------------------------------------------------
  logic [REQ_ENTRIES-1:0] model_valid_vector;
  logic [REQ_ENTRIES-1:0] rank_seen;
  logic                   rank_clash;

  always_comb begin
    rank_seen  = '0;
    rank_clash = 1'b0;
    for (int e = 0; e < REQ_ENTRIES; e++) begin
      model_valid_vector[e] = model_valid[e];
      if (model_valid[e]) begin
        if (rank_seen[table_rank[e*ENTRY_W+:ENTRY_W]]) rank_clash = 1'b1;
        rank_seen[table_rank[e*ENTRY_W+:ENTRY_W]] = 1'b1;
      end
    end
  end

  a_table_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) table_valid == model_valid_vector)
  else $error("ingress: table valid bits differ from the accepted and released entries");

  a_used_count :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) int'(table_used) == used_count)
  else $error("ingress: used count %0d, expected %0d", table_used, used_count);

  a_free_consistent :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) $countones(
      table_free
  ) + int'(table_alloc_ready) + used_count == REQ_ENTRIES && (table_free & table_valid) == '0)
  else $error("ingress: free set inconsistent with the used count");

  a_ranks_unique :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) !rank_clash && (rank_seen == model_valid_vector ||
      $countones(
      rank_seen
  ) == used_count))
  else $error("ingress: entry ranks are not a permutation");

  a_link_single_tail :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) link_valid |-> $onehot0(
      link_match
  ))
  else $error("ingress: two tails for one ID and channel");

  // ---------------------------------------------------------------------------
  // Bank responses and completions
  // ---------------------------------------------------------------------------
  a_take_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) $onehot0(
      s_rsp_ready
  ) && ((s_rsp_ready & ~s_rsp_valid) == '0))
  else $error("ingress: bank response take malformed");

  a_take_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) (s_rsp_valid != '0) |-> (s_rsp_ready != '0))
  else $error("ingress: no bank response taken while one is valid");

  a_take_presented :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      take_valid |-> model_valid[take_entry] && model_presented[take_entry] && !model_done[take_entry] &&
      (!model_write[take_entry] || model_wdata[take_entry]))
  else $error("ingress: response for entry %0d not expected", take_entry);

  generate
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_priority
      logic [ENTRY_W-1:0] entry;
      assign entry = s_rsp_entry[b*ENTRY_W+:ENTRY_W];

      a_take_best :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
          s_rsp_valid[b] && take_valid |->
          entry_key[entry*KEY_W+:KEY_W] <= entry_key[take_entry*KEY_W+:KEY_W])
      else $error("ingress: bank %0d response passed over for a lower priority one", b);
    end
  endgenerate

  a_done_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) take_valid |=> m_done_valid && m_done_entry == $past(
      take_entry
  ))
  else $error("ingress: taken response not reported");

  a_done_only_after_take :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) m_done_valid |-> $past(
      take_valid
  ))
  else $error("ingress: completion without a taken response");

  // Each channel has a property of its own. Verilator ignores the disable
  // condition of an "and" of two implications when both antecedents hold, so
  // a random start state fired the joined form under reset.
  a_r_release_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      r_free_valid |-> !model_presented[r_free_entry] || model_done[r_free_entry] ||
      (m_done_valid && m_done_entry == r_free_entry))
  else $error("ingress: entry released before its completion");

  a_b_release_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      b_free_valid |-> !model_presented[b_free_entry] || model_done[b_free_entry] ||
      (m_done_valid && m_done_entry == b_free_entry))
  else $error("ingress: entry released before its completion");

  a_error_never_done :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) take_valid |-> !model_error[take_entry])
  else $error("ingress: bank response for a refused request");

  // ---------------------------------------------------------------------------
  // Response order
  // ---------------------------------------------------------------------------
  a_r_send_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) r_send_valid |-> !older_unsent(
      int'(r_send_entry)
  ))
  else $error("ingress: R of entry %0d sent ahead of an older one of its ID", r_send_entry);

  a_b_send_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) b_send_valid |-> !older_unsent(
      int'(b_send_entry)
  ))
  else $error("ingress: B of entry %0d sent ahead of an older one of its ID", b_send_entry);

  a_bypass_head :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) take_valid && take_sent |-> !older_unsent(
      int'(take_entry)
  ))
  else $error("ingress: bypass of entry %0d that is not the oldest of its ID", take_entry);

  a_r_channel_match :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      r_send_valid |-> !model_write[r_send_entry] && model_valid[r_send_entry] && !model_sent[r_send_entry])
  else $error("ingress: R sent for a write, a free entry or twice");

  a_b_channel_match :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      b_send_valid |-> model_write[b_send_entry] && model_valid[b_send_entry] && !model_sent[b_send_entry])
  else $error("ingress: B sent for a read, a free entry or twice");

  a_r_beats_together :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      r_handshake && !s_axi_rlast |=> s_axi_rvalid && r_entry == $past(
      r_entry
  ) && s_axi_rid == $past(
      s_axi_rid
  ))
  else $error("ingress: beats of an R burst split");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) s_axi_rvalid && !s_axi_rready |=>
      s_axi_rvalid && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rlast
  ))
  else $error("ingress: R changed under backpressure");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) s_axi_bvalid && !s_axi_bready |=>
      s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ))
  else $error("ingress: B changed under backpressure");

  a_w_needs_aw :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) s_axi_wready |-> used_count > 0)
  else $error("ingress: WREADY with no write outstanding");

  // ---------------------------------------------------------------------------
  // Partition flow control
  // ---------------------------------------------------------------------------
  // Counts after the handshakes of the previous cycle, against the configuration
  // seen in that cycle
  logic [NUM_PARTITIONS-1:0] full_expected;
  logic                      full_checked;
  int                        used_next;

  assign used_next = used_count + int'(accept) - int'(r_free_valid) - int'(b_free_valid);

  always_ff @(posedge clk) begin
    full_checked <= rst_n;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      full_expected[p] <= (part_count_next[p] + 2 >= int'(cfg_req_limit[p*8+:8])) ||
          (!cfg_latency_class[p] && (REQ_ENTRIES - used_next <= int'(cfg_req_reserve) + 2));
    end
  end

  a_part_full_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) full_checked |-> s_axi_part_full == full_expected)
  else $error("ingress: s_axi_part_full %h, expected %h", s_axi_part_full, full_expected);

  // ---------------------------------------------------------------------------
  // Request table limits under a sender that keeps the flag rule
  // ---------------------------------------------------------------------------
  logic       ar_presented;
  logic       aw_presented;
  logic [5:0] ar_part;
  logic [5:0] aw_part;
  logic       ar_breaks;
  logic       aw_breaks;
  logic       ar_waits;
  logic       aw_waits;

  assign ar_part = s_axi_ar_part;
  assign aw_part = s_axi_aw_part;
  assign ar_breaks = s_axi_arvalid && !ar_presented && int'(ar_part) < NUM_PARTITIONS &&
      s_axi_part_full[ar_part];
  assign aw_breaks = s_axi_awvalid && !aw_presented && int'(aw_part) < NUM_PARTITIONS &&
      s_axi_part_full[aw_part];
  assign ar_waits = s_axi_arvalid && ar_presented;
  assign aw_waits = s_axi_awvalid && aw_presented;

  logic [  NUM_PARTITIONS-1:0] latency_q;
  logic [8*NUM_PARTITIONS-1:0] limit_q;
  logic [                 7:0] reserve_q;

  always_ff @(posedge clk) begin
    latency_q <= cfg_latency_class;
    limit_q   <= cfg_req_limit;
    reserve_q <= cfg_req_reserve;
  end

  // A partition's entries plus its requests waiting on AR and AW stay within
  // an unchanged limit while its new requests wait for a clear flag. The check
  // is armed while that sum is within the limit, until the limit changes or a
  // new request ignores its flag. Each setting is compared with its copy of
  // the previous cycle, because the flags follow the settings a cycle late.
  logic [NUM_PARTITIONS-1:0] limit_armed;
  logic [NUM_PARTITIONS-1:0] limit_kept;
  logic [NUM_PARTITIONS-1:0] limit_broken;
  int                        part_waiting [NUM_PARTITIONS];

  always_comb begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      part_waiting[p] = int'(ar_waits && int'(ar_part) == p) + int'(aw_waits && int'(aw_part) == p);
      limit_armed[p] = (cfg_req_limit[p*8+:8] == limit_q[p*8+:8]) &&
          (limit_kept[p] || (part_count[p] + part_waiting[p] <= int'(cfg_req_limit[p*8+:8])));
      limit_broken[p] = (ar_breaks && int'(ar_part) == p) || (aw_breaks && int'(aw_part) == p);
    end
  end

  // The reserve is checked on each request that was presented with its flag
  // clear, with the reserve and the latency classes unchanged from the cycle
  // before it was presented until its acceptance.
  logic ar_clean;
  logic aw_clean;
  logic ar_clean_reg;
  logic aw_clean_reg;
  logic reserve_steady;

  assign reserve_steady = cfg_req_reserve == reserve_q && cfg_latency_class == latency_q;
  assign ar_clean = reserve_steady && (ar_presented ? ar_clean_reg : !ar_breaks);
  assign aw_clean = reserve_steady && (aw_presented ? aw_clean_reg : !aw_breaks);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_presented <= 1'b0;
      aw_presented <= 1'b0;
      ar_clean_reg <= 1'b0;
      aw_clean_reg <= 1'b0;
      limit_kept   <= '0;
    end else begin
      ar_presented <= s_axi_arvalid && !s_axi_arready;
      aw_presented <= s_axi_awvalid && !s_axi_awready;
      ar_clean_reg <= ar_clean;
      aw_clean_reg <= aw_clean;
      limit_kept   <= limit_armed & ~limit_broken;
    end
  end

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_limit
    a_part_limit :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        limit_armed[p] |-> part_count[p] <= int'(cfg_req_limit[p*8+:8]))
    else
      $error(
          "ingress: partition %0d holds %0d entries, limit %0d",
          p,
          part_count[p],
          cfg_req_limit[p*8+:8]
      );
  end

  a_reserve_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      accept && acc_counted && !cfg_latency_class[acc_partition] && (aw_handshake ? aw_clean : ar_clean) |->
      REQ_ENTRIES - used_next >= int'(cfg_req_reserve))
  else $error("ingress: partition %0d took a reserved entry", acc_partition);

  c_limit_armed_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) (limit_armed & s_axi_part_full) != '0);
  c_reserve_armed_edge :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      accept && acc_counted && !cfg_latency_class[acc_partition] && (aw_handshake ? aw_clean : ar_clean) &&
      cfg_req_reserve != 0 && REQ_ENTRIES - used_next == int'(cfg_req_reserve) + 1);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_table_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) used_count == REQ_ENTRIES);
  c_bypass_r :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) take_valid && take_sent && !model_write[take_entry]);
  c_bypass_b :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) take_valid && take_sent && model_write[take_entry]);
  c_buffered :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) take_valid && !take_sent);
  c_two_releases :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) r_free_valid && b_free_valid);
  c_bank_collision :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) !$onehot0(s_rsp_valid));
  c_part_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) s_axi_part_full != '0);
  c_error_burst :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) r_handshake && !s_axi_rlast);
  c_w_stall :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) s_axi_wvalid && !s_axi_wready);

endmodule

bind hw_l2_ingress hw_l2_ingress_chk #(
    .NUM_BANKS     (NUM_BANKS),
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .REQ_ENTRIES   (REQ_ENTRIES),
    .ENTRY_W       (ENTRY_W),
    .KEY_W         (ENTRY_W + 1)
) u_hw_l2_ingress_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axi_arvalid    (s_axi_arvalid),
    .s_axi_arready    (s_axi_arready),
    .s_axi_awvalid    (s_axi_awvalid),
    .s_axi_ar_part    (s_axi_aruser[`HW_L2_USER_PART_LSB+:6]),
    .s_axi_aw_part    (s_axi_awuser[`HW_L2_USER_PART_LSB+:6]),
    .s_axi_awready    (s_axi_awready),
    .s_axi_wvalid     (s_axi_wvalid),
    .s_axi_wready     (s_axi_wready),
    .s_axi_rvalid     (s_axi_rvalid),
    .s_axi_rready     (s_axi_rready),
    .s_axi_rid        (s_axi_rid),
    .s_axi_rdata      (s_axi_rdata),
    .s_axi_rresp      (s_axi_rresp),
    .s_axi_rlast      (s_axi_rlast),
    .s_axi_bvalid     (s_axi_bvalid),
    .s_axi_bready     (s_axi_bready),
    .s_axi_bid        (s_axi_bid),
    .s_axi_bresp      (s_axi_bresp),
    .s_axi_part_full  (s_axi_part_full),
    .m_req_valid      (m_req_valid),
    .m_req_entry      (m_req_entry),
    .m_req_write      (m_req_write),
    .m_wdata_valid    (m_wdata_valid),
    .m_wdata_entry    (m_wdata_entry),
    .s_rsp_valid      (s_rsp_valid),
    .s_rsp_ready      (s_rsp_ready),
    .s_rsp_entry      (s_rsp_entry),
    .m_done_valid     (m_done_valid),
    .m_done_entry     (m_done_entry),
    .m_act_valid      (m_act_valid),
    .m_mon_valid      (m_mon_valid),
    .cfg_latency_class(cfg_latency_class),
    .cfg_req_limit    (cfg_req_limit),
    .cfg_req_reserve  (cfg_req_reserve),
    .accept           (accept),
    .aw_handshake     (aw_handshake),
    .alloc_entry      (alloc_entry),
    .acc_id           (acc_id),
    .acc_partition    (acc_partition),
    .acc_counted      (acc_counted),
    .acc_error        (acc_error),
    .w_order_ready    (w_order_ready),
    .take_valid       (take_valid),
    .take_entry       (take_entry),
    .take_sent        (take_sent),
    .r_send_valid     (r_send_valid),
    .r_send_entry     (r_send_entry),
    .b_send_valid     (b_send_valid),
    .b_send_entry     (b_send_entry),
    .r_free_valid     (r_free_valid),
    .r_free_entry     (r_free_entry),
    .b_free_valid     (b_free_valid),
    .b_free_entry     (b_free_entry),
    .entry_key        (entry_key),
    .table_valid      (u_table.valid_reg),
    .table_used       (u_table.used_reg),
    .table_free       (u_table.free_reg),
    .table_alloc_ready(u_table.alloc_ready_reg),
    .table_rank       (u_table.rank_reg),
    .link_valid       (u_table.link_valid_reg),
    .link_match       (u_table.link_match),
    .r_entry          (u_resp.r_entry_reg)
);
