// =============================================================================
// hw_arb_age.v : oldest-first arbiter over an age matrix
// =============================================================================

module hw_arb_age #(
    parameter integer N           = 8,
    parameter integer INDEX_WIDTH = $clog2(N)
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   alloc_valid,
    input  wire [INDEX_WIDTH-1:0] alloc_index,
    input  wire [          N-1:0] request,
    output wire [          N-1:0] grant
);

  localparam integer PAIR_COUNT = N * (N - 1) / 2;

  // Bit of entry pair (first, second), first < second, in the packed triangle
  function integer pair_index;
    input integer first;
    input integer second;
    begin
      pair_index = first * (2 * N - first - 1) / 2 + (second - first - 1);
    end
  endfunction

  // Pair bit is set while the lower-numbered entry of the pair is older.
  // Reset orders the entries by index, entry 0 oldest.
  reg  [PAIR_COUNT-1:0] older_reg;
  wire [PAIR_COUNT-1:0] older_next;

  // older[row*N + column] is set when entry row is older than entry column
  wire [       N*N-1:0] older;
  wire [         N-1:0] alloc_select;
  wire [         N-1:0] blocked;

  assign alloc_select = {{(N - 1) {1'b0}}, alloc_valid} << alloc_index;

  genvar row;
  genvar column;
  generate
    for (row = 0; row < N; row = row + 1) begin : g_row
      for (column = 0; column < N; column = column + 1) begin : g_column
        if (row < column) begin : g_upper
          localparam integer PAIR = pair_index(row, column);

          // Allocated entry becomes younger than every other
          assign older_next[PAIR] = alloc_select[column] || (older_reg[PAIR] && !alloc_select[row]);
          assign older[row*N+column] = older_reg[PAIR];
        end else if (row > column) begin : g_lower
          assign older[row*N+column] = !older_reg[pair_index(column, row)];
        end else begin : g_diagonal
          assign older[row*N+column] = 1'b0;
        end
      end
    end

    // Grant the requester that no older requester blocks
    for (column = 0; column < N; column = column + 1) begin : g_grant
      wire [N-1:0] older_than_column;
      for (row = 0; row < N; row = row + 1) begin : g_bit
        assign older_than_column[row] = older[row*N+column];
      end
      assign blocked[column] = |(request & older_than_column);
      assign grant[column]   = request[column] && !blocked[column];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      older_reg <= {PAIR_COUNT{1'b1}};
    end else begin
      older_reg <= older_next;
    end
  end

endmodule
