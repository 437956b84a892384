// =============================================================================
// hw_l2_miss_ram.v : one-read one-write RAM with write forwarding
// =============================================================================

module hw_l2_miss_ram #(
    parameter integer WIDTH      = 512,
    parameter integer DEPTH      = 16,
    parameter integer ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  rd_en,
    input  wire [ADDR_WIDTH-1:0] rd_addr,
    output wire [     WIDTH-1:0] rd_data,
    input  wire                  wr_en,
    input  wire [ADDR_WIDTH-1:0] wr_addr,
    input  wire [     WIDTH-1:0] wr_data
);

  wire [WIDTH-1:0] ram_data;
  wire             collision;
  reg              forward_reg;
  reg  [WIDTH-1:0] forward_data_reg;

  // A read that meets a write of its row takes the written row instead, so
  // every read sees every write made up to and including its own cycle. The
  // macro still reads in that cycle, and its undefined row is never selected.
  assign collision = rd_en && wr_en && (rd_addr == wr_addr);

  hw_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(ram_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      forward_reg <= 1'b0;
    end else if (rd_en) begin
      forward_reg <= collision;
    end
  end

  // Loaded on every read that meets any write, which keeps the address
  // compare off the enable of the wide register.
  always @(posedge clk) begin
    if (rd_en && wr_en) begin
      forward_data_reg <= wr_data;
    end
  end

  assign rd_data = forward_reg ? forward_data_reg : ram_data;

endmodule
