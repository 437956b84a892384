// =============================================================================
// hw_l2_memport_rr.v : wide round-robin pick with log-depth priority
// =============================================================================

module hw_l2_memport_rr #(
    parameter integer N = 64
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] request,
    input  wire         advance,
    input  wire         restore,
    input  wire [N-1:0] restore_above,
    output wire [N-1:0] grant,
    output wire [N-1:0] passed,
    output wire         any,
    output wire [N-1:0] above
);

  // Requesters above the last grant
  reg  [  N-1:0] above_reg;

  wire [2*N-1:0] doubled;
  wire [2*N-1:0] doubled_prefix;
  wire [2*N-1:0] doubled_first;
  wire           masked_any;
  wire [  N-1:0] below_grant;

  // The masked requests sit below the full set in one priority vector, so
  // the wrap needs no wide select. The prefix of the first set bit equals
  // the prefix of the vector, so the pointer update does not wait for the
  // grant.
  assign doubled        = {request, request & above_reg};
  assign doubled_prefix = prefix_or(doubled);
  assign doubled_first  = doubled & ~(doubled_prefix << 1);
  assign masked_any     = |(request & above_reg);

  assign grant          = doubled_first[N-1:0] | doubled_first[2*N-1:N];
  assign any            = |request;
  assign above          = above_reg;

  // Positions from the turn pointer up to the grant, wrapping past the top
  // when no request sits above the last grant
  assign below_grant    = ~(masked_any ? doubled_prefix[N-1:0] : doubled_prefix[2*N-1:N]);
  assign passed         = masked_any ? (above_reg & below_grant) : (above_reg | below_grant);

  always @(posedge clk) begin
    if (!rst_n) begin
      above_reg <= {N{1'b1}};
    end else if (restore) begin
      above_reg <= restore_above;
    end else if (advance && any) begin
      above_reg <= (masked_any ? doubled_prefix[N-1:0] : doubled_prefix[2*N-1:N]) << 1;
    end
  end

  // ===========================================================================
  // Functions
  // ===========================================================================

  // Bit i is the OR of bits 0 to i, built in log2(2N) levels
  function [2*N-1:0] prefix_or;
    input [2*N-1:0] value;
    integer step;
    begin
      prefix_or = value;
      for (step = 1; step < 2 * N; step = step * 2) begin
        prefix_or = prefix_or | (prefix_or << step);
      end
    end
  endfunction

endmodule
