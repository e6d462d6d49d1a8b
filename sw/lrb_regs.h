/* ==========================================================================
 * lrb_regs.h
 * Lorgues-RoIB register map for software
 * ========================================================================== */

#ifndef LRB_REGS_H
#define LRB_REGS_H

#include <stdint.h>

/* ==========================================================================
 * Sizes of the full builds
 * ========================================================================== */

#define LRB_LINKS              16u
#define LRB_NODES              256u
#define LRB_SLOTS              256u
#define LRB_PAGES              8192u
#define LRB_HANDLES            16384u

/* ==========================================================================
 * Offsets
 * ========================================================================== */

#define LRB_ID                 0x0000u
#define LRB_BUILD              0x0004u
#define LRB_CTRL               0x0008u
#define LRB_STATUS             0x000Cu
#define LRB_LINK_EN            0x0010u
#define LRB_EPOCH              0x0014u
#define LRB_START_WORD         0x0018u
#define LRB_END_WORD           0x001Cu
#define LRB_HDR_MARKER         0x0020u
#define LRB_HDR_SIZE           0x0024u
#define LRB_FMT_VERSION        0x0028u
#define LRB_SKID_MARGIN        0x002Cu
#define LRB_TIMEOUT            0x0030u
#define LRB_SLOT_MARKS         0x0034u
#define LRB_PAGE_MARKS         0x0038u
#define LRB_DEC_MARKS          0x003Cu
#define LRB_RESERVE            0x0040u
#define LRB_DEC_CTRL           0x0044u
#define LRB_NODE_REVIVE        0x0048u
#define LRB_CHIP               0x004Cu
#define LRB_SLOTS_USED         0x0050u
#define LRB_FREE_PAGES         0x0054u
#define LRB_DEC_USED           0x0058u
#define LRB_MON_SEL            0x0060u
#define LRB_MON_PRESCALE       0x0064u

#define LRB_SRC_ID(k)          (0x0100u + 4u * (uint32_t)(k))
#define LRB_NODE_CFG(n)        (0x0400u + 4u * (uint32_t)(n))
#define LRB_NODE_STAT(n)       (0x0800u + 4u * (uint32_t)(n))
#define LRB_LINK_COUNT(k, c)   (0x1000u + 64u * (uint32_t)(k) + 4u * (uint32_t)(c))
#define LRB_BLOCK_COUNT(c)     (0x2000u + 4u * (uint32_t)(c))
#define LRB_NODE_COUNT(n, c)   (0x4000u + 64u * (uint32_t)(n) + 4u * (uint32_t)(c))

/* Error log */
#define LRB_LOG_STATUS         0x2800u
#define LRB_LOG_LOST           0x2804u
#define LRB_TIME               0x2808u
#define LRB_LOG_L1ID           0x2810u
#define LRB_LOG_TIME           0x2814u
#define LRB_LOG_INFO           0x2818u
#define LRB_LOG_POP            0x281Cu

/* Request builder window, registers of their own */
#define LRB_ROBREQ_BASE        0x3000u
#define LRB_ROBREQ_SIZE        0x1000u

/* Link counters, index c of LRB_LINK_COUNT */
#define LRB_LC_FRAGS           0u
#define LRB_LC_GARBAGE         1u
#define LRB_LC_SHORT           2u
#define LRB_LC_IDTE            3u
#define LRB_LC_DOFL            4u
#define LRB_LC_DUP             5u
#define LRB_LC_LATE            6u
#define LRB_LC_EVMM            7u
#define LRB_LC_BCMM            8u
#define LRB_LC_MISSING         9u
#define LRB_LC_WINDOW          10u
#define LRB_LC_FIFO_OVF        11u
#define LRB_LC_FOREIGN         12u
#define LRB_LINK_COUNTERS      13u

/* Block counters, index c of LRB_BLOCK_COUNT */
#define LRB_BC_RECORDS         0u
#define LRB_BC_TOUT_RECORDS    1u
#define LRB_BC_NOTICES         2u
#define LRB_BC_DEC_IN          3u
#define LRB_BC_DEC_FORWARDED   4u
#define LRB_BC_DEC_FORCED      5u
#define LRB_BC_DEC_REASSIGNED  6u
#define LRB_BC_DEC_UNKNOWN     7u
#define LRB_BC_DEC_STALE       8u
#define LRB_BC_DEC_DUPLICATE   9u
#define LRB_BC_DEC_WRONG_NODE  10u
#define LRB_BC_MON_COPIES      11u
#define LRB_BC_MON_SKIPS       12u
#define LRB_BLOCK_COUNTERS     13u

/* Per-node counters, index c of LRB_NODE_COUNT. Reads wait for the clearing
 * pass after a reset or flush. */
#define LRB_NC_RECORDS         0u
#define LRB_NC_FORWARDED       1u
#define LRB_NC_DISC_UNKNOWN    2u
#define LRB_NC_DISC_STALE      3u
#define LRB_NC_DISC_DUPLICATE  4u
#define LRB_NC_DISC_WRONG_NODE 5u
#define LRB_NC_REASSIGNED      6u
#define LRB_NC_FORCED          7u
#define LRB_NC_MISSES          8u
#define LRB_NODE_COUNTERS      9u

/* ==========================================================================
 * Fields
 * ========================================================================== */

/* ID, the block name "LRB" in ASCII and the release MAJOR.MINOR */
#define LRB_ID_BLOCK_MASK            0xFFFFFF00u
#define LRB_ID_BLOCK_SHIFT           8u
#define LRB_ID_MAJOR_MASK            0x000000F0u
#define LRB_ID_MAJOR_SHIFT           4u
#define LRB_ID_MINOR_MASK            0x0000000Fu
#define LRB_ID_MINOR_SHIFT           0u
#define LRB_ID_BLOCK_LRB             0x4C5242u
#define LRB_ID_MAJOR_VALUE           1u
#define LRB_ID_MINOR_VALUE           0u

/* BUILD */
#define LRB_BUILD_LINKS_MASK         0x0000001Fu
#define LRB_BUILD_LINKS_SHIFT        0u
#define LRB_BUILD_LOG2_SLOTS_MASK    0x00001F00u
#define LRB_BUILD_LOG2_SLOTS_SHIFT   8u
#define LRB_BUILD_LOG2_PAGES_MASK    0x001F0000u
#define LRB_BUILD_LOG2_PAGES_SHIFT   16u
#define LRB_BUILD_ROIB_R             0x01000000u

/* CTRL */
#define LRB_CTRL_FLUSH               0x00000001u
#define LRB_CTRL_MODE                0x00000002u
#define LRB_CTRL_MODE_REASSIGN       0x00000000u
#define LRB_CTRL_MODE_FORCE          0x00000002u
#define LRB_CTRL_RUN                 0x00000004u

/* STATUS, FLUSH_DONE is write-one-to-clear */
#define LRB_STATUS_FLUSH_DONE        0x00000001u
#define LRB_STATUS_DP_RESET          0x00000002u
#define LRB_STATUS_BUSY              0x00000004u
#define LRB_STATUS_HELD              0x00000008u

/* EPOCH */
#define LRB_EPOCH_MASK               0x00000003u

/* SKID_MARGIN, larger values act as LRB_SKID_MARGIN_MAX */
#define LRB_SKID_MARGIN_MASK         0x000003FFu
#define LRB_SKID_MARGIN_MAX          245u

/* TIMEOUT, larger writes are stored as LRB_TIMEOUT_MAX */
#define LRB_TIMEOUT_MASK             0x0001FFFFu
#define LRB_TIMEOUT_MAX              130048u

/* SLOT_MARKS */
#define LRB_SLOT_HI_MASK             0x000001FFu
#define LRB_SLOT_HI_SHIFT            0u
#define LRB_SLOT_LO_MASK             0x01FF0000u
#define LRB_SLOT_LO_SHIFT            16u

/* PAGE_MARKS */
#define LRB_PAGE_ON_MASK             0x00003FFFu
#define LRB_PAGE_ON_SHIFT            0u
#define LRB_PAGE_OFF_MASK            0x3FFF0000u
#define LRB_PAGE_OFF_SHIFT           16u

/* DEC_MARKS */
#define LRB_DEC_HI_MASK              0x00007FFFu
#define LRB_DEC_HI_SHIFT             0u
#define LRB_DEC_LO_MASK              0x7FFF0000u
#define LRB_DEC_LO_SHIFT             16u

/* RESERVE */
#define LRB_RESERVE_PAGES_MASK       0x00003FFFu
#define LRB_RESERVE_PAGES_SHIFT      0u
#define LRB_RESERVE_EVENTS_MASK      0x01FF0000u
#define LRB_RESERVE_EVENTS_SHIFT     16u

/* DEC_CTRL */
#define LRB_OVERDUE_MASK             0x00000FFFu
#define LRB_OVERDUE_SHIFT            0u
#define LRB_MAX_REASSIGN_MASK        0x0000F000u
#define LRB_MAX_REASSIGN_SHIFT       12u
#define LRB_DEAD_MISSES_MASK         0x00FF0000u
#define LRB_DEAD_MISSES_SHIFT        16u

/* NODE_REVIVE */
#define LRB_NODE_REVIVE_MASK         0x000000FFu

/* CHIP, written value and value in effect. A write must strobe bytes 0 and 1
 * and hold 1 <= COUNT <= 16 and INDEX < COUNT, or it fails with PSLVERR. */
#define LRB_CHIP_COUNT_MASK          0x0000001Fu
#define LRB_CHIP_COUNT_SHIFT         0u
#define LRB_CHIP_INDEX_MASK          0x00000F00u
#define LRB_CHIP_INDEX_SHIFT         8u
#define LRB_CHIP_COUNT_EFF_MASK      0x001F0000u
#define LRB_CHIP_COUNT_EFF_SHIFT     16u
#define LRB_CHIP_INDEX_EFF_MASK      0x0F000000u
#define LRB_CHIP_INDEX_EFF_SHIFT     24u
#define LRB_CHIP_MAX                 16u

/* Datapath status */
#define LRB_SLOTS_USED_MASK          0x000001FFu
#define LRB_FREE_PAGES_MASK          0x00003FFFu
#define LRB_DEC_USED_MASK            0x00007FFFu

/* MON_SEL */
#define LRB_MON_TTYPE_MASK_MASK      0x000000FFu
#define LRB_MON_TTYPE_MASK_SHIFT     0u
#define LRB_MON_TTYPE_VALUE_MASK     0x0000FF00u
#define LRB_MON_TTYPE_VALUE_SHIFT    8u
#define LRB_MON_ERRORS               0x00010000u
#define LRB_MON_ENABLE               0x00020000u

/* MON_PRESCALE, one copy of every N matching records (0 and 1 copy each) */
#define LRB_MON_PRESCALE_MASK        0x0000FFFFu

/* NODE_CFG[n] */
#define LRB_NODE_CREDIT_MASK         0x000000FFu
#define LRB_NODE_CREDIT_SHIFT        0u
#define LRB_NODE_WEIGHT_MASK         0x00000F00u
#define LRB_NODE_WEIGHT_SHIFT        8u
#define LRB_NODE_ENABLE              0x00010000u

/* NODE_STAT[n] */
#define LRB_NODE_OUTSTANDING_MASK    0x000000FFu
#define LRB_NODE_OUTSTANDING_SHIFT   0u
#define LRB_NODE_MISSES_MASK         0x0000FF00u
#define LRB_NODE_MISSES_SHIFT        8u
#define LRB_NODE_ALIVE               0x00010000u

/* LOG_STATUS */
#define LRB_LOG_ENTRIES_MASK         0x000001FFu
#define LRB_LOG_DEPTH                256u

/* LOG_INFO, all zero while the log is empty */
#define LRB_LOG_CODE_MASK            0x000000FFu
#define LRB_LOG_CODE_SHIFT           0u
#define LRB_LOG_LINK_MASK            0x00000F00u
#define LRB_LOG_LINK_SHIFT           8u
#define LRB_LOG_DETAIL_MASK          0xFFFF0000u
#define LRB_LOG_DETAIL_SHIFT         16u

/* Detail of the decision codes */
#define LRB_LOG_NODE_MASK            0x00FF0000u
#define LRB_LOG_NODE_SHIFT           16u
#define LRB_LOG_NEW_NODE_MASK        0xFF000000u
#define LRB_LOG_NEW_NODE_SHIFT       24u

/* Error log codes */
#define LRB_LOG_GARBAGE              0x01u
#define LRB_LOG_SHORT                0x02u
#define LRB_LOG_FIFO_FULL            0x03u
#define LRB_LOG_MARKER               0x10u
#define LRB_LOG_HDR_SIZE             0x11u
#define LRB_LOG_VERSION              0x12u
#define LRB_LOG_SRC_ID               0x13u
#define LRB_LOG_COUNT                0x14u
#define LRB_LOG_TRUNCATED            0x15u
#define LRB_LOG_GARBAGE_BEFORE       0x16u
#define LRB_LOG_OVERSIZE             0x17u
#define LRB_LOG_FIFO_OVF             0x18u
#define LRB_LOG_DOFL                 0x19u
#define LRB_LOG_EVMM                 0x1Au
#define LRB_LOG_DUPLICATE            0x1Bu
#define LRB_LOG_LATE                 0x1Cu
#define LRB_LOG_WINDOW               0x1Du
#define LRB_LOG_DOFL_STATUS          0x1Eu
#define LRB_LOG_TOUT                 0x20u
#define LRB_LOG_BCMM                 0x21u
#define LRB_LOG_DEC_UNKNOWN          0x30u
#define LRB_LOG_DEC_STALE            0x31u
#define LRB_LOG_DEC_DUPLICATE        0x32u
#define LRB_LOG_DEC_WRONG_NODE       0x33u
#define LRB_LOG_FORCED               0x34u
#define LRB_LOG_REASSIGNED           0x35u
#define LRB_LOG_NODE_DEAD            0x38u

/* ==========================================================================
 * Reset values
 * ========================================================================== */

/* Values that depend on the build take its sizes */
#define LRB_ID_RESET                 0x4C524210u
#define LRB_CTRL_RESET               0x00000000u
#define LRB_STATUS_RESET             0x00000000u
#define LRB_LINK_EN_RESET(links)     ((uint32_t)((1ull << (links)) - 1u))
#define LRB_EPOCH_RESET              0x00000000u
#define LRB_START_WORD_RESET         0xB0F00000u
#define LRB_END_WORD_RESET           0xE0F00000u
#define LRB_HDR_MARKER_RESET         0xEE1234EEu
#define LRB_HDR_SIZE_RESET           0x00000020u
#define LRB_FMT_VERSION_RESET        0x00000001u
#define LRB_SKID_MARGIN_RESET        64u
#define LRB_TIMEOUT_RESET            72000u
#define LRB_SLOT_MARKS_RESET(slots) \
    ((((uint32_t)(slots) * 3u / 4u) << LRB_SLOT_LO_SHIFT) | \
     (((uint32_t)(slots) * 7u / 8u) << LRB_SLOT_HI_SHIFT))
#define LRB_PAGE_MARKS_RESET(pages) \
    ((((uint32_t)(pages) / 4u) << LRB_PAGE_OFF_SHIFT) | \
     (((uint32_t)(pages) / 8u) << LRB_PAGE_ON_SHIFT))
#define LRB_DEC_HI_RESET(entries)    ((uint32_t)(entries) - 64u)
#define LRB_DEC_LO_RESET(entries)    ((uint32_t)(entries) - 256u)
#define LRB_DEC_MARKS_RESET(entries) \
    ((LRB_DEC_LO_RESET(entries) << LRB_DEC_LO_SHIFT) | \
     (LRB_DEC_HI_RESET(entries) << LRB_DEC_HI_SHIFT))
#define LRB_RESERVE_RESET(links) \
    ((8u << LRB_RESERVE_EVENTS_SHIFT) | ((4u * (uint32_t)(links)) << LRB_RESERVE_PAGES_SHIFT))
#define LRB_DEC_CTRL_RESET \
    ((4u << LRB_DEAD_MISSES_SHIFT) | (2u << LRB_MAX_REASSIGN_SHIFT) | (1464u << LRB_OVERDUE_SHIFT))
#define LRB_SRC_ID_RESET(k)          ((uint32_t)(k))
#define LRB_MON_SEL_RESET            0x00000000u
#define LRB_MON_PRESCALE_RESET       0x00000000u
#define LRB_NODE_CFG_RESET           ((1u << LRB_NODE_WEIGHT_SHIFT) | (3u << LRB_NODE_CREDIT_SHIFT))
#define LRB_COUNT_RESET              0u

/* ==========================================================================
 * Request builder (RoIB-R)
 * ========================================================================== */

#define LRB_ROI_MAP_ENTRIES          4096u
#define LRB_SERVER_ENTRIES           2048u
#define LRB_PIECE_ROBS               64u

#define LRB_REQ_CTRL                 0x3000u
#define LRB_REQ_STATUS               0x3004u
#define LRB_ROB_SPACE                0x3008u
#define LRB_ROI_LIMIT                0x300Cu
#define LRB_TABLE_ADDR               0x3010u
#define LRB_TABLE_DATA               0x3014u
#define LRB_LINK_SEL(k)              (0x3100u + 4u * (uint32_t)(k))

/* REQ_CTRL */
#define LRB_REQ_CTRL_ENABLE          0x00000001u

/* REQ_STATUS, SPAN_ERR is write-one-to-clear */
#define LRB_REQ_STATUS_SPAN_ERR      0x00000001u
#define LRB_REQ_STATUS_CLEARING      0x00000002u

/* ROB_SPACE, 0 and values above 2048 act as 2048 */
#define LRB_ROB_SPACE_MASK           0x00000FFFu

/* ROI_LIMIT */
#define LRB_ROI_LIMIT_MASK           0x000007FFu

/* TABLE_ADDR, INDEX increments after every TABLE_DATA access */
#define LRB_TABLE_INDEX_MASK         0x00000FFFu
#define LRB_TABLE_INDEX_SHIFT        0u
#define LRB_TABLE_SERVER             0x00010000u
#define LRB_TABLE_ROI_MAP            0x00000000u

/* TABLE_DATA, RoI map entry (counts above 64 act as 64) */
#define LRB_MAP_FIRST_MASK           0x000007FFu
#define LRB_MAP_FIRST_SHIFT          0u
#define LRB_MAP_COUNT_MASK           0x007F0000u
#define LRB_MAP_COUNT_SHIFT          16u

/* TABLE_DATA, server table entry */
#define LRB_SERVER_MASK              0x000000FFu
#define LRB_SERVER_SHIFT             0u

/* LINK_SEL, index = ((type << POS_W) | pos) mod 4096 XOR BASE */
#define LRB_SEL_BASE_MASK            0x00000FFFu
#define LRB_SEL_BASE_SHIFT           0u
#define LRB_SEL_POS_LSB_MASK         0x0001F000u
#define LRB_SEL_POS_LSB_SHIFT        12u
#define LRB_SEL_POS_W_MASK           0x001E0000u
#define LRB_SEL_POS_W_SHIFT          17u
#define LRB_SEL_TYPE_LSB_MASK        0x03E00000u
#define LRB_SEL_TYPE_LSB_SHIFT       21u
#define LRB_SEL_TYPE_W_MASK          0x3C000000u
#define LRB_SEL_TYPE_W_SHIFT         26u

/* Request beat, low 64 bits; bits 127:64 hold the ROB bitmap */
#define LRB_REQ_L1ID_MASK            0x00000000FFFFFFFFull
#define LRB_REQ_NODE_SHIFT           32u
#define LRB_REQ_SERVER_SHIFT         40u
#define LRB_REQ_HANDLE_SHIFT         48u
#define LRB_REQ_HANDLE_MASK          0x3FFF000000000000ull
#define LRB_REQ_LRS                  0x4000000000000000ull

#define LRB_REQ_CTRL_RESET           0x00000000u
#define LRB_ROB_SPACE_RESET          2048u
#define LRB_ROI_LIMIT_RESET          2047u
#define LRB_LINK_SEL_RESET           0x03990000u

#endif /* LRB_REGS_H */
