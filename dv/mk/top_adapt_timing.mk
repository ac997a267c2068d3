# CAPTURE AND RETUNE TIMING ON THE CLOSED-LOOP BENCH
# The rules and the binary are those of top_adapt.mk.

# One L3 slot with ORX_SETTLE 4, replayed by the model with the reference start
# placed by the capture rule from the cycles at the ports. DELAY, RES_POWER and
# REF_ENERGY must equal the model's.
$(eval $(call ADAPT_TEST,ref_start,ref_start,240,--settle 4,+RECORD=1 +WATCHDOG=150000,))
# L3 slots of 16,384 cycles with clk_obs stopped in the retune wait. The retune
# must start on the first rising clk_obs edge from slot cycle 40 on, or on the
# first edge after the restart in slot cycles 255 and 256 (obs_late).
$(eval $(call ADAPT_BENCH_TEST,obs_restart,obs_restart,241,--slot-len 16384,+WATCHDOG=130000))
$(eval $(call ADAPT_BENCH_TEST,obs_late,obs_restart_late,242,--slot-len 16384,+WATCHDOG=150000))
