// =============================================================================
// hw_arb_rr.v : round-robin arbiter advancing on accept
// =============================================================================

module hw_arb_rr #(
    parameter integer N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] request,
    input  wire         accept,
    output wire [N-1:0] grant
);

  localparam [N-1:0] ONE = 1;

  // Requesters at or above the pointer
  reg  [N-1:0] priority_mask_reg;
  reg  [N-1:0] priority_mask_next;

  wire [N-1:0] masked_request;
  wire [N-1:0] masked_grant;
  wire [N-1:0] wrapped_grant;

  // Lowest set bit of each vector
  assign masked_request = request & priority_mask_reg;
  assign masked_grant   = masked_request & (~masked_request + ONE);
  assign wrapped_grant  = request & (~request + ONE);

  assign grant          = (|masked_request) ? masked_grant : wrapped_grant;

  // Pointer moves past the accepted requester
  always @* begin
    priority_mask_next = priority_mask_reg;
    if (accept && (|request)) begin
      priority_mask_next = ~(grant | (grant - ONE));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      priority_mask_reg <= {N{1'b1}};
    end else begin
      priority_mask_reg <= priority_mask_next;
    end
  end

endmodule
