#include <stdio.h>

#include "fuj_dpd_regs.h"

/* Values below are read off the register map of the interface specification. */
_Static_assert(FUJ_CHAIN_BASE(0) == 0x1000u, "chain 0 window");
_Static_assert(FUJ_CHAIN_BASE(7) == 0x8000u, "chain 7 window");
_Static_assert(FUJ_CHAIN_REG(2, FUJ_MU) == 0x3058u, "MU of chain 2");
_Static_assert(FUJ_ID == 0x000u && FUJ_ID_VALUE == 0x46554a44u, "ID");
_Static_assert(FUJ_SLOT_LEN == 0x010u && FUJ_SLOT_LEN_RESET == 40960u, "SLOT_LEN");
_Static_assert(FUJ_SCHED_STATUS == 0x018u, "SCHED_STATUS");
_Static_assert(FUJ_IRQ_SUMMARY == 0x020u, "IRQ_SUMMARY");
_Static_assert(FUJ_FRAME_TABLE(31) == 0x17cu, "FRAME_TABLE[31]");
_Static_assert(FUJ_SWAP == 0x00cu && FUJ_QUAR_RELEASE == 0x018u, "SWAP, QUAR_RELEASE");
_Static_assert(FUJ_SAT_CNT == 0x028u && FUJ_FAIL_CNT == 0x030u, "counters");
_Static_assert(FUJ_CLIP_LEVEL == 0x074u && FUJ_CLIP_LEVEL_RESET == 0x7fffu, "CLIP_LEVEL");
_Static_assert(FUJ_NORM_GAIN(3) == 0x09cu, "NORM_GAIN[U5]");
_Static_assert(FUJ_RES_POWER_HI(3) == 0x0bcu, "RES_POWER[U5] high word");
_Static_assert(FUJ_REF_ENERGY_LO(1) == 0x0d8u, "REF_ENERGY[U3]");
_Static_assert(FUJ_DELAY(2) == 0x0f8u, "DELAY[L5]");
_Static_assert(FUJ_XTAP(1, 7) == 0x15cu && FUJ_ITAP(3, 0) == 0x2c0u, "taps");
_Static_assert(FUJ_XTAP(3, 15) == 0x1fcu && FUJ_ITAP(3, 15) == 0x2fcu, "last taps");
_Static_assert(FUJ_NUM_XTAP == 16u && FUJ_NUM_ITAP == 16u && FUJ_NUM_RTAP == 48u, "tap counts");
_Static_assert(FUJ_RTAP(1, 23) == 0x71cu && FUJ_RTAP(1, 47) == 0x77cu, "RTAP[1]");
_Static_assert(FUJ_COEF(3, 1, 11) == 0x5ecu, "COEF[U5][1][11]");
_Static_assert(FUJ_CFR_PULSE(1, 28) == 0xa70u, "CFR_PULSE[1][28]");
_Static_assert(FUJ_MU_RESET == 0x4000u && FUJ_MU_MAX == 0x8000u, "MU range");
_Static_assert(FUJ_ORX_SETTLE_MAX == 2800u && FUJ_NOM_DELAY_MAX == 1950u, "ranges");
_Static_assert(FUJ_STATUS_BANK_SEL_MASK == 0x0f00u, "STATUS.BANK_SEL");
_Static_assert(FUJ_LAST_OUTCOME_VALID == 0x100u, "LAST_OUTCOME.VALID");
_Static_assert(FUJ_OUTCOME_ORX_TIMEOUT == 6u && FUJ_OUTCOME_ROLLBACK == 13u, "outcome codes");
_Static_assert(!FUJ_OUTCOME_COUNTED(FUJ_OUTCOME_LOW_SIGNAL), "LOW_SIGNAL not counted");
_Static_assert(FUJ_OUTCOME_COUNTED(FUJ_OUTCOME_ROLLBACK), "ROLLBACK counted");

int main(void) {
  printf("fuj_dpd_regs.h: offsets agree with the register map\n");
  return 0;
}
