// =============================================================================
// hw_l2_ingress_pick.v : two-stage pick of the best waiting entry
// =============================================================================

module hw_l2_ingress_pick #(
    parameter integer ENTRIES = 128,
    parameter integer KEY_W   = 8,
    parameter integer ENTRY_W = $clog2(ENTRIES)
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [      ENTRIES-1:0] candidate,
    input  wire [ENTRIES*KEY_W-1:0] order,
    input  wire [ENTRIES*KEY_W-1:0] key_next,
    input  wire                     fire,
    input  wire [      ENTRY_W-1:0] fire_entry,
    output wire                     pick_valid,
    output wire [      ENTRY_W-1:0] pick_entry,
    output wire [        KEY_W-1:0] pick_key
);

  localparam integer GROUP = 8;
  localparam integer GROUPS = ENTRIES / GROUP;
  localparam integer GROUPS_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  // ---------------------------------------------------------------------------
  // Stage A: best two entries of each group of eight
  // ---------------------------------------------------------------------------
  // The groups are ranked on the keys the entries will hold in the next cycle,
  // so the registered winners compare directly with the live keys of that
  // cycle (the same-ID successor and the bank responses).
  reg  [        GROUPS-1:0] first_valid_reg;
  reg  [GROUPS*ENTRY_W-1:0] first_entry_reg;
  reg  [  GROUPS*KEY_W-1:0] first_key_reg;
  reg  [        GROUPS-1:0] second_valid_reg;
  reg  [GROUPS*ENTRY_W-1:0] second_entry_reg;
  reg  [  GROUPS*KEY_W-1:0] second_key_reg;

  wire [        GROUPS-1:0] first_valid;
  wire [GROUPS*ENTRY_W-1:0] first_entry;
  wire [  GROUPS*KEY_W-1:0] first_key;
  wire [        GROUPS-1:0] second_valid;
  wire [GROUPS*ENTRY_W-1:0] second_entry;
  wire [  GROUPS*KEY_W-1:0] second_key;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      localparam integer BASE_INDEX = g * GROUP;
      localparam [ENTRY_W-1:0] BASE = BASE_INDEX[ENTRY_W-1:0];

      wire [ENTRY_W-1:0] first_local;
      wire [ENTRY_W-1:0] second_local;

      hw_l2_ingress_top2 #(
          .N      (GROUP),
          .KEY_W  (KEY_W),
          .INDEX_W(ENTRY_W)
      ) u_group_tree (
          .valid       (candidate[g*GROUP+:GROUP]),
          .order       (order[g*GROUP*KEY_W+:GROUP*KEY_W]),
          .key         (key_next[g*GROUP*KEY_W+:GROUP*KEY_W]),
          .first_valid (first_valid[g]),
          .first_index (first_local),
          .first_key   (first_key[g*KEY_W+:KEY_W]),
          .second_valid(second_valid[g]),
          .second_index(second_local),
          .second_key  (second_key[g*KEY_W+:KEY_W])
      );

      assign first_entry[g*ENTRY_W+:ENTRY_W]  = BASE | first_local;
      assign second_entry[g*ENTRY_W+:ENTRY_W] = BASE | second_local;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg  <= {GROUPS{1'b0}};
      second_valid_reg <= {GROUPS{1'b0}};
    end else begin
      first_valid_reg  <= first_valid;
      second_valid_reg <= second_valid;
    end
  end

  always @(posedge clk) begin
    first_entry_reg  <= first_entry;
    first_key_reg    <= first_key;
    second_entry_reg <= second_entry;
    second_key_reg   <= second_key;
  end

  // ---------------------------------------------------------------------------
  // Stage B: best of the group winners
  // ---------------------------------------------------------------------------
  // A group winner registered in the cycle its entry was fired is stale, and
  // the group's runner-up stands in for it. The fired entry may also come
  // from outside this pick. One entry is fired per cycle, and the entry fired
  // the cycle before was no longer a candidate, so the runner-up is live.
  reg                       last_fire_reg;
  reg  [       ENTRY_W-1:0] last_entry_reg;

  wire [        GROUPS-1:0] group_live;
  wire [GROUPS*ENTRY_W-1:0] group_entry;
  wire [  GROUPS*KEY_W-1:0] group_key;
  // verilator lint_off UNUSEDSIGNAL
  // With a single group the winner's index is not needed
  wire [      GROUPS_W-1:0] best_group;
  // verilator lint_on UNUSEDSIGNAL

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_live
      wire stale;

      assign stale = last_fire_reg && (first_entry_reg[g*ENTRY_W+:ENTRY_W] == last_entry_reg);
      assign group_live[g] = stale ? second_valid_reg[g] : first_valid_reg[g];
      assign group_entry[g*ENTRY_W+:ENTRY_W] = stale ? second_entry_reg[g*ENTRY_W+:ENTRY_W] :
          first_entry_reg[g*ENTRY_W+:ENTRY_W];
      assign group_key[g*KEY_W+:KEY_W] = stale ? second_key_reg[g*KEY_W+:KEY_W] :
          first_key_reg[g*KEY_W+:KEY_W];
    end
  endgenerate

  hw_l2_ingress_oldest #(
      .N      (GROUPS),
      .KEY_W  (KEY_W),
      .INDEX_W(GROUPS_W)
  ) u_final_tree (
      .valid     (group_live),
      .key       (group_key),
      .best_valid(pick_valid),
      .best_index(best_group),
      .best_key  (pick_key)
  );

  generate
    if (GROUPS == 1) begin : g_one_group
      assign pick_entry = group_entry;
    end else begin : g_groups
      assign pick_entry = group_entry[best_group*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      last_fire_reg <= 1'b0;
    end else begin
      last_fire_reg <= fire;
    end
  end

  always @(posedge clk) begin
    last_entry_reg <= fire_entry;
  end

endmodule
