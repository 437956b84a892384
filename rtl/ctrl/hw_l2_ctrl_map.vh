// =============================================================================
// hw_l2_ctrl_map.vh : register offsets and blocks of the APB space
// =============================================================================

`ifndef HW_L2_CTRL_MAP_VH
`define HW_L2_CTRL_MAP_VH

// -----------------------------------------------------------------------------
// Global registers
// -----------------------------------------------------------------------------
`define HW_L2_CTRL_ID 16'h0000
`define HW_L2_CTRL_VERSION 16'h0004
`define HW_L2_CTRL_PARAM_CACHE 16'h0008
`define HW_L2_CTRL_PARAM_MISS 16'h000C
`define HW_L2_CTRL_PARAM_PORT 16'h0010
`define HW_L2_CTRL_PARAM_EPOCH 16'h0014
`define HW_L2_CTRL_STATUS 16'h0020
`define HW_L2_CTRL_IRQ_ENABLE 16'h0024
`define HW_L2_CTRL_MAINT_CTRL 16'h0040
`define HW_L2_CTRL_MAINT_STATUS 16'h0044
`define HW_L2_CTRL_MAINT_SET 16'h0048
`define HW_L2_CTRL_MAINT_WAY 16'h004C
`define HW_L2_CTRL_MAINT_BASE_L 16'h0050
`define HW_L2_CTRL_MAINT_BASE_H 16'h0054
`define HW_L2_CTRL_MAINT_LIMIT_L 16'h0058
`define HW_L2_CTRL_MAINT_LIMIT_H 16'h005C
`define HW_L2_CTRL_MAINT_PART 16'h0060
`define HW_L2_CTRL_ECC_ERR_ADDR_L 16'h0080
`define HW_L2_CTRL_ECC_ERR_ADDR_H 16'h0084
`define HW_L2_CTRL_ECC_ERR_LOC 16'h0088
`define HW_L2_CTRL_ECC_ERR_COUNT 16'h008C
`define HW_L2_CTRL_ECC_CORR_COUNT 16'h0090
`define HW_L2_CTRL_MEM_WERR_ADDR_L 16'h00A0
`define HW_L2_CTRL_MEM_WERR_ADDR_H 16'h00A4
`define HW_L2_CTRL_MEM_WERR_RESP 16'h00A8
`define HW_L2_CTRL_MEM_WERR_COUNT 16'h00AC
`define HW_L2_CTRL_REQ_RESERVE 16'h00C0
`define HW_L2_CTRL_REG_BURST 16'h00C4
`define HW_L2_CTRL_EPOCH_LENGTH 16'h00C8
`define HW_L2_CTRL_EPOCH_COUNT 16'h00CC
`define HW_L2_CTRL_ALLOC_CTRL 16'h0100
`define HW_L2_CTRL_ALLOC_STATUS 16'h0104
`define HW_L2_CTRL_ALLOC_APPLY 16'h0108
`define HW_L2_CTRL_MASK_COMMIT 16'h0110

// -----------------------------------------------------------------------------
// Tables: block match on the upper address bits, row and word below
// -----------------------------------------------------------------------------
// Allocator results 0x0400 + 4p
`define HW_L2_CTRL_RESULT_TAG 8'h04
// Partition configuration 0x1000 + 0x20p + 4w
`define HW_L2_CTRL_PART_TAG 5'b00010
// Partition counters 0x2000 + 0x10p + 4w
`define HW_L2_CTRL_COUNTER_TAG 6'b001000
// Monitor groups 0x3000 + 0x100g
`define HW_L2_CTRL_MONITOR_TAG 6'b001100

// Words of a partition row
`define HW_L2_CTRL_ROW_W 3
`define HW_L2_CTRL_ROW_MASK 3'd0
`define HW_L2_CTRL_ROW_SHADOW 3'd1
`define HW_L2_CTRL_ROW_CTRL 3'd2
`define HW_L2_CTRL_ROW_MSHR 3'd3
`define HW_L2_CTRL_ROW_REQ_LIMIT 3'd4
`define HW_L2_CTRL_ROW_BW 3'd5
`define HW_L2_CTRL_ROW_ALLOC 3'd6
`define HW_L2_CTRL_ROW_UNMAPPED 3'd7

// Words of a monitor group row
`define HW_L2_CTRL_MON_W 6
`define HW_L2_CTRL_MON_CTRL 6'd0
`define HW_L2_CTRL_MON_ACCESSES 6'd1
`define HW_L2_CTRL_MON_ACC_SNAP 6'd2
`define HW_L2_CTRL_MON_HITS 6'd16
`define HW_L2_CTRL_MON_HITS_SNAP 6'd32

// Register map version
`define HW_L2_CTRL_ID_VALUE 32'h4857_4C32
`define HW_L2_CTRL_VERSION_VALUE 32'h0000_0100

`endif
