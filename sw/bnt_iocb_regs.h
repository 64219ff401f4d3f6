#ifndef BNT_IOCB_REGS_H
#define BNT_IOCB_REGS_H

/* identification */
#define BNT_IOCB_ID                         0x000u
#define BNT_IOCB_ID_RESET                   0x424E5401u

/* parameters */
#define BNT_IOCB_PARAM0                     0x004u
#define BNT_IOCB_PARAM0_RESET               0x10100080u
#define BNT_IOCB_PARAM0_TRACKERS_SHIFT      0u
#define BNT_IOCB_PARAM0_TRACKERS_MASK       0x0000FFFFu
#define BNT_IOCB_PARAM0_CHAINS_SHIFT        16u
#define BNT_IOCB_PARAM0_CHAINS_MASK         0x00FF0000u
#define BNT_IOCB_PARAM0_READS_SHIFT         24u
#define BNT_IOCB_PARAM0_READS_MASK          0xFF000000u

#define BNT_IOCB_PARAM1                     0x008u
#define BNT_IOCB_PARAM1_RESET               0x08400080u
#define BNT_IOCB_PARAM1_SLOTS_SHIFT         0u
#define BNT_IOCB_PARAM1_SLOTS_MASK          0x0000FFFFu
#define BNT_IOCB_PARAM1_LINE_BYTES_SHIFT    16u
#define BNT_IOCB_PARAM1_LINE_BYTES_MASK     0x00FF0000u
#define BNT_IOCB_PARAM1_WINDOWS_SHIFT       24u
#define BNT_IOCB_PARAM1_WINDOWS_MASK        0xFF000000u

/* control */
#define BNT_IOCB_CTRL                       0x010u
#define BNT_IOCB_CTRL_RESET                 0x00000001u
#define BNT_IOCB_CTRL_STASH_EN_SHIFT        0u
#define BNT_IOCB_CTRL_STASH_EN_MASK         0x00000001u
#define BNT_IOCB_CTRL_CNT_CLR_SHIFT         1u
#define BNT_IOCB_CTRL_CNT_CLR_MASK          0x00000002u

/* interrupts, same bits in status and enable */
#define BNT_IOCB_IRQ_STATUS                 0x020u
#define BNT_IOCB_IRQ_STATUS_RESET           0x00000000u
#define BNT_IOCB_IRQ_ENABLE                 0x024u
#define BNT_IOCB_IRQ_ENABLE_RESET           0x00000000u
#define BNT_IOCB_IRQ_PERR_SHIFT             0u
#define BNT_IOCB_IRQ_PERR_MASK              0x00000001u
#define BNT_IOCB_IRQ_BERR_SHIFT             1u
#define BNT_IOCB_IRQ_BERR_MASK              0x00000002u
#define BNT_IOCB_IRQ_RERR_SHIFT             2u
#define BNT_IOCB_IRQ_RERR_MASK              0x00000004u
#define BNT_IOCB_IRQ_POISON_SHIFT           3u
#define BNT_IOCB_IRQ_POISON_MASK            0x00000008u
#define BNT_IOCB_IRQ_STARVE_SHIFT           4u
#define BNT_IOCB_IRQ_STARVE_MASK            0x00000010u
#define BNT_IOCB_IRQ_ALL_MASK               0x0000001Fu

/* protocol errors */
#define BNT_IOCB_PERR_STATUS                0x028u
#define BNT_IOCB_PERR_STATUS_RESET          0x00000000u
#define BNT_IOCB_PERR_STATUS_GRANT_SHIFT    0u
#define BNT_IOCB_PERR_STATUS_GRANT_MASK     0x00000001u
#define BNT_IOCB_PERR_STATUS_GRANT_D_SHIFT  1u
#define BNT_IOCB_PERR_STATUS_GRANT_D_MASK   0x00000002u
#define BNT_IOCB_PERR_STATUS_RD_DATA_SHIFT  2u
#define BNT_IOCB_PERR_STATUS_RD_DATA_MASK   0x00000004u
#define BNT_IOCB_PERR_STATUS_CAUSE_MASK     0x00000007u
#define BNT_IOCB_PERR_STATUS_TAG_SHIFT      8u
#define BNT_IOCB_PERR_STATUS_TAG_MASK       0x00007F00u

/* stash windows */
#define BNT_IOCB_NUM_WIN                    8u
#define BNT_IOCB_WIN_STRIDE                 0x20u
#define BNT_IOCB_WIN_BASE(w)                (0x100u + BNT_IOCB_WIN_STRIDE * (unsigned)(w))
#define BNT_IOCB_WIN_BASE_LO(w)             (BNT_IOCB_WIN_BASE(w) + 0x00u)
#define BNT_IOCB_WIN_BASE_HI(w)             (BNT_IOCB_WIN_BASE(w) + 0x04u)
#define BNT_IOCB_WIN_LIMIT_LO(w)            (BNT_IOCB_WIN_BASE(w) + 0x08u)
#define BNT_IOCB_WIN_LIMIT_HI(w)            (BNT_IOCB_WIN_BASE(w) + 0x0Cu)
#define BNT_IOCB_WIN_CTRL(w)                (BNT_IOCB_WIN_BASE(w) + 0x10u)
#define BNT_IOCB_WIN_BASE_LO_RESET          0x00000000u
#define BNT_IOCB_WIN_BASE_HI_RESET          0x00000000u
#define BNT_IOCB_WIN_LIMIT_LO_RESET         0x00000000u
#define BNT_IOCB_WIN_LIMIT_HI_RESET         0x00000000u
#define BNT_IOCB_WIN_CTRL_RESET             0x00000000u
#define BNT_IOCB_WIN_ADDR_LO_SHIFT          6u
#define BNT_IOCB_WIN_ADDR_LO_MASK           0xFFFFFFC0u
#define BNT_IOCB_WIN_ADDR_HI_SHIFT          0u
#define BNT_IOCB_WIN_ADDR_HI_MASK           0xFFFFFFFFu
#define BNT_IOCB_WIN_CTRL_EN_SHIFT          0u
#define BNT_IOCB_WIN_CTRL_EN_MASK           0x00000001u
#define BNT_IOCB_WIN_CTRL_CORE_SHIFT        8u
#define BNT_IOCB_WIN_CTRL_CORE_MASK         0x00003F00u

/* counters, read low word first */
#define BNT_IOCB_NUM_CNT                    12u
#define BNT_IOCB_CNT_STRIDE                 0x8u
#define BNT_IOCB_CNT_LO(k)                  (0x200u + BNT_IOCB_CNT_STRIDE * (unsigned)(k))
#define BNT_IOCB_CNT_HI(k)                  (0x204u + BNT_IOCB_CNT_STRIDE * (unsigned)(k))
#define BNT_IOCB_CNT_LO_RESET               0x00000000u
#define BNT_IOCB_CNT_HI_RESET               0x00000000u

#define BNT_IOCB_CNT_COMMIT                 0u
#define BNT_IOCB_CNT_STASH                  1u
#define BNT_IOCB_CNT_BERR                   2u
#define BNT_IOCB_CNT_RERR                   3u
#define BNT_IOCB_CNT_POISON                 4u
#define BNT_IOCB_CNT_SNOOP                  5u
#define BNT_IOCB_CNT_SNP_HIT                6u
#define BNT_IOCB_CNT_LOSS                   7u
#define BNT_IOCB_CNT_STARVE                 8u
#define BNT_IOCB_CNT_RD_HOME                9u
#define BNT_IOCB_CNT_RD_BUF                 10u
#define BNT_IOCB_CNT_PERR                   11u

/* field access */
#define BNT_IOCB_FIELD_GET(reg, field, value) \
  (((value) & BNT_IOCB_##reg##_##field##_MASK) >> BNT_IOCB_##reg##_##field##_SHIFT)
#define BNT_IOCB_FIELD_SET(reg, field, value) \
  (((unsigned)(value) << BNT_IOCB_##reg##_##field##_SHIFT) & BNT_IOCB_##reg##_##field##_MASK)

#endif
