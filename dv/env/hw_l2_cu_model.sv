// =============================================================================
// hw_l2_cu_model.sv : coherence-unit model, AXI4 master of the L2
// =============================================================================

module hw_l2_cu_model
  import hw_l2_traffic_pkg::*;
#(
    parameter int NUM_PARTITIONS = 64,
    parameter int ADDR_W         = 40,
    parameter int ID_W           = 8,
    parameter int USER_W         = 8,
    parameter int DATA_W         = 512,
    parameter int STRB_W         = DATA_W / 8
) (
    input logic clk,
    input logic rst_n,

    output logic              awvalid,
    input  logic              awready,
    output logic [  ID_W-1:0] awid,
    output logic [ADDR_W-1:0] awaddr,
    output logic [       7:0] awlen,
    output logic [       2:0] awsize,
    output logic [       1:0] awburst,
    output logic              awlock,
    output logic [       3:0] awcache,
    output logic [       2:0] awprot,
    output logic [       3:0] awqos,
    output logic [USER_W-1:0] awuser,

    output logic              wvalid,
    input  logic              wready,
    output logic [DATA_W-1:0] wdata,
    output logic [STRB_W-1:0] wstrb,
    output logic              wlast,

    input  logic            bvalid,
    output logic            bready,
    input  logic [ID_W-1:0] bid,
    input  logic [     1:0] bresp,

    output logic              arvalid,
    input  logic              arready,
    output logic [  ID_W-1:0] arid,
    output logic [ADDR_W-1:0] araddr,
    output logic [       7:0] arlen,
    output logic [       2:0] arsize,
    output logic [       1:0] arburst,
    output logic              arlock,
    output logic [       3:0] arcache,
    output logic [       2:0] arprot,
    output logic [       3:0] arqos,
    output logic [USER_W-1:0] aruser,

    input  logic              rvalid,
    output logic              rready,
    input  logic [  ID_W-1:0] rid,
    input  logic [DATA_W-1:0] rdata,
    input  logic [       1:0] rresp,
    input  logic              rlast,

    input logic [NUM_PARTITIONS-1:0] part_full
);

  localparam int NUM_IDS = 1 << ID_W;

  // ---------------------------------------------------------------------------
  // Settings, written by the test
  // ---------------------------------------------------------------------------
  hw_l2_core_gen cores                                                               [      $];
  int unsigned   rready_pct = 100;
  int unsigned   bready_pct = 100;
  int unsigned   w_delay_max = 0;
  int unsigned   w_pct = 100;
  bit            honour_part_full = 1'b1;
  int unsigned   ready_block = 0;  // R and B ready in long open and closed stretches

  // ---------------------------------------------------------------------------
  // Record for a scoreboard
  // ---------------------------------------------------------------------------
  hw_l2_axi_txn  accepted_log                                                        [      $];
  hw_l2_axi_txn  done_log                                                            [      $];
  int unsigned   accepted_count;
  int unsigned   done_count;
  longint        cycle;

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------
  hw_l2_axi_txn  ar_txn;
  hw_l2_axi_txn  aw_txn;
  bit            ar_held;
  bit            aw_held;

  // outstanding requests per ID, oldest first
  hw_l2_axi_txn  read_queue                                                          [NUM_IDS] [$];
  hw_l2_axi_txn  write_queue                                                         [NUM_IDS] [$];

  typedef struct {
    bit [DATA_W-1:0] data;
    bit [STRB_W-1:0] strb;
    bit              last;
    longint          release_cycle;
  } w_beat_t;
  w_beat_t     w_queue   [$];
  int unsigned next_core;

  function automatic bit index_full(int partition_index);
    if (!honour_part_full || partition_index >= NUM_PARTITIONS) return 1'b0;
    return part_full[partition_index] !== 1'b0;
  endfunction

  function automatic bit partition_full(hw_l2_axi_txn txn);
    return index_full(txn.partition());
  endfunction

  // A request stays presented once shown. Before that it is shown only while
  // its partition flag is clear in the same cycle. The valids are built from
  // registered copies so that every reader sees them change after the edge.
  logic ar_candidate;
  logic aw_candidate;
  logic ar_shown;
  logic aw_shown;
  int   ar_partition;
  int   aw_partition;

  logic w_shown;
  assign wvalid = rst_n && w_shown;

  always_comb begin
    arvalid = rst_n && ar_candidate && (ar_shown || !index_full(ar_partition));
    awvalid = rst_n && aw_candidate && (aw_shown || !index_full(aw_partition));
  end

  // ---------------------------------------------------------------------------
  // Request selection
  // ---------------------------------------------------------------------------
  // Latency-class cores are offered first, then the rest round robin. A core
  // is skipped while its head request's partition is full.
  function automatic int pick_core(bit write);
    int count;
    int index;
    count = cores.size();
    for (int pass = 0; pass < 2; pass++) begin
      for (int offset = 0; offset < count; offset++) begin
        index = (next_core + offset) % count;
        if (cores[index].latency_class != (pass == 0)) continue;
        if (cores[index].head == null || cores[index].head.write != write) continue;
        if (cores[index].outstanding >= cores[index].max_outstanding) continue;
        if (partition_full(cores[index].head)) continue;
        return index;
      end
    end
    return -1;
  endfunction

  task automatic drive_ar(hw_l2_axi_txn txn);
    arid    <= ID_W'(txn.id);
    araddr  <= ADDR_W'(txn.addr);
    arlen   <= txn.len;
    arsize  <= txn.size;
    arburst <= txn.burst;
    arlock  <= txn.lock;
    aruser  <= USER_W'(txn.user);
    arcache <= 4'($urandom);
    arprot  <= 3'($urandom);
    arqos   <= 4'($urandom);
  endtask

  task automatic drive_aw(hw_l2_axi_txn txn);
    awid    <= ID_W'(txn.id);
    awaddr  <= ADDR_W'(txn.addr);
    awlen   <= txn.len;
    awsize  <= txn.size;
    awburst <= txn.burst;
    awlock  <= txn.lock;
    awuser  <= USER_W'(txn.user);
    awcache <= 4'($urandom);
    awprot  <= 3'($urandom);
    awqos   <= 4'($urandom);
  endtask

  function automatic void reset_state();
    ar_txn  = null;
    aw_txn  = null;
    ar_held = 1'b0;
    aw_held = 1'b0;
    w_queue.delete();
    for (int id = 0; id < NUM_IDS; id++) begin
      read_queue[id].delete();
      write_queue[id].delete();
    end
    foreach (cores[index]) cores[index].outstanding = 0;
  endfunction

  initial begin
    ar_candidate = 1'b0;
    aw_candidate = 1'b0;
    ar_shown     = 1'b0;
    aw_shown     = 1'b0;
    ar_partition = 0;
    aw_partition = 0;
    ar_txn       = null;
    aw_txn       = null;
    w_shown      = 1'b0;
    rready       = 1'b0;
    bready       = 1'b0;
  end

  initial begin
    {arid, araddr, arlen, arsize, arburst} = '0;
    {arlock, aruser, arcache, arprot, arqos} = '0;
    {awid, awaddr, awlen, awsize, awburst} = '0;
    {awlock, awuser, awcache, awprot, awqos} = '0;
    {wdata, wstrb, wlast} = '0;
  end

  always @(posedge clk) begin
    hw_l2_axi_txn txn;
    int chosen;
    cycle <= cycle + 1;

    if (!rst_n) begin
      reset_state();
      w_shown <= 1'b0;
      rready  <= 1'b0;
      bready  <= 1'b0;
    end else begin
      // ---------------------------------------------------------------------
      // Address handshakes of the cycle just ended
      // ---------------------------------------------------------------------
      if (arvalid) begin
        if (!ar_held) begin
          ar_txn.present_cycle = cycle;
          cores[ar_txn.core].head = null;
          cores[ar_txn.core].outstanding++;
        end
        if (arready) begin
          ar_txn.accept_cycle = cycle;
          ar_txn.accept_index = accepted_count++;
          read_queue[ar_txn.id].push_back(ar_txn);
          accepted_log.push_back(ar_txn);
          ar_txn  = null;
          ar_held = 1'b0;
        end else begin
          ar_held = 1'b1;
        end
      end
      if (awvalid) begin
        if (!aw_held) begin
          // W beats follow the AW as soon as it is shown
          aw_txn.present_cycle = cycle;
          cores[aw_txn.core].head = null;
          cores[aw_txn.core].outstanding++;
          foreach (aw_txn.wdata[beat]) begin
            w_beat_t entry;
            entry.data = DATA_W'(aw_txn.wdata[beat]);
            entry.strb = STRB_W'(aw_txn.wstrb[beat]);
            entry.last = (beat == aw_txn.wdata.size() - 1);
            entry.release_cycle = cycle;
            if (w_delay_max != 0) entry.release_cycle += longint'($urandom_range(w_delay_max, 0));
            w_queue.push_back(entry);
          end
        end
        if (awready) begin
          aw_txn.accept_cycle = cycle;
          aw_txn.accept_index = accepted_count++;
          write_queue[aw_txn.id].push_back(aw_txn);
          accepted_log.push_back(aw_txn);
          aw_txn  = null;
          aw_held = 1'b0;
        end else begin
          aw_held = 1'b1;
        end
      end

      // ---------------------------------------------------------------------
      // Data and responses
      // ---------------------------------------------------------------------
      if (wvalid && wready) void'(w_queue.pop_front());
      if (!(wvalid && !wready)) begin
        if (w_queue.size() != 0 && w_queue[0].release_cycle <= cycle && ($urandom % 100) < w_pct) begin
          w_shown <= 1'b1;
          wdata   <= w_queue[0].data;
          wstrb   <= w_queue[0].strb;
          wlast   <= w_queue[0].last;
        end else begin
          w_shown <= 1'b0;
        end
      end

      if (rvalid && rready) begin
        if (read_queue[rid].size() == 0) begin
          $error("%m: R with ID 0x%0h and no read outstanding", rid);
        end else begin
          txn = read_queue[rid][0];
          txn.rdata.push_back(rdata);
          txn.resp.push_back(rresp);
          if (rlast) begin
            void'(read_queue[rid].pop_front());
            txn.done_cycle = cycle;
            if (txn.core >= 0 && txn.core < cores.size() && cores[txn.core].outstanding > 0)
              cores[txn.core].outstanding--;
            done_log.push_back(txn);
            done_count++;
          end
        end
      end
      if (bvalid && bready) begin
        if (write_queue[bid].size() == 0) begin
          $error("%m: B with ID 0x%0h and no write outstanding", bid);
        end else begin
          txn = write_queue[bid].pop_front();
          txn.resp.push_back(bresp);
          txn.done_cycle = cycle;
          if (txn.core >= 0 && txn.core < cores.size() && cores[txn.core].outstanding > 0)
            cores[txn.core].outstanding--;
          done_log.push_back(txn);
          done_count++;
        end
      end
      if (ready_block != 0) begin
        // open half of every stretch of 2 x ready_block cycles
        rready <= (cycle % longint'(2 * ready_block)) >= longint'(ready_block);
        bready <= ((cycle + longint'(ready_block) / 2) % longint'(2 * ready_block)) >= longint'(ready_block);
      end else begin
        rready <= ($urandom % 100) < rready_pct;
        bready <= ($urandom % 100) < bready_pct;
      end
    end

    // -----------------------------------------------------------------------
    // New requests, also in reset so that one is shown in the first cycle after
    // -----------------------------------------------------------------------
    foreach (cores[index]) begin
      if (cores[index].head == null) cores[index].head = cores[index].next();
    end
    // A candidate not yet shown stays its core's head and may be replaced
    if (!ar_held) begin
      ar_txn = null;
      chosen = pick_core(1'b0);
      if (chosen >= 0) begin
        ar_txn = cores[chosen].head;
        drive_ar(ar_txn);
      end
    end
    if (!aw_held) begin
      aw_txn = null;
      chosen = pick_core(1'b1);
      if (chosen >= 0) begin
        aw_txn = cores[chosen].head;
        drive_aw(aw_txn);
      end
    end
    if (cores.size() != 0) next_core = (next_core + 1) % cores.size();

    ar_candidate <= ar_txn != null;
    aw_candidate <= aw_txn != null;
    ar_shown     <= ar_held;
    aw_shown     <= aw_held;
    ar_partition <= (ar_txn != null) ? ar_txn.partition() : 0;
    aw_partition <= (aw_txn != null) ? aw_txn.partition() : 0;
  end

endmodule
