// =============================================================================
// fakeram7_64x256.v : ASAP7 SRAM macro cell for netlist runs
// =============================================================================

module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  hw_gate_sram #(
      .WIDTH(256),
      .DEPTH(64)
  ) u_model (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );

endmodule
