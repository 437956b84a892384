// =============================================================================
// hw_l2_miss_lbuf.v : MSHR line buffers with byte-masked write targets
// =============================================================================
`include "hw_l2_defs.vh"

module hw_l2_miss_lbuf #(
    parameter integer MSHRS     = 16,
    parameter integer MSHR_BITS = $clog2(MSHRS)
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Bank events, cycle 7
    input  wire                       alloc_valid,
    input  wire [      MSHR_BITS-1:0] alloc_mshr,
    input  wire                       alloc_write,
    input  wire                       alloc_copy,
    input  wire [`HW_L2_S_DATA_W-1:0] alloc_wdata,
    input  wire [`HW_L2_S_STRB_W-1:0] alloc_wstrb,
    input  wire                       merge_valid,
    input  wire [      MSHR_BITS-1:0] merge_mshr,
    input  wire [`HW_L2_S_DATA_W-1:0] merge_wdata,
    input  wire [`HW_L2_S_STRB_W-1:0] merge_wstrb,
    // Victim copy, cycle 8
    input  wire [`HW_L2_S_DATA_W-1:0] copy_data,
    input  wire [`HW_L2_POISON_W-1:0] copy_poison,
    // Memory beats
    input  wire                       beat_valid,
    input  wire [      MSHR_BITS-1:0] beat_mshr,
    input  wire                       beat_high,
    input  wire [`HW_L2_M_DATA_W-1:0] beat_data,
    // WBB copy data, the cycle after its read
    input  wire                       wbb_copy_valid,
    input  wire [      MSHR_BITS-1:0] wbb_copy_mshr,
    input  wire [`HW_L2_S_DATA_W-1:0] wbb_copy_data,
    input  wire [`HW_L2_POISON_W-1:0] wbb_copy_poison,
    output wire                       wbb_copy_hold,
    // Line state
    output wire [          MSHRS-1:0] src_done,
    output wire [          MSHRS-1:0] busy,
    // Reads: line push (never waits), fill prefetch and answers
    input  wire                       line_read_valid,
    input  wire [      MSHR_BITS-1:0] line_read_mshr,
    input  wire                       fill_read_valid,
    input  wire [      MSHR_BITS-1:0] fill_read_mshr,
    output wire                       fill_read_ready,
    input  wire                       answer_read_valid,
    input  wire [      MSHR_BITS-1:0] answer_read_mshr,
    output wire                       answer_read_ready,
    output reg                        read_fill_reg,
    output wire [`HW_L2_S_DATA_W-1:0] read_data,
    output wire [`HW_L2_POISON_W-1:0] read_poison,
    // Strobes and poison of a line push, from flops
    input  wire [      MSHR_BITS-1:0] push_mshr,
    input  wire                       push_source_ok,
    output wire [`HW_L2_S_STRB_W-1:0] push_strb,
    output wire [`HW_L2_POISON_W-1:0] push_poison,
    output wire                       row_valid,
    output wire [      MSHR_BITS-1:0] row_mshr,
    output wire [`HW_L2_S_DATA_W-1:0] row_data,
    output wire                       row_clean,
    output wire                       queue_overflow
);

  localparam integer DATA_W = `HW_L2_S_DATA_W;
  localparam integer STRB_W = `HW_L2_S_STRB_W;
  localparam integer POISON_W = `HW_L2_POISON_W;
  localparam integer HALF_W = `HW_L2_M_DATA_W;
  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_BITS = 2;

  integer                i;

  // ===========================================================================
  // Per-MSHR state
  // ===========================================================================
  reg     [  STRB_W-1:0] wmask_reg     [0:MSHRS-1];
  reg     [   MSHRS-1:0] whole_reg;
  reg     [POISON_W-1:0] src_poison_reg[0:MSHRS-1];
  reg     [   MSHRS-1:0] src_done_reg;
  reg     [  HALF_W-1:0] low_half_reg  [0:MSHRS-1];

  assign src_done = src_done_reg;

  // Words whose eight bytes a target has written
  function [POISON_W-1:0] whole_words;
    input [STRB_W-1:0] strb;
    integer k;
    begin
      for (k = 0; k < POISON_W; k = k + 1) begin
        whole_words[k] = &strb[k*8+:8];
      end
    end
  endfunction

  // ===========================================================================
  // Bank event register, cycle 8
  // ===========================================================================
  reg                 event_valid_reg;
  reg                 event_copy_reg;
  reg [MSHR_BITS-1:0] event_mshr_reg;
  reg [   DATA_W-1:0] event_data_reg;
  reg [   STRB_W-1:0] event_strb_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_valid_reg <= 1'b0;
      event_copy_reg  <= 1'b0;
      event_mshr_reg  <= {MSHR_BITS{1'b0}};
    end else begin
      event_valid_reg <= (alloc_valid && (alloc_write || alloc_copy)) || merge_valid;
      event_copy_reg  <= alloc_valid && alloc_copy;
      event_mshr_reg  <= alloc_valid ? alloc_mshr : merge_mshr;
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      event_data_reg <= alloc_wdata;
      event_strb_reg <= alloc_write ? alloc_wstrb : {STRB_W{1'b0}};
    end else if (merge_valid) begin
      event_data_reg <= merge_wdata;
      event_strb_reg <= merge_wstrb;
    end
  end

  // A victim copy arrives one cycle after its allocation and is merged under
  // the allocating write's bytes into one full row
  wire [DATA_W-1:0] event_row;
  genvar g;
  generate
    for (g = 0; g < STRB_W; g = g + 1) begin : g_event_byte
      assign event_row[g*8+:8] = (event_copy_reg && !event_strb_reg[g]) ? copy_data[g*8+:8] :
          event_data_reg[g*8+:8];
    end
  endgenerate

  // ===========================================================================
  // Write queue
  // ===========================================================================
  reg  [  MSHR_BITS-1:0] queue_mshr_reg  [0:QUEUE_DEPTH-1];
  reg  [     DATA_W-1:0] queue_data_reg  [0:QUEUE_DEPTH-1];
  reg  [     STRB_W-1:0] queue_strb_reg  [0:QUEUE_DEPTH-1];
  reg  [QUEUE_DEPTH-1:0] queue_copy_reg;
  reg  [   POISON_W-1:0] queue_poison_reg[0:QUEUE_DEPTH-1];
  reg  [ QUEUE_BITS-1:0] queue_head_reg;
  reg  [ QUEUE_BITS-1:0] queue_tail_reg;
  reg  [   QUEUE_BITS:0] queue_count_reg;
  wire                   queue_push;
  wire                   queue_pop;

  assign queue_push = event_valid_reg;
  assign queue_overflow = queue_push && !queue_pop && (queue_count_reg == QUEUE_DEPTH[QUEUE_BITS:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_head_reg  <= {QUEUE_BITS{1'b0}};
      queue_tail_reg  <= {QUEUE_BITS{1'b0}};
      queue_count_reg <= {(QUEUE_BITS + 1) {1'b0}};
      queue_copy_reg  <= {QUEUE_DEPTH{1'b0}};
    end else begin
      if (queue_push) begin
        queue_tail_reg                 <= queue_tail_reg + 1'b1;
        queue_copy_reg[queue_tail_reg] <= event_copy_reg;
      end
      if (queue_pop) begin
        queue_head_reg <= queue_head_reg + 1'b1;
      end
      queue_count_reg <= queue_count_reg + {{QUEUE_BITS{1'b0}}, queue_push} -
          {{QUEUE_BITS{1'b0}}, queue_pop};
    end
  end

  always @(posedge clk) begin
    if (queue_push) begin
      queue_mshr_reg[queue_tail_reg]   <= event_mshr_reg;
      queue_data_reg[queue_tail_reg]   <= event_row;
      queue_strb_reg[queue_tail_reg]   <= event_strb_reg;
      queue_poison_reg[queue_tail_reg] <= copy_poison;
    end
  end

  // ===========================================================================
  // Read port
  // ===========================================================================
  wire                 queue_valid;
  wire                 read_queue;
  wire                 read_fill;
  wire                 read_answer;
  wire                 read_en;
  wire [MSHR_BITS-1:0] read_mshr;

  assign queue_valid = (queue_count_reg != {(QUEUE_BITS + 1) {1'b0}});
  assign read_queue = queue_valid && !line_read_valid;
  assign read_fill = fill_read_valid && !line_read_valid && !queue_valid;
  assign read_answer = answer_read_valid && !line_read_valid && !queue_valid && !fill_read_valid;
  assign queue_pop = read_queue;
  assign fill_read_ready = read_fill;
  assign answer_read_ready = read_answer;
  assign read_en = line_read_valid || read_queue || read_fill || read_answer;
  assign read_mshr         = line_read_valid ? line_read_mshr : read_queue ? queue_mshr_reg[queue_head_reg] :
      read_fill ? fill_read_mshr : answer_read_mshr;

  // ===========================================================================
  // Read-modify-write stage
  // ===========================================================================
  reg                 rmw_valid_reg;
  reg                 rmw_copy_reg;
  reg [MSHR_BITS-1:0] rmw_mshr_reg;
  reg [   DATA_W-1:0] rmw_data_reg;
  reg [   STRB_W-1:0] rmw_strb_reg;
  reg [ POISON_W-1:0] rmw_poison_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rmw_valid_reg <= 1'b0;
      rmw_copy_reg  <= 1'b0;
      read_fill_reg <= 1'b0;
    end else begin
      rmw_valid_reg <= read_queue;
      rmw_copy_reg  <= queue_copy_reg[queue_head_reg];
      read_fill_reg <= read_fill;
    end
  end

  always @(posedge clk) begin
    if (read_queue) begin
      rmw_mshr_reg   <= queue_mshr_reg[queue_head_reg];
      rmw_data_reg   <= queue_data_reg[queue_head_reg];
      rmw_strb_reg   <= queue_strb_reg[queue_head_reg];
      rmw_poison_reg <= queue_poison_reg[queue_head_reg];
    end
  end

  // ===========================================================================
  // Arrays
  // ===========================================================================
  // Write RAM: bytes of write targets, or a whole copied line
  // Source RAM: memory rows and WBB copies
  wire [   DATA_W-1:0] wram_rd_data;
  wire [   DATA_W-1:0] sram_rd_data;
  wire [   DATA_W-1:0] wram_wr_data;
  wire                 sram_wr_en;
  wire [MSHR_BITS-1:0] sram_wr_mshr;
  wire [   DATA_W-1:0] sram_wr_data;

  generate
    for (g = 0; g < STRB_W; g = g + 1) begin : g_rmw_byte
      assign wram_wr_data[g*8+:8] = (rmw_copy_reg || rmw_strb_reg[g]) ? rmw_data_reg[g*8+:8] :
          wram_rd_data[g*8+:8];
    end
  endgenerate

  hw_l2_miss_ram #(
      .WIDTH(DATA_W),
      .DEPTH(MSHRS)
  ) u_write_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (read_en),
      .rd_addr(read_mshr),
      .rd_data(wram_rd_data),
      .wr_en  (rmw_valid_reg),
      .wr_addr(rmw_mshr_reg),
      .wr_data(wram_wr_data)
  );

  // WBB copy holding register, written when no memory row takes the port
  reg                  hold_valid_reg;
  reg  [MSHR_BITS-1:0] hold_mshr_reg;
  reg  [   DATA_W-1:0] hold_data_reg;
  reg  [ POISON_W-1:0] hold_poison_reg;
  wire                 row_write;
  wire                 hold_write;

  assign row_write     = beat_valid && beat_high;
  assign hold_write    = hold_valid_reg && !row_write;
  assign wbb_copy_hold = hold_valid_reg;
  assign sram_wr_en    = row_write || hold_write;
  assign sram_wr_mshr  = row_write ? beat_mshr : hold_mshr_reg;
  assign sram_wr_data  = row_write ? {beat_data, low_half_reg[beat_mshr]} : hold_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      hold_mshr_reg  <= {MSHR_BITS{1'b0}};
    end else if (wbb_copy_valid) begin
      hold_valid_reg <= 1'b1;
      hold_mshr_reg  <= wbb_copy_mshr;
    end else if (hold_write) begin
      hold_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wbb_copy_valid) begin
      hold_data_reg   <= wbb_copy_data;
      hold_poison_reg <= wbb_copy_poison;
    end
  end

  hw_l2_miss_ram #(
      .WIDTH(DATA_W),
      .DEPTH(MSHRS)
  ) u_source_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (read_en),
      .rd_addr(read_mshr),
      .rd_data(sram_rd_data),
      .wr_en  (sram_wr_en),
      .wr_addr(sram_wr_mshr),
      .wr_data(sram_wr_data)
  );

  // ===========================================================================
  // Per-MSHR state update
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      whole_reg    <= {MSHRS{1'b0}};
      src_done_reg <= {MSHRS{1'b0}};
      for (i = 0; i < MSHRS; i = i + 1) begin
        wmask_reg[i]      <= {STRB_W{1'b0}};
        src_poison_reg[i] <= {POISON_W{1'b0}};
      end
    end else begin
      for (i = 0; i < MSHRS; i = i + 1) begin
        if (alloc_valid && (alloc_mshr == i[MSHR_BITS-1:0])) begin
          wmask_reg[i]      <= {STRB_W{1'b0}};
          whole_reg[i]      <= 1'b0;
          src_done_reg[i]   <= 1'b0;
          src_poison_reg[i] <= {POISON_W{1'b0}};
        end
        if (rmw_valid_reg && (rmw_mshr_reg == i[MSHR_BITS-1:0])) begin
          wmask_reg[i] <= wmask_reg[i] | rmw_strb_reg;
          if (rmw_copy_reg) begin
            whole_reg[i]      <= 1'b1;
            src_done_reg[i]   <= 1'b1;
            src_poison_reg[i] <= rmw_poison_reg;
          end
        end
        if (row_write && (beat_mshr == i[MSHR_BITS-1:0])) begin
          src_done_reg[i] <= 1'b1;
        end
        if (hold_write && (hold_mshr_reg == i[MSHR_BITS-1:0])) begin
          src_done_reg[i]   <= 1'b1;
          src_poison_reg[i] <= hold_poison_reg;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (beat_valid && !beat_high) begin
      low_half_reg[beat_mshr] <= beat_data;
    end
  end

  // ===========================================================================
  // Busy lines
  // ===========================================================================
  // Writes still to reach the write RAM, counted per MSHR so that the busy
  // flags come straight from flops
  reg [2:0] pending_reg[0:MSHRS-1];
  reg [MSHRS-1:0] busy_vec;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < MSHRS; i = i + 1) begin
        pending_reg[i] <= 3'd0;
      end
    end else begin
      for (i = 0; i < MSHRS; i = i + 1) begin
        pending_reg[i] <= pending_reg[i] +
            {2'd0, ((alloc_valid && (alloc_write || alloc_copy) && (alloc_mshr == i[MSHR_BITS-1:0])) ||
                    (merge_valid && (merge_mshr == i[MSHR_BITS-1:0])))} -
            {2'd0, (rmw_valid_reg && (rmw_mshr_reg == i[MSHR_BITS-1:0]))};
      end
    end
  end

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      busy_vec[i] = (pending_reg[i] != 3'd0);
    end
  end
  assign busy = busy_vec;

  // A memory row for a line without written bytes is the whole line
  assign row_valid = row_write;
  assign row_mshr = beat_mshr;
  assign row_data = sram_wr_data;
  assign row_clean = !busy_vec[beat_mshr] && !whole_reg[beat_mshr] &&
      (wmask_reg[beat_mshr] == {STRB_W{1'b0}});

  // ===========================================================================
  // Readout
  // ===========================================================================
  // The byte select and poison of a read are taken in its own cycle, with the
  // write that lands in that cycle, so the readout is one mux behind the RAMs
  wire [  STRB_W-1:0] issue_mask;
  wire                issue_whole;
  wire [POISON_W-1:0] issue_poison;
  reg  [  STRB_W-1:0] read_select_reg;
  reg  [POISON_W-1:0] read_poison_reg;
  wire                issue_meets_write;

  assign issue_meets_write = rmw_valid_reg && (rmw_mshr_reg == read_mshr);
  assign issue_mask = wmask_reg[read_mshr] | (issue_meets_write ? rmw_strb_reg : {STRB_W{1'b0}});
  assign issue_whole = whole_reg[read_mshr] || (issue_meets_write && rmw_copy_reg);
  assign issue_poison = (issue_meets_write && rmw_copy_reg) ? rmw_poison_reg :
      (hold_write && (hold_mshr_reg == read_mshr)) ? hold_poison_reg : src_poison_reg[read_mshr];

  always @(posedge clk) begin
    if (read_en) begin
      read_select_reg <= issue_whole ? {STRB_W{1'b1}} : issue_mask;
      read_poison_reg <= issue_poison & ~whole_words(issue_mask);
    end
  end

  generate
    for (g = 0; g < STRB_W; g = g + 1) begin : g_read_byte
      assign read_data[g*8+:8] = read_select_reg[g] ? wram_rd_data[g*8+:8] : sram_rd_data[g*8+:8];
    end
  endgenerate

  assign read_poison = read_poison_reg;

  assign push_strb   = (push_source_ok || whole_reg[push_mshr]) ? {STRB_W{1'b1}} : wmask_reg[push_mshr];
  assign push_poison = src_poison_reg[push_mshr] & ~whole_words(wmask_reg[push_mshr]);

endmodule
