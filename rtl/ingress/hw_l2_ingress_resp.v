// =============================================================================
// hw_l2_ingress_resp.v : bank responses, response buffer, R and B channels
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_ingress_resp #(
    parameter integer NUM_BANKS   = 4,
    parameter integer REQ_ENTRIES = 128,
    // Derived widths
    parameter integer BANK_W      = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1,
    parameter integer ENTRY_W     = $clog2(REQ_ENTRIES),
    parameter integer KEY_W       = ENTRY_W + 1,
    parameter integer ID_W        = `HW_L2_S_ID_W,
    parameter integer DATA_W      = `HW_L2_S_DATA_W
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // Bank responses
    input  wire [          NUM_BANKS-1:0] s_rsp_valid,
    output wire [          NUM_BANKS-1:0] s_rsp_ready,
    input  wire [  NUM_BANKS*ENTRY_W-1:0] s_rsp_entry,
    input  wire [        NUM_BANKS*2-1:0] s_rsp_resp,
    input  wire [   NUM_BANKS*DATA_W-1:0] s_rsp_data,
    // Completions
    output wire                           m_done_valid,
    output wire [            ENTRY_W-1:0] m_done_entry,
    // Entry state
    input  wire [        REQ_ENTRIES-1:0] entry_write,
    input  wire [        REQ_ENTRIES-1:0] entry_error,
    input  wire [        REQ_ENTRIES-1:0] entry_head,
    input  wire [   REQ_ENTRIES*ID_W-1:0] entry_id,
    input  wire [      REQ_ENTRIES*8-1:0] entry_len,
    input  wire [      REQ_ENTRIES*2-1:0] entry_resp,
    input  wire [  REQ_ENTRIES*KEY_W-1:0] entry_key,
    input  wire [  REQ_ENTRIES*KEY_W-1:0] entry_key_next,
    input  wire [  REQ_ENTRIES*KEY_W-1:0] entry_order,
    input  wire [        REQ_ENTRIES-1:0] r_candidate,
    input  wire [        REQ_ENTRIES-1:0] b_candidate,
    input  wire [        REQ_ENTRIES-1:0] entry_waiting,
    input  wire [        REQ_ENTRIES-1:0] entry_succ_valid,
    input  wire [REQ_ENTRIES*ENTRY_W-1:0] entry_succ,
    // Events to the table
    output wire                           take_valid,
    output wire [            ENTRY_W-1:0] take_entry,
    output wire [                    1:0] take_resp,
    output wire                           take_sent,
    output wire                           r_pick_valid,
    output wire [            ENTRY_W-1:0] r_pick_entry,
    output wire                           r_queue_valid,
    output wire [            ENTRY_W-1:0] r_queue_entry,
    output wire                           r_send_valid,
    output wire [            ENTRY_W-1:0] r_send_entry,
    output wire                           r_free_valid,
    output wire [            ENTRY_W-1:0] r_free_entry,
    output wire                           b_pick_valid,
    output wire [            ENTRY_W-1:0] b_pick_entry,
    output wire                           b_queue_valid,
    output wire [            ENTRY_W-1:0] b_queue_entry,
    output wire                           b_send_valid,
    output wire [            ENTRY_W-1:0] b_send_entry,
    output wire                           b_free_valid,
    output wire [            ENTRY_W-1:0] b_free_entry,
    // AXI4 R and B
    output wire                           s_axi_rvalid,
    input  wire                           s_axi_rready,
    output wire [               ID_W-1:0] s_axi_rid,
    output wire [             DATA_W-1:0] s_axi_rdata,
    output wire [                    1:0] s_axi_rresp,
    output wire                           s_axi_rlast,
    output wire                           s_axi_bvalid,
    input  wire                           s_axi_bready,
    output wire [               ID_W-1:0] s_axi_bid,
    output wire [                    1:0] s_axi_bresp
);

  // ---------------------------------------------------------------------------
  // Bank response select
  // ---------------------------------------------------------------------------
  // Entry fields are looked up per bank before the select, to keep the lookup
  // off the path from the select to the R and B registers.
  wire [NUM_BANKS*KEY_W-1:0] bank_key;
  wire [ NUM_BANKS*ID_W-1:0] bank_id;
  wire [      NUM_BANKS-1:0] bank_write;
  wire [      NUM_BANKS-1:0] bank_r_head;
  wire [      NUM_BANKS-1:0] bank_b_head;

  // Best buffered responses, from the picks below
  wire                       r_best_valid;
  wire [        ENTRY_W-1:0] r_best_entry;
  wire [          KEY_W-1:0] r_best_key;
  wire                       b_best_valid;
  wire [        ENTRY_W-1:0] b_best_entry;
  wire [          KEY_W-1:0] b_best_key;

  // An in-order response bypasses the buffer only when no buffered response
  // of its channel comes before it, so the bypass never overtakes the order.
  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      wire [ENTRY_W-1:0] entry;
      wire               r_first;
      wire               b_first;

      assign entry                    = s_rsp_entry[b*ENTRY_W+:ENTRY_W];
      assign bank_key[b*KEY_W+:KEY_W] = entry_key[entry*KEY_W+:KEY_W];
      assign bank_id[b*ID_W+:ID_W]    = entry_id[entry*ID_W+:ID_W];
      assign bank_write[b]            = entry_write[entry];

      assign r_first                  = !r_best_valid || (bank_key[b*KEY_W+:KEY_W] > r_best_key);
      assign b_first                  = !b_best_valid || (bank_key[b*KEY_W+:KEY_W] > b_best_key);
      assign bank_r_head[b]           = entry_head[entry] && !bank_write[b] && r_first;
      assign bank_b_head[b]           = entry_head[entry] && bank_write[b] && b_first;
    end
  endgenerate

  wire               sel_valid;
  // verilator lint_off UNUSEDSIGNAL
  // A one-bank build needs no select
  wire [ BANK_W-1:0] sel_bank;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // The winning key is not used past the select: the bypass reads the class
  // bit of each bank
  wire [  KEY_W-1:0] sel_key;
  // verilator lint_on UNUSEDSIGNAL
  wire [ENTRY_W-1:0] sel_entry;
  wire [   ID_W-1:0] sel_id;
  wire               sel_write;
  wire               sel_b_head;
  wire [        1:0] sel_resp;
  wire [ DATA_W-1:0] sel_data;

  hw_l2_ingress_oldest #(
      .N      (NUM_BANKS),
      .KEY_W  (KEY_W),
      .INDEX_W(BANK_W)
  ) u_bank_select (
      .valid     (s_rsp_valid),
      .key       (bank_key),
      .best_valid(sel_valid),
      .best_index(sel_bank),
      .best_key  (sel_key)
  );

  // The ready outputs compare every pair of banks at once. They are kept
  // apart from the tree above, whose select drives the wide data muxes, so
  // the outputs do not wait behind that fanout.
  wire [NUM_BANKS-1:0] bank_wins;

  genvar o;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank_wins
      wire [NUM_BANKS-1:0] beaten_by;

      for (o = 0; o < NUM_BANKS; o = o + 1) begin : g_other
        if (o < b) begin : g_lower
          assign beaten_by[o] = s_rsp_valid[o] && (bank_key[o*KEY_W+:KEY_W] >= bank_key[b*KEY_W+:KEY_W]);
        end else if (o > b) begin : g_higher
          assign beaten_by[o] = s_rsp_valid[o] && (bank_key[o*KEY_W+:KEY_W] > bank_key[b*KEY_W+:KEY_W]);
        end else begin : g_self
          assign beaten_by[o] = 1'b0;
        end
      end

      assign bank_wins[b] = s_rsp_valid[b] && !(|beaten_by);
    end
  endgenerate

  generate
    if (NUM_BANKS == 1) begin : g_one_bank
      assign sel_entry = s_rsp_entry;
      assign sel_id    = bank_id;
      assign sel_write = bank_write[0];
      assign sel_b_head = bank_b_head[0];
      assign sel_resp  = s_rsp_resp;
      assign sel_data  = s_rsp_data;
    end else begin : g_banks
      assign sel_entry = s_rsp_entry[sel_bank*ENTRY_W+:ENTRY_W];
      assign sel_id    = bank_id[sel_bank*ID_W+:ID_W];
      assign sel_write = bank_write[sel_bank];
      assign sel_b_head = bank_b_head[sel_bank];
      assign sel_resp  = s_rsp_resp[sel_bank*2+:2];
      assign sel_data  = s_rsp_data[sel_bank*DATA_W+:DATA_W];
    end
  endgenerate

  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_ready
      assign s_rsp_ready[b] = rst_n && bank_wins[b];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // R output register
  // ---------------------------------------------------------------------------
  // ID, response code and last flag are registered with the data, so no
  // R output waits behind an entry lookup.
  reg                r_valid_reg;
  reg  [ENTRY_W-1:0] r_entry_reg;
  reg  [        7:0] r_beats_reg;
  reg                r_last_reg;
  reg  [   ID_W-1:0] r_id_reg;
  reg  [        1:0] r_resp_reg;
  reg  [ DATA_W-1:0] r_data_reg;

  wire               r_last;
  wire               r_handshake;
  wire               r_open;

  assign r_last      = r_last_reg;
  assign r_handshake = s_axi_rvalid && s_axi_rready;
  assign r_open      = !r_valid_reg || (s_axi_rready && r_last);

  // ---------------------------------------------------------------------------
  // R drain: pick, buffer read, data
  // ---------------------------------------------------------------------------
  // While the data stage cannot move to the R register, its row is read again
  // every cycle, so the buffer output never has to hold.
  reg                rq_valid_reg;
  reg  [ENTRY_W-1:0] rq_entry_reg;
  reg                dq_valid_reg;
  reg  [ENTRY_W-1:0] dq_entry_reg;

  wire [ENTRY_W-1:0] r_chain_entry;
  wire [  KEY_W-1:0] r_chain_key;
  wire               r_chain_valid;
  wire               r_fire;
  wire [ENTRY_W-1:0] r_fire_entry;
  wire               dq_load;
  wire               dq_stall;
  wire               r_bypass;

  wire               rrb_rd_en;
  wire [ENTRY_W-1:0] rrb_rd_addr;
  wire [ DATA_W-1:0] rrb_rd_data;
  wire               rrb_wr_en;

  hw_l2_ingress_pick #(
      .ENTRIES(REQ_ENTRIES),
      .KEY_W  (KEY_W),
      .ENTRY_W(ENTRY_W)
  ) u_r_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .candidate (r_candidate),
      .order     (entry_order),
      .key_next  (entry_key_next),
      .fire      (r_fire),
      .fire_entry(r_fire_entry),
      .pick_valid(r_best_valid),
      .pick_entry(r_best_entry),
      .pick_key  (r_best_key)
  );

  // The waiting successor of the entry in the read stage is not yet seen by
  // the pick. It goes next when it comes before the pick's winner, so one
  // ID's buffered responses can leave at one per cycle.
  assign r_chain_entry = entry_succ[rq_entry_reg*ENTRY_W+:ENTRY_W];
  assign r_chain_key = entry_key[r_chain_entry*KEY_W+:KEY_W];
  assign r_chain_valid = rq_valid_reg && entry_succ_valid[rq_entry_reg] &&
      entry_waiting[r_chain_entry] && (!r_best_valid || (r_chain_key > r_best_key));

  // Nothing is fired while a multi-beat error response is in the drain or
  // has more than two beats left, so no response is committed to the drain
  // long before the R channel can take it. The priority is then applied
  // when the channel is nearly free.
  wire rq_long;
  wire dq_long;
  wire r_hold;

  assign rq_long = entry_error[rq_entry_reg] && (entry_len[rq_entry_reg*8+:8] != 8'd0);
  assign dq_long = entry_error[dq_entry_reg] && (entry_len[dq_entry_reg*8+:8] != 8'd0);
  assign r_hold = (rq_valid_reg && rq_long) || (dq_valid_reg && dq_long) ||
      (r_valid_reg && (r_beats_reg > 8'd2));

  // A bypass waits while the drain holds an entry already fired, unless the
  // bypass is latency-class and the drain holds none. The passed entries
  // then wait a cycle in the drain. The bypass takes its bank from the
  // pairwise compare of the ready outputs, which names the same bank as the
  // select tree in fewer levels.
  wire [NUM_BANKS-1:0] bank_latency;
  wire                 win_r_head;
  wire                 sel_latency;

  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank_latency
      assign bank_latency[b] = bank_key[b*KEY_W+KEY_W-1];
    end
  endgenerate

  assign win_r_head  = |(bank_wins & bank_r_head);
  assign sel_latency = |(bank_wins & bank_latency);
  wire drain_latency = (rq_valid_reg && entry_key[rq_entry_reg*KEY_W+KEY_W-1]) ||
      (dq_valid_reg && entry_key[dq_entry_reg*KEY_W+KEY_W-1]);
  wire drain_busy = dq_valid_reg || rq_valid_reg;

  assign r_bypass = win_r_head && r_open &&
      (!drain_busy || (sel_latency && !drain_latency && !r_hold));
  assign dq_load = dq_valid_reg && r_open && !r_bypass;
  assign dq_stall = dq_valid_reg && !dq_load;
  assign r_fire = (r_chain_valid || r_best_valid) && !(rq_valid_reg && dq_stall) && !r_hold;
  assign r_fire_entry = r_chain_valid ? r_chain_entry : r_best_entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_valid_reg <= 1'b0;
      dq_valid_reg <= 1'b0;
    end else begin
      if (!dq_stall) begin
        dq_valid_reg <= rq_valid_reg;
      end
      if (r_fire) begin
        rq_valid_reg <= 1'b1;
      end else if (!dq_stall) begin
        rq_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!dq_stall) begin
      dq_entry_reg <= rq_entry_reg;
    end
    if (r_fire) begin
      rq_entry_reg <= r_fire_entry;
    end
  end

  // Read response buffer
  assign rrb_rd_en   = dq_stall || rq_valid_reg;
  assign rrb_rd_addr = dq_stall ? dq_entry_reg : rq_entry_reg;
  assign rrb_wr_en   = sel_valid && !sel_write && !r_bypass;

  hw_ram_1r1w #(
      .WIDTH     (DATA_W),
      .DEPTH     (REQ_ENTRIES),
      .ADDR_WIDTH(ENTRY_W)
  ) u_rrb (
      .clk    (clk),
      .rd_en  (rrb_rd_en),
      .rd_addr(rrb_rd_addr),
      .rd_data(rrb_rd_data),
      .wr_en  (rrb_wr_en),
      .wr_addr(sel_entry),
      .wr_data(sel_data)
  );

  // R register load and beat count
  wire dq_error;

  assign dq_error = entry_error[dq_entry_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else if (r_bypass || dq_load) begin
      r_valid_reg <= 1'b1;
    end else if (r_handshake && r_last) begin
      r_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (r_bypass) begin
      r_entry_reg <= sel_entry;
      r_beats_reg <= 8'd0;
      r_last_reg  <= 1'b1;
      r_id_reg    <= sel_id;
      r_resp_reg  <= sel_resp;
      r_data_reg  <= sel_data;
    end else if (dq_load) begin
      r_entry_reg <= dq_entry_reg;
      r_beats_reg <= dq_error ? entry_len[dq_entry_reg*8+:8] : 8'd0;
      r_last_reg  <= !dq_error || (entry_len[dq_entry_reg*8+:8] == 8'd0);
      r_id_reg    <= entry_id[dq_entry_reg*ID_W+:ID_W];
      r_resp_reg  <= entry_resp[dq_entry_reg*2+:2];
      r_data_reg  <= dq_error ? {DATA_W{1'b0}} : rrb_rd_data;
    end else if (r_handshake && !r_last) begin
      r_beats_reg <= r_beats_reg - 8'd1;
      r_last_reg  <= (r_beats_reg == 8'd1);
    end
  end

  // The reset gate on the valid outputs is kept, because a port must not
  // offer a transfer in the cycle its reset is asserted.
  assign s_axi_rvalid  = rst_n && r_valid_reg;
  assign s_axi_rid     = r_id_reg;
  assign s_axi_rdata   = r_data_reg;
  assign s_axi_rresp   = r_resp_reg;
  assign s_axi_rlast   = r_last;

  assign r_pick_valid  = r_fire;
  assign r_pick_entry  = r_fire_entry;
  assign r_queue_valid = rq_valid_reg;
  assign r_queue_entry = rq_entry_reg;
  assign r_send_valid  = r_bypass || dq_load;
  assign r_send_entry  = r_bypass ? sel_entry : dq_entry_reg;
  assign r_free_valid  = r_handshake && r_last;
  assign r_free_entry  = r_entry_reg;

  // ---------------------------------------------------------------------------
  // B channel: pick, queue and output register
  // ---------------------------------------------------------------------------
  reg                b_valid_reg;
  reg  [ENTRY_W-1:0] b_entry_reg;
  reg  [   ID_W-1:0] b_id_reg;
  reg  [        1:0] b_resp_reg;
  reg                bq_valid_reg;
  reg  [ENTRY_W-1:0] bq_entry_reg;

  wire               b_open;
  wire               b_handshake;
  wire [ENTRY_W-1:0] b_chain_entry;
  wire [  KEY_W-1:0] b_chain_key;
  wire               b_chain_valid;
  wire               b_fire;
  wire [ENTRY_W-1:0] b_fire_entry;
  wire               bq_load;
  wire               b_bypass;

  assign b_handshake = s_axi_bvalid && s_axi_bready;
  assign b_open      = !b_valid_reg || s_axi_bready;

  hw_l2_ingress_pick #(
      .ENTRIES(REQ_ENTRIES),
      .KEY_W  (KEY_W),
      .ENTRY_W(ENTRY_W)
  ) u_b_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .candidate (b_candidate),
      .order     (entry_order),
      .key_next  (entry_key_next),
      .fire      (b_fire),
      .fire_entry(b_fire_entry),
      .pick_valid(b_best_valid),
      .pick_entry(b_best_entry),
      .pick_key  (b_best_key)
  );

  assign b_chain_entry = entry_succ[bq_entry_reg*ENTRY_W+:ENTRY_W];
  assign b_chain_key = entry_key[b_chain_entry*KEY_W+:KEY_W];
  assign b_chain_valid = bq_valid_reg && entry_succ_valid[bq_entry_reg] &&
      entry_waiting[b_chain_entry] && (!b_best_valid || (b_chain_key > b_best_key));

  assign bq_load = bq_valid_reg && b_open;
  assign b_fire = (b_chain_valid || b_best_valid) && (!bq_valid_reg || b_open);
  assign b_fire_entry = b_chain_valid ? b_chain_entry : b_best_entry;
  assign b_bypass = sel_valid && sel_b_head && b_open && !bq_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bq_valid_reg <= 1'b0;
    end else if (b_fire) begin
      bq_valid_reg <= 1'b1;
    end else if (bq_load) begin
      bq_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (b_fire) begin
      bq_entry_reg <= b_fire_entry;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else if (b_bypass || bq_load) begin
      b_valid_reg <= 1'b1;
    end else if (b_handshake) begin
      b_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (b_bypass) begin
      b_entry_reg <= sel_entry;
      b_id_reg    <= sel_id;
      b_resp_reg  <= sel_resp;
    end else if (bq_load) begin
      b_entry_reg <= bq_entry_reg;
      b_id_reg    <= entry_id[bq_entry_reg*ID_W+:ID_W];
      b_resp_reg  <= entry_resp[bq_entry_reg*2+:2];
    end
  end

  assign s_axi_bvalid  = rst_n && b_valid_reg;
  assign s_axi_bid     = b_id_reg;
  assign s_axi_bresp   = b_resp_reg;

  assign b_pick_valid  = b_fire;
  assign b_pick_entry  = b_fire_entry;
  assign b_queue_valid = bq_valid_reg;
  assign b_queue_entry = bq_entry_reg;
  assign b_send_valid  = b_bypass || bq_load;
  assign b_send_entry  = b_bypass ? sel_entry : bq_entry_reg;
  assign b_free_valid  = b_handshake;
  assign b_free_entry  = b_entry_reg;

  // ---------------------------------------------------------------------------
  // Taken response and completion report
  // ---------------------------------------------------------------------------
  reg               done_valid_reg;
  reg [ENTRY_W-1:0] done_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= sel_valid;
    end
  end

  always @(posedge clk) begin
    done_entry_reg <= sel_entry;
  end

  assign take_valid   = sel_valid;
  assign take_entry   = sel_entry;
  assign take_resp    = sel_resp;
  assign take_sent    = r_bypass || b_bypass;

  assign m_done_valid = done_valid_reg;
  assign m_done_entry = done_entry_reg;

endmodule
