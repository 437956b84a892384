// =============================================================================
// fv_occupancy.sv : monitor occupancy equals the owned valid lines
// =============================================================================

`include "hw_l2_defs.vh"

module fv_occupancy #(
    parameter int NUM_WAYS       = 4,
    parameter int SETS_PER_BANK  = 4,
    parameter int NUM_PARTITIONS = 4,
    parameter int PART_W         = 6,
    parameter int TAG_W          = 30,
    parameter int OWNER_W        = 2,
    parameter int SET_W          = 2,
    parameter int ENT_W          = TAG_W + 2 + OWNER_W,
    parameter int COUNT_W        = 32
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      init_done,
    input logic                      tag_we,
    input logic [         SET_W-1:0] tag_set,
    input logic [NUM_WAYS*ENT_W-1:0] tag_row,
    input logic                      occ_valid,
    input logic                      occ_old_valid,
    input logic [        PART_W-1:0] occ_old_owner,
    input logic                      occ_new_valid,
    input logic [        PART_W-1:0] occ_new_owner
);

  localparam int LINES = SETS_PER_BANK * NUM_WAYS;

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // ===========================================================================
  // Tag array rebuilt from its write port
  // ===========================================================================
  logic [NUM_WAYS*ENT_W-1:0] row_reg[SETS_PER_BANK];

  always_ff @(posedge clk) if (tag_we) row_reg[tag_set] <= tag_row;

  // ===========================================================================
  // Monitor counters against the owned lines, one partition each
  // ===========================================================================
  // Every counter copy reads one partition, so no read select has to be chosen
  // by the proof.
  for (genvar part = 0; part < NUM_PARTITIONS; part++) begin : g_part
    logic [COUNT_W-1:0] occupancy;

    hw_l2_umon_part #(
        .NUM_BANKS     (1),
        .NUM_WAYS      (NUM_WAYS),
        .SETS_PER_BANK (SETS_PER_BANK),
        .NUM_PARTITIONS(NUM_PARTITIONS),
        .PART_W        (PART_W),
        .COUNT_W       (COUNT_W)
    ) u_part (
        .clk                  (clk),
        .rst_n                (rst_n),
        .s_occ_valid          (occ_valid),
        .s_occ_old_valid      (occ_old_valid),
        .s_occ_old_owner      (occ_old_owner),
        .s_occ_new_valid      (occ_new_valid),
        .s_occ_new_owner      (occ_new_owner),
        .s_count_valid        (1'b0),
        .s_count_partition    ('0),
        .s_count_miss         (1'b0),
        .s_charge_rd_valid    (1'b0),
        .s_charge_rd_partition('0),
        .s_charge_wr_valid    (1'b0),
        .s_charge_wr_partition('0),
        .rd_select            (NUM_PARTITIONS'(1) << part),
        .rd_word              (2'd0),
        .rd_value             (occupancy)
    );

    logic [$clog2(LINES+1)-1:0] owned;
    always_comb begin
      owned = '0;
      for (int s = 0; s < SETS_PER_BANK; s++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          automatic logic [ENT_W-1:0] entry = row_reg[s][w*ENT_W+:ENT_W];
          automatic logic [1:0] state = entry[TAG_W+:2];
          automatic logic [OWNER_W-1:0] owner = entry[TAG_W+2+:OWNER_W];
          if ((state == `HW_L2_STATE_CLEAN || state == `HW_L2_STATE_DIRTY) && owner == part)
            owned = owned + 1'b1;
        end
      end
    end

    // The tag arrays hold no reset value, so the count is compared once the
    // init walk has cleared every set
    always_ff @(posedge clk)
      if (started && rst_n && init_done)
        a_occupancy : assert (occupancy == COUNT_W'(owned));

    always_ff @(posedge clk)
      if (started && rst_n && init_done && part == NUM_PARTITIONS - 1)
        c_two_owned : cover (owned == 2 && occ_valid && occ_old_valid);
  end

endmodule

bind hw_l2_bank fv_occupancy #(
    .NUM_WAYS      (NUM_WAYS),
    .SETS_PER_BANK (SETS_PER_BANK),
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .PART_W        (PART_W),
    .TAG_W         (TAG_W),
    .OWNER_W       (OWNER_W),
    .SET_W         (SET_W)
) u_fv_occupancy (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_done    (m_bank_init_done),
    .tag_we       (u_front.u_tag_ram.we),
    .tag_set      (u_front.u_tag_ram.addr),
    .tag_row      (u_front.u_tag_ram.wdata),
    .occ_valid    (m_occ_valid),
    .occ_old_valid(m_occ_old_valid),
    .occ_old_owner(m_occ_old_owner),
    .occ_new_valid(m_occ_new_valid),
    .occ_new_owner(m_occ_new_owner)
);
