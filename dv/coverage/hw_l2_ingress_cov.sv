// =============================================================================
// hw_l2_ingress_cov.sv : cover points of ingress protocol faults
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_ingress_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       accept,
    input logic       aw_handshake,
    input logic [7:0] acc_len,
    input logic [2:0] acc_size,
    input logic [1:0] acc_burst,
    input logic       acc_counted
);

  // ---------------------------------------------------------------------------
  // Each upstream fault alone, on reads and on writes
  // ---------------------------------------------------------------------------
  logic fault_len;
  logic fault_size;
  logic fault_fixed;
  logic fault_reserved;
  logic fault_partition;

  assign fault_len       = acc_len != 8'd0;
  assign fault_size      = acc_size != `HW_L2_SIZE_LINE;
  assign fault_fixed     = acc_burst == `HW_L2_BURST_FIXED;
  assign fault_reserved  = acc_burst == `HW_L2_BURST_RESERVED;
  assign fault_partition = !acc_counted;

  cov_fault_len_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && !aw_handshake && fault_len && !fault_size && !fault_fixed && !fault_reserved && !fault_partition);
  cov_fault_len_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && aw_handshake && fault_len && !fault_size && !fault_fixed && !fault_reserved && !fault_partition);
  cov_fault_size_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && !aw_handshake && !fault_len && fault_size && !fault_fixed && !fault_reserved && !fault_partition);
  cov_fault_size_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && aw_handshake && !fault_len && fault_size && !fault_fixed && !fault_reserved && !fault_partition);
  cov_fault_fixed_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && !aw_handshake && !fault_len && !fault_size && fault_fixed && !fault_partition);
  cov_fault_fixed_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && aw_handshake && !fault_len && !fault_size && fault_fixed && !fault_partition);
  cov_fault_reserved_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && !aw_handshake && !fault_len && !fault_size && fault_reserved && !fault_partition);
  cov_fault_reserved_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && aw_handshake && !fault_len && !fault_size && fault_reserved && !fault_partition);
  cov_fault_partition_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && !aw_handshake && !fault_len && !fault_size && !fault_fixed && !fault_reserved && fault_partition);
  cov_fault_partition_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && aw_handshake && !fault_len && !fault_size && !fault_fixed && !fault_reserved && fault_partition);

endmodule

bind hw_l2_ingress hw_l2_ingress_cov u_ingress_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .accept      (accept),
    .aw_handshake(aw_handshake),
    .acc_len     (acc_len),
    .acc_size    (acc_size),
    .acc_burst   (acc_burst),
    .acc_counted (acc_counted)
);
