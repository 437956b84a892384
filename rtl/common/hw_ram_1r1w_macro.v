// =============================================================================
// hw_ram_1r1w_macro.v : 1R1W RAM tiled over register-file macros
// =============================================================================

module hw_ram_1r1w_macro #(
    parameter integer WIDTH      = 512,
    parameter integer DEPTH      = 128,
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

  // ===========================================================================
  // Macro choice
  // ===========================================================================
  localparam integer KINDS = 3;
  localparam integer KIND_128X64 = 0;
  localparam integer KIND_64X64 = 1;
  localparam integer KIND_32X46 = 2;

  function integer kind_depth(input integer kind);
    begin
      case (kind)
        KIND_128X64: kind_depth = 128;
        KIND_64X64:  kind_depth = 64;
        default:     kind_depth = 32;
      endcase
    end
  endfunction

  function integer kind_width(input integer kind);
    begin
      case (kind)
        KIND_32X46: kind_width = 46;
        default:    kind_width = 64;
      endcase
    end
  endfunction

  `include "hw_ram_tile.vh"

  // ===========================================================================
  // Address split
  // ===========================================================================
  wire [MACRO_ADDR_W-1:0] macro_rd_addr;
  wire [MACRO_ADDR_W-1:0] macro_wr_addr;
  wire [       ROW_W-1:0] rd_row;
  wire [       ROW_W-1:0] wr_row;
  wire [       PAD_W-1:0] pad_wr_data;

  generate
    if (ADDR_WIDTH > MACRO_ADDR_W) begin : g_rows
      assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
      assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
      assign rd_row        = rd_addr[ADDR_WIDTH-1:MACRO_ADDR_W];
      assign wr_row        = wr_addr[ADDR_WIDTH-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_WIDTH) {1'b0}}, rd_addr};
      assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_WIDTH) {1'b0}}, wr_addr};
      assign rd_row        = {ROW_W{1'b0}};
      assign wr_row        = {ROW_W{1'b0}};
    end

    if (PAD_W > WIDTH) begin : g_pad
      assign pad_wr_data = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
    end else begin : g_no_pad
      assign pad_wr_data = wr_data;
    end
  endgenerate

  // ===========================================================================
  // Macro array
  // ===========================================================================
  // Register-file macros have a bit write mask, held open since every write
  // is a full row.
  wire [ROWS*PAD_W-1:0] row_rd_data;

  genvar row_index;
  genvar column;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
      wire read_select;
      wire write_select;

      assign read_select  = rd_en && (rd_row == row_index);
      assign write_select = wr_en && (wr_row == row_index);

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        localparam integer BASE = row_index * PAD_W + column * MACRO_WIDTH;

        if (KIND == KIND_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (read_select),
              .raddr_in (macro_rd_addr),
              .rdata_out(row_rd_data[BASE+:MACRO_WIDTH]),
              .wen_in   (write_select),
              .waddr_in (macro_wr_addr),
              .wdata_in (pad_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else if (KIND == KIND_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (read_select),
              .raddr_in (macro_rd_addr),
              .rdata_out(row_rd_data[BASE+:MACRO_WIDTH]),
              .wen_in   (write_select),
              .waddr_in (macro_wr_addr),
              .wdata_in (pad_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (read_select),
              .raddr_in (macro_rd_addr),
              .rdata_out(row_rd_data[BASE+:MACRO_WIDTH]),
              .wen_in   (write_select),
              .waddr_in (macro_wr_addr),
              .wdata_in (pad_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Read data hold
  // ===========================================================================
  // The macro output is not held while rd_en is low, so the last read is kept
  // in flops and rd_data switches to them one cycle after each read.
  reg              read_reg;
  reg  [WIDTH-1:0] hold_reg;
  wire [PAD_W-1:0] read_row_data;

  always @(posedge clk) begin
    read_reg <= rd_en;
    hold_reg <= rd_data;
  end

  generate
    if (ROWS > 1) begin : g_row_select
      reg [ROW_W-1:0] read_row_reg;

      always @(posedge clk) begin
        if (rd_en) begin
          read_row_reg <= rd_row;
        end
      end

      assign read_row_data = row_rd_data[read_row_reg*PAD_W+:PAD_W];
    end else begin : g_one_row_select
      assign read_row_data = row_rd_data;
    end

    if (PAD_W > WIDTH) begin : g_unused
      wire unused_pad = |read_row_data[PAD_W-1:WIDTH];
    end
  endgenerate

  assign rd_data = read_reg ? read_row_data[WIDTH-1:0] : hold_reg;

endmodule
