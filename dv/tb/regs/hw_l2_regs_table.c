// =============================================================================
// hw_l2_regs_table.c : register table printed from the C header
// =============================================================================

#include <stdint.h>
#include <stdio.h>

#include "hw_l2_regs.h"

// -----------------------------------------------------------------------------
// Writable fields of each register
// -----------------------------------------------------------------------------
#define RW_NONE          0u
#define RW_IRQ_ENABLE    (HW_L2_IRQ_ENABLE_MAINT_DONE_MASK | HW_L2_IRQ_ENABLE_UNCORR_ERR_MASK)
#define RW_MAINT_CTRL    (HW_L2_MAINT_CTRL_OP_MASK | HW_L2_MAINT_CTRL_SCOPE_MASK)
#define RW_MAINT_SET     (HW_L2_MAINT_SET_SET_MASK | HW_L2_MAINT_SET_BANK_MASK)
#define RW_MAINT_WAY     HW_L2_MAINT_WAY_WAY_MASK
#define RW_MAINT_BASE_L  HW_L2_MAINT_BASE_L_ADDR_MASK
#define RW_MAINT_BASE_H  HW_L2_MAINT_BASE_H_ADDR_MASK
#define RW_MAINT_LIMIT_L HW_L2_MAINT_LIMIT_L_ADDR_MASK
#define RW_MAINT_LIMIT_H HW_L2_MAINT_LIMIT_H_ADDR_MASK
#define RW_MAINT_PART    HW_L2_MAINT_PART_PART_MASK
#define RW_REQ_RESERVE   HW_L2_REQ_RESERVE_ENTRIES_MASK
#define RW_REG_BURST     HW_L2_REG_BURST_LINES_MASK
#define RW_EPOCH_LENGTH  HW_L2_EPOCH_LENGTH_CYCLES_MASK
#define RW_ALLOC_CTRL    (HW_L2_ALLOC_CTRL_ENABLE_MASK | HW_L2_ALLOC_CTRL_MODE_MASK)
#define RW_PART_SHADOW   HW_L2_WAY_MASK_MASK
#define RW_PART_CTRL \
    (HW_L2_PART_CTRL_LATENCY_MASK | HW_L2_PART_CTRL_STRICT_MASK | HW_L2_PART_CTRL_WEIGHT_MASK)
#define RW_PART_MSHR      (HW_L2_PART_MSHR_MIN_MASK | HW_L2_PART_MSHR_MAX_MASK)
#define RW_PART_REQ_LIMIT HW_L2_PART_REQ_LIMIT_LIMIT_MASK
#define RW_PART_BW        (HW_L2_PART_BW_MIN_MASK | HW_L2_PART_BW_MAX_MASK)
#define RW_PART_ALLOC     (HW_L2_PART_ALLOC_FLOOR_MASK | HW_L2_PART_ALLOC_CEILING_MASK)
#define RW_MON_CTRL       (HW_L2_MON_CTRL_ENABLE_MASK | HW_L2_MON_CTRL_PART_MASK)

// -----------------------------------------------------------------------------
// Register lists
// -----------------------------------------------------------------------------
#define GLOBAL_REGISTERS(X)                          \
    X(VERSION, RW_NONE)                              \
    X(PARAM_CACHE, RW_NONE)                          \
    X(PARAM_MISS, RW_NONE)                           \
    X(PARAM_PORT, RW_NONE)                           \
    X(PARAM_EPOCH, RW_NONE)                          \
    X(STATUS, RW_NONE)                               \
    X(IRQ_ENABLE, RW_IRQ_ENABLE)                     \
    X(MAINT_CTRL, RW_MAINT_CTRL)                     \
    X(MAINT_STATUS, RW_NONE)                         \
    X(MAINT_SET, RW_MAINT_SET)                       \
    X(MAINT_WAY, RW_MAINT_WAY)                       \
    X(MAINT_BASE_L, RW_MAINT_BASE_L)                 \
    X(MAINT_BASE_H, RW_MAINT_BASE_H)                 \
    X(MAINT_LIMIT_L, RW_MAINT_LIMIT_L)               \
    X(MAINT_LIMIT_H, RW_MAINT_LIMIT_H)               \
    X(MAINT_PART, RW_MAINT_PART)                     \
    X(ECC_ERR_ADDR_L, RW_NONE)                       \
    X(ECC_ERR_ADDR_H, RW_NONE)                       \
    X(ECC_ERR_LOC, RW_NONE)                          \
    X(ECC_ERR_COUNT, RW_NONE)                        \
    X(ECC_CORR_COUNT, RW_NONE)                       \
    X(MEM_WERR_ADDR_L, RW_NONE)                      \
    X(MEM_WERR_ADDR_H, RW_NONE)                      \
    X(MEM_WERR_RESP, RW_NONE)                        \
    X(MEM_WERR_COUNT, RW_NONE)                       \
    X(REQ_RESERVE, RW_REQ_RESERVE)                   \
    X(REG_BURST, RW_REG_BURST)                       \
    X(EPOCH_LENGTH, RW_EPOCH_LENGTH)                 \
    X(EPOCH_COUNT, RW_NONE)                          \
    X(ALLOC_CTRL, RW_ALLOC_CTRL)                     \
    X(ALLOC_STATUS, RW_NONE)                         \
    X(ALLOC_APPLY, RW_NONE)                          \
    X(MASK_COMMIT, RW_NONE)

#define PARTITION_REGISTERS(X)                       \
    X(ALLOC_RESULT, RW_NONE)                         \
    X(PART_MASK, RW_NONE)                            \
    X(PART_SHADOW, RW_PART_SHADOW)                   \
    X(PART_CTRL, RW_PART_CTRL)                       \
    X(PART_MSHR, RW_PART_MSHR)                       \
    X(PART_REQ_LIMIT, RW_PART_REQ_LIMIT)             \
    X(PART_BW, RW_PART_BW)                           \
    X(PART_ALLOC, RW_PART_ALLOC)                     \
    X(CNT_OCCUPANCY, RW_NONE)                        \
    X(CNT_ACCESSES, RW_NONE)                         \
    X(CNT_MISSES, RW_NONE)                           \
    X(CNT_MEM_BYTES, RW_NONE)

#define GROUP_REGISTERS(X)                           \
    X(MON_CTRL, RW_MON_CTRL)                         \
    X(MON_ACCESSES, RW_NONE)                         \
    X(MON_ACCESSES_SNAP, RW_NONE)

#define POSITION_REGISTERS(X)                        \
    X(MON_HITS, RW_NONE)                             \
    X(MON_HITS_SNAP, RW_NONE)

// One line per register: name, index, offset, reset value, writable bits
static void row(const char *name, unsigned index, uint32_t offset, uint32_t reset,
                uint32_t writable)
{
    printf("%-18s %3u 0x%04x 0x%08x 0x%08x\n", name, index, (unsigned)offset, (unsigned)reset,
           (unsigned)writable);
}

#define PRINT_GLOBAL(name, writable) \
    row(#name, 0u, HW_L2_##name, HW_L2_##name##_RESET, writable);
#define PRINT_PARTITION(name, writable) \
    row(#name, p, HW_L2_##name(p), HW_L2_##name##_RESET, writable);
#define PRINT_GROUP(name, writable) \
    row(#name, g, HW_L2_##name(g), HW_L2_##name##_RESET, writable);
#define PRINT_POSITION(name, writable) \
    row(#name, g * HW_L2_MAX_WAYS + k, HW_L2_##name(g, k), HW_L2_##name##_RESET, writable);

int main(void)
{
    row("ID", 0u, HW_L2_ID, HW_L2_ID_VALUE, RW_NONE);
    GLOBAL_REGISTERS(PRINT_GLOBAL)
    for (unsigned p = 0; p < HW_L2_MAX_PARTITIONS; p++) {
        PARTITION_REGISTERS(PRINT_PARTITION)
    }
    for (unsigned g = 0; g < HW_L2_NUM_GROUPS; g++) {
        GROUP_REGISTERS(PRINT_GROUP)
        for (unsigned k = 0; k < HW_L2_MAX_WAYS; k++) {
            POSITION_REGISTERS(PRINT_POSITION)
        }
    }
    return 0;
}
