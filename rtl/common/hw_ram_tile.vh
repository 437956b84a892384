// =============================================================================
// hw_ram_tile.vh : macro choice and tiling shape of the RAM tiles
// =============================================================================
// Included inside a tile module that defines WIDTH, DEPTH, KINDS, kind_depth
// and kind_width.

function integer kind_count(input integer kind);
  begin
    kind_count = ((WIDTH + kind_width(kind) - 1) / kind_width(kind)) *
        ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind));
  end
endfunction

// Fewest macros, then fewest bits
function integer pick_kind(input integer first);
  integer kind;
  integer best;
  integer count;
  integer best_count;
  integer bits;
  integer best_bits;
  begin
    best = first;
    best_count = kind_count(first);
    best_bits = best_count * kind_depth(first) * kind_width(first);
    for (kind = first + 1; kind < KINDS; kind = kind + 1) begin
      count = kind_count(kind);
      bits  = count * kind_depth(kind) * kind_width(kind);
      if ((count < best_count) || ((count == best_count) && (bits < best_bits))) begin
        best       = kind;
        best_count = count;
        best_bits  = bits;
      end
    end
    pick_kind = best;
  end
endfunction

localparam integer KIND = pick_kind(0);
localparam integer MACRO_DEPTH = kind_depth(KIND);
localparam integer MACRO_WIDTH = kind_width(KIND);
localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
localparam integer PAD_W = COLUMNS * MACRO_WIDTH;
