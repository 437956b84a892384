// =============================================================================
// hw_l2_miss_drain_cov.sv : cover points of forced WBB drains
// =============================================================================

module hw_l2_miss_drain_cov #(
    parameter integer ENTRIES = 16,
    parameter integer PART_W  = 6
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [        ENTRIES-1:0] pending,
    input logic [        ENTRIES-1:0] mark,
    input logic [        ENTRIES-1:0] mem_wait,
    input logic [ ENTRIES*PART_W-1:0] mem_wait_partition,
    input logic [        ENTRIES-1:0] wait_force,
    input logic                       wait_valid,
    input logic                       wait_retry,
    input logic [$clog2(ENTRIES)-1:0] wait_entry,
    input logic [         PART_W-1:0] wait_partition,
    input logic [ ENTRIES*PART_W-1:0] entry_partition,
    input logic [ENTRIES*ENTRIES-1:0] block_flat,
    input logic [        ENTRIES-1:0] force_raw
);

  // ---------------------------------------------------------------------------
  // Waits of MSHRs and released data movements on an entry's B
  // ---------------------------------------------------------------------------
  // The partition of each data movement's wait is recorded here as the drain
  // records it, since its own record is an array without a port.
  logic [ PART_W-1:0] wait_part_reg[ENTRIES];
  logic [ENTRIES-1:0] wait_other;
  logic [ENTRIES-1:0] memory_other;
  logic [ENTRIES-1:0] withheld_own;
  logic [ENTRIES-1:0] older_forced;

  always_ff @(posedge clk) begin
    if (wait_valid && !wait_retry) wait_part_reg[wait_entry] <= wait_partition;
  end

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic [PART_W-1:0] owner;
      owner = entry_partition[entry*PART_W+:PART_W];
      memory_other[entry] = mem_wait[entry] && pending[entry] &&
          (owner != mem_wait_partition[entry*PART_W+:PART_W]);
      wait_other[entry] = wait_force[entry] && pending[entry] && (owner != wait_part_reg[entry]);
      withheld_own[entry] = pending[entry] && !force_raw[entry] &&
          ((mem_wait[entry] && (owner == mem_wait_partition[entry*PART_W+:PART_W])) ||
           (wait_force[entry] && (owner == wait_part_reg[entry])));
      older_forced[entry] = 1'b0;
      for (int older = 0; older < ENTRIES; older++) begin
        if ((mem_wait[entry] || wait_force[entry]) && block_flat[entry*ENTRIES+older] &&
            force_raw[older] && (older != entry)) begin
          older_forced[entry] = 1'b1;
        end
      end
    end
  end

  cov_force_marked :
  cover property (@(posedge clk) disable iff (!rst_n) |(mark & pending));
  cov_force_memory_wait :
  cover property (@(posedge clk) disable iff (!rst_n) |memory_other);
  cov_force_data_wait :
  cover property (@(posedge clk) disable iff (!rst_n) |wait_other);
  cov_force_withheld_own :
  cover property (@(posedge clk) disable iff (!rst_n) |withheld_own);
  cov_force_older_first :
  cover property (@(posedge clk) disable iff (!rst_n) |older_forced);

endmodule

bind hw_l2_miss_wbb_drain hw_l2_miss_drain_cov #(
    .ENTRIES(ENTRIES),
    .PART_W (PART_W)
) u_drain_cov (
    .clk               (clk),
    .rst_n             (rst_n),
    .pending           (pending),
    .mark              (mark),
    .mem_wait          (mem_wait),
    .mem_wait_partition(mem_wait_partition),
    .wait_force        (wait_force),
    .wait_valid        (wait_valid),
    .wait_retry        (wait_retry),
    .wait_entry        (wait_entry),
    .wait_partition    (wait_partition),
    .entry_partition   (entry_partition),
    .block_flat        (block_flat),
    .force_raw         (force_raw)
);
