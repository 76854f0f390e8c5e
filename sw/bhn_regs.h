/* ========================================================================== */
/* bhn_regs.h : Bayburt-HN register offsets and fields                        */
/* ========================================================================== */
#ifndef BHN_REGS_H
#define BHN_REGS_H

/* ========================================================================== */
/* Register offsets                                                           */
/* ========================================================================== */
#define BHN_REG_ID                      0x000u
#define BHN_REG_BUILD                   0x004u
#define BHN_REG_STATUS                  0x008u
#define BHN_REG_POLICY                  0x00Cu
#define BHN_REG_SCRUB                   0x010u
#define BHN_REG_FLUSH                   0x014u
#define BHN_REG_IRQ_ENABLE              0x018u
#define BHN_REG_IRQ_STATUS              0x01Cu
#define BHN_REG_ERR_INFO                0x020u
#define BHN_REG_ERR_ADDR_LO             0x024u
#define BHN_REG_ERR_ADDR_HI             0x028u
#define BHN_REG_ERR_CLEAR               0x02Cu
#define BHN_REG_PATROL                  0x030u
#define BHN_REG_ECC_INJECT              0x034u
#define BHN_REG_ECC_CE_INFO             0x038u
#define BHN_REG_CNT_FILLS               0x040u
#define BHN_REG_CNT_RETRIES             0x044u
#define BHN_REG_CNT_LOOKUPS             0x048u
#define BHN_REG_CNT_EVICTIONS           0x04Cu
#define BHN_REG_CNT_ABORT_CONFLICT      0x050u
#define BHN_REG_CNT_ABORT_CAPACITY      0x054u
#define BHN_REG_CNT_ABORT_OTHER         0x058u
#define BHN_REG_CNT_FALSE_CONFLICT      0x05Cu
#define BHN_REG_CNT_OVERFLOW            0x060u
#define BHN_REG_CNT_CONTROL             0x064u
#define BHN_REG_CNT_ECC_CORRECTED       0x068u
#define BHN_REG_CNT_ECC_UNCORRECTED     0x06Cu

/* ========================================================================== */
/* Register fields                                                            */
/* ========================================================================== */
/* ID */
#define BHN_ID_VALUE                    0x42484E01u

/* BUILD */
#define BHN_BUILD_NUM_CORES_SHIFT       0u
#define BHN_BUILD_NUM_CORES_MASK        0x000000FFu
#define BHN_BUILD_TRACKERS_SHIFT        8u
#define BHN_BUILD_TRACKERS_MASK         0x0000FF00u
#define BHN_BUILD_LOG2_WAYS_SHIFT       16u
#define BHN_BUILD_LOG2_WAYS_MASK        0x000F0000u
#define BHN_BUILD_LOG2_SETS_SHIFT       20u
#define BHN_BUILD_LOG2_SETS_MASK        0x00F00000u
#define BHN_BUILD_SHARER_FMT_SHIFT      24u
#define BHN_BUILD_SHARER_FMT_MASK       0x01000000u
#define BHN_BUILD_SLICE_ID_SHIFT        25u
#define BHN_BUILD_SLICE_ID_MASK         0x0E000000u

/* STATUS */
#define BHN_STATUS_INIT_DONE_SHIFT      0u
#define BHN_STATUS_INIT_DONE_MASK       0x00000001u
#define BHN_STATUS_FLUSH_BUSY_SHIFT     1u
#define BHN_STATUS_FLUSH_BUSY_MASK      0x00000002u

/* POLICY */
#define BHN_POLICY_OLDER_WINS_SHIFT     0u
#define BHN_POLICY_OLDER_WINS_MASK      0x00000001u

/* SCRUB */
#define BHN_SCRUB_PERIOD_SHIFT          0u
#define BHN_SCRUB_PERIOD_MASK           0x0000003Fu

/* FLUSH */
#define BHN_FLUSH_SET_SHIFT             0u
#define BHN_FLUSH_SET_MASK              0x000007FFu
#define BHN_FLUSH_WAY_SHIFT             16u
#define BHN_FLUSH_WAY_MASK              0x000F0000u
#define BHN_FLUSH_START_SHIFT           31u
#define BHN_FLUSH_START_MASK            0x80000000u

/* IRQ_ENABLE and IRQ_STATUS */
#define BHN_IRQ_ERROR_SHIFT             0u
#define BHN_IRQ_ERROR_MASK              0x00000001u
#define BHN_IRQ_FLUSH_DONE_SHIFT        1u
#define BHN_IRQ_FLUSH_DONE_MASK         0x00000002u
#define BHN_IRQ_CNT_WRAP_SHIFT          2u
#define BHN_IRQ_CNT_WRAP_MASK           0x00000004u
#define BHN_IRQ_FATAL_SHIFT             3u
#define BHN_IRQ_FATAL_MASK              0x00000008u

/* ERR_INFO */
#define BHN_ERR_INFO_VALID_SHIFT        0u
#define BHN_ERR_INFO_VALID_MASK         0x00000001u
#define BHN_ERR_INFO_OVERFLOW_SHIFT     1u
#define BHN_ERR_INFO_OVERFLOW_MASK      0x00000002u
#define BHN_ERR_INFO_CODE_SHIFT         2u
#define BHN_ERR_INFO_CODE_MASK          0x0000003Cu
#define BHN_ERR_INFO_NODE_SHIFT         6u
#define BHN_ERR_INFO_NODE_MASK          0x00000FC0u
#define BHN_ERR_INFO_CHANNEL_SHIFT      12u
#define BHN_ERR_INFO_CHANNEL_MASK       0x00007000u

/* ERR_ADDR_HI */
#define BHN_ERR_ADDR_HI_SHIFT           0u
#define BHN_ERR_ADDR_HI_MASK            0x0000FFFFu

/* ERR_CLEAR */
#define BHN_ERR_CLEAR_SHIFT             0u
#define BHN_ERR_CLEAR_MASK              0x00000001u

/* PATROL */
#define BHN_PATROL_PERIOD_SHIFT         0u
#define BHN_PATROL_PERIOD_MASK          0x0000FFFFu

/* ECC_INJECT */
#define BHN_ECC_INJECT_BIT0_SHIFT       0u
#define BHN_ECC_INJECT_BIT0_MASK        0x0000007Fu
#define BHN_ECC_INJECT_BIT1_SHIFT       8u
#define BHN_ECC_INJECT_BIT1_MASK        0x00007F00u
#define BHN_ECC_INJECT_DOUBLE_SHIFT     15u
#define BHN_ECC_INJECT_DOUBLE_MASK      0x00008000u
#define BHN_ECC_INJECT_WAY_SHIFT        16u
#define BHN_ECC_INJECT_WAY_MASK         0x000F0000u
#define BHN_ECC_INJECT_TARGET_SHIFT     20u
#define BHN_ECC_INJECT_TARGET_MASK      0x00100000u
#define BHN_ECC_INJECT_DONE_SHIFT       30u
#define BHN_ECC_INJECT_DONE_MASK        0x40000000u
#define BHN_ECC_INJECT_ARMED_SHIFT      31u
#define BHN_ECC_INJECT_ARMED_MASK       0x80000000u

/* ECC_CE_INFO */
#define BHN_ECC_CE_INFO_SET_SHIFT       0u
#define BHN_ECC_CE_INFO_SET_MASK        0x000007FFu
#define BHN_ECC_CE_INFO_WAY_SHIFT       12u
#define BHN_ECC_CE_INFO_WAY_MASK        0x0000F000u
#define BHN_ECC_CE_INFO_SYNDROME_SHIFT  16u
#define BHN_ECC_CE_INFO_SYNDROME_MASK   0x00FF0000u
#define BHN_ECC_CE_INFO_HARD_SHIFT      24u
#define BHN_ECC_CE_INFO_HARD_MASK       0x01000000u
#define BHN_ECC_CE_INFO_VALID_SHIFT     31u
#define BHN_ECC_CE_INFO_VALID_MASK      0x80000000u

/* CNT_CONTROL */
#define BHN_CNT_CONTROL_CLEAR_SHIFT     0u
#define BHN_CNT_CONTROL_CLEAR_MASK      0x00000001u

/* ========================================================================== */
/* Error log values                                                           */
/* ========================================================================== */
/* ERR_INFO channel */
#define BHN_ERR_CHAN_REQ                0u
#define BHN_ERR_CHAN_RSP                1u
#define BHN_ERR_CHAN_DAT                2u
#define BHN_ERR_CHAN_AXI                3u
#define BHN_ERR_CHAN_DIR                4u

/* ERR_ADDR_LO of a directory error */
#define BHN_ERR_DIR_SET_SHIFT           0u
#define BHN_ERR_DIR_SET_MASK            0x0000FFFFu
#define BHN_ERR_DIR_WAY_SHIFT           16u
#define BHN_ERR_DIR_WAY_MASK            0x000F0000u

/* ERR_INFO code */
#define BHN_ERR_BAD_OPCODE              0x1u
#define BHN_ERR_WRONG_SLICE             0x2u
#define BHN_ERR_MISALIGNED              0x3u
#define BHN_ERR_BAD_SOURCE              0x4u
#define BHN_ERR_NOT_SUPPORT             0x5u
#define BHN_ERR_TX_STATE                0x6u
#define BHN_ERR_UNEXP_RSP               0x7u
#define BHN_ERR_UNEXP_DAT               0x8u
#define BHN_ERR_AXI_READ                0x9u
#define BHN_ERR_AXI_WRITE               0xAu
#define BHN_ERR_DMA                     0xBu
#define BHN_ERR_BAD_CREDIT              0xCu
#define BHN_ERR_DIR_UNCORR              0xDu
#define BHN_ERR_DIR_HARD                0xEu

/* ========================================================================== */
/* Field access                                                               */
/* ========================================================================== */
#define BHN_FIELD_GET(value, name) \
  (((value) & BHN_##name##_MASK) >> BHN_##name##_SHIFT)
#define BHN_FIELD_SET(name, field) \
  (((field) << BHN_##name##_SHIFT) & BHN_##name##_MASK)

#endif /* BHN_REGS_H */
