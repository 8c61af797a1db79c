/* Mashhad-BTR telemetry demodulator register map, as specified in doc/interface.rst */
#ifndef MBT_TLM_REGS_H
#define MBT_TLM_REGS_H

/* Byte offsets */
#define MBT_TLM_ID                               0x000u
#define MBT_TLM_VERSION                          0x004u
#define MBT_TLM_CONTROL                          0x008u
#define MBT_TLM_COMMIT                           0x00Cu
#define MBT_TLM_STATUS                           0x010u
#define MBT_TLM_FLAGS                            0x014u
#define MBT_TLM_AGC_STATUS                       0x018u
#define MBT_TLM_LOCK_STATUS                      0x01Cu
#define MBT_TLM_NCO_FREQ_LO                      0x020u
#define MBT_TLM_NCO_FREQ_HI                      0x024u
#define MBT_TLM_NCO_RATE                         0x028u
#define MBT_TLM_RATE_OFFSET                      0x02Cu
#define MBT_TLM_BE_STATUS                        0x030u
#define MBT_TLM_FIFO_LEVEL                       0x034u
#define MBT_TLM_TIME_SECONDS                     0x038u
#define MBT_TLM_TIME_TICKS                       0x03Cu
#define MBT_TLM_SHADOW_CHECK                     0x040u

#define MBT_TLM_PPS_PERIOD                       0x060u
#define MBT_TLM_PPS_WINDOW                       0x064u
#define MBT_TLM_PPS_REARM                        0x068u
#define MBT_TLM_SECONDS                          0x06Cu
#define MBT_TLM_STATUS_REQUEST                   0x074u

#define MBT_TLM_FE_CIC                           0x100u
#define MBT_TLM_FE_CIC_GAIN                      0x104u
#define MBT_TLM_FE_CHAIN                         0x108u
#define MBT_TLM_FE_PHASE                         0x10Cu
#define MBT_TLM_FE_FMIN_LO                       0x110u
#define MBT_TLM_FE_FMIN_HI                       0x114u
#define MBT_TLM_FE_FMAX_LO                       0x118u
#define MBT_TLM_FE_FMAX_HI                       0x11Cu
#define MBT_TLM_AGC_TARGET                       0x140u
#define MBT_TLM_AGC_GAIN_CFG                     0x144u
#define MBT_TLM_TIM_STEP                         0x150u
#define MBT_TLM_TIM_STEP_RECIP                   0x154u
#define MBT_TLM_TIM_KP                           0x158u
#define MBT_TLM_TIM_KI                           0x15Cu
#define MBT_TLM_TIM_INT_LIMIT                    0x160u
#define MBT_TLM_TIM_INT_FLAG                     0x164u
#define MBT_TLM_TIM_PROP_LIMIT                   0x168u
#define MBT_TLM_CAR_MOD                          0x170u
#define MBT_TLM_CAR_FLL_C1                       0x174u
#define MBT_TLM_CAR_FLL_C2                       0x178u
#define MBT_TLM_CAR_COSTAS_C1                    0x17Cu
#define MBT_TLM_CAR_COSTAS_C2                    0x180u
#define MBT_TLM_CAR_COSTAS_C3                    0x184u
#define MBT_TLM_CAR_LOOP                         0x188u
#define MBT_TLM_CAR_CONV                         0x18Cu
#define MBT_TLM_CAR_ALARM                        0x190u
#define MBT_TLM_CAR_SYMBOL_CLOCKS                0x194u
#define MBT_TLM_CAR_BE_CLOCKS                    0x198u
#define MBT_TLM_CAR_BE_BLOCK                     0x19Cu
#define MBT_TLM_LOCK_THRESH                      0x1A0u
#define MBT_TLM_LOCK_DWELL                       0x1A4u
#define MBT_TLM_LOCK_AVG                         0x1A8u
#define MBT_TLM_SEQ_NOMINAL_LO                   0x1C0u
#define MBT_TLM_SEQ_NOMINAL_HI                   0x1C4u
#define MBT_TLM_SEQ_NOMINAL_RATE                 0x1C8u
#define MBT_TLM_SEQ_SWEEP_STEP                   0x1CCu
#define MBT_TLM_SEQ_SWEEP                        0x1D0u
#define MBT_TLM_SEQ_PULL_IN                      0x1D4u
#define MBT_TLM_SEQ_TIMEOUT                      0x1D8u
#define MBT_TLM_OUT_PACKET                       0x1E0u
#define MBT_TLM_OUT_STATUS_INTERVAL              0x1E4u

#define MBT_TLM_MF_COEF(k)                       (0x200u + 4u * (unsigned)(k))
#define MBT_TLM_BE_RE(k)                         (0x300u + 4u * (unsigned)(k))
#define MBT_TLM_BE_IM(k)                         (0x400u + 4u * (unsigned)(k))
#define MBT_TLM_TAP_COUNT                        33u

/* Field access */
#define MBT_TLM_FIELD(value, name)               (((value) & name##_MASK) >> name##_SHIFT)
#define MBT_TLM_PUT(name, field)                 (((unsigned)(field) << name##_SHIFT) & name##_MASK)

/* Constant values */
#define MBT_TLM_ID_VALUE                         0x4D425454u
#define MBT_TLM_VERSION_VALUE                    0x00010000u

/* CONTROL */
#define MBT_TLM_CONTROL_ENABLE_SHIFT             0u
#define MBT_TLM_CONTROL_ENABLE_MASK              0x00000001u

/* COMMIT */
#define MBT_TLM_COMMIT_GO_SHIFT                  0u
#define MBT_TLM_COMMIT_GO_MASK                   0x00000001u
#define MBT_TLM_COMMIT_RESTART_SHIFT             1u
#define MBT_TLM_COMMIT_RESTART_MASK              0x00000002u

/* STATUS */
#define MBT_TLM_STATUS_STATE_SHIFT               0u
#define MBT_TLM_STATUS_STATE_MASK                0x00000007u
#define MBT_TLM_STATUS_OWNER_SHIFT               4u
#define MBT_TLM_STATUS_OWNER_MASK                0x00000030u
#define MBT_TLM_STATUS_FLL_CONVERGED_SHIFT       8u
#define MBT_TLM_STATUS_FLL_CONVERGED_MASK        0x00000100u
#define MBT_TLM_STATUS_HANDOVER_DONE_SHIFT       9u
#define MBT_TLM_STATUS_HANDOVER_DONE_MASK        0x00000200u
#define MBT_TLM_STATUS_SETTLED_SHIFT             10u
#define MBT_TLM_STATUS_SETTLED_MASK              0x00000400u
#define MBT_TLM_STATUS_LOCKED_SHIFT              11u
#define MBT_TLM_STATUS_LOCKED_MASK               0x00000800u
#define MBT_TLM_STATUS_BE_ALARM_SHIFT            12u
#define MBT_TLM_STATUS_BE_ALARM_MASK             0x00001000u
#define MBT_TLM_STATUS_TIMING_FLAG_SHIFT         13u
#define MBT_TLM_STATUS_TIMING_FLAG_MASK          0x00002000u
#define MBT_TLM_STATUS_LIVE_PENDING_SHIFT        14u
#define MBT_TLM_STATUS_LIVE_PENDING_MASK         0x00004000u
#define MBT_TLM_STATUS_RESTART_PENDING_SHIFT     15u
#define MBT_TLM_STATUS_RESTART_PENDING_MASK      0x00008000u
#define MBT_TLM_STATUS_CAUSE_SHIFT               16u
#define MBT_TLM_STATUS_CAUSE_MASK                0x000F0000u
#define MBT_TLM_STATUS_SWEEP_INDEX_SHIFT         23u
#define MBT_TLM_STATUS_SWEEP_INDEX_MASK          0xFF800000u

#define MBT_TLM_STATE_IDLE                       0u
#define MBT_TLM_STATE_PULL_IN                    1u
#define MBT_TLM_STATE_SWEEP                      2u
#define MBT_TLM_STATE_LOCK                       3u
#define MBT_TLM_STATE_TRACK                      4u
#define MBT_TLM_STATE_HOLD                       5u

#define MBT_TLM_OWNER_HOST                       0u
#define MBT_TLM_OWNER_SWEEP                      1u
#define MBT_TLM_OWNER_LOOP                       2u
#define MBT_TLM_OWNER_NONE                       3u

#define MBT_TLM_CAUSE_NONE                       0u
#define MBT_TLM_CAUSE_ENABLE                     1u
#define MBT_TLM_CAUSE_DISABLE                    2u
#define MBT_TLM_CAUSE_RESTART                    3u
#define MBT_TLM_CAUSE_CONVERGED                  4u
#define MBT_TLM_CAUSE_FLL_TIMEOUT                5u
#define MBT_TLM_CAUSE_STEP_DONE                  6u
#define MBT_TLM_CAUSE_LOCKED                     7u
#define MBT_TLM_CAUSE_LOCK_TIMEOUT               8u
#define MBT_TLM_CAUSE_LOCK_LOST                  9u
#define MBT_TLM_CAUSE_BAND_EDGE                  10u
#define MBT_TLM_CAUSE_HOLD_TIMEOUT               11u

/* AGC_STATUS */
#define MBT_TLM_AGC_STATUS_GAIN_SHIFT            0u
#define MBT_TLM_AGC_STATUS_GAIN_MASK             0x0000FFFFu

/* LOCK_STATUS */
#define MBT_TLM_LOCK_STATUS_LOCK_METRIC_SHIFT    0u
#define MBT_TLM_LOCK_STATUS_LOCK_METRIC_MASK     0x0000FFFFu
#define MBT_TLM_LOCK_STATUS_ESN0_SHIFT           16u
#define MBT_TLM_LOCK_STATUS_ESN0_MASK            0xFFFF0000u

/* BE_STATUS */
#define MBT_TLM_BE_STATUS_BE_ERROR_SHIFT         0u
#define MBT_TLM_BE_STATUS_BE_ERROR_MASK          0x0000FFFFu

/* FIFO_LEVEL */
#define MBT_TLM_FIFO_LEVEL_SYMBOL_SHIFT          0u
#define MBT_TLM_FIFO_LEVEL_SYMBOL_MASK           0x0000FFFFu
#define MBT_TLM_FIFO_LEVEL_RECORD_SHIFT          16u
#define MBT_TLM_FIFO_LEVEL_RECORD_MASK           0xFFFF0000u

/* TIME_TICKS */
#define MBT_TLM_TIME_TICKS_TICKS_SHIFT           0u
#define MBT_TLM_TIME_TICKS_TICKS_MASK            0x3FFFFFFFu
#define MBT_TLM_TIME_TICKS_FREE_RUNNING_SHIFT    30u
#define MBT_TLM_TIME_TICKS_FREE_RUNNING_MASK     0x40000000u

/* SHADOW_CHECK */
#define MBT_TLM_SHADOW_CHECK_FAIL_SHIFT          0u
#define MBT_TLM_SHADOW_CHECK_FAIL_MASK           0x0001FFFFu

/* PPS_PERIOD */
#define MBT_TLM_PPS_PERIOD_PERIOD_SHIFT          0u
#define MBT_TLM_PPS_PERIOD_PERIOD_MASK           0x3FFFFFFFu

/* PPS_WINDOW */
#define MBT_TLM_PPS_WINDOW_WINDOW_SHIFT          0u
#define MBT_TLM_PPS_WINDOW_WINDOW_MASK           0x3FFFFFFFu

/* PPS_REARM */
#define MBT_TLM_PPS_REARM_REARM_SHIFT            0u
#define MBT_TLM_PPS_REARM_REARM_MASK             0x00000001u

/* STATUS_REQUEST */
#define MBT_TLM_STATUS_REQUEST_GO_SHIFT          0u
#define MBT_TLM_STATUS_REQUEST_GO_MASK           0x00000001u

/* FE_CIC */
#define MBT_TLM_FE_CIC_CIC_RATIO_SHIFT           0u
#define MBT_TLM_FE_CIC_CIC_RATIO_MASK            0x000003FFu
#define MBT_TLM_FE_CIC_CIC_SHIFT_SHIFT           16u
#define MBT_TLM_FE_CIC_CIC_SHIFT_MASK            0x003F0000u

/* FE_CIC_GAIN */
#define MBT_TLM_FE_CIC_GAIN_CIC_GAIN_SHIFT       0u
#define MBT_TLM_FE_CIC_GAIN_CIC_GAIN_MASK        0x0003FFFFu

/* FE_CHAIN */
#define MBT_TLM_FE_CHAIN_CHANNEL_SHIFT           0u
#define MBT_TLM_FE_CHAIN_CHANNEL_MASK            0x00000003u
#define MBT_TLM_FE_CHAIN_HB_COUNT_SHIFT          8u
#define MBT_TLM_FE_CHAIN_HB_COUNT_MASK           0x00000700u

/* FE_PHASE */
#define MBT_TLM_FE_PHASE_PHASE_WORD_SHIFT        0u
#define MBT_TLM_FE_PHASE_PHASE_WORD_MASK         0x00FFFFFFu

/* AGC_TARGET */
#define MBT_TLM_AGC_TARGET_TARGET_SHIFT          0u
#define MBT_TLM_AGC_TARGET_TARGET_MASK           0x0000FFFFu
#define MBT_TLM_AGC_TARGET_BLOCK_LOG2_SHIFT      16u
#define MBT_TLM_AGC_TARGET_BLOCK_LOG2_MASK       0x000F0000u
#define MBT_TLM_AGC_TARGET_LOOP_SHIFT_SHIFT      20u
#define MBT_TLM_AGC_TARGET_LOOP_SHIFT_MASK       0x00F00000u

/* AGC_GAIN_CFG */
#define MBT_TLM_AGC_GAIN_CFG_GAIN_INIT_SHIFT     0u
#define MBT_TLM_AGC_GAIN_CFG_GAIN_INIT_MASK      0x0000FFFFu
#define MBT_TLM_AGC_GAIN_CFG_GAIN_MAX_SHIFT      16u
#define MBT_TLM_AGC_GAIN_CFG_GAIN_MAX_MASK       0xFFFF0000u

/* TIM_STEP_RECIP */
#define MBT_TLM_TIM_STEP_RECIP_STEP_RECIP_SHIFT  0u
#define MBT_TLM_TIM_STEP_RECIP_STEP_RECIP_MASK   0x00FFFFFFu

/* TIM_INT_LIMIT */
#define MBT_TLM_TIM_INT_LIMIT_INT_LIMIT_SHIFT    0u
#define MBT_TLM_TIM_INT_LIMIT_INT_LIMIT_MASK     0x00FFFFFFu

/* TIM_INT_FLAG */
#define MBT_TLM_TIM_INT_FLAG_INT_FLAG_SHIFT      0u
#define MBT_TLM_TIM_INT_FLAG_INT_FLAG_MASK       0x00FFFFFFu

/* TIM_PROP_LIMIT */
#define MBT_TLM_TIM_PROP_LIMIT_PROP_LIMIT_SHIFT  0u
#define MBT_TLM_TIM_PROP_LIMIT_PROP_LIMIT_MASK   0x00FFFFFFu

/* CAR_MOD */
#define MBT_TLM_CAR_MOD_MODULATION_SHIFT         0u
#define MBT_TLM_CAR_MOD_MODULATION_MASK          0x00000001u

#define MBT_TLM_MOD_BPSK                         0u
#define MBT_TLM_MOD_QPSK                         1u

/* CAR_LOOP */
#define MBT_TLM_CAR_LOOP_THIRD_ORDER_SHIFT       0u
#define MBT_TLM_CAR_LOOP_THIRD_ORDER_MASK        0x00000001u
#define MBT_TLM_CAR_LOOP_FLL_AVG_SHIFT_SHIFT     4u
#define MBT_TLM_CAR_LOOP_FLL_AVG_SHIFT_MASK      0x000000F0u
#define MBT_TLM_CAR_LOOP_HANDOVER_UPDATES_SHIFT  16u
#define MBT_TLM_CAR_LOOP_HANDOVER_UPDATES_MASK   0xFFFF0000u

/* CAR_CONV */
#define MBT_TLM_CAR_CONV_CONV_THRESH_SHIFT       0u
#define MBT_TLM_CAR_CONV_CONV_THRESH_MASK        0x0000FFFFu
#define MBT_TLM_CAR_CONV_CONV_DWELL_SHIFT        16u
#define MBT_TLM_CAR_CONV_CONV_DWELL_MASK         0xFFFF0000u

/* CAR_ALARM */
#define MBT_TLM_CAR_ALARM_ALARM_THRESH_SHIFT     0u
#define MBT_TLM_CAR_ALARM_ALARM_THRESH_MASK      0x0000FFFFu
#define MBT_TLM_CAR_ALARM_ALARM_DWELL_SHIFT      16u
#define MBT_TLM_CAR_ALARM_ALARM_DWELL_MASK       0xFFFF0000u

/* CAR_SYMBOL_CLOCKS */
#define MBT_TLM_CAR_SYMBOL_CLOCKS_SYMBOL_CLOCKS_SHIFT 0u
#define MBT_TLM_CAR_SYMBOL_CLOCKS_SYMBOL_CLOCKS_MASK 0x000FFFFFu

/* CAR_BE_CLOCKS */
#define MBT_TLM_CAR_BE_CLOCKS_BE_CLOCKS_SHIFT    0u
#define MBT_TLM_CAR_BE_CLOCKS_BE_CLOCKS_MASK     0x000FFFFFu

/* CAR_BE_BLOCK */
#define MBT_TLM_CAR_BE_BLOCK_BE_BLOCK_LOG2_SHIFT 0u
#define MBT_TLM_CAR_BE_BLOCK_BE_BLOCK_LOG2_MASK  0x0000000Fu

/* LOCK_THRESH */
#define MBT_TLM_LOCK_THRESH_LOCK_THRESH_SHIFT    0u
#define MBT_TLM_LOCK_THRESH_LOCK_THRESH_MASK     0x0000FFFFu
#define MBT_TLM_LOCK_THRESH_UNLOCK_THRESH_SHIFT  16u
#define MBT_TLM_LOCK_THRESH_UNLOCK_THRESH_MASK   0xFFFF0000u

/* LOCK_DWELL */
#define MBT_TLM_LOCK_DWELL_LOCK_DWELL_SHIFT      0u
#define MBT_TLM_LOCK_DWELL_LOCK_DWELL_MASK       0x0000FFFFu
#define MBT_TLM_LOCK_DWELL_UNLOCK_DWELL_SHIFT    16u
#define MBT_TLM_LOCK_DWELL_UNLOCK_DWELL_MASK     0xFFFF0000u

/* LOCK_AVG */
#define MBT_TLM_LOCK_AVG_AVG_SHIFT_SHIFT         0u
#define MBT_TLM_LOCK_AVG_AVG_SHIFT_MASK          0x0000000Fu
#define MBT_TLM_LOCK_AVG_ESN0_BLOCK_LOG2_SHIFT   4u
#define MBT_TLM_LOCK_AVG_ESN0_BLOCK_LOG2_MASK    0x000000F0u

/* SEQ_SWEEP */
#define MBT_TLM_SEQ_SWEEP_SWEEP_STEPS_SHIFT      0u
#define MBT_TLM_SEQ_SWEEP_SWEEP_STEPS_MASK       0x000000FFu

/* SEQ_PULL_IN */
#define MBT_TLM_SEQ_PULL_IN_FLL_TIMEOUT_SHIFT    0u
#define MBT_TLM_SEQ_PULL_IN_FLL_TIMEOUT_MASK     0x0000FFFFu
#define MBT_TLM_SEQ_PULL_IN_TIMING_SETTLE_SHIFT  16u
#define MBT_TLM_SEQ_PULL_IN_TIMING_SETTLE_MASK   0xFFFF0000u

/* SEQ_TIMEOUT */
#define MBT_TLM_SEQ_TIMEOUT_LOCK_TIMEOUT_SHIFT   0u
#define MBT_TLM_SEQ_TIMEOUT_LOCK_TIMEOUT_MASK    0x0000FFFFu
#define MBT_TLM_SEQ_TIMEOUT_HOLD_TIMEOUT_SHIFT   16u
#define MBT_TLM_SEQ_TIMEOUT_HOLD_TIMEOUT_MASK    0xFFFF0000u

/* OUT_PACKET */
#define MBT_TLM_OUT_PACKET_PACKET_SYMBOLS_SHIFT  0u
#define MBT_TLM_OUT_PACKET_PACKET_SYMBOLS_MASK   0x000007FFu
#define MBT_TLM_OUT_PACKET_SOFT_SHIFT_SHIFT      16u
#define MBT_TLM_OUT_PACKET_SOFT_SHIFT_MASK       0x000F0000u
#define MBT_TLM_OUT_PACKET_SYMBOL_ENABLE_SHIFT   24u
#define MBT_TLM_OUT_PACKET_SYMBOL_ENABLE_MASK    0x01000000u
#define MBT_TLM_OUT_PACKET_STATUS_ENABLE_SHIFT   25u
#define MBT_TLM_OUT_PACKET_STATUS_ENABLE_MASK    0x02000000u
#define MBT_TLM_OUT_PACKET_EVENT_ENABLE_SHIFT    26u
#define MBT_TLM_OUT_PACKET_EVENT_ENABLE_MASK     0x04000000u

/* FLAGS, write one to clear */
#define MBT_TLM_FLAGS_SAT_MIXER                  0x00000001u
#define MBT_TLM_FLAGS_SAT_CIC_COMB               0x00000002u
#define MBT_TLM_FLAGS_SAT_CIC_GAIN               0x00000004u
#define MBT_TLM_FLAGS_SAT_COMP_FIR               0x00000008u
#define MBT_TLM_FLAGS_SAT_HALFBAND1              0x00000010u
#define MBT_TLM_FLAGS_SAT_HALFBAND               0x00000020u
#define MBT_TLM_FLAGS_SAT_DEMOD                  0x00000040u
#define MBT_TLM_FLAGS_SAT_SOFT                   0x00000080u
#define MBT_TLM_FLAGS_VALID_GAP                  0x00000100u
#define MBT_TLM_FLAGS_CLAMP_HIT                  0x00000200u
#define MBT_TLM_FLAGS_COMMIT_REFUSED             0x00000400u
#define MBT_TLM_FLAGS_TIMING_FLAG                0x00000800u
#define MBT_TLM_FLAGS_TIMING_SAT                 0x00001000u
#define MBT_TLM_FLAGS_LOOP_SAT                   0x00002000u
#define MBT_TLM_FLAGS_AGC_GAIN_LIMIT             0x00004000u
#define MBT_TLM_FLAGS_BE_ALARM                   0x00008000u
#define MBT_TLM_FLAGS_SYMBOL_SLIP                0x00010000u
#define MBT_TLM_FLAGS_LOCK_LOST                  0x00020000u
#define MBT_TLM_FLAGS_PPS                        0x00040000u
#define MBT_TLM_FLAGS_PPS_REJECT                 0x00080000u
#define MBT_TLM_FLAGS_PPS_MISSING                0x00100000u
#define MBT_TLM_FLAGS_SYMBOL_DROP                0x00200000u
#define MBT_TLM_FLAGS_RECORD_DROP                0x00400000u
#define MBT_TLM_FLAGS_ALL                        0x007FFFFFu

/* SHADOW_CHECK bits */
#define MBT_TLM_CHECK_RATIO                      0x00000001u
#define MBT_TLM_CHECK_HB                         0x00000002u
#define MBT_TLM_CHECK_MF_RATE                    0x00000004u
#define MBT_TLM_CHECK_CIC_SHIFT                  0x00000008u
#define MBT_TLM_CHECK_STEP                       0x00000010u
#define MBT_TLM_CHECK_STEP_RECIP                 0x00000020u
#define MBT_TLM_CHECK_CLOCKS                     0x00000040u
#define MBT_TLM_CHECK_LIMITS                     0x00000080u
#define MBT_TLM_CHECK_PACKET                     0x00000100u
#define MBT_TLM_CHECK_TIMING_LOOP                0x00000200u
#define MBT_TLM_CHECK_FLL_LOOP                   0x00000400u
#define MBT_TLM_CHECK_COSTAS_LOOP                0x00000800u
#define MBT_TLM_CHECK_TIMING_ORDER               0x00001000u
#define MBT_TLM_CHECK_LOCK_ORDER                 0x00002000u
#define MBT_TLM_CHECK_AGC_ORDER                  0x00004000u
#define MBT_TLM_CHECK_ALARM_ORDER                0x00008000u
#define MBT_TLM_CHECK_SWEEP                      0x00010000u
#define MBT_TLM_CHECK_ALL                        0x0001FFFFu

#endif /* MBT_TLM_REGS_H */
