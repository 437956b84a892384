// =============================================================================
// hw_l2_ctrl_alloc.v : allocator status, results and apply
// =============================================================================

`include "hw_l2_defs.vh"
`include "hw_l2_ctrl_map.vh"

module hw_l2_ctrl_alloc #(
    parameter integer NUM_WAYS       = 16,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer PART_W         = `HW_L2_PART_W
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // Register access
    input  wire                               apply_write,
    input  wire                               commit_write,
    // verilator lint_off UNUSEDSIGNAL
    // Byte lanes: alignment is checked by the decode
    input  wire [      `HW_L2_APB_ADDR_W-1:0] req_addr,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [                 PART_W-1:0] result_row,
    output reg  [      `HW_L2_APB_DATA_W-1:0] rd_data,
    output wire                               result_ready,
    // Epoch and mode
    input  wire                               s_epoch_valid,
    input  wire                               cfg_alloc_mode,
    // Allocator runs
    input  wire                               s_run_start,
    input  wire                               s_run_done,
    input  wire                               s_run_infeasible,
    input  wire                               s_running,
    input  wire [NUM_PARTITIONS*NUM_WAYS-1:0] s_result_mask,
    input  wire                               s_apply_valid,
    output wire                               s_apply_ready,
    // Mask commit
    input  wire                               commit_pending,
    output wire                               apply_now
);

  localparam integer ADDR_W = `HW_L2_APB_ADDR_W;
  localparam integer DATA_W = `HW_L2_APB_DATA_W;

  // ===========================================================================
  // Status
  // ===========================================================================
  reg mode_reg;
  reg ready_reg;
  reg infeasible_reg;

  // The mode is sampled at the epoch end as the allocator samples it, so a
  // run that ends in software mode leaves its result for ALLOC_APPLY
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg       <= 1'b0;
      ready_reg      <= 1'b0;
      infeasible_reg <= 1'b0;
    end else begin
      if (s_epoch_valid) begin
        mode_reg <= cfg_alloc_mode;
      end

      if (s_run_done && !s_run_infeasible && !mode_reg) begin
        ready_reg <= 1'b1;
      end else if (s_run_start || apply_write) begin
        ready_reg <= 1'b0;
      end

      if (s_run_done && s_run_infeasible) begin
        infeasible_reg <= 1'b1;
      end else if (s_run_start) begin
        infeasible_reg <= 1'b0;
      end
    end
  end

  assign result_ready  = ready_reg;

  // ===========================================================================
  // Apply
  // ===========================================================================
  // An automatic apply waits for a pending commit and for any completing APB
  // write that starts a commit or changes a shadow row
  assign s_apply_ready = s_apply_valid && !commit_pending && !commit_write;
  assign apply_now     = s_apply_ready || apply_write;

  // ===========================================================================
  // Register read
  // ===========================================================================
  wire    [  ADDR_W-1:0] word_addr = {req_addr[ADDR_W-1:2], 2'b00};
  wire                   in_result = (req_addr[ADDR_W-1:8] == `HW_L2_CTRL_RESULT_TAG);

  reg     [NUM_WAYS-1:0] row_mask;
  integer                p;

  always @* begin
    row_mask = {NUM_WAYS{1'b0}};
    for (p = 0; p < NUM_PARTITIONS; p = p + 1) begin
      if (result_row == p[PART_W-1:0]) begin
        row_mask = row_mask | s_result_mask[p*NUM_WAYS+:NUM_WAYS];
      end
    end
  end

  always @* begin
    rd_data = {DATA_W{1'b0}};
    if (in_result) begin
      rd_data[NUM_WAYS-1:0] = row_mask;
    end else if (word_addr == `HW_L2_CTRL_ALLOC_STATUS) begin
      rd_data[0] = ready_reg;
      rd_data[1] = infeasible_reg;
      rd_data[2] = s_running;
    end
  end

endmodule
