// =============================================================================
// tb_top_inject.sv : bit flips in a bank's data array
// =============================================================================

package tb_top_inject_pkg;

  typedef struct {
    int bank;
    int row;
    int bit_index;
  } flip_t;

  flip_t pending[$];
  int unsigned applied;

endpackage

// Bound into every bank. The data array is the bank's u_data_ram, one row
// per set and way (row = set * NUM_WAYS + way), as the bank documents it.
module tb_top_inject #(
    parameter int BANK_INDEX = 0
) (
    input logic clk
);

  import tb_top_inject_pkg::*;

  // Flips are applied between clock edges, so no read or write of the array
  // is in progress
  always @(negedge clk) begin
    int index;
    index = 0;
    while (index < pending.size()) begin
      if (pending[index].bank == BANK_INDEX) begin
        u_data_ram.mem[pending[index].row][pending[index].bit_index] =
            ~u_data_ram.mem[pending[index].row][pending[index].bit_index];
        applied++;
        pending.delete(index);
      end else begin
        index++;
      end
    end
  end

endmodule
