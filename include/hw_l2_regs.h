// =============================================================================
// hw_l2_regs.h : Highworth-L2 register offsets and fields
// =============================================================================

#ifndef HW_L2_REGS_H
#define HW_L2_REGS_H

#include <stdint.h>

// -----------------------------------------------------------------------------
// Access macros
// -----------------------------------------------------------------------------
#define HW_L2_REG(base, offset) \
    (*(volatile uint32_t *)((uintptr_t)(base) + (uintptr_t)(offset)))
#define HW_L2_READ(base, offset)         (HW_L2_REG((base), (offset)))
#define HW_L2_WRITE(base, offset, value) (HW_L2_REG((base), (offset)) = (uint32_t)(value))

#define HW_L2_FIELD_GET(field, value) \
    (((uint32_t)(value) & field##_MASK) >> field##_SHIFT)
#define HW_L2_FIELD_PREP(field, value) \
    (((uint32_t)(value) << field##_SHIFT) & field##_MASK)
#define HW_L2_FIELD_SET(field, reg, value) \
    (((uint32_t)(reg) & ~field##_MASK) | HW_L2_FIELD_PREP(field, value))

// -----------------------------------------------------------------------------
// Fixed sizes
// -----------------------------------------------------------------------------
#define HW_L2_APB_SPAN              0x10000u
#define HW_L2_MAX_PARTITIONS        64u
#define HW_L2_MAX_WAYS              16u
#define HW_L2_NUM_GROUPS            4u
#define HW_L2_LINE_BYTES            64u

// -----------------------------------------------------------------------------
// Identity and build parameters
// -----------------------------------------------------------------------------
#define HW_L2_ID                    0x0000u
#define HW_L2_VERSION               0x0004u
#define HW_L2_PARAM_CACHE           0x0008u
#define HW_L2_PARAM_MISS            0x000Cu
#define HW_L2_PARAM_PORT            0x0010u
#define HW_L2_PARAM_EPOCH           0x0014u

#define HW_L2_ID_VALUE              0x48574C32u

#define HW_L2_VERSION_MINOR_SHIFT   0u
#define HW_L2_VERSION_MINOR_MASK    0x000000FFu
#define HW_L2_VERSION_MAJOR_SHIFT   8u
#define HW_L2_VERSION_MAJOR_MASK    0x0000FF00u
#define HW_L2_VERSION_RESET         0x00000100u

#define HW_L2_PARAM_CACHE_BANKS_SHIFT        0u
#define HW_L2_PARAM_CACHE_BANKS_MASK         0x000000FFu
#define HW_L2_PARAM_CACHE_WAYS_SHIFT         8u
#define HW_L2_PARAM_CACHE_WAYS_MASK          0x0000FF00u
#define HW_L2_PARAM_CACHE_PARTITIONS_SHIFT   16u
#define HW_L2_PARAM_CACHE_PARTITIONS_MASK    0x00FF0000u
#define HW_L2_PARAM_CACHE_SAMPLED_SETS_SHIFT 24u
#define HW_L2_PARAM_CACHE_SAMPLED_SETS_MASK  0xFF000000u
#define HW_L2_PARAM_CACHE_RESET              0x20401004u

#define HW_L2_PARAM_MISS_SET_BITS_SHIFT      0u
#define HW_L2_PARAM_MISS_SET_BITS_MASK       0x000000FFu
#define HW_L2_PARAM_MISS_MSHRS_SHIFT         8u
#define HW_L2_PARAM_MISS_MSHRS_MASK          0x0000FF00u
#define HW_L2_PARAM_MISS_TARGETS_SHIFT       16u
#define HW_L2_PARAM_MISS_TARGETS_MASK        0x00FF0000u
#define HW_L2_PARAM_MISS_WBB_SHIFT           24u
#define HW_L2_PARAM_MISS_WBB_MASK            0xFF000000u
#define HW_L2_PARAM_MISS_RESET               0x1004100Au

#define HW_L2_PARAM_PORT_REQ_ENTRIES_SHIFT   0u
#define HW_L2_PARAM_PORT_REQ_ENTRIES_MASK    0x0000FFFFu
#define HW_L2_PARAM_PORT_ADDR_WIDTH_SHIFT    16u
#define HW_L2_PARAM_PORT_ADDR_WIDTH_MASK     0x00FF0000u
#define HW_L2_PARAM_PORT_GROUPS_SHIFT        24u
#define HW_L2_PARAM_PORT_GROUPS_MASK         0xFF000000u
#define HW_L2_PARAM_PORT_RESET               0x04280080u

#define HW_L2_PARAM_EPOCH_CYCLES_SHIFT       0u
#define HW_L2_PARAM_EPOCH_CYCLES_MASK        0xFFFFFFFFu
#define HW_L2_PARAM_EPOCH_RESET              0x00100000u

// -----------------------------------------------------------------------------
// Status and interrupt
// -----------------------------------------------------------------------------
#define HW_L2_STATUS                0x0020u
#define HW_L2_IRQ_ENABLE            0x0024u

#define HW_L2_STATUS_MAINT_DONE_SHIFT   0u
#define HW_L2_STATUS_MAINT_DONE_MASK    0x00000001u
#define HW_L2_STATUS_UNCORR_ERR_SHIFT   1u
#define HW_L2_STATUS_UNCORR_ERR_MASK    0x00000002u
#define HW_L2_STATUS_INIT_DONE_SHIFT    8u
#define HW_L2_STATUS_INIT_DONE_MASK     0x00000100u
#define HW_L2_STATUS_RESET              0x00000000u

#define HW_L2_IRQ_ENABLE_MAINT_DONE_SHIFT 0u
#define HW_L2_IRQ_ENABLE_MAINT_DONE_MASK  0x00000001u
#define HW_L2_IRQ_ENABLE_UNCORR_ERR_SHIFT 1u
#define HW_L2_IRQ_ENABLE_UNCORR_ERR_MASK  0x00000002u
#define HW_L2_IRQ_ENABLE_RESET            0x00000000u

// -----------------------------------------------------------------------------
// Maintenance
// -----------------------------------------------------------------------------
#define HW_L2_MAINT_CTRL            0x0040u
#define HW_L2_MAINT_STATUS          0x0044u
#define HW_L2_MAINT_SET             0x0048u
#define HW_L2_MAINT_WAY             0x004Cu
#define HW_L2_MAINT_BASE_L          0x0050u
#define HW_L2_MAINT_BASE_H          0x0054u
#define HW_L2_MAINT_LIMIT_L         0x0058u
#define HW_L2_MAINT_LIMIT_H         0x005Cu
#define HW_L2_MAINT_PART            0x0060u

#define HW_L2_MAINT_CTRL_OP_SHIFT       0u
#define HW_L2_MAINT_CTRL_OP_MASK        0x00000003u
#define HW_L2_MAINT_CTRL_SCOPE_SHIFT    4u
#define HW_L2_MAINT_CTRL_SCOPE_MASK     0x00000030u
#define HW_L2_MAINT_CTRL_START_SHIFT    31u
#define HW_L2_MAINT_CTRL_START_MASK     0x80000000u
#define HW_L2_MAINT_CTRL_RESET          0x00000000u

#define HW_L2_MAINT_OP_CLEAN            1u
#define HW_L2_MAINT_OP_INVALIDATE       2u
#define HW_L2_MAINT_OP_CLEAN_INVALIDATE 3u

#define HW_L2_MAINT_SCOPE_SET_WAY       0u
#define HW_L2_MAINT_SCOPE_RANGE         1u
#define HW_L2_MAINT_SCOPE_PARTITION     2u

#define HW_L2_MAINT_STATUS_BUSY_SHIFT       0u
#define HW_L2_MAINT_STATUS_BUSY_MASK        0x00000001u
#define HW_L2_MAINT_STATUS_SWEEP_BUSY_SHIFT 1u
#define HW_L2_MAINT_STATUS_SWEEP_BUSY_MASK  0x00000002u
#define HW_L2_MAINT_STATUS_RESET            0x00000000u

#define HW_L2_MAINT_SET_SET_SHIFT       0u
#define HW_L2_MAINT_SET_SET_MASK        0x0000FFFFu
#define HW_L2_MAINT_SET_BANK_SHIFT      16u
#define HW_L2_MAINT_SET_BANK_MASK       0x00030000u
#define HW_L2_MAINT_SET_RESET           0x00000000u

#define HW_L2_MAINT_WAY_WAY_SHIFT       0u
#define HW_L2_MAINT_WAY_WAY_MASK        0x0000000Fu
#define HW_L2_MAINT_WAY_RESET           0x00000000u

// Split addresses. The _L word holds bits 31:6 in place and the _H word the
// bits from 32 up at bit 0. Only ADDR_WIDTH - 32 bits of _H are implemented.
#define HW_L2_ADDR_L_SHIFT              6u
#define HW_L2_ADDR_L_MASK               0xFFFFFFC0u
#define HW_L2_ADDR_H_SHIFT              0u
#define HW_L2_ADDR_H_MASK               0x0000FFFFu
#define HW_L2_ADDR_TO_L(addr)           ((uint32_t)((uint64_t)(addr) & HW_L2_ADDR_L_MASK))
#define HW_L2_ADDR_TO_H(addr)           ((uint32_t)((uint64_t)(addr) >> 32) & HW_L2_ADDR_H_MASK)

// Upper address fields of the default build (ADDR_WIDTH 40)
#define HW_L2_MAINT_BASE_L_ADDR_SHIFT   6u
#define HW_L2_MAINT_BASE_L_ADDR_MASK    0xFFFFFFC0u
#define HW_L2_MAINT_BASE_L_RESET        0x00000000u
#define HW_L2_MAINT_BASE_H_ADDR_SHIFT   0u
#define HW_L2_MAINT_BASE_H_ADDR_MASK    0x000000FFu
#define HW_L2_MAINT_BASE_H_RESET        0x00000000u
#define HW_L2_MAINT_LIMIT_L_ADDR_SHIFT  6u
#define HW_L2_MAINT_LIMIT_L_ADDR_MASK   0xFFFFFFC0u
#define HW_L2_MAINT_LIMIT_L_RESET       0x00000000u
#define HW_L2_MAINT_LIMIT_H_ADDR_SHIFT  0u
#define HW_L2_MAINT_LIMIT_H_ADDR_MASK   0x000000FFu
#define HW_L2_MAINT_LIMIT_H_RESET       0x00000000u

#define HW_L2_MAINT_PART_PART_SHIFT     0u
#define HW_L2_MAINT_PART_PART_MASK      0x0000003Fu
#define HW_L2_MAINT_PART_RESET          0x00000000u

// -----------------------------------------------------------------------------
// Error logs
// -----------------------------------------------------------------------------
#define HW_L2_ECC_ERR_ADDR_L        0x0080u
#define HW_L2_ECC_ERR_ADDR_H        0x0084u
#define HW_L2_ECC_ERR_LOC           0x0088u
#define HW_L2_ECC_ERR_COUNT         0x008Cu
#define HW_L2_ECC_CORR_COUNT        0x0090u
#define HW_L2_MEM_WERR_ADDR_L       0x00A0u
#define HW_L2_MEM_WERR_ADDR_H       0x00A4u
#define HW_L2_MEM_WERR_RESP         0x00A8u
#define HW_L2_MEM_WERR_COUNT        0x00ACu

// Every counter of the map is one 32-bit COUNT field
#define HW_L2_COUNT_SHIFT               0u
#define HW_L2_COUNT_MASK                0xFFFFFFFFu

#define HW_L2_ECC_ERR_ADDR_L_RESET      0x00000000u
#define HW_L2_ECC_ERR_ADDR_H_RESET      0x00000000u
#define HW_L2_ECC_ERR_LOC_RESET         0x00000000u
#define HW_L2_ECC_ERR_COUNT_RESET       0x00000000u
#define HW_L2_ECC_CORR_COUNT_RESET      0x00000000u
#define HW_L2_MEM_WERR_ADDR_L_RESET     0x00000000u
#define HW_L2_MEM_WERR_ADDR_H_RESET     0x00000000u
#define HW_L2_MEM_WERR_RESP_RESET       0x00000000u
#define HW_L2_MEM_WERR_COUNT_RESET      0x00000000u

#define HW_L2_ECC_ERR_LOC_SET_SHIFT     0u
#define HW_L2_ECC_ERR_LOC_SET_MASK      0x0000FFFFu
#define HW_L2_ECC_ERR_LOC_BANK_SHIFT    16u
#define HW_L2_ECC_ERR_LOC_BANK_MASK     0x00030000u
#define HW_L2_ECC_ERR_LOC_WAY_SHIFT     24u
#define HW_L2_ECC_ERR_LOC_WAY_MASK      0x0F000000u

#define HW_L2_MEM_WERR_RESP_RESP_SHIFT  0u
#define HW_L2_MEM_WERR_RESP_RESP_MASK   0x00000003u

// -----------------------------------------------------------------------------
// Request reserve, regulator and epoch
// -----------------------------------------------------------------------------
#define HW_L2_REQ_RESERVE           0x00C0u
#define HW_L2_REG_BURST             0x00C4u
#define HW_L2_EPOCH_LENGTH          0x00C8u
#define HW_L2_EPOCH_COUNT           0x00CCu

#define HW_L2_REQ_RESERVE_ENTRIES_SHIFT 0u
#define HW_L2_REQ_RESERVE_ENTRIES_MASK  0x000000FFu
#define HW_L2_REQ_RESERVE_RESET         0x00000008u

#define HW_L2_REG_BURST_LINES_SHIFT     0u
#define HW_L2_REG_BURST_LINES_MASK      0x000000FFu
#define HW_L2_REG_BURST_RESET           0x00000008u

#define HW_L2_EPOCH_LENGTH_CYCLES_SHIFT 0u
#define HW_L2_EPOCH_LENGTH_CYCLES_MASK  0xFFFFFFFFu
#define HW_L2_EPOCH_LENGTH_MIN          256u
#define HW_L2_EPOCH_LENGTH_RESET        0x00100000u

#define HW_L2_EPOCH_COUNT_RESET         0x00000000u

// -----------------------------------------------------------------------------
// Allocator and mask commit
// -----------------------------------------------------------------------------
#define HW_L2_ALLOC_CTRL            0x0100u
#define HW_L2_ALLOC_STATUS          0x0104u
#define HW_L2_ALLOC_APPLY           0x0108u
#define HW_L2_MASK_COMMIT           0x0110u

#define HW_L2_ALLOC_CTRL_ENABLE_SHIFT   0u
#define HW_L2_ALLOC_CTRL_ENABLE_MASK    0x00000001u
#define HW_L2_ALLOC_CTRL_MODE_SHIFT     1u
#define HW_L2_ALLOC_CTRL_MODE_MASK      0x00000002u
#define HW_L2_ALLOC_CTRL_RESET          0x00000000u

#define HW_L2_ALLOC_MODE_SOFTWARE       0u
#define HW_L2_ALLOC_MODE_AUTOMATIC      1u

#define HW_L2_ALLOC_STATUS_RESULT_READY_SHIFT 0u
#define HW_L2_ALLOC_STATUS_RESULT_READY_MASK  0x00000001u
#define HW_L2_ALLOC_STATUS_INFEASIBLE_SHIFT   1u
#define HW_L2_ALLOC_STATUS_INFEASIBLE_MASK    0x00000002u
#define HW_L2_ALLOC_STATUS_RUNNING_SHIFT      2u
#define HW_L2_ALLOC_STATUS_RUNNING_MASK       0x00000004u
#define HW_L2_ALLOC_STATUS_RESET              0x00000000u

#define HW_L2_ALLOC_APPLY_APPLY_SHIFT   0u
#define HW_L2_ALLOC_APPLY_APPLY_MASK    0x00000001u
#define HW_L2_ALLOC_APPLY_RESET         0x00000000u

#define HW_L2_MASK_COMMIT_COMMIT_SHIFT  0u
#define HW_L2_MASK_COMMIT_COMMIT_MASK   0x00000001u
#define HW_L2_MASK_COMMIT_PENDING_SHIFT 1u
#define HW_L2_MASK_COMMIT_PENDING_MASK  0x00000002u
#define HW_L2_MASK_COMMIT_RESET         0x00000000u

// Allocator results, one word per partition
#define HW_L2_ALLOC_RESULT_BASE     0x0400u
#define HW_L2_ALLOC_RESULT(p)       (HW_L2_ALLOC_RESULT_BASE + 4u * (uint32_t)(p))
#define HW_L2_ALLOC_RESULT_RESET    0x00000000u

// Way masks of ALLOC_RESULT, PART_MASK and PART_SHADOW (NUM_WAYS bits)
#define HW_L2_WAY_MASK_SHIFT        0u
#define HW_L2_WAY_MASK_MASK         0x0000FFFFu

// -----------------------------------------------------------------------------
// Partition configuration table
// -----------------------------------------------------------------------------
#define HW_L2_PART_BASE             0x1000u
#define HW_L2_PART_STRIDE           0x20u
#define HW_L2_PART_ROW(p)           (HW_L2_PART_BASE + HW_L2_PART_STRIDE * (uint32_t)(p))

#define HW_L2_PART_MASK(p)          (HW_L2_PART_ROW(p) + 0x00u)
#define HW_L2_PART_SHADOW(p)        (HW_L2_PART_ROW(p) + 0x04u)
#define HW_L2_PART_CTRL(p)          (HW_L2_PART_ROW(p) + 0x08u)
#define HW_L2_PART_MSHR(p)          (HW_L2_PART_ROW(p) + 0x0Cu)
#define HW_L2_PART_REQ_LIMIT(p)     (HW_L2_PART_ROW(p) + 0x10u)
#define HW_L2_PART_BW(p)            (HW_L2_PART_ROW(p) + 0x14u)
#define HW_L2_PART_ALLOC(p)         (HW_L2_PART_ROW(p) + 0x18u)

#define HW_L2_PART_MASK_RESET       0x0000FFFFu
#define HW_L2_PART_SHADOW_RESET     0x0000FFFFu

#define HW_L2_PART_CTRL_LATENCY_SHIFT   0u
#define HW_L2_PART_CTRL_LATENCY_MASK    0x00000001u
#define HW_L2_PART_CTRL_STRICT_SHIFT    1u
#define HW_L2_PART_CTRL_STRICT_MASK     0x00000002u
#define HW_L2_PART_CTRL_WEIGHT_SHIFT    8u
#define HW_L2_PART_CTRL_WEIGHT_MASK     0x00000F00u
#define HW_L2_PART_CTRL_RESET           0x00000100u

#define HW_L2_PART_MSHR_MIN_SHIFT       0u
#define HW_L2_PART_MSHR_MIN_MASK        0x000000FFu
#define HW_L2_PART_MSHR_MAX_SHIFT       8u
#define HW_L2_PART_MSHR_MAX_MASK        0x0000FF00u
#define HW_L2_PART_MSHR_RESET           0x00001000u

#define HW_L2_PART_REQ_LIMIT_LIMIT_SHIFT 0u
#define HW_L2_PART_REQ_LIMIT_LIMIT_MASK  0x000000FFu
#define HW_L2_PART_REQ_LIMIT_MIN         3u
#define HW_L2_PART_REQ_LIMIT_RESET       0x00000080u

#define HW_L2_PART_BW_MIN_SHIFT         0u
#define HW_L2_PART_BW_MIN_MASK          0x000001FFu
#define HW_L2_PART_BW_MAX_SHIFT         16u
#define HW_L2_PART_BW_MAX_MASK          0x01FF0000u
#define HW_L2_PART_BW_FULL_SHARE        256u
#define HW_L2_PART_BW_RESET             0x01000000u

#define HW_L2_PART_ALLOC_FLOOR_SHIFT    0u
#define HW_L2_PART_ALLOC_FLOOR_MASK     0x0000001Fu
#define HW_L2_PART_ALLOC_CEILING_SHIFT  8u
#define HW_L2_PART_ALLOC_CEILING_MASK   0x00001F00u
#define HW_L2_PART_ALLOC_RESET          0x00001000u

// -----------------------------------------------------------------------------
// Partition counters
// -----------------------------------------------------------------------------
#define HW_L2_CNT_BASE              0x2000u
#define HW_L2_CNT_STRIDE            0x10u
#define HW_L2_CNT_ROW(p)            (HW_L2_CNT_BASE + HW_L2_CNT_STRIDE * (uint32_t)(p))

#define HW_L2_CNT_OCCUPANCY(p)      (HW_L2_CNT_ROW(p) + 0x0u)
#define HW_L2_CNT_ACCESSES(p)       (HW_L2_CNT_ROW(p) + 0x4u)
#define HW_L2_CNT_MISSES(p)         (HW_L2_CNT_ROW(p) + 0x8u)
#define HW_L2_CNT_MEM_BYTES(p)      (HW_L2_CNT_ROW(p) + 0xCu)

#define HW_L2_CNT_OCCUPANCY_RESET   0x00000000u
#define HW_L2_CNT_ACCESSES_RESET    0x00000000u
#define HW_L2_CNT_MISSES_RESET      0x00000000u
#define HW_L2_CNT_MEM_BYTES_RESET   0x00000000u

// -----------------------------------------------------------------------------
// Monitor groups
// -----------------------------------------------------------------------------
#define HW_L2_MON_BASE              0x3000u
#define HW_L2_MON_STRIDE            0x100u
#define HW_L2_MON_ROW(g)            (HW_L2_MON_BASE + HW_L2_MON_STRIDE * (uint32_t)(g))

#define HW_L2_MON_CTRL(g)           (HW_L2_MON_ROW(g) + 0x00u)
#define HW_L2_MON_ACCESSES(g)       (HW_L2_MON_ROW(g) + 0x04u)
#define HW_L2_MON_ACCESSES_SNAP(g)  (HW_L2_MON_ROW(g) + 0x08u)
#define HW_L2_MON_HITS(g, k)        (HW_L2_MON_ROW(g) + 0x40u + 4u * (uint32_t)(k))
#define HW_L2_MON_HITS_SNAP(g, k)   (HW_L2_MON_ROW(g) + 0x80u + 4u * (uint32_t)(k))

#define HW_L2_MON_CTRL_ENABLE_SHIFT 0u
#define HW_L2_MON_CTRL_ENABLE_MASK  0x00000001u
#define HW_L2_MON_CTRL_PART_SHIFT   8u
#define HW_L2_MON_CTRL_PART_MASK    0x00003F00u
#define HW_L2_MON_CTRL_RESET        0x00000000u

#define HW_L2_MON_ACCESSES_RESET       0x00000000u
#define HW_L2_MON_ACCESSES_SNAP_RESET  0x00000000u
#define HW_L2_MON_HITS_RESET           0x00000000u
#define HW_L2_MON_HITS_SNAP_RESET      0x00000000u

#endif
