#ifndef BNT_FEED_REGS_H
#define BNT_FEED_REGS_H

/* identification */
#define BNT_FEED_ID                         0x000u
#define BNT_FEED_ID_RESET                   0x46440100u

/* parameters */
#define BNT_FEED_PARAM                      0x004u
#define BNT_FEED_PARAM_RESET                0x00020020u
#define BNT_FEED_PARAM_NUM_CH_SHIFT         0u
#define BNT_FEED_PARAM_NUM_CH_MASK          0x000000FFu
#define BNT_FEED_PARAM_CELLS_SHIFT          8u
#define BNT_FEED_PARAM_CELLS_MASK           0x00FFFF00u

/* control */
#define BNT_FEED_CTRL                       0x008u
#define BNT_FEED_CTRL_RESET                 0x00000000u
#define BNT_FEED_CTRL_CNT_CLR_SHIFT         1u
#define BNT_FEED_CTRL_CNT_CLR_MASK          0x00000002u

/* interrupts, same bits in status and enable */
#define BNT_FEED_IRQ_STATUS                 0x00Cu
#define BNT_FEED_IRQ_STATUS_RESET           0x00000000u
#define BNT_FEED_IRQ_ENABLE                 0x010u
#define BNT_FEED_IRQ_ENABLE_RESET           0x00000000u
#define BNT_FEED_IRQ_GAP_SHIFT              0u
#define BNT_FEED_IRQ_GAP_MASK               0x00000001u
#define BNT_FEED_IRQ_END_SHIFT              1u
#define BNT_FEED_IRQ_END_MASK               0x00000002u
#define BNT_FEED_IRQ_OVERFLOW_SHIFT         2u
#define BNT_FEED_IRQ_OVERFLOW_MASK          0x00000004u
#define BNT_FEED_IRQ_ERROR_SHIFT            3u
#define BNT_FEED_IRQ_ERROR_MASK             0x00000008u
#define BNT_FEED_IRQ_DRAINED_SHIFT          4u
#define BNT_FEED_IRQ_DRAINED_MASK           0x00000010u
#define BNT_FEED_IRQ_ALL_MASK               0x0000001Fu

/* own and gateway addresses, first byte of the frame in the most significant bits */
#define BNT_FEED_OWN_MAC_LO                 0x014u
#define BNT_FEED_OWN_MAC_LO_RESET           0x00000000u
#define BNT_FEED_OWN_MAC_HI                 0x018u
#define BNT_FEED_OWN_MAC_HI_RESET           0x00000000u
#define BNT_FEED_OWN_MAC_HI_MASK            0x0000FFFFu
#define BNT_FEED_OWN_IP                     0x01Cu
#define BNT_FEED_OWN_IP_RESET               0x00000000u
#define BNT_FEED_OWN_PORT                   0x020u
#define BNT_FEED_OWN_PORT_RESET             0x00000000u
#define BNT_FEED_OWN_PORT_MASK              0x0000FFFFu
#define BNT_FEED_GW_MAC_LO                  0x024u
#define BNT_FEED_GW_MAC_LO_RESET            0x00000000u
#define BNT_FEED_GW_MAC_HI                  0x028u
#define BNT_FEED_GW_MAC_HI_RESET            0x00000000u
#define BNT_FEED_GW_MAC_HI_MASK             0x0000FFFFu

/* timers and limits */
#define BNT_FEED_SKEW_WINDOW                0x02Cu
#define BNT_FEED_SKEW_WINDOW_RESET          0x00000000u
#define BNT_FEED_SKEW_WINDOW_MASK           0x0000FFFFu
#define BNT_FEED_RETX_TIMEOUT               0x030u
#define BNT_FEED_RETX_TIMEOUT_RESET         0x00000000u
#define BNT_FEED_RETX_TIMEOUT_MASK          0x000FFFFFu
#define BNT_FEED_RETX_LIMITS                0x034u
#define BNT_FEED_RETX_LIMITS_RESET          0x00000000u
#define BNT_FEED_RETX_LIMITS_RETRIES_SHIFT  0u
#define BNT_FEED_RETX_LIMITS_RETRIES_MASK   0x0000000Fu
#define BNT_FEED_RETX_LIMITS_MAX_COUNT_SHIFT 16u
#define BNT_FEED_RETX_LIMITS_MAX_COUNT_MASK 0xFFFF0000u

/* free cells and hold descriptors */
#define BNT_FEED_FREE_CELLS                 0x038u
#define BNT_FEED_FREE_CELLS_RESET           0x02000200u
#define BNT_FEED_FREE_CELLS_BANK_A_SHIFT    0u
#define BNT_FEED_FREE_CELLS_BANK_A_MASK     0x000003FFu
#define BNT_FEED_FREE_CELLS_BANK_B_SHIFT    16u
#define BNT_FEED_FREE_CELLS_BANK_B_MASK     0x03FF0000u
#define BNT_FEED_HOLD_FREE                  0x03Cu
#define BNT_FEED_HOLD_FREE_RESET            0x00800080u
#define BNT_FEED_HOLD_FREE_LINE_A_SHIFT     0u
#define BNT_FEED_HOLD_FREE_LINE_A_MASK      0x000000FFu
#define BNT_FEED_HOLD_FREE_LINE_B_SHIFT     16u
#define BNT_FEED_HOLD_FREE_LINE_B_MASK      0x00FF0000u

/* counters, read low word first */
#define BNT_FEED_NUM_CNT                    40u
#define BNT_FEED_CNT_STRIDE                 0x8u
#define BNT_FEED_CNT_LO(k)                  (0x100u + BNT_FEED_CNT_STRIDE * (unsigned)(k))
#define BNT_FEED_CNT_HI(k)                  (0x104u + BNT_FEED_CNT_STRIDE * (unsigned)(k))
#define BNT_FEED_CNT_LO_RESET               0x00000000u
#define BNT_FEED_CNT_HI_RESET               0x00000000u

#define BNT_FEED_LINE_A                     0u
#define BNT_FEED_LINE_B                     1u
#define BNT_FEED_LINE_CNT                   16u
#define BNT_FEED_CNT_LINE(line, i)          (BNT_FEED_LINE_CNT * (unsigned)(line) + (unsigned)(i))
#define BNT_FEED_CNT_GLOBAL(i)              (2u * BNT_FEED_LINE_CNT + (unsigned)(i))

#define BNT_FEED_CNT_FRAMES                 0u
#define BNT_FEED_CNT_RECORD                 1u
#define BNT_FEED_CNT_CONTROL                2u
#define BNT_FEED_CNT_DUPLICATE              3u
#define BNT_FEED_CNT_ERR_TUSER              4u
#define BNT_FEED_CNT_ERR_LENGTH             5u
#define BNT_FEED_CNT_ERR_IPV4               6u
#define BNT_FEED_CNT_ERR_PROTO              7u
#define BNT_FEED_CNT_ERR_FRAG               8u
#define BNT_FEED_CNT_ERR_CHANNEL            9u
#define BNT_FEED_CNT_ERR_SESSION            10u
#define BNT_FEED_CNT_OVF_CELLS              11u
#define BNT_FEED_CNT_OVF_HOLD               12u
#define BNT_FEED_CNT_DRAIN                  13u
#define BNT_FEED_CNT_RESYNC                 14u
#define BNT_FEED_CNT_RETX                   15u

#define BNT_FEED_CNT_REC_DATA               BNT_FEED_CNT_GLOBAL(0u)
#define BNT_FEED_CNT_REC_GAP                BNT_FEED_CNT_GLOBAL(1u)
#define BNT_FEED_CNT_REC_END                BNT_FEED_CNT_GLOBAL(2u)
#define BNT_FEED_CNT_MSG_LOST               BNT_FEED_CNT_GLOBAL(3u)
#define BNT_FEED_CNT_REQUESTS               BNT_FEED_CNT_GLOBAL(4u)
#define BNT_FEED_CNT_RETX_TIMEOUT           BNT_FEED_CNT_GLOBAL(5u)
#define BNT_FEED_CNT_REC_STALL              BNT_FEED_CNT_GLOBAL(6u)
#define BNT_FEED_CNT_SEQ_STALL              BNT_FEED_CNT_GLOBAL(7u)

/* channel table */
#define BNT_FEED_NUM_CH                     32u
#define BNT_FEED_CH_STRIDE                  0x40u
#define BNT_FEED_CH_BASE(c)                 (0x800u + BNT_FEED_CH_STRIDE * (unsigned)(c))
#define BNT_FEED_CH_CTRL(c)                 (BNT_FEED_CH_BASE(c) + 0x00u)
#define BNT_FEED_CH_GROUP_IP(c)             (BNT_FEED_CH_BASE(c) + 0x04u)
#define BNT_FEED_CH_GROUP_PORT(c)           (BNT_FEED_CH_BASE(c) + 0x08u)
#define BNT_FEED_CH_SERVER_IP(c)            (BNT_FEED_CH_BASE(c) + 0x0Cu)
#define BNT_FEED_CH_SERVER_PORT(c)          (BNT_FEED_CH_BASE(c) + 0x10u)
#define BNT_FEED_CH_HOLD_LIMIT(c)           (BNT_FEED_CH_BASE(c) + 0x14u)
#define BNT_FEED_CH_SESSION0(c)             (BNT_FEED_CH_BASE(c) + 0x18u)
#define BNT_FEED_CH_SESSION1(c)             (BNT_FEED_CH_BASE(c) + 0x1Cu)
#define BNT_FEED_CH_SESSION2(c)             (BNT_FEED_CH_BASE(c) + 0x20u)
#define BNT_FEED_CH_START_LO(c)             (BNT_FEED_CH_BASE(c) + 0x24u)
#define BNT_FEED_CH_START_HI(c)             (BNT_FEED_CH_BASE(c) + 0x28u)
#define BNT_FEED_CH_STATUS(c)               (BNT_FEED_CH_BASE(c) + 0x30u)
#define BNT_FEED_CH_E_LO(c)                 (BNT_FEED_CH_BASE(c) + 0x34u)
#define BNT_FEED_CH_E_HI(c)                 (BNT_FEED_CH_BASE(c) + 0x38u)
#define BNT_FEED_CH_RESET                   0x00000000u

#define BNT_FEED_CH_CTRL_ENABLE_SHIFT       0u
#define BNT_FEED_CH_CTRL_ENABLE_MASK        0x00000001u
#define BNT_FEED_CH_CTRL_LEARN_SHIFT        1u
#define BNT_FEED_CH_CTRL_LEARN_MASK         0x00000002u
#define BNT_FEED_CH_CTRL_RETX_SHIFT         2u
#define BNT_FEED_CH_CTRL_RETX_MASK          0x00000004u
#define BNT_FEED_CH_GROUP_PORT_MASK         0x0000FFFFu
#define BNT_FEED_CH_SERVER_PORT_MASK        0x0000FFFFu
#define BNT_FEED_CH_HOLD_LIMIT_MASK         0x000007FFu
#define BNT_FEED_CH_SESSION2_BYTES_SHIFT    16u
#define BNT_FEED_CH_SESSION2_BYTES_MASK     0xFFFF0000u
#define BNT_FEED_CH_STATUS_MODE_SHIFT       0u
#define BNT_FEED_CH_STATUS_MODE_MASK        0x00000007u
#define BNT_FEED_CH_STATUS_DRAINING_SHIFT   4u
#define BNT_FEED_CH_STATUS_DRAINING_MASK    0x00000010u
#define BNT_FEED_CH_STATUS_LEARNED_SHIFT    5u
#define BNT_FEED_CH_STATUS_LEARNED_MASK     0x00000020u
#define BNT_FEED_CH_STATUS_HELD_SHIFT       16u
#define BNT_FEED_CH_STATUS_HELD_MASK        0x07FF0000u

/* channel modes in CH_STATUS */
#define BNT_FEED_MODE_OFF                   0u
#define BNT_FEED_MODE_ARMED                 1u
#define BNT_FEED_MODE_RUN                   2u
#define BNT_FEED_MODE_WAIT                  3u
#define BNT_FEED_MODE_RECOVER               4u
#define BNT_FEED_MODE_ENDED                 5u

/* record header beat, byte offsets, little endian but for the session */
#define BNT_FEED_RH_BYTES                   64u
#define BNT_FEED_RH_TYPE                    0u
#define BNT_FEED_RH_CHANNEL                 1u
#define BNT_FEED_RH_SOURCE                  2u
#define BNT_FEED_RH_COUNT                   4u
#define BNT_FEED_RH_SKIP                    6u
#define BNT_FEED_RH_SEQ                     8u
#define BNT_FEED_RH_PAY_BYTES               16u
#define BNT_FEED_RH_LOST_SEQ                24u
#define BNT_FEED_RH_LOST_COUNT              32u
#define BNT_FEED_RH_SESSION                 40u
#define BNT_FEED_RH_SESSION_BYTES           10u

#define BNT_FEED_REC_DATA                   1u
#define BNT_FEED_REC_GAP                    2u
#define BNT_FEED_REC_END                    3u

#define BNT_FEED_SRC_LINE_A                 0u
#define BNT_FEED_SRC_LINE_B                 1u
#define BNT_FEED_SRC_RETX_A                 2u
#define BNT_FEED_SRC_RETX_B                 3u

/* field access */
#define BNT_FEED_FIELD_GET(reg, field, value) \
  (((value) & BNT_FEED_##reg##_##field##_MASK) >> BNT_FEED_##reg##_##field##_SHIFT)
#define BNT_FEED_FIELD_SET(reg, field, value) \
  (((unsigned)(value) << BNT_FEED_##reg##_##field##_SHIFT) & BNT_FEED_##reg##_##field##_MASK)

#endif
