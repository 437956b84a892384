// =============================================================================
// hw_ram_1p_macro.v : one-port RAM tiled over SRAM macros
// =============================================================================

module hw_ram_1p_macro #(
    parameter integer WIDTH      = 576,
    parameter integer DEPTH      = 16384,
    parameter integer ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wdata,
    output wire [     WIDTH-1:0] rdata
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================
  localparam integer KINDS = 3;
  localparam integer KIND_2048X39 = 0;
  localparam integer KIND_256X256 = 1;
  localparam integer KIND_64X256 = 2;

  function integer kind_depth(input integer kind);
    begin
      case (kind)
        KIND_2048X39: kind_depth = 2048;
        KIND_256X256: kind_depth = 256;
        default:      kind_depth = 64;
      endcase
    end
  endfunction

  function integer kind_width(input integer kind);
    begin
      case (kind)
        KIND_2048X39: kind_width = 39;
        default:      kind_width = 256;
      endcase
    end
  endfunction

  `include "hw_ram_tile.vh"

  // ===========================================================================
  // Address split
  // ===========================================================================
  wire [MACRO_ADDR_W-1:0] macro_addr;
  wire [       ROW_W-1:0] row;
  wire [       PAD_W-1:0] pad_wdata;

  generate
    if (ADDR_WIDTH > MACRO_ADDR_W) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row        = addr[ADDR_WIDTH-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_addr = {{(MACRO_ADDR_W - ADDR_WIDTH) {1'b0}}, addr};
      assign row        = {ROW_W{1'b0}};
    end

    if (PAD_W > WIDTH) begin : g_pad
      assign pad_wdata = {{(PAD_W - WIDTH) {1'b0}}, wdata};
    end else begin : g_no_pad
      assign pad_wdata = wdata;
    end
  endgenerate

  // ===========================================================================
  // Macro array
  // ===========================================================================
  wire [ROWS*PAD_W-1:0] row_rdata;

  genvar row_index;
  genvar column;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
      wire select;

      assign select = en && (row == row_index);

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        localparam integer BASE = row_index * PAD_W + column * MACRO_WIDTH;

        if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (pad_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[BASE+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (pad_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[BASE+:MACRO_WIDTH])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (pad_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[BASE+:MACRO_WIDTH])
          );
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Read data hold
  // ===========================================================================
  // The macro output changes on writes and idle cycles, so the last read is
  // kept in flops and rdata switches to them one cycle after each read.
  reg              read_reg;
  reg  [WIDTH-1:0] hold_reg;
  wire [PAD_W-1:0] read_row_data;

  always @(posedge clk) begin
    read_reg <= en && !we;
    hold_reg <= rdata;
  end

  generate
    if (ROWS > 1) begin : g_row_select
      reg [ROW_W-1:0] read_row_reg;

      always @(posedge clk) begin
        if (en && !we) begin
          read_row_reg <= row;
        end
      end

      assign read_row_data = row_rdata[read_row_reg*PAD_W+:PAD_W];
    end else begin : g_one_row_select
      assign read_row_data = row_rdata;
    end

    if (PAD_W > WIDTH) begin : g_unused
      wire unused_pad = |read_row_data[PAD_W-1:WIDTH];
    end
  endgenerate

  assign rdata = read_reg ? read_row_data[WIDTH-1:0] : hold_reg;

endmodule
