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
    output wire               slot_spare,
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
  localparam integer SLOT_W = $clog2(RSP_SLOTS);
  localparam integer ANSWER_DEPTH = 2;
  localparam integer ANSWER_COUNT_W = $clog2(ANSWER_DEPTH + 1);
  localparam [SLOT_COUNT_W-1:0] SLOT_LIMIT = RSP_SLOTS[SLOT_COUNT_W-1:0];

  // ===========================================================================
  // Store of pipeline responses
  // ===========================================================================
  // Every taken op of admission holds a slot from its take until its response
  // leaves the register, so the store never refuses a push. A response stays
  // in its row until ingress takes it, which lets a latency-class response
  // replace a waiting response of the other class in the register.
  wire                              queue_push;
  wire                              queue_ready;

  reg     [             ITEM_W-1:0] store_item        [0:RSP_SLOTS-1];
  reg     [          RSP_SLOTS-1:0] store_valid_reg;
  reg     [          RSP_SLOTS-1:0] store_latency_reg;
  // older_reg[i*RSP_SLOTS+j]: row i was written before row j
  reg     [RSP_SLOTS*RSP_SLOTS-1:0] older_reg;

  reg                               rsp_valid_reg;
  reg                               rsp_own_reg;
  reg     [             SLOT_W-1:0] rsp_slot_reg;
  reg     [             ITEM_W-1:0] rsp_item_reg;

  // Free row for the fresh response
  reg     [             SLOT_W-1:0] free_slot;
  reg                               free_found;
  integer                           free_row;
  integer                           pick_row;
  integer                           pick_other;
  integer                           mux_row;
  integer                           row;
  integer                           write_row;
  integer                           write_other;

  always @* begin
    free_slot  = {SLOT_W{1'b0}};
    free_found = 1'b0;
    for (free_row = RSP_SLOTS - 1; free_row >= 0; free_row = free_row - 1) begin
      if (!store_valid_reg[free_row]) begin
        free_slot  = free_row[SLOT_W-1:0];
        free_found = 1'b1;
      end
    end
  end

  assign queue_ready = free_found;
  assign queue_push  = pipe_valid;

  // Oldest waiting row, latency class first
  reg [RSP_SLOTS-1:0] waiting;
  reg [RSP_SLOTS-1:0] waiting_latency;
  reg [RSP_SLOTS-1:0] pick_any;
  reg [RSP_SLOTS-1:0] pick_latency;

  always @* begin
    for (pick_row = 0; pick_row < RSP_SLOTS; pick_row = pick_row + 1) begin
      waiting[pick_row] = store_valid_reg[pick_row] &&
          !(rsp_valid_reg && rsp_own_reg && (rsp_slot_reg == pick_row[SLOT_W-1:0]));
      waiting_latency[pick_row] = waiting[pick_row] && store_latency_reg[pick_row];
    end
    for (pick_row = 0; pick_row < RSP_SLOTS; pick_row = pick_row + 1) begin
      pick_any[pick_row]     = waiting[pick_row];
      pick_latency[pick_row] = waiting_latency[pick_row];
      for (pick_other = 0; pick_other < RSP_SLOTS; pick_other = pick_other + 1) begin
        if ((pick_other != pick_row) && older_reg[pick_other*RSP_SLOTS+pick_row]) begin
          if (waiting[pick_other]) pick_any[pick_row] = 1'b0;
          if (waiting_latency[pick_other]) pick_latency[pick_row] = 1'b0;
        end
      end
    end
  end

  wire                 stored_valid = |waiting;
  wire                 stored_latency = |waiting_latency;
  wire [RSP_SLOTS-1:0] stored_pick = stored_latency ? pick_latency : pick_any;

  reg  [   ITEM_W-1:0] stored_item;
  reg  [   SLOT_W-1:0] stored_slot;

  always @* begin
    stored_item = {ITEM_W{1'b0}};
    stored_slot = {SLOT_W{1'b0}};
    for (mux_row = 0; mux_row < RSP_SLOTS; mux_row = mux_row + 1) begin
      if (stored_pick[mux_row]) begin
        stored_item = stored_item | store_item[mux_row];
        stored_slot = stored_slot | mux_row[SLOT_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Answer buffer
  // ===========================================================================
  // Two entries with a registered ready keep the miss unit's answers off the
  // combinational path from ingress's response select. The head leaves only
  // when ingress takes it, so it can be replaced in the register like a
  // stored response.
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
  reg answer_turn_reg;

  wire register_free = !rsp_valid_reg || m_rsp_ready;
  wire register_latency = rsp_item_reg[ITEM_W-1];

  // Own source: the best stored response, or the fresh one when it comes first
  wire pipe_first = pipe_valid && (!stored_valid || (pipe_latency && !stored_latency));
  wire own_valid = stored_valid || pipe_valid;
  wire [ITEM_W-1:0] pipe_item = {pipe_latency, pipe_resp, pipe_entry, pipe_data};
  wire [ITEM_W-1:0] own_item = pipe_first ? pipe_item : stored_item;
  wire [SLOT_W-1:0] own_slot = pipe_first ? free_slot : stored_slot;
  wire own_latency = own_item[ITEM_W-1];
  wire answer_latency = answer_item[ITEM_W-1];

  // The answer head is a candidate unless it is already in the register
  wire answer_ready = answer_valid && !(rsp_valid_reg && !rsp_own_reg);

  // Latency class first, then alternate
  reg pick_answer;

  always @* begin
    pick_answer = 1'b0;
    if (answer_ready && !own_valid) begin
      pick_answer = 1'b1;
    end else if (answer_ready && own_valid) begin
      if (answer_latency != own_latency) begin
        pick_answer = answer_latency;
      end else begin
        pick_answer = answer_turn_reg;
      end
    end
  end

  // A latency-class response replaces a response of the other class that
  // ingress has not taken. The replaced response is still stored, or still
  // the answer head, and goes later.
  wire pick_latency_class = pick_answer ? answer_latency : (own_valid && own_latency);
  wire replace = rsp_valid_reg && !m_rsp_ready && !register_latency && pick_latency_class;
  wire load = register_free || replace;
  wire load_own = load && own_valid && !pick_answer;
  wire load_answer = load && pick_answer;
  wire release_sent = rsp_valid_reg && m_rsp_ready && rsp_own_reg;

  assign answer_pop = rsp_valid_reg && m_rsp_ready && !rsp_own_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg   <= 1'b0;
      rsp_own_reg     <= 1'b0;
      answer_turn_reg <= 1'b0;
      store_valid_reg <= {RSP_SLOTS{1'b0}};
    end else begin
      if (load) begin
        rsp_valid_reg <= load_own || load_answer;
        rsp_own_reg   <= load_own;
      end
      if (load_own && answer_ready && (answer_latency == own_latency)) begin
        answer_turn_reg <= 1'b1;
      end else if (load_answer && own_valid && (answer_latency == own_latency)) begin
        answer_turn_reg <= 1'b0;
      end
      for (row = 0; row < RSP_SLOTS; row = row + 1) begin
        if (queue_push && (free_slot == row[SLOT_W-1:0])) begin
          store_valid_reg[row] <= 1'b1;
        end else if (release_sent && (rsp_slot_reg == row[SLOT_W-1:0])) begin
          store_valid_reg[row] <= 1'b0;
        end
      end
    end
  end

  // Rows, their class and age are flops and are not reset
  always @(posedge clk) begin
    if (queue_push) begin
      store_item[free_slot]        <= pipe_item;
      store_latency_reg[free_slot] <= pipe_latency;
      for (write_row = 0; write_row < RSP_SLOTS; write_row = write_row + 1) begin
        for (write_other = 0; write_other < RSP_SLOTS; write_other = write_other + 1) begin
          if (write_row[SLOT_W-1:0] == free_slot) begin
            older_reg[write_row*RSP_SLOTS+write_other] <= 1'b0;
          end else if (write_other[SLOT_W-1:0] == free_slot) begin
            older_reg[write_row*RSP_SLOTS+write_other] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (load_own) begin
      rsp_item_reg <= own_item;
      rsp_slot_reg <= own_slot;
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
  reg [SLOT_COUNT_W-1:0] slots_used_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slots_used_reg <= {SLOT_COUNT_W{1'b0}};
    end else begin
      slots_used_reg <= slots_used_reg + {{(SLOT_COUNT_W - 1) {1'b0}}, take} -
          {{(SLOT_COUNT_W - 1) {1'b0}}, release_none} - {{(SLOT_COUNT_W - 1) {1'b0}}, release_sent};
    end
  end

  assign slot_free  = (slots_used_reg != SLOT_LIMIT);
  assign slot_spare = (slots_used_reg < SLOT_LIMIT - 1'b1);

  wire unused_counts = ^{answer_count, queue_ready};

endmodule
