/* Ankogel-MIMO register map as software sees it on APB */
#ifndef ANK_REGS_H
#define ANK_REGS_H

/* Byte addresses */
#define ANK_REG_ID               0x000u
#define ANK_REG_BUILD            0x004u
#define ANK_REG_CTRL             0x008u
#define ANK_REG_STATUS           0x00Cu
#define ANK_REG_INT_STATUS       0x010u
#define ANK_REG_INT_ENABLE       0x014u
#define ANK_REG_CFG_MODE         0x020u
#define ANK_REG_CFG_QAM          0x024u
#define ANK_REG_CFG_N0           0x028u
#define ANK_REG_CFG_SIZE         0x02Cu
#define ANK_REG_CFG_RANK_THRESH  0x030u
#define ANK_REG_COMMIT           0x034u
#define ANK_REG_CNT_VECTORS      0x040u
#define ANK_REG_CNT_PACKETS      0x044u
#define ANK_REG_CNT_RANK_DEF     0x048u
#define ANK_REG_CNT_PED_SAT      0x04Cu
#define ANK_REG_CNT_LLR_CLIP     0x050u
#define ANK_REG_CNT_ZSAT         0x054u
#define ANK_REG_CNT_PROTO_ERR    0x058u
#define ANK_REG_CNT_REFUSED      0x05Cu
#define ANK_REG_CNT_STALL        0x060u
#define ANK_REG_CNT_K4           0x068u
#define ANK_REG_CNT_K16          0x06Cu
#define ANK_REG_CFG_KSEL         0x070u  /* build S only, like the other settings */
#define ANK_REG_PILOT_PHASE(k)   (0x0C0u + 4u * (k))  /* k = 0 to 7 */

/* Reset values */
#define ANK_ID_VALUE             0x414E4B01u
#define ANK_CTRL_RESET           0x00000000u
#define ANK_STATUS_RESET         0x00000040u
#define ANK_INT_STATUS_RESET     0x00000000u
#define ANK_INT_ENABLE_RESET     0x00000000u
#define ANK_CFG_MODE_RESET       0x007F0014u
#define ANK_CFG_QAM_RESET        0x00002222u
#define ANK_CFG_QAM_RESET_EIGHT  0x22222222u  /* eight-antenna build */
#define ANK_CFG_N0_RESET         0x00000000u
#define ANK_CFG_SIZE_RESET       0x000703FFu
#define ANK_CFG_RANK_THRESH_RESET 0x00000000u
#define ANK_CFG_KSEL_RESET       0x00101240u  /* T16 64, T4 18, SHARE16 16 */
#define ANK_CNT_RESET            0x00000000u
#define ANK_PILOT_PHASE_RESET    0x00000000u

/* BUILD */
#define ANK_BUILD_ANT_SHIFT      0u
#define ANK_BUILD_ANT_MASK       0x0000000Fu
#define ANK_BUILD_QAM_SHIFT      4u
#define ANK_BUILD_QAM_MASK       0x00000030u
#define ANK_BUILD_KMAX_SHIFT     8u
#define ANK_BUILD_KMAX_MASK      0x00001F00u
#define ANK_BUILD_J_SHIFT        16u
#define ANK_BUILD_J_MASK         0x00010000u
#define ANK_BUILD_KAUTO_SHIFT    17u  /* per-tone K, 1 in every build */
#define ANK_BUILD_KAUTO_MASK     0x00020000u

/* CTRL */
#define ANK_CTRL_SOFT_RESET_SHIFT 0u
#define ANK_CTRL_SOFT_RESET_MASK 0x00000001u

/* STATUS */
#define ANK_STATUS_BANK0_SHIFT   0u
#define ANK_STATUS_BANK0_MASK    0x00000003u
#define ANK_STATUS_BANK1_SHIFT   2u
#define ANK_STATUS_BANK1_MASK    0x0000000Cu
#define ANK_STATUS_QUEUE_SHIFT   4u
#define ANK_STATUS_QUEUE_MASK    0x00000030u
#define ANK_STATUS_IDLE_SHIFT    6u
#define ANK_STATUS_IDLE_MASK     0x00000040u
#define ANK_STATUS_SOFT_RESET_SHIFT 7u
#define ANK_STATUS_SOFT_RESET_MASK 0x00000080u
#define ANK_STATUS_COMMIT_RESULT_SHIFT 8u
#define ANK_STATUS_COMMIT_RESULT_MASK 0x00000300u

#define ANK_BANK_FREE            0u
#define ANK_BANK_FILLING         1u
#define ANK_BANK_READY           2u
#define ANK_BANK_ACTIVE          3u

#define ANK_COMMIT_TAKEN         0u
#define ANK_COMMIT_ILLEGAL       1u
#define ANK_COMMIT_QUEUE_FULL    2u
#define ANK_COMMIT_SOFT_RESET    3u

/* INT_STATUS and INT_ENABLE */
#define ANK_INT_PACKET_DONE      0x00000001u
#define ANK_INT_CTX_TAKEN        0x00000002u
#define ANK_INT_COMMIT_REFUSED   0x00000004u
#define ANK_INT_PROTO_ERR        0x00000008u
#define ANK_INT_MASK             0x0000000Fu

/* Build J only; build S reads these bits as zero */
#define ANK_INT_JOB_DONE         0x00000010u
#define ANK_INT_RING_EMPTY       0x00000020u
#define ANK_INT_BUS_ERR          0x00000040u
#define ANK_INT_MASK_J           0x0000007Fu

/* CFG_MODE; bit 3 of N exists in the eight-antenna build only and reads zero in the others */
#define ANK_CFG_MODE_N_SHIFT     0u
#define ANK_CFG_MODE_N_MASK      0x0000000Fu
#define ANK_CFG_MODE_K_SHIFT     4u
#define ANK_CFG_MODE_K_MASK      0x00000030u
#define ANK_CFG_MODE_STD_SHIFT   8u
#define ANK_CFG_MODE_STD_MASK    0x00000100u
#define ANK_CFG_MODE_APRIORI_SHIFT 9u
#define ANK_CFG_MODE_APRIORI_MASK 0x00000200u
#define ANK_CFG_MODE_PILOT_SHIFT 10u
#define ANK_CFG_MODE_PILOT_MASK  0x00000400u
#define ANK_CFG_MODE_PILOT_AMP_SHIFT 11u
#define ANK_CFG_MODE_PILOT_AMP_MASK 0x00000800u
#define ANK_CFG_MODE_PILOT_GAIN_SHIFT 12u
#define ANK_CFG_MODE_PILOT_GAIN_MASK 0x00003000u
#define ANK_CFG_MODE_CLIP_SHIFT  16u
#define ANK_CFG_MODE_CLIP_MASK   0x007F0000u
#define ANK_CFG_MODE_WRITABLE    0x007F3F37u
#define ANK_CFG_MODE_WRITABLE_EIGHT 0x007F3F3Fu  /* eight-antenna build */

/* PILOT_PHASE, a 16-bit binary angle, 0x4000 is +90 degrees */
#define ANK_PILOT_PHASE_MASK     0x0000FFFFu
#define ANK_PILOT_AMP_ONE        0u
#define ANK_PILOT_AMP_HALF_POWER 1u  /* 1/sqrt(2) */

/* y stream tuser of build S: pilot mark and stream j's 4-bit pilot code */
#define ANK_Y_TUSER_PILOT_BIT    22u
#define ANK_Y_TUSER_CODE_SHIFT(j) (32u + 4u * (j))
#define ANK_PILOT_CODE_ZERO      0x0u
#define ANK_PILOT_CODE_PLUS      0x1u
#define ANK_PILOT_CODE_MINUS     0x3u
#define ANK_PILOT_CODE(a, b)     ((a) | ((b) << 2))  /* a and b from the three codes above */

/* LLR stream tuser */
#define ANK_LLR_TUSER_PILOT_BIT  28u
#define ANK_LLR_TUSER_K_SHIFT    29u  /* K code of an AUTO packet's vector, zero in others */
#define ANK_LLR_TUSER_K_MASK     0x60000000u

#define ANK_K4                   0u
#define ANK_K8                   1u
#define ANK_K16                  2u
#define ANK_K_AUTO               3u  /* CFG_MODE and descriptor MODE only */
#define ANK_STD_80211            0u
#define ANK_STD_38211            1u

/* CFG_QAM, one field per stream; streams 4 to 7 in the eight-antenna build only */
#define ANK_CFG_QAM_SHIFT(j)     (4u * (j))
#define ANK_CFG_QAM_MASK(j)      (0x3u << (4u * (j)))
#define ANK_STREAMS_MAX          8u

#define ANK_QPSK                 0u
#define ANK_QAM16                1u
#define ANK_QAM64                2u
#define ANK_QAM256               3u

/* CFG_N0 holds N0 with 4 fractional bits */
#define ANK_CFG_N0_FRAC_BITS     4u

/* CFG_SIZE holds counts minus one */
#define ANK_CFG_SIZE_TONES_SHIFT 0u
#define ANK_CFG_SIZE_TONES_MASK  0x000003FFu
#define ANK_CFG_SIZE_SYMBOLS_SHIFT 16u
#define ANK_CFG_SIZE_SYMBOLS_MASK 0x0FFF0000u

/* CFG_RANK_THRESH */
#define ANK_CFG_RANK_THRESH_SHIFT 0u
#define ANK_CFG_RANK_THRESH_MASK 0x0000FFFFu

/* CFG_KSEL, checked and used with K code 3 (AUTO) only; each field 0 to ANK_KSEL_MAX */
#define ANK_CFG_KSEL_T16_SHIFT   0u
#define ANK_CFG_KSEL_T16_MASK    0x0000007Fu
#define ANK_CFG_KSEL_T4_SHIFT    8u
#define ANK_CFG_KSEL_T4_MASK     0x00007F00u
#define ANK_CFG_KSEL_SHARE16_SHIFT 16u
#define ANK_CFG_KSEL_SHARE16_MASK 0x007F0000u
#define ANK_CFG_KSEL_WRITABLE    0x007F7F7Fu
#define ANK_KSEL_MAX             64u

/* Build J: ring registers */
#define ANK_REG_RING_BASE_LO     0x080u
#define ANK_REG_RING_BASE_HI     0x084u
#define ANK_REG_RING_SIZE        0x088u
#define ANK_REG_RING_HEAD        0x08Cu
#define ANK_REG_RING_TAIL        0x090u
#define ANK_REG_RING_CTRL        0x094u
#define ANK_REG_RING_FETCH       0x098u
#define ANK_REG_JOB_STATUS       0x09Cu

#define ANK_RING_BASE_LO_MASK    0xFFFFFFC0u
#define ANK_RING_BASE_HI_MASK    0x000000FFu
#define ANK_RING_IDX_MASK        0x00000FFFu
#define ANK_RING_CTRL_ENABLE     0x00000001u
#define ANK_JOB_STATUS_JOBS_MASK 0x0000000Fu
#define ANK_JOB_STATUS_BUSY      0x00000100u

/* Build J: descriptor, 64 bytes, little-endian */
#define ANK_DESC_BYTES           64u
#define ANK_DESC_H_ADDR          0u
#define ANK_DESC_Y_ADDR          8u
#define ANK_DESC_LLR_ADDR        16u
#define ANK_DESC_MODE            24u
#define ANK_DESC_QAM             28u
#define ANK_DESC_N0              32u
#define ANK_DESC_SIZE            36u
#define ANK_DESC_RANK_THRESH     40u
#define ANK_DESC_PILOT_COUNT     44u  /* read when MODE has PILOT set */
#define ANK_DESC_STATUS          48u
#define ANK_DESC_PRIOR_ADDR      56u  /* read when MODE has APRIORI set */

/* Build J: per-tone K settings of a descriptor, read when MODE's K code is 3 */
#define ANK_DESC_T16_SHIFT       16u  /* in the QAM word */
#define ANK_DESC_T16_MASK        0x007F0000u
#define ANK_DESC_T4_SHIFT        24u  /* in the QAM word */
#define ANK_DESC_T4_MASK         0x7F000000u
#define ANK_DESC_SHARE16_SHIFT   16u  /* in the RANK_THRESH word */
#define ANK_DESC_SHARE16_MASK    0x007F0000u

/* Build J: status word at ANK_DESC_STATUS, 64 bits */
#define ANK_JOB_DONE             0x00000001u
#define ANK_JOB_ILLEGAL          0x00000002u
#define ANK_JOB_DESC_ERR         0x00000004u
#define ANK_JOB_H_ERR            0x00000008u
#define ANK_JOB_Y_ERR            0x00000010u
#define ANK_JOB_LLR_ERR          0x00000020u
#define ANK_JOB_PRIOR_ERR        0x00000040u
#define ANK_JOB_LIST_ERR         0x00000080u
#define ANK_JOB_FLAG_RANK        0x00000100u
#define ANK_JOB_FLAG_ZSAT        0x00000200u
#define ANK_JOB_FLAG_PEDSAT      0x00000400u
#define ANK_JOB_FLAG_CLIP        0x00000800u
#define ANK_JOB_FLAG_PERR        0x00001000u
#define ANK_JOB_EXTR             0x00002000u
#define ANK_JOB_PILOT            0x00004000u
#define ANK_JOB_PILOT_ERR        0x00008000u
#define ANK_JOB_VECTORS_SHIFT    32u

/* Build J: buffer layout */
#define ANK_H_BEAT_BYTES         64u
#define ANK_Y_VECTOR_BYTES       16u
#define ANK_LLR_RECORD_BYTES     32u
#define ANK_PRIOR_RECORD_BYTES   32u
#define ANK_PILOT_ENTRY_BYTES    8u   /* list at the y buffer's end, 64-byte aligned */

#endif /* ANK_REGS_H */
