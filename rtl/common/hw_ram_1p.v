// =============================================================================
// hw_ram_1p.v : one-port synchronous RAM wrapper
// =============================================================================

module hw_ram_1p #(
    parameter integer WIDTH      = 32,
    parameter integer DEPTH      = 64,
    parameter integer ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wdata,
    output wire [     WIDTH-1:0] rdata
);

  // Only the synthesis file list defines HW_RAM_MACROS and brings the tiles.
  // Arrays of up to 4,096 bits stay in flops.
`ifdef HW_RAM_MACROS
  localparam integer FLOP_MAX_BITS = 4096;
  localparam [0:0] TILED = (WIDTH * DEPTH > FLOP_MAX_BITS);
`else
  localparam [0:0] TILED = 1'b0;
`endif

  reg [WIDTH-1:0] mem       [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  generate
    if (TILED) begin : g_macro
`ifdef HW_RAM_MACROS
      hw_ram_1p_macro #(
          .WIDTH     (WIDTH),
          .DEPTH     (DEPTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_macro (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
`endif
    end else begin : g_model
      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
      end

      // rdata holds its last read value through writes and idle cycles.
      always @(posedge clk) begin
        if (en && !we) begin
          rdata_reg <= mem[addr];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
