// =============================================================================
// hw_ram_1p_chk.sv : assertions for the one-port RAM wrapper
// =============================================================================

module hw_ram_1p_chk #(
    parameter int WIDTH      = 32,
    parameter int DEPTH      = 64,
    parameter int ADDR_WIDTH = 6
) (
    input logic                  clk,
    input logic                  en,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] addr,
    input logic [     WIDTH-1:0] rdata
);

  // Parameters
  initial begin
    if (DEPTH < 2 || ADDR_WIDTH != $clog2(DEPTH)) begin
      $fatal(1, "hw_ram_1p: DEPTH %0d needs ADDR_WIDTH %0d, got %0d", DEPTH, $clog2(DEPTH),
             ADDR_WIDTH);
    end
  end

  // Access
  a_addr_in_range :
  assert property (@(posedge clk) en |-> (int'(addr) < DEPTH))
  else $error("hw_ram_1p: address %0d out of range", addr);

  a_controls_known :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}))
  else $error("hw_ram_1p: unknown we or address while enabled");

  // Read register
  a_rdata_holds :
  assert property (@(posedge clk) !(en && !we) |=> $stable(rdata))
  else $error("hw_ram_1p: rdata changed without a read");

  // Coverage
  c_write :
  cover property (@(posedge clk) en && we);
  c_read :
  cover property (@(posedge clk) en && !we);
  c_write_then_read_same :
  cover property (@(posedge clk) (en && we) ##1 (en && !we && $stable(addr)));

endmodule

bind hw_ram_1p hw_ram_1p_chk #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_hw_ram_1p_chk (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .rdata(rdata)
);
