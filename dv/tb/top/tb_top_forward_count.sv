// =============================================================================
// tb_top_forward_count.sv : forwarding reads counted in every bank
// =============================================================================

package tb_top_forward_pkg;

  longint unsigned forwards;
  longint unsigned forward_cycles_with_alloc;

endpackage

// Bound into every bank. Counts forwarding reads of write-back buffer
// entries, and those taken in a cycle when the bank also allocates an MSHR.
module tb_top_forward_count (
    input logic clk,
    input logic rst_n,
    input logic m_forward_valid,
    input logic m_alloc_valid
);

  import tb_top_forward_pkg::*;

  always @(posedge clk) begin
    if (rst_n && m_forward_valid === 1'b1) begin
      forwards++;
      if (m_alloc_valid === 1'b1) forward_cycles_with_alloc++;
    end
  end

endmodule

bind hw_l2_bank tb_top_forward_count u_forward_count (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_forward_valid(m_forward_valid),
    .m_alloc_valid  (m_alloc_valid)
);
