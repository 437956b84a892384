// =============================================================================
// hw_l2_ctrl_walk.v : per-bank set op sequencer of the walker
// =============================================================================

module hw_l2_ctrl_walk #(
    parameter integer NUM_BANKS     = 4,
    parameter integer SETS_PER_BANK = 1024,
    parameter integer BANK_W        = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1,
    parameter integer SET_W         = $clog2(SETS_PER_BANK)
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Walk start
    input  wire                       start,
    input  wire                       single,
    input  wire [         BANK_W-1:0] single_bank,
    input  wire [          SET_W-1:0] single_set,
    output wire                       finished,
    // Set ops to the banks
    output wire [      NUM_BANKS-1:0] m_walk_valid,
    input  wire [      NUM_BANKS-1:0] m_walk_ready,
    output wire [NUM_BANKS*SET_W-1:0] m_walk_set,
    input  wire [      NUM_BANKS-1:0] m_walk_done_valid,
    input  wire [      NUM_BANKS-1:0] m_walk_done_again
);

  localparam [SET_W-1:0] LAST_SET = {SET_W{1'b1}};

  wire [NUM_BANKS-1:0] running;

  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      reg              run_reg;
      reg              valid_reg;
      reg              single_reg;
      reg  [SET_W-1:0] set_reg;

      wire             chosen = !single || (single_bank == b[BANK_W-1:0]);
      wire             done = m_walk_done_valid[b];
      wire             again = m_walk_done_again[b];
      wire             last = single_reg || (set_reg == LAST_SET);

      // One op in flight: valid until taken, then wait for its done report
      always @(posedge clk) begin
        if (!rst_n) begin
          run_reg    <= 1'b0;
          valid_reg  <= 1'b0;
          single_reg <= 1'b0;
          set_reg    <= {SET_W{1'b0}};
        end else if (start) begin
          run_reg    <= chosen;
          valid_reg  <= chosen;
          single_reg <= single;
          set_reg    <= single ? single_set : {SET_W{1'b0}};
        end else if (valid_reg) begin
          if (m_walk_ready[b]) begin
            valid_reg <= 1'b0;
          end
        end else if (run_reg && done) begin
          if (again) begin
            valid_reg <= 1'b1;
          end else if (last) begin
            run_reg <= 1'b0;
          end else begin
            valid_reg <= 1'b1;
            set_reg   <= set_reg + 1'b1;
          end
        end
      end

      assign running[b]                 = run_reg;
      assign m_walk_valid[b]            = valid_reg;
      assign m_walk_set[b*SET_W+:SET_W] = set_reg;
    end
  endgenerate

  assign finished = ~|running;

endmodule
