#ifndef FLM_REGS_H
#define FLM_REGS_H

/* Register offsets (bytes) */
#define FLM_REG_ID                0x000u
#define FLM_REG_KEY               0x004u
#define FLM_REG_MODE              0x008u
#define FLM_REG_CKPT_TIMER        0x00Cu
#define FLM_REG_CKPT_REQ          0x010u
#define FLM_REG_FTTI              0x014u
#define FLM_REG_RB_LIMIT          0x018u
#define FLM_REG_ENTRY_TIMEOUT     0x01Cu
#define FLM_REG_SE_BASE(w)        (0x020u + 8u * (w))
#define FLM_REG_SE_MASK(w)        (0x024u + 8u * (w))
#define FLM_REG_SE_EN             0x040u
#define FLM_REG_CAN_WIN           0x044u
#define FLM_REG_CAN_BT(c)         (0x050u + 4u * (c))
#define FLM_REG_IRQ_STATUS        0x060u
#define FLM_REG_IRQ_ENABLE        0x064u
#define FLM_REG_STATUS            0x070u
#define FLM_REG_SLOT0_SEQ         0x074u
#define FLM_REG_SLOT1_SEQ         0x078u
#define FLM_REG_FAULT_CAUSE       0x07Cu
#define FLM_REG_CNT_MISMATCH      0x080u
#define FLM_REG_CNT_ROLLBACK      0x084u
#define FLM_REG_CNT_TORN          0x088u
#define FLM_REG_CNT_CORRECTED     0x08Cu
#define FLM_REG_CNT_COMMIT        0x090u
#define FLM_REG_CNT_VOTED         0x094u
#define FLM_REG_VOTE_STATUS       0x098u
#define FLM_REG_CAN_DBT(c)        (0x0A0u + 4u * (c))

#define FLM_SE_WINDOWS            4u
#define FLM_CAN_CHANNELS          4u

/* Values */
#define FLM_ID_VALUE              0x464C4D12u
#define FLM_ID_MAJOR(id)          (((id) >> 4) & 0xFu)
#define FLM_ID_MINOR(id)          ((id) & 0xFu)
#define FLM_KEY_OPEN              0xA5C35A3Cu
#define FLM_KEY_LOCK              0x4C4F434Bu

/* KEY */
#define FLM_KEY_IS_OPEN           (1u << 0)
#define FLM_KEY_IS_LOCKED         (1u << 1)

/* MODE */
#define FLM_MODE_MASK             0x3u
#define FLM_MODE_FAIL_SILENT      0u
#define FLM_MODE_ROLLBACK         1u
#define FLM_MODE_SPLIT            2u
#define FLM_MODE_VOTING           3u
#define FLM_MODE_PENDING          (1u << 4)

/* CKPT_REQ */
#define FLM_CKPT_REQ_SW           (1u << 0)

/* CAN_WIN */
#define FLM_CAN_WIN_EN            (1u << 0)
#define FLM_CAN_WIN_BASE_MASK     0xFFFF0000u

/* CAN_BTc, and CAN_DBTc with the same fields */
#define FLM_CAN_BT_BRP_SHIFT      0u
#define FLM_CAN_BT_BRP_MASK       0x000000FFu
#define FLM_CAN_BT_PROP_SHIFT     8u
#define FLM_CAN_BT_PROP_MASK      0x00000F00u
#define FLM_CAN_BT_PHASE1_SHIFT   12u
#define FLM_CAN_BT_PHASE1_MASK    0x0000F000u
#define FLM_CAN_BT_PHASE2_SHIFT   16u
#define FLM_CAN_BT_PHASE2_MASK    0x000F0000u
#define FLM_CAN_BT_SJW_SHIFT      20u
#define FLM_CAN_BT_SJW_MASK       0x00300000u

/* IRQ_STATUS and IRQ_ENABLE */
#define FLM_IRQ_RECOVERABLE       (1u << 0)
#define FLM_IRQ_FATAL             (1u << 1)
#define FLM_IRQ_RB_DONE           (1u << 2)
#define FLM_IRQ_CORRECTED         (1u << 3)
#define FLM_IRQ_TORN              (1u << 4)
#define FLM_IRQ_BUS_ERR           (1u << 5)
#define FLM_IRQ_LOCKED_WR         (1u << 6)
#define FLM_IRQ_CAN               (1u << 7)
#define FLM_IRQ_MODE_DONE         (1u << 8)
#define FLM_IRQ_COMMIT            (1u << 9)
#define FLM_IRQ_VOTED             (1u << 10)
#define FLM_IRQ_ALL               0x7FFu

/* STATUS */
#define FLM_STATUS_MODE_MASK      0x3u
#define FLM_STATUS_RB_ACTIVE      (1u << 2)
#define FLM_STATUS_FATAL          (1u << 3)
#define FLM_STATUS_SLOT0_VALID    (1u << 4)
#define FLM_STATUS_SLOT1_VALID    (1u << 5)
#define FLM_STATUS_NEWEST_SLOT    (1u << 6)
#define FLM_STATUS_MODE_PENDING   (1u << 7)
#define FLM_STATUS_CONFIG_OPEN    (1u << 8)
#define FLM_STATUS_CONFIG_LOCKED  (1u << 9)
#define FLM_STATUS_CAN_ARMED_SHIFT 12u
#define FLM_STATUS_CAN_ARMED_MASK 0x0000F000u

/* VOTE_STATUS */
#define FLM_VOTE_ODD_MASK         0x3u
#define FLM_VOTE_ODD_NONE         0u
#define FLM_VOTE_ODD_CHECKER      1u
#define FLM_VOTE_ODD_THIRD        2u
#define FLM_VOTE_RESYNC           (1u << 2)
#define FLM_VOTE_ODD_OUT          (1u << 3)

/* FAULT_CAUSE */
#define FLM_CAUSE_MASK            0xFu
#define FLM_CAUSE_NONE            0u
#define FLM_CAUSE_MISMATCH        1u
#define FLM_CAUSE_RB_MISMATCH     2u
#define FLM_CAUSE_LOG_UE          3u
#define FLM_CAUSE_NO_SLOT         4u
#define FLM_CAUSE_FTTI            5u
#define FLM_CAUSE_SELFTEST        6u
#define FLM_CAUSE_CAN_REPEAT      7u
#define FLM_CAUSE_RB_REPEAT       8u
#define FLM_CAUSE_CAN_FAILSILENT  9u
#define FLM_CAUSE_CB_UE           10u
#define FLM_CAUSE_SE_REPLAY       11u

/* Counters are 16 bits and saturate; a write clears them */
#define FLM_COUNT_MASK            0xFFFFu

/* Reset values */
#define FLM_FTTI_RESET            16384u
#define FLM_RB_LIMIT_RESET        3u
#define FLM_ENTRY_TIMEOUT_RESET   131072u
#define FLM_CAN_BT_RESET          0x00033604u
#define FLM_CAN_DBT_RESET         0x00033604u

#endif
