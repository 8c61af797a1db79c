/* Mashhad-BTR register map, as specified in doc/interface.rst */
#ifndef MBT_REGS_H
#define MBT_REGS_H

/* Byte offsets */
#define MBT_ID                   0x000u
#define MBT_VERSION              0x004u
#define MBT_CONTROL              0x008u
#define MBT_COMMIT               0x00Cu
#define MBT_STATUS               0x010u
#define MBT_FLAGS                0x014u
#define MBT_AGC_STATUS           0x018u
#define MBT_TRK_STATUS           0x01Cu
#define MBT_NCO_FREQ_LO          0x020u
#define MBT_NCO_FREQ_HI          0x024u
#define MBT_NCO_RATE             0x028u
#define MBT_ACQ_FREQ_LO          0x030u
#define MBT_ACQ_FREQ_HI          0x034u
#define MBT_ACQ_PEAK             0x038u
#define MBT_ACQ_METRIC           0x03Cu
#define MBT_SHADOW_CHECK         0x040u
#define MBT_ACQ_OFFSET           0x044u

#define MBT_FE_CIC               0x100u
#define MBT_FE_CIC_GAIN          0x104u
#define MBT_FE_PHASE             0x108u
#define MBT_FE_FMIN_LO           0x110u
#define MBT_FE_FMIN_HI           0x114u
#define MBT_FE_FMAX_LO           0x118u
#define MBT_FE_FMAX_HI           0x11Cu
#define MBT_DEC_CFG              0x120u
#define MBT_TRK_SUM              0x140u
#define MBT_TRK_FLL_C1           0x144u
#define MBT_TRK_FLL_C2           0x148u
#define MBT_TRK_PLL_C1           0x14Cu
#define MBT_TRK_PLL_C2           0x150u
#define MBT_TRK_PLL_C3           0x154u
#define MBT_TRK_HANDOVER         0x158u
#define MBT_TRK_FLL_CONV         0x15Cu
#define MBT_TRK_LOCK             0x160u
#define MBT_AGC_TARGET           0x180u
#define MBT_AGC_GAIN_CFG         0x184u
#define MBT_ACQ_BIN_FREQ         0x1A0u
#define MBT_ACQ_STEP             0x1A4u
#define MBT_ACQ_SPAN             0x1A8u
#define MBT_ACQ_RATE             0x1ACu
#define MBT_ACQ_BAND             0x1B0u
#define MBT_ACQ_SETTLE           0x1B4u
#define MBT_ACQ_THRESH           0x1B8u
#define MBT_SEQ_NOMINAL_LO       0x1E0u
#define MBT_SEQ_NOMINAL_HI       0x1E4u
#define MBT_SEQ_NOMINAL_RATE     0x1E8u
#define MBT_SEQ_TIMEOUT          0x1ECu
#define MBT_SEQ_PLL              0x1F0u
#define MBT_SEQ_RECOVERY         0x1F4u
#define MBT_DEC_COEF(k)          (0x200u + 4u * (unsigned)(k))
#define MBT_DEC_COEF_COUNT       63u

/* Field access */
#define MBT_FIELD(value, name)   (((value) & name##_MASK) >> name##_SHIFT)
#define MBT_PUT(name, field)     (((unsigned)(field) << name##_SHIFT) & name##_MASK)

/* Constant values */
#define MBT_ID_VALUE             0x4D425452u
#define MBT_VERSION_VALUE        0x00010000u

/* CONTROL */
#define MBT_CONTROL_ENABLE_SHIFT         0u
#define MBT_CONTROL_ENABLE_MASK          0x00000001u

/* COMMIT */
#define MBT_COMMIT_GO_SHIFT              0u
#define MBT_COMMIT_GO_MASK               0x00000001u
#define MBT_COMMIT_RESTART_SHIFT         1u
#define MBT_COMMIT_RESTART_MASK          0x00000002u

/* STATUS */
#define MBT_STATUS_STATE_SHIFT           0u
#define MBT_STATUS_STATE_MASK            0x00000007u
#define MBT_STATUS_OWNER_SHIFT           4u
#define MBT_STATUS_OWNER_MASK            0x00000030u
#define MBT_STATUS_FLL_CONVERGED_SHIFT   8u
#define MBT_STATUS_FLL_CONVERGED_MASK    0x00000100u
#define MBT_STATUS_HANDOVER_DONE_SHIFT   9u
#define MBT_STATUS_HANDOVER_DONE_MASK    0x00000200u
#define MBT_STATUS_PLL_LOCKED_SHIFT      10u
#define MBT_STATUS_PLL_LOCKED_MASK       0x00000400u
#define MBT_STATUS_AGC_FROZEN_SHIFT      11u
#define MBT_STATUS_AGC_FROZEN_MASK       0x00000800u
#define MBT_STATUS_ACQ_BUSY_SHIFT        12u
#define MBT_STATUS_ACQ_BUSY_MASK         0x00001000u
#define MBT_STATUS_ACQ_VERIFYING_SHIFT   13u
#define MBT_STATUS_ACQ_VERIFYING_MASK    0x00002000u
#define MBT_STATUS_LIVE_PENDING_SHIFT    16u
#define MBT_STATUS_LIVE_PENDING_MASK     0x00010000u
#define MBT_STATUS_RECOVERY_COUNT_SHIFT  24u
#define MBT_STATUS_RECOVERY_COUNT_MASK   0xFF000000u

#define MBT_STATE_IDLE                   0u
#define MBT_STATE_SEARCH                 1u
#define MBT_STATE_VERIFY                 2u
#define MBT_STATE_FLL                    3u
#define MBT_STATE_PLL                    4u
#define MBT_STATE_HOLDOVER               5u
#define MBT_STATE_REACQUIRE              6u

#define MBT_OWNER_HOST                   0u
#define MBT_OWNER_ACQ                    1u
#define MBT_OWNER_TRACK                  2u
#define MBT_OWNER_HOLDOVER               3u

/* FLAGS, write one to clear */
#define MBT_FLAGS_SAT_MIXER              0x00000001u
#define MBT_FLAGS_SAT_CIC_COMB           0x00000002u
#define MBT_FLAGS_SAT_CIC_GAIN           0x00000004u
#define MBT_FLAGS_SAT_COMP_FIR           0x00000008u
#define MBT_FLAGS_SAT_HALFBAND1          0x00000010u
#define MBT_FLAGS_SAT_HALFBAND           0x00000020u
#define MBT_FLAGS_SAT_PROG_FIR           0x00000040u
#define MBT_FLAGS_SAT_AGC                0x00000080u
#define MBT_FLAGS_VALID_GAP              0x00000100u
#define MBT_FLAGS_CLAMP_HIT              0x00000200u
#define MBT_FLAGS_COMMIT_REFUSED         0x00000400u
#define MBT_FLAGS_INTEGRATOR_SAT         0x00000800u
#define MBT_FLAGS_PPS                    0x00001000u
#define MBT_FLAGS_AGC_GAIN_LIMIT         0x00002000u
#define MBT_FLAGS_ALL                    0x00003FFFu

/* AGC_STATUS */
#define MBT_AGC_STATUS_GAIN_LOG2_SHIFT   0u
#define MBT_AGC_STATUS_GAIN_LOG2_MASK    0x0000FFFFu

/* TRK_STATUS */
#define MBT_TRK_STATUS_LOCK_METRIC_SHIFT 0u
#define MBT_TRK_STATUS_LOCK_METRIC_MASK  0x0000FFFFu
#define MBT_TRK_STATUS_PHASE_ERROR_SHIFT 16u
#define MBT_TRK_STATUS_PHASE_ERROR_MASK  0xFFFF0000u

/* ACQ_PEAK */
#define MBT_ACQ_PEAK_PEAK_BIN_SHIFT      0u
#define MBT_ACQ_PEAK_PEAK_BIN_MASK       0x000003FFu
#define MBT_ACQ_PEAK_EVENT_SHIFT         12u
#define MBT_ACQ_PEAK_EVENT_MASK          0x00007000u
#define MBT_ACQ_PEAK_FRAC_BIN_SHIFT      16u
#define MBT_ACQ_PEAK_FRAC_BIN_MASK       0xFFFF0000u

#define MBT_ACQ_EVENT_CANDIDATE          1u
#define MBT_ACQ_EVENT_VERIFIED           2u
#define MBT_ACQ_EVENT_REJECTED           3u
#define MBT_ACQ_EVENT_SWEEP_END          4u
#define MBT_ACQ_EVENT_SIDE_CANDIDATE     5u
#define MBT_ACQ_EVENT_LINE_HELD          6u
#define MBT_ACQ_EVENT_SIDE_REJECTED      7u

/* ACQ_METRIC */
#define MBT_ACQ_METRIC_PEAK_LOG2_SHIFT   0u
#define MBT_ACQ_METRIC_PEAK_LOG2_MASK    0x0000FFFFu
#define MBT_ACQ_METRIC_SWEEP_COUNT_SHIFT 16u
#define MBT_ACQ_METRIC_SWEEP_COUNT_MASK  0xFFFF0000u

/* SHADOW_CHECK, a set bit is a failed check */
#define MBT_CHECK_RATIO                  0x00000001u
#define MBT_CHECK_DECIM                  0x00000002u
#define MBT_CHECK_HB                     0x00000004u
#define MBT_CHECK_LOOP_RATE              0x00000008u
#define MBT_CHECK_BAND                   0x00000010u
#define MBT_CHECK_LIMITS                 0x00000020u

/* FE_CIC */
#define MBT_FE_CIC_RATIO_SHIFT           0u
#define MBT_FE_CIC_RATIO_MASK            0x000003FFu
#define MBT_FE_CIC_SHIFT_SHIFT           16u
#define MBT_FE_CIC_SHIFT_MASK            0x003F0000u

/* FE_CIC_GAIN */
#define MBT_FE_CIC_GAIN_GAIN_SHIFT       0u
#define MBT_FE_CIC_GAIN_GAIN_MASK        0x0003FFFFu

/* FE_PHASE */
#define MBT_FE_PHASE_WORD_SHIFT          0u
#define MBT_FE_PHASE_WORD_MASK           0x00FFFFFFu

/* DEC_CFG */
#define MBT_DEC_CFG_HB_COUNT_SHIFT       0u
#define MBT_DEC_CFG_HB_COUNT_MASK        0x00000007u
#define MBT_DEC_CFG_FIR_DECIM_SHIFT      8u
#define MBT_DEC_CFG_FIR_DECIM_MASK       0x00000F00u

/* DEC_COEF */
#define MBT_DEC_COEF_VALUE_SHIFT         0u
#define MBT_DEC_COEF_VALUE_MASK          0x0003FFFFu

/* TRK_SUM */
#define MBT_TRK_SUM_FLL_SUM_LOG2_SHIFT   0u
#define MBT_TRK_SUM_FLL_SUM_LOG2_MASK    0x0000000Fu
#define MBT_TRK_SUM_PLL_SUM_LOG2_SHIFT   8u
#define MBT_TRK_SUM_PLL_SUM_LOG2_MASK    0x00000F00u
#define MBT_TRK_SUM_PLL_THIRD_ORDER_SHIFT 16u
#define MBT_TRK_SUM_PLL_THIRD_ORDER_MASK 0x00010000u
#define MBT_TRK_SUM_LOCK_AVG_SHIFT_SHIFT 20u
#define MBT_TRK_SUM_LOCK_AVG_SHIFT_MASK  0x00F00000u
#define MBT_TRK_SUM_FLL_AVG_SHIFT_SHIFT  24u
#define MBT_TRK_SUM_FLL_AVG_SHIFT_MASK   0x0F000000u

/* TRK_HANDOVER */
#define MBT_TRK_HANDOVER_UPDATES_SHIFT   0u
#define MBT_TRK_HANDOVER_UPDATES_MASK    0x0000FFFFu

/* TRK_FLL_CONV */
#define MBT_TRK_FLL_CONV_THRESH_SHIFT    0u
#define MBT_TRK_FLL_CONV_THRESH_MASK     0x0000FFFFu
#define MBT_TRK_FLL_CONV_DWELL_SHIFT     16u
#define MBT_TRK_FLL_CONV_DWELL_MASK      0xFFFF0000u

/* TRK_LOCK */
#define MBT_TRK_LOCK_THRESH_SHIFT        0u
#define MBT_TRK_LOCK_THRESH_MASK         0x0000FFFFu
#define MBT_TRK_LOCK_UNLOCK_THRESH_SHIFT 16u
#define MBT_TRK_LOCK_UNLOCK_THRESH_MASK  0xFFFF0000u

/* AGC_TARGET */
#define MBT_AGC_TARGET_TARGET_SHIFT      0u
#define MBT_AGC_TARGET_TARGET_MASK       0x0000FFFFu
#define MBT_AGC_TARGET_LOOP_SHIFT_SHIFT  16u
#define MBT_AGC_TARGET_LOOP_SHIFT_MASK   0x000F0000u

/* AGC_GAIN_CFG */
#define MBT_AGC_GAIN_CFG_INIT_SHIFT      0u
#define MBT_AGC_GAIN_CFG_INIT_MASK       0x0000FFFFu
#define MBT_AGC_GAIN_CFG_MAX_SHIFT       16u
#define MBT_AGC_GAIN_CFG_MAX_MASK        0xFFFF0000u

/* ACQ_STEP */
#define MBT_ACQ_STEP_BINS_SHIFT          0u
#define MBT_ACQ_STEP_BINS_MASK           0x000003FFu
#define MBT_ACQ_STEP_EXCL_BINS_SHIFT     16u
#define MBT_ACQ_STEP_EXCL_BINS_MASK      0x00FF0000u
#define MBT_ACQ_STEP_EXCL_SWEEPS_SHIFT   24u
#define MBT_ACQ_STEP_EXCL_SWEEPS_MASK    0xFF000000u

/* ACQ_SPAN */
#define MBT_ACQ_SPAN_SPAN_STEPS_SHIFT    0u
#define MBT_ACQ_SPAN_SPAN_STEPS_MASK     0x000000FFu
#define MBT_ACQ_SPAN_NARROW_STEPS_SHIFT  8u
#define MBT_ACQ_SPAN_NARROW_STEPS_MASK   0x0000FF00u
#define MBT_ACQ_SPAN_N_SPECTRA_M1_SHIFT  16u
#define MBT_ACQ_SPAN_N_SPECTRA_M1_MASK   0x00FF0000u
#define MBT_ACQ_SPAN_N_VERIFY_M1_SHIFT   24u
#define MBT_ACQ_SPAN_N_VERIFY_M1_MASK    0xFF000000u

/* ACQ_BAND */
#define MBT_ACQ_BAND_INBAND_LO_SHIFT     0u
#define MBT_ACQ_BAND_INBAND_LO_MASK      0x000003FFu
#define MBT_ACQ_BAND_INBAND_HI_SHIFT     16u
#define MBT_ACQ_BAND_INBAND_HI_MASK      0x03FF0000u
#define MBT_ACQ_BAND_WINDOW_HALF_SHIFT   28u
#define MBT_ACQ_BAND_WINDOW_HALF_MASK    0x30000000u

/* ACQ_SETTLE */
#define MBT_ACQ_SETTLE_SETTLE_SHIFT      0u
#define MBT_ACQ_SETTLE_SETTLE_MASK       0x0000FFFFu
#define MBT_ACQ_SETTLE_VERIFY_WINDOW_SHIFT 16u
#define MBT_ACQ_SETTLE_VERIFY_WINDOW_MASK 0x00FF0000u
#define MBT_ACQ_SETTLE_SIDEBAND_STEPS_SHIFT 24u
#define MBT_ACQ_SETTLE_SIDEBAND_STEPS_MASK 0xFF000000u

/* ACQ_THRESH */
#define MBT_ACQ_THRESH_CAND_SHIFT        0u
#define MBT_ACQ_THRESH_CAND_MASK         0x0000FFFFu
#define MBT_ACQ_THRESH_VERIFY_SHIFT      16u
#define MBT_ACQ_THRESH_VERIFY_MASK       0xFFFF0000u

/* SEQ_TIMEOUT */
#define MBT_SEQ_TIMEOUT_VERIFY_SHIFT     0u
#define MBT_SEQ_TIMEOUT_VERIFY_MASK      0x0000FFFFu
#define MBT_SEQ_TIMEOUT_FLL_SHIFT        16u
#define MBT_SEQ_TIMEOUT_FLL_MASK         0xFFFF0000u

/* SEQ_PLL */
#define MBT_SEQ_PLL_TIMEOUT_SHIFT        0u
#define MBT_SEQ_PLL_TIMEOUT_MASK         0x0000FFFFu
#define MBT_SEQ_PLL_LOCK_DWELL_SHIFT     16u
#define MBT_SEQ_PLL_LOCK_DWELL_MASK      0xFFFF0000u

/* SEQ_RECOVERY */
#define MBT_SEQ_RECOVERY_BUDGET_SHIFT    0u
#define MBT_SEQ_RECOVERY_BUDGET_MASK     0x000000FFu

#endif
