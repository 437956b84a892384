// =============================================================================
// tb_alloc_reset.sv : allocation engine netlist leaving reset from X
// =============================================================================

`include "hw_l2_defs.vh"

module tb_alloc_reset;

  localparam int NUM_WAYS = 16;
  localparam int NUM_PARTITIONS = 64;
  localparam int PART_W = `HW_L2_PART_W;
  localparam int COUNT_W = `HW_L2_COUNT_W;
  localparam int GROUPS = `HW_L2_NUM_GROUPS;
  localparam int HIT_W = 32;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 64;

  // ===========================================================================
  // Clock, reset and netlist
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic                               s_act_valid;
  logic [                 PART_W-1:0] s_act_partition;
  wire                                m_epoch_valid;
  logic                               s_snap_valid;
  logic [  GROUPS*NUM_WAYS*HIT_W-1:0] s_snap_hits;
  logic [                 GROUPS-1:0] s_snap_enable;
  logic [          GROUPS*PART_W-1:0] s_snap_partition;
  logic [NUM_WAYS*NUM_PARTITIONS-1:0] cfg_part_mask;
  logic [ COUNT_W*NUM_PARTITIONS-1:0] cfg_floor;
  logic [ COUNT_W*NUM_PARTITIONS-1:0] cfg_ceiling;
  logic                               cfg_alloc_enable;
  logic                               cfg_alloc_mode;
  logic [                       31:0] cfg_epoch_length;
  logic                               s_epoch_restart;
  wire                                m_run_start;
  wire                                m_run_done;
  wire                                m_run_infeasible;
  wire                                m_running;
  wire  [NUM_WAYS*NUM_PARTITIONS-1:0] m_result_mask;
  wire                                m_apply_valid;
  logic                               m_apply_ready;

  hw_l2_alloc dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_act_valid     (s_act_valid),
      .s_act_partition (s_act_partition),
      .m_epoch_valid   (m_epoch_valid),
      .s_snap_valid    (s_snap_valid),
      .s_snap_hits     (s_snap_hits),
      .s_snap_enable   (s_snap_enable),
      .s_snap_partition(s_snap_partition),
      .cfg_part_mask   (cfg_part_mask),
      .cfg_floor       (cfg_floor),
      .cfg_ceiling     (cfg_ceiling),
      .cfg_alloc_enable(cfg_alloc_enable),
      .cfg_alloc_mode  (cfg_alloc_mode),
      .cfg_epoch_length(cfg_epoch_length),
      .s_epoch_restart (s_epoch_restart),
      .m_run_start     (m_run_start),
      .m_run_done      (m_run_done),
      .m_run_infeasible(m_run_infeasible),
      .m_running       (m_running),
      .m_result_mask   (m_result_mask),
      .m_apply_valid   (m_apply_valid),
      .m_apply_ready   (m_apply_ready)
  );

  // ===========================================================================
  // Control outputs
  // ===========================================================================
  wire [5:0] control = {
    m_epoch_valid, m_run_start, m_run_done, m_run_infeasible, m_running, m_apply_valid
  };

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================
  // Inputs hold the control unit's reset values, and every register of the
  // netlist starts at X.
  int errors = 0;

  initial begin
    rst_n            = 1'b0;
    s_act_valid      = 1'b0;
    s_act_partition  = '0;
    s_snap_valid     = 1'b0;
    s_snap_hits      = '0;
    s_snap_enable    = '0;
    s_snap_partition = '0;
    cfg_part_mask    = {(NUM_WAYS * NUM_PARTITIONS) {1'b1}};
    cfg_floor        = '0;
    cfg_ceiling      = '0;
    cfg_alloc_enable = 1'b0;
    cfg_alloc_mode   = 1'b0;
    cfg_epoch_length = 32'd1048576;
    s_epoch_restart  = 1'b0;
    m_apply_ready    = 1'b0;

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      if ($isunknown(control)) begin
        $error("cycle %0d after reset: control outputs %b", cycle, control);
        errors++;
      end
      @(negedge clk);
    end

    if ($isunknown(m_result_mask))
      $display("note: m_result_mask holds X after reset, qualified by m_apply_valid");
    if (errors == 0) $display("PASS: every control output known for %0d cycles", CHECK_CYCLES);
    else $display("FAIL: %0d cycles with an unknown control output", errors);
    $finish;
  end

endmodule
