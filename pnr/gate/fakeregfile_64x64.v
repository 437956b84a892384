// =============================================================================
// fakeregfile_64x64.v : ASAP7 register-file macro cell for netlist runs
// =============================================================================

module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  // Both clocks are the one core clock in this design.
  hw_gate_regfile #(
      .WIDTH(64),
      .DEPTH(64)
  ) u_model (
      .clk  (rclk),
      .ren  (ren_in),
      .raddr(raddr_in),
      .rdata(rdata_out),
      .wen  (wen_in),
      .waddr(waddr_in),
      .wdata(wdata_in),
      .wmask(wmask_in)
  );

endmodule
