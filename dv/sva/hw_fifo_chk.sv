// =============================================================================
// hw_fifo_chk.sv : assertions for the synchronous FIFO
// =============================================================================

module hw_fifo_chk #(
    parameter int WIDTH       = 8,
    parameter int DEPTH       = 4,
    parameter int COUNT_WIDTH = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_valid,
    input logic                   s_ready,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [      WIDTH-1:0] m_data,
    input logic [COUNT_WIDTH-1:0] count
);

  // Rules restart one cycle after a reset, because disable iff sees a reset
  // pulse released at the same edge only as its new value
  logic rst_n_q;
  logic rules_off;

  always_ff @(posedge clk) rst_n_q <= rst_n;
  assign rules_off = !rst_n || !rst_n_q;

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Values from the previous cycle
  int               predicted_count;
  logic [WIDTH-1:0] previous_data;

  always_ff @(posedge clk) begin
    predicted_count <= int'(count) + int'(push) - int'(pop);
    previous_data   <= m_data;
  end

  // Parameters
  initial begin
    if (DEPTH < 1 || (DEPTH >> COUNT_WIDTH) != 0) begin
      $fatal(1, "hw_fifo: COUNT_WIDTH %0d cannot hold DEPTH %0d", COUNT_WIDTH, DEPTH);
    end
  end

  // Reset state
  a_reset_empty :
  assert property (@(posedge clk) !rst_n |=> (count == '0) && !m_valid && s_ready)
  else $error("hw_fifo: not empty after reset");

  // Occupancy
  a_count_in_range :
  assert property (@(posedge clk) disable iff (rules_off) int'(count) <= DEPTH)
  else $error("hw_fifo: count %0d above depth", count);

  a_count_update :
  assert property (@(posedge clk) disable iff (rules_off) 1'b1 |=> int'(count) == predicted_count)
  else $error("hw_fifo: count %0d inconsistent with handshakes", count);

  a_ready_flag :
  assert property (@(posedge clk) disable iff (rules_off) s_ready == (int'(count) != DEPTH))
  else $error("hw_fifo: s_ready disagrees with count %0d", count);

  a_valid_flag :
  assert property (@(posedge clk) disable iff (rules_off) m_valid == (count != '0))
  else $error("hw_fifo: m_valid disagrees with count %0d", count);

  // Overflow and underflow
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rules_off) push |-> int'(count) < DEPTH)
  else $error("hw_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (rules_off) pop |-> count != '0)
  else $error("hw_fifo: pop while empty");

  // Output held under backpressure
  a_m_data_stable :
  assert property (@(posedge clk) disable iff (rules_off)
      m_valid && !m_ready |=> m_valid && (m_data === previous_data))
  else $error("hw_fifo: m_data changed while stalled");

  // Coverage
  c_full :
  cover property (@(posedge clk) disable iff (rules_off) int'(count) == DEPTH);
  c_full_push_blocked :
  cover property (@(posedge clk) disable iff (rules_off) s_valid && !s_ready);
  c_full_pop :
  cover property (@(posedge clk) disable iff (rules_off) (int'(count) == DEPTH) && pop);
  c_push_pop :
  cover property (@(posedge clk) disable iff (rules_off) push && pop);

endmodule

bind hw_fifo hw_fifo_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_hw_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
