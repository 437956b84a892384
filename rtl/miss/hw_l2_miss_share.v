// =============================================================================
// hw_l2_miss_share.v : share hold of miss slots above the minima
// =============================================================================
`include "hw_l2_defs.vh"

module hw_l2_miss_share #(
    parameter integer NUM_BANKS      = 4,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer MSHRS_PER_BANK = 16,
    // Derived widths
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer OP_W           = `HW_L2_OP_W,
    parameter integer SHARE_W        = 9,
    parameter integer WAIT_W         = $clog2(MSHRS_PER_BANK + 1)
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    // Miss units: MSHRs waiting for the memory port
    input  wire [NUM_BANKS*NUM_PARTITIONS*WAIT_W-1:0] s_wait_count,
    // Admission: ops taken at the bank inputs
    input  wire [                      NUM_BANKS-1:0] s_take_valid,
    input  wire [                      NUM_BANKS-1:0] s_take_ready,
    input  wire [                 NUM_BANKS*OP_W-1:0] s_take_code,
    input  wire [               NUM_BANKS*PART_W-1:0] s_take_partition,
    input  wire [                      NUM_BANKS-1:0] s_take_grant,
    // Memory port: issued lines and their charged partitions
    input  wire                                       s_charge_rd_valid,
    input  wire [                         PART_W-1:0] s_charge_rd_partition,
    input  wire                                       s_charge_wr_valid,
    input  wire [                         PART_W-1:0] s_charge_wr_partition,
    // Minimum shares
    input  wire [         SHARE_W*NUM_PARTITIONS-1:0] cfg_bw_min,
    // Partitions held out of the last free MSHRs of a nearly full bank
    output reg  [                 NUM_PARTITIONS-1:0] m_share_hold,
    // Partitions owed at least one line, and at least two
    output wire [               2*NUM_PARTITIONS-1:0] m_share_owed
);

  // Owed counts are in 1/256 of a line
  localparam integer OWED_W = 12;
  localparam [OWED_W-1:0] OWED_LINE = 256;
  localparam [OWED_W-1:0] OWED_TOP = 1024;
  localparam integer BALANCE_W = OWED_W + 1;
  localparam signed [BALANCE_W-1:0] BALANCE_LINE = 256;
  localparam signed [BALANCE_W-1:0] BALANCE_TOP = 1024;
  localparam integer DUE_SHIFT = 2;

  // Grants are counted from their take until the MSHR they allocate shows in
  // the waiting counts, which is six cycles later.
  localparam integer PENDING_STAGES = 5;
  localparam integer PENDING_W = $clog2(NUM_BANKS * PENDING_STAGES + 1);
  localparam integer DEMAND_CYCLES = 16;
  localparam integer DEMAND_W = $clog2(DEMAND_CYCLES + 1);

  localparam integer SUM_W = WAIT_W + $clog2(NUM_BANKS + 1) + 1;
  localparam [DEMAND_W-1:0] DEMAND_RELOAD = DEMAND_CYCLES[DEMAND_W-1:0];

  // ===========================================================================
  // Takes at the bank inputs
  // ===========================================================================
  // A lookup taken with a grant is pending until it allocates. One taken
  // without a grant shows that its partition wants a slot.
  reg  [       NUM_BANKS-1:0] granted_valid_reg;
  reg  [       NUM_BANKS-1:0] refused_valid_reg;
  reg  [NUM_BANKS*PART_W-1:0] take_part_reg;
  reg  [       NUM_BANKS-1:0] pending_valid_reg [0:PENDING_STAGES-1];
  reg  [NUM_BANKS*PART_W-1:0] pending_part_reg  [0:PENDING_STAGES-1];

  wire [       NUM_BANKS-1:0] take_lookup;

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < NUM_BANKS; bank_index = bank_index + 1) begin : g_take
      wire [OP_W-1:0] code = s_take_code[bank_index*OP_W+:OP_W];
      assign take_lookup[bank_index] = s_take_valid[bank_index] && s_take_ready[bank_index] &&
          ((code == `HW_L2_OP_READ) || (code == `HW_L2_OP_WRITE));
    end
  endgenerate

  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      granted_valid_reg <= {NUM_BANKS{1'b0}};
      refused_valid_reg <= {NUM_BANKS{1'b0}};
      take_part_reg     <= {(NUM_BANKS * PART_W) {1'b0}};
      for (stage = 0; stage < PENDING_STAGES; stage = stage + 1) begin
        pending_valid_reg[stage] <= {NUM_BANKS{1'b0}};
        pending_part_reg[stage]  <= {(NUM_BANKS * PART_W) {1'b0}};
      end
    end else begin
      granted_valid_reg    <= take_lookup & s_take_grant;
      refused_valid_reg    <= take_lookup & ~s_take_grant;
      take_part_reg        <= s_take_partition;
      pending_valid_reg[0] <= granted_valid_reg;
      pending_part_reg[0]  <= take_part_reg;
      for (stage = 1; stage < PENDING_STAGES; stage = stage + 1) begin
        pending_valid_reg[stage] <= pending_valid_reg[stage-1];
        pending_part_reg[stage]  <= pending_part_reg[stage-1];
      end
    end
  end

  wire [NUM_BANKS-1:0] pending_last = pending_valid_reg[PENDING_STAGES-1];
  wire [NUM_BANKS*PART_W-1:0] pending_last_part = pending_part_reg[PENDING_STAGES-1];

  // ===========================================================================
  // Issued lines
  // ===========================================================================
  wire [1:0] issue_count = {1'b0, s_charge_rd_valid} + {1'b0, s_charge_wr_valid};

  // ===========================================================================
  // Per partition: owed count, waiting and pending slots, demand
  // ===========================================================================
  localparam integer LEVELS = 4;
  localparam integer LEVEL_W = 3;
  localparam [LEVEL_W-1:0] LEVEL_TOP = LEVELS[LEVEL_W-1:0];

  wire [NUM_PARTITIONS*LEVEL_W-1:0] behind;
  wire [NUM_PARTITIONS*LEVELS-1:0] wanting;
  wire [NUM_PARTITIONS-1:0] demand;

  genvar index;
  genvar level;
  generate
    for (index = 0; index < NUM_PARTITIONS; index = index + 1) begin : g_part
      localparam [PART_W-1:0] PART = index;

      wire [SHARE_W-1:0] minimum = cfg_bw_min[index*SHARE_W+:SHARE_W];
      wire [OWED_W-1:0] minimum_wide = {{(OWED_W - SHARE_W) {1'b0}}, minimum};
      reg [OWED_W-1:0] owed_reg;

      // Refill by every issued line, then one line per line charged here
      wire [1:0] charged = {1'b0, s_charge_rd_valid && (s_charge_rd_partition == PART)} +
          {1'b0, s_charge_wr_valid && (s_charge_wr_partition == PART)};
      wire [OWED_W-1:0] refill = (issue_count == 2'd2) ? (minimum_wide << 1) :
          (issue_count == 2'd1) ? minimum_wide : {OWED_W{1'b0}};
      wire [OWED_W-1:0] refilled = owed_reg + refill;
      wire [OWED_W-1:0] first_taken = (charged != 2'd0 && refilled >= OWED_LINE) ?
          refilled - OWED_LINE : refilled;
      wire [OWED_W-1:0] second_taken = (charged == 2'd2 && first_taken >= OWED_LINE) ?
          first_taken - OWED_LINE : first_taken;
      wire [OWED_W-1:0] owed_next = (second_taken > OWED_TOP) ? OWED_TOP : second_taken;

      always @(posedge clk) begin
        if (!rst_n) owed_reg <= {OWED_W{1'b0}};
        else owed_reg <= owed_next;
      end

      // Balance of lines owed, less the lines taken beyond the share
      reg signed [BALANCE_W-1:0] balance_reg;
      wire signed [BALANCE_W-1:0] balance_refill = $signed({1'b0, refill});
      wire signed [BALANCE_W-1:0] balance_charge = $signed(
          {{(BALANCE_W - 10) {1'b0}}, charged, 8'd0}
      );
      wire signed [BALANCE_W-1:0] balance_sum = balance_reg + balance_refill - balance_charge;

      always @(posedge clk) begin
        if (!rst_n) balance_reg <= {BALANCE_W{1'b0}};
        else if (balance_sum > BALANCE_TOP) balance_reg <= BALANCE_TOP;
        else if (balance_sum < -BALANCE_TOP) balance_reg <= -BALANCE_TOP;
        else balance_reg <= balance_sum;
      end

      assign m_share_owed[index] = (balance_reg >= BALANCE_LINE);
      assign m_share_owed[NUM_PARTITIONS+index] = (balance_reg >= 2 * BALANCE_LINE);

      // Grants still in their lookup, and the demand of lookups refused one
      reg [PENDING_W-1:0] pending_reg;
      reg [PENDING_W-1:0] pending_in;
      reg [PENDING_W-1:0] pending_out;
      reg refused;
      integer b;
      always @* begin
        pending_in  = {PENDING_W{1'b0}};
        pending_out = {PENDING_W{1'b0}};
        refused     = 1'b0;
        for (b = 0; b < NUM_BANKS; b = b + 1) begin
          pending_in = pending_in + {{(PENDING_W - 1) {1'b0}},
              granted_valid_reg[b] && (take_part_reg[b*PART_W+:PART_W] == PART)};
          pending_out = pending_out + {{(PENDING_W - 1) {1'b0}},
              pending_last[b] && (pending_last_part[b*PART_W+:PART_W] == PART)};
          refused = refused | (refused_valid_reg[b] && (take_part_reg[b*PART_W+:PART_W] == PART));
        end
      end

      reg [DEMAND_W-1:0] demand_reg;
      always @(posedge clk) begin
        if (!rst_n) begin
          pending_reg <= {PENDING_W{1'b0}};
          demand_reg  <= {DEMAND_W{1'b0}};
        end else begin
          pending_reg <= pending_reg + pending_in - pending_out;
          if (refused) demand_reg <= DEMAND_RELOAD;
          else if (demand_reg != {DEMAND_W{1'b0}}) demand_reg <= demand_reg - 1'b1;
        end
      end

      // Waiting MSHRs over the banks and the pending grants
      reg [SUM_W-1:0] slots;
      integer w;
      always @* begin
        slots = {{(SUM_W - PENDING_W) {1'b0}}, pending_reg};
        for (w = 0; w < NUM_BANKS; w = w + 1) begin
          slots = slots + {{(SUM_W - WAIT_W) {1'b0}},
              s_wait_count[(w*NUM_PARTITIONS+index)*WAIT_W+:WAIT_W]};
        end
      end

      // Lines owed now or within the next four issues
      wire [OWED_W-1:0] soon = owed_reg + (minimum_wide << DUE_SHIFT);
      wire [SUM_W-1:0] owed_lines = {{(SUM_W - OWED_W + 8) {1'b0}}, soon[OWED_W-1:8]};
      wire unused_fraction = ^soon[7:0];

      // Lines owed beyond the slots held for them, at most four
      wire [SUM_W-1:0] shortfall = (slots < owed_lines) ? owed_lines - slots : {SUM_W{1'b0}};
      wire [LEVEL_W-1:0] lines_behind = (shortfall > {{(SUM_W - LEVEL_W) {1'b0}}, LEVEL_TOP}) ?
          LEVEL_TOP : shortfall[LEVEL_W-1:0];
      assign behind[index*LEVEL_W+:LEVEL_W] = lines_behind;
      assign demand[index] = (demand_reg != {DEMAND_W{1'b0}});

      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        localparam [LEVEL_W-1:0] RANK = level;
        assign wanting[level*NUM_PARTITIONS+index] = demand[index] && (lines_behind > RANK);
      end

    end
  endgenerate

  // ===========================================================================
  // Holds
  // ===========================================================================
  // The partitions furthest behind that were refused a slot lately keep the
  // last free MSHRs of a nearly full bank. Others wait for them.
  reg [LEVEL_W-1:0] lead;
  integer rank;
  always @* begin
    lead = {LEVEL_W{1'b0}};
    for (rank = 0; rank < LEVELS; rank = rank + 1) begin
      if (|wanting[rank*NUM_PARTITIONS+:NUM_PARTITIONS]) lead = rank[LEVEL_W-1:0] + 1'b1;
    end
  end

  integer part;
  always @(posedge clk) begin
    if (!rst_n) begin
      m_share_hold <= {NUM_PARTITIONS{1'b0}};
    end else begin
      for (part = 0; part < NUM_PARTITIONS; part = part + 1) begin
        m_share_hold[part] <= (behind[part*LEVEL_W+:LEVEL_W] < lead);
      end
    end
  end

endmodule
