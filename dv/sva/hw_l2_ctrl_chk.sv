// =============================================================================
// hw_l2_ctrl_chk.sv : control unit register and commit rules
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_ctrl_chk #(
    parameter int NUM_BANKS      = 4,
    parameter int NUM_WAYS       = 16,
    parameter int NUM_PARTITIONS = 64,
    parameter int MSHRS_PER_BANK = 16,
    parameter int SET_W          = 10,
    parameter int COUNT_W        = `HW_L2_COUNT_W
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               s_apb_psel,
    input logic                               s_apb_penable,
    input logic                               s_apb_pwrite,
    input logic [      `HW_L2_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [      `HW_L2_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [      `HW_L2_APB_DATA_W-1:0] s_apb_prdata,
    input logic                               s_apb_pready,
    input logic                               s_apb_pslverr,
    input logic                               irq,
    input logic [ COUNT_W*NUM_PARTITIONS-1:0] cfg_mshr_min,
    input logic [ COUNT_W*NUM_PARTITIONS-1:0] cfg_mshr_max,
    input logic [NUM_WAYS*NUM_PARTITIONS-1:0] cfg_part_mask,
    input logic [NUM_WAYS*NUM_PARTITIONS-1:0] shadow_mask,
    input logic [       4*NUM_PARTITIONS-1:0] cfg_weight,
    input logic [       8*NUM_PARTITIONS-1:0] cfg_req_limit,
    input logic [       9*NUM_PARTITIONS-1:0] cfg_bw_min,
    input logic [       9*NUM_PARTITIONS-1:0] cfg_bw_max,
    input logic [ COUNT_W*NUM_PARTITIONS-1:0] cfg_floor,
    input logic [ COUNT_W*NUM_PARTITIONS-1:0] cfg_ceiling,
    input logic [         NUM_PARTITIONS-1:0] cfg_latency_class,
    input logic [         NUM_PARTITIONS-1:0] cfg_strict,
    input logic [                        7:0] cfg_req_reserve,
    input logic [                        7:0] cfg_burst,
    input logic [                       31:0] cfg_epoch_length,
    input logic                               m_commit_hold,
    input logic [              NUM_BANKS-1:0] m_commit_drained,
    input logic                               commit_pending,
    input logic                               maint_done_event,
    input logic                               uncorr_event,
    input logic                               status_maint_done,
    input logic                               status_uncorr_err,
    input logic [                        1:0] irq_enable,
    // Maintenance and allocator apply
    input logic                               apply_now,
    input logic                               s_apply_ready,
    input logic                               maint_busy,
    input logic [              NUM_BANKS-1:0] m_walk_valid,
    input logic [              NUM_BANKS-1:0] m_walk_ready,
    input logic [        NUM_BANKS*SET_W-1:0] m_walk_set,
    input logic [              NUM_BANKS-1:0] m_walk_done_valid,
    input logic                               m_mark_valid,
    input logic                               cfg_init_done
);

  localparam logic [15:0] STATUS = 16'h0020;
  localparam logic [15:0] MASK_COMMIT = 16'h0110;
  localparam logic [15:0] MAINT_CTRL = 16'h0040;
  localparam logic [15:0] MAINT_PART = 16'h0060;
  localparam logic [15:0] PART_BASE = 16'h1000;
  localparam int PART_STRIDE = 'h20;

  // Cycles after the first one out of reset, so $past sees no reset value
  logic live;
  always_ff @(posedge clk) live <= rst_n;

  wire access = s_apb_psel && s_apb_penable;
  wire done = access && s_apb_pready;
  wire write_ok = done && s_apb_pwrite && !s_apb_pslverr;
  wire write_err = done && s_apb_pwrite && s_apb_pslverr;
  wire [15:0] addr = s_apb_paddr;

  // ===========================================================================
  // APB response
  // ===========================================================================
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready && !s_apb_pslverr && !irq);
  // A write completes in its first access cycle and a read in its second
  logic waiting;
  always_ff @(posedge clk) waiting <= rst_n && access && !s_apb_pready;
  wire first_access = access && !waiting;
  // except a PART_MSHR write, which waits for its minima sum as a read does
  wire slow_write = s_apb_pwrite && s_apb_paddr[15:11] == 5'b00010 &&
      {1'b0, s_apb_paddr[10:5]} < 7'(NUM_PARTITIONS) && s_apb_paddr[4:2] == 3'd3;
  a_write_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) live && first_access && s_apb_pwrite &&
                   !slow_write |-> s_apb_pready);
  // and a read of a counter or monitor register, which umon answers, in its
  // third
  wire umon_block = s_apb_paddr[15:13] == 3'b001;
  a_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) live && first_access &&
                   ((!s_apb_pwrite && !umon_block) || slow_write) |-> !s_apb_pready ##1
                   (!s_apb_psel || s_apb_pready));
  a_umon_wait :
  assert property (@(posedge clk) disable iff (!rst_n) live && first_access && !s_apb_pwrite &&
                   umon_block |-> !s_apb_pready ##2 (!s_apb_psel || s_apb_pready ||
                                                     $past(
      s_apb_pready
  )));
  a_ready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |-> access);
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_pready);
  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_prdata == '0);
  a_known_response :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !$isunknown(
      {s_apb_pslverr, s_apb_prdata}
  ));

  // ===========================================================================
  // PSLVERR cases
  // ===========================================================================
  wire unaligned = |addr[1:0];
  wire in_gap = (addr >= 16'h0200 && addr < 16'h0400) || (addr >= 16'h0500 && addr < 16'h1000) ||
      (addr >= 16'h1800 && addr < 16'h2000) || (addr >= 16'h2400 && addr < 16'h3000) ||
      (addr >= 16'h3400);
  wire [5:0] part_row = addr[10:5];
  localparam logic [6:0] PARTS = 7'(NUM_PARTITIONS);
  wire in_part = (addr[15:11] == 5'b00010);
  wire part_absent = (in_part && {1'b0, part_row} >= PARTS) ||
      (addr[15:8] == 8'h04 && {1'b0, addr[7:2]} >= PARTS) ||
      (addr[15:10] == 6'b001000 && {1'b0, addr[9:4]} >= PARTS) || (in_part && addr[4:2] == 3'd7);
  wire part_mask_write = s_apb_pwrite && in_part && addr[4:2] == 3'd0;
  wire pending_write = s_apb_pwrite && ((in_part && addr[4:2] == 3'd1) || addr == MASK_COMMIT);

  a_unaligned :
  assert property (@(posedge clk) disable iff (!rst_n) done && unaligned |-> s_apb_pslverr);
  a_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n) done && (in_gap || part_absent) |->
                   s_apb_pslverr);
  a_live_mask_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) done && part_mask_write |-> s_apb_pslverr);
  a_pending_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) done && pending_write && commit_pending |->
                   s_apb_pslverr);

  // Sum of the minima that a PART_MSHR write would leave, from the live rows
  int unsigned sum_live;
  int unsigned sum_other;
  always_comb begin
    sum_live  = 0;
    sum_other = 0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      sum_live += 32'(cfg_mshr_min[p*COUNT_W+:COUNT_W]);
      if (p != int'(part_row)) sum_other += 32'(cfg_mshr_min[p*COUNT_W+:COUNT_W]);
    end
  end
  wire mshr_write = s_apb_pwrite && in_part && addr[4:2] == 3'd3 && !unaligned &&
      {1'b0, part_row} < PARTS;

  a_mshr_sum_refused :
  assert property (@(posedge clk) disable iff (!rst_n) done && mshr_write &&
                   (sum_other + 32'(s_apb_pwdata[7:0]) > MSHRS_PER_BANK) |-> s_apb_pslverr);

  // A refused write changes no setting
  localparam int SETTINGS_BITS = NUM_PARTITIONS * (NUM_WAYS + 4 * COUNT_W + 4 + 8 + 18 + 2) +
      8 + 8 + 32 + 2;
  logic [SETTINGS_BITS-1:0] settings_now;
  assign settings_now = {
    shadow_mask,
    cfg_mshr_min,
    cfg_mshr_max,
    cfg_weight,
    cfg_req_limit,
    cfg_bw_min,
    cfg_bw_max,
    cfg_floor,
    cfg_ceiling,
    cfg_latency_class,
    cfg_strict,
    cfg_req_reserve,
    cfg_burst,
    cfg_epoch_length,
    irq_enable
  };

  a_refused_write_no_change :
  assert property (@(posedge clk) disable iff (!rst_n) write_err |=> $stable(settings_now));

  // ===========================================================================
  // Reserved minima in the live registers
  // ===========================================================================
  a_minima_fit :
  assert property (@(posedge clk) disable iff (!rst_n) live |-> sum_live <= MSHRS_PER_BANK);

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_row
    a_min_below_max :
    assert property (@(posedge clk) disable iff (!rst_n) live |->
                     cfg_mshr_min[p*COUNT_W+:COUNT_W] <= cfg_mshr_max[p*COUNT_W+:COUNT_W] &&
                     cfg_mshr_max[p*COUNT_W+:COUNT_W] != '0 &&
                     32'(cfg_mshr_max[p*COUNT_W+:COUNT_W]) <= MSHRS_PER_BANK);
  end

  // ===========================================================================
  // Mask commit
  // ===========================================================================
  wire drained = &m_commit_drained;
  wire commit_write = (write_ok && addr == MASK_COMMIT && s_apb_pwdata[0]) || apply_now;

  a_switch_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) live && !$stable(
      cfg_part_mask
  ) |-> $past(
      m_commit_hold && drained
  ));
  a_switch_whole :
  assert property (@(posedge clk) disable iff (!rst_n) live && $past(
      m_commit_hold && drained
  ) |-> cfg_part_mask == $past(
      shadow_mask
  ) && !m_commit_hold);
  a_hold_until_drained :
  assert property (@(posedge clk) disable iff (!rst_n) m_commit_hold && !drained |=> m_commit_hold);
  a_hold_from_commit :
  assert property (@(posedge clk) disable iff (!rst_n) live && $rose(
      m_commit_hold
  ) |-> $past(
      commit_write
  ));
  a_commit_starts_hold :
  assert property (@(posedge clk) disable iff (!rst_n) commit_write |=> m_commit_hold &&
                   commit_pending);
  a_pending_covers_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_commit_hold |-> commit_pending);
  a_pending_past_switch :
  assert property (@(posedge clk) disable iff (!rst_n) live && $past(
      m_commit_hold && drained
  ) |-> commit_pending ##1 !commit_pending);
  a_shadow_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) commit_pending |=> $stable(shadow_mask));

  // ===========================================================================
  // Walker handshakes and apply
  // ===========================================================================
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_walk
    // One set op per bank: after a take, nothing until its done report
    logic outstanding;
    always_ff @(posedge clk) begin
      if (!rst_n) outstanding <= 1'b0;
      else if (m_walk_valid[b] && m_walk_ready[b]) outstanding <= 1'b1;
      else if (m_walk_done_valid[b]) outstanding <= 1'b0;
    end

    a_walk_valid_held :
    assert property (@(posedge clk) disable iff (!rst_n) m_walk_valid[b] && !m_walk_ready[b] |=>
                     m_walk_valid[b] && $stable(
        m_walk_set[b*SET_W+:SET_W]
    ));
    a_walk_one_op :
    assert property (@(posedge clk) disable iff (!rst_n) outstanding |-> !m_walk_valid[b]);
    a_walk_after_init :
    assert property (@(posedge clk) disable iff (!rst_n) m_walk_valid[b] |-> cfg_init_done);
  end

  a_marks_single_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) m_mark_valid |=> !m_mark_valid);
  a_apply_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) s_apply_ready |-> apply_now &&
                   !commit_pending);
  wire maint_write = s_apb_pwrite && ({addr[15:2], 2'b00} >= MAINT_CTRL) &&
      ({addr[15:2], 2'b00} <= MAINT_PART);
  a_maint_write_refused_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done && maint_write && maint_busy |->
                   s_apb_pslverr);

  // ===========================================================================
  // Sticky status and interrupt
  // ===========================================================================
  wire status_write = write_ok && addr == STATUS;
  wire clear_maint = status_write && s_apb_pwdata[0];
  wire clear_uncorr = status_write && s_apb_pwdata[1];

  a_maint_done_set :
  assert property (@(posedge clk) disable iff (!rst_n) maint_done_event |=> status_maint_done);
  a_maint_done_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) status_maint_done && !clear_maint |=>
                   status_maint_done);
  a_maint_done_source :
  assert property (@(posedge clk) disable iff (!rst_n) !status_maint_done && !maint_done_event |=>
                   !status_maint_done);
  a_maint_done_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear_maint && !maint_done_event |=>
                   !status_maint_done);
  a_uncorr_set :
  assert property (@(posedge clk) disable iff (!rst_n) uncorr_event |=> status_uncorr_err);
  a_uncorr_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) status_uncorr_err && !clear_uncorr |=>
                   status_uncorr_err);
  a_uncorr_source :
  assert property (@(posedge clk) disable iff (!rst_n) !status_uncorr_err && !uncorr_event |=>
                   !status_uncorr_err);
  a_uncorr_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear_uncorr && !uncorr_event |=>
                   !status_uncorr_err);
  a_irq_equation :
  assert property (@(posedge clk) disable iff (!rst_n) live |-> irq == $past(
      (status_maint_done && irq_enable[0]) || (status_uncorr_err && irq_enable[1])
  ));

endmodule

bind hw_l2_ctrl hw_l2_ctrl_chk #(
    .NUM_BANKS     (NUM_BANKS),
    .NUM_WAYS      (NUM_WAYS),
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .MSHRS_PER_BANK(MSHRS_PER_BANK),
    .SET_W         (SET_W),
    .COUNT_W       (COUNT_W)
) u_ctrl_chk (
    .status_maint_done(u_global.maint_done_reg),
    .status_uncorr_err(u_global.uncorr_reg),
    .irq_enable       (u_global.irq_enable_reg),
    .apply_now        (apply_now),
    .maint_busy       (maint_busy),
    .*
);
