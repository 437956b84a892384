// =============================================================================
// fv_ingress_table.sv : request table limits under a compliant sender
// =============================================================================

module fv_ingress_table #(
    parameter int NUM_PARTITIONS = 4,
    parameter int REQ_ENTRIES    = 8,
    parameter int ENTRY_W        = 3,
    parameter int PART_W         = 6
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ar_valid,
    input logic [          PART_W-1:0] ar_partition,
    input logic                        aw_valid,
    input logic [          PART_W-1:0] aw_partition,
    input logic                        alloc_ready,
    input logic                        r_free_any,
    input logic                        r_free_counted,
    input logic [          PART_W-1:0] r_free_partition,
    input logic                        b_free_any,
    input logic                        b_free_counted,
    input logic [          PART_W-1:0] b_free_partition,
    input logic [  NUM_PARTITIONS-1:0] cfg_latency_class,
    input logic [8*NUM_PARTITIONS-1:0] cfg_req_limit,
    input logic [                 7:0] cfg_req_reserve
);

  localparam int COUNT_W = ENTRY_W + 2;

  logic [NUM_PARTITIONS-1:0] part_full;
  logic [       COUNT_W-1:0] held_sum;

  // ===========================================================================
  // Reset and configuration
  // ===========================================================================
  logic                      started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Limits, reserve and classes are set before traffic and then held, within
  // the ranges the register file accepts
  logic [  NUM_PARTITIONS-1:0] latency_reg;
  logic [8*NUM_PARTITIONS-1:0] limit_reg;
  logic [                 7:0] reserve_reg;
  always_ff @(posedge clk) begin
    latency_reg <= cfg_latency_class;
    limit_reg   <= cfg_req_limit;
    reserve_reg <= cfg_req_reserve;
  end

  always_comb begin
    if (started) begin
      assume (cfg_latency_class == latency_reg);
      assume (cfg_req_limit == limit_reg);
      assume (cfg_req_reserve == reserve_reg);
    end
    assume (cfg_req_reserve <= REQ_ENTRIES - 3);
    for (int p = 0; p < NUM_PARTITIONS; p++)
    assume (cfg_req_limit[p*8+:8] >= 3 && cfg_req_limit[p*8+:8] <= REQ_ENTRIES);
  end

  // ===========================================================================
  // Coherence unit and request table
  // ===========================================================================
  // One request may stand on each of AR and AW. A new one is presented only
  // while its partition flag is clear, and it stays until accepted. The table
  // accepts one request per cycle when an entry can be allocated, and AR and
  // AW take turns when both are valid, starting with AR after reset.
  logic ar_turn_reg;
  logic ar_accept;
  logic aw_accept;

  always_ff @(posedge clk) begin
    if (!rst_n) ar_turn_reg <= 1'b1;
    else if (ar_accept) ar_turn_reg <= 1'b0;
    else if (aw_accept) ar_turn_reg <= 1'b1;
  end

  always_comb begin
    ar_accept = rst_n && alloc_ready && ar_valid && (ar_turn_reg || !aw_valid);
    aw_accept = rst_n && alloc_ready && aw_valid && (!ar_turn_reg || !ar_valid);
  end

  logic              ar_waiting_reg;
  logic [PART_W-1:0] ar_partition_reg;
  logic              aw_waiting_reg;
  logic [PART_W-1:0] aw_partition_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_waiting_reg <= 1'b0;
      aw_waiting_reg <= 1'b0;
    end else begin
      ar_waiting_reg <= ar_valid && !ar_accept;
      aw_waiting_reg <= aw_valid && !aw_accept;
    end
    ar_partition_reg <= ar_partition;
    aw_partition_reg <= aw_partition;
  end

  wire counted_ar = ar_partition < NUM_PARTITIONS;
  wire counted_aw = aw_partition < NUM_PARTITIONS;

  always_comb begin
    if (started) begin
      if (ar_waiting_reg) assume (ar_valid && ar_partition == ar_partition_reg);
      if (aw_waiting_reg) assume (aw_valid && aw_partition == aw_partition_reg);
      if (ar_valid && !ar_waiting_reg && counted_ar) assume (!part_full[ar_partition]);
      if (aw_valid && !aw_waiting_reg && counted_aw) assume (!part_full[aw_partition]);
      if (!rst_n) assume (!ar_valid && !aw_valid);
    end
  end

  // ===========================================================================
  // Entries held
  // ===========================================================================
  logic [NUM_PARTITIONS-1:0][COUNT_W-1:0] held_reg;
  logic [COUNT_W-1:0] total_reg;
  logic [COUNT_W-1:0] total_next;

  wire accept = ar_accept || aw_accept;
  wire [PART_W-1:0] accept_partition = ar_accept ? ar_partition : aw_partition;

  always_comb begin
    total_next = total_reg + COUNT_W'(accept) - COUNT_W'(r_free_any) - COUNT_W'(b_free_any);
    if (started) begin
      if (alloc_ready) assume (total_reg < REQ_ENTRIES);
      if (!rst_n) assume (!r_free_any && !b_free_any);

      // Releases of entries that are held
      if (r_free_counted) assume (r_free_any && r_free_partition < NUM_PARTITIONS);
      if (b_free_counted) assume (b_free_any && b_free_partition < NUM_PARTITIONS);
      for (int p = 0; p < NUM_PARTITIONS; p++)
      assume (COUNT_W'(r_free_counted && r_free_partition == p) +
              COUNT_W'(b_free_counted && b_free_partition == p) <= held_reg[p]);
      assume (COUNT_W'(r_free_any && !r_free_counted) + COUNT_W'(b_free_any && !b_free_counted) <=
              total_reg - held_sum);
    end
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================
  wire             alloc_counted = accept && accept_partition < NUM_PARTITIONS;
  wire [ENTRY_W:0] free_count_next = (ENTRY_W + 1)'(REQ_ENTRIES - total_next);

  hw_l2_ingress_quota #(
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .REQ_ENTRIES   (REQ_ENTRIES),
      .ENTRY_W       (ENTRY_W),
      .PART_W        (PART_W)
  ) u_quota (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_counted    (alloc_counted),
      .alloc_partition  (accept_partition),
      .r_free_counted   (r_free_counted),
      .r_free_partition (r_free_partition),
      .b_free_counted   (b_free_counted),
      .b_free_partition (b_free_partition),
      .free_count_next  (free_count_next),
      .cfg_latency_class(cfg_latency_class),
      .cfg_req_limit    (cfg_req_limit),
      .cfg_req_reserve  (cfg_req_reserve),
      .part_full        (part_full)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_reg  <= '0;
      total_reg <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTITIONS; p++)
      held_reg[p] <= held_reg[p] + COUNT_W'(alloc_counted && accept_partition == p) -
          COUNT_W'(r_free_counted && r_free_partition == p) -
          COUNT_W'(b_free_counted && b_free_partition == p);
      total_reg <= total_next;
    end
  end

  always_comb begin
    held_sum = '0;
    for (int p = 0; p < NUM_PARTITIONS; p++) held_sum = held_sum + held_reg[p];
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  wire takes_reserve = alloc_counted && !cfg_latency_class[accept_partition];

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_table : assert (total_reg <= REQ_ENTRIES && held_sum <= total_reg);
      if (takes_reserve) a_reserve : assert (REQ_ENTRIES - total_next >= cfg_req_reserve);
    end
  end

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    always_ff @(posedge clk)
      if (started && rst_n)
        a_limit : assert (held_reg[p] <= cfg_req_limit[p*8+:8]);
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // A compliant sender stops one entry short of the limit and of the
      // reserve, because the flag margin of two is one more than needed
      c_limit : cover (held_reg[1] + 1'b1 == cfg_req_limit[15:8] && cfg_req_limit[15:8] > 3);
      c_reserve :
      cover (takes_reserve && REQ_ENTRIES - total_next == cfg_req_reserve + 1 && cfg_req_reserve != 0);
    end
  end

endmodule
