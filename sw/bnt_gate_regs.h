#ifndef BNT_GATE_REGS_H
#define BNT_GATE_REGS_H

/* identification */
#define BNT_GATE_ID                         0x000u
#define BNT_GATE_ID_RESET                   0x47540100u

/* parameters */
#define BNT_GATE_PARAM                      0x004u
#define BNT_GATE_PARAM_RESET                0x80200804u
#define BNT_GATE_PARAM_NUM_SES_SHIFT        0u
#define BNT_GATE_PARAM_NUM_SES_MASK         0x000000FFu
#define BNT_GATE_PARAM_WAYS_SHIFT           8u
#define BNT_GATE_PARAM_WAYS_MASK            0x0000FF00u
#define BNT_GATE_PARAM_SETS_SHIFT           16u
#define BNT_GATE_PARAM_SETS_MASK            0x00FF0000u
#define BNT_GATE_PARAM_NUM_SLOT_SHIFT       24u
#define BNT_GATE_PARAM_NUM_SLOT_MASK        0xFF000000u

/* control */
#define BNT_GATE_CTRL                       0x008u
#define BNT_GATE_CTRL_RESET                 0x00000000u
#define BNT_GATE_CTRL_KILL_SHIFT            0u
#define BNT_GATE_CTRL_KILL_MASK             0x00000001u
#define BNT_GATE_CTRL_CNT_CLR_SHIFT         1u
#define BNT_GATE_CTRL_CNT_CLR_MASK          0x00000002u

/* status */
#define BNT_GATE_STATUS                     0x00Cu
#define BNT_GATE_STATUS_RESET               0x00000000u
#define BNT_GATE_STATUS_KILL_PIN_SHIFT      0u
#define BNT_GATE_STATUS_KILL_PIN_MASK       0x00000001u
#define BNT_GATE_STATUS_ORD_SYNC_SHIFT      1u
#define BNT_GATE_STATUS_ORD_SYNC_MASK       0x00000002u
#define BNT_GATE_STATUS_RSP_SYNC_SHIFT      2u
#define BNT_GATE_STATUS_RSP_SYNC_MASK       0x00000004u
#define BNT_GATE_STATUS_IDLE_SHIFT          3u
#define BNT_GATE_STATUS_IDLE_MASK           0x00000008u

/* interrupts, same bits in status and enable */
#define BNT_GATE_IRQ_STATUS                 0x010u
#define BNT_GATE_IRQ_STATUS_RESET           0x00000000u
#define BNT_GATE_IRQ_ENABLE                 0x014u
#define BNT_GATE_IRQ_ENABLE_RESET           0x00000000u
#define BNT_GATE_IRQ_UNMATCHED_SHIFT        0u
#define BNT_GATE_IRQ_UNMATCHED_MASK         0x00000001u
#define BNT_GATE_IRQ_RSP_LOST_SHIFT         1u
#define BNT_GATE_IRQ_RSP_LOST_MASK          0x00000002u
#define BNT_GATE_IRQ_RSP_FORMAT_SHIFT       2u
#define BNT_GATE_IRQ_RSP_FORMAT_MASK        0x00000004u
#define BNT_GATE_IRQ_KILL_PIN_SHIFT         3u
#define BNT_GATE_IRQ_KILL_PIN_MASK          0x00000008u
#define BNT_GATE_IRQ_CMD_DONE_SHIFT         4u
#define BNT_GATE_IRQ_CMD_DONE_MASK          0x00000010u
#define BNT_GATE_IRQ_REJECT_SHIFT           5u
#define BNT_GATE_IRQ_REJECT_MASK            0x00000020u
#define BNT_GATE_IRQ_ALL_MASK               0x0000003Fu

/* rate ticks, 0 turns the rate check off */
#define BNT_GATE_RATE_PERIOD                0x018u
#define BNT_GATE_RATE_PERIOD_RESET          0x00000000u
#define BNT_GATE_RATE_PERIOD_MASK           0x0000FFFFu
#define BNT_GATE_RATE_PERIOD_MIN            128u

/* commands, data first, then CMD */
#define BNT_GATE_CMD                        0x020u
#define BNT_GATE_CMD_RESET                  0x00000000u
#define BNT_GATE_CMD_OP_SHIFT               0u
#define BNT_GATE_CMD_OP_MASK                0x0000000Fu
#define BNT_GATE_CMD_INDEX_SHIFT            8u
#define BNT_GATE_CMD_INDEX_MASK             0x0000FF00u
#define BNT_GATE_CMD_SESSION_SHIFT          24u
#define BNT_GATE_CMD_SESSION_MASK           0x03000000u

#define BNT_GATE_CMD_STATUS                 0x024u
#define BNT_GATE_CMD_STATUS_RESET           0x00000000u
#define BNT_GATE_CMD_STATUS_BUSY_SHIFT      0u
#define BNT_GATE_CMD_STATUS_BUSY_MASK       0x00000001u
#define BNT_GATE_CMD_STATUS_VALID_SHIFT     1u
#define BNT_GATE_CMD_STATUS_VALID_MASK      0x00000002u
#define BNT_GATE_CMD_STATUS_RESULT_SHIFT    4u
#define BNT_GATE_CMD_STATUS_RESULT_MASK     0x000000F0u

#define BNT_GATE_NUM_CMD_DATA               8u
#define BNT_GATE_CMD_DATA(j)                (0x040u + 4u * (unsigned)(j))
#define BNT_GATE_CMD_DATA_RESET             0x00000000u

#define BNT_GATE_OP_SYM_ADD                 1u
#define BNT_GATE_OP_SYM_DEL                 2u
#define BNT_GATE_OP_LIMIT_WRITE             3u
#define BNT_GATE_OP_POS_WRITE               4u
#define BNT_GATE_OP_ORDER_LOAD              5u
#define BNT_GATE_OP_CREDIT_LIMIT            6u
#define BNT_GATE_OP_CREDIT_ADJUST           7u
#define BNT_GATE_OP_REFNUM_WRITE            8u
#define BNT_GATE_OP_RATE_WRITE              9u
#define BNT_GATE_OP_READ_SYM                10u
#define BNT_GATE_OP_READ_LIMITS             11u
#define BNT_GATE_OP_READ_ORDER              12u
#define BNT_GATE_OP_READ_SES                13u
#define BNT_GATE_OP_ORDER_DROP              14u

#define BNT_GATE_RESULT_OK                  0u
#define BNT_GATE_RESULT_BAD_OP              1u
#define BNT_GATE_RESULT_HASH                2u
#define BNT_GATE_RESULT_WAY_USED            3u
#define BNT_GATE_RESULT_NO_SYMBOL           4u
#define BNT_GATE_RESULT_SLOT_USED           5u
#define BNT_GATE_RESULT_RANGE               6u
#define BNT_GATE_RESULT_DUPLICATE           7u
#define BNT_GATE_RESULT_NO_ORDER            8u

/* limits, word j of CMD_DATA */
#define BNT_GATE_LIM_MAX_QTY                0u
#define BNT_GATE_LIM_PRICE_LO               1u
#define BNT_GATE_LIM_PRICE_HI               2u
#define BNT_GATE_LIM_MAX_NOTIONAL_LO        3u
#define BNT_GATE_LIM_MAX_NOTIONAL_HI        4u
#define BNT_GATE_LIM_MAX_LONG               5u
#define BNT_GATE_LIM_MAX_SHORT              6u
#define BNT_GATE_LIM_FLAGS                  7u
#define BNT_GATE_LIM_FLAGS_HALTED_MASK      0x00000001u
#define BNT_GATE_LIM_FLAGS_SHORT_OK_MASK    0x00000002u

/* READ_SYM, word j of CMD_DATA, 40-bit values sign-extended */
#define BNT_GATE_SYM_KEY_HI                 0u
#define BNT_GATE_SYM_KEY_LO                 1u
#define BNT_GATE_SYM_POS                    2u
#define BNT_GATE_SYM_LONG_ROOM              4u
#define BNT_GATE_SYM_SHORT_ROOM             6u

/* ORDER_LOAD and READ_ORDER, word j of CMD_DATA */
#define BNT_GATE_ORD_REFNUM                 0u
#define BNT_GATE_ORD_INFO                   1u
#define BNT_GATE_ORD_PRICE                  2u
#define BNT_GATE_ORD_QTY                    3u
#define BNT_GATE_ORD_NOTIONAL               4u
#define BNT_GATE_ORD_REPLACED_BY            6u
#define BNT_GATE_ORD_INFO_SYMBOL_SHIFT      0u
#define BNT_GATE_ORD_INFO_SYMBOL_MASK       0x000000FFu
#define BNT_GATE_ORD_INFO_SIDE_SHIFT        8u
#define BNT_GATE_ORD_INFO_SIDE_MASK         0x00000300u
#define BNT_GATE_ORD_INFO_OPEN_SHIFT        16u
#define BNT_GATE_ORD_INFO_OPEN_MASK         0x00010000u
#define BNT_GATE_ORD_INFO_REPLACING_SHIFT   17u
#define BNT_GATE_ORD_INFO_REPLACING_MASK    0x00020000u
#define BNT_GATE_ORD_INFO_HAS_ORIG_SHIFT    18u
#define BNT_GATE_ORD_INFO_HAS_ORIG_MASK     0x00040000u
#define BNT_GATE_ORD_INFO_ORIG_SHIFT        24u
#define BNT_GATE_ORD_INFO_ORIG_MASK         0x7F000000u

/* READ_SES, word j of CMD_DATA */
#define BNT_GATE_SES_CREDIT_LIMIT           0u
#define BNT_GATE_SES_CREDIT_ROOM            2u
#define BNT_GATE_SES_CHARGED                4u
#define BNT_GATE_SES_LAST_REFNUM            6u
#define BNT_GATE_SES_BUCKET                 7u
#define BNT_GATE_SES_BUCKET_MASK            0x0000FFFFu

/* RATE_WRITE, word 0 of CMD_DATA */
#define BNT_GATE_RATE_REFILL_SHIFT          0u
#define BNT_GATE_RATE_REFILL_MASK           0x0000FFFFu
#define BNT_GATE_RATE_DEPTH_SHIFT           16u
#define BNT_GATE_RATE_DEPTH_MASK            0xFFFF0000u

/* command ranges */
#define BNT_GATE_ROOM_MIN                   (-(1LL << 38))
#define BNT_GATE_ROOM_MAX                   ((1LL << 38) - 1)
#define BNT_GATE_CREDIT_MIN                 (-(1LL << 62))
#define BNT_GATE_CREDIT_MAX                 ((1LL << 62) - 1)
#define BNT_GATE_NOTIONAL_LIMIT             (1ULL << 63)

#define BNT_GATE_SIDE_BUY                   0u
#define BNT_GATE_SIDE_SELL                  1u
#define BNT_GATE_SIDE_SHORT                 2u
#define BNT_GATE_SIDE_EXEMPT                3u

/* session table */
#define BNT_GATE_NUM_SES                    4u
#define BNT_GATE_SES_CTRL(s)                (0x100u + 4u * (unsigned)(s))
#define BNT_GATE_SES_CTRL_RESET             0x00000000u
#define BNT_GATE_SES_CTRL_ENABLE_SHIFT      0u
#define BNT_GATE_SES_CTRL_ENABLE_MASK       0x00000001u
#define BNT_GATE_SES_CTRL_KILL_SHIFT        1u
#define BNT_GATE_SES_CTRL_KILL_MASK         0x00000002u

/* counters, read low word first */
#define BNT_GATE_CNT_STRIDE                 0x8u
#define BNT_GATE_CNT_LO(k)                  (0x800u + BNT_GATE_CNT_STRIDE * (unsigned)(k))
#define BNT_GATE_CNT_HI(k)                  (0x804u + BNT_GATE_CNT_STRIDE * (unsigned)(k))
#define BNT_GATE_CNT_LO_RESET               0x00000000u
#define BNT_GATE_CNT_HI_RESET               0x00000000u

#define BNT_GATE_SES_CNT_STRIDE             32u
#define BNT_GATE_SES_CNT                    29u
#define BNT_GATE_GLOBAL_CNT                 6u
#define BNT_GATE_CNT_SES(s, i)              (BNT_GATE_SES_CNT_STRIDE * (unsigned)(s) + (unsigned)(i))
#define BNT_GATE_CNT_GLOBAL(i)              (BNT_GATE_SES_CNT_STRIDE * BNT_GATE_NUM_SES + (unsigned)(i))

#define BNT_GATE_CNT_FRAMES                 0u
#define BNT_GATE_CNT_FWD_ENTER              1u
#define BNT_GATE_CNT_FWD_REPLACE            2u
#define BNT_GATE_CNT_FWD_CANCEL             3u
#define BNT_GATE_CNT_FWD_CONTROL            4u
#define BNT_GATE_CNT_REJ(reason)            (4u + (unsigned)(reason))
#define BNT_GATE_CNT_RSP_ACCEPTED           19u
#define BNT_GATE_CNT_RSP_REPLACED           20u
#define BNT_GATE_CNT_RSP_CANCELED           21u
#define BNT_GATE_CNT_RSP_EXECUTED           22u
#define BNT_GATE_CNT_RSP_REJECTED           23u
#define BNT_GATE_CNT_RSP_OTHER              24u
#define BNT_GATE_CNT_RSP_FORMAT             25u
#define BNT_GATE_CNT_RSP_LOST               26u
#define BNT_GATE_CNT_RSP_UNMATCHED          27u
#define BNT_GATE_CNT_RSP_EXCESS             28u

#define BNT_GATE_CNT_ORD_RESYNC             BNT_GATE_CNT_GLOBAL(0u)
#define BNT_GATE_CNT_RSP_RESYNC             BNT_GATE_CNT_GLOBAL(1u)
#define BNT_GATE_CNT_TX_STALL               BNT_GATE_CNT_GLOBAL(2u)
#define BNT_GATE_CNT_REJ_STALL              BNT_GATE_CNT_GLOBAL(3u)
#define BNT_GATE_CNT_ORD_STALL              BNT_GATE_CNT_GLOBAL(4u)
#define BNT_GATE_CNT_COMMANDS               BNT_GATE_CNT_GLOBAL(5u)

/* reject reasons */
#define BNT_GATE_REASON_FORMAT              1u
#define BNT_GATE_REASON_SESSION             2u
#define BNT_GATE_REASON_KILL                3u
#define BNT_GATE_REASON_REFNUM              4u
#define BNT_GATE_REASON_SLOT                5u
#define BNT_GATE_REASON_UNKNOWN             6u
#define BNT_GATE_REASON_HALTED              7u
#define BNT_GATE_REASON_SIDE                8u
#define BNT_GATE_REASON_QTY                 9u
#define BNT_GATE_REASON_PRICE               10u
#define BNT_GATE_REASON_NOTIONAL            11u
#define BNT_GATE_REASON_POSITION            12u
#define BNT_GATE_REASON_CREDIT              13u
#define BNT_GATE_REASON_RATE                14u

/* reject record, 64 bits */
#define BNT_GATE_REJ_REASON_SHIFT           0u
#define BNT_GATE_REJ_REASON_MASK            0x000000000000000FULL
#define BNT_GATE_REJ_SESSION_SHIFT          4u
#define BNT_GATE_REJ_SESSION_MASK           0x0000000000000030ULL
#define BNT_GATE_REJ_PKT_TYPE_SHIFT         8u
#define BNT_GATE_REJ_PKT_TYPE_MASK          0x000000000000FF00ULL
#define BNT_GATE_REJ_MSG_TYPE_SHIFT         16u
#define BNT_GATE_REJ_MSG_TYPE_MASK          0x0000000000FF0000ULL
#define BNT_GATE_REJ_REFNUM_SHIFT           32u
#define BNT_GATE_REJ_REFNUM_MASK            0xFFFFFFFF00000000ULL

/* symbol table */
#define BNT_GATE_NUM_SYM                    256u
#define BNT_GATE_NUM_SET                    32u
#define BNT_GATE_NUM_WAY                    8u
#define BNT_GATE_NUM_SLOT                   128u
#define BNT_GATE_SYM_INDEX(set, way)        (BNT_GATE_NUM_WAY * (unsigned)(set) + (unsigned)(way))

/* the set of a symbol, from its 8 bytes as they appear in a message */
static inline unsigned bnt_gate_sym_set(const unsigned char symbol[8])
{
  unsigned set = 0u;

  for (unsigned i = 0u; i < 8u; i++) {
    unsigned folded = (symbol[i] ^ (symbol[i] >> 5)) & 0x1Fu;
    unsigned turn = i % 5u;

    set ^= ((folded << turn) | (folded >> (5u - turn))) & 0x1Fu;
  }
  return set;
}

/* field access */
#define BNT_GATE_FIELD_GET(reg, field, value) \
  (((value) & BNT_GATE_##reg##_##field##_MASK) >> BNT_GATE_##reg##_##field##_SHIFT)
#define BNT_GATE_FIELD_SET(reg, field, value) \
  (((unsigned)(value) << BNT_GATE_##reg##_##field##_SHIFT) & BNT_GATE_##reg##_##field##_MASK)

#endif
