// =============================================================================
// hw_l2_memport_wdata.v : write data fetch and W channel
// =============================================================================

`include "hw_l2_defs.vh"

module hw_l2_memport_wdata #(
    parameter integer NUM_BANKS = 4,
    parameter integer BANK_W    = 2,
    parameter integer INDEX_W   = 4,
    parameter integer SLOTS     = 4
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    // Slot allocation at AW issue
    input  wire                                 s_alloc_valid,
    output wire                                 s_alloc_ready,
    input  wire [                   BANK_W-1:0] s_alloc_bank,
    input  wire [                  INDEX_W-1:0] s_alloc_entry,
    // Data fetch from the write-back buffers
    output wire [                NUM_BANKS-1:0] m_wdat_req_valid,
    input  wire [                NUM_BANKS-1:0] m_wdat_req_ready,
    output wire [                  INDEX_W-1:0] m_wdat_req_entry,
    input  wire [                NUM_BANKS-1:0] s_wdat_valid,
    input  wire [NUM_BANKS*`HW_L2_S_DATA_W-1:0] s_wdat_data,
    input  wire [NUM_BANKS*`HW_L2_S_STRB_W-1:0] s_wdat_strb,
    // AXI W channel
    output wire                                 m_axi_wvalid,
    input  wire                                 m_axi_wready,
    output wire [          `HW_L2_M_DATA_W-1:0] m_axi_wdata,
    output wire [          `HW_L2_M_STRB_W-1:0] m_axi_wstrb,
    output wire                                 m_axi_wlast
);

  localparam integer SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam integer PTR_W = SLOT_W + 1;
  localparam integer ROW_W = `HW_L2_S_DATA_W;
  localparam integer ROW_STRB_W = `HW_L2_S_STRB_W;
  localparam integer BEAT_W = `HW_L2_M_DATA_W;
  localparam integer BEAT_STRB_W = `HW_L2_M_STRB_W;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [PTR_W-1:0] SLOTS_USED_FULL = SLOTS[PTR_W-1:0];

  // ===========================================================================
  // Slots in AW order
  // ===========================================================================

  // head: next to send on W, fetch: next to request, tail: next to allocate
  reg     [     PTR_W-1:0] head_reg;
  reg     [     PTR_W-1:0] fetch_reg;
  reg     [     PTR_W-1:0] tail_reg;

  reg     [    BANK_W-1:0] slot_bank_reg [0:SLOTS-1];
  reg     [   INDEX_W-1:0] slot_entry_reg[0:SLOTS-1];
  reg     [     SLOTS-1:0] slot_full_reg;
  reg     [     ROW_W-1:0] slot_data_reg [0:SLOTS-1];
  reg     [ROW_STRB_W-1:0] slot_strb_reg [0:SLOTS-1];

  wire    [    SLOT_W-1:0] head_slot;
  wire    [    SLOT_W-1:0] fetch_slot;
  wire    [    SLOT_W-1:0] tail_slot;
  wire    [     PTR_W-1:0] slots_used;
  wire                     alloc;
  wire                     fetch_load;
  wire                     send_load;
  wire                     send_last;
  integer                  n;

  assign head_slot     = head_reg[SLOT_W-1:0];
  assign fetch_slot    = fetch_reg[SLOT_W-1:0];
  assign tail_slot     = tail_reg[SLOT_W-1:0];
  assign slots_used    = tail_reg - head_reg;
  assign s_alloc_ready = (slots_used != SLOTS_USED_FULL);
  assign alloc         = s_alloc_valid && s_alloc_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_reg <= {PTR_W{1'b0}};
    end else if (alloc) begin
      tail_reg <= tail_reg + PTR_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (n = 0; n < SLOTS; n = n + 1) begin
        slot_bank_reg[n]  <= {BANK_W{1'b0}};
        slot_entry_reg[n] <= {INDEX_W{1'b0}};
      end
    end else if (alloc) begin
      slot_bank_reg[tail_slot]  <= s_alloc_bank;
      slot_entry_reg[tail_slot] <= s_alloc_entry;
    end
  end

  // ===========================================================================
  // Fetch requests
  // ===========================================================================

  reg  [       NUM_BANKS-1:0] req_valid_reg;
  reg  [         INDEX_W-1:0] req_entry_reg;
  wire                        req_taken;
  wire                        req_free;
  wire [       NUM_BANKS-1:0] fetch_bank_onehot;
  wire [       NUM_BANKS-1:0] return_ready;
  wire [       NUM_BANKS-1:0] return_valid;
  wire [SLOT_W*NUM_BANKS-1:0] return_slot;

  assign req_taken  = |(req_valid_reg & m_wdat_req_ready);
  assign req_free   = !(|req_valid_reg) || req_taken;

  // Requests leave in slot order, which is AW order
  assign fetch_load = req_free && (fetch_reg != tail_reg) && (|(fetch_bank_onehot & return_ready));

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_reg     <= {PTR_W{1'b0}};
      req_valid_reg <= {NUM_BANKS{1'b0}};
      req_entry_reg <= {INDEX_W{1'b0}};
    end else if (fetch_load) begin
      fetch_reg     <= fetch_reg + PTR_ONE;
      req_valid_reg <= fetch_bank_onehot;
      req_entry_reg <= slot_entry_reg[fetch_slot];
    end else if (req_taken) begin
      req_valid_reg <= {NUM_BANKS{1'b0}};
    end
  end

  assign m_wdat_req_valid = req_valid_reg;
  assign m_wdat_req_entry = req_entry_reg;

  // ===========================================================================
  // Data return, in request order per bank
  // ===========================================================================

  genvar b;
  genvar s;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      localparam [BANK_W-1:0] THIS_BANK = b;

      assign fetch_bank_onehot[b] = (slot_bank_reg[fetch_slot] == THIS_BANK);

      // verilator lint_off UNUSEDSIGNAL
      // The slot count bounds every queue, so its occupancy is not needed
      wire [$clog2(SLOTS+1)-1:0] return_count;
      // verilator lint_on UNUSEDSIGNAL

      hw_fifo #(
          .WIDTH(SLOT_W),
          .DEPTH(SLOTS)
      ) u_return_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(fetch_load && fetch_bank_onehot[b]),
          .s_ready(return_ready[b]),
          .s_data (fetch_slot),
          .m_valid(return_valid[b]),
          .m_ready(s_wdat_valid[b]),
          .m_data (return_slot[b*SLOT_W+:SLOT_W]),
          .count  (return_count)
      );
    end

    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      localparam [SLOT_W-1:0] THIS_SLOT = s;

      reg     [     ROW_W-1:0] write_data;
      reg     [ROW_STRB_W-1:0] write_strb;
      reg                      write_en;
      integer                  j;

      // Each returning bank writes the slot at the head of its queue
      always @* begin
        write_en   = 1'b0;
        write_data = {ROW_W{1'b0}};
        write_strb = {ROW_STRB_W{1'b0}};
        for (j = 0; j < NUM_BANKS; j = j + 1) begin
          if (s_wdat_valid[j] && return_valid[j] &&
              (return_slot[j*SLOT_W+:SLOT_W] == THIS_SLOT)) begin
            write_en   = 1'b1;
            write_data = write_data | s_wdat_data[j*ROW_W+:ROW_W];
            write_strb = write_strb | s_wdat_strb[j*ROW_STRB_W+:ROW_STRB_W];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          slot_full_reg[s] <= 1'b0;
        end else if (write_en) begin
          slot_full_reg[s] <= 1'b1;
        end else if (send_load && send_last && (head_slot == THIS_SLOT)) begin
          slot_full_reg[s] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (write_en) begin
          slot_data_reg[s] <= write_data;
          slot_strb_reg[s] <= write_strb;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // W channel, two beats per slot
  // ===========================================================================

  reg                    wvalid_reg;
  reg  [     BEAT_W-1:0] wdata_reg;
  reg  [BEAT_STRB_W-1:0] wstrb_reg;
  reg                    wlast_reg;
  reg                    beat_reg;
  wire [      ROW_W-1:0] head_data;
  wire [ ROW_STRB_W-1:0] head_strb;

  assign head_data = slot_data_reg[head_slot];
  assign head_strb = slot_strb_reg[head_slot];
  assign send_last = beat_reg;
  assign send_load = (!wvalid_reg || m_axi_wready) && (head_reg != fetch_reg) &&
      slot_full_reg[head_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg   <= {PTR_W{1'b0}};
      beat_reg   <= 1'b0;
      wvalid_reg <= 1'b0;
      wstrb_reg  <= {BEAT_STRB_W{1'b0}};
      wlast_reg  <= 1'b0;
    end else if (send_load) begin
      wvalid_reg <= 1'b1;
      wlast_reg  <= send_last;
      beat_reg   <= !send_last;
      wstrb_reg  <= send_last ? head_strb[BEAT_STRB_W+:BEAT_STRB_W] : head_strb[0+:BEAT_STRB_W];
      if (send_last) begin
        head_reg <= head_reg + PTR_ONE;
      end
    end else if (m_axi_wready) begin
      wvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (send_load) begin
      wdata_reg <= send_last ? head_data[BEAT_W+:BEAT_W] : head_data[0+:BEAT_W];
    end
  end

  assign m_axi_wvalid = wvalid_reg;
  assign m_axi_wdata  = wdata_reg;
  assign m_axi_wstrb  = wstrb_reg;
  assign m_axi_wlast  = wlast_reg;

endmodule
