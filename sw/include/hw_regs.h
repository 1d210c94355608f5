/* ============================================================================
 * hw_regs.h  Haworth-PSN hub and cluster register map for software
 * ============================================================================ */

#ifndef HW_REGS_H
#define HW_REGS_H

#include <stdint.h>

/* ===========================================================================
 * Host access
 * =========================================================================== */

#define HW_REG_ID                 0x000u
#define HW_REG_BUILD              0x004u
#define HW_REG_LOCK               0x008u
#define HW_REG_SCRATCH            0x00Cu
#define HW_REG_IRQ_STATUS         0x010u
#define HW_REG_IRQ_ENABLE         0x014u

#define HW_ID_VALUE               0x48500100u

#define HW_BUILD_MESH_X(v)        ((v) & 0xFu)
#define HW_BUILD_MESH_Y(v)        (((v) >> 4) & 0xFu)
#define HW_BUILD_SRAMS(v)         (((v) >> 8) & 0xFFu)
#define HW_BUILD_RECORDS(v)       (((v) >> 16) & 0xFFu)

/* Lock register */
#define HW_LOCK_OWNER_NONE        0u
#define HW_LOCK_OWNER_JTAG        1u
#define HW_LOCK_OWNER_APB         2u
#define HW_LOCK_OP_CLAIM          1u
#define HW_LOCK_OP_RELEASE        2u
#define HW_LOCK_OP_BREAK          3u
#define HW_LOCK_BREAK_KEY         0xB4EAu
#define HW_LOCK_WORD(op, key)     (((uint32_t)(key) << 16) | ((op) & 0x3u))

/* Interrupt status and enable bits */
#define HW_IRQ_CQ_NONEMPTY        (1u << 0)
#define HW_IRQ_FENCE              (1u << 1)
#define HW_IRQ_LOCK_BROKEN        (1u << 2)
#define HW_IRQ_INJ_ERROR          (1u << 3)
#define HW_IRQ_JOB_DONE           (1u << 4)
#define HW_IRQ_JOB_ERROR          (1u << 5)
#define HW_IRQ_ALLOC_ERROR        (1u << 6)
#define HW_IRQ_FUSE_DONE          (1u << 7)

/* ===========================================================================
 * Scheduler
 * =========================================================================== */

#define HW_REG_SCHED_STATUS       0x100u
#define HW_REG_PROGRESS_TIMEOUT   0x104u
#define HW_REG_POWER_BUDGET       0x108u
#define HW_REG_HOST_WEIGHT        0x10Cu
#define HW_REG_JOB_TIMEOUT        0x110u
#define HW_REG_JOB_STATUS         0x114u
#define HW_REG_FENCE_STATUS       0x118u
#define HW_REG_SLOT_CTRL          0x11Cu
#define HW_REG_SLOT_STATUS        0x120u
#define HW_REG_SLOT_IDLE          0x124u
#define HW_REG_INJ_DATA(i)        (0x200u + 4u * (i))
#define HW_REG_INJ_COMMIT         0x280u
#define HW_REG_INJ_STATUS         0x284u
#define HW_REG_CQ_STATUS          0x300u
#define HW_REG_CQ_FIELDS          0x304u
#define HW_REG_CQ_INFO            0x308u
#define HW_REG_CQ_DATA            0x30Cu
#define HW_REG_CQ_POP             0x310u
#define HW_REG_CL_STATUS(c)       (0x400u + 4u * (c))
#define HW_REG_CL_WEIGHT(c)       (0x480u + 4u * (c))
#define HW_REG_CL_CTRL(c)         (0x4C0u + 4u * (c))

#define HW_INJ_WORDS              18u
#define HW_INJ_COMMIT_WORD(vnet, length) ((((uint32_t)(vnet) & 0x3u) << 5) | ((length) & 0xFu))
#define HW_INJ_STATUS_PENDING     (1u << 0)
#define HW_INJ_STATUS_ERROR       (1u << 1)
#define HW_INJ_STATUS_INJECTED(v) (((v) >> 8) & 0xFFu)

#define HW_CQ_COUNT(v)            ((v) & 0x3Fu)
#define HW_CQ_INFO_TYPE(v)        ((v) & 0x1Fu)
#define HW_CQ_INFO_TAG(v)         (((v) >> 8) & 0xFFu)
#define HW_CQ_INFO_CLUSTER(v)     (((v) >> 24) & 0xFu)

#define HW_CL_STATUS_PWR_OK       (1u << 0)
#define HW_CL_STATUS_FENCED       (1u << 1)
#define HW_CL_STATUS_CTRL_CREDITS(v) (((v) >> 2) & 0x7u)
#define HW_CL_STATUS_SCAN_CREDITS(v) (((v) >> 5) & 0x7u)
#define HW_CL_STATUS_OUTSTANDING(v)  (((v) >> 8) & 0xFu)
#define HW_CL_STATUS_CHAIN_LOADED (1u << 12)

#define HW_PROGRESS_TIMEOUT_MIN   1024u
#define HW_JOB_STATUS_COST(v)     ((v) & 0x1FFFu)
#define HW_JOB_STATUS_ADMITTED(v) (((v) >> 16) & 0x1Fu)
#define HW_JOB_STATUS_READY(v)    (((v) >> 24) & 0x1Fu)
#define HW_FENCE_STATUS_FENCED(v)   ((v) & 0xFFFFu)
#define HW_FENCE_STATUS_DRAINING(v) (((v) >> 16) & 0xFFFFu)
#define HW_SLOT_LENGTH_MIN        9u
#define HW_SLOT_LENGTH_MAX        15u
#define HW_SLOT_CTRL_LENGTH(v)    ((v) & 0xFu)
#define HW_SLOT_STATUS_SLIPS(v)   ((v) & 0xFFFFu)
#define HW_SLOT_STATUS_LENGTH(v)  (((v) >> 16) & 0xFu)
#define HW_SLOT_IDLE_HELD(v)      ((v) & 0xFFFFu)

#define HW_CL_CTRL_RELEASE        (1u << 0)
#define HW_CL_CTRL_FENCE          (1u << 1)
#define HW_CL_CTRL_STATE(v)       ((v) & 0x3u)
#define HW_CL_CTRL_RELEASE_PENDING (1u << 2)
#define HW_CL_CTRL_CAUSES(v)      (((v) >> 4) & 0xFu)
#define HW_CL_CTRL_TIMER_UNITS(v) (((v) >> 8) & 0xFu)
#define HW_CL_CTRL_JOB_STATE(v)   (((v) >> 12) & 0x3u)

#define HW_FENCE_ACTIVE           0u
#define HW_FENCE_DRAINING         1u
#define HW_FENCE_FENCED           2u

#define HW_FENCE_CAUSE_POWER      (1u << 0)
#define HW_FENCE_CAUSE_PROGRESS   (1u << 1)
#define HW_FENCE_CAUSE_JOB_TIMER  (1u << 2)
#define HW_FENCE_CAUSE_HOST       (1u << 3)

/* ===========================================================================
 * Pattern DMA
 * =========================================================================== */

#define HW_REG_PDMA_STATUS        0x600u
#define HW_REG_PDMA_CTRL          0x604u
#define HW_REG_PDMA_COUNTS        0x608u
#define HW_REG_PDMA_JOBS          0x60Cu
#define HW_REG_LOG_BASE           0x610u
#define HW_REG_LOG_SIZE           0x614u
#define HW_REG_LOG_HEAD           0x618u
#define HW_REG_LOG_TAIL           0x61Cu
#define HW_REG_LOG_DROPPED        0x620u
#define HW_REG_RING_BASE(c)       (0x700u + 16u * (c))
#define HW_REG_RING_SIZE(c)       (0x704u + 16u * (c))
#define HW_REG_RING_TAIL(c)       (0x708u + 16u * (c))
#define HW_REG_RING_CTRL(c)       (0x70Cu + 16u * (c))

#define HW_PDMA_STATUS_READS(v)     ((v) & 0x1Fu)
#define HW_PDMA_STATUS_READS_MAX(v) (((v) >> 8) & 0x1Fu)
#define HW_PDMA_STATUS_SLOTS(v)     (((v) >> 16) & 0x3Fu)
#define HW_PDMA_STATUS_LOG_FULL     (1u << 24)

#define HW_RING_CTRL_ENABLE       (1u << 0)
#define HW_RING_CTRL_DISABLE      (1u << 1)
#define HW_RING_CTRL_RESTART      (1u << 2)
#define HW_RING_CTRL_HEAD(v)      ((v) & 0xFFu)
#define HW_RING_CTRL_ENABLED      (1u << 8)
#define HW_RING_CTRL_STOPPED      (1u << 9)
#define HW_RING_CTRL_BUSY         (1u << 10)
#define HW_RING_CTRL_STATUS(v)    (((v) >> 11) & 0x7u)
#define HW_RING_CTRL_CAUSE(v)     (((v) >> 16) & 0xFFu)
#define HW_RING_CTRL_STATUS_WRITE_FAILED (1u << 24)

/* Descriptor: eight 32-bit words, 32 bytes, words 6 and 7 unused */
#define HW_DESC_BYTES             32u
#define HW_DESC_SETUP(length, patterns) \
  ((((uint32_t)(patterns) & 0xFFFFu) << 11) | (((uint32_t)(length) - 1u) & 0x7FFu))
#define HW_DESC_CTRL_COST(cost)   ((uint32_t)(cost) & 0xFFFu)
#define HW_DESC_CTRL_IRQ          (1u << 16)
#define HW_DESC_CTRL_STOP         (1u << 17)
#define HW_DESC_STATUS(v)         ((v) & 0x7u)
#define HW_DESC_DONE              (1u << 7)
#define HW_DESC_CAUSE(v)          (((v) >> 8) & 0xFFu)
#define HW_DESC_FAILING(v)        (((v) >> 16) & 0xFFFFu)

#define HW_STATUS_OK              0u
#define HW_STATUS_FAIL            1u
#define HW_STATUS_ERROR           2u
#define HW_STATUS_FENCED          3u

#define HW_CAUSE_NONE             0u
#define HW_CAUSE_MALFORMED        1u
#define HW_CAUSE_OVER_BUDGET      2u
#define HW_CAUSE_AXI_DESC         3u
#define HW_CAUSE_AXI_DATA         4u
#define HW_CAUSE_AXI_LOG          5u
#define HW_CAUSE_AXI_STATUS       6u
#define HW_CAUSE_SCAN_ERROR       7u
#define HW_CAUSE_RESULTS          8u

/* Miscompare log record: four 32-bit words, 16 bytes */
#define HW_LOG_RECORD_BYTES       16u
#define HW_LOG_CLUSTER(w0)        ((w0) & 0xFu)
#define HW_LOG_INDEX(w0)          (((w0) >> 8) & 0xFFu)
#define HW_LOG_PATTERN(w0)        (((w0) >> 16) & 0xFFFFu)
#define HW_LOG_FAIL_BITS(w1)      ((w1) & 0xFFFu)

/* ===========================================================================
 * Allocator
 * =========================================================================== */

#define HW_REG_ALLOC_STATUS       0x800u
#define HW_REG_ALLOC_CTRL         0x804u
#define HW_REG_ALLOC_COUNTS       0x808u
#define HW_REG_ALLOC_FUSE         0x80Cu
#define HW_REG_ALLOC_FUSE_CTRL    0x810u
#define HW_REG_ALLOC_FUSE_COMMIT  0x814u
#define HW_REG_ALLOC_FUSE_TIMING  0x818u
#define HW_REG_ALLOC_FUSE_RESULT  0x81Cu
#define HW_REG_ALLOC_SETTING(c)   (0x840u + 4u * (c))
#define HW_REG_ALLOC_ACTIVE(c)    (0x880u + 4u * (c))
#define HW_REG_ALLOC_SHADOW(r)    (0x900u + 4u * (r))
#define HW_REG_ALLOC_STATE(k)     (0xB00u + 4u * (k))

#define HW_ALLOC_STATUS_BOOT_DONE       (1u << 0)
#define HW_ALLOC_STATUS_SETTINGS_REJECT (1u << 1)
#define HW_ALLOC_STATUS_RESERVE_BROKEN  (1u << 2)
#define HW_ALLOC_STATUS_PROTOCOL_ERROR  (1u << 3)
#define HW_ALLOC_STATUS_FUSE_NO_SPARE   (1u << 4)
#define HW_ALLOC_STATUS_FUSE_BUSY       (1u << 5)
#define HW_ALLOC_STATUS_COMMIT_PENDING  (1u << 6)
#define HW_ALLOC_STATUS_FUSE_COMMIT_ACTIVE  (1u << 7)
#define HW_ALLOC_STATUS_FUSE_COMMIT_REFUSED (1u << 8)

#define HW_ALLOC_CTRL_COMMIT      (1u << 0)
#define HW_ALLOC_CTRL_CLEAR       (1u << 1)

#define HW_ALLOC_COUNTS_FREE(v)   ((v) & 0xFFu)
#define HW_ALLOC_COUNTS_LOST(v)   (((v) >> 8) & 0xFFu)
#define HW_ALLOC_COUNTS_STALE(v)  (((v) >> 16) & 0xFFu)
#define HW_ALLOC_COUNTS_WAITING(v) (((v) >> 24) & 0xFFu)
#define HW_ALLOC_FUSE_PROGRAMMED(v) ((v) & 0xFFu)
#define HW_ALLOC_FUSE_FAILED(v)   (((v) >> 8) & 0xFFu)
#define HW_ALLOC_FUSE_RETRIED(v)  (((v) >> 16) & 0xFFu)

/* Fuse programming: ALLOC_CTRL_COMMIT above commits the settings only */
#define HW_ALLOC_FUSE_CTRL_PROGRAM_ON_GRANT (1u << 0)
#define HW_ALLOC_FUSE_CTRL_RETRY_LIMIT(n)   (((uint32_t)(n) & 0x7u) << 4)
#define HW_ALLOC_FUSE_COMMIT_START          (1u << 0)
#define HW_ALLOC_FUSE_TIMING_WORD(strobe, pulse, recovery) \
  ((((uint32_t)(recovery) & 0xFu) << 16) | (((uint32_t)(pulse) & 0x3Fu) << 8) | ((strobe) & 0x3Fu))
#define HW_ALLOC_FUSE_TIMING_RESET  HW_ALLOC_FUSE_TIMING_WORD(63u, 63u, 15u)
#define HW_ALLOC_FUSE_RESULT_PROGRAMMED(v)  ((v) & 0xFFu)
#define HW_ALLOC_FUSE_RESULT_RETRIED(v)     (((v) >> 8) & 0xFFu)
#define HW_ALLOC_FUSE_RESULT_RELOCATED(v)   (((v) >> 16) & 0xFFu)

#define HW_ALLOC_SETTING_WORD(quota, cap) ((((uint32_t)(cap) & 0x1Fu) << 8) | ((quota) & 0x1Fu))
#define HW_ALLOC_ACTIVE_QUOTA(v)  ((v) & 0x1Fu)
#define HW_ALLOC_ACTIVE_CAP(v)    (((v) >> 8) & 0x1Fu)
#define HW_ALLOC_ACTIVE_OWNED(v)  (((v) >> 16) & 0x1Fu)

/* Record states in ALLOC_STATE, two bits a record */
#define HW_RECORD_FREE            0u
#define HW_RECORD_OWNED           1u
#define HW_RECORD_LOST            2u
#define HW_RECORD_PENDING         3u
#define HW_RECORD_STATE(v, r)     (((v) >> (2u * ((r) & 0xFu))) & 0x3u)

/* ===========================================================================
 * Packets
 * =========================================================================== */

/* Virtual networks */
#define HW_VNET_CTRL              0u
#define HW_VNET_SCAN              1u
#define HW_VNET_REQ               2u
#define HW_VNET_RSP               3u

/* Endpoint ports */
#define HW_EP_CLUSTER             0u
#define HW_EP_CTRL                1u
#define HW_EP_ALLOC               2u

/* Message types */
#define HW_MSG_REG_WR             0x01u
#define HW_MSG_REG_RD             0x02u
#define HW_MSG_MBIST_RUN          0x03u
#define HW_MSG_LRC_CMD            0x04u
#define HW_MSG_SCAN_SETUP         0x08u
#define HW_MSG_SCAN_DATA          0x09u
#define HW_MSG_COMPL              0x18u
#define HW_MSG_RD_DATA            0x19u
#define HW_MSG_MBIST_FAIL         0x1Cu
#define HW_MSG_SCAN_RESULT        0x1Du
#define HW_MSG_LRC_REPORT         0x1Eu

/* Status of a completion */
#define HW_STATUS_OK              0u
#define HW_STATUS_FAIL            1u
#define HW_STATUS_ERROR           2u
#define HW_STATUS_FENCED          3u
#define HW_STATUS_ABORTED         4u
#define HW_STATUS_BUSY            5u

#define HW_ENDPOINT(x, y, port)   ((((x) & 0x3u) << 4) | (((y) & 0x3u) << 2) | ((port) & 0x3u))

/* Head payload, 64 bits */
static inline uint64_t hw_head(uint32_t dst, uint32_t src, uint32_t type, uint32_t length,
                               uint32_t tag, uint32_t fields)
{
    return ((uint64_t)(dst & 0x3Fu) << 58) | ((uint64_t)(src & 0x3Fu) << 52) |
           ((uint64_t)(type & 0x1Fu) << 47) | ((uint64_t)(length & 0xFu) << 43) |
           ((uint64_t)(tag & 0xFFu) << 35) | (uint64_t)fields;
}

/* Cluster register addresses, carried in REG_WR and REG_RD */
#define HW_CREG(unit, offset)     ((((uint32_t)(unit) & 0xFu) << 8) | ((offset) & 0xFFu))
#define HW_UNIT_REGS              0u
#define HW_UNIT_SCAN              1u
#define HW_UNIT_MBIST             2u
#define HW_UNIT_LRC               3u

/* ===========================================================================
 * Local repair cache, unit 3 of the cluster register space
 * =========================================================================== */

#define HW_CREG_LRC_STATUS        0x00u
#define HW_CREG_LRC_RETRY_TIMEOUT 0x04u
#define HW_CREG_LRC_RETRY_LIMIT   0x08u
#define HW_CREG_LRC_COUNTS        0x0Cu
#define HW_CREG_LRC_UNREPAIRED0   0x10u
#define HW_CREG_LRC_UNREPAIRED1   0x14u
#define HW_CREG_LRC_LAST          0x18u
#define HW_CREG_LRC_CHAIN         0x1Cu
#define HW_CREG_LRC_CONFIG        0x20u
#define HW_CREG_LRC_ENTRY(i)      (0x80u + 4u * (i))

#define HW_LRC_STATUS_BOOT_DONE      (1u << 0)
#define HW_LRC_STATUS_CHAIN_LOADED   (1u << 1)
#define HW_LRC_STATUS_OUTSTANDING    (1u << 2)
#define HW_LRC_STATUS_BUSY           (1u << 3)
#define HW_LRC_STATUS_RETRY_LIMIT    (1u << 4)
#define HW_LRC_STATUS_PROTOCOL_ERROR (1u << 5)
#define HW_LRC_STATUS_BOOT_MISMATCH  (1u << 6)
#define HW_LRC_STATUS_RELOAD_PENDING (1u << 7)
#define HW_LRC_STATUS_SEQ(v)         (((v) >> 8) & 0xFFu)
#define HW_LRC_STATUS_ENTRIES(v)     (((v) >> 16) & 0x3Fu)
#define HW_LRC_STATUS_NO_ENTRY       (1u << 22)
#define HW_LRC_STATUS_REPAIR_READY   (1u << 23)
#define HW_LRC_STATUS_LOAD_HELD      (1u << 24)
#define HW_LRC_STATUS_REPORT_WAITING (1u << 25)

#define HW_LRC_CONFIG_SOFT_ENABLE    (1u << 0)

#define HW_LRC_OP_RESTART         1u
#define HW_LRC_OP_RELOAD          2u
#define HW_LRC_OP_CLEAR           3u

#define HW_LRC_ENTRY_REPAIR(v)    ((v) & 0x3FFFFu)
#define HW_LRC_ENTRY_STATE(v)          (((v) >> 18) & 0x7u)
#define HW_LRC_ENTRY_FREE              0u
#define HW_LRC_ENTRY_RESERVED          1u
#define HW_LRC_ENTRY_GRANTED           2u
#define HW_LRC_ENTRY_FUSE              3u
#define HW_LRC_ENTRY_SOFT_QUEUED       4u
#define HW_LRC_ENTRY_SOFT_REQUESTED    5u
#define HW_LRC_ENTRY_SOFT_REFUSED      6u

/* LRC_REPORT events */
#define HW_LRC_EV_RETRY_LIMIT          0u
#define HW_LRC_EV_REFUSED              1u
#define HW_LRC_EV_UNREPAIRABLE         2u
#define HW_LRC_EV_NO_ENTRY             3u
#define HW_LRC_EV_BOOT_COUNT           4u
#define HW_LRC_EV_SOFT_REFUSED         5u

/* Repair field of the mailbox and of an LRC entry */
#define HW_REPAIR(sram, column, spare, address) \
    ((((uint32_t)(sram) & 0x3Fu) << 12) | (((column) & 0x1u) << 11) | (((spare) & 0x1u) << 10) | \
     ((address) & 0x3FFu))

#endif
