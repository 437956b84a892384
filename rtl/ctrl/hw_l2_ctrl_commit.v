// =============================================================================
// hw_l2_ctrl_commit.v : mask commit with bank hold and drain
// =============================================================================

module hw_l2_ctrl_commit #(
    parameter integer NUM_BANKS = 4
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 commit_start,
    output wire                 commit_pending,
    output wire                 commit_switch,
    output wire                 m_commit_hold,
    input  wire [NUM_BANKS-1:0] m_commit_drained
);

  reg  hold_reg;
  reg  pending_reg;
  reg  switched_reg;

  // The masks switch on the edge that drops the hold, so the banks see the
  // new masks and a free input in the same cycle.
  wire switch_now = hold_reg && (&m_commit_drained);

  // ===========================================================================
  // Hold, switch and pending
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg     <= 1'b0;
      pending_reg  <= 1'b0;
      switched_reg <= 1'b0;
    end else begin
      switched_reg <= switch_now;

      if (commit_start) begin
        hold_reg <= 1'b1;
      end else if (switch_now) begin
        hold_reg <= 1'b0;
      end

      // PENDING stays set through the first cycle of the new masks
      if (commit_start) begin
        pending_reg <= 1'b1;
      end else if (switched_reg) begin
        pending_reg <= 1'b0;
      end
    end
  end

  assign commit_pending = pending_reg;
  assign commit_switch  = switch_now;
  assign m_commit_hold  = hold_reg;

endmodule
