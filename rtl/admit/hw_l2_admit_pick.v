// =============================================================================
// hw_l2_admit_pick.v : second pick stage and dispatch register of a bank
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_admit_pick #(
    parameter integer NUM_PARTITIONS = 64,
    parameter integer REQ_ENTRIES    = 128,
    parameter integer NUM_CANDS      = 9,
    parameter integer SET_W          = 10,
    parameter integer TAG_W          = 22,
    // Derived widths
    parameter integer ENTRY_W        = $clog2(REQ_ENTRIES),
    parameter integer PART_W         = `HW_L2_PART_W,
    parameter integer OP_W           = `HW_L2_OP_W,
    parameter integer WIN_SLOTS      = `HW_L2_WIN_SLOTS,
    parameter integer WEIGHT_W       = 4,
    parameter integer CAND_W         = 2 * ENTRY_W + 2 * PART_W + SET_W + TAG_W + OP_W + 1
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               init_done,
    // Candidates, the last one the request presented in the previous cycle
    input  wire [              NUM_CANDS-1:0] urgent_valid,
    input  wire [       NUM_CANDS*CAND_W-1:0] urgent_cand,
    input  wire [              NUM_CANDS-1:0] normal_valid,
    input  wire [       NUM_CANDS*CAND_W-1:0] normal_cand,
    // Window export of the bank
    input  wire [              WIN_SLOTS-1:0] window_valid,
    input  wire [        WIN_SLOTS*SET_W-1:0] window_set,
    // Grants for an op taken in the next cycle, and the write slot
    input  wire [         NUM_PARTITIONS-1:0] grant_now,
    input  wire                               write_allow,
    output wire                               write_want,
    output wire                               write_hold,
    // Configuration
    input  wire [NUM_PARTITIONS*WEIGHT_W-1:0] cfg_weight,
    input  wire [         NUM_PARTITIONS-1:0] cfg_latency_class,
    // Dispatch register
    output reg                                m_op_valid,
    input  wire                               m_op_ready,
    output reg  [                ENTRY_W-1:0] m_op_entry,
    output reg  [                   OP_W-1:0] m_op_code,
    output reg  [                 PART_W-1:0] m_op_partition,
    output reg  [                  SET_W-1:0] m_op_set,
    output reg  [                  TAG_W-1:0] m_op_tag,
    output reg                                m_op_grant,
    output reg                                m_op_latency,
    output reg                                m_op_urgent,
    // Entry events
    output wire                               pick_valid,
    output wire [                ENTRY_W-1:0] pick_entry,
    output wire                               drop_valid,
    output wire [                ENTRY_W-1:0] drop_entry,
    // Round-robin base for the first stage
    output wire [                 PART_W-1:0] rr_base
);


  // Bit of a per-partition vector, for any partition count
  function part_bit;
    input [NUM_PARTITIONS-1:0] vector;
    input [PART_W-1:0] partition;
    begin
      part_bit = |(vector & ({{(NUM_PARTITIONS - 1) {1'b0}}, 1'b1} << partition));
    end
  endfunction

  // Candidate fields, least significant first
  localparam integer RETRY_LSB = 0;
  localparam integer OP_LSB = RETRY_LSB + 1;
  localparam integer TAG_LSB = OP_LSB + OP_W;
  localparam integer SET_LSB = TAG_LSB + TAG_W;
  localparam integer PART_LSB = SET_LSB + SET_W;
  localparam integer REL_LSB = PART_LSB + PART_W;
  localparam integer RANK_LSB = REL_LSB + PART_W;
  localparam integer ENTRY_LSB = RANK_LSB + ENTRY_W;
  localparam integer NEWEST = NUM_CANDS - 1;
  localparam [WEIGHT_W-1:0] WEIGHT_ONE = 1;
  localparam [PART_W-1:0] PART_ONE = 1;

  reg                  retry_reg;
  reg  [   PART_W-1:0] rr_part_reg;
  reg  [ WEIGHT_W-1:0] rr_count_reg;

  wire                 taken = m_op_valid && m_op_ready;

  // ---------------------------------------------------------------------------
  // Candidate checks
  // ---------------------------------------------------------------------------
  // A candidate already in the dispatch register is skipped. A normal
  // candidate is skipped while its set is in the exported window or is the set
  // of the op in the dispatch register, which the bank takes this cycle at the
  // earliest. A retried candidate needs a grant.
  wire [NUM_CANDS-1:0] urgent_ok;
  wire [NUM_CANDS-1:0] normal_ok;

  genvar cand;
  generate
    for (cand = 0; cand < NUM_CANDS; cand = cand + 1) begin : g_check
      wire [CAND_W-1:0] u_fields = urgent_cand[cand*CAND_W+:CAND_W];
      wire [CAND_W-1:0] n_fields = normal_cand[cand*CAND_W+:CAND_W];
      wire u_in_register = m_op_valid && (u_fields[ENTRY_LSB+:ENTRY_W] == m_op_entry);
      wire n_in_register = m_op_valid && (n_fields[ENTRY_LSB+:ENTRY_W] == m_op_entry);
      wire u_granted = !u_fields[RETRY_LSB] || part_bit(grant_now, u_fields[PART_LSB+:PART_W]);
      wire n_granted = !n_fields[RETRY_LSB] || part_bit(grant_now, n_fields[PART_LSB+:PART_W]);

      reg n_blocked;
      integer slot;
      always @* begin
        n_blocked = m_op_valid && (m_op_set == n_fields[SET_LSB+:SET_W]);
        for (slot = 0; slot < WIN_SLOTS; slot = slot + 1) begin
          if (window_valid[slot] && (window_set[slot*SET_W+:SET_W] == n_fields[SET_LSB+:SET_W])) begin
            n_blocked = 1'b1;
          end
        end
      end

      assign urgent_ok[cand] = urgent_valid[cand] && !u_in_register && u_granted;
      assign normal_ok[cand] = normal_valid[cand] && !n_in_register && !n_blocked && n_granted;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Oldest urgent, then nearest partition and oldest normal
  // ---------------------------------------------------------------------------
  // The newest candidate is younger than every group winner.
  wire [NUM_CANDS-1:0] urgent_win;
  wire [NUM_CANDS-1:0] normal_win;

  generate
    for (cand = 0; cand < NUM_CANDS; cand = cand + 1) begin : g_order
      wire [ENTRY_W-1:0] u_rank = urgent_cand[cand*CAND_W+RANK_LSB+:ENTRY_W];
      wire [ENTRY_W-1:0] n_rank = normal_cand[cand*CAND_W+RANK_LSB+:ENTRY_W];
      wire [PART_W-1:0] n_rel = normal_cand[cand*CAND_W+REL_LSB+:PART_W];

      reg u_lose;
      reg n_lose;
      integer other;
      always @* begin
        u_lose = 1'b0;
        n_lose = 1'b0;
        for (other = 0; other < NUM_CANDS; other = other + 1) begin
          if (other != cand) begin
            if (urgent_ok[other] && ((cand == NEWEST) ||
                ((other != NEWEST) && (urgent_cand[other*CAND_W+RANK_LSB+:ENTRY_W] < u_rank)))) begin
              u_lose = 1'b1;
            end
            if (normal_ok[other] &&
                ((normal_cand[other*CAND_W+REL_LSB+:PART_W] < n_rel) ||
                 ((normal_cand[other*CAND_W+REL_LSB+:PART_W] == n_rel) && ((cand == NEWEST) ||
                 ((other != NEWEST) && (normal_cand[other*CAND_W+RANK_LSB+:ENTRY_W] < n_rank)))))) begin
              n_lose = 1'b1;
            end
          end
        end
      end

      assign urgent_win[cand] = urgent_ok[cand] && !u_lose;
      assign normal_win[cand] = normal_ok[cand] && !n_lose;
    end
  endgenerate

  reg [CAND_W-1:0] urgent_pick;
  reg [CAND_W-1:0] normal_pick;
  integer member;
  always @* begin
    urgent_pick = {CAND_W{1'b0}};
    normal_pick = {CAND_W{1'b0}};
    for (member = 0; member < NUM_CANDS; member = member + 1) begin
      if (urgent_win[member]) begin
        urgent_pick = urgent_pick | urgent_cand[member*CAND_W+:CAND_W];
      end
      if (normal_win[member]) begin
        normal_pick = normal_pick | normal_cand[member*CAND_W+:CAND_W];
      end
    end
  end

  wire any_urgent = |urgent_ok;
  wire any_normal = |normal_ok;
  wire [CAND_W-1:0] pick = any_urgent ? urgent_pick : normal_pick;

  wire [ENTRY_W-1:0] pick_index = pick[ENTRY_LSB+:ENTRY_W];
  wire [OP_W-1:0] pick_op = pick[OP_LSB+:OP_W];
  wire [PART_W-1:0] pick_part = pick[PART_LSB+:PART_W];
  wire pick_write = (pick_op == `HW_L2_OP_WRITE) || (pick_op == `HW_L2_OP_MOVE_WRITE);
  wire pick_needs_grant = (pick_op != `HW_L2_OP_MOVE_WRITE);

  // ---------------------------------------------------------------------------
  // Dispatch register
  // ---------------------------------------------------------------------------
  // An urgent op stays until it is taken. Any other op not taken is replaced
  // by a new pick, or stays with its grant decided again. A held retried op
  // that has lost its grant is withdrawn, since without one it would retry.
  wire held_write = (m_op_code == `HW_L2_OP_WRITE) || (m_op_code == `HW_L2_OP_MOVE_WRITE);
  wire held_needs_grant = (m_op_code != `HW_L2_OP_MOVE_WRITE);
  wire held_grant = held_needs_grant && part_bit(grant_now, m_op_partition);
  wire waiting = m_op_valid && !taken;
  wire keep_urgent = waiting && m_op_urgent && (!retry_reg || held_grant);
  wire load = !keep_urgent && init_done && (any_urgent || any_normal) &&
      (!pick_write || write_allow);
  wire keep = keep_urgent || (!load && waiting && (!retry_reg || held_grant));

  assign write_want = (any_urgent || any_normal) && pick_write;
  assign write_hold = waiting && held_write;
  assign pick_valid = load;
  assign pick_entry = pick_index;
  assign drop_valid = waiting && !keep;
  assign drop_entry = m_op_entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_op_valid <= 1'b0;
    end else begin
      m_op_valid <= load || keep;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      m_op_entry     <= pick_index;
      m_op_code      <= pick_op;
      m_op_partition <= pick_part;
      m_op_set       <= pick[SET_LSB+:SET_W];
      m_op_tag       <= pick[TAG_LSB+:TAG_W];
      m_op_grant     <= pick_needs_grant && part_bit(grant_now, pick_part);
      m_op_latency   <= part_bit(cfg_latency_class, pick_part);
      m_op_urgent    <= any_urgent;
      retry_reg      <= pick[RETRY_LSB];
    end else begin
      m_op_grant <= held_grant;
    end
  end

  // ---------------------------------------------------------------------------
  // Weighted round-robin over partitions
  // ---------------------------------------------------------------------------
  // The base partition sorts first in the next cycle. The pointer stays on a
  // partition for WEIGHT normal picks (a weight of 0 counts as 1).
  localparam integer PART_SLOTS = 1 << PART_W;

  wire [PART_SLOTS*WEIGHT_W-1:0] weight_all;

  generate
    if (PART_SLOTS > NUM_PARTITIONS) begin : g_pad
      assign weight_all = {{((PART_SLOTS - NUM_PARTITIONS) * WEIGHT_W) {1'b0}}, cfg_weight};
    end else begin : g_full
      assign weight_all = cfg_weight;
    end
  endgenerate

  wire [WEIGHT_W-1:0] weight = weight_all[rr_part_reg*WEIGHT_W+:WEIGHT_W];
  wire [WEIGHT_W-1:0] weight_min = (weight == {WEIGHT_W{1'b0}}) ? WEIGHT_ONE : weight;

  assign rr_base = (rr_count_reg < weight_min) ? rr_part_reg : rr_part_reg + PART_ONE;

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_part_reg  <= {PART_W{1'b0}};
      rr_count_reg <= {WEIGHT_W{1'b0}};
    end else if (load && !any_urgent) begin
      if (pick_part == rr_part_reg) begin
        if (rr_count_reg != {WEIGHT_W{1'b1}}) begin
          rr_count_reg <= rr_count_reg + WEIGHT_ONE;
        end
      end else begin
        rr_part_reg  <= pick_part;
        rr_count_reg <= WEIGHT_ONE;
      end
    end
  end

endmodule
