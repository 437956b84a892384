// =============================================================================
// hw_l2_ctrl_global.v : global registers, status and interrupt
// =============================================================================

`include "hw_l2_defs.vh"
`include "hw_l2_ctrl_map.vh"

module hw_l2_ctrl_global #(
    parameter integer        NUM_BANKS      = 4,
    parameter integer        NUM_WAYS       = 16,
    parameter integer        SETS_PER_BANK  = 1024,
    parameter integer        NUM_PARTITIONS = 64,
    parameter integer        SAMPLED_SETS   = 32,
    parameter integer        MSHRS_PER_BANK = 16,
    parameter integer        MSHR_TARGETS   = 4,
    parameter integer        WBB_ENTRIES    = 16,
    parameter integer        REQ_ENTRIES    = 128,
    parameter integer        ADDR_WIDTH     = 40,
    parameter         [31:0] EPOCH_CYCLES   = 32'd1048576,
    parameter integer        PART_W         = `HW_L2_PART_W
) (
    input  wire                                clk,
    input  wire                                rst_n,
    // Register access
    input  wire                                wr_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Byte lanes: alignment is checked by the decode
    input  wire [       `HW_L2_APB_ADDR_W-1:0] wr_addr,
    input  wire [       `HW_L2_APB_ADDR_W-1:0] req_addr,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [       `HW_L2_APB_DATA_W-1:0] req_wdata,
    output reg  [       `HW_L2_APB_DATA_W-1:0] rd_data,
    // Events
    input  wire                                maint_done_event,
    input  wire                                uncorr_event,
    input  wire                                s_epoch_valid,
    input  wire [               NUM_BANKS-1:0] s_bank_init_done,
    input  wire                                s_umon_init_done,
    // Mask commit
    input  wire                                commit_pending,
    output wire                                commit_start,
    // Settings and pulses
    output wire                                irq,
    output wire [                         7:0] cfg_req_reserve,
    output wire [                         7:0] cfg_burst,
    output wire [                        31:0] cfg_epoch_length,
    output wire                                cfg_alloc_enable,
    output wire                                cfg_alloc_mode,
    output wire [PART_W*`HW_L2_NUM_GROUPS-1:0] cfg_group_partition,
    output wire [       `HW_L2_NUM_GROUPS-1:0] cfg_group_enable,
    output wire                                cfg_init_done,
    output wire                                m_epoch_restart,
    output wire [       `HW_L2_NUM_GROUPS-1:0] m_group_clear
);

  localparam integer ADDR_W = `HW_L2_APB_ADDR_W;
  localparam integer DATA_W = `HW_L2_APB_DATA_W;
  localparam integer GROUPS = `HW_L2_NUM_GROUPS;
  localparam integer STATUS_MAINT_DONE = 0;
  localparam integer STATUS_UNCORR_ERR = 1;
  localparam integer STATUS_INIT_DONE = 8;
  localparam integer RESERVE_QUARTER = REQ_ENTRIES / 4;
  localparam integer RESERVE_RESET = (RESERVE_QUARTER < 8) ? RESERVE_QUARTER : 8;
  localparam [7:0] BURST_RESET = 8'd8;

  // Build parameters, constant
  localparam [7:0] P_BANKS = NUM_BANKS[7:0];
  localparam [7:0] P_WAYS = NUM_WAYS[7:0];
  localparam [7:0] P_PARTITIONS = NUM_PARTITIONS[7:0];
  localparam [7:0] P_SAMPLED = SAMPLED_SETS[7:0];
  localparam integer SET_BITS = $clog2(SETS_PER_BANK);
  localparam [7:0] P_SET_BITS = SET_BITS[7:0];
  localparam [7:0] P_MSHRS = MSHRS_PER_BANK[7:0];
  localparam [7:0] P_TARGETS = MSHR_TARGETS[7:0];
  localparam [7:0] P_WBB = WBB_ENTRIES[7:0];
  localparam [15:0] P_ENTRIES = REQ_ENTRIES[15:0];
  localparam [7:0] P_ADDR_WIDTH = ADDR_WIDTH[7:0];
  localparam [7:0] P_GROUPS = GROUPS[7:0];

  // ===========================================================================
  // Write decode
  // ===========================================================================
  wire [ADDR_W-1:0] write_word = {wr_addr[ADDR_W-1:2], 2'b00};
  wire write_status = wr_valid && (write_word == `HW_L2_CTRL_STATUS);
  wire write_irq_enable = wr_valid && (write_word == `HW_L2_CTRL_IRQ_ENABLE);
  wire write_reserve = wr_valid && (write_word == `HW_L2_CTRL_REQ_RESERVE);
  wire write_burst = wr_valid && (write_word == `HW_L2_CTRL_REG_BURST);
  wire write_epoch = wr_valid && (write_word == `HW_L2_CTRL_EPOCH_LENGTH);
  wire write_alloc = wr_valid && (write_word == `HW_L2_CTRL_ALLOC_CTRL);
  wire write_commit = wr_valid && (write_word == `HW_L2_CTRL_MASK_COMMIT);
  wire write_monitor = wr_valid && (wr_addr[ADDR_W-1:10] == `HW_L2_CTRL_MONITOR_TAG) &&
      (wr_addr[7:2] == `HW_L2_CTRL_MON_CTRL);
  wire [1:0] write_group_index = wr_addr[9:8];

  wire [ADDR_W-1:0] word_addr = {req_addr[ADDR_W-1:2], 2'b00};
  wire in_monitor = (req_addr[ADDR_W-1:10] == `HW_L2_CTRL_MONITOR_TAG);
  wire monitor_ctrl = in_monitor && (req_addr[7:2] == `HW_L2_CTRL_MON_CTRL);
  wire [1:0] monitor_group = req_addr[9:8];

  assign commit_start = write_commit && req_wdata[0];

  // ===========================================================================
  // Status and interrupt
  // ===========================================================================
  reg maint_done_reg;
  reg uncorr_reg;
  reg init_done_reg;
  reg [1:0] irq_enable_reg;
  reg irq_reg;

  // An event in the cycle of a write of 1 keeps the bit set
  wire clear_maint_done = write_status && req_wdata[STATUS_MAINT_DONE];
  wire clear_uncorr = write_status && req_wdata[STATUS_UNCORR_ERR];
  wire init_all_done = (&s_bank_init_done) && s_umon_init_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      maint_done_reg <= 1'b0;
      uncorr_reg     <= 1'b0;
      init_done_reg  <= 1'b0;
      irq_enable_reg <= 2'b00;
      irq_reg        <= 1'b0;
    end else begin
      maint_done_reg <= maint_done_event || (maint_done_reg && !clear_maint_done);
      uncorr_reg     <= uncorr_event || (uncorr_reg && !clear_uncorr);
      init_done_reg  <= init_done_reg || init_all_done;
      if (write_irq_enable) begin
        irq_enable_reg <= req_wdata[1:0];
      end
      irq_reg <= (maint_done_reg && irq_enable_reg[STATUS_MAINT_DONE]) ||
          (uncorr_reg && irq_enable_reg[STATUS_UNCORR_ERR]);
    end
  end

  assign irq           = irq_reg;
  assign cfg_init_done = init_done_reg;

  // ===========================================================================
  // Request reserve, regulator burst and allocator control
  // ===========================================================================
  reg [7:0] reserve_reg;
  reg [7:0] burst_reg;
  reg       alloc_enable_reg;
  reg       alloc_mode_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_reg      <= RESERVE_RESET[7:0];
      burst_reg        <= BURST_RESET;
      alloc_enable_reg <= 1'b0;
      alloc_mode_reg   <= 1'b0;
    end else begin
      if (write_reserve) begin
        reserve_reg <= req_wdata[7:0];
      end
      if (write_burst) begin
        burst_reg <= req_wdata[7:0];
      end
      if (write_alloc) begin
        alloc_enable_reg <= req_wdata[0];
        alloc_mode_reg   <= req_wdata[1];
      end
    end
  end

  assign cfg_req_reserve  = reserve_reg;
  assign cfg_burst        = burst_reg;
  assign cfg_alloc_enable = alloc_enable_reg;
  assign cfg_alloc_mode   = alloc_mode_reg;

  // ===========================================================================
  // Epoch length and count
  // ===========================================================================
  reg  [DATA_W-1:0] epoch_length_reg;
  reg               epoch_restart_reg;
  wire [DATA_W-1:0] epoch_count;
  reg               epoch_end_reg;

  // The epoch pulse arrives late from the allocator and is registered before
  // the 32-bit count, which therefore moves two cycles after the pulse
  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_length_reg  <= EPOCH_CYCLES;
      epoch_restart_reg <= 1'b0;
      epoch_end_reg     <= 1'b0;
    end else begin
      epoch_restart_reg <= write_epoch;
      epoch_end_reg     <= s_epoch_valid;
      if (write_epoch) begin
        epoch_length_reg <= req_wdata;
      end
    end
  end

  hw_l2_ctrl_counter #(
      .STEP_W(1)
  ) u_epoch_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .add_valid (epoch_end_reg),
      .add_amount(1'b1),
      .value     (epoch_count)
  );

  assign cfg_epoch_length = epoch_length_reg;
  assign m_epoch_restart  = epoch_restart_reg;

  // ===========================================================================
  // Monitor group binding
  // ===========================================================================
  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      reg  [PART_W-1:0] partition_reg;
      reg               enable_reg;
      reg               clear_reg;

      wire              write_group = write_monitor && (write_group_index == g);
      wire              new_enable = req_wdata[0];
      wire [PART_W-1:0] new_partition = req_wdata[8+:PART_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          partition_reg <= {PART_W{1'b0}};
          enable_reg    <= 1'b0;
          clear_reg     <= 1'b0;
        end else begin
          clear_reg <= write_group &&
              ((new_enable != enable_reg) || (new_partition != partition_reg));
          if (write_group) begin
            partition_reg <= new_partition;
            enable_reg    <= new_enable;
          end
        end
      end

      assign cfg_group_partition[g*PART_W+:PART_W] = partition_reg;
      assign cfg_group_enable[g]                   = enable_reg;
      assign m_group_clear[g]                      = clear_reg;
    end
  endgenerate

  // ===========================================================================
  // Register read
  // ===========================================================================
  // Maintenance, allocator status and result, counter and monitor counter
  // words read as their reset value of zero until those blocks are built.
  always @* begin
    rd_data = {DATA_W{1'b0}};
    if (monitor_ctrl) begin
      rd_data[0]         = cfg_group_enable[monitor_group];
      rd_data[8+:PART_W] = cfg_group_partition[monitor_group*PART_W+:PART_W];
    end
    case (word_addr)
      `HW_L2_CTRL_ID: rd_data = `HW_L2_CTRL_ID_VALUE;
      `HW_L2_CTRL_VERSION: rd_data = `HW_L2_CTRL_VERSION_VALUE;
      `HW_L2_CTRL_PARAM_CACHE: rd_data = {P_SAMPLED, P_PARTITIONS, P_WAYS, P_BANKS};
      `HW_L2_CTRL_PARAM_MISS: rd_data = {P_WBB, P_TARGETS, P_MSHRS, P_SET_BITS};
      `HW_L2_CTRL_PARAM_PORT: rd_data = {P_GROUPS, P_ADDR_WIDTH, P_ENTRIES};
      `HW_L2_CTRL_PARAM_EPOCH: rd_data = EPOCH_CYCLES;
      `HW_L2_CTRL_STATUS: begin
        rd_data[STATUS_MAINT_DONE] = maint_done_reg;
        rd_data[STATUS_UNCORR_ERR] = uncorr_reg;
        rd_data[STATUS_INIT_DONE]  = init_done_reg;
      end
      `HW_L2_CTRL_IRQ_ENABLE: rd_data[1:0] = irq_enable_reg;
      `HW_L2_CTRL_REQ_RESERVE: rd_data[7:0] = reserve_reg;
      `HW_L2_CTRL_REG_BURST: rd_data[7:0] = burst_reg;
      `HW_L2_CTRL_EPOCH_LENGTH: rd_data = epoch_length_reg;
      `HW_L2_CTRL_EPOCH_COUNT: rd_data = epoch_count;
      `HW_L2_CTRL_ALLOC_CTRL: rd_data[1:0] = {alloc_mode_reg, alloc_enable_reg};
      `HW_L2_CTRL_MASK_COMMIT: rd_data[1] = commit_pending;
      default: ;
    endcase
  end

endmodule
