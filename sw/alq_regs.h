#ifndef ALQ_REGS_H
#define ALQ_REGS_H

/* byte offsets from the base of the control port, every register 32 bits wide */

/* identification */
#define ALQ_ID                      0x0000u
#define ALQ_ID_VALUE                0x414C5132u
#define ALQ_VERSION                 0x0004u
#define ALQ_VERSION_VALUE           0x00000100u
#define ALQ_PARAM0                  0x0008u
#define ALQ_PARAM0_PORTS_SHIFT      0u
#define ALQ_PARAM0_BANKS_SHIFT      8u
#define ALQ_PARAM0_WAYS_SHIFT       16u
#define ALQ_PARAM0_TRACKERS_SHIFT   24u
#define ALQ_PARAM0_FIELD_MASK       0xFFu
#define ALQ_PARAM1                  0x000Cu
#define ALQ_PARAM1_SETS_SHIFT       0u
#define ALQ_PARAM1_SETS_MASK        0xFFFFu
#define ALQ_PARAM1_IO_CLASSES_SHIFT 16u
#define ALQ_PARAM1_MASTERS_SHIFT    24u
#define ALQ_PARAM1_FIELD_MASK       0xFFu

/* status */
#define ALQ_STATUS                  0x0010u
#define ALQ_STATUS_INIT_DONE        0x1u

/* way masks, bit w allows allocation in way w */
#define ALQ_PORT_MASK(p)            (0x0040u + 4u * (p))
#define ALQ_IO_MASK(c)              (0x0060u + 4u * (c))
#define ALQ_WAY_MASK_ALL            0xFFFFu

/* error kinds, used for interrupt bits and in ALQ_ERR_INFO */
#define ALQ_ERR_ECC_CORRECTED       0u
#define ALQ_ERR_ECC_UNCORRECTED     1u
#define ALQ_ERR_MEM_READ            2u
#define ALQ_ERR_MEM_WRITE           3u
#define ALQ_ERR_PROTOCOL            4u
#define ALQ_ERR_WAY_MASK            5u
#define ALQ_ERR_MAINT               6u

/* interrupt */
#define ALQ_IRQ_STATUS              0x0080u
#define ALQ_IRQ_ENABLE              0x0084u
#define ALQ_IRQ_ENABLE_RESET        0x7Eu
#define ALQ_IRQ_MAINT_DONE_MASK     0x100u

/* first error capture */
#define ALQ_ERR_INFO                0x0088u
#define ALQ_ERR_INFO_VALID          0x1u
#define ALQ_ERR_INFO_KIND_SHIFT     4u
#define ALQ_ERR_INFO_KIND_MASK      0x7u
#define ALQ_ERR_INFO_BANK_SHIFT     8u
#define ALQ_ERR_INFO_BANK_MASK      0x3u
#define ALQ_ERR_INFO_WORD_SHIFT     16u
#define ALQ_ERR_INFO_WORD_MASK      0x7u
#define ALQ_ERR_INFO_SYNDROME_SHIFT 24u
#define ALQ_ERR_INFO_SYNDROME_MASK  0xFFu
#define ALQ_ERR_ADDR_LO             0x008Cu
#define ALQ_ERR_ADDR_HI             0x0090u

/* error counts */
#define ALQ_CNT_ECC_CORRECTED       0x00A0u
#define ALQ_CNT_ECC_UNCORRECTED     0x00A4u
#define ALQ_CNT_MEM_READ_ERR        0x00A8u
#define ALQ_CNT_MEM_WRITE_ERR       0x00ACu
#define ALQ_CNT_PROTOCOL_ERR        0x00B0u

/* ecc error injection, one register per bank */
#define ALQ_INJECT(b)               (0x00C0u + 4u * (b))
#define ALQ_INJECT_TRIGGER          0x1u
#define ALQ_INJECT_DOUBLE           0x2u
#define ALQ_INJECT_WORD_SHIFT       4u
#define ALQ_INJECT_WORD_MASK        0x7u

/* prefetcher */
#define ALQ_PF_CTRL                 0x0200u
#define ALQ_PF_CTRL_ENABLE_MASK     0x1u
#define ALQ_PF_DISTANCE             0x0204u
#define ALQ_PF_DISTANCE_MASK        0x1Fu
#define ALQ_PF_DISTANCE_RESET       8u
#define ALQ_PF_THRESHOLD            0x0208u
#define ALQ_PF_THRESHOLD_MASK       0x3Fu
#define ALQ_PF_THRESHOLD_RESET      36u
#define ALQ_PF_ISSUED               0x0210u
#define ALQ_PF_DROPPED              0x0214u
#define ALQ_PF_USED                 0x0218u

/* maintenance */
#define ALQ_MAINT_CMD                     0x0300u
#define ALQ_MAINT_OP_SHIFT                0u
#define ALQ_MAINT_OP_MASK                 0x3u
#define ALQ_MAINT_OP_CLEAN_VALUE          1u
#define ALQ_MAINT_OP_INVALIDATE_VALUE     2u
#define ALQ_MAINT_OP_CLEAN_INVAL_VALUE    3u
#define ALQ_MAINT_TARGET_SHIFT            4u
#define ALQ_MAINT_TARGET_MASK             0x3u
#define ALQ_MAINT_TARGET_ADDR_VALUE       0u
#define ALQ_MAINT_TARGET_SET_WAY_VALUE    1u
#define ALQ_MAINT_TARGET_ALL_VALUE        2u
#define ALQ_MAINT_FLUSH_VALUE             0x23u
#define ALQ_MAINT_ADDR_LO                 0x0304u
#define ALQ_MAINT_ADDR_HI                 0x0308u
#define ALQ_MAINT_SET_WAY                 0x030Cu
#define ALQ_MAINT_WAY_SHIFT               0u
#define ALQ_MAINT_WAY_MASK                0xFu
#define ALQ_MAINT_SET_SHIFT               8u
#define ALQ_MAINT_SET_MASK                0x1FFu
#define ALQ_MAINT_BANK_SHIFT              24u
#define ALQ_MAINT_BANK_MASK               0x3u
#define ALQ_MAINT_STATUS                  0x0310u
#define ALQ_MAINT_STATUS_BUSY_MASK        0x1u
#define ALQ_MAINT_STATUS_WRITE_ERROR_MASK 0x2u

/* bank event counts */
#define ALQ_BANK_LOOKUPS(b)               (0x0400u + 0x40u * (b))
#define ALQ_BANK_HITS(b)                  (0x0404u + 0x40u * (b))
#define ALQ_BANK_MISSES(b)                (0x0408u + 0x40u * (b))
#define ALQ_BANK_REPLAY_SET_ALLOC(b)      (0x040Cu + 0x40u * (b))
#define ALQ_BANK_REPLAY_NO_TRACKER(b)     (0x0410u + 0x40u * (b))
#define ALQ_BANK_REPLAY_NO_VICTIM(b)      (0x0414u + 0x40u * (b))
#define ALQ_BANK_REPLAY_WAYS_BUSY(b)      (0x0418u + 0x40u * (b))
#define ALQ_BANK_REPLAY_SUBBANK_FULL(b)   (0x041Cu + 0x40u * (b))
#define ALQ_BANK_REPLAY_VICTIM_DRAIN(b)   (0x0420u + 0x40u * (b))
#define ALQ_BANK_SNOOPS(b)                (0x0424u + 0x40u * (b))
#define ALQ_BANK_BACK_INVALIDATES(b)      (0x0428u + 0x40u * (b))
#define ALQ_BANK_WRITEBACKS(b)            (0x042Cu + 0x40u * (b))
#define ALQ_BANK_VICTIM_HITS(b)           (0x0430u + 0x40u * (b))
#define ALQ_BANK_REPLAY_BEHIND_MAINT(b)   (0x0434u + 0x40u * (b))
#define ALQ_BANK_ATOMIC_FORWARDS(b)       (0x0438u + 0x40u * (b))

/* port and memory counts */
#define ALQ_PORT_REQUESTS(p)              (0x0500u + 4u * (p))
#define ALQ_MEM_READ_BEATS(m)             (0x0540u + 8u * (m))
#define ALQ_MEM_WRITE_BEATS(m)            (0x0544u + 8u * (m))

#endif
