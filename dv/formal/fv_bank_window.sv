// =============================================================================
// fv_bank_window.sv : no bank op taken inside its set's window
// =============================================================================

`include "hw_l2_defs.vh"

module fv_bank_window #(
    parameter int SET_W  = 2,
    parameter int ADDR_W = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              take_op,
    input logic              take_fill,
    input logic              take_walk,
    input logic [ SET_W-1:0] op_set,
    input logic [ SET_W-1:0] fill_set,
    input logic [ SET_W-1:0] walk_set,
    input logic              data_en,
    input logic              data_we,
    input logic [ADDR_W-1:0] data_addr,
    input logic              push_valid,
    input logic [ SET_W-1:0] push_set,
    input logic              copy_valid,
    input logic              op_valid,
    input logic [       2:0] op_code,
    input logic              walk_valid,
    input logic              walk_done,
    input logic              commit_hold,
    input logic              commit_drained
);

  localparam int WINDOW = 5;

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // ===========================================================================
  // Walker and commit handshakes
  // ===========================================================================
  // Admission sends lookups and moves only, one walker op is out at a time,
  // and a hold stays up until the bank has drained
  logic walk_busy_reg;
  logic hold_reg;
  logic drained_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) walk_busy_reg <= 1'b0;
    else if (take_walk) walk_busy_reg <= 1'b1;
    else if (walk_done) walk_busy_reg <= 1'b0;
    hold_reg    <= rst_n && commit_hold;
    drained_reg <= rst_n && commit_hold && commit_drained;
  end

  always_comb begin
    if (op_valid) assume (op_code <= `HW_L2_OP_MOVE_WRITE);
    if (walk_busy_reg) assume (!walk_valid);
    if (started && hold_reg && !drained_reg) assume (commit_hold);
  end

  // ===========================================================================
  // Take history
  // ===========================================================================
  logic              take;
  logic [ SET_W-1:0] take_set;
  logic [WINDOW-1:0] hist_valid;
  logic [ SET_W-1:0] hist_set   [WINDOW];

  assign take     = take_op || take_fill || take_walk;
  assign take_set = take_fill ? fill_set : take_walk ? walk_set : op_set;

  always_ff @(posedge clk) begin
    if (!rst_n) hist_valid <= '0;
    else hist_valid <= {hist_valid[WINDOW-2:0], take};
    for (int k = WINDOW - 1; k > 0; k--) hist_set[k] <= hist_set[k-1];
    hist_set[0] <= take_set;
  end

  // ===========================================================================
  // Property
  // ===========================================================================
  // An op taken five cycles ago still holds its set while it writes the data
  // array, pushes a victim or copies a line
  logic window_hit;
  always_comb begin
    window_hit = 1'b0;
    for (int k = 0; k < WINDOW - 1; k++)
    if (hist_valid[k] && hist_set[k] == take_set) window_hit = 1'b1;
    if (hist_valid[WINDOW-1] && hist_set[WINDOW-1] == take_set &&
        ((data_en && data_we && data_addr[ADDR_W-1-:SET_W] == take_set) ||
         (push_valid && push_set == take_set) || copy_valid))
      window_hit = 1'b1;
  end

  logic live = 1'b0;
  always_ff @(posedge clk) live <= started && rst_n;

  always_ff @(posedge clk)
    if (live && rst_n) begin
      a_one_take : assert (32'(take_op) + 32'(take_fill) + 32'(take_walk) <= 1);
      a_window : assert (!(take && window_hit));
    end

  always_ff @(posedge clk)
    if (live && rst_n)
      c_back_to_back : cover (take && hist_valid[WINDOW-1] && hist_set[WINDOW-1] == take_set);

endmodule

bind hw_l2_bank fv_bank_window #(
    .SET_W (SET_W),
    .ADDR_W($clog2(SETS_PER_BANK * NUM_WAYS))
) u_fv_bank_window (
    .clk           (clk),
    .rst_n         (rst_n),
    .take_op       (s_op_valid && s_op_ready),
    .take_fill     (s_fill_op_valid && s_fill_op_ready),
    .take_walk     (s_walk_valid && s_walk_ready),
    .op_set        (s_op_set),
    .fill_set      (s_fill_op_set),
    .walk_set      (s_walk_set),
    .data_en       (u_data_ram.en),
    .data_we       (u_data_ram.we),
    .data_addr     (u_data_ram.addr),
    .push_valid    (m_wbb_push_valid),
    .push_set      (m_wbb_push_set),
    .copy_valid    (m_copy_valid),
    .op_valid      (s_op_valid),
    .op_code       (s_op_code),
    .walk_valid    (s_walk_valid),
    .walk_done     (s_walk_done_valid),
    .commit_hold   (s_commit_hold),
    .commit_drained(s_commit_drained)
);
