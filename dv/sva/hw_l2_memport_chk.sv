// =============================================================================
// hw_l2_memport_chk.sv : memory port invariants and AXI master rules
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_memport_chk #(
    parameter integer NUM_BANKS      = 4,
    parameter integer MSHRS_PER_BANK = 16,
    parameter integer WBB_ENTRIES    = 16,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer ADDR_WIDTH     = 40,
    parameter integer LINE_W         = ADDR_WIDTH - `HW_L2_OFFSET_W,
    parameter integer BANK_W         = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1,
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer MSHR_W         = `HW_L2_M_INDEX_W,
    parameter integer WBB_W          = `HW_L2_M_INDEX_W
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [       NUM_BANKS*MSHRS_PER_BANK-1:0] s_rd_pending,
    input logic [NUM_BANKS*MSHRS_PER_BANK*PART_W-1:0] s_rd_partition,
    input logic [NUM_BANKS*MSHRS_PER_BANK*LINE_W-1:0] s_rd_line,
    input logic                                       m_rd_issue_valid,
    input logic [                         BANK_W-1:0] m_rd_issue_bank,
    input logic [                         MSHR_W-1:0] m_rd_issue_mshr,
    input logic [          NUM_BANKS*WBB_ENTRIES-1:0] s_wr_pending,
    input logic [   NUM_BANKS*WBB_ENTRIES*PART_W-1:0] s_wr_partition,
    input logic [   NUM_BANKS*WBB_ENTRIES*LINE_W-1:0] s_wr_line,
    input logic [                      NUM_BANKS-1:0] s_wr_force,
    input logic [          NUM_BANKS*WBB_ENTRIES-1:0] s_wr_forced,
    input logic [                NUM_BANKS*WBB_W-1:0] s_wr_force_entry,
    input logic                                       m_wr_issue_valid,
    input logic [                         BANK_W-1:0] m_wr_issue_bank,
    input logic [                          WBB_W-1:0] m_wr_issue_entry,
    input logic [                      NUM_BANKS-1:0] m_wdat_req_valid,
    input logic [                      NUM_BANKS-1:0] m_wdat_req_ready,
    input logic [                          WBB_W-1:0] m_wdat_req_entry,
    input logic [                      NUM_BANKS-1:0] s_wdat_valid,
    input logic [      NUM_BANKS*`HW_L2_S_DATA_W-1:0] s_wdat_data,
    input logic [      NUM_BANKS*`HW_L2_S_STRB_W-1:0] s_wdat_strb,
    input logic [                      NUM_BANKS-1:0] m_fill_valid,
    input logic [                         MSHR_W-1:0] m_fill_mshr,
    input logic                                       m_fill_beat,
    input logic [                `HW_L2_M_DATA_W-1:0] m_fill_data,
    input logic [                                1:0] m_fill_resp,
    input logic [                      NUM_BANKS-1:0] m_wr_done_valid,
    input logic [                          WBB_W-1:0] m_wr_done_entry,
    input logic [                                1:0] m_wr_done_resp,
    input logic                                       m_werr_valid,
    input logic [                         LINE_W-1:0] m_werr_line,
    input logic [                                1:0] m_werr_resp,
    input logic                                       m_charge_rd_valid,
    input logic [                         PART_W-1:0] m_charge_rd_partition,
    input logic                                       m_charge_wr_valid,
    input logic [                         PART_W-1:0] m_charge_wr_partition,
    input logic                                       m_axi_awvalid,
    input logic                                       m_axi_awready,
    input logic [                  `HW_L2_M_ID_W-1:0] m_axi_awid,
    input logic [                     ADDR_WIDTH-1:0] m_axi_awaddr,
    input logic [                                7:0] m_axi_awlen,
    input logic [                                2:0] m_axi_awsize,
    input logic [                                1:0] m_axi_awburst,
    input logic                                       m_axi_awlock,
    input logic [                                3:0] m_axi_awcache,
    input logic [                                2:0] m_axi_awprot,
    input logic [                                3:0] m_axi_awqos,
    input logic                                       m_axi_wvalid,
    input logic                                       m_axi_wready,
    input logic [                `HW_L2_M_DATA_W-1:0] m_axi_wdata,
    input logic [                `HW_L2_M_STRB_W-1:0] m_axi_wstrb,
    input logic                                       m_axi_wlast,
    input logic                                       m_axi_bvalid,
    input logic                                       m_axi_bready,
    input logic [                  `HW_L2_M_ID_W-1:0] m_axi_bid,
    input logic [                                1:0] m_axi_bresp,
    input logic                                       m_axi_arvalid,
    input logic                                       m_axi_arready,
    input logic [                  `HW_L2_M_ID_W-1:0] m_axi_arid,
    input logic [                     ADDR_WIDTH-1:0] m_axi_araddr,
    input logic [                                7:0] m_axi_arlen,
    input logic [                                2:0] m_axi_arsize,
    input logic [                                1:0] m_axi_arburst,
    input logic                                       m_axi_arlock,
    input logic [                                3:0] m_axi_arcache,
    input logic [                                2:0] m_axi_arprot,
    input logic [                                3:0] m_axi_arqos,
    input logic                                       m_axi_rvalid,
    input logic                                       m_axi_rready,
    input logic [                  `HW_L2_M_ID_W-1:0] m_axi_rid,
    input logic                                       m_axi_rlast,
    input logic [                `HW_L2_M_DATA_W-1:0] m_axi_rdata,
    input logic [                                1:0] m_axi_rresp,
    // Write pick charge and owed AR turns
    input logic                                       wr_issue,
    input logic                                       wr_pick_charge_min,
    input logic [                         PART_W-1:0] wr_pick_partition,
    input logic [                         BANK_W-1:0] wr_pick_bank,
    input logic [                          WBB_W-1:0] wr_pick_entry,
    input logic [                 NUM_PARTITIONS-1:0] min_room,
    input logic [                 NUM_PARTITIONS-1:0] rd_owed,
    input logic [                 NUM_PARTITIONS-1:0] rd_owed_paid,
    input logic [                 NUM_PARTITIONS-1:0] rd_owed_refund,
    input logic [                                3:0] owed_reg             [NUM_PARTITIONS],
    // Excess hold and the class of each stage-1 load
    input logic                                       rd_issue,
    input logic                                       rd_pick_charge_min,
    input logic                                       rd_excess_hold,
    input logic                                       wr_excess_hold,
    input logic                                       wr_win_forced,
    input logic                                       rd_load,
    input logic                                       rd_load_forced,
    input logic                                       rd_load_guaranteed,
    input logic                                       wr_load,
    input logic                                       wr_load_forced,
    input logic                                       wr_load_guaranteed,
    // Bucket classes, minimum shares and pick state
    input logic [                 NUM_PARTITIONS-1:0] min_ok,
    input logic [                 NUM_PARTITIONS-1:0] max_ok,
    input logic [               9*NUM_PARTITIONS-1:0] cfg_bw_min,
    input logic                                       rd_win_valid,
    input logic                                       rd_win_guaranteed,
    input logic                                       wr_win_valid,
    input logic                                       wr_win_guaranteed,
    input logic [       NUM_BANKS*MSHRS_PER_BANK-1:0] rd_busy,
    input logic [          NUM_BANKS*WBB_ENTRIES-1:0] wr_busy,
    // Excess round-robin picks
    input logic [                         PART_W-1:0] rd_load_partition,
    input logic [                         PART_W-1:0] wr_load_partition,
    input logic [                         PART_W-1:0] rd_win_partition,
    input logic [                         PART_W-1:0] wr_win_partition
);

  localparam int READS = NUM_BANKS * MSHRS_PER_BANK;
  localparam int WRITES = NUM_BANKS * WBB_ENTRIES;
  localparam int IDS = 1 << `HW_L2_M_ID_W;
  localparam int ROW_W = `HW_L2_S_DATA_W;
  localparam int ROW_STRB_W = `HW_L2_S_STRB_W;
  localparam int BEAT_W = `HW_L2_M_DATA_W;
  localparam int BEAT_STRB_W = `HW_L2_M_STRB_W;

  function automatic int id_bank(input logic [`HW_L2_M_ID_W-1:0] id);
    return int'(id[`HW_L2_M_ID_W-1:`HW_L2_M_INDEX_W]);
  endfunction

  function automatic int id_index(input logic [`HW_L2_M_ID_W-1:0] id);
    return int'(id[`HW_L2_M_INDEX_W-1:0]);
  endfunction

  function automatic logic [NUM_BANKS-1:0] onehot(input int bank);
    logic [NUM_BANKS-1:0] vector;
    vector = '0;
    if (bank < NUM_BANKS) vector[bank] = 1'b1;
    return vector;
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
      !m_rd_issue_valid && !m_wr_issue_valid &&
      (m_wdat_req_valid == '0) && (m_fill_valid == '0) && (m_wr_done_valid == '0) &&
      !m_werr_valid && !m_charge_rd_valid && !m_charge_wr_valid)
  else $error("memport: valid asserted after a reset cycle");

  a_reset_axi :
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
      !m_axi_rready && !m_axi_bready)
  else $error("memport: AXI valid or ready asserted while rst_n is low");

  a_ready_high :
  assert property (@(posedge clk) rst_n |-> m_axi_rready && m_axi_bready)
  else $error("memport: RREADY or BREADY low outside reset");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        m_axi_arvalid,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_rready,
        m_axi_bready,
        m_rd_issue_valid,
        m_wr_issue_valid,
        m_wdat_req_valid,
        m_fill_valid,
        m_wr_done_valid,
        m_werr_valid,
        m_charge_rd_valid,
        m_charge_wr_valid
      }
  ))
  else $error("memport: unknown valid");

  // ===========================================================================
  // AXI master handshakes
  // ===========================================================================

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ))
  else $error("memport: AR dropped or changed before ARREADY");

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ))
  else $error("memport: AW dropped or changed before AWREADY");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("memport: W dropped or changed before WREADY");

  a_ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      (m_axi_arlen == `HW_L2_M_LEN_LINE) && (m_axi_arsize == `HW_L2_SIZE_BEAT) &&
      (m_axi_arburst == `HW_L2_BURST_INCR) && (m_axi_arcache == `HW_L2_M_CACHE) &&
      !m_axi_arlock && (m_axi_arprot == 3'b000) && (m_axi_arqos == 4'b0000) &&
      (m_axi_araddr[`HW_L2_OFFSET_W-1:0] == '0) && (id_bank(
      m_axi_arid
  ) < NUM_BANKS) && (id_index(
      m_axi_arid
  ) < MSHRS_PER_BANK))
  else $error("memport: AR field out of rule");

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      (m_axi_awlen == `HW_L2_M_LEN_LINE) && (m_axi_awsize == `HW_L2_SIZE_BEAT) &&
      (m_axi_awburst == `HW_L2_BURST_INCR) && (m_axi_awcache == `HW_L2_M_CACHE) &&
      !m_axi_awlock && (m_axi_awprot == 3'b000) && (m_axi_awqos == 4'b0000) &&
      (m_axi_awaddr[`HW_L2_OFFSET_W-1:0] == '0) && (id_bank(
      m_axi_awid
  ) < NUM_BANKS) && (id_index(
      m_axi_awid
  ) < WBB_ENTRIES))
  else $error("memport: AW field out of rule");

  a_wdat_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_wdat_req_valid != '0) && ((m_wdat_req_valid & m_wdat_req_ready) == '0) |=>
      $stable(
      m_wdat_req_valid
  ) && $stable(
      m_wdat_req_entry
  ))
  else $error("memport: write data request dropped or changed before ready");

  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      m_wdat_req_valid
  ) && $onehot0(
      m_fill_valid
  ) && $onehot0(
      m_wr_done_valid
  ))
  else $error("memport: bank valid not one-hot");

  a_charge_with_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_charge_rd_valid == m_rd_issue_valid) && (m_charge_wr_valid == m_wr_issue_valid))
  else $error("memport: charge event without its issue");

  // ===========================================================================
  // Issue bookkeeping
  // ===========================================================================

  logic                        ar_waiting;
  logic                        aw_waiting;
  logic [           READS-1:0] rd_issued;
  logic [          WRITES-1:0] wr_issued;
  logic [             IDS-1:0] ar_in_flight;
  logic [             IDS-1:0] aw_in_flight;
  logic [             IDS-1:0] r_beat_count;
  logic [          LINE_W-1:0] aw_line      [      IDS];

  // W order model
  logic [   `HW_L2_M_ID_W-1:0] fetch_order  [        $];
  logic [   `HW_L2_M_ID_W-1:0] send_order   [        $];
  logic [`HW_L2_M_INDEX_W-1:0] bank_fetches [NUM_BANKS] [$];
  logic [           ROW_W-1:0] row_data     [      IDS];
  logic [      ROW_STRB_W-1:0] row_strb     [      IDS];
  logic [             IDS-1:0] row_present;
  logic                        send_beat;

  // Responses of the previous cycle
  logic                        r_seen;
  logic [   `HW_L2_M_ID_W-1:0] r_id_seen;
  logic [          BEAT_W-1:0] r_data_seen;
  logic [                 1:0] r_resp_seen;
  logic                        r_beat_seen;
  logic                        b_seen;
  logic [   `HW_L2_M_ID_W-1:0] b_id_seen;
  logic [                 1:0] b_resp_seen;

  int                          rd_candidate;
  int                          wr_candidate;

  assign rd_candidate = int'(m_rd_issue_bank) * MSHRS_PER_BANK + int'(m_rd_issue_mshr);
  assign wr_candidate = int'(m_wr_issue_bank) * WBB_ENTRIES + int'(m_wr_issue_entry);

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_waiting   <= 1'b0;
      aw_waiting   <= 1'b0;
      rd_issued    <= '0;
      wr_issued    <= '0;
      ar_in_flight <= '0;
      aw_in_flight <= '0;
      r_beat_count <= '0;
      row_present  <= '0;
      send_beat    <= 1'b0;
      r_seen       <= 1'b0;
      b_seen       <= 1'b0;
      fetch_order.delete();
      send_order.delete();
      for (int b = 0; b < NUM_BANKS; b++) bank_fetches[b].delete();
    end else begin
      ar_waiting <= m_axi_arvalid && !m_axi_arready;
      aw_waiting <= m_axi_awvalid && !m_axi_awready;

      // Issue events match a new AR or AW and a pending candidate
      a_rd_issue_new :
      assert (m_rd_issue_valid == (m_axi_arvalid && !ar_waiting))
      else $error("memport: m_rd_issue_valid does not match a new AR");
      a_wr_issue_new :
      assert (m_wr_issue_valid == (m_axi_awvalid && !aw_waiting))
      else $error("memport: m_wr_issue_valid does not match a new AW");

      if (m_rd_issue_valid) begin
        a_rd_candidate :
        assert (rd_candidate < READS && s_rd_pending[rd_candidate] &&
                m_axi_arid == {2'(m_rd_issue_bank), 4'(m_rd_issue_mshr)} &&
                m_axi_araddr == {s_rd_line[rd_candidate*LINE_W+:LINE_W], 6'b0} &&
                m_charge_rd_partition == s_rd_partition[rd_candidate*PART_W+:PART_W])
        else $error("memport: AR does not match issued MSHR %0d", rd_candidate);
        a_rd_once :
        assert (!rd_issued[rd_candidate])
        else $error("memport: MSHR %0d issued twice", rd_candidate);
      end

      if (m_wr_issue_valid) begin
        a_wr_candidate :
        assert (wr_candidate < WRITES && s_wr_pending[wr_candidate] &&
                m_axi_awid == {2'(m_wr_issue_bank), 4'(m_wr_issue_entry)} &&
                m_axi_awaddr == {s_wr_line[wr_candidate*LINE_W+:LINE_W], 6'b0} &&
                m_charge_wr_partition == s_wr_partition[wr_candidate*PART_W+:PART_W])
        else $error("memport: AW does not match issued WBB entry %0d", wr_candidate);
        a_wr_once :
        assert (!wr_issued[wr_candidate])
        else $error("memport: WBB entry %0d issued twice", wr_candidate);
        fetch_order.push_back(m_axi_awid);
        send_order.push_back(m_axi_awid);
        aw_line[m_axi_awid] <= m_axi_awaddr[ADDR_WIDTH-1:`HW_L2_OFFSET_W];
      end

      // Outstanding until the pending bit drops after the issue cycle
      for (int c = 0; c < READS; c++) begin
        if (!s_rd_pending[c]) begin
          rd_issued[c] <= 1'b0;
        end
      end
      for (int c = 0; c < WRITES; c++) begin
        if (!s_wr_pending[c]) wr_issued[c] <= 1'b0;
      end
      if (m_rd_issue_valid) rd_issued[rd_candidate] <= 1'b1;
      if (m_wr_issue_valid) wr_issued[wr_candidate] <= 1'b1;

      // One AR and AW per ID in flight
      if (m_axi_arvalid && m_axi_arready) begin
        a_arid_free :
        assert (!ar_in_flight[m_axi_arid])
        else $error("memport: ARID %0h reused while in flight", m_axi_arid);
      end
      if (m_axi_awvalid && m_axi_awready) begin
        a_awid_free :
        assert (!aw_in_flight[m_axi_awid])
        else $error("memport: AWID %0h reused while in flight", m_axi_awid);
      end

      // R beats, two per ID in order
      r_seen <= m_axi_rvalid && m_axi_rready;
      if (m_axi_rvalid && m_axi_rready) begin
        r_id_seen    <= m_axi_rid;
        r_data_seen  <= m_axi_rdata;
        r_resp_seen  <= m_axi_rresp;
        r_beat_seen  <= r_beat_count[m_axi_rid];
        r_beat_count[m_axi_rid] <= !r_beat_count[m_axi_rid];
      end

      b_seen <= m_axi_bvalid && m_axi_bready;
      if (m_axi_bvalid && m_axi_bready) begin
        b_id_seen   <= m_axi_bid;
        b_resp_seen <= m_axi_bresp;
      end

      for (int id = 0; id < IDS; id++) begin
        if (m_axi_arvalid && m_axi_arready && m_axi_arid == id) begin
          ar_in_flight[id] <= 1'b1;
        end else if (m_axi_rvalid && m_axi_rready && m_axi_rid == id && r_beat_count[id]) begin
          ar_in_flight[id] <= 1'b0;
        end
        if (m_axi_awvalid && m_axi_awready && m_axi_awid == id) begin
          aw_in_flight[id] <= 1'b1;
        end else if (m_axi_bvalid && m_axi_bready && m_axi_bid == id) begin
          aw_in_flight[id] <= 1'b0;
        end
      end

      // R routing
      if (r_seen) begin
        a_fill_route :
        assert (m_fill_valid == onehot(
            id_bank(r_id_seen)
        ) && m_fill_mshr == r_id_seen[`HW_L2_M_INDEX_W-1:0] && m_fill_beat == r_beat_seen &&
            m_fill_data == r_data_seen && m_fill_resp == r_resp_seen)
        else $error("memport: R beat of ID %0h misrouted", r_id_seen);
      end else begin
        a_fill_idle :
        assert (m_fill_valid == '0)
        else $error("memport: fill without an R beat");
      end

      // B routing and write error log
      if (b_seen) begin
        a_done_route :
        assert (m_wr_done_valid == onehot(
            id_bank(b_id_seen)
        ) && m_wr_done_entry == b_id_seen[`HW_L2_M_INDEX_W-1:0] && m_wr_done_resp == b_resp_seen)
        else $error("memport: B of ID %0h misrouted", b_id_seen);
        a_werr :
        assert (m_werr_valid == (b_resp_seen != `HW_L2_RESP_OKAY) &&
                (!m_werr_valid || (m_werr_line == aw_line[b_id_seen] &&
                                   m_werr_resp == b_resp_seen)))
        else $error("memport: write error of ID %0h not logged right", b_id_seen);
      end else begin
        a_done_idle :
        assert (m_wr_done_valid == '0 && !m_werr_valid)
        else $error("memport: write done without a B");
      end

      // Data fetches leave in AW order
      if ((m_wdat_req_valid & m_wdat_req_ready) != '0) begin
        a_fetch_order :
        assert (fetch_order.size() > 0 && m_wdat_req_valid == onehot(
            id_bank(fetch_order[0])
        ) && m_wdat_req_entry == fetch_order[0][`HW_L2_M_INDEX_W-1:0])
        else $error("memport: write data fetched out of AW order");
        if (fetch_order.size() > 0) begin
          bank_fetches[id_bank(fetch_order[0])].push_back(m_wdat_req_entry);
          void'(fetch_order.pop_front());
        end
      end

      for (int b = 0; b < NUM_BANKS; b++) begin
        if (s_wdat_valid[b] && bank_fetches[b].size() > 0) begin
          row_data[{2'(b), bank_fetches[b][0]}]    <= s_wdat_data[b*ROW_W+:ROW_W];
          row_strb[{2'(b), bank_fetches[b][0]}]    <= s_wdat_strb[b*ROW_STRB_W+:ROW_STRB_W];
          row_present[{2'(b), bank_fetches[b][0]}] <= 1'b1;
          void'(bank_fetches[b].pop_front());
        end
      end

      // W beats: two per AW, low half first, in AW order
      if (m_axi_wvalid && m_axi_wready) begin
        a_w_after_aw :
        assert (send_order.size() > 0 && row_present[send_order[0]])
        else $error("memport: W beat without an issued AW and its data");
        if (send_order.size() > 0) begin
          a_w_beat :
          assert (m_axi_wlast == send_beat &&
                  m_axi_wdata == row_data[send_order[0]][send_beat*BEAT_W+:BEAT_W] &&
                  m_axi_wstrb == row_strb[send_order[0]][send_beat*BEAT_STRB_W+:BEAT_STRB_W])
          else $error("memport: W beat %0d of ID %0h wrong", send_beat, send_order[0]);
          if (send_beat) begin
            row_present[send_order[0]] <= 1'b0;
            void'(send_order.pop_front());
          end
        end
        send_beat <= !send_beat;
      end
    end
  end

  // ===========================================================================
  // Forced drain order
  // ===========================================================================

  // The pick sees a force in its first cycle and issues in the next, so from
  // the second cycle of a force every issued write is forced. An entry stays
  // forced until its issue, so one whose force has moved to another entry of
  // its bank still counts as forced.
  localparam int FORCE_PIPE = 2;

  logic [WRITES-1:0] forced_now;
  logic [WRITES-1:0] forced_seen;
  logic [WRITES-1:0] forced_sticky;
  int                force_held    [WRITES];

  always_comb begin
    forced_now = s_wr_forced;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (s_wr_force[b] && int'(s_wr_force_entry[b*WBB_W+:WBB_W]) < WBB_ENTRIES) begin
        forced_now[b*WBB_ENTRIES+int'(s_wr_force_entry[b*WBB_W+:WBB_W])] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      forced_seen   <= '0;
      forced_sticky <= '0;
      for (int c = 0; c < WRITES; c++) begin
        force_held[c] <= 0;
      end
    end else begin
      if (m_wr_issue_valid) begin
        int waiting;
        waiting = -1;
        for (int c = 0; c < WRITES; c++) begin
          if (force_held[c] >= FORCE_PIPE) begin
            waiting = c;
          end
        end
        a_force_first :
        assert (waiting < 0 || (wr_candidate < WRITES && forced_seen[wr_candidate]))
        else
          $error(
              "memport: unforced write of entry %0d issued while forced entry %0d waits",
              wr_candidate,
              waiting
          );
      end

      for (int c = 0; c < WRITES; c++) begin
        logic holds;
        holds = forced_now[c] && s_wr_pending[c] && !wr_issued[c] &&
            !(m_wr_issue_valid && wr_candidate == c);
        if (!holds) begin
          force_held[c] <= 0;
        end else if (force_held[c] < FORCE_PIPE) begin
          force_held[c] <= force_held[c] + 1;
        end
      end
      for (int c = 0; c < WRITES; c++) begin
        forced_seen[c] <= forced_now[c] || (forced_sticky[c] && s_wr_pending[c]);
        if (!s_wr_pending[c] || (m_wr_issue_valid && wr_candidate == c)) begin
          forced_sticky[c] <= 1'b0;
        end else if (forced_now[c]) begin
          forced_sticky[c] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Forced charge
  // ===========================================================================

  // An entry forced and pending in the cycle before its issue was picked as
  // forced. It takes from the minimum bucket while that bucket has room for
  // it, and otherwise is charged as excess and owes an AR turn.
  logic [WRITES-1:0] forced_before;
  int                wr_pick_candidate;
  logic              forced_issue;
  logic              forced_room;

  assign wr_pick_candidate = int'(wr_pick_bank) * WBB_ENTRIES + int'(wr_pick_entry);
  assign forced_issue = wr_issue && wr_pick_candidate < WRITES && forced_before[wr_pick_candidate];
  assign forced_room = min_room[wr_pick_partition];

  always @(posedge clk) begin
    if (!rst_n) begin
      forced_before <= '0;
    end else begin
      forced_before <= forced_now & s_wr_pending;
    end
  end

  a_forced_charge_min :
  assert property (@(posedge clk) disable iff (!rst_n)
      forced_issue |-> wr_pick_charge_min == forced_room)
  else
    $error(
        "memport: forced write of entry %0d charged %s the minimum bucket, room flag %0b",
        wr_pick_candidate,
        wr_pick_charge_min ? "to" : "outside",
        forced_room
    );

  // ===========================================================================
  // Miss unit side rules
  // ===========================================================================

  // A candidate is never withdrawn before its issue
  logic [ READS-1:0] rd_pending_seen;
  logic [WRITES-1:0] wr_pending_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pending_seen <= '0;
      wr_pending_seen <= '0;
    end else begin
      for (int c = 0; c < READS; c++) begin
        if (rd_pending_seen[c] && !s_rd_pending[c]) begin
          a_rd_withdrawn :
          assert (rd_issued[c])
          else $error("memport: read candidate %0d withdrawn before issue", c);
        end
      end
      for (int c = 0; c < WRITES; c++) begin
        if (wr_pending_seen[c] && !s_wr_pending[c]) begin
          a_wr_withdrawn :
          assert (wr_issued[c])
          else $error("memport: write candidate %0d withdrawn before issue", c);
        end
      end
      rd_pending_seen <= s_rd_pending;
      wr_pending_seen <= s_wr_pending;
    end
  end

  // ===========================================================================
  // Memory side rules
  // ===========================================================================

  a_r_known_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid |-> ar_in_flight[m_axi_rid] && (m_axi_rlast == r_beat_count[m_axi_rid]))
  else $error("memport: R beat for an ID not in flight or RLAST wrong");

  a_b_known_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> aw_in_flight[m_axi_bid])
  else $error("memport: B for an ID not in flight");

  // ===========================================================================
  // Excess hold
  // ===========================================================================

  // An unforced line charged to the minimum bucket is guaranteed, and while
  // one waits in AxVALID the other channel neither picks nor issues excess.
  // While two or more partitions had candidates in the previous cycle and
  // one of them has a minimum, a channel whose turn it is not waits while
  // the other has excess candidates. The turn passes to the other channel with
  // every line that is not guaranteed, starting with AR.
  logic                      ar_guaranteed_line;
  logic                      aw_guaranteed_line;
  logic                      excess_shared;
  logic                      turn_aw;
  logic [NUM_PARTITIONS-1:0] rd_candidate_before;
  logic [NUM_PARTITIONS-1:0] wr_candidate_before;
  logic                      rd_excess_candidates;
  logic                      wr_excess_candidates;
  logic                      rd_hold_expected;
  logic                      wr_hold_expected;

  always @(posedge clk) begin
    rd_candidate_before <= '0;
    wr_candidate_before <= '0;
    for (int c = 0; c < READS; c++) begin
      if (s_rd_pending[c] && !rd_busy[c]) begin
        rd_candidate_before[s_rd_partition[c*PART_W+:PART_W]] <= 1'b1;
      end
    end
    for (int c = 0; c < WRITES; c++) begin
      if (s_wr_pending[c] && !wr_busy[c]) begin
        wr_candidate_before[s_wr_partition[c*PART_W+:PART_W]] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_guaranteed_line <= 1'b0;
      aw_guaranteed_line <= 1'b0;
      excess_shared      <= 1'b0;
      turn_aw            <= 1'b0;
    end else begin
      if (rd_issue) begin
        ar_guaranteed_line <= rd_pick_charge_min;
      end
      if (wr_issue) begin
        aw_guaranteed_line <= !wr_win_forced && wr_pick_charge_min;
      end
      begin
        logic with_minimum;
        int   with_candidate;
        with_minimum   = 1'b0;
        with_candidate = 0;
        for (int p = 0; p < NUM_PARTITIONS; p++) begin
          if (rd_candidate_before[p] || wr_candidate_before[p]) begin
            with_candidate++;
            if (cfg_bw_min[p*9+:9] != 9'd0) with_minimum = 1'b1;
          end
        end
        excess_shared <= with_minimum && with_candidate >= 2;
      end
      if (rd_issue && !rd_pick_charge_min) turn_aw <= 1'b1;
      else if (wr_issue && (wr_win_forced || !wr_pick_charge_min)) turn_aw <= 1'b0;
    end
  end

  assign rd_excess_candidates = |(rd_candidate_before & ~min_ok & max_ok) ||
      (rd_win_valid && !rd_win_guaranteed);
  assign wr_excess_candidates = |(wr_candidate_before & ~min_ok & max_ok) ||
      (wr_win_valid && !wr_win_guaranteed && !wr_win_forced);

  assign rd_hold_expected = (m_axi_awvalid && aw_guaranteed_line) ||
      (excess_shared && wr_excess_candidates && turn_aw);
  assign wr_hold_expected = (m_axi_arvalid && ar_guaranteed_line) ||
      (excess_shared && rd_excess_candidates && !turn_aw);

  a_rd_hold_cause :
  assert property (@(posedge clk) disable iff (!rst_n) rd_excess_hold == rd_hold_expected)
  else
    $error(
        "memport: AR excess hold %0b, the hold rule gives %0b",
        $sampled(
            rd_excess_hold
        ),
        $sampled(
            rd_hold_expected
        )
    );

  a_wr_hold_cause :
  assert property (@(posedge clk) disable iff (!rst_n) wr_excess_hold == wr_hold_expected)
  else
    $error(
        "memport: AW excess hold %0b, the hold rule gives %0b",
        $sampled(
            wr_excess_hold
        ),
        $sampled(
            wr_hold_expected
        )
    );

  // While the turns apply, the two channels never issue excess lines in one
  // cycle, and an excess line issues only on the channel holding the turn
  // or while the other channel has no excess candidate
  a_excess_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      excess_shared && rd_issue && !rd_pick_charge_min |->
      !(wr_issue && !wr_win_forced && !wr_pick_charge_min))
  else $error("memport: excess read and excess write issued in one cycle");

  a_excess_turn_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
      excess_shared && rd_issue && !rd_pick_charge_min |-> !turn_aw || !wr_excess_candidates)
  else $error("memport: excess read issued on the turn of AW");

  a_excess_turn_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      excess_shared && wr_issue && !wr_win_forced && !wr_pick_charge_min |->
      turn_aw || !rd_excess_candidates)
  else $error("memport: excess write issued on the turn of AR");

  a_rd_hold_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_load && !rd_load_forced && !rd_load_guaranteed |-> !rd_excess_hold)
  else $error("memport: excess read picked while the AR excess hold is set");

  a_wr_hold_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_load && !wr_load_forced && !wr_load_guaranteed |-> !wr_excess_hold)
  else $error("memport: excess write picked while the AW excess hold is set");

  a_rd_hold_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_issue && !rd_pick_charge_min |-> !rd_excess_hold)
  else $error("memport: excess read issued while the AR excess hold is set");

  a_wr_hold_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_issue && !wr_win_forced && !wr_pick_charge_min |-> !wr_excess_hold)
  else $error("memport: excess write issued while the AW excess hold is set");

  // ===========================================================================
  // Excess turns given back
  // ===========================================================================
  // Each channel's excess round-robin starts after the partition of its last
  // excess winner that no forced or guaranteed pick replaced. A replaced
  // winner's pick is undone, and the owed turns paid by it are refunded. The
  // expected grant is rebuilt here from the candidates, the classes and the
  // owed flags.
  logic [NUM_PARTITIONS-1:0] rd_candidate_now;
  logic [NUM_PARTITIONS-1:0] wr_candidate_now;
  logic [NUM_PARTITIONS-1:0] rd_excess_ready;
  logic [NUM_PARTITIONS-1:0] rd_excess_fresh;
  logic [NUM_PARTITIONS-1:0] rd_excess_request;
  logic [NUM_PARTITIONS-1:0] wr_excess_request;
  logic [        PART_W-1:0] rd_turn_last;
  logic [        PART_W-1:0] rd_turn_before;
  logic                      rd_turn_started;
  logic                      rd_turn_started_before;
  logic [        PART_W-1:0] wr_turn_last;
  logic [        PART_W-1:0] wr_turn_before;
  logic                      wr_turn_started;
  logic                      wr_turn_started_before;
  logic [NUM_PARTITIONS-1:0] rd_paid_at_pick;
  logic                      rd_contested;
  logic                      rd_alone_at_pick;
  logic                      rd_excess_load;
  logic                      wr_excess_load;
  logic                      rd_excess_replaced;
  logic                      wr_excess_replaced;
  logic [        PART_W-1:0] rd_turn_expected;
  logic [        PART_W-1:0] wr_turn_expected;

  always_comb begin
    rd_candidate_now = '0;
    wr_candidate_now = '0;
    for (int c = 0; c < READS; c++) begin
      if (s_rd_pending[c] && !rd_busy[c]) rd_candidate_now[s_rd_partition[c*PART_W+:PART_W]] = 1'b1;
    end
    for (int c = 0; c < WRITES; c++) begin
      if (s_wr_pending[c] && !wr_busy[c]) wr_candidate_now[s_wr_partition[c*PART_W+:PART_W]] = 1'b1;
    end
  end

  assign rd_excess_ready = rd_candidate_now & ~min_ok & max_ok;
  assign rd_excess_fresh = rd_excess_ready & ~rd_owed;
  assign rd_excess_request = (rd_excess_fresh != '0) ? rd_excess_fresh : rd_excess_ready;
  assign wr_excess_request = wr_candidate_now & ~min_ok & max_ok;

  assign rd_excess_load = rd_load && !rd_load_forced && !rd_load_guaranteed;
  assign rd_contested = (rd_excess_ready & ~(NUM_PARTITIONS'(1) << rd_load_partition)) != '0;
  assign wr_excess_load = wr_load && !wr_load_forced && !wr_load_guaranteed;
  assign rd_excess_replaced = rd_load && (rd_load_forced || rd_load_guaranteed) &&
      rd_win_valid && !rd_win_guaranteed && !rd_issue;
  assign wr_excess_replaced = wr_load && (wr_load_forced || wr_load_guaranteed) &&
      wr_win_valid && !wr_win_guaranteed && !wr_win_forced && !wr_issue;

  // First requester after the last partition, wrapping, or the lowest one
  // before any excess pick
  function automatic logic [PART_W-1:0] next_after(input logic [NUM_PARTITIONS-1:0] request,
                                                   input logic [PART_W-1:0] last,
                                                   input logic started);
    for (int step = 1; step <= NUM_PARTITIONS; step++) begin
      int p;
      p = started ? (int'(last) + step) % NUM_PARTITIONS : step - 1;
      if (request[p]) return PART_W'(p);
    end
    return '0;
  endfunction

  assign rd_turn_expected = next_after(rd_excess_request, rd_turn_last, rd_turn_started);
  assign wr_turn_expected = next_after(wr_excess_request, wr_turn_last, wr_turn_started);

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_turn_started        <= 1'b0;
      rd_turn_started_before <= 1'b0;
      rd_turn_last           <= '0;
      rd_turn_before         <= '0;
      wr_turn_started        <= 1'b0;
      wr_turn_started_before <= 1'b0;
      wr_turn_last           <= '0;
      wr_turn_before         <= '0;
      rd_paid_at_pick        <= '0;
      rd_alone_at_pick       <= 1'b0;
    end else begin
      if (rd_excess_load) begin
        rd_turn_started        <= 1'b1;
        rd_turn_started_before <= rd_turn_started;
        rd_turn_last           <= rd_load_partition;
        rd_turn_before         <= rd_turn_last;
        rd_paid_at_pick        <= rd_owed_paid;
        rd_alone_at_pick       <= !rd_contested;
      end else if (rd_excess_replaced) begin
        rd_turn_started <= rd_turn_started_before;
        rd_turn_last    <= rd_turn_before;
      end
      if (wr_excess_load) begin
        wr_turn_started        <= 1'b1;
        wr_turn_started_before <= wr_turn_started;
        wr_turn_last           <= wr_load_partition;
        wr_turn_before         <= wr_turn_last;
      end else if (wr_excess_replaced) begin
        wr_turn_started <= wr_turn_started_before;
        wr_turn_last    <= wr_turn_before;
      end
    end
  end

  a_rd_excess_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_excess_load |-> rd_load_partition == rd_turn_expected)
  else
    $error(
        "memport: AR excess pick of partition %0d, the turn rule gives %0d",
        $sampled(
            rd_load_partition
        ),
        $sampled(
            rd_turn_expected
        )
    );

  a_wr_excess_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_excess_load |-> wr_load_partition == wr_turn_expected)
  else
    $error(
        "memport: AW excess pick of partition %0d, the turn rule gives %0d",
        $sampled(
            wr_load_partition
        ),
        $sampled(
            wr_turn_expected
        )
    );

  a_rd_owed_refund :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_owed_refund == (rd_excess_replaced ? rd_paid_at_pick : '0))
  else $error("memport: owed turns refunded that the replaced pick did not pay");

  a_rd_owed_paid_contested :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_owed_paid != '0 |-> rd_excess_load && rd_contested)
  else $error("memport: owed turns paid by an AR excess pick that no other partition contested");

  // A refund comes only from a forced or guaranteed pick and a payment only
  // from an excess pick
  a_rd_owed_refund_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_owed_refund != '0 |-> rd_owed_paid == '0)
  else $error("memport: owed turns refunded and paid in one cycle");

  // ===========================================================================
  // Owed AR turns
  // ===========================================================================
  // An issued excess write adds one turn up to the limit, and so does an
  // issued excess read that no other partition contested at its pick while
  // the turns are shared. A turn passed over on AR pays one, and a refunded
  // turn adds one like a write.
  localparam int OWED_LIMIT = 15;

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_owed
    wire owed_add = wr_issue && !wr_pick_charge_min && (wr_pick_partition == PART_W'(p));
    wire owed_read = rd_issue && !rd_pick_charge_min && rd_alone_at_pick && excess_shared &&
        (rd_win_partition == PART_W'(p));
    wire [3:0] owed_now = owed_reg[p];

    a_owed_flag :
    assert property (@(posedge clk) disable iff (!rst_n) rd_owed[p] == (owed_now != 4'd0))
    else $error("memport: owed flag of partition %0d does not match its count %0d", p, owed_now);

    a_owed_paid_only_if_owed :
    assert property (@(posedge clk) disable iff (!rst_n) rd_owed_paid[p] |-> owed_now != 4'd0)
    else $error("memport: partition %0d paid a turn it did not owe", p);

    // Count expected from the previous cycle's count and events
    logic [3:0] owed_expected;
    logic       owed_expected_valid;

    always_ff @(posedge clk) begin
      int raised;
      raised = int'(owed_now) + int'(owed_add) + int'(owed_read) + int'(rd_owed_refund[p]) -
          int'(rd_owed_paid[p]);
      owed_expected_valid <= rst_n;
      owed_expected       <= (raised > OWED_LIMIT) ? 4'(OWED_LIMIT) : 4'(raised);
    end

    a_owed_update :
    assert property (@(posedge clk) disable iff (!rst_n) owed_expected_valid |->
        owed_now == owed_expected)
    else
      $error(
          "memport: owed count of partition %0d is %0d, the update rule with limit %0d gives %0d",
          p,
          $sampled(
              owed_now
          ),
          OWED_LIMIT,
          $sampled(
              owed_expected
          )
      );
  end

endmodule

bind hw_l2_memport hw_l2_memport_chk #(
    .NUM_BANKS     (NUM_BANKS),
    .MSHRS_PER_BANK(MSHRS_PER_BANK),
    .WBB_ENTRIES   (WBB_ENTRIES),
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .ADDR_WIDTH    (ADDR_WIDTH)
) u_memport_chk (
    .*,
    .rd_load           (u_rd_select.load),
    .rd_load_forced    (u_rd_select.forced_any),
    .rd_load_guaranteed(u_rd_select.guaranteed_any),
    .wr_load           (u_wr_select.load),
    .wr_load_forced    (u_wr_select.forced_any),
    .wr_load_guaranteed(u_wr_select.guaranteed_any),
    .wr_win_forced     (u_wr_select.win_forced_reg),
    .rd_win_valid      (u_rd_select.win_valid_reg),
    .rd_win_guaranteed (u_rd_select.win_guaranteed_reg),
    .wr_win_valid      (u_wr_select.win_valid_reg),
    .wr_win_guaranteed (u_wr_select.win_guaranteed_reg),
    .rd_busy           (u_rd_select.busy_reg),
    .wr_busy           (u_wr_select.busy_reg),
    .rd_load_partition (u_rd_select.pick_partition),
    .wr_load_partition (u_wr_select.pick_partition),
    .rd_win_partition  (u_rd_select.win_partition_reg),
    .wr_win_partition  (u_wr_select.win_partition_reg)
);
