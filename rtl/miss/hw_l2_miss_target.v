// =============================================================================
// hw_l2_miss_target.v : MSHR target lists and answers to the bank
// =============================================================================
`include "hw_l2_defs.vh"

module hw_l2_miss_target #(
    parameter integer MSHRS     = 16,
    parameter integer TARGETS   = 4,
    parameter integer ENTRY_W   = 7,
    parameter integer MSHR_BITS = $clog2(MSHRS)
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Target arrivals
    input  wire                       alloc_valid,
    input  wire [      MSHR_BITS-1:0] alloc_mshr,
    input  wire [        ENTRY_W-1:0] alloc_entry,
    input  wire                       alloc_write,
    input  wire                       alloc_latency,
    input  wire                       merge_valid,
    input  wire [      MSHR_BITS-1:0] merge_mshr,
    input  wire [        ENTRY_W-1:0] merge_entry,
    input  wire                       merge_write,
    input  wire                       merge_latency,
    // MSHR state
    input  wire [          MSHRS-1:0] line_ready,
    input  wire [          MSHRS-1:0] fill_ended,
    input  wire [          MSHRS-1:0] error,
    input  wire [        2*MSHRS-1:0] error_resp,
    output wire [          MSHRS-1:0] target_free,
    output wire [          MSHRS-1:0] outstanding,
    // Line buffer reads
    output wire                       read_valid,
    output wire [      MSHR_BITS-1:0] read_mshr,
    input  wire                       read_ready,
    input  wire [`HW_L2_S_DATA_W-1:0] read_data,
    input  wire [`HW_L2_POISON_W-1:0] read_poison,
    // Answers
    output wire                       answer_valid,
    input  wire                       answer_ready,
    output wire [        ENTRY_W-1:0] answer_entry,
    output wire [                1:0] answer_resp,
    output wire [`HW_L2_S_DATA_W-1:0] answer_data,
    output wire                       answer_latency
);

  localparam integer SLOTS = MSHRS * TARGETS;
  localparam integer SLOTS_W = $clog2(SLOTS);
  localparam integer DATA_W = `HW_L2_S_DATA_W;
  localparam integer BUFFER_DEPTH = 2;
  localparam [1:0] RESP_OKAY = `HW_L2_RESP_OKAY;
  localparam [1:0] RESP_SLVERR = `HW_L2_RESP_SLVERR;

  integer i;
  integer k;

  reg [  SLOTS-1:0] valid_reg;
  reg [  SLOTS-1:0] write_reg;
  reg [  SLOTS-1:0] latency_reg;
  reg [ENTRY_W-1:0] entry_reg   [0:SLOTS-1];

  // ===========================================================================
  // Slot views
  // ===========================================================================
  reg [MSHRS-1:0] alloc_select;
  reg [MSHRS-1:0] free_vec;
  reg [MSHRS-1:0] outstanding_vec;
  reg [SLOTS-1:0] merge_slot;
  reg [SLOTS-1:0] ready_slot;

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      alloc_select[i]    = alloc_valid && (alloc_mshr == i[MSHR_BITS-1:0]);
      free_vec[i]        = ~&valid_reg[i*TARGETS+:TARGETS];
      outstanding_vec[i] = |valid_reg[i*TARGETS+:TARGETS];
    end

    // First free slot of the merged MSHR
    merge_slot = {SLOTS{1'b0}};
    for (k = TARGETS - 1; k >= 0; k = k - 1) begin
      if (!valid_reg[merge_mshr*TARGETS+k]) begin
        merge_slot = {SLOTS{1'b0}};
        merge_slot[merge_mshr*TARGETS+k] = merge_valid;
      end
    end

    for (i = 0; i < SLOTS; i = i + 1) begin
      ready_slot[i] = valid_reg[i] &&
          (write_reg[i] ? fill_ended[i/TARGETS] : line_ready[i/TARGETS]);
    end
  end

  assign target_free = free_vec;
  assign outstanding = outstanding_vec;

  // ===========================================================================
  // Answer buffer
  // ===========================================================================
  reg  [BUFFER_DEPTH-1:0] buffer_valid_reg;
  reg  [     ENTRY_W-1:0] buffer_entry_reg   [0:BUFFER_DEPTH-1];
  reg  [             1:0] buffer_resp_reg    [0:BUFFER_DEPTH-1];
  reg  [      DATA_W-1:0] buffer_data_reg    [0:BUFFER_DEPTH-1];
  reg  [BUFFER_DEPTH-1:0] buffer_latency_reg;
  reg                     buffer_head_reg;
  reg                     flight_valid_reg;
  reg  [     ENTRY_W-1:0] flight_entry_reg;
  reg  [   MSHR_BITS-1:0] flight_mshr_reg;
  reg                     flight_latency_reg;

  reg                     request_valid_reg;
  reg  [     SLOTS_W-1:0] request_slot_reg;
  reg  [   MSHR_BITS-1:0] request_mshr_reg;

  wire [             1:0] buffer_count;
  wire                    buffer_pop;
  wire                    room;

  assign buffer_count = {1'b0, buffer_valid_reg[0]} + {1'b0, buffer_valid_reg[1]};
  assign buffer_pop = answer_valid && answer_ready;
  assign room         = ({1'b0, buffer_count} - {2'd0, buffer_pop} + {2'd0, flight_valid_reg} +
      {2'd0, request_valid_reg}) < BUFFER_DEPTH[2:0];

  // ===========================================================================
  // Answer pick: latency class first, then lowest MSHR and slot
  // ===========================================================================
  wire [SLOTS-1:0] request_onehot;
  wire [SLOTS-1:0] ready_latency;
  wire [SLOTS-1:0] ready_any;
  reg [SLOTS-1:0] pick_onehot;
  reg [SLOTS_W-1:0] pick_index;
  reg [MSHR_BITS-1:0] pick_slot_mshr;

  assign request_onehot = {{(SLOTS - 1) {1'b0}}, 1'b1} << request_slot_reg;
  assign ready_latency  = ready_slot & latency_reg;
  assign ready_any      = (|ready_latency) ? ready_latency : ready_slot;

  // Lowest MSHR first, then its lowest slot
  reg [MSHRS-1:0] ready_mshr;
  reg [MSHRS-1:0] first_mshr;
  reg [SLOTS-1:0] pick_vec;
  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      ready_mshr[i] = |ready_any[i*TARGETS+:TARGETS];
    end
    first_mshr = ready_mshr & ~(ready_mshr -{{(MSHRS - 1) {1'b0}}, 1'b1});
    for (i = 0; i < MSHRS; i = i + 1) begin
      pick_vec[i*TARGETS+:TARGETS] = {TARGETS{first_mshr[i]}} & ready_any[i*TARGETS+:TARGETS] &
          ~(ready_any[i*TARGETS+:TARGETS] - {{(TARGETS - 1) {1'b0}}, 1'b1});
    end
  end

  always @* begin
    pick_onehot    = pick_vec;
    pick_index     = {SLOTS_W{1'b0}};
    pick_slot_mshr = {MSHR_BITS{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (pick_vec[i]) begin
        pick_index = pick_index | i[SLOTS_W-1:0];
      end
    end
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (|pick_vec[i*TARGETS+:TARGETS]) begin
        pick_slot_mshr = pick_slot_mshr | i[MSHR_BITS-1:0];
      end
    end
  end

  wire read_done;
  wire pick_valid;
  wire pick_write;
  wire take_write;
  wire take_read;
  wire request_done;
  wire request_load;
  reg  request_write_reg;

  // Every answer is picked into a registered request first, so the line
  // buffer read port and the answer buffer see it straight from flops. A
  // write answer needs no data and enters the buffer from the request, unless
  // a read answer lands in the same cycle.
  assign pick_valid   = |pick_vec;
  assign pick_write   = |(pick_onehot & write_reg);
  assign read_valid   = request_valid_reg && !request_write_reg;
  assign read_mshr    = request_mshr_reg;
  assign take_read    = read_valid && read_ready;
  assign take_write   = request_valid_reg && request_write_reg && !read_done;
  assign request_done = take_read || take_write;
  assign request_load = pick_valid && room && !request_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_valid_reg <= 1'b0;
      request_write_reg <= 1'b0;
      request_slot_reg  <= {SLOTS_W{1'b0}};
      request_mshr_reg  <= {MSHR_BITS{1'b0}};
    end else begin
      if (request_load) begin
        request_valid_reg <= 1'b1;
        request_write_reg <= pick_write;
        request_slot_reg  <= pick_index;
        request_mshr_reg  <= pick_slot_mshr;
      end else if (request_done) begin
        request_valid_reg <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Slot update
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {SLOTS{1'b0}};
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (request_done && request_onehot[i]) begin
          valid_reg[i] <= 1'b0;
        end
        if (merge_slot[i]) begin
          valid_reg[i] <= 1'b1;
        end
        if (alloc_valid && (alloc_select[i/TARGETS])) begin
          valid_reg[i] <= (i % TARGETS == 0);
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (merge_slot[i]) begin
        write_reg[i]   <= merge_write;
        latency_reg[i] <= merge_latency;
        entry_reg[i]   <= merge_entry;
      end
      if (alloc_select[i/TARGETS] && (i % TARGETS == 0)) begin
        write_reg[i]   <= alloc_write;
        latency_reg[i] <= alloc_latency;
        entry_reg[i]   <= alloc_entry;
      end
    end
  end

  // ===========================================================================
  // Buffer update
  // ===========================================================================
  wire               buffer_push;
  wire               push_slot;
  wire [ENTRY_W-1:0] push_entry;
  wire [        1:0] push_resp;
  wire               push_latency;

  assign read_done = flight_valid_reg;
  assign buffer_push = read_done || take_write;
  assign push_slot = buffer_head_reg ^ buffer_count[0];
  assign push_entry = read_done ? flight_entry_reg : entry_reg[request_slot_reg];
  assign push_latency = read_done ? flight_latency_reg : latency_reg[request_slot_reg];
  assign push_resp    = !read_done ? RESP_OKAY :
      error[flight_mshr_reg] ? error_resp[flight_mshr_reg*2+:2] :
      (read_poison != {`HW_L2_POISON_W{1'b0}}) ? RESP_SLVERR : RESP_OKAY;

  always @(posedge clk) begin
    if (!rst_n) begin
      buffer_valid_reg   <= {BUFFER_DEPTH{1'b0}};
      buffer_head_reg    <= 1'b0;
      flight_valid_reg   <= 1'b0;
      flight_mshr_reg    <= {MSHR_BITS{1'b0}};
      flight_entry_reg   <= {ENTRY_W{1'b0}};
      flight_latency_reg <= 1'b0;
    end else begin
      if (buffer_pop) begin
        buffer_valid_reg[buffer_head_reg] <= 1'b0;
        buffer_head_reg <= !buffer_head_reg;
      end
      if (buffer_push) begin
        buffer_valid_reg[push_slot] <= 1'b1;
      end
      flight_valid_reg <= take_read;
      if (take_read) begin
        flight_mshr_reg    <= read_mshr;
        flight_entry_reg   <= entry_reg[request_slot_reg];
        flight_latency_reg <= latency_reg[request_slot_reg];
      end
    end
  end

  always @(posedge clk) begin
    if (buffer_push) begin
      buffer_entry_reg[push_slot]   <= push_entry;
      buffer_resp_reg[push_slot]    <= push_resp;
      buffer_latency_reg[push_slot] <= push_latency;
      buffer_data_reg[push_slot]    <= read_data;
    end
  end

  assign answer_valid   = buffer_valid_reg[buffer_head_reg];
  assign answer_entry   = buffer_entry_reg[buffer_head_reg];
  assign answer_resp    = buffer_resp_reg[buffer_head_reg];
  assign answer_data    = buffer_data_reg[buffer_head_reg];
  assign answer_latency = buffer_latency_reg[buffer_head_reg];

endmodule
