// =============================================================================
// hw_ram_1r1w_chk.sv : assertions for the 1R1W RAM wrapper
// =============================================================================

module hw_ram_1r1w_chk #(
    parameter int WIDTH      = 32,
    parameter int DEPTH      = 64,
    parameter int ADDR_WIDTH = 6
) (
    input logic                  clk,
    input logic                  rd_en,
    input logic [ADDR_WIDTH-1:0] rd_addr,
    input logic [     WIDTH-1:0] rd_data,
    input logic                  wr_en,
    input logic [ADDR_WIDTH-1:0] wr_addr
);

  // Parameters
  initial begin
    if (DEPTH < 2 || ADDR_WIDTH != $clog2(DEPTH)) begin
      $fatal(1, "hw_ram_1r1w: DEPTH %0d needs ADDR_WIDTH %0d, got %0d", DEPTH, $clog2(DEPTH),
             ADDR_WIDTH);
    end
  end

  // Access
  a_rd_addr_in_range :
  assert property (@(posedge clk) rd_en |-> (int'(rd_addr) < DEPTH))
  else $error("hw_ram_1r1w: read address %0d out of range", rd_addr);

  a_wr_addr_in_range :
  assert property (@(posedge clk) wr_en |-> (int'(wr_addr) < DEPTH))
  else $error("hw_ram_1r1w: write address %0d out of range", wr_addr);

  a_rd_addr_known :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr))
  else $error("hw_ram_1r1w: unknown read address");

  a_wr_addr_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr))
  else $error("hw_ram_1r1w: unknown write address");

  // Read register
  a_rd_data_holds :
  assert property (@(posedge clk) !rd_en |=> $stable(rd_data))
  else $error("hw_ram_1r1w: rd_data changed without a read");

  // Coverage
  // Same-address read and write is legal at the ports and returns undefined
  // data, so it is only covered here. Callers forward around it.
  c_same_address :
  cover property (@(posedge clk) rd_en && wr_en && (rd_addr == wr_addr));
  c_read_and_write :
  cover property (@(posedge clk) rd_en && wr_en && (rd_addr != wr_addr));
  c_read_after_write :
  cover property (@(posedge clk) wr_en ##1 (rd_en && (rd_addr == $past(wr_addr))));

endmodule

bind hw_ram_1r1w hw_ram_1r1w_chk #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_hw_ram_1r1w_chk (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);
