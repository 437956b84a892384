// =============================================================================
// hw_l2_admit_retry_cov.sv : cover points of retry wakes in admission
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_admit_retry_cov #(
    parameter integer NUM_BANKS      = 4,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer REQ_ENTRIES    = 128,
    parameter integer BANK_W         = 2,
    parameter integer PART_W         = `HW_L2_PART_W
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [             REQ_ENTRIES-1:0] entry_retry,
    input logic [      REQ_ENTRIES*BANK_W-1:0] entry_bank,
    input logic [      REQ_ENTRIES*PART_W-1:0] entry_part,
    input logic [NUM_BANKS*NUM_PARTITIONS-1:0] grant_possible,
    input logic [NUM_BANKS*NUM_PARTITIONS-1:0] woken,
    input logic [               NUM_BANKS-1:0] free_valid,
    input logic [        NUM_BANKS*PART_W-1:0] free_partition,
    input logic                                min_change_valid,
    input logic [                  PART_W-1:0] min_change_partition
);

  localparam integer SLOTS = NUM_BANKS * NUM_PARTITIONS;

  // ---------------------------------------------------------------------------
  // Retried requests by bank and partition, and last cycle's events
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0] retry_waiting;
  logic [SLOTS-1:0] freed;
  logic [SLOTS-1:0] quota_written;
  logic [SLOTS-1:0] grant_before;
  logic [SLOTS-1:0] freed_before;
  logic [SLOTS-1:0] quota_before;

  always_comb begin
    retry_waiting = '0;
    freed = '0;
    quota_written = '0;
    for (int entry = 0; entry < REQ_ENTRIES; entry++) begin
      if (entry_retry[entry]) begin
        retry_waiting[int'(entry_bank[entry*BANK_W+:BANK_W])*NUM_PARTITIONS +
                      int'(entry_part[entry*PART_W+:PART_W])] = 1'b1;
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (free_valid[bank]) begin
        freed[bank*NUM_PARTITIONS+int'(free_partition[bank*PART_W+:PART_W])] = 1'b1;
      end
      if (min_change_valid) begin
        quota_written[bank*NUM_PARTITIONS+int'(min_change_partition)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_before <= '0;
      freed_before <= '0;
      quota_before <= '0;
    end else begin
      grant_before <= grant_possible;
      freed_before <= freed;
      quota_before <= quota_written;
    end
  end

  // ---------------------------------------------------------------------------
  // Grant made possible for a retried request
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0] opened;

  assign opened = retry_waiting & grant_possible & ~grant_before;

  cov_retry_wake_free :
  cover property (@(posedge clk) disable iff (!rst_n) |(opened & freed_before));
  cov_retry_wake_quota :
  cover property (@(posedge clk) disable iff (!rst_n) |(opened & quota_before & ~freed_before));
  cov_retry_wake_early :
  cover property (@(posedge clk) disable iff (!rst_n) |(retry_waiting & woken & ~grant_possible));

endmodule

bind hw_l2_admit hw_l2_admit_retry_cov #(
    .NUM_BANKS     (NUM_BANKS),
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .REQ_ENTRIES   (REQ_ENTRIES),
    .BANK_W        (BANK_W),
    .PART_W        (PART_W)
) u_retry_cov (
    .clk                 (clk),
    .rst_n               (rst_n),
    .entry_retry         (entry_retry),
    .entry_bank          (entry_bank),
    .entry_part          (entry_part),
    .grant_possible      (grant_possible),
    .woken               (woken_reg),
    .free_valid          (s_free_valid),
    .free_partition      (s_free_partition),
    .min_change_valid    (min_change_valid),
    .min_change_partition(min_change_partition)
);
