// =============================================================================
// hw_l2_ctrl_maint.v : maintenance registers, operations and sweeper
// =============================================================================

`include "hw_l2_defs.vh"
`include "hw_l2_ctrl_map.vh"

module hw_l2_ctrl_maint #(
    parameter integer NUM_BANKS     = 4,
    parameter integer NUM_WAYS      = 16,
    parameter integer SETS_PER_BANK = 1024,
    parameter integer ADDR_WIDTH    = 40,
    parameter integer LINE_W        = ADDR_WIDTH - `HW_L2_OFFSET_W,
    parameter integer BANK_W        = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1,
    parameter integer SET_W         = $clog2(SETS_PER_BANK),
    parameter integer WAY_W         = $clog2(NUM_WAYS),
    parameter integer PART_W        = `HW_L2_PART_W
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // Register access
    input  wire                         wr_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Byte lanes: alignment is checked by the decode
    input  wire [`HW_L2_APB_ADDR_W-1:0] wr_addr,
    input  wire [`HW_L2_APB_ADDR_W-1:0] req_addr,
    // Reserved bits of the operand registers
    input  wire [`HW_L2_APB_DATA_W-1:0] req_wdata,
    // verilator lint_on UNUSEDSIGNAL
    output reg  [`HW_L2_APB_DATA_W-1:0] rd_data,
    // Status
    input  wire                         init_done,
    input  wire                         sweep_ask,
    output wire                         maint_busy,
    output wire                         maint_done_event,
    // Walker bus
    output wire [        NUM_BANKS-1:0] m_walk_valid,
    input  wire [        NUM_BANKS-1:0] m_walk_ready,
    output wire [  NUM_BANKS*SET_W-1:0] m_walk_set,
    output wire [`HW_L2_MAINT_OP_W-1:0] m_walk_op,
    output wire [   `HW_L2_SCOPE_W-1:0] m_walk_rule,
    output wire [            WAY_W-1:0] m_walk_way,
    output wire [           LINE_W-1:0] m_walk_base,
    output wire [           LINE_W-1:0] m_walk_limit,
    output wire [           PART_W-1:0] m_walk_partition,
    input  wire [        NUM_BANKS-1:0] m_walk_done_valid,
    input  wire [        NUM_BANKS-1:0] m_walk_done_again,
    // Completion marks
    output wire                         m_mark_valid,
    output wire                         m_mark_clean,
    input  wire [        NUM_BANKS-1:0] m_mark_busy
);

  localparam integer ADDR_W = `HW_L2_APB_ADDR_W;
  localparam integer DATA_W = `HW_L2_APB_DATA_W;
  localparam integer OP_W = `HW_L2_MAINT_OP_W;
  localparam integer SCOPE_W = `HW_L2_SCOPE_W;
  localparam integer LOW_W = 32 - `HW_L2_OFFSET_W;
  localparam integer HIGH_W = LINE_W - LOW_W;
  localparam integer START_BIT = 31;

  // Job states
  localparam [2:0] JOB_IDLE = 3'd0;
  localparam [2:0] JOB_WALK = 3'd1;
  localparam [2:0] JOB_MARK = 3'd2;
  localparam [2:0] JOB_SETTLE = 3'd3;
  localparam [2:0] JOB_DRAIN = 3'd4;

  // ===========================================================================
  // Operand registers
  // ===========================================================================
  wire [ADDR_W-1:0] word_addr = {req_addr[ADDR_W-1:2], 2'b00};
  wire [ADDR_W-1:0] write_word = {wr_addr[ADDR_W-1:2], 2'b00};
  wire write_ctrl = wr_valid && (write_word == `HW_L2_CTRL_MAINT_CTRL);
  wire write_set = wr_valid && (write_word == `HW_L2_CTRL_MAINT_SET);
  wire write_way = wr_valid && (write_word == `HW_L2_CTRL_MAINT_WAY);
  wire write_base_low = wr_valid && (write_word == `HW_L2_CTRL_MAINT_BASE_L);
  wire write_base_high = wr_valid && (write_word == `HW_L2_CTRL_MAINT_BASE_H);
  wire write_limit_low = wr_valid && (write_word == `HW_L2_CTRL_MAINT_LIMIT_L);
  wire write_limit_high = wr_valid && (write_word == `HW_L2_CTRL_MAINT_LIMIT_H);
  wire write_part = wr_valid && (write_word == `HW_L2_CTRL_MAINT_PART);
  wire start_write = write_ctrl && req_wdata[START_BIT];

  reg [   OP_W-1:0] op_reg;
  reg [SCOPE_W-1:0] scope_reg;
  reg [ BANK_W-1:0] bank_reg;
  reg [  SET_W-1:0] set_reg;
  reg [  WAY_W-1:0] way_reg;
  reg [ LINE_W-1:0] base_reg;
  reg [ LINE_W-1:0] limit_reg;
  reg [ PART_W-1:0] part_reg;

  // Operand writes are refused while BUSY, so the registers hold the
  // operation's operands until it completes
  always @(posedge clk) begin
    if (!rst_n) begin
      op_reg    <= {OP_W{1'b0}};
      scope_reg <= {SCOPE_W{1'b0}};
      bank_reg  <= {BANK_W{1'b0}};
      set_reg   <= {SET_W{1'b0}};
      way_reg   <= {WAY_W{1'b0}};
      base_reg  <= {LINE_W{1'b0}};
      limit_reg <= {LINE_W{1'b0}};
      part_reg  <= {PART_W{1'b0}};
    end else begin
      if (write_ctrl) begin
        op_reg    <= req_wdata[OP_W-1:0];
        scope_reg <= req_wdata[4+:SCOPE_W];
      end
      if (write_set) begin
        set_reg  <= req_wdata[SET_W-1:0];
        bank_reg <= req_wdata[16+:BANK_W];
      end
      if (write_way) begin
        way_reg <= req_wdata[WAY_W-1:0];
      end
      if (write_base_low) begin
        base_reg[LOW_W-1:0] <= req_wdata[DATA_W-1:`HW_L2_OFFSET_W];
      end
      if (write_base_high) begin
        base_reg[LINE_W-1:LOW_W] <= req_wdata[HIGH_W-1:0];
      end
      if (write_limit_low) begin
        limit_reg[LOW_W-1:0] <= req_wdata[DATA_W-1:`HW_L2_OFFSET_W];
      end
      if (write_limit_high) begin
        limit_reg[LINE_W-1:LOW_W] <= req_wdata[HIGH_W-1:0];
      end
      if (write_part) begin
        part_reg <= req_wdata[PART_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Requests: software operation and sweep passes
  // ===========================================================================
  reg  [2:0] job_reg;
  reg        job_sweep_reg;
  reg        maint_pending_reg;
  reg        sweep_wanted_reg;
  reg        walk_start_reg;

  wire       idle = (job_reg == JOB_IDLE);
  wire       walk_finished;
  wire       marks_clear = ~|m_mark_busy;
  wire       job_done = (job_reg == JOB_DRAIN) && marks_clear;

  // A waiting operation goes before a waiting pass, so an operation started
  // during a pass waits for that pass alone
  wire       start_maint = idle && init_done && maint_pending_reg;
  wire       start_sweep = idle && init_done && !maint_pending_reg && sweep_wanted_reg;
  wire       start_job = start_maint || start_sweep;

  always @(posedge clk) begin
    if (!rst_n) begin
      maint_pending_reg <= 1'b0;
      sweep_wanted_reg  <= 1'b0;
    end else begin
      if (start_write) begin
        maint_pending_reg <= 1'b1;
      end else if (job_done && !job_sweep_reg) begin
        maint_pending_reg <= 1'b0;
      end
      sweep_wanted_reg <= sweep_ask || (sweep_wanted_reg && !start_sweep);
    end
  end

  // ===========================================================================
  // Job sequence: walk, mark, settle, drain
  // ===========================================================================
  reg [   OP_W-1:0] walk_op_reg;
  reg [SCOPE_W-1:0] walk_rule_reg;
  reg [  WAY_W-1:0] walk_way_reg;
  reg [ LINE_W-1:0] walk_base_reg;
  reg [ LINE_W-1:0] walk_limit_reg;
  reg [ PART_W-1:0] walk_part_reg;
  reg               mark_valid_reg;
  reg               mark_clean_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_reg        <= JOB_IDLE;
      job_sweep_reg  <= 1'b0;
      mark_valid_reg <= 1'b0;
      mark_clean_reg <= 1'b1;
      walk_op_reg    <= {OP_W{1'b0}};
      walk_rule_reg  <= {SCOPE_W{1'b0}};
      walk_way_reg   <= {WAY_W{1'b0}};
      walk_base_reg  <= {LINE_W{1'b0}};
      walk_limit_reg <= {LINE_W{1'b0}};
      walk_part_reg  <= {PART_W{1'b0}};
    end else begin
      mark_valid_reg <= 1'b0;
      case (job_reg)
        JOB_IDLE: begin
          if (start_job) begin
            job_reg        <= JOB_WALK;
            job_sweep_reg  <= start_sweep;
            mark_clean_reg <= start_sweep || (op_reg != `HW_L2_MAINT_INVAL);
            walk_op_reg    <= start_sweep ? `HW_L2_MAINT_CLEAN_INV : op_reg;
            walk_rule_reg  <= start_sweep ? `HW_L2_SCOPE_SWEEP : scope_reg;
            walk_way_reg   <= way_reg;
            walk_base_reg  <= base_reg;
            walk_limit_reg <= limit_reg;
            walk_part_reg  <= part_reg;
          end
        end
        JOB_WALK: begin
          if (walk_finished && !walk_start_reg) begin
            job_reg        <= JOB_MARK;
            mark_valid_reg <= 1'b1;
          end
        end
        JOB_MARK: job_reg <= JOB_SETTLE;
        JOB_SETTLE: job_reg <= JOB_DRAIN;
        JOB_DRAIN: begin
          if (marks_clear) begin
            job_reg <= JOB_IDLE;
          end
        end
        default: job_reg <= JOB_IDLE;
      endcase
    end
  end

  // The walk starts one cycle after the job is taken, with its operands
  // already in the walk registers. Every bank reads as finished in that
  // cycle, so the walk state ignores the flag until the banks are loaded.
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_start_reg <= 1'b0;
    end else begin
      walk_start_reg <= start_job;
    end
  end

  wire single = !job_sweep_reg && (walk_rule_reg == `HW_L2_SCOPE_SET_WAY);

  hw_l2_ctrl_walk #(
      .NUM_BANKS    (NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .BANK_W       (BANK_W),
      .SET_W        (SET_W)
  ) u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (walk_start_reg),
      .single           (single),
      .single_bank      (bank_reg),
      .single_set       (set_reg),
      .finished         (walk_finished),
      .m_walk_valid     (m_walk_valid),
      .m_walk_ready     (m_walk_ready),
      .m_walk_set       (m_walk_set),
      .m_walk_done_valid(m_walk_done_valid),
      .m_walk_done_again(m_walk_done_again)
  );

  assign m_walk_op        = walk_op_reg;
  assign m_walk_rule      = walk_rule_reg;
  assign m_walk_way       = walk_way_reg;
  assign m_walk_base      = walk_base_reg;
  assign m_walk_limit     = walk_limit_reg;
  assign m_walk_partition = walk_part_reg;
  assign m_mark_valid     = mark_valid_reg;
  assign m_mark_clean     = mark_clean_reg;
  assign maint_busy       = maint_pending_reg;
  assign maint_done_event = job_done && !job_sweep_reg;

  // ===========================================================================
  // Register read
  // ===========================================================================
  wire sweep_busy = sweep_wanted_reg || (!idle && job_sweep_reg);

  always @* begin
    rd_data = {DATA_W{1'b0}};
    case (word_addr)
      `HW_L2_CTRL_MAINT_CTRL: begin
        rd_data[OP_W-1:0]   = op_reg;
        rd_data[4+:SCOPE_W] = scope_reg;
      end
      `HW_L2_CTRL_MAINT_STATUS: begin
        rd_data[0] = maint_pending_reg;
        rd_data[1] = sweep_busy;
      end
      `HW_L2_CTRL_MAINT_SET: begin
        rd_data[SET_W-1:0]  = set_reg;
        rd_data[16+:BANK_W] = bank_reg;
      end
      `HW_L2_CTRL_MAINT_WAY: rd_data[WAY_W-1:0] = way_reg;
      `HW_L2_CTRL_MAINT_BASE_L: rd_data[DATA_W-1:`HW_L2_OFFSET_W] = base_reg[LOW_W-1:0];
      `HW_L2_CTRL_MAINT_BASE_H: rd_data[HIGH_W-1:0] = base_reg[LINE_W-1:LOW_W];
      `HW_L2_CTRL_MAINT_LIMIT_L: rd_data[DATA_W-1:`HW_L2_OFFSET_W] = limit_reg[LOW_W-1:0];
      `HW_L2_CTRL_MAINT_LIMIT_H: rd_data[HIGH_W-1:0] = limit_reg[LINE_W-1:LOW_W];
      `HW_L2_CTRL_MAINT_PART: rd_data[PART_W-1:0] = part_reg;
      default: ;
    endcase
  end

endmodule
