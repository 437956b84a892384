// =============================================================================
// tb_top_share_count.sv : memory-port candidate gaps per share window
// =============================================================================

// The pending bits stay up for one cycle after the issue, so a gap is seen
// one cycle short. The counter is bound into tb_top as an instance of its
// own, which leaves the random seeds of the testbench's own processes as
// they were.
module tb_top_share_count #(
    parameter integer READS  = 64,
    parameter integer WRITES = 64,
    parameter integer PART_W = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [        READS-1:0] rd_pending,
    input logic [ READS*PART_W-1:0] rd_partition,
    input logic [       WRITES-1:0] wr_pending,
    input logic [WRITES*PART_W-1:0] wr_partition,
    input logic                     arvalid,
    input logic                     arready,
    input logic [              5:0] arid,
    input logic [             63:0] araddr,
    input logic                     rvalid,
    input logic                     rready,
    input logic                     rlast,
    input logic [              5:0] rid
);

  localparam int PARTITIONS = 1 << PART_W;

  int unsigned no_read     [PARTITIONS];
  int unsigned no_candidate[PARTITIONS];
  longint      held_sum    [PARTITIONS];
  int unsigned held_many   [PARTITIONS];
  int          at_memory   [PARTITIONS];
  int          id_partition[        64] [$];
  int unsigned cycles;
  int unsigned window;
  bit          running;

  always @(posedge clk) begin
    running = rst_n && tb_top.share_model != null && tb_top.share_model.running;

    // Reads out at the memory
    if (!rst_n) begin
      foreach (at_memory[p]) at_memory[p] = 0;
      foreach (id_partition[i]) id_partition[i].delete();
    end else begin
      if (arvalid && arready) begin
        id_partition[arid].push_back(int'((araddr >> 32) & 64'h3F));
        at_memory[int'((araddr>>32)&64'h3F)]++;
      end
      if (rvalid && rready && rlast && id_partition[rid].size() != 0)
        at_memory[id_partition[rid].pop_front()]--;
    end

    if (!running) begin
      foreach (no_read[p]) begin
        no_read[p]      = 0;
        no_candidate[p] = 0;
        held_sum[p]     = 0;
        held_many[p]    = 0;
      end
      cycles = 0;
      window = 0;
    end else begin
      bit has_read [PARTITIONS];
      bit has_write[PARTITIONS];
      foreach (has_read[p]) begin
        has_read[p]  = 0;
        has_write[p] = 0;
      end
      for (int c = 0; c < READS; c++)
      if (rd_pending[c] === 1'b1) has_read[int'(rd_partition[c*PART_W+:PART_W])] = 1;
      for (int c = 0; c < WRITES; c++)
      if (wr_pending[c] === 1'b1) has_write[int'(wr_partition[c*PART_W+:PART_W])] = 1;
      foreach (no_read[p]) begin
        if (!has_read[p]) begin
          int held;
          held = tb_top.share_inside[p] - at_memory[p];
          no_read[p]++;
          held_sum[p] += held;
          if (held > 4) held_many[p]++;
        end
        if (!has_read[p] && !has_write[p]) no_candidate[p]++;
      end

      // Window boundary
      cycles++;
      if (cycles == tb_top.share_model.window_cycles) begin
        foreach (no_read[p])
        if (tb_top.share_model.backlogged[p])
          $display(
              "tb_top: share window %0d partition %0d: %0d cycles without a read candidate, %0d without any candidate; in them %0.1f requests inside and not at the memory on average, more than 4 in %0d",
              window,
              p,
              no_read[p],
              no_candidate[p],
              no_read[p] != 0 ? real'(held_sum[p]) / real'(no_read[p]) : 0.0,
              held_many[p]
          );
        foreach (no_read[p]) begin
          no_read[p]      = 0;
          no_candidate[p] = 0;
          held_sum[p]     = 0;
          held_many[p]    = 0;
        end
        cycles = 0;
        window++;
      end
    end
  end

endmodule

// A netlist keeps no memory port to read the candidates from.
`ifndef HW_L2_NETLIST
bind tb_top tb_top_share_count #(
    .READS (NUM_BANKS * MSHRS_PER_BANK),
    .WRITES(NUM_BANKS * WBB_ENTRIES),
    .PART_W(`HW_L2_PART_W)
) u_share_count (
    .clk         (clk),
    .rst_n       (rst_n),
    .rd_pending  (u_dut.u_memport.s_rd_pending),
    .rd_partition(u_dut.u_memport.s_rd_partition),
    .wr_pending  (u_dut.u_memport.s_wr_pending),
    .wr_partition(u_dut.u_memport.s_wr_partition),
    .arvalid     (m_axi_arvalid),
    .arready     (m_axi_arready),
    .arid        (m_axi_arid),
    .araddr      (64'(m_axi_araddr)),
    .rvalid      (m_axi_rvalid),
    .rready      (m_axi_rready),
    .rlast       (m_axi_rlast),
    .rid         (m_axi_rid)
);
`endif
