// =============================================================================
// hw_l2_ingress_cov.sv : cover points of ingress faults, buffer and quotas
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_ingress_cov #(
    parameter integer NUM_PARTITIONS = 64,
    parameter integer REQ_ENTRIES    = 128
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      accept,
    input logic                      aw_handshake,
    input logic [               7:0] acc_len,
    input logic [               2:0] acc_size,
    input logic [               1:0] acc_burst,
    input logic                      acc_counted,
    input logic [   REQ_ENTRIES-1:0] entry_waiting,
    input logic [NUM_PARTITIONS-1:0] part_full,
    input logic [NUM_PARTITIONS-1:0] latency_class,
    input logic                      reserve_low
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

  // ---------------------------------------------------------------------------
  // Response buffer and partition full flags
  // ---------------------------------------------------------------------------
  // A full flag is registered from the reserve test of the previous cycle, so
  // the cause is told apart by that cycle's reserve test.
  logic reserve_low_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) reserve_low_seen <= 1'b0;
    else reserve_low_seen <= reserve_low;
  end

  cov_response_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) &entry_waiting);
  cov_part_full_limit :
  cover property (@(posedge clk) disable iff (!rst_n) (|part_full) && !reserve_low_seen);
  cov_part_full_reserve :
  cover property (@(posedge clk) disable iff (!rst_n) reserve_low_seen && |(part_full & ~latency_class));

endmodule

bind hw_l2_ingress hw_l2_ingress_cov #(
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .REQ_ENTRIES   (REQ_ENTRIES)
) u_ingress_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .accept       (accept),
    .aw_handshake (aw_handshake),
    .acc_len      (acc_len),
    .acc_size     (acc_size),
    .acc_burst    (acc_burst),
    .acc_counted  (acc_counted),
    .entry_waiting(entry_waiting),
    .part_full    (u_quota.part_full_reg),
    .latency_class(cfg_latency_class),
    .reserve_low  (u_quota.reserve_low)
);
