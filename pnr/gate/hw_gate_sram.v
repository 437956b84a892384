// =============================================================================
// hw_gate_sram.v : one-port SRAM macro model for netlist runs
// =============================================================================

module hw_gate_sram #(
    parameter integer WIDTH      = 256,
    parameter integer DEPTH      = 256,
    parameter integer ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                  clk,
    input  wire                  ce,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wdata,
    output wire [     WIDTH-1:0] rdata
);

  // ===========================================================================
  // Storage
  // ===========================================================================
  wire [WIDTH-1:0] model_rdata;

  hw_ram_1p #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(model_rdata)
  );

  // ===========================================================================
  // Unknown controls
  // ===========================================================================
  // An enable, write enable or address at X may have written any row, so
  // the whole array is made unknown. The test uses $isunknown alone, because
  // a two-state start reads an X literal as 0.
  integer row;

  always @(posedge clk) begin
    if ($isunknown(ce) || (ce && ($isunknown(we) || $isunknown(addr)))) begin
      for (row = 0; row < DEPTH; row = row + 1) begin
        u_ram.mem[row] <= {WIDTH{1'bx}};
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  // The macro does not hold its output through writes and idle cycles, so
  // the model drives X then, and the wrapper must use its own copy.
  reg read_reg;

  always @(posedge clk) begin
    read_reg <= ce && !we && !$isunknown(addr);
  end

  assign rdata = (read_reg === 1'b1) ? model_rdata : {WIDTH{1'bx}};

endmodule
