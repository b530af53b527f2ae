#ifndef PFC_REGS_H
#define PFC_REGS_H

/* REGISTER OFFSETS */
#define PFC_REG_ID              0x000u
#define PFC_REG_VERSION         0x004u
#define PFC_REG_BUILD0          0x008u
#define PFC_REG_BUILD1          0x00Cu
#define PFC_REG_CTRL            0x010u
#define PFC_REG_DEC_CFG         0x014u
#define PFC_REG_IRQ_STATUS      0x020u
#define PFC_REG_IRQ_ENABLE      0x024u
#define PFC_REG_LAT_DEC         0x030u
#define PFC_REG_LAT_DEC_PORT    0x034u
#define PFC_REG_LAT_ENC         0x038u
#define PFC_REG_COUNTERS        0x100u
#define PFC_REG_ENC_DESC_LEN    0x200u
#define PFC_REG_ENC_DESC_PUSH   0x204u
#define PFC_REG_ENC_Q_STATUS    0x208u
#define PFC_REG_ENC_CMPL_W0     0x210u
#define PFC_REG_ENC_CMPL_W1     0x214u
#define PFC_REG_ENC_CMPL_POP    0x21Cu
#define PFC_REG_DEC_DESC_LEN    0x220u
#define PFC_REG_DEC_DESC_PUSH   0x224u
#define PFC_REG_DEC_Q_STATUS    0x228u
#define PFC_REG_DEC_CMPL_W0     0x230u
#define PFC_REG_DEC_CMPL_W1     0x234u
#define PFC_REG_DEC_CMPL_W2     0x238u
#define PFC_REG_DEC_CMPL_W3     0x23Cu
#define PFC_REG_DEC_CMPL_POP    0x240u
#define PFC_REG_TBL_ADDR        0x300u
#define PFC_REG_TBL_DATA        0x304u
#define PFC_REG_TBL_COMMIT      0x308u
#define PFC_REG_TBL_STATUS      0x30Cu

/* COUNTERS */
#define PFC_NUM_COUNTERS        17u
#define PFC_COUNTER_STRIDE      4u
#define PFC_REG_COUNTER(i)      (PFC_REG_COUNTERS + PFC_COUNTER_STRIDE * (i))

#define PFC_CNT_ENC_FRAMES      0u
#define PFC_CNT_DEC_FRAMES      1u
#define PFC_CNT_DESC_REFUSED    2u
#define PFC_CNT_SLOT_LOCKED     3u
#define PFC_CNT_OVERRUN         4u
#define PFC_CNT_NO_DESC         5u
#define PFC_CNT_UNDERRUN        6u
#define PFC_CNT_BANK_CONFLICT   7u
#define PFC_CNT_TERM_FAIL       8u
#define PFC_CNT_OFIFO_OVF       9u
#define PFC_CNT_ENC_SHORT       10u
#define PFC_CNT_ENC_LONG        11u
#define PFC_CNT_DEC_SHORT       12u
#define PFC_CNT_DEC_LONG        13u
#define PFC_CNT_DEC_LOST        14u
#define PFC_CNT_CORRECTED       15u
#define PFC_CNT_UNSAT           16u

/* CONSTANT VALUES */
#define PFC_ID_VALUE            0x50464543u
#define PFC_VERSION_VALUE       0x00010000u

/* REGISTER FIELDS */
#define PFC_VERSION_MAJOR_SHIFT              16u
#define PFC_VERSION_MAJOR_MASK               0xFFFF0000u
#define PFC_VERSION_MINOR_SHIFT              0u
#define PFC_VERSION_MINOR_MASK               0x0000FFFFu

#define PFC_BUILD0_LANES_SHIFT               0u
#define PFC_BUILD0_LANES_MASK                0x000000FFu
#define PFC_BUILD0_NUM_PROC_SHIFT            8u
#define PFC_BUILD0_NUM_PROC_MASK             0x0000FF00u
#define PFC_BUILD0_M_MAX_SHIFT               16u
#define PFC_BUILD0_M_MAX_MASK                0x00FF0000u
#define PFC_BUILD0_T_MAX_SHIFT               24u
#define PFC_BUILD0_T_MAX_MASK                0xFF000000u

#define PFC_BUILD1_N_PRE_BANKS_SHIFT         0u
#define PFC_BUILD1_N_PRE_BANKS_MASK          0x000000FFu
#define PFC_BUILD1_ENC_DESC_DEPTH_SHIFT      8u
#define PFC_BUILD1_ENC_DESC_DEPTH_MASK       0x0000FF00u
#define PFC_BUILD1_DEC_DESC_DEPTH_SHIFT      16u
#define PFC_BUILD1_DEC_DESC_DEPTH_MASK       0x00FF0000u
#define PFC_BUILD1_CMPL_DEPTH_SHIFT          24u
#define PFC_BUILD1_CMPL_DEPTH_MASK           0xFF000000u

#define PFC_CTRL_ENC_SRST_SHIFT              0u
#define PFC_CTRL_ENC_SRST_MASK               0x00000001u
#define PFC_CTRL_DEC_SRST_SHIFT              1u
#define PFC_CTRL_DEC_SRST_MASK               0x00000002u

#define PFC_DEC_CFG_ACTIVE_SHIFT             0u
#define PFC_DEC_CFG_ACTIVE_MASK              0x000000FFu
#define PFC_DEC_CFG_OFFSET_SHIFT             8u
#define PFC_DEC_CFG_OFFSET_MASK              0x00001F00u

#define PFC_ENC_DESC_LEN_LENGTH_SHIFT        0u
#define PFC_ENC_DESC_LEN_LENGTH_MASK         0x00FFFFFFu
#define PFC_DEC_DESC_LEN_LENGTH_SHIFT        0u
#define PFC_DEC_DESC_LEN_LENGTH_MASK         0x00FFFFFFu

#define PFC_ENC_DESC_PUSH_SLOT_SHIFT         0u
#define PFC_ENC_DESC_PUSH_SLOT_MASK          0x00000001u
#define PFC_ENC_DESC_PUSH_RATE_SHIFT         1u
#define PFC_ENC_DESC_PUSH_RATE_MASK          0x00000006u
#define PFC_ENC_DESC_PUSH_TERMINATED_SHIFT   3u
#define PFC_ENC_DESC_PUSH_TERMINATED_MASK    0x00000008u
#define PFC_ENC_DESC_PUSH_TAG_SHIFT          16u
#define PFC_ENC_DESC_PUSH_TAG_MASK           0xFFFF0000u
#define PFC_DEC_DESC_PUSH_SLOT_SHIFT         0u
#define PFC_DEC_DESC_PUSH_SLOT_MASK          0x00000001u
#define PFC_DEC_DESC_PUSH_RATE_SHIFT         1u
#define PFC_DEC_DESC_PUSH_RATE_MASK          0x00000006u
#define PFC_DEC_DESC_PUSH_TERMINATED_SHIFT   3u
#define PFC_DEC_DESC_PUSH_TERMINATED_MASK    0x00000008u
#define PFC_DEC_DESC_PUSH_TAG_SHIFT          16u
#define PFC_DEC_DESC_PUSH_TAG_MASK           0xFFFF0000u

#define PFC_RATE_1_2                         0u
#define PFC_RATE_2_3                         1u
#define PFC_RATE_3_4                         2u
#define PFC_RATE_4_5                         3u

#define PFC_ENC_Q_STATUS_QUEUED_DESCRIPTORS_SHIFT        0u
#define PFC_ENC_Q_STATUS_QUEUED_DESCRIPTORS_MASK         0x000000FFu
#define PFC_ENC_Q_STATUS_FREE_COMPLETION_ENTRIES_SHIFT   8u
#define PFC_ENC_Q_STATUS_FREE_COMPLETION_ENTRIES_MASK    0x0000FF00u
#define PFC_ENC_Q_STATUS_HEAD_RECORD_READY_SHIFT         16u
#define PFC_ENC_Q_STATUS_HEAD_RECORD_READY_MASK          0x00010000u
#define PFC_DEC_Q_STATUS_QUEUED_DESCRIPTORS_SHIFT        0u
#define PFC_DEC_Q_STATUS_QUEUED_DESCRIPTORS_MASK         0x000000FFu
#define PFC_DEC_Q_STATUS_FREE_COMPLETION_ENTRIES_SHIFT   8u
#define PFC_DEC_Q_STATUS_FREE_COMPLETION_ENTRIES_MASK    0x0000FF00u
#define PFC_DEC_Q_STATUS_HEAD_RECORD_READY_SHIFT         16u
#define PFC_DEC_Q_STATUS_HEAD_RECORD_READY_MASK          0x00010000u

#define PFC_ENC_CMPL_W0_STATUS_SHIFT         0u
#define PFC_ENC_CMPL_W0_STATUS_MASK          0x00000FFFu
#define PFC_ENC_CMPL_W0_TAG_SHIFT            16u
#define PFC_ENC_CMPL_W0_TAG_MASK             0xFFFF0000u
#define PFC_DEC_CMPL_W0_STATUS_SHIFT         0u
#define PFC_DEC_CMPL_W0_STATUS_MASK          0x00000FFFu
#define PFC_DEC_CMPL_W0_TAG_SHIFT            16u
#define PFC_DEC_CMPL_W0_TAG_MASK             0xFFFF0000u

#define PFC_TBL_ADDR_WORD_INDEX_SHIFT        0u
#define PFC_TBL_ADDR_WORD_INDEX_MASK         0x0000FFFFu
#define PFC_TBL_ADDR_SLOT_SHIFT              16u
#define PFC_TBL_ADDR_SLOT_MASK               0x00010000u

#define PFC_TBL_COMMIT_SLOT_SHIFT            0u
#define PFC_TBL_COMMIT_SLOT_MASK             0x00000001u

#define PFC_TBL_STATUS_VALID_SHIFT           0u
#define PFC_TBL_STATUS_VALID_MASK            0x00000003u
#define PFC_TBL_STATUS_LOCKED_SHIFT          2u
#define PFC_TBL_STATUS_LOCKED_MASK           0x0000000Cu
#define PFC_TBL_STATUS_GENERATION_0_SHIFT    8u
#define PFC_TBL_STATUS_GENERATION_0_MASK     0x0000FF00u
#define PFC_TBL_STATUS_GENERATION_1_SHIFT    16u
#define PFC_TBL_STATUS_GENERATION_1_MASK     0x00FF0000u

/* TEST PATH REGISTERS */
#define PFC_REG_BIST_CTRL           0x400u
#define PFC_REG_BIST_PRBS_SEED      0x404u
#define PFC_REG_BIST_MARKER         0x408u
#define PFC_REG_BIST_GNG_SEED       0x40Cu
#define PFC_REG_BIST_LB_K           0x410u
#define PFC_REG_BIST_LB_KSIGMA      0x414u
#define PFC_REG_BIST_CLEAR          0x418u
#define PFC_REG_BIST_STATUS         0x41Cu
#define PFC_REG_BIST_CHK_BITS_LO    0x420u
#define PFC_REG_BIST_CHK_BITS_HI    0x424u
#define PFC_REG_BIST_CHK_ERRS_LO    0x428u
#define PFC_REG_BIST_CHK_ERRS_HI    0x42Cu
#define PFC_REG_BIST_CHK_FRAMES_LO  0x430u
#define PFC_REG_BIST_CHK_FRAMES_HI  0x434u
#define PFC_REG_BIST_LB_IGNORED     0x438u
#define PFC_REG_BIST_CRC_INFO       0x440u
#define PFC_REG_BIST_CRC_CODED      0x444u
#define PFC_REG_BIST_CRC_LLR        0x448u
#define PFC_REG_BIST_CRC_DEC        0x44Cu

#define PFC_BIST_CTRL_RESET         0x00000300u
#define PFC_BIST_PRBS_SEED_RESET    0x00000001u
#define PFC_BIST_MARKER_RESET       0x00000000u
#define PFC_BIST_GNG_SEED_RESET     0x00000001u
#define PFC_BIST_LB_K_RESET         0x00000040u
#define PFC_BIST_LB_KSIGMA_RESET    0x00000000u

#define PFC_BIST_CTRL_PRBS_EN_SHIFT          0u
#define PFC_BIST_CTRL_PRBS_EN_MASK           0x00000001u
#define PFC_BIST_CTRL_CHK_EN_SHIFT           1u
#define PFC_BIST_CTRL_CHK_EN_MASK            0x00000002u
#define PFC_BIST_CTRL_CRC_EN_SHIFT           2u
#define PFC_BIST_CTRL_CRC_EN_MASK            0x00000004u
#define PFC_BIST_CTRL_LB_EN_SHIFT            3u
#define PFC_BIST_CTRL_LB_EN_MASK             0x00000008u
#define PFC_BIST_CTRL_NOISE_EN_SHIFT         4u
#define PFC_BIST_CTRL_NOISE_EN_MASK          0x00000010u
#define PFC_BIST_CTRL_PRBS_SEL_SHIFT         8u
#define PFC_BIST_CTRL_PRBS_SEL_MASK          0x00000300u

#define PFC_BIST_PRBS_7                      0u
#define PFC_BIST_PRBS_15                     1u
#define PFC_BIST_PRBS_23                     2u
#define PFC_BIST_PRBS_31                     3u

#define PFC_BIST_PRBS_SEED_SEED_SHIFT        0u
#define PFC_BIST_PRBS_SEED_SEED_MASK         0x7FFFFFFFu
#define PFC_BIST_MARKER_PERIOD_SHIFT         0u
#define PFC_BIST_MARKER_PERIOD_MASK          0x0000FFFFu
#define PFC_BIST_GNG_SEED_SEED_SHIFT         0u
#define PFC_BIST_GNG_SEED_SEED_MASK          0xFFFFFFFFu
#define PFC_BIST_LB_K_K_SHIFT                0u
#define PFC_BIST_LB_K_K_MASK                 0x000000FFu
#define PFC_BIST_LB_KSIGMA_KSIGMA_SHIFT      0u
#define PFC_BIST_LB_KSIGMA_KSIGMA_MASK       0x0000FFFFu

#define PFC_BIST_STATUS_CHK_IN_FRAME_SHIFT   0u
#define PFC_BIST_STATUS_CHK_IN_FRAME_MASK    0x00000001u
#define PFC_BIST_STATUS_NOISE_VALID_SHIFT    1u
#define PFC_BIST_STATUS_NOISE_VALID_MASK     0x00000002u

#define PFC_BIST_CHK_BITS_LO_COUNT_SHIFT     0u
#define PFC_BIST_CHK_BITS_LO_COUNT_MASK      0xFFFFFFFFu
#define PFC_BIST_CHK_BITS_HI_COUNT_SHIFT     0u
#define PFC_BIST_CHK_BITS_HI_COUNT_MASK      0x0000FFFFu
#define PFC_BIST_CHK_ERRS_LO_COUNT_SHIFT     0u
#define PFC_BIST_CHK_ERRS_LO_COUNT_MASK      0xFFFFFFFFu
#define PFC_BIST_CHK_ERRS_HI_COUNT_SHIFT     0u
#define PFC_BIST_CHK_ERRS_HI_COUNT_MASK      0x0000FFFFu
#define PFC_BIST_CHK_FRAMES_LO_COUNT_SHIFT   0u
#define PFC_BIST_CHK_FRAMES_LO_COUNT_MASK    0xFFFFFFFFu
#define PFC_BIST_CHK_FRAMES_HI_COUNT_SHIFT   0u
#define PFC_BIST_CHK_FRAMES_HI_COUNT_MASK    0x0000FFFFu
#define PFC_BIST_LB_IGNORED_COUNT_SHIFT      0u
#define PFC_BIST_LB_IGNORED_COUNT_MASK       0xFFFFFFFFu
#define PFC_BIST_CRC_INFO_CRC_SHIFT          0u
#define PFC_BIST_CRC_INFO_CRC_MASK           0xFFFFFFFFu
#define PFC_BIST_CRC_CODED_CRC_SHIFT         0u
#define PFC_BIST_CRC_CODED_CRC_MASK          0xFFFFFFFFu
#define PFC_BIST_CRC_LLR_CRC_SHIFT           0u
#define PFC_BIST_CRC_LLR_CRC_MASK            0xFFFFFFFFu
#define PFC_BIST_CRC_DEC_CRC_SHIFT           0u
#define PFC_BIST_CRC_DEC_CRC_MASK            0xFFFFFFFFu

/* INTERRUPT BITS (IRQ_STATUS and IRQ_ENABLE) */
#define PFC_IRQ_ENC_DONE        (1u << 0)
#define PFC_IRQ_DEC_DONE        (1u << 1)
#define PFC_IRQ_DESC_REFUSED    (1u << 2)
#define PFC_IRQ_SLOT_LOCKED     (1u << 3)
#define PFC_IRQ_OVERRUN         (1u << 4)
#define PFC_IRQ_NO_DESC         (1u << 5)
#define PFC_IRQ_UNDERRUN        (1u << 6)
#define PFC_IRQ_BANK_CONFLICT   (1u << 7)
#define PFC_IRQ_TERM_FAIL       (1u << 8)
#define PFC_IRQ_OFIFO_OVF       (1u << 9)
#define PFC_IRQ_ENC_SHORT       (1u << 10)
#define PFC_IRQ_ENC_LONG        (1u << 11)
#define PFC_IRQ_DEC_SHORT       (1u << 12)
#define PFC_IRQ_DEC_LONG        (1u << 13)
#define PFC_IRQ_DEC_LOST        (1u << 14)
#define PFC_IRQ_ALL             0x00007FFFu

/* COMPLETION STATUS BITS (CMPL_W0) */
#define PFC_STATUS_VALID            (1u << 0)
#define PFC_STATUS_TERMINATED       (1u << 1)
#define PFC_STATUS_FRAME_ERR        (1u << 2)
#define PFC_STATUS_SHORT_FRAME      (1u << 3)
#define PFC_STATUS_LONG_FRAME       (1u << 4)
#define PFC_STATUS_TERM_FAIL        (1u << 5)
#define PFC_STATUS_ABORTED          (1u << 6)
#define PFC_STATUS_OFIFO_OVERFLOW   (1u << 7)
#define PFC_STATUS_LOST             (1u << 8)
#define PFC_STATUS_OVERRUN          (1u << 9)
#define PFC_STATUS_UNDERRUN         (1u << 10)
#define PFC_STATUS_BANK_CONFLICT    (1u << 11)

/* CODE SLOT WORD INDICES (written through TBL_ADDR and TBL_DATA) */
#define PFC_TBL_PARAM               0x000u
#define PFC_TBL_PUNCT               0x001u
#define PFC_TBL_DELAY(phi)          (0x100u + 4u * (phi))
#define PFC_TBL_FWD(phi)            (0x101u + 4u * (phi))
#define PFC_TBL_TAIL(phi)           (0x102u + 4u * (phi))
#define PFC_TBL_TMASK(phi, w)       (0x400u + 4u * (phi) + (w))
#define PFC_TBL_BANKMAP(phi, k)     (0x800u + 8u * (phi) + (k))

/* CODE SLOT WORD FIELDS */
#define PFC_TBL_PARAM_M_SHIFT        0u
#define PFC_TBL_PARAM_M_MASK         0x000000FFu
#define PFC_TBL_PARAM_T_SHIFT        8u
#define PFC_TBL_PARAM_T_MASK         0x00007F00u

#define PFC_TBL_PUNCT_RATE_1_2_SHIFT 0u
#define PFC_TBL_PUNCT_RATE_1_2_MASK  0x0000000Fu
#define PFC_TBL_PUNCT_RATE_2_3_SHIFT 4u
#define PFC_TBL_PUNCT_RATE_2_3_MASK  0x000000F0u
#define PFC_TBL_PUNCT_RATE_3_4_SHIFT 8u
#define PFC_TBL_PUNCT_RATE_3_4_MASK  0x00000F00u
#define PFC_TBL_PUNCT_RATE_4_5_SHIFT 12u
#define PFC_TBL_PUNCT_RATE_4_5_MASK  0x0000F000u

#define PFC_TBL_DELAY_A_SHIFT        0u
#define PFC_TBL_DELAY_A_MASK         0x000000FFu
#define PFC_TBL_DELAY_B1_SHIFT       8u
#define PFC_TBL_DELAY_B1_MASK        0x0000FF00u
#define PFC_TBL_DELAY_B2_SHIFT       16u
#define PFC_TBL_DELAY_B2_MASK        0x00FF0000u
#define PFC_TBL_DELAY_B3_SHIFT       24u
#define PFC_TBL_DELAY_B3_MASK        0xFF000000u

#define PFC_TBL_FWD_FA_SHIFT         0u
#define PFC_TBL_FWD_FA_MASK          0x000000FFu
#define PFC_TBL_FWD_FB1_SHIFT        8u
#define PFC_TBL_FWD_FB1_MASK         0x0000FF00u
#define PFC_TBL_FWD_FB2_SHIFT        16u
#define PFC_TBL_FWD_FB2_MASK         0x00FF0000u
#define PFC_TBL_FWD_FB3_SHIFT        24u
#define PFC_TBL_FWD_FB3_MASK         0xFF000000u

#define PFC_TBL_TAIL_TAU_SHIFT       0u
#define PFC_TBL_TAIL_TAU_MASK        0x000001FFu

#define PFC_TBL_BANKMAP_BANK_SHIFT   0u
#define PFC_TBL_BANKMAP_BANK_MASK    0x0000000Fu
#define PFC_TBL_BANKMAP_BASE_SHIFT   4u
#define PFC_TBL_BANKMAP_BASE_MASK    0x00000FF0u
#define PFC_TBL_BANKMAP_LOG2_W_SHIFT 12u
#define PFC_TBL_BANKMAP_LOG2_W_MASK  0x00007000u
#define PFC_TBL_BANKMAP_Q_SHIFT      16u
#define PFC_TBL_BANKMAP_Q_MASK       0x007F0000u

#endif
