/* ============================================================================
 * grm_regs.h : Grommet-RSW APB register addresses and fields
 * ============================================================================ */

#ifndef GRM_REGS_H
#define GRM_REGS_H

/* ============================================================================
 * Sizes
 * ============================================================================ */
#define GRM_NUM_PORTS           10u
#define GRM_NUM_VCS             8u
#define GRM_NUM_VNS             64u
#define GRM_NUM_BC_CHANS        32u
#define GRM_FIRST_LOG_ADDR      32u
#define GRM_NUM_LOG_ADDRS       256u
#define GRM_NUM_COUNTERS        480u

/* ============================================================================
 * Control and status registers
 * ============================================================================ */
#define GRM_ID                  0x0000u
#define GRM_COMMIT              0x0004u
#define GRM_COMMIT_CNT          0x0008u
#define GRM_STATUS              0x000Cu
#define GRM_ERROR               0x0010u
#define GRM_ERROR_ADDR          0x0014u
#define GRM_IRQ_STATUS          0x0018u
#define GRM_IRQ_MASK            0x001Cu
#define GRM_MCAST_WAIT          0x0020u
#define GRM_TIME_CHAN           0x0024u
#define GRM_TIME_LO             0x0028u
#define GRM_TIME_HI             0x002Cu
#define GRM_SCRUB_INFO          0x0030u
#define GRM_BABBLE              0x0034u
#define GRM_BC_QUIET            0x0038u
#define GRM_BC_TX0              0x0040u
#define GRM_BC_TX1              0x0044u
#define GRM_BC_TX2              0x0048u
#define GRM_BC_RX0              0x0050u
#define GRM_BC_RX1              0x0054u
#define GRM_BC_RX2              0x0058u

#define GRM_ID_VALUE            0x47520100u

#define GRM_COMMIT_GO           0x00000001u

#define GRM_COMMIT_CNT_MASK     0x0000FFFFu

#define GRM_STATUS_PORT_UP_MASK 0x000003FFu
#define GRM_STATUS_PORT_UP(p)   (1u << (p))
#define GRM_STATUS_DIRTY        0x00010000u

/* ERROR bits, write one to clear */
#define GRM_ERROR_VN_MAP        0x00000001u
#define GRM_ERROR_ROUTE         0x00000002u
#define GRM_ERROR_STROBE        0x00000004u
#define GRM_ERROR_ADDR_REJECT   0x00000008u
#define GRM_ERROR_SCRUB         0x00000010u
#define GRM_ERROR_INTEGRITY     0x00000020u
#define GRM_ERROR_INBAND        0x00000040u
#define GRM_ERROR_MASK          0x0000007Fu

#define GRM_ERROR_ADDR_MASK     0x0000FFFFu

/* IRQ_STATUS and IRQ_MASK bits */
#define GRM_IRQ_ERROR           0x00000001u
#define GRM_IRQ_BABBLE          0x00000002u
#define GRM_IRQ_ECC             0x00000004u
#define GRM_IRQ_ROUTE           0x00000008u
#define GRM_IRQ_SPILL           0x00000010u
#define GRM_IRQ_TIME            0x00000020u
#define GRM_IRQ_BC_RX           0x00000040u
#define GRM_IRQ_MASK_ALL        0x0000007Fu

#define GRM_MCAST_WAIT_MASK     0x0000FFFFu
#define GRM_MCAST_WAIT_RESET    64u

#define GRM_TIME_CHAN_CHAN_MASK 0x0000001Fu
#define GRM_TIME_CHAN_CHAN_SHIFT 0u
#define GRM_TIME_CHAN_ENABLE    0x00000100u

#define GRM_SCRUB_INFO_ADDR_MASK    0x0000FFFFu
#define GRM_SCRUB_INFO_CLEARED      0x00010000u
#define GRM_SCRUB_INFO_COUNT_MASK   0xFF000000u
#define GRM_SCRUB_INFO_COUNT_SHIFT  24u

#define GRM_BABBLE_MASK         0x000003FFu

#define GRM_BC_QUIET_MASK       0x0000FFFFu

#define GRM_BC_TX2_MASK         0x0000FFFFu
#define GRM_BC_RX2_MASK         0x0000FFFFu

/* ============================================================================
 * Table windows (shadow copies, full-word writes only)
 * ============================================================================ */
#define GRM_PORT_CTRL_BASE      0x0080u
#define GRM_TIMEOUT_BASE        0x0100u
#define GRM_BCAST_BASE          0x0200u
#define GRM_VN_MAP_BASE         0x0400u
#define GRM_ROUTE_BASE          0x0800u
#define GRM_VN_INV_BASE         0x1000u
#define GRM_COUNTER_BASE        0x2000u

#define GRM_PORT_CTRL(p)        (GRM_PORT_CTRL_BASE + 4u * (p))
#define GRM_TIMEOUT_SRC(p)      (GRM_TIMEOUT_BASE + 8u * (p))
#define GRM_TIMEOUT_SINK(p)     (GRM_TIMEOUT_BASE + 8u * (p) + 4u)
#define GRM_BCAST(c)            (GRM_BCAST_BASE + 4u * (c))
#define GRM_VN_MAP(p, v)        (GRM_VN_MAP_BASE + 4u * ((p) * 8u + (v)))
#define GRM_ROUTE(a)            (GRM_ROUTE_BASE + 4u * (a))
#define GRM_VN_INV(p, n)        (GRM_VN_INV_BASE + 4u * ((p) * 64u + (n)))
#define GRM_COUNTER(i)          (GRM_COUNTER_BASE + 4u * (i))

/* Broadcast drop counters of port p */
#define GRM_COUNT_BC_DROP(p)    (460u + 2u * (p))
#define GRM_COUNT_BC_FULL(p)    (461u + 2u * (p))

/* PORT_CTRL */
#define GRM_PORT_CTRL_ENABLE        0x00000001u
#define GRM_PORT_CTRL_SHARE_MASK    0x00007F00u
#define GRM_PORT_CTRL_SHARE_SHIFT   8u
#define GRM_PORT_CTRL_SHARE_MAX     112u

/* TIMEOUT_SRC and TIMEOUT_SINK, in cycles, 0 disables */
#define GRM_TIMEOUT_MASK            0x000FFFFFu

/* BCAST */
#define GRM_BCAST_ENABLE            0x00000001u
#define GRM_BCAST_RATE_MASK         0x0000FF00u
#define GRM_BCAST_RATE_SHIFT        8u
#define GRM_BCAST_PORTS_MASK        0x03FF0000u
#define GRM_BCAST_PORTS_SHIFT       16u

/* VN_MAP */
#define GRM_VN_MAP_VN_MASK          0x0000003Fu
#define GRM_VN_MAP_VN_SHIFT         0u
#define GRM_VN_MAP_VALID            0x00000100u

/* ROUTE */
#define GRM_ROUTE_PORTS_MASK        0x000003FFu
#define GRM_ROUTE_PORTS_SHIFT       0u
#define GRM_ROUTE_MODE_MASK         0x00003000u
#define GRM_ROUTE_MODE_SHIFT        12u
#define GRM_ROUTE_DEL_MASK          0x03FF0000u
#define GRM_ROUTE_DEL_SHIFT         16u
#define GRM_ROUTE_MODE_SINGLE       0u
#define GRM_ROUTE_MODE_MCAST        1u
#define GRM_ROUTE_MODE_GROUP        2u

/* VN_INV, read-only */
#define GRM_VN_INV_VC_MASK          0x00000007u
#define GRM_VN_INV_VC_SHIFT         0u
#define GRM_VN_INV_VALID            0x00000100u

/* ============================================================================
 * In-band command packets to path address 0
 * ============================================================================ */
#define GRM_INBAND_MAX_WORDS        64u
#define GRM_INBAND_MAX_PATH         16u
#define GRM_INBAND_OP_READ          1u
#define GRM_INBAND_OP_WRITE         2u
#define GRM_INBAND_STATUS_DONE      0u
#define GRM_INBAND_STATUS_REJECTED  1u

/* ============================================================================
 * Counters (read-only), index i of GRM_COUNTER(i)
 * ============================================================================ */
#define GRM_CNT_RX_PACKETS(p, v)    ((p) * 8u + (v))
#define GRM_CNT_RX_EEPS(p, v)       (80u + (p) * 8u + (v))
#define GRM_CNT_TX_PACKETS(p, v)    (160u + (p) * 8u + (v))
#define GRM_CNT_TX_EEPS(p, v)       (240u + (p) * 8u + (v))
#define GRM_CNT_SPILLED(p, v)       (320u + (p) * 8u + (v))
#define GRM_CNT_PORT(p, k)          (400u + (p) * 6u + (k))

#define GRM_CNT_FRAMING             0u
#define GRM_CNT_CREDIT              1u
#define GRM_CNT_ECC_CORRECTED       2u
#define GRM_CNT_ECC_UNCORRECTABLE   3u
#define GRM_CNT_ROUTING             4u
#define GRM_CNT_INBAND              5u

#endif /* GRM_REGS_H */
