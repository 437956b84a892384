// =============================================================================
// hw_l2_ctrl_decode.v : APB address decode and write checks
// =============================================================================

`include "hw_l2_defs.vh"
`include "hw_l2_ctrl_map.vh"

module hw_l2_ctrl_decode #(
    parameter integer NUM_BANKS      = 4,
    parameter integer NUM_WAYS       = 16,
    parameter integer SETS_PER_BANK  = 1024,
    parameter integer NUM_PARTITIONS = 64,
    parameter integer MSHRS_PER_BANK = 16,
    parameter integer REQ_ENTRIES    = 128
) (
    input  wire [`HW_L2_APB_ADDR_W-1:0] req_addr,
    input  wire                         req_write,
    input  wire [`HW_L2_APB_DATA_W-1:0] req_wdata,
    output wire                         part_hit,
    output wire                         counter_hit,
    output wire                         error,
    output wire                         pending_check,
    output wire                         busy_check,
    output wire                         apply_check,
    output wire                         sum_check
);

  localparam integer ADDR_W = `HW_L2_APB_ADDR_W;
  localparam integer WORD_LSB = 2;
  localparam integer PART_W = `HW_L2_PART_W;
  localparam integer MON_W = `HW_L2_CTRL_MON_W;
  localparam integer ROW_W = `HW_L2_CTRL_ROW_W;
  localparam [31:0] EPOCH_MIN = 32'd256;
  localparam integer RESERVE_LIMIT = REQ_ENTRIES - 3;
  localparam [6:0] PARTS = NUM_PARTITIONS[6:0];
  localparam [6:0] WAYS = NUM_WAYS[6:0];
  localparam [16:0] SETS = SETS_PER_BANK[16:0];
  localparam [2:0] BANKS = NUM_BANKS[2:0];
  localparam [7:0] MSHRS = MSHRS_PER_BANK[7:0];
  localparam [7:0] ENTRIES = REQ_ENTRIES[7:0];
  localparam [7:0] RESERVE_MAX = RESERVE_LIMIT[7:0];
  localparam [6:0] HITS_END = {1'b0, `HW_L2_CTRL_MON_HITS} + WAYS;
  localparam [6:0] SNAPS_END = {1'b0, `HW_L2_CTRL_MON_HITS_SNAP} + WAYS;
  localparam [8:0] FULL_SHARE = 9'd256;

  // ===========================================================================
  // Blocks and table indices
  // ===========================================================================
  wire unaligned = |req_addr[WORD_LSB-1:0];
  wire [ADDR_W-1:0] word_addr = {req_addr[ADDR_W-1:WORD_LSB], {WORD_LSB{1'b0}}};

  wire in_global = (req_addr[ADDR_W-1:9] == 7'd0);
  wire in_result = (req_addr[ADDR_W-1:8] == `HW_L2_CTRL_RESULT_TAG);
  wire in_part = (req_addr[ADDR_W-1:11] == `HW_L2_CTRL_PART_TAG);
  wire in_counter = (req_addr[ADDR_W-1:10] == `HW_L2_CTRL_COUNTER_TAG);
  wire in_monitor = (req_addr[ADDR_W-1:10] == `HW_L2_CTRL_MONITOR_TAG);

  wire [PART_W-1:0] result_row = req_addr[7:2];
  wire [PART_W-1:0] part_row = req_addr[10:5];
  wire [ROW_W-1:0] part_word = req_addr[4:2];
  wire [PART_W-1:0] counter_row = req_addr[9:4];
  wire [MON_W-1:0] monitor_word = req_addr[7:2];

  wire result_mapped = in_result && ({1'b0, result_row} < PARTS);
  wire counter_mapped = in_counter && ({1'b0, counter_row} < PARTS);
  wire               part_mapped = in_part && ({1'b0, part_row} < PARTS) &&
      (part_word != `HW_L2_CTRL_ROW_UNMAPPED);

  // Hit counters sit at positions k below NUM_WAYS of each group row
  wire monitor_hits = (monitor_word >= `HW_L2_CTRL_MON_HITS) && ({1'b0, monitor_word} < HITS_END);
  wire               monitor_snaps = (monitor_word >= `HW_L2_CTRL_MON_HITS_SNAP) &&
      ({1'b0, monitor_word} < SNAPS_END);
  wire monitor_ctrl = in_monitor && (monitor_word == `HW_L2_CTRL_MON_CTRL);
  wire               monitor_mapped = in_monitor &&
      ((monitor_word == `HW_L2_CTRL_MON_CTRL) || (monitor_word == `HW_L2_CTRL_MON_ACCESSES) ||
       (monitor_word == `HW_L2_CTRL_MON_ACC_SNAP) || monitor_hits || monitor_snaps);

  // ===========================================================================
  // Global registers: mapped and read-only words
  // ===========================================================================
  reg global_mapped;
  reg global_read_only;

  always @* begin
    global_mapped    = 1'b1;
    global_read_only = 1'b0;
    case (word_addr)
      `HW_L2_CTRL_ID,
      `HW_L2_CTRL_VERSION,
      `HW_L2_CTRL_PARAM_CACHE,
      `HW_L2_CTRL_PARAM_MISS,
      `HW_L2_CTRL_PARAM_PORT,
      `HW_L2_CTRL_PARAM_EPOCH,
      `HW_L2_CTRL_MAINT_STATUS,
      `HW_L2_CTRL_ECC_ERR_ADDR_L,
      `HW_L2_CTRL_ECC_ERR_ADDR_H,
      `HW_L2_CTRL_ECC_ERR_LOC,
      `HW_L2_CTRL_ECC_ERR_COUNT,
      `HW_L2_CTRL_ECC_CORR_COUNT,
      `HW_L2_CTRL_MEM_WERR_ADDR_L,
      `HW_L2_CTRL_MEM_WERR_ADDR_H,
      `HW_L2_CTRL_MEM_WERR_RESP,
      `HW_L2_CTRL_MEM_WERR_COUNT,
      `HW_L2_CTRL_EPOCH_COUNT,
      `HW_L2_CTRL_ALLOC_STATUS:
      global_read_only = 1'b1;
      `HW_L2_CTRL_STATUS,
      `HW_L2_CTRL_IRQ_ENABLE,
      `HW_L2_CTRL_MAINT_CTRL,
      `HW_L2_CTRL_MAINT_SET,
      `HW_L2_CTRL_MAINT_WAY,
      `HW_L2_CTRL_MAINT_BASE_L,
      `HW_L2_CTRL_MAINT_BASE_H,
      `HW_L2_CTRL_MAINT_LIMIT_L,
      `HW_L2_CTRL_MAINT_LIMIT_H,
      `HW_L2_CTRL_MAINT_PART,
      `HW_L2_CTRL_REQ_RESERVE,
      `HW_L2_CTRL_REG_BURST,
      `HW_L2_CTRL_EPOCH_LENGTH,
      `HW_L2_CTRL_ALLOC_CTRL,
      `HW_L2_CTRL_ALLOC_APPLY,
      `HW_L2_CTRL_MASK_COMMIT:
      global_read_only = 1'b0;
      default: global_mapped = 1'b0;
    endcase
  end

  // ===========================================================================
  // Field ranges of the global registers
  // ===========================================================================
  wire [1:0] maint_op = req_wdata[1:0];
  wire [1:0] maint_scope = req_wdata[5:4];
  wire maint_start = req_wdata[31];
  wire [15:0] maint_set = req_wdata[15:0];
  wire [1:0] maint_bank = req_wdata[17:16];
  wire [3:0] maint_way = req_wdata[3:0];
  wire [5:0] maint_part = req_wdata[5:0];
  wire [7:0] reserve_entries = req_wdata[7:0];
  wire [7:0] burst_lines = req_wdata[7:0];
  wire apply = req_wdata[0];
  wire maint_block = (word_addr >= `HW_L2_CTRL_MAINT_CTRL) && (word_addr <= `HW_L2_CTRL_MAINT_PART);

  reg global_field_error;

  always @* begin
    global_field_error = 1'b0;
    case (word_addr)
      `HW_L2_CTRL_MAINT_CTRL:
      global_field_error = (maint_start && (maint_op == 2'd0)) ||
          (maint_scope == `HW_L2_SCOPE_SWEEP);
      `HW_L2_CTRL_MAINT_SET:
      global_field_error = ({1'b0, maint_set} >= SETS) || ({1'b0, maint_bank} >= BANKS);
      `HW_L2_CTRL_MAINT_WAY: global_field_error = ({3'd0, maint_way} >= WAYS);
      `HW_L2_CTRL_MAINT_PART: global_field_error = ({1'b0, maint_part} >= PARTS);
      `HW_L2_CTRL_REQ_RESERVE: global_field_error = (reserve_entries > RESERVE_MAX);
      `HW_L2_CTRL_REG_BURST: global_field_error = (burst_lines == 8'd0);
      `HW_L2_CTRL_EPOCH_LENGTH: global_field_error = (req_wdata < EPOCH_MIN);
      default: global_field_error = 1'b0;
    endcase
  end

  // ===========================================================================
  // Field ranges of a partition row
  // ===========================================================================
  wire [7:0] weight = {4'd0, req_wdata[11:8]};
  wire [7:0] mshr_min = req_wdata[7:0];
  wire [7:0] mshr_max = req_wdata[15:8];
  wire [7:0] req_limit = req_wdata[7:0];
  wire [8:0] bw_min = req_wdata[8:0];
  wire [8:0] bw_max = req_wdata[24:16];
  wire [4:0] alloc_floor = req_wdata[4:0];
  wire [4:0] alloc_ceiling = req_wdata[12:8];

  reg        part_field_error;

  always @* begin
    part_field_error = 1'b0;
    case (part_word)
      `HW_L2_CTRL_ROW_CTRL: part_field_error = (weight == 8'd0);
      `HW_L2_CTRL_ROW_MSHR:
      part_field_error = (mshr_max == 8'd0) || (mshr_max > MSHRS) || (mshr_min > mshr_max);
      `HW_L2_CTRL_ROW_REQ_LIMIT: part_field_error = (req_limit < 8'd3) || (req_limit > ENTRIES);
      `HW_L2_CTRL_ROW_BW:
      part_field_error = (bw_max == 9'd0) || (bw_max > FULL_SHARE) || (bw_min > bw_max);
      `HW_L2_CTRL_ROW_ALLOC:
      part_field_error = (alloc_ceiling == 5'd0) || ({2'd0, alloc_ceiling} > WAYS) ||
          (alloc_floor > alloc_ceiling);
      default: part_field_error = 1'b0;
    endcase
  end

  wire [PART_W-1:0] monitor_part = req_wdata[13:8];
  wire monitor_field_error = ({1'b0, monitor_part} >= PARTS);

  // ===========================================================================
  // Response
  // ===========================================================================
  wire mapped = (in_global && global_mapped) || result_mapped || part_mapped ||
      counter_mapped || monitor_mapped;

  // Results, counters and every monitor word but MON_CTRL are read-only
  wire read_only = (in_global && global_read_only) || in_result || in_counter ||
      (in_monitor && !monitor_ctrl) || (in_part && (part_word == `HW_L2_CTRL_ROW_MASK));

  wire field_error = (in_global && global_field_error) || (in_part && part_field_error) ||
      (monitor_ctrl && monitor_field_error);

  // Rules on state that can change between the setup and access phases are
  // checked in the access phase: a pending commit refuses PART_SHADOW,
  // MASK_COMMIT and ALLOC_APPLY writes, BUSY refuses maintenance writes, an
  // apply needs a result, and the minima sum is formed from the held row.
  assign pending_check = req_write && ((in_global && ((word_addr == `HW_L2_CTRL_MASK_COMMIT) ||
      ((word_addr == `HW_L2_CTRL_ALLOC_APPLY) && apply))) ||
      (in_part && (part_word == `HW_L2_CTRL_ROW_SHADOW)));
  assign busy_check = req_write && in_global && maint_block;
  assign apply_check = req_write && in_global && (word_addr == `HW_L2_CTRL_ALLOC_APPLY) && apply;
  assign sum_check = req_write && part_mapped && (part_word == `HW_L2_CTRL_ROW_MSHR);
  assign part_hit = part_mapped;
  assign counter_hit = counter_mapped || (monitor_mapped && !monitor_ctrl);
  assign error = unaligned || !mapped || (req_write && (read_only || field_error));

endmodule
