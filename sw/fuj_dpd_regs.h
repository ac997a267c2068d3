#ifndef FUJ_DPD_REGS_H
#define FUJ_DPD_REGS_H

/* WINDOWS */
#define FUJ_WINDOW_SIZE 0x1000u
#define FUJ_GLOBAL_BASE 0x0000u
#define FUJ_CHAIN_BASE(c) (FUJ_WINDOW_SIZE * ((unsigned)(c) + 1u))
#define FUJ_CHAIN_REG(c, off) (FUJ_CHAIN_BASE(c) + (off))

/* SUB-BANDS, PAIRS AND SIZES */
#define FUJ_SB_L3 0u
#define FUJ_SB_U3 1u
#define FUJ_SB_L5 2u
#define FUJ_SB_U5 3u
#define FUJ_NUM_SB 4u
#define FUJ_PAIR_3 0u
#define FUJ_PAIR_5 1u
#define FUJ_NUM_PAIR 2u
#define FUJ_MAX_CHAINS 8u
#define FUJ_NUM_COEF 12u
#define FUJ_COEF_EXP_WORD 12u
#define FUJ_NUM_BANK 2u
#define FUJ_NUM_XTAP 16u
#define FUJ_NUM_ITAP 16u
#define FUJ_NUM_RTAP 48u
#define FUJ_NUM_CFR_STAGE 2u
#define FUJ_NUM_CFR_PULSE 29u

/* GLOBAL WINDOW */
#define FUJ_ID 0x000u
#define FUJ_BUILD 0x004u
#define FUJ_MODE 0x008u
#define FUJ_FRAME_LEN 0x00cu
#define FUJ_SLOT_LEN 0x010u
#define FUJ_FRAME_COMMIT 0x014u
#define FUJ_SCHED_STATUS 0x018u
#define FUJ_QUAR_STATUS 0x01cu
#define FUJ_IRQ_SUMMARY 0x020u
#define FUJ_FRAME_TABLE(i) (0x100u + 4u * (unsigned)(i))

/* CHAIN WINDOW */
#define FUJ_CTRL 0x000u
#define FUJ_COMMIT 0x004u
#define FUJ_STATUS 0x008u
#define FUJ_SWAP 0x00cu
#define FUJ_IRQ_STATUS 0x010u
#define FUJ_IRQ_ENABLE 0x014u
#define FUJ_QUAR_RELEASE 0x018u
#define FUJ_IDLE_CNT 0x020u
#define FUJ_STALL_CNT 0x024u
#define FUJ_SAT_CNT 0x028u
#define FUJ_LAST_OUTCOME 0x02cu
#define FUJ_FAIL_CNT 0x030u
#define FUJ_FWD_CTRL 0x040u
#define FUJ_NCO3_FREQ 0x044u
#define FUJ_NCO5_FREQ 0x048u
#define FUJ_ORX_SETTLE 0x04cu
#define FUJ_NOM_DELAY 0x050u
#define FUJ_LAMBDA 0x054u
#define FUJ_MU 0x058u
#define FUJ_NORM_BOUND 0x05cu
#define FUJ_RB_MARGIN 0x060u
#define FUJ_ALIGN_Q 0x064u
#define FUJ_CLIP_LIMIT 0x068u
#define FUJ_FAIL_LIMIT 0x06cu
#define FUJ_MIN_ENERGY 0x070u
#define FUJ_CLIP_LEVEL 0x074u
#define FUJ_ORX_TUNE(s) (0x080u + 4u * (unsigned)(s))
#define FUJ_NORM_GAIN(s) (0x090u + 4u * (unsigned)(s))
#define FUJ_RES_POWER_LO(s) (0x0a0u + 8u * (unsigned)(s))
#define FUJ_RES_POWER_HI(s) (0x0a4u + 8u * (unsigned)(s))
#define FUJ_UPDATE_CNT(s) (0x0c0u + 4u * (unsigned)(s))
#define FUJ_REF_ENERGY_LO(s) (0x0d0u + 8u * (unsigned)(s))
#define FUJ_REF_ENERGY_HI(s) (0x0d4u + 8u * (unsigned)(s))
#define FUJ_DELAY(s) (0x0f0u + 4u * (unsigned)(s))
#define FUJ_XTAP(s, i) (0x100u + 64u * (unsigned)(s) + 4u * (unsigned)(i))
#define FUJ_ITAP(s, i) (0x200u + 64u * (unsigned)(s) + 4u * (unsigned)(i))
#define FUJ_RTAP(p, i) (0x600u + 192u * (unsigned)(p) + 4u * (unsigned)(i))
#define FUJ_COEF(s, k, i) \
  (0x400u + 128u * (unsigned)(s) + 64u * (unsigned)(k) + 4u * (unsigned)(i))
#define FUJ_COEF_EXP(s, k) (0x430u + 128u * (unsigned)(s) + 64u * (unsigned)(k))
#define FUJ_CFR_CTRL 0x800u
#define FUJ_CFR_THRESH(t) (0x804u + 4u * (unsigned)(t))
#define FUJ_CFR_PULSE(t, i) (0x900u + 256u * (unsigned)(t) + 4u * (unsigned)(i))

/* FIELDS */
#define FUJ_BUILD_N_CHAIN_SHIFT 0u
#define FUJ_BUILD_N_CHAIN_MASK 0x0000000fu
#define FUJ_BUILD_FRAME_SLOTS_SHIFT 4u
#define FUJ_BUILD_FRAME_SLOTS_MASK 0x000003f0u
#define FUJ_BUILD_CFR_EN 0x00010000u
#define FUJ_BUILD_FIFTH_EN 0x00020000u
#define FUJ_BUILD_FARROW_EN 0x00040000u

#define FUJ_MODE_WORK_CONSERVING 0x1u
#define FUJ_FRAME_LEN_MASK 0x3fu
#define FUJ_SLOT_LEN_MASK 0xffffu
#define FUJ_FRAME_COMMIT_APPLY 0x1u

#define FUJ_SCHED_STATUS_FRAME_PEND 0x00000001u
#define FUJ_SCHED_STATUS_SLOT_SHIFT 8u
#define FUJ_SCHED_STATUS_SLOT_MASK 0x00001f00u
#define FUJ_SCHED_STATUS_OWNER_SHIFT 16u
#define FUJ_SCHED_STATUS_OWNER_MASK 0x00070000u
#define FUJ_SCHED_STATUS_OWNER_VALID 0x00080000u

#define FUJ_FRAME_ENTRY_CHAIN_MASK 0x7u
#define FUJ_FRAME_ENTRY_VALID 0x8u

#define FUJ_CTRL_ADAPT_EN 0x01u
#define FUJ_CTRL_SB_EN_SHIFT 4u
#define FUJ_CTRL_SB_EN_MASK 0xf0u
#define FUJ_CTRL_SB_EN(s) (1u << (FUJ_CTRL_SB_EN_SHIFT + (unsigned)(s)))

#define FUJ_COMMIT_APPLY 0x1u

#define FUJ_STATUS_COMMIT_PEND 0x0001u
#define FUJ_STATUS_ADAPT_ACTIVE 0x0002u
#define FUJ_STATUS_QUARANTINED 0x0004u
#define FUJ_STATUS_FLIP_PEND_SHIFT 4u
#define FUJ_STATUS_FLIP_PEND_MASK 0x00f0u
#define FUJ_STATUS_BANK_SEL_SHIFT 8u
#define FUJ_STATUS_BANK_SEL_MASK 0x0f00u
#define FUJ_STATUS_PROVISIONAL_SHIFT 12u
#define FUJ_STATUS_PROVISIONAL_MASK 0xf000u

#define FUJ_SWAP_SB(s) (1u << (unsigned)(s))

#define FUJ_IRQ_QUARANTINE 0x1u
#define FUJ_IRQ_UPDATE 0x2u
#define FUJ_IRQ_FAIL 0x4u
#define FUJ_IRQ_ROLLBACK 0x8u
#define FUJ_IRQ_ALL 0xfu

#define FUJ_QUAR_RELEASE_APPLY 0x1u

#define FUJ_LAST_OUTCOME_CODE_MASK 0x00fu
#define FUJ_LAST_OUTCOME_SB_SHIFT 4u
#define FUJ_LAST_OUTCOME_SB_MASK 0x030u
#define FUJ_LAST_OUTCOME_VALID 0x100u

#define FUJ_FAIL_CNT_MASK 0xfu

#define FUJ_FWD_CTRL_DPD_BYPASS 0x1u

#define FUJ_ORX_SETTLE_MASK 0xffffu
#define FUJ_NOM_DELAY_MASK 0x7ffu
#define FUJ_LAMBDA_MASK 0xffffu
#define FUJ_MU_MASK 0xffffu
#define FUJ_RB_MARGIN_MASK 0xffffu
#define FUJ_ALIGN_Q_MASK 0x1fu
#define FUJ_CLIP_LIMIT_MASK 0x1fffu
#define FUJ_FAIL_LIMIT_MASK 0xfu
#define FUJ_CLIP_LEVEL_MASK 0xffffu
#define FUJ_ORX_TUNE_MASK 0xffffu
#define FUJ_TAP_MASK 0xffffu
#define FUJ_RES_HI_MASK 0xffffu

#define FUJ_DELAY_INT_MASK 0x0fffu
#define FUJ_DELAY_FRAC_SHIFT 12u
#define FUJ_DELAY_FRAC_MASK 0x7000u
#define FUJ_DELAY_VALID 0x8000u

#define FUJ_CPLX_I_MASK 0x0000ffffu
#define FUJ_CPLX_Q_SHIFT 16u
#define FUJ_CPLX_Q_MASK 0xffff0000u

#define FUJ_CFR_CTRL_STAGE1_BYPASS 0x1u
#define FUJ_CFR_CTRL_STAGE2_BYPASS 0x2u
#define FUJ_CFR_THRESH_MASK 0xffffu

#define FUJ_COEF_EXP_MASK 0xfu

/* RESET VALUES AND RANGES */
#define FUJ_ID_VALUE 0x46554a44u
#define FUJ_SLOT_LEN_RESET 40960u
#define FUJ_SLOT_LEN_MIN 16384u
#define FUJ_SLOT_LEN_MAX 65535u
#define FUJ_FRAME_LEN_MIN 1u
#define FUJ_MU_RESET 0x4000u
#define FUJ_MU_MAX 0x8000u
#define FUJ_FAIL_LIMIT_RESET 4u
#define FUJ_FAIL_LIMIT_MIN 1u
#define FUJ_FAIL_LIMIT_MAX 15u
#define FUJ_CLIP_LEVEL_RESET 0x7fffu
#define FUJ_ORX_SETTLE_MAX 2800u
#define FUJ_NOM_DELAY_MAX 1950u
#define FUJ_CFR_CTRL_RESET 0x3u
#define FUJ_CFR_THRESH_MAX 32767u
#define FUJ_COEF_EXP_MAX 15u

/* SLOT OUTCOMES */
#define FUJ_OUTCOME_UPDATE 0u
#define FUJ_OUTCOME_IDLE 1u
#define FUJ_OUTCOME_ORX_LOST 2u
#define FUJ_OUTCOME_STREAM_GAP 3u
#define FUJ_OUTCOME_RECONFIG 4u
#define FUJ_OUTCOME_LOW_SIGNAL 5u
#define FUJ_OUTCOME_ORX_TIMEOUT 6u
#define FUJ_OUTCOME_ORX_TAG 7u
#define FUJ_OUTCOME_ORX_CLIP 8u
#define FUJ_OUTCOME_ALIGN_FAIL 9u
#define FUJ_OUTCOME_SOLVE_FAIL 10u
#define FUJ_OUTCOME_NORM_FAIL 11u
#define FUJ_OUTCOME_OVERRUN 12u
#define FUJ_OUTCOME_ROLLBACK 13u
#define FUJ_OUTCOME_COUNTED(code) ((unsigned)(code) >= FUJ_OUTCOME_ORX_TIMEOUT)

#endif
