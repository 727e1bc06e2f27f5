#ifndef HUM_REGS_H
#define HUM_REGS_H

#include <stdint.h>

/* GLOBAL */
#define HUM_ID                  0x0000u
#define HUM_VERSION             0x0004u
#define HUM_BUILD               0x0008u
#define HUM_STATUS              0x0010u
#define HUM_INT_STATUS          0x0014u
#define HUM_INT_ENABLE          0x0018u
#define HUM_COMMIT              0x001Cu
#define HUM_SHARED_SIZE         0x0020u
#define HUM_HOST_QUOTA(h)       (0x0030u + 4u * (uint32_t)(h))

#define HUM_ID_VALUE            0x48554D54u
#define HUM_VERSION_VALUE       0x00010000u

/* WATCHDOG, REPLICATION, FLR AND TX GLOBALS */
#define HUM_WDOG_TICK           0x0040u
#define HUM_WDOG_LIMIT          0x0044u
#define HUM_WDOG_RECOVERY       0x0048u
#define HUM_WDOG_STATUS         0x004Cu
#define HUM_FLR_CTRL            0x0050u
#define HUM_FLR_STATUS          0x0054u
#define HUM_REP_LIMIT           0x0058u
#define HUM_REP_CELLS           0x005Cu
#define HUM_TX_TOKEN_PERIOD     0x0060u

/* EVENT COUNTERS */
/* Read the low word first, which latches the high word. */
#define HUM_CNT_ADMIT           0x0100u
#define HUM_CNT_DROP_LOSSY      0x0108u
#define HUM_CNT_DROP_LOSSLESS   0x0110u
#define HUM_CNT_MARK            0x0118u
#define HUM_CNT_ERROR           0x0120u
#define HUM_CNT_WDOG_DROP       0x0128u
#define HUM_CNT_TX_ERROR        0x0130u
#define HUM_CNT_LOW(c)          (c)
#define HUM_CNT_HIGH(c)         ((c) + 4u)

/* CLASS AND PORT TABLES */
#define HUM_CLASS(c)            (0x0200u + 4u * (uint32_t)(c))
#define HUM_PC_HEADROOM(p, c)   (0x0400u + 0x40u * (uint32_t)(p) + 8u * (uint32_t)(c))
#define HUM_PC_THRESH(p, c)     (0x0404u + 0x40u * (uint32_t)(p) + 8u * (uint32_t)(c))

#define HUM_TX_CLASS(c)         (0x0300u + 4u * (uint32_t)(c))
#define HUM_TX_PC_CAP(p, c)     (0x0480u + 0x20u * (uint32_t)(p) + 4u * (uint32_t)(c))

/* STATISTICS WINDOW */
/* Read the low word first, which latches the high word. Write the low word first. */
#define HUM_STAT_INDEX          0x0600u
#define HUM_STAT(k)             (0x0640u + 8u * (uint32_t)(k))
#define HUM_XOFF_TIME(p, c)     (0x0700u + 0x80u * (uint32_t)(p) + 0x10u * (uint32_t)(c))
#define HUM_PAUSE_TIME(p, c)    (0x0708u + 0x80u * (uint32_t)(p) + 0x10u * (uint32_t)(c))
#define HUM_STAT_QUEUE(f, c, classes) ((uint32_t)(f) * (uint32_t)(classes) + (uint32_t)(c))

/* FUNCTION TABLES */
#define HUM_FUNC(f)             (0x1000u + 4u * (uint32_t)(f))
#define HUM_TX_FUNC(f)          (0x2000u + 8u * (uint32_t)(f))
#define HUM_TX_RATE(f)          (0x2004u + 8u * (uint32_t)(f))

/* FIELDS */
#define HUM_FIELD(v, shift, mask)      (((uint32_t)(v) & (mask)) << (shift))
#define HUM_FIELD_GET(r, shift, mask)  (((uint32_t)(r) >> (shift)) & (mask))

#define HUM_BUILD_HOSTS_SHIFT           0u
#define HUM_BUILD_HOSTS_MASK            0xFu
#define HUM_BUILD_PORTS_SHIFT           4u
#define HUM_BUILD_PORTS_MASK            0xFu
#define HUM_BUILD_CLASSES_SHIFT         8u
#define HUM_BUILD_CLASSES_MASK          0xFu
#define HUM_BUILD_FUNCTIONS_SHIFT       16u
#define HUM_BUILD_FUNCTIONS_MASK        0x1FFu

#define HUM_STATUS_INIT_DONE            (1u << 0)
#define HUM_STATUS_COMMIT_PENDING       (1u << 1)
#define HUM_STATUS_COMMIT_DONE          (1u << 2)
#define HUM_STATUS_DESC_OVF             (1u << 8)
#define HUM_STATUS_PCIE_OVF(h)          (1u << (12u + (uint32_t)(h)))

#define HUM_INT_COMMIT                  (1u << 0)
#define HUM_INT_DB_OVF                  (1u << 2)
#define HUM_INT_WDOG                    (1u << 3)
#define HUM_INT_FLR                     (1u << 4)
#define HUM_INT_WDOG_END                (1u << 5)
#define HUM_INT_DESC_OVF                (1u << 8)
#define HUM_INT_PCIE_OVF(h)             (1u << (12u + (uint32_t)(h)))

#define HUM_COMMIT_REQ                  (1u << 0)

#define HUM_CELLS_MASK                  0xFFFFu

#define HUM_CLASS_ECN_THR_SHIFT         0u
#define HUM_CLASS_ECN_THR_MASK          0xFFFFu
#define HUM_CLASS_WEIGHT_SHIFT          16u
#define HUM_CLASS_WEIGHT_MASK           0xFFu
#define HUM_CLASS_ECN_EN                (1u << 24)
#define HUM_CLASS_STRICT                (1u << 25)

#define HUM_PC_HEADROOM_CELLS_SHIFT     0u
#define HUM_PC_HEADROOM_CELLS_MASK      0xFFFFu
#define HUM_PC_HEADROOM_LOSSLESS        (1u << 31)

#define HUM_PC_THRESH_XOFF_SHIFT        0u
#define HUM_PC_THRESH_XOFF_MASK         0xFFFFu
#define HUM_PC_THRESH_XON_SHIFT         16u
#define HUM_PC_THRESH_XON_MASK          0xFFFFu

#define HUM_FUNC_MIN_SHIFT              0u
#define HUM_FUNC_MIN_MASK               0xFFFFu
#define HUM_FUNC_WEIGHT_SHIFT           16u
#define HUM_FUNC_WEIGHT_MASK            0xFFu
#define HUM_FUNC_ALPHA_SHIFT            24u
#define HUM_FUNC_ALPHA_MASK             0xFu
#define HUM_FUNC_ALPHA_ONE              6u /* alpha = 2^(code - 6) */
#define HUM_FUNC_ALPHA_MAX              9u
#define HUM_FUNC_ENABLE                 (1u << 31)

#define HUM_WDOG_TICK_MASK              0xFFFFFFu
#define HUM_WDOG_LIMIT_MASK             0xFFu
#define HUM_WDOG_RECOVERY_MASK          0xFFu
#define HUM_WDOG_STATUS_QUEUE_SHIFT     0u
#define HUM_WDOG_STATUS_QUEUE_MASK      0xFFFu
#define HUM_WDOG_STATUS_COUNT_SHIFT     16u
#define HUM_WDOG_STATUS_COUNT_MASK      0xFFFu
#define HUM_WDOG_STATUS_LINK_DROP(h)    (1u << (28u + (uint32_t)(h)))

#define HUM_REP_LIMIT_LOSSY_SHIFT       0u
#define HUM_REP_LIMIT_LOSSY_MASK        0xFFFFu
#define HUM_REP_LIMIT_XOFF_SHIFT        16u
#define HUM_REP_LIMIT_XOFF_MASK         0xFFFFu

#define HUM_FLR_CTRL_FUNC_SHIFT         0u
#define HUM_FLR_CTRL_FUNC_MASK          0x1FFu
#define HUM_FLR_CTRL_START              (1u << 31)
#define HUM_FLR_STATUS_BUSY             (1u << 0)
#define HUM_FLR_STATUS_DONE             (1u << 1)
#define HUM_FLR_STATUS_ANY              (1u << 2)
#define HUM_FLR_STATUS_LAST_SHIFT       16u
#define HUM_FLR_STATUS_LAST_MASK        0x1FFu

#define HUM_TX_CLASS_WEIGHT_SHIFT       0u
#define HUM_TX_CLASS_WEIGHT_MASK        0xFFu
#define HUM_TX_CLASS_STRICT             (1u << 8)
#define HUM_TX_CLASS_CAP_SHIFT_SHIFT    16u
#define HUM_TX_CLASS_CAP_SHIFT_MASK     0xFu

#define HUM_TX_TOKEN_PERIOD_MASK        0xFFFFu

#define HUM_TX_FUNC_QUOTA_SHIFT         0u
#define HUM_TX_FUNC_QUOTA_MASK          0xFFFFu
#define HUM_TX_FUNC_WEIGHT_SHIFT        16u
#define HUM_TX_FUNC_WEIGHT_MASK         0xFFu
#define HUM_TX_FUNC_PORT_SHIFT          24u
#define HUM_TX_FUNC_PORT_MASK           0x1u

#define HUM_TX_RATE_RATE_SHIFT          0u
#define HUM_TX_RATE_RATE_MASK           0xFFFFu
#define HUM_TX_RATE_BURST_SHIFT         16u
#define HUM_TX_RATE_BURST_MASK          0xFFFFu

#define HUM_STAT_INDEX_QUEUE_MASK       0xFFFu

#define HUM_STAT_RX_PACKETS             0u
#define HUM_STAT_RX_BYTES               1u
#define HUM_STAT_RX_LOSSY_DROPS         2u
#define HUM_STAT_RX_LOSSLESS_DROPS      3u
#define HUM_STAT_RX_WDOG_DROPS          4u
#define HUM_STAT_RX_MARKS               5u
#define HUM_STAT_TX_PACKETS             6u
#define HUM_STAT_TX_BYTES               7u
#define HUM_STAT_TX_DROPS               8u
#define HUM_STAT_RX_PAUSE_TIME          9u
#define HUM_STAT_TX_PAUSE_TIME          10u

#endif
