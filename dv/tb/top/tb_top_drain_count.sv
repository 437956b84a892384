// =============================================================================
// tb_top_drain_count.sv : forced-drain events counted in every bank
// =============================================================================

package tb_top_drain_pkg;

  typedef struct {
    longint cycle;
    int     partition;
    string  scope;
  } notice_t;

  // Write-around refusals (RETRY_WBB notices) in order
  notice_t retry_notices[$];

  // Cycles and episodes in which a fill is drained for while every entry
  // that may issue is charged to its own partition
  longint unsigned own_only_cycles;
  longint unsigned own_only_episodes;
  longint own_only_first = -1;

endpackage

// Bound into the drain of every bank
module tb_top_drain_notice_count #(
    parameter integer PART_W = 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic              wait_valid,
    input logic              wait_retry,
    input logic [PART_W-1:0] wait_partition
);

  import tb_top_drain_pkg::*;

  longint cycle;

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
    if (rst_n && wait_valid === 1'b1 && wait_retry === 1'b1) begin
      notice_t notice;
      notice.cycle     = cycle;
      notice.partition = int'(wait_partition);
      notice.scope     = $sformatf("%m");
      retry_notices.push_back(notice);
    end
  end

endmodule

// Bound into the WBB of every bank
module tb_top_drain_own_count #(
    parameter integer ENTRIES = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        1:0] drain_state,
    input logic [        1:0] drain_kind,
    input logic [ENTRIES-1:0] pending,
    input logic [ENTRIES-1:0] candidates
);

  import tb_top_drain_pkg::*;

  // Waiter kind as the WBB codes it
  localparam logic [1:0] WAITER_FILL = 2'd0;

  longint cycle;
  bit     in_episode;

  always @(posedge clk) begin
    bit own_only;
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
    own_only = rst_n && drain_state !== 2'd0 && drain_kind === WAITER_FILL && pending != '0 &&
        (pending & candidates) == '0;
    if (own_only) begin
      own_only_cycles++;
      if (!in_episode) begin
        own_only_episodes++;
        if (own_only_first < 0) own_only_first = cycle;
      end
    end
    in_episode <= own_only;
  end

endmodule

bind hw_l2_miss_wbb_drain tb_top_drain_notice_count #(
    .PART_W(PART_W)
) u_drain_notice_count (
    .clk           (clk),
    .rst_n         (rst_n),
    .wait_valid    (wait_valid),
    .wait_retry    (wait_retry),
    .wait_partition(wait_partition)
);

bind hw_l2_miss_wbb tb_top_drain_own_count #(
    .ENTRIES(ENTRIES)
) u_drain_own_count (
    .clk        (clk),
    .rst_n      (rst_n),
    .drain_state(drain_state_reg),
    .drain_kind (drain_kind_reg),
    .pending    (pending_vec),
    .candidates (drain_candidates)
);
