/* Olivares-LPM register map */

#ifndef OLV_LPM_REGS_H
#define OLV_LPM_REGS_H

/* Byte offsets from the block's APB base. Every register is 32 bits wide and
 * reserved bits read zero. */

/* identification */
#define OLV_LPM_ID                        0x000u
#define OLV_LPM_ID_RESET                  0x4F4C0100u

#define OLV_LPM_CAP                       0x004u
#define OLV_LPM_CAP_L0S_MASK              0x00000001u
#define OLV_LPM_CAP_L0S_SHIFT             0
#define OLV_LPM_CAP_X2_MASK               0x00000002u
#define OLV_LPM_CAP_X2_SHIFT              1
#define OLV_LPM_CAP_RESIDENCY_MASK        0x00000004u
#define OLV_LPM_CAP_RESIDENCY_SHIFT       2
#define OLV_LPM_CAP_LANE_W_MASK           0x0FFF0000u
#define OLV_LPM_CAP_LANE_W_SHIFT          16
/* CAP depends on the build. This is the default build with 320-bit lanes. */
#define OLV_LPM_CAP_RESET                 0x01400007u

/* control */
#define OLV_LPM_CTRL                      0x008u
#define OLV_LPM_CTRL_ENABLE_MASK          0x00000001u
#define OLV_LPM_CTRL_ENABLE_SHIFT         0
#define OLV_LPM_CTRL_L0S_EN_MASK          0x00000002u
#define OLV_LPM_CTRL_L0S_EN_SHIFT         1
#define OLV_LPM_CTRL_L1_EN_MASK           0x00000004u
#define OLV_LPM_CTRL_L1_EN_SHIFT          2
#define OLV_LPM_CTRL_TIE_BREAK_MASK       0x00000008u
#define OLV_LPM_CTRL_TIE_BREAK_SHIFT      3
#define OLV_LPM_CTRL_TARGET_WIDTH_MASK    0x00000030u
#define OLV_LPM_CTRL_TARGET_WIDTH_SHIFT   4
#define OLV_LPM_CTRL_RESET                0x00000030u

#define OLV_LPM_CMD                       0x00Cu
#define OLV_LPM_CMD_RETRAIN_MASK          0x00000001u
#define OLV_LPM_CMD_RETRAIN_SHIFT         0
#define OLV_LPM_CMD_WAKE_MASK             0x00000002u
#define OLV_LPM_CMD_WAKE_SHIFT            1
#define OLV_LPM_CMD_RESET                 0x00000000u

/* status */
#define OLV_LPM_STATUS                    0x010u
#define OLV_LPM_STATUS_LINK_STATE_MASK    0x00000007u
#define OLV_LPM_STATUS_LINK_STATE_SHIFT   0
#define OLV_LPM_STATUS_TX_WIDTH_MASK      0x00000030u
#define OLV_LPM_STATUS_TX_WIDTH_SHIFT     4
#define OLV_LPM_STATUS_RX_WIDTH_MASK      0x000000C0u
#define OLV_LPM_STATUS_RX_WIDTH_SHIFT     6
#define OLV_LPM_STATUS_TX_L0S_MASK        0x00000300u
#define OLV_LPM_STATUS_TX_L0S_SHIFT       8
#define OLV_LPM_STATUS_RX_L0S_MASK        0x00000400u
#define OLV_LPM_STATUS_RX_L0S_SHIFT       10
#define OLV_LPM_STATUS_WIDTH_BUSY_MASK    0x00000800u
#define OLV_LPM_STATUS_WIDTH_BUSY_SHIFT   11
#define OLV_LPM_STATUS_RX_ARMED_MASK      0x00001000u
#define OLV_LPM_STATUS_RX_ARMED_SHIFT     12
#define OLV_LPM_STATUS_PEER_L0S_MASK      0x00002000u
#define OLV_LPM_STATUS_PEER_L0S_SHIFT     13
#define OLV_LPM_STATUS_PEER_X2_MASK       0x00004000u
#define OLV_LPM_STATUS_PEER_X2_SHIFT      14
#define OLV_LPM_STATUS_WIDTH_RESULT_MASK  0x000F0000u
#define OLV_LPM_STATUS_WIDTH_RESULT_SHIFT 16

#define OLV_LPM_LANE_STATUS               0x014u
#define OLV_LPM_LANE_STATUS_RX_LOCK_MASK  0x000000FFu
#define OLV_LPM_LANE_STATUS_RX_LOCK_SHIFT 0
#define OLV_LPM_LANE_STATUS_RX_EIDLE_MASK 0x0000FF00u
#define OLV_LPM_LANE_STATUS_RX_EIDLE_SHIFT 8
#define OLV_LPM_LANE_STATUS_TX_P0_MASK    0x00FF0000u
#define OLV_LPM_LANE_STATUS_TX_P0_SHIFT   16
#define OLV_LPM_LANE_STATUS_RX_P0_MASK    0xFF000000u
#define OLV_LPM_LANE_STATUS_RX_P0_SHIFT   24

/* interrupts, the same bits in IRQ_STATUS and IRQ_ENABLE */
#define OLV_LPM_IRQ_STATUS                0x018u
#define OLV_LPM_IRQ_STATUS_RESET          0x00000000u
#define OLV_LPM_IRQ_ENABLE                0x01Cu
#define OLV_LPM_IRQ_ENABLE_RESET          0x00000000u
#define OLV_LPM_IRQ_LINK_UP               0x00000001u
#define OLV_LPM_IRQ_LINK_DOWN             0x00000002u
#define OLV_LPM_IRQ_RETRAIN               0x00000004u
#define OLV_LPM_IRQ_WIDTH_DONE            0x00000008u
#define OLV_LPM_IRQ_WIDTH_FAIL            0x00000010u
#define OLV_LPM_IRQ_MARKER_DEADLINE       0x00000020u
#define OLV_LPM_IRQ_L1_ENTER              0x00000040u
#define OLV_LPM_IRQ_L1_EXIT               0x00000080u
#define OLV_LPM_IRQ_L1_ABANDON            0x00000100u
#define OLV_LPM_IRQ_DROP                  0x00000200u
#define OLV_LPM_IRQ_ALL_MASK              0x000003FFu

/* timers and timeouts, in clock cycles */
#define OLV_LPM_L0S_IDLE                  0x020u
#define OLV_LPM_L0S_IDLE_MASK             0x00000FFFu
#define OLV_LPM_L0S_IDLE_SHIFT            0
#define OLV_LPM_L0S_IDLE_RESET            0x00000140u

#define OLV_LPM_L1_IDLE                   0x024u
#define OLV_LPM_L1_IDLE_MASK              0x0007FFFFu
#define OLV_LPM_L1_IDLE_SHIFT             0
#define OLV_LPM_L1_IDLE_RESET             0x00007D00u

#define OLV_LPM_L0S_EXIT                  0x028u
#define OLV_LPM_L0S_EXIT_FTS_COUNT_MASK   0x000000FFu
#define OLV_LPM_L0S_EXIT_FTS_COUNT_SHIFT  0
#define OLV_LPM_L0S_EXIT_TIMEOUT_MASK     0x0FFF0000u
#define OLV_LPM_L0S_EXIT_TIMEOUT_SHIFT    16
#define OLV_LPM_L0S_EXIT_RESET            0x01000010u

#define OLV_LPM_TRAIN_TIMEOUT             0x02Cu
#define OLV_LPM_TRAIN_TIMEOUT_LOCK_MASK   0x0000FFFFu
#define OLV_LPM_TRAIN_TIMEOUT_LOCK_SHIFT  0
#define OLV_LPM_TRAIN_TIMEOUT_CFG_MASK    0xFFFF0000u
#define OLV_LPM_TRAIN_TIMEOUT_CFG_SHIFT   16
#define OLV_LPM_TRAIN_TIMEOUT_RESET       0x10001000u

#define OLV_LPM_TRAIN_CFG                 0x030u
#define OLV_LPM_TRAIN_CFG_CFG_COUNT_MASK  0x0000000Fu
#define OLV_LPM_TRAIN_CFG_CFG_COUNT_SHIFT 0
#define OLV_LPM_TRAIN_CFG_RESET           0x00000004u

#define OLV_LPM_WIDTH_TIMEOUT             0x034u
#define OLV_LPM_WIDTH_TIMEOUT_RESP_MASK   0x00000FFFu
#define OLV_LPM_WIDTH_TIMEOUT_RESP_SHIFT  0
#define OLV_LPM_WIDTH_TIMEOUT_RETRY_MASK  0x00007000u
#define OLV_LPM_WIDTH_TIMEOUT_RETRY_SHIFT 12
#define OLV_LPM_WIDTH_TIMEOUT_RESET       0x00003100u

#define OLV_LPM_UPSHIFT_TIMEOUT           0x038u
#define OLV_LPM_UPSHIFT_TIMEOUT_MASK      0x0000FFFFu
#define OLV_LPM_UPSHIFT_TIMEOUT_SHIFT     0
#define OLV_LPM_UPSHIFT_TIMEOUT_RESET     0x00001000u

#define OLV_LPM_MARKER_DEADLINE           0x03Cu
#define OLV_LPM_MARKER_DEADLINE_MASK      0x0000FFFFu
#define OLV_LPM_MARKER_DEADLINE_SHIFT     0
#define OLV_LPM_MARKER_DEADLINE_RESET     0x00005000u

#define OLV_LPM_L1_HS_TIMEOUT             0x040u
#define OLV_LPM_L1_HS_TIMEOUT_MASK        0x0000FFFFu
#define OLV_LPM_L1_HS_TIMEOUT_SHIFT       0
#define OLV_LPM_L1_HS_TIMEOUT_RESET       0x00000400u

/* error counters, 16 bits, saturating, any write clears */
#define OLV_LPM_CNT_MASK                  0x0000FFFFu
#define OLV_LPM_CNT_DROP                  0x080u
#define OLV_LPM_CNT_DROP_RESET            0x00000000u
#define OLV_LPM_CNT_REJECT                0x084u
#define OLV_LPM_CNT_REJECT_RESET          0x00000000u
#define OLV_LPM_CNT_RETRAIN               0x088u
#define OLV_LPM_CNT_RETRAIN_RESET         0x00000000u
#define OLV_LPM_CNT_WIDTH_FAIL            0x08Cu
#define OLV_LPM_CNT_WIDTH_FAIL_RESET      0x00000000u

/* residency counters, 32 bits, wrapping, any write clears; zero when not built */
#define OLV_LPM_RES_X8                    0x0A0u
#define OLV_LPM_RES_X8_RESET              0x00000000u
#define OLV_LPM_RES_X4                    0x0A4u
#define OLV_LPM_RES_X4_RESET              0x00000000u
#define OLV_LPM_RES_X2                    0x0A8u
#define OLV_LPM_RES_X2_RESET              0x00000000u
#define OLV_LPM_RES_L0S                   0x0ACu
#define OLV_LPM_RES_L0S_RESET             0x00000000u
#define OLV_LPM_RES_L1                    0x0B0u
#define OLV_LPM_RES_L1_RESET              0x00000000u
#define OLV_LPM_RES_TRAIN                 0x0B4u
#define OLV_LPM_RES_TRAIN_RESET           0x00000000u

/* field codes */
#define OLV_LPM_WIDTH_NONE                0u
#define OLV_LPM_WIDTH_X2                  1u
#define OLV_LPM_WIDTH_X4                  2u
#define OLV_LPM_WIDTH_X8                  3u

#define OLV_LPM_LINK_DISABLED             0u
#define OLV_LPM_LINK_TRAINING             1u
#define OLV_LPM_LINK_L0                   2u
#define OLV_LPM_LINK_L1_ENTRY             3u
#define OLV_LPM_LINK_L1                   4u
#define OLV_LPM_LINK_DOWN                 5u

#define OLV_LPM_TX_L0S_L0                 0u
#define OLV_LPM_TX_L0S_ENTRY              1u
#define OLV_LPM_TX_L0S_L0S                2u
#define OLV_LPM_TX_L0S_EXIT               3u

#define OLV_LPM_WRES_NONE                 0u
#define OLV_LPM_WRES_DONE                 1u
#define OLV_LPM_WRES_NAK                  2u
#define OLV_LPM_WRES_TIMEOUT              3u
#define OLV_LPM_WRES_ABORT                4u
#define OLV_LPM_WRES_REFUSED              5u

#endif /* OLV_LPM_REGS_H */
