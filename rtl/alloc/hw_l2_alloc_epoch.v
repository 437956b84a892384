// =============================================================================
// hw_l2_alloc_epoch.v : epoch timer and partition activity record
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_alloc_epoch #(
    parameter integer NUM_PARTITIONS = 64
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [              31:0] cfg_epoch_length,
    input  wire                      s_epoch_restart,
    input  wire                      s_act_valid,
    input  wire [ `HW_L2_PART_W-1:0] s_act_partition,
    output wire                      m_epoch_valid,
    output wire [NUM_PARTITIONS-1:0] epoch_active
);

  reg  [              31:0] position_reg;
  reg                       last_reg;
  reg  [NUM_PARTITIONS-1:0] live_active_reg;
  reg  [NUM_PARTITIONS-1:0] epoch_active_reg;

  // A restart in what would have been the last cycle moves the epoch end, so
  // the registered end is gated by the restart pulse.
  wire                      epoch_end = last_reg && !s_epoch_restart;

  // ===========================================================================
  // Timer
  // ===========================================================================
  wire [              31:0] position_next;
  wire [              31:0] final_position = cfg_epoch_length - 32'd1;

  assign position_next = s_epoch_restart ? 32'd1 : (epoch_end ? 32'd0 : position_reg + 32'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      position_reg <= 32'd0;
      last_reg     <= 1'b0;
    end else begin
      position_reg <= position_next;
      last_reg     <= (position_next == final_position);
    end
  end

  // ===========================================================================
  // Activity
  // ===========================================================================
  // Partitions at or above NUM_PARTITIONS are refused by ingress and never
  // reported, so the decode ignores them.
  reg     [NUM_PARTITIONS-1:0] act_onehot;
  integer                      part;

  always @(*) begin
    act_onehot = {NUM_PARTITIONS{1'b0}};
    for (part = 0; part < NUM_PARTITIONS; part = part + 1) begin
      act_onehot[part] = s_act_valid && (s_act_partition == part[`HW_L2_PART_W-1:0]);
    end
  end

  // A request reported in the last cycle belongs to the ending epoch
  always @(posedge clk) begin
    if (!rst_n) begin
      live_active_reg  <= {NUM_PARTITIONS{1'b0}};
      epoch_active_reg <= {NUM_PARTITIONS{1'b0}};
    end else if (epoch_end) begin
      live_active_reg  <= {NUM_PARTITIONS{1'b0}};
      epoch_active_reg <= live_active_reg | act_onehot;
    end else begin
      live_active_reg <= live_active_reg | act_onehot;
    end
  end

  assign m_epoch_valid = epoch_end;
  assign epoch_active  = epoch_active_reg;

endmodule
