// =============================================================================
// hw_l2_memport_select.v : two-stage candidate pick over all banks
// =============================================================================

module hw_l2_memport_select #(
    parameter integer NUM_BANKS = 4,
    parameter integer ENTRIES   = 16,
    parameter integer BANK_W    = 2,
    parameter integer INDEX_W   = 4,
    parameter integer PART_W    = 6,
    parameter integer PAYLOAD_W = 34
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Candidates
    input  wire [          NUM_BANKS*ENTRIES-1:0] s_pending,
    input  wire [   NUM_BANKS*ENTRIES*PART_W-1:0] s_partition,
    input  wire [NUM_BANKS*ENTRIES*PAYLOAD_W-1:0] s_payload,
    input  wire [                  NUM_BANKS-1:0] s_force,
    input  wire [          NUM_BANKS*INDEX_W-1:0] s_force_entry,
    // Pick
    output wire                                   m_valid,
    input  wire                                   m_ready,
    output reg  [                     BANK_W-1:0] m_bank,
    output reg  [                    INDEX_W-1:0] m_index,
    output reg  [                     PART_W-1:0] m_partition,
    output reg  [                  PAYLOAD_W-1:0] m_payload
);

  localparam integer ENTRY_BITS = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam integer CANDIDATES = NUM_BANKS * ENTRIES;

  // ===========================================================================
  // Stage 1: one pick per bank
  // ===========================================================================

  reg  [          CANDIDATES-1:0] busy_reg;
  wire [          CANDIDATES-1:0] busy_set;
  wire [          CANDIDATES-1:0] busy_clear;

  reg  [           NUM_BANKS-1:0] stage_valid_reg;
  reg  [NUM_BANKS*ENTRY_BITS-1:0] stage_index_reg;
  reg  [    NUM_BANKS*PART_W-1:0] stage_partition_reg;
  reg  [ NUM_BANKS*PAYLOAD_W-1:0] stage_payload_reg;

  wire [   NUM_BANKS*INDEX_W-1:0] stage_index_wide;
  wire [           NUM_BANKS-1:0] stage_take;
  wire [           NUM_BANKS-1:0] stage_load;

  genvar b;
  genvar e;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      wire    [   ENTRIES-1:0] eligible;
      wire    [   ENTRIES-1:0] force_onehot;
      wire    [   ENTRIES-1:0] rr_grant;
      wire    [   ENTRIES-1:0] pick;
      wire    [   ENTRIES-1:0] held_onehot;
      wire    [ENTRY_BITS-1:0] force_index;
      wire                     force_in_range;
      wire                     forced;
      wire                     displace;

      reg     [ENTRY_BITS-1:0] pick_index;
      reg     [    PART_W-1:0] pick_partition;
      reg     [ PAYLOAD_W-1:0] pick_payload;
      integer                  i;

      // A candidate stays masked from its pick until its pending bit drops,
      // which the miss unit does only after the issue.
      assign eligible    = s_pending[b*ENTRIES+:ENTRIES] & ~busy_reg[b*ENTRIES+:ENTRIES];

      assign force_index = s_force_entry[b*INDEX_W+:ENTRY_BITS];
      if (ENTRY_BITS < INDEX_W) begin : g_narrow
        assign force_in_range = ~|s_force_entry[b*INDEX_W+ENTRY_BITS+:INDEX_W-ENTRY_BITS];
        assign stage_index_wide[b*INDEX_W+:INDEX_W] = {
          {(INDEX_W - ENTRY_BITS) {1'b0}}, stage_index_reg[b*ENTRY_BITS+:ENTRY_BITS]
        };
      end else begin : g_full
        assign force_in_range = 1'b1;
        assign stage_index_wide[b*INDEX_W+:INDEX_W] = stage_index_reg[b*ENTRY_BITS+:INDEX_W];
      end

      // Forced drain ahead of the round robin
      for (e = 0; e < ENTRIES; e = e + 1) begin : g_force
        localparam [ENTRY_BITS-1:0] THIS_ENTRY = e;
        assign force_onehot[e] = s_force[b] && force_in_range && (force_index == THIS_ENTRY) &&
            eligible[e];
      end
      assign forced = |force_onehot;

      hw_arb_rr #(
          .N(ENTRIES)
      ) u_bank_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .request(eligible),
          .accept (stage_load[b] && !forced),
          .grant  (rr_grant)
      );

      assign pick = forced ? force_onehot : rr_grant;

      // An unforced pick still waiting in stage 1 gives way to the forced
      // entry. No issue event has been reported for it, so it is unmasked and
      // picked again later.
      for (e = 0; e < ENTRIES; e = e + 1) begin : g_held
        localparam [ENTRY_BITS-1:0] THIS_ENTRY = e;
        assign held_onehot[e] = (stage_index_reg[b*ENTRY_BITS+:ENTRY_BITS] == THIS_ENTRY);
      end
      assign displace = forced && stage_valid_reg[b] && !stage_take[b];

      assign stage_load[b] = (|eligible) && (!stage_valid_reg[b] || stage_take[b] || forced);
      assign busy_set[b*ENTRIES+:ENTRIES] = stage_load[b] ? pick : {ENTRIES{1'b0}};
      assign busy_clear[b*ENTRIES+:ENTRIES] = displace ? held_onehot : {ENTRIES{1'b0}};

      // One-hot mux of the picked candidate
      always @* begin
        pick_index     = {ENTRY_BITS{1'b0}};
        pick_partition = {PART_W{1'b0}};
        pick_payload   = {PAYLOAD_W{1'b0}};
        for (i = 0; i < ENTRIES; i = i + 1) begin
          if (pick[i]) begin
            pick_index     = pick_index | i[ENTRY_BITS-1:0];
            pick_partition = pick_partition | s_partition[(b*ENTRIES+i)*PART_W+:PART_W];
            pick_payload   = pick_payload | s_payload[(b*ENTRIES+i)*PAYLOAD_W+:PAYLOAD_W];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          stage_valid_reg[b]                        <= 1'b0;
          stage_index_reg[b*ENTRY_BITS+:ENTRY_BITS] <= {ENTRY_BITS{1'b0}};
          stage_partition_reg[b*PART_W+:PART_W]     <= {PART_W{1'b0}};
          stage_payload_reg[b*PAYLOAD_W+:PAYLOAD_W] <= {PAYLOAD_W{1'b0}};
        end else if (stage_load[b]) begin
          stage_valid_reg[b]                        <= 1'b1;
          stage_index_reg[b*ENTRY_BITS+:ENTRY_BITS] <= pick_index;
          stage_partition_reg[b*PART_W+:PART_W]     <= pick_partition;
          stage_payload_reg[b*PAYLOAD_W+:PAYLOAD_W] <= pick_payload;
        end else if (stage_take[b]) begin
          stage_valid_reg[b] <= 1'b0;
        end
      end
    end
  endgenerate

  // Issue mask
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {CANDIDATES{1'b0}};
    end else begin
      busy_reg <= (busy_reg & s_pending & ~busy_clear) | busy_set;
    end
  end

  // ===========================================================================
  // Stage 2: one pick over the banks
  // ===========================================================================

  wire    [NUM_BANKS-1:0] urgent;
  wire    [NUM_BANKS-1:0] bank_request;
  wire    [NUM_BANKS-1:0] bank_grant;
  integer                 k;

  // A bank whose forced entry reached stage 1 goes first
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_urgent
      assign urgent[b] = stage_valid_reg[b] && s_force[b] &&
          (s_force_entry[b*INDEX_W+:INDEX_W] == stage_index_wide[b*INDEX_W+:INDEX_W]);
    end
  endgenerate

  assign bank_request = (|urgent) ? urgent : stage_valid_reg;
  assign m_valid      = |stage_valid_reg;
  assign stage_take   = m_ready ? bank_grant : {NUM_BANKS{1'b0}};

  hw_arb_rr #(
      .N(NUM_BANKS)
  ) u_bank_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(bank_request),
      .accept (m_ready),
      .grant  (bank_grant)
  );

  always @* begin
    m_bank      = {BANK_W{1'b0}};
    m_index     = {INDEX_W{1'b0}};
    m_partition = {PART_W{1'b0}};
    m_payload   = {PAYLOAD_W{1'b0}};
    for (k = 0; k < NUM_BANKS; k = k + 1) begin
      if (bank_grant[k]) begin
        m_bank      = m_bank | k[BANK_W-1:0];
        m_index     = m_index | stage_index_wide[k*INDEX_W+:INDEX_W];
        m_partition = m_partition | stage_partition_reg[k*PART_W+:PART_W];
        m_payload   = m_payload | stage_payload_reg[k*PAYLOAD_W+:PAYLOAD_W];
      end
    end
  end

endmodule
