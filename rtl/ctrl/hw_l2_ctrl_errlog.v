// =============================================================================
// hw_l2_ctrl_errlog.v : data and memory write error logs
// =============================================================================

`include "hw_l2_defs.vh"
`include "hw_l2_ctrl_map.vh"

module hw_l2_ctrl_errlog #(
    parameter integer NUM_BANKS  = 4,
    parameter integer ADDR_WIDTH = 40,
    parameter integer LINE_W     = ADDR_WIDTH - `HW_L2_OFFSET_W,
    parameter integer BANK_W     = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1,
    parameter integer SET_W      = 10,
    parameter integer WAY_W      = 4
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // Data error reports
    input  wire [        NUM_BANKS-1:0] s_ecc_valid,
    input  wire [ NUM_BANKS*LINE_W-1:0] s_ecc_line,
    input  wire [  NUM_BANKS*SET_W-1:0] s_ecc_set,
    input  wire [  NUM_BANKS*WAY_W-1:0] s_ecc_way,
    input  wire [        NUM_BANKS-1:0] s_ecc_corr_valid,
    // Memory write error
    input  wire                         s_werr_valid,
    input  wire [           LINE_W-1:0] s_werr_line,
    input  wire [                  1:0] s_werr_resp,
    // Register read
    // verilator lint_off UNUSEDSIGNAL
    // Byte lanes: alignment is checked by the decode
    input  wire [`HW_L2_APB_ADDR_W-1:0] req_addr,
    // verilator lint_on UNUSEDSIGNAL
    output reg  [`HW_L2_APB_DATA_W-1:0] rd_data,
    output wire                         uncorr_event
);

  localparam integer DATA_W = `HW_L2_APB_DATA_W;
  localparam integer LOW_LINE_W = 32 - `HW_L2_OFFSET_W;
  localparam integer HIGH_LINE_W = LINE_W - LOW_LINE_W;
  localparam integer NUM_W = $clog2(NUM_BANKS + 1);

  // ===========================================================================
  // Lowest reporting bank and report counts
  // ===========================================================================
  reg     [BANK_W-1:0] ecc_bank;
  reg     [LINE_W-1:0] ecc_line;
  reg     [ SET_W-1:0] ecc_set;
  reg     [ WAY_W-1:0] ecc_way;
  reg     [ NUM_W-1:0] ecc_reports;
  reg     [ NUM_W-1:0] corr_reports;

  integer              b;

  always @* begin
    ecc_bank     = {BANK_W{1'b0}};
    ecc_line     = {LINE_W{1'b0}};
    ecc_set      = {SET_W{1'b0}};
    ecc_way      = {WAY_W{1'b0}};
    ecc_reports  = {NUM_W{1'b0}};
    corr_reports = {NUM_W{1'b0}};
    for (b = NUM_BANKS - 1; b >= 0; b = b - 1) begin
      if (s_ecc_valid[b]) begin
        ecc_bank = b[BANK_W-1:0];
        ecc_line = s_ecc_line[b*LINE_W+:LINE_W];
        ecc_set  = s_ecc_set[b*SET_W+:SET_W];
        ecc_way  = s_ecc_way[b*WAY_W+:WAY_W];
      end
      ecc_reports  = ecc_reports + {{(NUM_W - 1) {1'b0}}, s_ecc_valid[b]};
      corr_reports = corr_reports + {{(NUM_W - 1) {1'b0}}, s_ecc_corr_valid[b]};
    end
  end

  // ===========================================================================
  // Report stage
  // ===========================================================================
  // The reports are registered once before the counters, because a report
  // arriving late in the cycle cannot also pass a 32-bit adder. The logs and
  // STATUS.UNCORR_ERR therefore change one cycle later.
  reg              ecc_any_reg;
  reg [BANK_W-1:0] ecc_bank_stage;
  reg [LINE_W-1:0] ecc_line_stage;
  reg [ SET_W-1:0] ecc_set_stage;
  reg [ WAY_W-1:0] ecc_way_stage;
  reg [ NUM_W-1:0] ecc_reports_reg;
  reg              corr_any_reg;
  reg [ NUM_W-1:0] corr_reports_reg;
  reg              werr_valid_reg;
  reg [LINE_W-1:0] werr_line_stage;
  reg [       1:0] werr_resp_stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_any_reg      <= 1'b0;
      ecc_bank_stage   <= {BANK_W{1'b0}};
      ecc_line_stage   <= {LINE_W{1'b0}};
      ecc_set_stage    <= {SET_W{1'b0}};
      ecc_way_stage    <= {WAY_W{1'b0}};
      ecc_reports_reg  <= {NUM_W{1'b0}};
      corr_any_reg     <= 1'b0;
      corr_reports_reg <= {NUM_W{1'b0}};
      werr_valid_reg   <= 1'b0;
      werr_line_stage  <= {LINE_W{1'b0}};
      werr_resp_stage  <= 2'd0;
    end else begin
      ecc_any_reg      <= |s_ecc_valid;
      ecc_bank_stage   <= ecc_bank;
      ecc_line_stage   <= ecc_line;
      ecc_set_stage    <= ecc_set;
      ecc_way_stage    <= ecc_way;
      ecc_reports_reg  <= ecc_reports;
      corr_any_reg     <= |s_ecc_corr_valid;
      corr_reports_reg <= corr_reports;
      werr_valid_reg   <= s_werr_valid;
      werr_line_stage  <= s_werr_line;
      werr_resp_stage  <= s_werr_resp;
    end
  end

  // ===========================================================================
  // Logs
  // ===========================================================================
  reg [LINE_W-1:0] ecc_line_reg;
  reg [ SET_W-1:0] ecc_set_reg;
  reg [BANK_W-1:0] ecc_bank_reg;
  reg [ WAY_W-1:0] ecc_way_reg;
  reg [LINE_W-1:0] werr_line_reg;
  reg [       1:0] werr_resp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_line_reg  <= {LINE_W{1'b0}};
      ecc_set_reg   <= {SET_W{1'b0}};
      ecc_bank_reg  <= {BANK_W{1'b0}};
      ecc_way_reg   <= {WAY_W{1'b0}};
      werr_line_reg <= {LINE_W{1'b0}};
      werr_resp_reg <= 2'd0;
    end else begin
      if (ecc_any_reg) begin
        ecc_line_reg <= ecc_line_stage;
        ecc_set_reg  <= ecc_set_stage;
        ecc_bank_reg <= ecc_bank_stage;
        ecc_way_reg  <= ecc_way_stage;
      end
      if (werr_valid_reg) begin
        werr_line_reg <= werr_line_stage;
        werr_resp_reg <= werr_resp_stage;
      end
    end
  end

  // ===========================================================================
  // Counts
  // ===========================================================================
  // Each count is split in two halves with a registered carry, as in
  // hw_l2_ctrl_counter, so no 32-bit carry chain follows a report. The
  // halves are written out here so that this file elaborates on its own.
  localparam integer COUNTS = 3;
  localparam integer HALF_W = 16;
  localparam [NUM_W-1:0] ONE = 1;

  wire [      COUNTS-1:0] count_add = {werr_valid_reg, corr_any_reg, ecc_any_reg};
  wire [COUNTS*NUM_W-1:0] count_amount = {ONE, corr_reports_reg, ecc_reports_reg};
  wire [      DATA_W-1:0] count_value                                             [0:COUNTS-1];

  genvar c;
  generate
    for (c = 0; c < COUNTS; c = c + 1) begin : g_count
      reg [HALF_W-1:0] low_reg;
      reg [HALF_W-1:0] high_reg;
      reg [HALF_W-1:0] high_next_reg;
      reg carry_reg;

      wire [  HALF_W:0] low_sum = {1'b0, low_reg} +
          {{(HALF_W + 1 - NUM_W) {1'b0}}, count_amount[c*NUM_W+:NUM_W]};

      always @(posedge clk) begin
        if (!rst_n) begin
          low_reg       <= {HALF_W{1'b0}};
          high_reg      <= {HALF_W{1'b0}};
          high_next_reg <= {{(HALF_W - 1) {1'b0}}, 1'b1};
          carry_reg     <= 1'b0;
        end else begin
          carry_reg <= count_add[c] && low_sum[HALF_W];
          if (count_add[c]) begin
            low_reg <= low_sum[HALF_W-1:0];
          end
          if (carry_reg) begin
            high_reg      <= high_next_reg;
            high_next_reg <= high_next_reg + 1'b1;
          end
        end
      end

      assign count_value[c] = {carry_reg ? high_next_reg : high_reg, low_reg};
    end
  endgenerate

  wire [DATA_W-1:0] ecc_count = count_value[0];
  wire [DATA_W-1:0] corr_count = count_value[1];
  wire [DATA_W-1:0] werr_count = count_value[2];

  assign uncorr_event = ecc_any_reg || werr_valid_reg;

  // ===========================================================================
  // Register read
  // ===========================================================================
  wire [`HW_L2_APB_ADDR_W-1:0] word_addr = {req_addr[`HW_L2_APB_ADDR_W-1:2], 2'b00};

  always @* begin
    rd_data = {DATA_W{1'b0}};
    case (word_addr)
      `HW_L2_CTRL_ECC_ERR_ADDR_L: rd_data[DATA_W-1:`HW_L2_OFFSET_W] = ecc_line_reg[LOW_LINE_W-1:0];
      `HW_L2_CTRL_ECC_ERR_ADDR_H: rd_data[HIGH_LINE_W-1:0] = ecc_line_reg[LINE_W-1:LOW_LINE_W];
      `HW_L2_CTRL_ECC_ERR_LOC: begin
        rd_data[SET_W-1:0]  = ecc_set_reg;
        rd_data[16+:BANK_W] = ecc_bank_reg;
        rd_data[24+:WAY_W]  = ecc_way_reg;
      end
      `HW_L2_CTRL_ECC_ERR_COUNT: rd_data = ecc_count;
      `HW_L2_CTRL_ECC_CORR_COUNT: rd_data = corr_count;
      `HW_L2_CTRL_MEM_WERR_ADDR_L:
      rd_data[DATA_W-1:`HW_L2_OFFSET_W] = werr_line_reg[LOW_LINE_W-1:0];
      `HW_L2_CTRL_MEM_WERR_ADDR_H: rd_data[HIGH_LINE_W-1:0] = werr_line_reg[LINE_W-1:LOW_LINE_W];
      `HW_L2_CTRL_MEM_WERR_RESP: rd_data[1:0] = werr_resp_reg;
      `HW_L2_CTRL_MEM_WERR_COUNT: rd_data = werr_count;
      default: rd_data = {DATA_W{1'b0}};
    endcase
  end

endmodule
