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

  // Only the synthesis file list defines HW_RAM_MACROS and brings the tiles.
  // Arrays of up to 4,096 bits stay in flops.
`ifdef HW_RAM_MACROS
  localparam integer FLOP_MAX_BITS = 4096;
  localparam [0:0] TILED = (WIDTH * DEPTH > FLOP_MAX_BITS);
`else
  localparam [0:0] TILED = 1'b0;
`endif

  reg [WIDTH-1:0] mem         [0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  generate
    if (TILED) begin : g_macro
`ifdef HW_RAM_MACROS
      hw_ram_1r1w_macro #(
          .WIDTH     (WIDTH),
          .DEPTH     (DEPTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_macro (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );
`endif
    end else begin : g_model
      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      // rd_data holds its last read value while rd_en is low.
      // A read of the address being written returns X in simulation, because
      // the register-file macro leaves that case undefined and callers must
      // forward.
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
    end
  endgenerate

endmodule
