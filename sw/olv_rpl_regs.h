/* Olivares-RPL register map */

#ifndef OLV_RPL_REGS_H
#define OLV_RPL_REGS_H

/* Byte offsets from the block's APB base. Every register is 32 bits wide and
 * reserved bits read zero. */

/* identification */
#define OLV_RPL_ID                            0x000u
#define OLV_RPL_ID_RESET                      0x52500101u

#define OLV_RPL_CAP                           0x004u
#define OLV_RPL_CAP_NUM_VC_MASK               0x00000007u
#define OLV_RPL_CAP_NUM_VC_SHIFT              0
#define OLV_RPL_CAP_REPLAY_DEPTH_MASK         0x00001FF0u
#define OLV_RPL_CAP_REPLAY_DEPTH_SHIFT        4
#define OLV_RPL_CAP_RX_DEPTH_MASK             0x01FF0000u
#define OLV_RPL_CAP_RX_DEPTH_SHIFT            16
/* CAP depends on the build. This is the default build: 2 VCs, both depths 128. */
#define OLV_RPL_CAP_RESET                     0x00800802u

/* control */
#define OLV_RPL_CTRL                          0x008u
#define OLV_RPL_CTRL_ENABLE_MASK              0x00000001u
#define OLV_RPL_CTRL_ENABLE_SHIFT             0
#define OLV_RPL_CTRL_RESET                    0x00000000u

/* status */
#define OLV_RPL_STATUS                        0x010u
#define OLV_RPL_STATUS_STATE_MASK             0x00000003u
#define OLV_RPL_STATUS_STATE_SHIFT            0
#define OLV_RPL_STATUS_PEER_INIT_SEEN_MASK    0x00000004u
#define OLV_RPL_STATUS_PEER_INIT_SEEN_SHIFT   2
#define OLV_RPL_STATUS_RETRAIN_BLOCKED_MASK   0x00000008u
#define OLV_RPL_STATUS_RETRAIN_BLOCKED_SHIFT  3
#define OLV_RPL_STATUS_REPLAY_BUSY_MASK       0x00000010u
#define OLV_RPL_STATUS_REPLAY_BUSY_SHIFT      4
#define OLV_RPL_STATUS_SPLIT_ERROR_MASK       0x00000020u
#define OLV_RPL_STATUS_SPLIT_ERROR_SHIFT      5

/* interrupts, the same bits in IRQ_STATUS and IRQ_ENABLE */
#define OLV_RPL_IRQ_STATUS                    0x014u
#define OLV_RPL_IRQ_STATUS_RESET              0x00000000u
#define OLV_RPL_IRQ_ENABLE                    0x018u
#define OLV_RPL_IRQ_ENABLE_RESET              0x00000000u
#define OLV_RPL_IRQ_UP                        0x00000001u
#define OLV_RPL_IRQ_FLUSH                     0x00000002u
#define OLV_RPL_IRQ_CRC                       0x00000004u
#define OLV_RPL_IRQ_DROP                      0x00000008u
#define OLV_RPL_IRQ_PROTO                     0x00000010u
#define OLV_RPL_IRQ_RETRY                     0x00000020u
#define OLV_RPL_IRQ_SPLIT                     0x00000040u
#define OLV_RPL_IRQ_REPLAY_TIMER              0x00000080u
#define OLV_RPL_IRQ_ALL_MASK                  0x000000FFu

/* receive region size per VC, zero and read-only for VCs at or above NUM_VC */
#define OLV_RPL_CREDIT0                       0x020u
#define OLV_RPL_CREDIT1                       0x024u
#define OLV_RPL_CREDIT2                       0x028u
#define OLV_RPL_CREDIT3                       0x02Cu
#define OLV_RPL_CREDIT_MASK                   0x000001FFu
#define OLV_RPL_CREDIT_SHIFT                  0
/* RX_DEPTH / NUM_VC in the default build, for CREDIT0 and CREDIT1 */
#define OLV_RPL_CREDIT_RESET                  0x00000040u

/* timers and limits, in clock cycles */
#define OLV_RPL_ACK_DELAY                     0x030u
#define OLV_RPL_ACK_DELAY_MASK                0x000000FFu
#define OLV_RPL_ACK_DELAY_SHIFT               0
#define OLV_RPL_ACK_DELAY_RESET               0x00000010u

#define OLV_RPL_REPLAY_TIMEOUT                0x034u
#define OLV_RPL_REPLAY_TIMEOUT_MASK           0x0000FFFFu
#define OLV_RPL_REPLAY_TIMEOUT_SHIFT          0
#define OLV_RPL_REPLAY_TIMEOUT_RESET          0x00000400u

#define OLV_RPL_NAK_TIMEOUT                   0x038u
#define OLV_RPL_NAK_TIMEOUT_MASK              0x0000FFFFu
#define OLV_RPL_NAK_TIMEOUT_SHIFT             0
#define OLV_RPL_NAK_TIMEOUT_RESET             0x00000100u

#define OLV_RPL_REFRESH_TIMEOUT               0x03Cu
#define OLV_RPL_REFRESH_TIMEOUT_MASK          0x0000FFFFu
#define OLV_RPL_REFRESH_TIMEOUT_SHIFT         0
#define OLV_RPL_REFRESH_TIMEOUT_RESET         0x00000800u

#define OLV_RPL_INIT_INTERVAL                 0x040u
#define OLV_RPL_INIT_INTERVAL_MASK            0x0000FFFFu
#define OLV_RPL_INIT_INTERVAL_SHIFT           0
#define OLV_RPL_INIT_INTERVAL_RESET           0x00000040u

#define OLV_RPL_RETRY_LIMIT                   0x044u
#define OLV_RPL_RETRY_LIMIT_MASK              0x0000000Fu
#define OLV_RPL_RETRY_LIMIT_SHIFT             0
#define OLV_RPL_RETRY_LIMIT_RESET             0x00000003u

/* event counters, 16 bits, saturating, any write clears */
#define OLV_RPL_CNT_MASK                      0x0000FFFFu
#define OLV_RPL_CNT_CRC                       0x080u
#define OLV_RPL_CNT_CRC_RESET                 0x00000000u
#define OLV_RPL_CNT_DROP                      0x084u
#define OLV_RPL_CNT_DROP_RESET                0x00000000u
#define OLV_RPL_CNT_DUP                       0x088u
#define OLV_RPL_CNT_DUP_RESET                 0x00000000u
#define OLV_RPL_CNT_NAK_TX                    0x08Cu
#define OLV_RPL_CNT_NAK_TX_RESET              0x00000000u
#define OLV_RPL_CNT_NAK_RX                    0x090u
#define OLV_RPL_CNT_NAK_RX_RESET              0x00000000u
#define OLV_RPL_CNT_REPLAY                    0x094u
#define OLV_RPL_CNT_REPLAY_RESET              0x00000000u
#define OLV_RPL_CNT_REPLAY_TIMER              0x098u
#define OLV_RPL_CNT_REPLAY_TIMER_RESET        0x00000000u
#define OLV_RPL_CNT_PROTO                     0x09Cu
#define OLV_RPL_CNT_PROTO_RESET               0x00000000u
#define OLV_RPL_CNT_FLUSH                     0x0A0u
#define OLV_RPL_CNT_FLUSH_RESET               0x00000000u
#define OLV_RPL_CNT_RETRAIN                   0x0A4u
#define OLV_RPL_CNT_RETRAIN_RESET             0x00000000u
#define OLV_RPL_CNT_NAK_TIMEOUT               0x0A8u
#define OLV_RPL_CNT_NAK_TIMEOUT_RESET         0x00000000u
#define OLV_RPL_CNT_REFRESH                   0x0ACu
#define OLV_RPL_CNT_REFRESH_RESET             0x00000000u

/* layer states */
#define OLV_RPL_STATE_DISABLED                0u
#define OLV_RPL_STATE_INIT                    1u
#define OLV_RPL_STATE_RUNNING                 2u

#endif /* OLV_RPL_REGS_H */
