// =============================================================================
// hw_l2_bank_resp.v : bank response queue, answers and response register
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_bank_resp #(
    parameter integer REQ_ENTRIES = 128,
    parameter integer ENTRY_W     = $clog2(REQ_ENTRIES),
    parameter integer RSP_SLOTS   = 7,
    parameter integer DATA_W      = `HW_L2_S_DATA_W
) (
    input  wire               clk,
    input  wire               rst_n,
    // Slot accounting
    input  wire               take,
    input  wire               release_none,
    output wire               slot_free,
    // Pipeline response, SECDED stage
    input  wire               pipe_valid,
    input  wire [ENTRY_W-1:0] pipe_entry,
    input  wire [        1:0] pipe_resp,
    input  wire [ DATA_W-1:0] pipe_data,
    input  wire               pipe_latency,
    // Answers from the miss unit
    input  wire               s_answer_valid,
    output wire               s_answer_ready,
    input  wire [ENTRY_W-1:0] s_answer_entry,
    input  wire [        1:0] s_answer_resp,
    input  wire [ DATA_W-1:0] s_answer_data,
    input  wire               s_answer_latency,
    // Response port
    output wire               m_rsp_valid,
    input  wire               m_rsp_ready,
    output wire [ENTRY_W-1:0] m_rsp_entry,
    output wire [        1:0] m_rsp_resp,
    output wire [ DATA_W-1:0] m_rsp_data
);

  localparam integer ITEM_W = 1 + 2 + ENTRY_W + DATA_W;
  localparam integer SLOT_COUNT_W = $clog2(RSP_SLOTS + 1);
  localparam integer QUEUE_COUNT_W = $clog2(RSP_SLOTS + 1);
  localparam integer ANSWER_DEPTH = 2;
  localparam integer ANSWER_COUNT_W = $clog2(ANSWER_DEPTH + 1);
  localparam [SLOT_COUNT_W-1:0] SLOT_LIMIT = RSP_SLOTS[SLOT_COUNT_W-1:0];

  // ===========================================================================
  // Queue of pipeline responses
  // ===========================================================================
  // Every taken op of admission holds a slot from its take until its response
  // leaves the register, so the queue never refuses a push.
  wire                     queue_valid;
  wire [       ITEM_W-1:0] queue_item;
  wire                     queue_push;
  wire                     queue_pop;
  wire                     queue_ready;
  wire [QUEUE_COUNT_W-1:0] queue_count;

  // Kept in the bank rather than a generic FIFO because the depth is not a
  // power of two: the read select compares every index, so no read can fall
  // past the last entry.
  localparam integer QUEUE_PTR_W = $clog2(RSP_SLOTS);
  localparam [QUEUE_PTR_W-1:0] QUEUE_LAST = RSP_SLOTS[QUEUE_PTR_W-1:0] - 1'b1;
  localparam [QUEUE_COUNT_W-1:0] QUEUE_FULL = RSP_SLOTS[QUEUE_COUNT_W-1:0];

  reg     [       ITEM_W-1:0] queue_entry     [0:RSP_SLOTS-1];
  reg     [  QUEUE_PTR_W-1:0] queue_wr_reg;
  reg     [  QUEUE_PTR_W-1:0] queue_rd_reg;
  reg     [QUEUE_COUNT_W-1:0] queue_count_reg;
  reg     [       ITEM_W-1:0] queue_head;
  integer                     queue_index;

  always @* begin
    queue_head = queue_entry[0];
    for (queue_index = 1; queue_index < RSP_SLOTS; queue_index = queue_index + 1) begin
      if (queue_rd_reg == queue_index[QUEUE_PTR_W-1:0]) begin
        queue_head = queue_entry[queue_index];
      end
    end
  end

  assign queue_valid = (queue_count_reg != {QUEUE_COUNT_W{1'b0}});
  assign queue_ready = (queue_count_reg != QUEUE_FULL);
  assign queue_item  = queue_head;
  assign queue_count = queue_count_reg;

  wire queue_write = queue_push && queue_ready;
  wire queue_read = queue_pop && queue_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_reg    <= {QUEUE_PTR_W{1'b0}};
      queue_rd_reg    <= {QUEUE_PTR_W{1'b0}};
      queue_count_reg <= {QUEUE_COUNT_W{1'b0}};
    end else begin
      if (queue_write) begin
        queue_wr_reg <= (queue_wr_reg == QUEUE_LAST) ? {QUEUE_PTR_W{1'b0}} : queue_wr_reg + 1'b1;
      end
      if (queue_read) begin
        queue_rd_reg <= (queue_rd_reg == QUEUE_LAST) ? {QUEUE_PTR_W{1'b0}} : queue_rd_reg + 1'b1;
      end
      if (queue_write && !queue_read) begin
        queue_count_reg <= queue_count_reg + 1'b1;
      end else if (queue_read && !queue_write) begin
        queue_count_reg <= queue_count_reg - 1'b1;
      end
    end
  end

  // Entries are flops and are not reset
  always @(posedge clk) begin
    if (queue_write) begin
      queue_entry[queue_wr_reg] <= {pipe_latency, pipe_resp, pipe_entry, pipe_data};
    end
  end

  // ===========================================================================
  // Answer buffer
  // ===========================================================================
  // Two entries with a registered ready keep the miss unit's answers off the
  // combinational path from ingress's response select.
  wire                      answer_valid;
  wire [        ITEM_W-1:0] answer_item;
  wire                      answer_pop;
  wire [ANSWER_COUNT_W-1:0] answer_count;

  hw_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(ANSWER_DEPTH)
  ) u_answers (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_answer_valid),
      .s_ready(s_answer_ready),
      .s_data ({s_answer_latency, s_answer_resp, s_answer_entry, s_answer_data}),
      .m_valid(answer_valid),
      .m_ready(answer_pop),
      .m_data (answer_item),
      .count  (answer_count)
  );

  // ===========================================================================
  // Response register
  // ===========================================================================
  reg rsp_valid_reg;
  reg rsp_own_reg;
  reg [ITEM_W-1:0] rsp_item_reg;
  reg answer_turn_reg;

  wire register_free = !rsp_valid_reg || m_rsp_ready;

  // Own source: the queue head, or the fresh response when the queue is empty
  wire own_valid = queue_valid || pipe_valid;
  wire [ITEM_W-1:0] own_item = queue_valid ? queue_item :
      {pipe_latency, pipe_resp, pipe_entry, pipe_data};
  wire own_latency = own_item[ITEM_W-1];
  wire answer_latency = answer_item[ITEM_W-1];

  // Latency class first, then alternate
  reg pick_answer;

  always @* begin
    pick_answer = 1'b0;
    if (answer_valid && !own_valid) begin
      pick_answer = 1'b1;
    end else if (answer_valid && own_valid) begin
      if (answer_latency != own_latency) begin
        pick_answer = answer_latency;
      end else begin
        pick_answer = answer_turn_reg;
      end
    end
  end

  wire load_own = register_free && own_valid && !pick_answer;
  wire load_answer = register_free && answer_valid && pick_answer;

  assign answer_pop = load_answer;
  assign queue_pop  = load_own && queue_valid;
  assign queue_push = pipe_valid && !(load_own && !queue_valid);

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg   <= 1'b0;
      rsp_own_reg     <= 1'b0;
      answer_turn_reg <= 1'b0;
    end else begin
      if (register_free) begin
        rsp_valid_reg <= load_own || load_answer;
        rsp_own_reg   <= load_own;
      end
      if (load_own && answer_valid && (answer_latency == own_latency)) begin
        answer_turn_reg <= 1'b1;
      end else if (load_answer && own_valid && (answer_latency == own_latency)) begin
        answer_turn_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load_own) begin
      rsp_item_reg <= own_item;
    end else if (load_answer) begin
      rsp_item_reg <= answer_item;
    end
  end

  assign m_rsp_valid = rsp_valid_reg;
  assign m_rsp_resp  = rsp_item_reg[ITEM_W-2-:2];
  assign m_rsp_entry = rsp_item_reg[DATA_W+:ENTRY_W];
  assign m_rsp_data  = rsp_item_reg[DATA_W-1:0];

  // ===========================================================================
  // Slot accounting
  // ===========================================================================
  reg  [SLOT_COUNT_W-1:0] slots_used_reg;
  wire                    release_sent = rsp_valid_reg && m_rsp_ready && rsp_own_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slots_used_reg <= {SLOT_COUNT_W{1'b0}};
    end else begin
      slots_used_reg <= slots_used_reg + {{(SLOT_COUNT_W - 1) {1'b0}}, take} -
          {{(SLOT_COUNT_W - 1) {1'b0}}, release_none} - {{(SLOT_COUNT_W - 1) {1'b0}}, release_sent};
    end
  end

  assign slot_free = (slots_used_reg != SLOT_LIMIT);

  wire unused_counts = ^{queue_count, answer_count, queue_ready, rsp_item_reg[ITEM_W-1]};

endmodule
