// =============================================================================
// hw_l2_scoreboard.sv : bus monitor feeding the reference model
// =============================================================================

module hw_l2_scoreboard #(
    parameter int NUM_PARTITIONS = 64,
    parameter int NUM_WAYS       = 16,
    parameter int ADDR_WIDTH     = 40,
    parameter int MAX_REPORTS    = 20
) (
    input logic                  clk,
    input logic                  rst_n,
    // Upstream AXI4 slave of the block
    input logic                  s_axi_awvalid,
    input logic                  s_axi_awready,
    input logic [           7:0] s_axi_awid,
    input logic [ADDR_WIDTH-1:0] s_axi_awaddr,
    input logic [           7:0] s_axi_awlen,
    input logic [           2:0] s_axi_awsize,
    input logic [           1:0] s_axi_awburst,
    input logic [           7:0] s_axi_awuser,
    input logic                  s_axi_wvalid,
    input logic                  s_axi_wready,
    input logic [         511:0] s_axi_wdata,
    input logic [          63:0] s_axi_wstrb,
    input logic                  s_axi_wlast,
    input logic                  s_axi_bvalid,
    input logic                  s_axi_bready,
    input logic [           7:0] s_axi_bid,
    input logic [           1:0] s_axi_bresp,
    input logic                  s_axi_arvalid,
    input logic                  s_axi_arready,
    input logic [           7:0] s_axi_arid,
    input logic [ADDR_WIDTH-1:0] s_axi_araddr,
    input logic [           7:0] s_axi_arlen,
    input logic [           2:0] s_axi_arsize,
    input logic [           1:0] s_axi_arburst,
    input logic [           7:0] s_axi_aruser,
    input logic                  s_axi_rvalid,
    input logic                  s_axi_rready,
    input logic [           7:0] s_axi_rid,
    input logic [         511:0] s_axi_rdata,
    input logic [           1:0] s_axi_rresp,
    input logic                  s_axi_rlast,
    // Memory side, for the error responses of memory
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [           5:0] m_axi_awid,
    input logic [ADDR_WIDTH-1:0] m_axi_awaddr,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [          31:0] m_axi_wstrb,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [           5:0] m_axi_bid,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [           5:0] m_axi_arid,
    input logic [ADDR_WIDTH-1:0] m_axi_araddr,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic [           5:0] m_axi_rid,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_rlast
);

  import hw_l2_ref_pkg::*;

  hw_l2_ref_model                   model;

  longint unsigned                  cycle;
  int unsigned                      reports;
  bit                               was_in_reset;

  // Memory requests in flight, by ID, with the first error code of a read and
  // the strobes of a write
  logic            [ADDR_WIDTH-1:0] memory_reads     [64] [$];
  logic            [           1:0] memory_read_code [64];
  logic            [ADDR_WIDTH-1:0] memory_writes    [64] [$];
  logic            [          63:0] memory_strobes   [64] [$];
  int                               memory_aw_order  [ $];
  int unsigned                      memory_w_beat;
  logic            [          63:0] memory_w_strobes;

  initial begin
    model = new(NUM_PARTITIONS, NUM_WAYS);
    cycle = 0;
    reports = 0;
    was_in_reset = 0;
  end

  function automatic void judge(input bit ok, input string where);
    if (ok) return;
    reports++;
    if (reports <= MAX_REPORTS)
      $error("hw_l2_scoreboard: cycle %0d: %s: %s", cycle, where, model.last_message);
  endfunction

  // ===========================================================================
  // Events of one cycle: acceptances, then W, memory notes and responses
  // ===========================================================================
  // A response and an acceptance on one line in the same cycle count as
  // overlapping, so acceptances are taken first.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (!was_in_reset) model.block_reset();
      for (int id = 0; id < 64; id++) begin
        memory_reads[id].delete();
        memory_read_code[id] = REF_OKAY;
        memory_writes[id].delete();
        memory_strobes[id].delete();
      end
      memory_aw_order.delete();
      memory_w_beat = 0;
      memory_w_strobes = '0;
      was_in_reset = 1;
    end else begin
      was_in_reset = 0;

      // Acceptance, in the block's order (AR and AW alternate)
      if (s_axi_arvalid && s_axi_arready)
        judge(model.accept_read(
              s_axi_arid,
              40'(s_axi_araddr),
              s_axi_arlen,
              s_axi_arsize,
              s_axi_arburst,
              s_axi_aruser,
              cycle
              ), "AR");
      if (s_axi_awvalid && s_axi_awready)
        judge(model.accept_write(
              s_axi_awid,
              40'(s_axi_awaddr),
              s_axi_awlen,
              s_axi_awsize,
              s_axi_awburst,
              s_axi_awuser,
              cycle
              ), "AW");
      if (s_axi_wvalid && s_axi_wready)
        judge(model.write_data(s_axi_wdata, s_axi_wstrb, s_axi_wlast), "W");

      // Memory errors. A failed read passes on the code of its first beat
      // that was not OKAY, and a failed write loses the bytes it carried.
      if (m_axi_arvalid && m_axi_arready) memory_reads[m_axi_arid].push_back(m_axi_araddr);
      if (m_axi_awvalid && m_axi_awready) begin
        memory_writes[m_axi_awid].push_back(m_axi_awaddr);
        memory_aw_order.push_back(int'(m_axi_awid));
      end
      if (m_axi_wvalid && m_axi_wready) begin
        memory_w_strobes[memory_w_beat*32+:32] = m_axi_wstrb;
        memory_w_beat++;
        if (memory_w_beat == 2) begin
          if (memory_aw_order.size() != 0)
            memory_strobes[memory_aw_order.pop_front()].push_back(memory_w_strobes);
          memory_w_beat = 0;
          memory_w_strobes = '0;
        end
      end
      if (m_axi_rvalid && m_axi_rready && memory_reads[m_axi_rid].size() != 0) begin
        if (m_axi_rresp != REF_OKAY && memory_read_code[m_axi_rid] == REF_OKAY) begin
          memory_read_code[m_axi_rid] = m_axi_rresp;
          model.note_memory_read_error(34'(memory_reads[m_axi_rid][0] >> 6), m_axi_rresp, cycle);
        end
        if (m_axi_rlast) begin
          void'(memory_reads[m_axi_rid].pop_front());
          memory_read_code[m_axi_rid] = REF_OKAY;
        end
      end
      if (m_axi_bvalid && m_axi_bready && memory_writes[m_axi_bid].size() != 0) begin
        logic [63:0] strobes;
        strobes = memory_strobes[m_axi_bid].size() != 0 ? memory_strobes[m_axi_bid].pop_front() : '1;
        if (m_axi_bresp != REF_OKAY)
          model.note_memory_write_error(34'(memory_writes[m_axi_bid][0] >> 6), strobes);
        void'(memory_writes[m_axi_bid].pop_front());
      end

      // Responses
      if (s_axi_rvalid && s_axi_rready)
        judge(model.read_beat(s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast, cycle), "R");
      if (s_axi_bvalid && s_axi_bready) judge(model.write_response(s_axi_bid, s_axi_bresp), "B");
    end
    cycle++;
  end

  // ===========================================================================
  // End of test
  // ===========================================================================
  function automatic int unsigned violations();
    return model.violations;
  endfunction

  function automatic int unsigned responses_checked();
    return model.responses_checked;
  endfunction

  function automatic int unsigned outstanding();
    return model.outstanding();
  endfunction

  function automatic int unsigned merges();
    return model.merges();
  endfunction

  function automatic int unsigned loosenings();
    return model.loosenings();
  endfunction

  function automatic string peaks();
    return model.peaks();
  endfunction

endmodule
