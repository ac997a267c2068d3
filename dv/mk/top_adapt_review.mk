# REVIEW CASES ON THE CLOSED-LOOP BENCH
# The rules and the binary are those of top_adapt.mk.

# Register sweep of the chain window after two recorded UPDATE slots (L3, U3)
# and after a STREAM_GAP slot, with the chain in every other slot. RES_POWER,
# REF_ENERGY, DELAY and LAST_OUTCOME are checked against the reference model.
$(eval $(call ADAPT_TEST,regs_hw,regs_hw,229,--frame-every 2 --other-chain 1,+RECORD=1 +WATCHDOG=900000,))
# FR-5: an RTAP commit between an L3 update and its check, then one applied
# 20,000 cycles into an owned L3 slot.
$(eval $(call ADAPT_BENCH_TEST,fr5,fr5,230,--frame-every 2 --other-chain 1,+GAP_AT=20000 +WATCHDOG=900000))
# R5-8: NCO3_FREQ changed and written back while its COMMIT waits behind a held output
$(eval $(call ADAPT_BENCH_TEST,r58,r58,231,,+WATCHDOG=200000))
# R4-4: FAIL_LIMIT 1, so the ROLLBACK of a clipped L3 check slot also quarantines
$(eval $(call ADAPT_BENCH_TEST,r44,r44,232,--frame-every 2 --other-chain 1 --fail-limit 1,+WATCHDOG=600000))
