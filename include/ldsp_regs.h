#ifndef LDSP_REGS_H
#define LDSP_REGS_H

#include <stdint.h>

/* APB REGISTER OFFSETS */
#define LDSP_ID             0x000u
#define LDSP_CTRL           0x004u
#define LDSP_STATUS         0x008u
#define LDSP_BOOT           0x00cu
#define LDSP_PC             0x010u
#define LDSP_IRQ            0x014u
#define LDSP_ELOG_INFO      0x020u
#define LDSP_ELOG_ADDR      0x024u
#define LDSP_ELOG_PC        0x028u
#define LDSP_ELOG_CLR       0x02cu
#define LDSP_TREC_INFO      0x030u
#define LDSP_TREC_ADDR      0x034u
#define LDSP_TREC_PC        0x038u
#define LDSP_ERRCNT(a)      (0x040u + 4u * (uint32_t)(a))
#define LDSP_CYCLES         0x080u
#define LDSP_BUNDLES        0x084u
#define LDSP_MACBUSY        0x088u
#define LDSP_STALLS         0x08cu
#define LDSP_REPLAYS        0x090u

#define LDSP_SCRUB_CTRL     0x0a0u
#define LDSP_SCRUB_STAT     0x0a4u
#define LDSP_SCRUB_PASS     0x0a8u
#define LDSP_INJ_ARRAY      0x0c0u
#define LDSP_INJ_INDEX      0x0c4u
#define LDSP_INJ_MASK0      0x0c8u
#define LDSP_INJ_MASK1      0x0ccu
#define LDSP_INJ_ARM        0x0d0u

#define LDSP_ID_VALUE       0x4c445350u

/* CTRL */
#define LDSP_CTRL_RUN       (1u << 0)
#define LDSP_CTRL_HALT      (1u << 1)

/* STATUS */
#define LDSP_STATUS_HALTED         (1u << 0)
#define LDSP_STATUS_FATAL          (1u << 1)
#define LDSP_STATUS_ERRIRQ         (1u << 2)
#define LDSP_STATUS_IN_TRAP_ENTRY  (1u << 3)

/* BOOT AND PC */
#define LDSP_BOOT_MASK      0x00007ffcu
#define LDSP_PC_MASK        0x00007fffu
#define LDSP_IRQ_MASK       0x000000ffu

/* ELOG_INFO AND TREC_INFO */
#define LDSP_INFO_VALID           (1u << 0)
#define LDSP_INFO_OVERFLOW        (1u << 1)
#define LDSP_INFO_UE              (1u << 2)
#define LDSP_INFO_ARRAY_SHIFT     4
#define LDSP_INFO_ARRAY_MASK      (0xfu << LDSP_INFO_ARRAY_SHIFT)
#define LDSP_INFO_SOURCE_SHIFT    8
#define LDSP_INFO_SOURCE_MASK     (0x7u << LDSP_INFO_SOURCE_SHIFT)
#define LDSP_INFO_SLOT_SHIFT      12
#define LDSP_INFO_SLOT_MASK       (0x3u << LDSP_INFO_SLOT_SHIFT)
#define LDSP_INFO_SYNDROME_SHIFT  16
#define LDSP_INFO_SYNDROME_MASK   (0xffu << LDSP_INFO_SYNDROME_SHIFT)

#define LDSP_INFO_ARRAY(v)     (((v) & LDSP_INFO_ARRAY_MASK) >> LDSP_INFO_ARRAY_SHIFT)
#define LDSP_INFO_SOURCE(v)    (((v) & LDSP_INFO_SOURCE_MASK) >> LDSP_INFO_SOURCE_SHIFT)
#define LDSP_INFO_SLOT(v)      (((v) & LDSP_INFO_SLOT_MASK) >> LDSP_INFO_SLOT_SHIFT)
#define LDSP_INFO_SYNDROME(v)  (((v) & LDSP_INFO_SYNDROME_MASK) >> LDSP_INFO_SYNDROME_SHIFT)

/* ELOG_CLR */
#define LDSP_ELOG_CLR_LOG     (1u << 0)
#define LDSP_ELOG_CLR_TREC    (1u << 1)
#define LDSP_ELOG_CLR_ERRIRQ  (1u << 2)

/* SCRUB_CTRL, a write also clears the SCRUB_STAT flags */
#define LDSP_SCRUB_DEN             (1u << 0)
#define LDSP_SCRUB_PEN             (1u << 1)
#define LDSP_SCRUB_INTERVAL_SHIFT  16
#define LDSP_SCRUB_INTERVAL_MASK   (0xffffu << LDSP_SCRUB_INTERVAL_SHIFT)
#define LDSP_SCRUB_INTERVAL(n)     (((uint32_t)(n) << LDSP_SCRUB_INTERVAL_SHIFT) & LDSP_SCRUB_INTERVAL_MASK)

/* SCRUB_STAT */
#define LDSP_SCRUB_DPOS_MASK       0x00003fffu
#define LDSP_SCRUB_PPOS_SHIFT      16
#define LDSP_SCRUB_PPOS_MASK       (0x3ffu << LDSP_SCRUB_PPOS_SHIFT)
#define LDSP_SCRUB_DFIX            (1u << 28)
#define LDSP_SCRUB_PFIX            (1u << 29)
#define LDSP_SCRUB_DUE             (1u << 30)
#define LDSP_SCRUB_PUE             (1u << 31)
#define LDSP_SCRUB_DPOS(v)         ((v) & LDSP_SCRUB_DPOS_MASK)
#define LDSP_SCRUB_PPOS(v)         (((v) & LDSP_SCRUB_PPOS_MASK) >> LDSP_SCRUB_PPOS_SHIFT)

/* SCRUB_PASS, each count wraps modulo 2^16, a write clears both */
#define LDSP_SCRUB_DPASS(v)        ((v) & 0xffffu)
#define LDSP_SCRUB_PPASS(v)        (((v) >> 16) & 0xffffu)

/* INJ_ARRAY, INJ_INDEX AND INJ_ARM */
#define LDSP_INJ_ARRAY_MASK        0x0000000fu
#define LDSP_INJ_MASK2_SHIFT       8
#define LDSP_INJ_MASK2_MASK        (0xffu << LDSP_INJ_MASK2_SHIFT)
#define LDSP_INJ_INDEX_MASK        0x0000ffffu
#define LDSP_INJ_ARMED             (1u << 0)

/* INJ_INDEX per array */
#define LDSP_INJ_FBUF_INDEX(entry, word)   ((uint32_t)(entry) * 2u + (uint32_t)(word))
#define LDSP_INJ_PIPE_INDEX(unit, stage)   ((uint32_t)(unit) * 8u + (uint32_t)(stage))
#define LDSP_INJ_STBUF_INDEX(entry, field) ((uint32_t)(entry) * 16u + (uint32_t)(field))
#define LDSP_INJ_CTRL_SCRATCH  17u
#define LDSP_INJ_CTRL_PC       18u

/* Parity register units and stages for LDSP_INJ_PIPE_INDEX */
#define LDSP_PIPE_BUNDLE  0u
#define LDSP_PIPE_SB      1u
#define LDSP_PIPE_LS      2u
#define LDSP_PIPE_VM      3u
#define LDSP_PIPE_VA      4u
#define LDSP_STAGE_R      0u
#define LDSP_STAGE_E1     1u
#define LDSP_STAGE_E2     2u
#define LDSP_STAGE_E3     3u
#define LDSP_STAGE_C      4u

/* ARRAY CODES */
#define LDSP_ARR_NONE    0u
#define LDSP_ARR_PTCM    1u
#define LDSP_ARR_FBUF    2u
#define LDSP_ARR_PIPE    3u
#define LDSP_ARR_SRF     4u
#define LDSP_ARR_VRF     5u
#define LDSP_ARR_ACC     6u
#define LDSP_ARR_DTCM    7u
#define LDSP_ARR_STBUF   8u
#define LDSP_ARR_CTRL    9u
#define LDSP_NARRAYS     10u

/* SOURCE CODES */
#define LDSP_SRC_FETCH    0u
#define LDSP_SRC_OPERAND  1u
#define LDSP_SRC_LOAD     2u
#define LDSP_SRC_DRAIN    3u
#define LDSP_SRC_DMA      4u
#define LDSP_SRC_SCRUB    5u
#define LDSP_SRC_REPAIR   6u
#define LDSP_SRC_CHECK    7u

/* SLOT CODES */
#define LDSP_SLOT_SB  0u
#define LDSP_SLOT_LS  1u
#define LDSP_SLOT_VM  2u
#define LDSP_SLOT_VA  3u

/* ELOG_ADDR for the register files */
#define LDSP_ELOG_VRF_INDEX(reg, granule)  ((uint32_t)(reg) * 8u + (uint32_t)(granule))
#define LDSP_ELOG_ACC_INDEX(acc, lane)     ((uint32_t)(acc) * 16u + (uint32_t)(lane))

/* AXI MAP */
#define LDSP_AXI_DTCM_BASE  0x00000000u
#define LDSP_AXI_DTCM_SIZE  0x00010000u
#define LDSP_AXI_PTCM_BASE  0x00020000u
#define LDSP_AXI_PTCM_SIZE  0x00008000u

/* CONTROL REGISTERS, MFC and MTC index */
#define LDSP_CR_STATUS     0u
#define LDSP_CR_EPC        1u
#define LDSP_CR_CAUSE      2u
#define LDSP_CR_TVEC       3u
#define LDSP_CR_LS0        4u
#define LDSP_CR_LE0        5u
#define LDSP_CR_LC0        6u
#define LDSP_CR_LS1        7u
#define LDSP_CR_LE1        8u
#define LDSP_CR_LC1        9u
#define LDSP_CR_AM0        10u
#define LDSP_CR_AB0        11u
#define LDSP_CR_AL0        12u
#define LDSP_CR_AM1        13u
#define LDSP_CR_AB1        14u
#define LDSP_CR_AL1        15u
#define LDSP_CR_IRQEN      16u
#define LDSP_CR_IRQPEND    17u
#define LDSP_CR_ELOG_INFO  18u
#define LDSP_CR_ELOG_ADDR  19u
#define LDSP_CR_ELOG_PC    20u
#define LDSP_CR_TREC_INFO  21u
#define LDSP_CR_TREC_ADDR  22u
#define LDSP_CR_TREC_PC    23u
#define LDSP_CR_CYCLE      24u
#define LDSP_CR_SCRATCH    25u

#define LDSP_CR_STATUS_IE   (1u << 0)
#define LDSP_CR_STATUS_PIE  (1u << 1)

#define LDSP_AM_LINEAR       0u
#define LDSP_AM_CIRC         1u
#define LDSP_AM_BITREV       2u
#define LDSP_AM_WIDTH_SHIFT  4
#define LDSP_AM_WIDTH_MASK   (0xfu << LDSP_AM_WIDTH_SHIFT)

/* TRAP CAUSES */
#define LDSP_CAUSE_ILLEGAL  1u
#define LDSP_CAUSE_ADDRESS  2u
#define LDSP_CAUSE_TRAP     3u
#define LDSP_CAUSE_ECC      4u
#define LDSP_CAUSE_IRQ(line)  (0x80000000u | (16u + (uint32_t)(line)))
#define LDSP_CAUSE_CODE_MASK  0x1fu
#define LDSP_CAUSE_INTERRUPT  (1u << 31)

#endif
