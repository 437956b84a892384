// =============================================================================
// hw_l2_defs.vh : shared widths, codes and states of Highworth-L2
// =============================================================================

`ifndef HW_L2_DEFS_VH
`define HW_L2_DEFS_VH

// -----------------------------------------------------------------------------
// Line and bus widths
// -----------------------------------------------------------------------------
`define HW_L2_LINE_BYTES      64
`define HW_L2_OFFSET_W        6
`define HW_L2_S_DATA_W        512
`define HW_L2_S_STRB_W        64
`define HW_L2_S_ID_W          8
`define HW_L2_S_USER_W        8
`define HW_L2_M_DATA_W        256
`define HW_L2_M_STRB_W        32
`define HW_L2_M_ID_W          6
`define HW_L2_M_BANK_ID_W     2
`define HW_L2_M_INDEX_W       4
`define HW_L2_APB_ADDR_W      16
`define HW_L2_APB_DATA_W      32

// -----------------------------------------------------------------------------
// Partitions and monitor groups
// -----------------------------------------------------------------------------
`define HW_L2_PART_W          6
`define HW_L2_GROUP_W         2
`define HW_L2_NUM_GROUPS      4
`define HW_L2_USER_PART_LSB   0
`define HW_L2_USER_GROUP_LSB  6

// -----------------------------------------------------------------------------
// AXI codes
// -----------------------------------------------------------------------------
`define HW_L2_RESP_OKAY       2'b00
`define HW_L2_RESP_EXOKAY     2'b01
`define HW_L2_RESP_SLVERR     2'b10
`define HW_L2_RESP_DECERR     2'b11

`define HW_L2_BURST_FIXED     2'b00
`define HW_L2_BURST_INCR      2'b01
`define HW_L2_BURST_WRAP      2'b10
`define HW_L2_BURST_RESERVED  2'b11

`define HW_L2_SIZE_LINE       3'd6
`define HW_L2_SIZE_BEAT       3'd5
`define HW_L2_M_LEN_LINE      8'd1
`define HW_L2_M_CACHE         4'b0011

// -----------------------------------------------------------------------------
// Tag states
// -----------------------------------------------------------------------------
`define HW_L2_STATE_W         2
`define HW_L2_STATE_INVALID   2'd0
`define HW_L2_STATE_PENDING   2'd1
`define HW_L2_STATE_CLEAN     2'd2
`define HW_L2_STATE_DIRTY     2'd3

// -----------------------------------------------------------------------------
// Replacement (2-bit SRRIP)
// -----------------------------------------------------------------------------
`define HW_L2_RRPV_W          2
`define HW_L2_RRPV_HIT        2'd0
`define HW_L2_RRPV_INSERT     2'd2
`define HW_L2_RRPV_MAX        2'd3

// -----------------------------------------------------------------------------
// Bank op codes
// -----------------------------------------------------------------------------
`define HW_L2_OP_W            3
`define HW_L2_OP_READ         3'd0
`define HW_L2_OP_WRITE        3'd1
`define HW_L2_OP_MOVE_READ    3'd2
`define HW_L2_OP_MOVE_WRITE   3'd3
`define HW_L2_OP_FILL         3'd4
`define HW_L2_OP_WALK         3'd5

// -----------------------------------------------------------------------------
// Lookup outcomes
// -----------------------------------------------------------------------------
// A merge adds a read or a write as one of the MSHR_TARGETS targets, which
// reads and writes share. WAIT_MSHR is given only when every target is taken.
`define HW_L2_OUT_W           3
`define HW_L2_OUT_HIT         3'd0
`define HW_L2_OUT_MERGE       3'd1
`define HW_L2_OUT_WAIT_MSHR   3'd2
`define HW_L2_OUT_WAIT_WBB    3'd3
`define HW_L2_OUT_ALLOC       3'd4
`define HW_L2_OUT_RETRY       3'd5
`define HW_L2_OUT_RETRY_WBB   3'd6
`define HW_L2_OUT_DONE        3'd7

// -----------------------------------------------------------------------------
// MSHR line sources and WBB pushes
// -----------------------------------------------------------------------------
`define HW_L2_SRC_W           2
`define HW_L2_SRC_RESOLVE     2'd0
`define HW_L2_SRC_VICTIM_COPY 2'd1
`define HW_L2_SRC_WRITE_DATA  2'd2  // full-line or bypass write, no memory read

`define HW_L2_PUSH_W          2
`define HW_L2_PUSH_VICTIM     2'd0
`define HW_L2_PUSH_LINE       2'd1
`define HW_L2_PUSH_WALK       2'd2
`define HW_L2_PUSH_AROUND     2'd3

// -----------------------------------------------------------------------------
// Window, poison and counts
// -----------------------------------------------------------------------------
`define HW_L2_WIN_SLOTS       8
`define HW_L2_POISON_W        8
`define HW_L2_COUNT_W         5

// -----------------------------------------------------------------------------
// Memory charge classes
// -----------------------------------------------------------------------------
`define HW_L2_CHARGE_W        2
`define HW_L2_CHARGE_READ     2'd0
`define HW_L2_CHARGE_FILL_WB  2'd1
`define HW_L2_CHARGE_WALK_WB  2'd2
`define HW_L2_CHARGE_WRITE    2'd3

// -----------------------------------------------------------------------------
// Maintenance
// -----------------------------------------------------------------------------
`define HW_L2_MAINT_OP_W      2
`define HW_L2_MAINT_CLEAN     2'd1
`define HW_L2_MAINT_INVAL     2'd2
`define HW_L2_MAINT_CLEAN_INV 2'd3

`define HW_L2_SCOPE_W         2
`define HW_L2_SCOPE_SET_WAY   2'd0
`define HW_L2_SCOPE_RANGE     2'd1
`define HW_L2_SCOPE_PARTITION 2'd2
// Walker rule only, never in a maintenance request
`define HW_L2_SCOPE_SWEEP     2'd3

// -----------------------------------------------------------------------------
// SECDED (72,64) rows
// -----------------------------------------------------------------------------
`define HW_L2_ECC_WORDS       8
`define HW_L2_ECC_DATA_W      64
`define HW_L2_ECC_CHECK_W     8
`define HW_L2_ECC_ROW_W       576

`endif
