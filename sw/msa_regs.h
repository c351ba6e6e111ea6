#ifndef MSA_REGS_H
#define MSA_REGS_H

/* register offsets */
#define MSA_ID_OFFSET             0x000u
#define MSA_CTRL_OFFSET           0x004u
#define MSA_SHADOW_OFFSET         0x008u
#define MSA_STATUS_OFFSET         0x00Cu
#define MSA_EVENT_OFFSET          0x010u
#define MSA_IRQ_ENABLE_OFFSET     0x014u
#define MSA_IRQ_STATUS_OFFSET     0x018u
#define MSA_ECC_INJECT_OFFSET     0x01Cu
#define MSA_WIDTH_OFFSET          0x020u
#define MSA_HEIGHT_OFFSET         0x024u
#define MSA_STAGGER_OFFSET        0x028u
#define MSA_LINE_GAP_MAX_OFFSET   0x02Cu
#define MSA_CFA_OFFSET            0x030u
#define MSA_RATIO_OFFSET          0x034u
#define MSA_BLACK_LEVEL01_OFFSET  0x038u
#define MSA_BLACK_LEVEL23_OFFSET  0x03Cu
#define MSA_CLIP_LO_OFFSET        0x040u
#define MSA_CLIP_HI_OFFSET        0x044u
#define MSA_CLIP_GAIN_OFFSET      0x048u
#define MSA_MOT_A_OFFSET(ch)      (0x050u + 4u * (ch))
#define MSA_MOT_B_OFFSET(ch)      (0x060u + 4u * (ch))
#define MSA_MOT_PARAM_OFFSET      0x070u
#define MSA_LEAN_LEVEL_OFFSET     0x074u
#define MSA_TNR_A_OFFSET          0x080u
#define MSA_TNR_B_OFFSET          0x084u
#define MSA_TNR_PARAM_OFFSET      0x088u
#define MSA_TNR_K_OFFSET          0x08Cu
#define MSA_REF_BASE_OFFSET       0x090u
#define MSA_REF_STRIDE_OFFSET     0x094u
#define MSA_DMA_LIMIT_OFFSET      0x098u
#define MSA_REF_BASE_B_OFFSET     0x09Cu
#define MSA_STATS_ZONE_OFFSET     0x0A0u
#define MSA_MC_VEC_OFFSET         0x0A4u
#define MSA_PWL_NSEG_OFFSET       0x0B0u
#define MSA_CLIP2_LO_OFFSET       0x0B4u
#define MSA_CLIP2_HI_OFFSET       0x0B8u
#define MSA_CLIP2_GAIN_OFFSET     0x0BCu
#define MSA_STAGGER_VS_OFFSET     0x0C0u
#define MSA_RATIO_VS_OFFSET       0x0C4u
#define MSA_LEAN_LEVEL2_OFFSET    0x0C8u
#define MSA_LFM_OFFSET            0x0CCu
#define MSA_MOT2_A_OFFSET(ch)     (0x0D0u + 4u * (ch))
#define MSA_MOT2_B_OFFSET(ch)     (0x0E0u + 4u * (ch))
#define MSA_BLACK_S01_OFFSET      0x0F0u
#define MSA_BLACK_S23_OFFSET      0x0F4u
#define MSA_BLACK_VS01_OFFSET     0x0F8u
#define MSA_BLACK_VS23_OFFSET     0x0FCu
#define MSA_DEC_SEG_A_OFFSET(i)   (0x100u + 8u * (i))
#define MSA_DEC_SEG_B_OFFSET(i)   (0x104u + 8u * (i))
#define MSA_ENC_SEG_A_OFFSET(i)   (0x180u + 8u * (i))
#define MSA_ENC_SEG_B_OFFSET(i)   (0x184u + 8u * (i))
#define MSA_REF_SEG_A_OFFSET(i)   (0x200u + 8u * (i))
#define MSA_REF_SEG_B_OFFSET(i)   (0x204u + 8u * (i))
#define MSA_COUNTER_OFFSET(n)     (0x300u + 4u * (n))

#define MSA_NUM_CHANNELS          4u
#define MSA_PWL_SEGS              16u

/* statistics window */
#define MSA_STATS_BASE            0x1000u
#define MSA_STATS_SIZE            0x1000u
#define MSA_STATS_HIST_LONG(b)    (0x1000u + 4u * (b))
#define MSA_STATS_HIST_SHORT(b)   (0x1400u + 4u * (b))
#define MSA_STATS_ZONE_CLIP(z)    (0x1800u + 4u * (z))
#define MSA_STATS_ZONE_SHORT(z)   (0x1900u + 4u * (z))
#define MSA_STATS_VALID_OFFSET    0x1A00u
#define MSA_STATS_VALID_MASK      0x00000001u
#define MSA_STATS_VS_VALID_MASK   0x00000002u
#define MSA_STATS_HIST_VSHORT(b)  (0x1C00u + 4u * (b))
#define MSA_STATS_HIST_BINS       256u
#define MSA_STATS_ZONES           64u
#define MSA_STATS_COUNT_MASK      0x00FFFFFFu

/* ID */
#define MSA_ID_FRONT              0x4D534101u
#define MSA_ID_COMPANION          0x4D534102u

/* CTRL */
#define MSA_CTRL_ENABLE_SHIFT     0u
#define MSA_CTRL_ENABLE_MASK      0x00000001u
#define MSA_CTRL_LINEAR_SHIFT     1u
#define MSA_CTRL_LINEAR_MASK      0x00000002u
#define MSA_CTRL_TNR_EN_SHIFT     2u
#define MSA_CTRL_TNR_EN_MASK      0x00000004u
#define MSA_CTRL_STATS_EN_SHIFT   3u
#define MSA_CTRL_STATS_EN_MASK    0x00000008u
#define MSA_CTRL_MOTION_SHIFT     4u
#define MSA_CTRL_MOTION_MASK      0x00000010u
#define MSA_CTRL_TRIPLE_SHIFT     5u
#define MSA_CTRL_TRIPLE_MASK      0x00000020u
#define MSA_CTRL_LFM_SHIFT        6u
#define MSA_CTRL_LFM_MASK         0x00000040u
#define MSA_CTRL_SPLIT_SHIFT      7u
#define MSA_CTRL_SPLIT_MASK       0x00000080u
#define MSA_CTRL_REF_COMP_SHIFT   8u
#define MSA_CTRL_REF_COMP_MASK    0x00000100u
#define MSA_CTRL_MC_SHIFT         9u
#define MSA_CTRL_MC_MASK          0x00000200u
#define MSA_CTRL_RESET            0x00000000u

/* SHADOW */
#define MSA_SHADOW_HOLD_SHIFT     0u
#define MSA_SHADOW_HOLD_MASK      0x00000001u
#define MSA_SHADOW_RESET          0x00000000u

/* STATUS */
#define MSA_STATUS_INPUT_ACTIVE_SHIFT  0u
#define MSA_STATUS_INPUT_ACTIVE_MASK   0x00000001u
#define MSA_STATUS_HEAD_ACTIVE_SHIFT   1u
#define MSA_STATUS_HEAD_ACTIVE_MASK    0x00000002u
#define MSA_STATUS_BLANKING_SHIFT      2u
#define MSA_STATUS_BLANKING_MASK       0x00000004u
#define MSA_STATUS_STOPPED_SHIFT       3u
#define MSA_STATUS_STOPPED_MASK        0x00000008u
#define MSA_STATUS_REF_VALID_SHIFT     4u
#define MSA_STATUS_REF_VALID_MASK      0x00000010u
#define MSA_STATUS_LINEAR_SHIFT        5u
#define MSA_STATUS_LINEAR_MASK         0x00000020u
#define MSA_STATUS_TRIPLE_SHIFT        6u
#define MSA_STATUS_TRIPLE_MASK         0x00000040u
#define MSA_STATUS_SPLIT_SHIFT         7u
#define MSA_STATUS_SPLIT_MASK          0x00000080u
#define MSA_STATUS_BUF_SHIFT           8u
#define MSA_STATUS_BUF_MASK            0x00000100u

/* event bits, shared by EVENT, IRQ_ENABLE and IRQ_STATUS */
#define MSA_EV_FRAME_START        0u
#define MSA_EV_FRAME_DONE         1u
#define MSA_EV_FRAME_BAD          2u
#define MSA_EV_TRUNC_LINE         3u
#define MSA_EV_LONG_LINE          4u
#define MSA_EV_SOF_ERR            5u
#define MSA_EV_ORDER_ERR          6u
#define MSA_EV_GAP_ERR            7u
#define MSA_EV_OVERFLOW           8u
#define MSA_EV_ECC_SEC            9u
#define MSA_EV_ECC_DED            10u
#define MSA_EV_AXI_ERR            11u
#define MSA_EV_CFG_ERR            12u
#define MSA_EV_Q_DENY             13u
#define MSA_EV_LINEAR             14u
#define MSA_EV_DUAL               15u
#define MSA_EV_REF_FMT            16u
#define MSA_NUM_EVENTS            17u
#define MSA_EV_BIT(ev)            (1u << (ev))
#define MSA_EV_ALL_MASK           0x0001FFFFu
#define MSA_EVENT_RESET           0x00000000u
#define MSA_IRQ_ENABLE_RESET      0x00000000u

/* ECC_INJECT, write 1 to arm */
#define MSA_ECC_INJECT_STG_SINGLE_SHIFT   0u
#define MSA_ECC_INJECT_STG_SINGLE_MASK    0x00000001u
#define MSA_ECC_INJECT_STG_DOUBLE_SHIFT   1u
#define MSA_ECC_INJECT_STG_DOUBLE_MASK    0x00000002u
#define MSA_ECC_INJECT_LBUF_SINGLE_SHIFT  2u
#define MSA_ECC_INJECT_LBUF_SINGLE_MASK   0x00000004u
#define MSA_ECC_INJECT_LBUF_DOUBLE_SHIFT  3u
#define MSA_ECC_INJECT_LBUF_DOUBLE_MASK   0x00000008u
#define MSA_ECC_INJECT_LBUF_VS_SINGLE_SHIFT 4u
#define MSA_ECC_INJECT_LBUF_VS_SINGLE_MASK  0x00000010u
#define MSA_ECC_INJECT_LBUF_VS_DOUBLE_SHIFT 5u
#define MSA_ECC_INJECT_LBUF_VS_DOUBLE_MASK  0x00000020u
#define MSA_ECC_INJECT_RESET              0x00000000u

/* frame geometry */
#define MSA_WIDTH_SHIFT           0u
#define MSA_WIDTH_MASK            0x00000FFFu
#define MSA_WIDTH_RESET           3840u
#define MSA_WIDTH_MIN             8u
#define MSA_WIDTH_MAX             3840u
#define MSA_HEIGHT_SHIFT          0u
#define MSA_HEIGHT_MASK           0x00000FFFu
#define MSA_HEIGHT_RESET          2160u
#define MSA_HEIGHT_MIN            3u
#define MSA_HEIGHT_MAX            4094u
#define MSA_STAGGER_SHIFT         0u
#define MSA_STAGGER_MASK          0x0000003Fu
#define MSA_STAGGER_RESET         32u
#define MSA_STAGGER_MIN           1u
#define MSA_STAGGER_MAX           32u
#define MSA_LINE_GAP_MAX_SHIFT    0u
#define MSA_LINE_GAP_MAX_MASK     0x000FFFFFu
#define MSA_LINE_GAP_MAX_RESET    0u
#define MSA_STAGGER_VS_SHIFT      0u
#define MSA_STAGGER_VS_MASK       0x0000000Fu
#define MSA_STAGGER_VS_RESET      8u
#define MSA_STAGGER_VS_MIN        1u
#define MSA_STAGGER_VS_MAX        8u
#define MSA_DELAY_MAX             32u

/* CFA */
#define MSA_CFA_PATTERN_SHIFT     0u
#define MSA_CFA_PATTERN_MASK      0x00000001u
#define MSA_CFA_PATTERN_RGGB      0u
#define MSA_CFA_PATTERN_RCCB      1u
#define MSA_CFA_PHASE_SHIFT       1u
#define MSA_CFA_PHASE_MASK        0x00000006u
#define MSA_CFA_RESET             0x00000000u

/* RATIO, unsigned 9.7 */
#define MSA_RATIO_SHIFT           0u
#define MSA_RATIO_MASK            0x0000FFFFu
#define MSA_RATIO_RESET           0x00000800u
#define MSA_RATIO_MIN             0x00000080u
#define MSA_RATIO_MAX             0x00008000u
#define MSA_RATIO_FRAC_BITS       7u
#define MSA_RATIO_VS_SHIFT        0u
#define MSA_RATIO_VS_MASK         0x0000FFFFu
#define MSA_RATIO_VS_RESET        0x00008000u
#define MSA_RATIO_VS_MAX          0x00008000u

/* BLACK_LEVEL01 and BLACK_LEVEL23 */
#define MSA_BLACK_LEVEL_LO_SHIFT  0u
#define MSA_BLACK_LEVEL_LO_MASK   0x0000FFFFu
#define MSA_BLACK_LEVEL_HI_SHIFT  16u
#define MSA_BLACK_LEVEL_HI_MASK   0xFFFF0000u
#define MSA_BLACK_LEVEL_RESET     0x00000000u

/* clip ramp */
#define MSA_CLIP_LO_MASK          0x0000FFFFu
#define MSA_CLIP_LO_RESET         0x0000E000u
#define MSA_CLIP_HI_MASK          0x0000FFFFu
#define MSA_CLIP_HI_RESET         0x0000F000u
#define MSA_CLIP_GAIN_GAIN_SHIFT  0u
#define MSA_CLIP_GAIN_GAIN_MASK   0x0000FFFFu
#define MSA_CLIP_GAIN_SHIFT_SHIFT 16u
#define MSA_CLIP_GAIN_SHIFT_MASK  0x001F0000u
#define MSA_CLIP_GAIN_RESET       0x00040001u

/* CLIP2_LO, CLIP2_HI and CLIP2_GAIN: fields as CLIP_LO, CLIP_HI and CLIP_GAIN */
#define MSA_CLIP2_LO_RESET        0x0000E000u
#define MSA_CLIP2_HI_RESET        0x0000F000u
#define MSA_CLIP2_GAIN_RESET      0x00040001u

/* BLACK_S01, BLACK_S23, BLACK_VS01 and BLACK_VS23: fields as BLACK_LEVEL01 and BLACK_LEVEL23 */
#define MSA_BLACK_S_RESET         0x00000000u
#define MSA_BLACK_VS_RESET        0x00000000u

/* motion noise model */
#define MSA_MOT_A_MASK            0x00FFFFFFu
#define MSA_MOT_A_RESET           0x00000000u
#define MSA_MOT_B_MASK            0xFFFFFFFFu
#define MSA_MOT_B_RESET           0x00000000u
#define MSA_PARAM_OFFSET_SHIFT    0u
#define MSA_PARAM_OFFSET_MASK     0x00000FFFu
#define MSA_PARAM_GAIN_SHIFT      16u
#define MSA_PARAM_GAIN_MASK       0x00FF0000u
#define MSA_PARAM_SHIFT_SHIFT     24u
#define MSA_PARAM_SHIFT_MASK      0x0F000000u
#define MSA_MOT_PARAM_RESET       0x00000000u
#define MSA_LEAN_LEVEL_MASK       0x0000FFFFu
#define MSA_LEAN_LEVEL_RESET      0x00008000u

/* stage-2 noise model and led-flicker mitigation */
#define MSA_MOT2_A_MASK           0x00FFFFFFu
#define MSA_MOT2_A_RESET          0x00000000u
#define MSA_MOT2_B_MASK           0xFFFFFFFFu
#define MSA_MOT2_B_RESET          0x00000000u
#define MSA_LEAN_LEVEL2_MASK      0x00FFFFFFu
#define MSA_LEAN_LEVEL2_RESET     0x00800000u
#define MSA_LFM_MIN_SHIFT         0u
#define MSA_LFM_MIN_MASK          0x0000003Fu
#define MSA_LFM_RESET             0x00000010u

/* temporal filter */
#define MSA_TNR_A_MASK            0x00FFFFFFu
#define MSA_TNR_A_RESET           0x00000000u
#define MSA_TNR_B_MASK            0xFFFFFFFFu
#define MSA_TNR_B_RESET           0x00000000u
#define MSA_TNR_PARAM_RESET       0x00000000u
#define MSA_TNR_K_MIN_SHIFT       0u
#define MSA_TNR_K_MIN_MASK        0x000001FFu
#define MSA_TNR_K_MAX_SHIFT       16u
#define MSA_TNR_K_MAX_MASK        0x01FF0000u
#define MSA_TNR_K_RESET           0x01000040u

/* reference DMA */
#define MSA_REF_BASE_MASK         0xFFFFFF00u
#define MSA_REF_BASE_RESET        0x00000000u
#define MSA_REF_STRIDE_MASK       0x00FFFF00u
#define MSA_REF_STRIDE_RESET      0x00001E00u
#define MSA_DMA_LIMIT_LA_MAX_SHIFT 0u
#define MSA_DMA_LIMIT_LA_MAX_MASK  0x0000000Fu
#define MSA_DMA_LIMIT_WR_MAX_SHIFT 8u
#define MSA_DMA_LIMIT_WR_MAX_MASK  0x00000F00u
#define MSA_DMA_LIMIT_RESET       0x00000808u
#define MSA_REF_BASE_B_MASK       0xFFFFFF00u
#define MSA_REF_BASE_B_RESET      0x00000000u

/* MC_VEC, two's complement fields in steps of two pixels */
#define MSA_MC_VEC_DX_SHIFT       0u
#define MSA_MC_VEC_DX_MASK        0x000001FFu
#define MSA_MC_VEC_DY_SHIFT       16u
#define MSA_MC_VEC_DY_MASK        0x007F0000u
#define MSA_MC_VEC_RESET          0x00000000u
#define MSA_MC_DX_MIN             (-128)
#define MSA_MC_DX_MAX             128
#define MSA_MC_DY_MIN             (-32)
#define MSA_MC_DY_MAX             32
#define MSA_MC_VEC(dx, dy)        ((((unsigned)(dx) << MSA_MC_VEC_DX_SHIFT) & MSA_MC_VEC_DX_MASK) | \
                                   (((unsigned)(dy) << MSA_MC_VEC_DY_SHIFT) & MSA_MC_VEC_DY_MASK))

/* STATS_ZONE */
#define MSA_STATS_ZONE_WIDTH_SHIFT   0u
#define MSA_STATS_ZONE_WIDTH_MASK    0x00000FFFu
#define MSA_STATS_ZONE_HEIGHT_SHIFT  16u
#define MSA_STATS_ZONE_HEIGHT_MASK   0x0FFF0000u
#define MSA_STATS_ZONE_RESET         0x010E01E0u

/* PWL_NSEG */
#define MSA_PWL_NSEG_DEC_SHIFT    0u
#define MSA_PWL_NSEG_DEC_MASK     0x0000001Fu
#define MSA_PWL_NSEG_ENC_SHIFT    8u
#define MSA_PWL_NSEG_ENC_MASK     0x00001F00u
#define MSA_PWL_NSEG_REF_SHIFT    16u
#define MSA_PWL_NSEG_REF_MASK     0x001F0000u
#define MSA_PWL_NSEG_RESET        0x00010101u

/* piecewise-linear segments */
#define MSA_SEG_SHIFT_SHIFT       16u
#define MSA_DEC_SEG_CODE_MASK     0x00000FFFu
#define MSA_DEC_SEG_SHIFT_MASK    0x000F0000u
#define MSA_DEC_SEG_VALUE_MASK    0x0000FFFFu
#define MSA_DEC_SEG_A_RESET       0x00040000u
#define MSA_DEC_SEG_B_RESET       0x00000000u
#define MSA_ENC_SEG_CODE_MASK     0x00000FFFu
#define MSA_ENC_SEG_SHIFT_MASK    0x001F0000u
#define MSA_ENC_SEG_VALUE_MASK    0x00FFFFFFu
#define MSA_ENC_SEG_A_RESET       0x000C0000u
#define MSA_ENC_SEG_B_RESET       0x00000000u
#define MSA_REF_SEG_CODE_MASK     0x0000FFFFu
#define MSA_REF_SEG_SHIFT_MASK    0x001F0000u
#define MSA_REF_SEG_VALUE_MASK    0x0FFFFFFFu
#define MSA_REF_SEG_A_RESET       0x000C0000u
#define MSA_REF_SEG_B_RESET       0x00000000u

/* counters, read only, a write of any value clears */
#define MSA_CNT_FRAME             0u
#define MSA_CNT_BAD_FRAME         1u
#define MSA_CNT_TRUNC             2u
#define MSA_CNT_LONG              3u
#define MSA_CNT_SOF_ERR           4u
#define MSA_CNT_ORDER             5u
#define MSA_CNT_GAP               6u
#define MSA_CNT_OVERFLOW          7u
#define MSA_CNT_STG_SEC           8u
#define MSA_CNT_STG_DED           9u
#define MSA_CNT_LBUF_SEC          10u
#define MSA_CNT_LBUF_DED          11u
#define MSA_CNT_AXI_RD            12u
#define MSA_CNT_AXI_WR            13u
#define MSA_CNT_CFG               14u
#define MSA_CNT_REF_FMT           15u
#define MSA_NUM_COUNTERS          16u
#define MSA_COUNTER_MASK          0x0000FFFFu
#define MSA_COUNTER_RESET         0x00000000u

#endif
