// =============================================================================
// hw_l2_ctrl_counter.v : 32-bit event counter with split carry
// =============================================================================

module hw_l2_ctrl_counter #(
    parameter integer STEP_W = 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              add_valid,
    input  wire [STEP_W-1:0] add_amount,
    output wire [      31:0] value
);

  localparam integer HALF_W = 16;

  reg  [HALF_W-1:0] low_reg;
  reg  [HALF_W-1:0] high_reg;
  reg  [HALF_W-1:0] high_next_reg;
  reg               carry_reg;

  wire [  HALF_W:0] low_sum = {1'b0, low_reg} + {{(HALF_W + 1 - STEP_W) {1'b0}}, add_amount};

  // The carry out of the low half is registered and moves the high half one
  // cycle later, so neither half has a 32-bit carry chain. The high half is
  // kept with its successor, so the read value takes a pending carry by a
  // select and is always the exact count.
  always @(posedge clk) begin
    if (!rst_n) begin
      low_reg       <= {HALF_W{1'b0}};
      high_reg      <= {HALF_W{1'b0}};
      high_next_reg <= {{(HALF_W - 1) {1'b0}}, 1'b1};
      carry_reg     <= 1'b0;
    end else begin
      carry_reg <= add_valid && low_sum[HALF_W];
      if (add_valid) begin
        low_reg <= low_sum[HALF_W-1:0];
      end
      if (carry_reg) begin
        high_reg      <= high_next_reg;
        high_next_reg <= high_next_reg + 1'b1;
      end
    end
  end

  assign value = {carry_reg ? high_next_reg : high_reg, low_reg};

endmodule
