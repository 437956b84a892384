// =============================================================================
// hw_fifo.v : synchronous FIFO with registered flags
// =============================================================================

module hw_fifo #(
    parameter integer WIDTH       = 8,
    parameter integer DEPTH       = 4,
    parameter integer COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [      WIDTH-1:0] s_data,
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [      WIDTH-1:0] m_data,
    output wire [COUNT_WIDTH-1:0] count
);

  localparam integer PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [PTR_WIDTH-1:0] LAST_ENTRY = DEPTH[PTR_WIDTH-1:0] - 1'b1;
  localparam [COUNT_WIDTH-1:0] FULL_COUNT = DEPTH[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] EMPTY_COUNT = 0;

  // Entries are flops and are not reset
  reg  [      WIDTH-1:0] entry       [0:DEPTH-1];

  reg  [  PTR_WIDTH-1:0] wr_ptr_reg;
  reg  [  PTR_WIDTH-1:0] wr_ptr_next;
  reg  [  PTR_WIDTH-1:0] rd_ptr_reg;
  reg  [  PTR_WIDTH-1:0] rd_ptr_next;
  reg  [COUNT_WIDTH-1:0] count_reg;
  reg  [COUNT_WIDTH-1:0] count_next;
  reg                    full_reg;
  reg                    empty_reg;

  wire                   push;
  wire                   pop;

  // Handshakes
  assign push    = s_valid && !full_reg;
  assign pop     = m_ready && !empty_reg;

  assign s_ready = !full_reg;
  assign m_valid = !empty_reg;
  assign m_data  = entry[rd_ptr_reg];
  assign count   = count_reg;

  // Pointers and occupancy
  always @* begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    count_next  = count_reg;

    if (push) begin
      wr_ptr_next = (wr_ptr_reg == LAST_ENTRY) ? {PTR_WIDTH{1'b0}} : wr_ptr_reg + 1'b1;
    end

    if (pop) begin
      rd_ptr_next = (rd_ptr_reg == LAST_ENTRY) ? {PTR_WIDTH{1'b0}} : rd_ptr_reg + 1'b1;
    end

    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_WIDTH{1'b0}};
      rd_ptr_reg <= {PTR_WIDTH{1'b0}};
      count_reg  <= EMPTY_COUNT;
      full_reg   <= 1'b0;
      empty_reg  <= 1'b1;
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      count_reg  <= count_next;
      full_reg   <= (count_next == FULL_COUNT);
      empty_reg  <= (count_next == EMPTY_COUNT);
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) begin
      entry[wr_ptr_reg] <= s_data;
    end
  end

endmodule
