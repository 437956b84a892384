// =============================================================================
// hw_l2_alloc_pick.v : lowest ways of a candidate set
// =============================================================================

module hw_l2_alloc_pick #(
    parameter integer WIDTH   = 8,
    parameter integer COUNT_W = 5
) (
    input  wire [  WIDTH-1:0] candidates,
    input  wire [COUNT_W-1:0] wanted,
    output reg  [  WIDTH-1:0] picked,
    output reg  [COUNT_W-1:0] remaining
);

  // One-hot count of the candidates below each way, so each way adds one mux
  // level rather than an adder
  reg     [WIDTH:0] below;
  reg     [WIDTH:0] allowed;
  integer           way;

  always @(*) begin
    for (way = 0; way <= WIDTH; way = way + 1) begin
      allowed[way] = (wanted > way[COUNT_W-1:0]);
    end

    below = {{WIDTH{1'b0}}, 1'b1};
    for (way = 0; way < WIDTH; way = way + 1) begin
      picked[way] = candidates[way] && |(below & allowed);
      if (candidates[way]) begin
        below = {below[WIDTH-1:0], 1'b0};
      end
    end

    remaining = {COUNT_W{1'b0}};
    for (way = 0; way <= WIDTH; way = way + 1) begin
      if (below[way] && allowed[way]) begin
        remaining = wanted - way[COUNT_W-1:0];
      end
    end
  end

endmodule
