// =============================================================================
// hw_l2_umon_counter.v : event counter with a split carry chain
// =============================================================================

module hw_l2_umon_counter #(
    parameter integer WIDTH    = 32,
    parameter integer STEP_W   = 1,
    parameter integer SATURATE = 0,
    parameter integer LOW_W    = WIDTH / 2
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [STEP_W-1:0] step,
    input  wire              clear,
    output wire [ WIDTH-1:0] value,
    output wire [ WIDTH-1:0] value_next
);

  localparam integer HIGH_W = WIDTH - LOW_W;

  reg  [ WIDTH-1:0] count_reg;
  wire [STEP_W-1:0] step_taken;
  wire [ LOW_W-1:0] low;
  wire [HIGH_W-1:0] high;
  wire [  STEP_W:0] low_sum;
  wire              low_carry;
  wire [ LOW_W-1:0] low_next;
  wire [HIGH_W-1:0] high_next;

  // A saturating counter stops at all ones
  generate
    if (SATURATE != 0) begin : g_saturate
      assign step_taken = (&count_reg) ? {STEP_W{1'b0}} : step;
    end else begin : g_wrap
      assign step_taken = step;
    end
  endgenerate

  assign low = count_reg[LOW_W-1:0];
  assign high = count_reg[WIDTH-1:LOW_W];

  // The step is narrower than the low half, so the low half carries out
  // exactly when its upper bits are all ones and its bottom STEP_W bits carry.
  // The carry into the high half then comes from register bits and a short
  // add, and the two halves form in parallel.
  assign low_sum = {1'b0, low[STEP_W-1:0]} + {1'b0, step_taken};
  assign low_carry = (&low[LOW_W-1:STEP_W]) && low_sum[STEP_W];
  assign low_next = low + {{(LOW_W - STEP_W) {1'b0}}, step_taken};
  assign high_next = high + {{(HIGH_W - 1) {1'b0}}, low_carry};

  assign value_next = {high_next, low_next};

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {WIDTH{1'b0}};
    end else if (clear) begin
      count_reg <= {WIDTH{1'b0}};
    end else begin
      count_reg <= value_next;
    end
  end

  assign value = count_reg;

endmodule
