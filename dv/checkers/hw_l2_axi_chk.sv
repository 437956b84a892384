// =============================================================================
// hw_l2_axi_chk.sv : AXI4 handshake and ordering checker
// =============================================================================

module hw_l2_axi_chk #(
    parameter int ADDR_W     = 40,
    parameter int DATA_W     = 512,
    parameter int ID_W       = 8,
    parameter int USER_W     = 8,
    parameter int STRB_W     = DATA_W / 8,
    parameter bit ID_ORDERED = 1'b1,
    parameter int RESET_LAG  = 1,
    parameter bit QUIET      = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic              awvalid,
    input logic              awready,
    input logic [  ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [       7:0] awlen,
    input logic [       2:0] awsize,
    input logic [       1:0] awburst,
    input logic              awlock,
    input logic [USER_W-1:0] awuser,

    input logic              wvalid,
    input logic              wready,
    input logic [DATA_W-1:0] wdata,
    input logic [STRB_W-1:0] wstrb,
    input logic              wlast,

    input logic            bvalid,
    input logic            bready,
    input logic [ID_W-1:0] bid,
    input logic [     1:0] bresp,

    input logic              arvalid,
    input logic              arready,
    input logic [  ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [       7:0] arlen,
    input logic [       2:0] arsize,
    input logic [       1:0] arburst,
    input logic              arlock,
    input logic [USER_W-1:0] aruser,

    input logic              rvalid,
    input logic              rready,
    input logic [  ID_W-1:0] rid,
    input logic [DATA_W-1:0] rdata,
    input logic [       1:0] rresp,
    input logic              rlast
);

  localparam int NUM_IDS = 1 << ID_W;

  // ---------------------------------------------------------------------------
  // Reset history
  // ---------------------------------------------------------------------------
  // A synchronous reset clears registered valids at the first edge it is seen,
  // so valids are checked low only from the RESET_LAG-th reset cycle on.
  int unsigned reset_cycles;
  bit          started = 1'b0;
  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) reset_cycles <= (reset_cycles < 1000) ? reset_cycles + 1 : reset_cycles;
    else reset_cycles <= 0;
  end
  wire in_reset_settled = started && !rst_n && (int'(reset_cycles) >= RESET_LAG);

  // Every rule takes reset from its sampled value in the antecedent and
  // accepts a reset in the next cycle, instead of using disable iff. A reset
  // released at a clock edge is then never seen late, and the first cycle
  // after a reset is checked like any other.
  string fired_rules[$];

  function automatic void report(input string rule);
    fired_rules.push_back(rule);
    if (QUIET) $display("%m: rule %s fired", rule);
    else $error("%m: %s violated", rule);
  endfunction

  wire [DATA_W-1:0] wdata_mask;
  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < STRB_W; byte_index++) begin : g_mask
      assign wdata_mask[byte_index*8+:8] = {8{wstrb[byte_index]}};
    end
  endgenerate

  wire [ADDR_W+ID_W+USER_W+13:0] aw_payload = {
    awid, awaddr, awlen, awsize, awburst, awlock, awuser
  };
  wire [ADDR_W+ID_W+USER_W+13:0] ar_payload = {
    arid, araddr, arlen, arsize, arburst, arlock, aruser
  };
  wire [DATA_W+STRB_W:0] w_payload = {wdata, wstrb, wlast};
  wire [DATA_W+ID_W+2:0] r_payload = {rid, rdata, rresp, rlast};
  wire [ID_W+1:0] b_payload = {bid, bresp};

  // ---------------------------------------------------------------------------
  // Valid held until ready
  // ---------------------------------------------------------------------------
  a_aw_hold :
  assert property (@(posedge clk) rst_n && awvalid && !awready |=> !rst_n || awvalid)
  else report("a_aw_hold");
  a_w_hold :
  assert property (@(posedge clk) rst_n && wvalid && !wready |=> !rst_n || wvalid)
  else report("a_w_hold");
  a_ar_hold :
  assert property (@(posedge clk) rst_n && arvalid && !arready |=> !rst_n || arvalid)
  else report("a_ar_hold");
  a_r_hold :
  assert property (@(posedge clk) rst_n && rvalid && !rready |=> !rst_n || rvalid)
  else report("a_r_hold");
  a_b_hold :
  assert property (@(posedge clk) rst_n && bvalid && !bready |=> !rst_n || bvalid)
  else report("a_b_hold");

  // ---------------------------------------------------------------------------
  // Payload stable while stalled
  // ---------------------------------------------------------------------------
  a_aw_stable :
  assert property (@(posedge clk) rst_n && awvalid && !awready |=> !rst_n || $stable(aw_payload))
  else report("a_aw_stable");
  a_w_stable :
  assert property (@(posedge clk) rst_n && wvalid && !wready |=> !rst_n || $stable(w_payload))
  else report("a_w_stable");
  a_ar_stable :
  assert property (@(posedge clk) rst_n && arvalid && !arready |=> !rst_n || $stable(ar_payload))
  else report("a_ar_stable");
  a_r_stable :
  assert property (@(posedge clk) rst_n && rvalid && !rready |=> !rst_n || $stable(r_payload))
  else report("a_r_stable");
  a_b_stable :
  assert property (@(posedge clk) rst_n && bvalid && !bready |=> !rst_n || $stable(b_payload))
  else report("a_b_stable");

  // ---------------------------------------------------------------------------
  // No valid during reset
  // ---------------------------------------------------------------------------
  a_reset_valid :
  assert property (@(posedge clk)
      in_reset_settled |-> !(awvalid || wvalid || arvalid || rvalid || bvalid))
  else report("a_reset_valid");

  // ---------------------------------------------------------------------------
  // Known control and payload
  // ---------------------------------------------------------------------------
  a_known_control :
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {awvalid, awready, wvalid, wready, arvalid, arready, rvalid, rready, bvalid, bready}
  ))
  else report("a_known_control");
  a_known_aw :
  assert property (@(posedge clk) rst_n && awvalid |-> !$isunknown(aw_payload))
  else report("a_known_aw");
  a_known_ar :
  assert property (@(posedge clk) rst_n && arvalid |-> !$isunknown(ar_payload))
  else report("a_known_ar");
  a_known_w :
  assert property (@(posedge clk) rst_n && wvalid |-> !$isunknown(
      {wstrb, wlast}
  ) && !$isunknown(
      wdata & wdata_mask
  ))
  else report("a_known_w");
  a_known_r :
  assert property (@(posedge clk) rst_n && rvalid |-> !$isunknown(r_payload))
  else report("a_known_r");
  a_known_b :
  assert property (@(posedge clk) rst_n && bvalid |-> !$isunknown(b_payload))
  else report("a_known_b");

  // ---------------------------------------------------------------------------
  // Burst bookkeeping
  // ---------------------------------------------------------------------------
  // W beats follow AW order and may run ahead of their AW handshake, so the
  // last flags of beats and the lengths of bursts are queued separately and
  // paired as both arrive.
  int unsigned ar_len_queue    [NUM_IDS] [$];
  int unsigned r_beat_count    [NUM_IDS];
  int unsigned aw_len_queue    [      $];
  bit          w_last_queue    [      $];
  int unsigned w_beat_index;
  int unsigned aw_index_queue  [NUM_IDS] [$];
  int unsigned aw_accepted;
  int unsigned w_bursts_done;
  int unsigned protocol_errors;

  bit          r_last_expected;
  bit          r_orphan;
  bit          b_orphan;
  bit          b_early;

  always_comb begin
    r_last_expected = 1'b0;
    r_orphan = 1'b0;
    if (rvalid && rst_n) begin
      if (ar_len_queue[rid].size() == 0) r_orphan = 1'b1;
      else if (ID_ORDERED) r_last_expected = (r_beat_count[rid] == ar_len_queue[rid][0]);
      else r_last_expected = rlast;
    end
    b_orphan = 1'b0;
    b_early  = 1'b0;
    if (bvalid && rst_n) begin
      if (aw_index_queue[bid].size() == 0) b_orphan = 1'b1;
      else if (ID_ORDERED && aw_index_queue[bid][0] >= w_bursts_done) b_early = 1'b1;
      else if (!ID_ORDERED && w_bursts_done == 0) b_early = 1'b1;
    end
  end

  a_r_orphan :
  assert property (@(posedge clk) rst_n && rvalid |-> !r_orphan)
  else report("a_r_orphan");
  a_r_last :
  assert property (@(posedge clk) rst_n && rvalid && !r_orphan |-> rlast == r_last_expected)
  else report("a_r_last");
  a_b_orphan :
  assert property (@(posedge clk) rst_n && bvalid |-> !b_orphan)
  else report("a_b_orphan");
  a_b_after_w :
  assert property (@(posedge clk) rst_n && bvalid && !b_orphan |-> !b_early)
  else report("a_b_after_w");

  // WLAST is judged as W beats and AW bursts pair up, and the verdict of a
  // cycle is checked at the next edge
  bit w_last_wrong;

  a_w_last :
  assert property (@(posedge clk) !w_last_wrong)
  else report("a_w_last");

  always_ff @(posedge clk) begin
    w_last_wrong = 1'b0;
    if (!rst_n) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        ar_len_queue[id].delete();
        aw_index_queue[id].delete();
        r_beat_count[id] = 0;
      end
      aw_len_queue.delete();
      w_last_queue.delete();
      w_beat_index  = 0;
      aw_accepted   = 0;
      w_bursts_done = 0;
    end else begin
      // read bursts
      if (arvalid && arready) ar_len_queue[arid].push_back(32'(arlen));
      if (rvalid && rready && ar_len_queue[rid].size() != 0) begin
        if (rlast) begin
          if (ID_ORDERED) void'(ar_len_queue[rid].pop_front());
          else begin
            // unordered port: drop the first burst of that length
            for (int index = 0; index < ar_len_queue[rid].size(); index++) begin
              if (ar_len_queue[rid][index] == r_beat_count[rid]) begin
                ar_len_queue[rid].delete(index);
                break;
              end
            end
          end
          r_beat_count[rid] = 0;
        end else begin
          r_beat_count[rid] = r_beat_count[rid] + 1;
        end
      end

      // write responses, judged against bursts complete before this cycle
      if (bvalid && bready && aw_index_queue[bid].size() != 0)
        void'(aw_index_queue[bid].pop_front());

      // write bursts
      if (awvalid && awready) begin
        aw_len_queue.push_back(32'(awlen));
        aw_index_queue[awid].push_back(aw_accepted);
        aw_accepted = aw_accepted + 1;
      end
      if (wvalid && wready) w_last_queue.push_back(wlast);
      while (aw_len_queue.size() != 0 && w_last_queue.size() != 0) begin
        if (w_last_queue[0] != (w_beat_index == aw_len_queue[0])) begin
          protocol_errors = protocol_errors + 1;
          w_last_wrong = 1'b1;
        end
        void'(w_last_queue.pop_front());
        if (w_beat_index == aw_len_queue[0]) begin
          void'(aw_len_queue.pop_front());
          w_beat_index  = 0;
          w_bursts_done = w_bursts_done + 1;
        end else begin
          w_beat_index = w_beat_index + 1;
        end
      end
    end
  end

endmodule
