// =============================================================================
// hw_gate_regfile.v : 1R1W register-file macro model for netlist runs
// =============================================================================

module hw_gate_regfile #(
    parameter integer WIDTH      = 64,
    parameter integer DEPTH      = 64,
    parameter integer ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                  clk,
    input  wire                  ren,
    input  wire [ADDR_WIDTH-1:0] raddr,
    output wire [     WIDTH-1:0] rdata,
    input  wire                  wen,
    input  wire [ADDR_WIDTH-1:0] waddr,
    input  wire [     WIDTH-1:0] wdata,
    input  wire [     WIDTH-1:0] wmask
);

  // ===========================================================================
  // Storage
  // ===========================================================================
  wire [WIDTH-1:0] model_rdata;

  hw_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ren),
      .rd_addr(raddr),
      .rd_data(model_rdata),
      .wr_en  (wen),
      .wr_addr(waddr),
      .wr_data(wdata)
  );

  // ===========================================================================
  // Unknown controls and partial writes
  // ===========================================================================
  // The model writes whole rows only. The wrappers hold the mask open, so a
  // partial mask is reported rather than modelled. As in the SRAM model,
  // unknown values are found with $isunknown alone, which a two-state start
  // keeps false.
  integer row;

  always @(posedge clk) begin
    if ($isunknown(wen) || (wen && $isunknown(waddr))) begin
      for (row = 0; row < DEPTH; row = row + 1) begin
        u_ram.mem[row] <= {WIDTH{1'bx}};
      end
    end
    if (wen && wmask != {WIDTH{1'b1}}) begin
      $error("%m: write mask %h is not full", wmask);
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  // The output is not held while ren is low, so the model drives X then.
  reg read_reg;

  always @(posedge clk) begin
    read_reg <= ren && !$isunknown(raddr);
  end

  assign rdata = (read_reg === 1'b1) ? model_rdata : {WIDTH{1'bx}};

endmodule
