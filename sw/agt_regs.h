/* =============================================================================
 * agt_regs.h : Agouti-TM register map and unit conversions
 * ============================================================================= */

#ifndef AGT_REGS_H
#define AGT_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Sizes
 * ----------------------------------------------------------------------------- */
#define AGT_CLK_HZ              400000000u
#define AGT_NUM_CLASS           8u
#define AGT_NUM_SRC             4u
#define AGT_MAX_TIERS           32u
#define AGT_MAX_FLOWS           16384u
#define AGT_FRAME_GAP_BYTES     20u

/* -----------------------------------------------------------------------------
 * Global registers
 * ----------------------------------------------------------------------------- */
#define AGT_ID                  0x00000u
#define AGT_STATUS              0x00004u
#define AGT_IRQ_STATUS          0x00008u
#define AGT_IRQ_ENABLE          0x0000Cu
#define AGT_FLOW_COUNT          0x00010u
#define AGT_MTU                 0x00014u
#define AGT_SHARED_CELLS        0x00018u
#define AGT_PORT_MAX_RATE       0x0001Cu
#define AGT_PORT_MAX_BURST      0x00020u
#define AGT_FLUSH_CTRL          0x00024u
#define AGT_ECC_CORR_COUNT      0x00028u
#define AGT_FREE_CELLS          0x0002Cu
#define AGT_SHARED_USED         0x00030u
#define AGT_TIME                0x00034u
#define AGT_ERR_COUNT(e)        (0x00040u + 4u * (uint32_t)(e))
#define AGT_ECC_FATAL_COUNT     0x00080u
#define AGT_ECC_INJECT          0x00084u
#define AGT_ECC_CORR_CAPT       0x00088u
#define AGT_ECC_FATAL_CAPT      0x0008Cu
#define AGT_AUDIT_CTRL          0x000A0u
#define AGT_AUDIT_STATUS        0x000A4u
#define AGT_AUDIT_CELL          0x000A8u
#define AGT_AUDIT_COUNT         0x000ACu
#define AGT_AUDIT_FREE          0x000B0u
#define AGT_AUDIT_OWNED         0x000B4u
#define AGT_AUDIT_CHARGED       0x000B8u

#define AGT_ID_VALUE            0x41475401u

#define AGT_STATUS_INIT_DONE_SHIFT   0
#define AGT_STATUS_INIT_DONE_MASK    0x00000001u
#define AGT_STATUS_FATAL_SHIFT       1
#define AGT_STATUS_FATAL_MASK        0x00000002u
#define AGT_STATUS_FLUSH_BUSY_SHIFT  2
#define AGT_STATUS_FLUSH_BUSY_MASK   0x00000004u
#define AGT_STATUS_FLUSH_DONE_SHIFT  3
#define AGT_STATUS_FLUSH_DONE_MASK   0x00000008u

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define AGT_IRQ_ECC_CORR_SHIFT       0
#define AGT_IRQ_ECC_CORR_MASK        0x00000001u
#define AGT_IRQ_ECC_FATAL_SHIFT      1
#define AGT_IRQ_ECC_FATAL_MASK       0x00000002u
#define AGT_IRQ_FLUSH_DONE_SHIFT     2
#define AGT_IRQ_FLUSH_DONE_MASK      0x00000004u
#define AGT_IRQ_AUDIT_SHIFT          3
#define AGT_IRQ_AUDIT_MASK           0x00000008u
#define AGT_IRQ_AUDIT_DONE_SHIFT     4
#define AGT_IRQ_AUDIT_DONE_MASK      0x00000010u

#define AGT_FLOW_COUNT_SHIFT         0
#define AGT_FLOW_COUNT_MASK          0x00007FFFu
#define AGT_MTU_SHIFT                0
#define AGT_MTU_MASK                 0x00003FFFu
#define AGT_MTU_RESET                9216u
#define AGT_SHARED_CELLS_SHIFT       0
#define AGT_SHARED_CELLS_MASK        0x00003FFFu
#define AGT_PORT_MAX_RATE_SHIFT      0
#define AGT_PORT_MAX_RATE_MASK       0x000FFFFFu
#define AGT_PORT_MAX_BURST_SHIFT     0
#define AGT_PORT_MAX_BURST_MASK      0x000FFFFFu
#define AGT_FREE_CELLS_SHIFT         0
#define AGT_FREE_CELLS_MASK          0x00003FFFu
#define AGT_SHARED_USED_SHIFT        0
#define AGT_SHARED_USED_MASK         0x00003FFFu

#define AGT_FLUSH_CTRL_FLOW_SHIFT    0
#define AGT_FLUSH_CTRL_FLOW_MASK     0x00003FFFu
#define AGT_FLUSH_CTRL_MODE_SHIFT    16
#define AGT_FLUSH_CTRL_MODE_MASK     0x00010000u
#define AGT_FLUSH_DISCARD            0u
#define AGT_FLUSH_DRAIN              1u

/* Memory numbers of ECC_INJECT and the capture registers */
#define AGT_MEM_FREE_LIST            0u
#define AGT_MEM_CELL_LINK            1u
#define AGT_MEM_FLOW_RECORD          2u
#define AGT_MEM_PACKET_NEXT          3u
#define AGT_MEM_TIER_NODE            4u
#define AGT_MEM_WHEEL_NODE           5u
#define AGT_MEM_WHEEL_SLOT           6u

/* ECC_INJECT: one-shot flips of the next write of memory MEM */
#define AGT_ECC_INJECT_MEM_SHIFT     0
#define AGT_ECC_INJECT_MEM_MASK      0x00000007u
#define AGT_ECC_INJECT_DOUBLE_SHIFT  7
#define AGT_ECC_INJECT_DOUBLE_MASK   0x00000080u
#define AGT_ECC_INJECT_BIT_SHIFT     8
#define AGT_ECC_INJECT_BIT_MASK      0x00007F00u
#define AGT_ECC_INJECT_BIT2_SHIFT    16
#define AGT_ECC_INJECT_BIT2_MASK     0x007F0000u
#define AGT_ECC_INJECT_ARM_SHIFT     31
#define AGT_ECC_INJECT_ARM_MASK      0x80000000u

/* ECC_CORR_CAPT and ECC_FATAL_CAPT (VALID is write one to clear) */
#define AGT_ECC_CAPT_ADDR_SHIFT      0
#define AGT_ECC_CAPT_ADDR_MASK       0x00003FFFu
#define AGT_ECC_CAPT_SYNDROME_SHIFT  16
#define AGT_ECC_CAPT_SYNDROME_MASK   0x007F0000u
#define AGT_ECC_CAPT_MEM_SHIFT       24
#define AGT_ECC_CAPT_MEM_MASK        0x07000000u
#define AGT_ECC_CAPT_VALID_SHIFT     31
#define AGT_ECC_CAPT_VALID_MASK      0x80000000u

/* Cell audit */
#define AGT_AUDIT_CTRL_CHECK_SHIFT          0
#define AGT_AUDIT_CTRL_CHECK_MASK           0x00000001u
#define AGT_AUDIT_CTRL_IDLE_SHIFT           1
#define AGT_AUDIT_CTRL_IDLE_MASK            0x00000002u
#define AGT_AUDIT_STATUS_DOUBLE_FREE_SHIFT  0
#define AGT_AUDIT_STATUS_DOUBLE_FREE_MASK   0x00000001u
#define AGT_AUDIT_STATUS_DOUBLE_ALLOC_SHIFT 1
#define AGT_AUDIT_STATUS_DOUBLE_ALLOC_MASK  0x00000002u
#define AGT_AUDIT_STATUS_LOST_SHIFT         2
#define AGT_AUDIT_STATUS_LOST_MASK          0x00000004u
#define AGT_AUDIT_STATUS_CHECK_DONE_SHIFT   8
#define AGT_AUDIT_STATUS_CHECK_DONE_MASK    0x00000100u
#define AGT_AUDIT_CELL_CELL_SHIFT           0
#define AGT_AUDIT_CELL_CELL_MASK            0x00001FFFu
#define AGT_AUDIT_CELL_ALLOC_SHIFT          16
#define AGT_AUDIT_CELL_ALLOC_MASK           0x00010000u
#define AGT_AUDIT_CELL_VALID_SHIFT          31
#define AGT_AUDIT_CELL_VALID_MASK           0x80000000u
#define AGT_AUDIT_COUNT_FREES_SHIFT         0
#define AGT_AUDIT_COUNT_FREES_MASK          0x0000FFFFu
#define AGT_AUDIT_COUNT_ALLOCS_SHIFT        16
#define AGT_AUDIT_COUNT_ALLOCS_MASK         0xFFFF0000u
#define AGT_AUDIT_FREE_SHIFT                0
#define AGT_AUDIT_FREE_MASK                 0x00003FFFu
#define AGT_AUDIT_OWNED_SHIFT               0
#define AGT_AUDIT_OWNED_MASK                0x00003FFFu
#define AGT_AUDIT_CHARGED_SHIFT             0
#define AGT_AUDIT_CHARGED_MASK              0x0001FFFFu

/* Error codes of ERR_COUNT and the packet checks */
#define AGT_ERR_FLOW_RANGE           1u
#define AGT_ERR_FLOW_INVALID         2u
#define AGT_ERR_CLASS_DISABLED       3u
#define AGT_ERR_CLASS_MISMATCH       4u
#define AGT_ERR_FLUSHING             5u
#define AGT_ERR_LENGTH               6u
#define AGT_ERR_OVERLENGTH           7u
#define AGT_ERR_EARLY_LAST           8u
#define AGT_ERR_KEEP                 9u

/* -----------------------------------------------------------------------------
 * Class table
 * ----------------------------------------------------------------------------- */
#define AGT_CLASS_BASE(c)       (0x01000u + 0x40u * (uint32_t)(c))
#define AGT_CLASS_CFG(c)        (AGT_CLASS_BASE(c) + 0x00u)
#define AGT_MIN_CELLS(c)        (AGT_CLASS_BASE(c) + 0x04u)
#define AGT_HDRM_CELLS(c)       (AGT_CLASS_BASE(c) + 0x08u)
#define AGT_ECN_CELLS(c)        (AGT_CLASS_BASE(c) + 0x0Cu)
#define AGT_XON_OFFSET(c)       (AGT_CLASS_BASE(c) + 0x10u)
#define AGT_CONST_VALUE(c)      (AGT_CLASS_BASE(c) + 0x14u)
#define AGT_MIN_RATE(c)         (AGT_CLASS_BASE(c) + 0x18u)
#define AGT_MIN_BURST(c)        (AGT_CLASS_BASE(c) + 0x1Cu)
#define AGT_MAX_RATE(c)         (AGT_CLASS_BASE(c) + 0x20u)
#define AGT_MAX_BURST(c)        (AGT_CLASS_BASE(c) + 0x24u)
#define AGT_OCC_CELLS(c)        (AGT_CLASS_BASE(c) + 0x28u)
#define AGT_HDRM_USED(c)        (AGT_CLASS_BASE(c) + 0x2Cu)

#define AGT_CLASS_CFG_ENABLE_SHIFT       0
#define AGT_CLASS_CFG_ENABLE_MASK        0x00000001u
#define AGT_CLASS_CFG_PRIO_SHIFT         1
#define AGT_CLASS_CFG_PRIO_MASK          0x0000000Eu
#define AGT_CLASS_CFG_LOSSLESS_SHIFT     4
#define AGT_CLASS_CFG_LOSSLESS_MASK      0x00000010u
#define AGT_CLASS_CFG_RANK_SHIFT         5
#define AGT_CLASS_CFG_RANK_MASK          0x000000E0u
#define AGT_CLASS_CFG_ALPHA_SHIFT_SHIFT  8
#define AGT_CLASS_CFG_ALPHA_SHIFT_MASK   0x00000F00u
/* Read-only: the class has a list in the scheduler or a flow on its way to one */
#define AGT_CLASS_CFG_BUSY_SHIFT         16
#define AGT_CLASS_CFG_BUSY_MASK          0x00010000u

#define AGT_RANK_START_TAG      0u
#define AGT_RANK_FINISH_TAG     1u
#define AGT_RANK_ARRIVAL        2u
#define AGT_RANK_PACING         3u
#define AGT_RANK_CONSTANT       4u

/* MIN_CELLS, HDRM_CELLS, ECN_CELLS, XON_OFFSET, OCC_CELLS and HDRM_USED */
#define AGT_CELLS_SHIFT         0
#define AGT_CELLS_MASK          0x00003FFFu
#define AGT_ECN_CELLS_RESET     0x00003FFFu

/* MIN_RATE and MAX_RATE, MIN_BURST and MAX_BURST */
#define AGT_RATE_SHIFT          0
#define AGT_RATE_MASK           0x000FFFFFu
#define AGT_BURST_SHIFT         0
#define AGT_BURST_MASK          0x000FFFFFu

/* -----------------------------------------------------------------------------
 * Tier weights
 * ----------------------------------------------------------------------------- */
#define AGT_INV_WEIGHT(c, t)    (0x04000u + 4u * (AGT_MAX_TIERS * (uint32_t)(c) + (uint32_t)(t)))
#define AGT_INV_WEIGHT_SHIFT    0
#define AGT_INV_WEIGHT_MASK     0x0000FFFFu
#define AGT_INV_WEIGHT_RESET    1u
/* A larger value ends in PSLVERR and leaves the entry unchanged */
#define AGT_INV_WEIGHT_MAX      8191u

/* -----------------------------------------------------------------------------
 * Counters
 * -----------------------------------------------------------------------------
 * Every counter is 48 bits in two words: the low 32 bits at its address and
 * the high 16 bits in the next word. Reading a low word latches the high bits,
 * and any high word read returns the latched bits, so read low then high. */
#define AGT_CNT_LO              0x0u
#define AGT_CNT_HI              0x4u
#define AGT_CNT_HI_SHIFT        0
#define AGT_CNT_HI_MASK         0x0000FFFFu

#define AGT_CLASS_CNT_BASE(c)   (0x02000u + 0x40u * (uint32_t)(c))
#define AGT_CLASS_PKTS_IN(c)    (AGT_CLASS_CNT_BASE(c) + 0x00u)
#define AGT_CLASS_BYTES_IN(c)   (AGT_CLASS_CNT_BASE(c) + 0x08u)
#define AGT_CLASS_PKTS_OUT(c)   (AGT_CLASS_CNT_BASE(c) + 0x10u)
#define AGT_CLASS_BYTES_OUT(c)  (AGT_CLASS_CNT_BASE(c) + 0x18u)
#define AGT_CLASS_DROPS(c)      (AGT_CLASS_CNT_BASE(c) + 0x20u)
#define AGT_CLASS_CE_MARKS(c)   (AGT_CLASS_CNT_BASE(c) + 0x28u)
#define AGT_CLASS_XOFF_EVENTS(c) (AGT_CLASS_CNT_BASE(c) + 0x30u)

#define AGT_SRC_CNT_BASE(s)     (0x03000u + 0x40u * (uint32_t)(s))
#define AGT_SRC_PKTS_IN(s)      (AGT_SRC_CNT_BASE(s) + 0x00u)
#define AGT_SRC_BYTES_IN(s)     (AGT_SRC_CNT_BASE(s) + 0x08u)
#define AGT_SRC_DROPS(s)        (AGT_SRC_CNT_BASE(s) + 0x10u)
#define AGT_SRC_ERR_DROPS(s)    (AGT_SRC_CNT_BASE(s) + 0x18u)

#define AGT_FLOW_BYTES(f)       (0x80000u + 8u * (uint32_t)(f))

/* -----------------------------------------------------------------------------
 * Flow table
 * -----------------------------------------------------------------------------
 * PACE_INTERVAL is held and written with the next FLOW_CFG write, so write
 * PACE_INTERVAL first. */
#define AGT_FLOW_CFG(f)         (0x40000u + 8u * (uint32_t)(f))
#define AGT_PACE_INTERVAL(f)    (0x40004u + 8u * (uint32_t)(f))

#define AGT_FLOW_CFG_VALID_SHIFT     0
#define AGT_FLOW_CFG_VALID_MASK      0x00000001u
#define AGT_FLOW_CFG_CLASS_SHIFT     1
#define AGT_FLOW_CFG_CLASS_MASK      0x0000000Eu
#define AGT_FLOW_CFG_TIER_SHIFT      4
#define AGT_FLOW_CFG_TIER_MASK       0x000001F0u
#define AGT_FLOW_CFG_FLUSHING_SHIFT  9
#define AGT_FLOW_CFG_FLUSHING_MASK   0x00000200u
#define AGT_PACE_INTERVAL_SHIFT      0
#define AGT_PACE_INTERVAL_MASK       0x00FFFFFFu

/* -----------------------------------------------------------------------------
 * Field helpers
 * ----------------------------------------------------------------------------- */
#define AGT_FIELD(name, v)      (((uint32_t)(v) << name##_SHIFT) & name##_MASK)
#define AGT_GET(name, r)        (((uint32_t)(r) & name##_MASK) >> name##_SHIFT)

static inline uint64_t agt_cnt48(uint32_t lo, uint32_t hi)
{
    return ((uint64_t)(hi & AGT_CNT_HI_MASK) << 32) | lo;
}

/* -----------------------------------------------------------------------------
 * Unit conversions
 * -----------------------------------------------------------------------------
 * PACE_INTERVAL is cycles per byte in 12.12 fixed point. At 400 MHz a rate of
 * R Mb/s is 3200 / R cycles per byte, so the register value is
 * 3200 * 4096 / R, rounded. Rates below 1 Mb/s saturate at the field maximum,
 * and 0 Mb/s gives 0 (unpaced).
 *
 * Shaper rates are bytes per cycle in 8.12 fixed point. A rate of G Gb/s is
 * G / 3.2 bytes per cycle, so the register value is G * 1280, or M * 32 / 25
 * for M Mb/s, rounded. */
#define AGT_PACE_CYC_PER_BYTE_X4096_MBPS 13107200u

static inline uint32_t agt_pace_from_mbps(uint32_t mbps)
{
    uint64_t v;
    if (mbps == 0u) {
        return 0u;
    }
    v = ((uint64_t)AGT_PACE_CYC_PER_BYTE_X4096_MBPS + mbps / 2u) / mbps;
    return (v > AGT_PACE_INTERVAL_MASK) ? AGT_PACE_INTERVAL_MASK : (uint32_t)v;
}

static inline uint32_t agt_rate_from_gbps(uint32_t gbps)
{
    uint64_t v = (uint64_t)gbps * 1280u;
    return (v > AGT_RATE_MASK) ? AGT_RATE_MASK : (uint32_t)v;
}

static inline uint32_t agt_rate_from_mbps(uint32_t mbps)
{
    uint64_t v = ((uint64_t)mbps * 32u + 12u) / 25u;
    return (v > AGT_RATE_MASK) ? AGT_RATE_MASK : (uint32_t)v;
}

/* -----------------------------------------------------------------------------
 * Layout checks
 * -----------------------------------------------------------------------------
 * _Static_assert is C11 only, so C++ users get static_assert. */
#ifdef __cplusplus
#define AGT_STATIC_ASSERT(cond, msg) static_assert(cond, msg)
#else
#define AGT_STATIC_ASSERT(cond, msg) _Static_assert(cond, msg)
#endif

AGT_STATIC_ASSERT(AGT_INV_WEIGHT(7, 31) == 0x043FCu, "tier table ends at 0x043FC");
AGT_STATIC_ASSERT(AGT_CLASS_XOFF_EVENTS(7) + AGT_CNT_HI == 0x021F4u, "class counter layout");
AGT_STATIC_ASSERT(AGT_FLOW_BYTES(AGT_MAX_FLOWS - 1u) + AGT_CNT_HI == 0x9FFFCu, "flow counters");
AGT_STATIC_ASSERT(AGT_ERR_COUNT(AGT_ERR_KEEP) == 0x00064u, "error counters");
AGT_STATIC_ASSERT(AGT_AUDIT_CHARGED == 0x000B8u, "audit registers");
AGT_STATIC_ASSERT(AGT_PACE_CYC_PER_BYTE_X4096_MBPS / 12u == 1092266u, "12 Mb/s pacing");

#endif /* AGT_REGS_H */
