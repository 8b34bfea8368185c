/* Olivares-MTL register map */

#ifndef OLV_MTL_REGS_H
#define OLV_MTL_REGS_H

/* Byte offsets from the block's APB base. Every register is 32 bits wide and
 * reserved bits read zero. */

/* identification */
#define OLV_MTL_ID                            0x000u
#define OLV_MTL_ID_RESET                      0x4D540001u

#define OLV_MTL_CAP                           0x004u
#define OLV_MTL_CAP_TAGS_LOG2_MASK            0x0000000Fu
#define OLV_MTL_CAP_TAGS_LOG2_SHIFT           0
#define OLV_MTL_CAP_ID_W_MASK                 0x000001F0u
#define OLV_MTL_CAP_ID_W_SHIFT                4
#define OLV_MTL_CAP_CPL_DEPTH_MASK            0x0001FE00u
#define OLV_MTL_CAP_CPL_DEPTH_SHIFT           9
/* CAP depends on the build. This is the default build: 256 tags, 10-bit
 * IDs, 64 completer entries. */
#define OLV_MTL_CAP_RESET                     0x000080A8u

/* control, effective from the cycle after the write */
#define OLV_MTL_CTRL                          0x008u
#define OLV_MTL_CTRL_REQ_ENABLE_MASK          0x00000001u
#define OLV_MTL_CTRL_REQ_ENABLE_SHIFT         0
#define OLV_MTL_CTRL_CPL_ENABLE_MASK          0x00000002u
#define OLV_MTL_CTRL_CPL_ENABLE_SHIFT         1
#define OLV_MTL_CTRL_RESET                    0x00000000u

/* status */
#define OLV_MTL_STATUS                        0x010u
#define OLV_MTL_STATUS_TL_UP_MASK             0x00000001u
#define OLV_MTL_STATUS_TL_UP_SHIFT            0
#define OLV_MTL_STATUS_MEM_READY_MASK         0x00000002u
#define OLV_MTL_STATUS_MEM_READY_SHIFT        1
#define OLV_MTL_STATUS_REQ_BUSY_MASK          0x00000004u
#define OLV_MTL_STATUS_REQ_BUSY_SHIFT         2
#define OLV_MTL_STATUS_CPL_BUSY_MASK          0x00000008u
#define OLV_MTL_STATUS_CPL_BUSY_SHIFT         3

/* interrupts, the same bits in IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define OLV_MTL_IRQ_STATUS                    0x014u
#define OLV_MTL_IRQ_STATUS_RESET              0x00000000u
#define OLV_MTL_IRQ_ENABLE                    0x018u
#define OLV_MTL_IRQ_ENABLE_RESET              0x00000000u
#define OLV_MTL_IRQ_TIMEOUT                   0x00000001u
#define OLV_MTL_IRQ_BAD_RESPONSE              0x00000002u
#define OLV_MTL_IRQ_MALFORMED                 0x00000004u
#define OLV_MTL_IRQ_FLUSH                     0x00000008u
#define OLV_MTL_IRQ_ALL_MASK                  0x0000000Fu

/* completer aperture, inclusive 49-bit block addresses (byte address bits
 * 56:8). An empty aperture has the base above the limit. */
#define OLV_MTL_APERTURE_BASE_LO              0x020u
#define OLV_MTL_APERTURE_BASE_HI              0x024u
#define OLV_MTL_APERTURE_LIMIT_LO             0x028u
#define OLV_MTL_APERTURE_LIMIT_HI             0x02Cu
#define OLV_MTL_APERTURE_LO_MASK              0xFFFFFFFFu
#define OLV_MTL_APERTURE_HI_MASK              0x0001FFFFu
#define OLV_MTL_APERTURE_HI_SHIFT             32
#define OLV_MTL_APERTURE_RESET                0x00000000u

/* completion timeout: a tick every TICK cycles, LIMIT ticks (0 acts as 1) */
#define OLV_MTL_TIMEOUT                       0x030u
#define OLV_MTL_TIMEOUT_TICK_MASK             0x0000FFFFu
#define OLV_MTL_TIMEOUT_TICK_SHIFT            0
#define OLV_MTL_TIMEOUT_LIMIT_MASK            0x00070000u
#define OLV_MTL_TIMEOUT_LIMIT_SHIFT           16
#define OLV_MTL_TIMEOUT_RESET                 0x00070400u

/* cycles a part-filled header-only flit yields to the other VC */
#define OLV_MTL_PACK_WAIT                     0x034u
#define OLV_MTL_PACK_WAIT_MASK                0x0000000Fu
#define OLV_MTL_PACK_WAIT_SHIFT               0
#define OLV_MTL_PACK_WAIT_RESET               0x00000004u

/* event counters, 16 bits, saturating, any write clears */
#define OLV_MTL_CNT_MASK                      0x0000FFFFu
#define OLV_MTL_CNT_RESET                     0x00000000u
#define OLV_MTL_CNT_BAD_REQUEST               0x080u
#define OLV_MTL_CNT_LINK_DOWN                 0x084u
#define OLV_MTL_CNT_TIMEOUT                   0x088u
#define OLV_MTL_CNT_LATE_RESPONSE             0x08Cu
#define OLV_MTL_CNT_BAD_RESPONSE              0x090u
#define OLV_MTL_CNT_ADDRESS_ERROR             0x094u
#define OLV_MTL_CNT_MEMORY_ERROR              0x098u
#define OLV_MTL_CNT_MALFORMED                 0x09Cu
#define OLV_MTL_CNT_FLUSH                     0x0A0u
#define OLV_MTL_CNT_REQUEST                   0x0A4u
#define OLV_MTL_CNT_RESPONSE                  0x0A8u
#define OLV_MTL_CNT_COMPLETION                0x0ACu

#endif /* OLV_MTL_REGS_H */
