// =============================================================================
// hw_ram_1r1w.v : one-read one-write synchronous RAM wrapper
// =============================================================================

module hw_ram_1r1w #(
    parameter integer WIDTH      = 32,
    parameter integer DEPTH      = 64,
    parameter integer ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                  clk,
    input  wire                  rd_en,
    input  wire [ADDR_WIDTH-1:0] rd_addr,
    output wire [     WIDTH-1:0] rd_data,
    input  wire                  wr_en,
    input  wire [ADDR_WIDTH-1:0] wr_addr,
    input  wire [     WIDTH-1:0] wr_data
);

  // Behavioral model
  reg [WIDTH-1:0] mem         [0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  // rd_data holds its last read value while rd_en is low.
  // A read of the address being written returns X in simulation, because the
  // register-file macro leaves that case undefined and callers must forward.
`ifdef SYNTHESIS
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= mem[rd_addr];
    end
  end
`else
  wire collision;

  assign collision = wr_en && (wr_addr == rd_addr);

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= collision ? {WIDTH{1'bx}} : mem[rd_addr];
    end
  end
`endif

  assign rd_data = rd_data_reg;

endmodule
