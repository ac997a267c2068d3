import os
import sys
import tempfile
from fractions import Fraction

import numpy as np

import check_loop_stable as cls
import fuj_model_loop as fl
import loop_replay

ZERO_BANK = ([0] * 12, [0] * 12, 0)


def bank(values, exp=0):
    """Bank from {index: (I, Q)} mantissas."""
    mi, mq = [0] * 12, [0] * 12
    for n, (i, q) in values.items():
        mi[n], mq[n] = i, q
    return mi, mq, exp


def fit(values):
    d = [(0, 0)] * 12
    for n, v in values.items():
        d[n] = v
    return d


def expect(got, want, what):
    if got != want:
        raise AssertionError(f"{what}: got {got}, expected {want}")


# ---------------------------------------------------------------------------
# RESIDUAL COMPARES
# ---------------------------------------------------------------------------


def test_grown_margin():
    # (1 + 0.25) 100 100 = 12,500 against res_new 100
    expect(fl.grown(110, 100, 100, 100, 0x4000), False, "10 % rise under a 25 % margin")
    expect(fl.grown(125, 100, 100, 100, 0x4000), False, "rise of exactly the margin")
    expect(fl.grown(126, 100, 100, 100, 0x4000), True, "rise past the margin")
    expect(fl.grown(101, 100, 100, 100, 0), True, "any rise at margin 0")
    expect(fl.grown(100, 100, 100, 100, 0), False, "no rise at margin 0")


def test_grown_normalized():
    # residual doubles with the reference energy: the normalized ratio is unchanged
    expect(fl.grown(200, 200, 100, 100, 0), False, "traffic step up")
    # 48-bit operands: 2^47 - 1 against 2^46 at equal energies is a rise of about 2
    big = (1 << 47) - 1
    expect(fl.grown(big, big, 1 << 46, big, 0xFFFF), True, "48-bit rise of 2 against margin 1")
    expect(fl.grown(1 << 46, big, 1 << 46, big, 0xFFFF), False, "48-bit equal")


def test_lowered():
    expect(fl.lowered(99, 100, 100, 100), True, "strictly lower")
    expect(fl.lowered(100, 100, 100, 100), False, "equal is not lower")
    expect(fl.lowered(199, 200, 100, 100), True, "lower after normalization")


# ---------------------------------------------------------------------------
# STEP CONTROL
# ---------------------------------------------------------------------------


def test_visit_clamp():
    # Vmax is 15, 8, 5 and 4 for 1 to 4 enabled sub-bands
    cases = [((4, 4), 4), ((8, 4), 4), ((1, 2), 2), ((0, 3), 2), ((9, 3), 5), ((15, 1), 15), ((15, 2), 8)]
    for (visit, enabled), want in cases:
        expect(fl.visit_length(visit, enabled), want, f"VISIT {visit} with {enabled} sub-bands")


def test_loop_gain_range():
    # abs(g)^2 2^-28 from 1/16 to 4: I^2 + Q^2 from 2^24 to 2^30
    expect(fl.loop_gain_accepted((4096, 0)), True, "1/4")
    expect(fl.loop_gain_accepted((4095, 0)), False, "under 1/4")
    expect(fl.loop_gain_accepted((32767, 0)), True, "just under 2")
    expect(fl.loop_gain_accepted((23170, 23171)), False, "abs(g) just over 2")
    expect(fl.loop_gain_accepted((0, 0)), False, "zero")


def test_step_shift():
    expect(fl.step_shift(0, 0, 2), 2, "probe step")
    expect(fl.step_shift(3, 0, 2), 3, "larger shift wins over the probe")
    expect(fl.step_shift(1, 1, 2), 1, "measured")
    expect(fl.step_mu(0x4000, 2), 0x1000, "MU >> 2")
    expect(fl.shrink(3, 3), 3, "shrink saturates at STEP_MAX")
    expect(fl.shrink(1, 3), 2, "shrink")
    expect(fl.recover(0), 0, "recover stops at 0")
    expect(fl.recover(2), 1, "recover")


def test_loop_ctrl_reset():
    # VISIT 4, PROBE_SHIFT 2, STEP_MAX 3, ROUNDS 1, GAIN_EST_EN, SETTLE_EN
    expect(fl.LOOP_CTRL_RESET, 0x6B24, "LOOP_CTRL reset")
    f = fl.loop_ctrl_fields(0x6B24)
    expect((f["visit"], f["probe_shift"], f["step_max"], f["rounds"], f["gain_est_en"], f["settle_en"]),
           (4, 2, 3, 1, 1, 1), "LOOP_CTRL fields")
    expect(fl.loop_ctrl_fields(0x6324)["rounds"], 1, "ROUNDS 0 reads as 1")
    # settled 1001, m 0011, k 1, 0, 3, 2 at bits 8, 11, 14, 17
    expect(fl.loop_status_word([1, 0, 0, 1], [1, 1, 0, 0], [1, 0, 3, 2]), 0x4C139, "LOOP_STATUS packing")
    expect(fl.fail_cnt_word([1, 0, 15, 2]), 0x2F01, "FAIL_CNT packing")
    expect(fl.gain_from_word(0xE0004000), (16384, -8192), "LOOP_GAIN word")
    expect(fl.gain_word((16384, -8192)), 0xE0004000, "LOOP_GAIN word back")


# ---------------------------------------------------------------------------
# GAIN MEASUREMENT
# ---------------------------------------------------------------------------
# Worked case: the step was made with g = 1 and mu = 0.125 from the fit
# delta_old = -2 on coefficient 0, so s = 0.25 (mantissa 4096 at E = 0). A
# loop gain G = 0.5 + 0.5j moves the fit by G s = 0.125 + 0.125j, and the new
# fit is -1.875 + 0.125j, which is (-15 + 1j) 2^-3.


def test_gain_along_step():
    ok, g, why = fl.measure_gain(bank({0: (4096, 0)}), ZERO_BANK, fit({0: (-15, 1)}), 3,
                                 (16384, 0), 0x4000, 2, 0)
    expect((ok, g, why), (True, (8192, 8192), "kept"), "gain 0.5 + 0.5j")


def test_gain_quality():
    # An extra change on coefficient 1 of 0.25 (2 at 2^-3): abs(num)^2 = 2^-9,
    # den dd = 2^-4 (2^-5 + 2^-4) = 0.00586, and 4 2^-9 = 0.0078 passes.
    ok, _, _ = fl.measure_gain(bank({0: (4096, 0)}), ZERO_BANK, fit({0: (-15, 1), 1: (2, 0)}), 3,
                               (16384, 0), 0x4000, 2, 0)
    expect(ok, True, "change mostly along the step")
    # 0.5 on coefficient 1: den dd = 2^-4 (2^-5 + 2^-2) = 0.0176 fails.
    ok, _, why = fl.measure_gain(bank({0: (4096, 0)}), ZERO_BANK, fit({0: (-15, 1), 1: (4, 0)}), 3,
                                 (16384, 0), 0x4000, 2, 0)
    expect((ok, why), (False, "change not along the step"), "change across the step")


def test_gain_quality_tie():
    # s = 1 on coefficient 0 (16384 at E = 0), g = 1, mu = 0.5, so the old
    # fit was -2 and the change is d = delta + 2. With d = (1, 1 + j, 1)
    # abs(s^H d)^2 = 1 and s^H s d^H d / 4 = 4 / 4 = 1, a tie that passes.
    # The measured gain is 1.
    s = bank({0: (16384, 0)})
    ok, g, _ = fl.measure_gain(s, ZERO_BANK, fit({0: (-1, 0), 1: (1, 1), 2: (1, 0)}), 0,
                               (16384, 0), 0x4000, 0, 0)
    expect((ok, g), (True, (16384, 0)), "quality tie")
    # d_2 = 1 + j makes d^H d = 5 and fails
    ok, _, _ = fl.measure_gain(s, ZERO_BANK, fit({0: (-1, 0), 1: (1, 1), 2: (1, 1)}), 0,
                               (16384, 0), 0x4000, 0, 0)
    expect(ok, False, "past the quality tie")


def test_gain_magnitude_bounds():
    s = bank({0: (16384, 0)})
    # d = 2 (delta = 0): abs(g)^2 = 4 passes and 2.0 saturates to 32767
    ok, g, _ = fl.measure_gain(s, ZERO_BANK, fit({0: (0, 0)}), 0, (16384, 0), 0x4000, 0, 0)
    expect((ok, g), (True, (32767, 0)), "gain 2, saturated")
    # d = 2 + 2^-14 fails
    ok, _, why = fl.measure_gain(s, ZERO_BANK, fit({0: (1, 0)}), 14, (16384, 0), 0x4000, 0, 0)
    expect((ok, why), (False, "magnitude"), "gain over 2")
    # d = 0.25 (delta = -1.75 = -7 2^-2): abs(g)^2 = 1/16 passes
    ok, g, _ = fl.measure_gain(s, ZERO_BANK, fit({0: (-7, 0)}), 2, (16384, 0), 0x4000, 0, 0)
    expect((ok, g), (True, (4096, 0)), "gain 1/4")
    # d = 0.25 - 2^-14 fails
    ok, _, why = fl.measure_gain(s, ZERO_BANK, fit({0: (-7 * 4096 - 1, 0)}), 14, (16384, 0), 0x4000, 0, 0)
    expect((ok, why), (False, "magnitude"), "gain under 1/4")


def test_gain_turn():
    # estimate j, measurement 1: Re(num conj(g)) = 0 is not positive
    s = bank({0: (16384, 0)})
    # with g = j and mu = 0.5 the old fit was -2j, so delta = 1 - 2j gives d = 1
    args = (s, ZERO_BANK, fit({0: (1, -2)}), 0, (0, 16384), 0x4000, 0)
    expect(fl.measure_gain(*args, 1), (False, (0, 16384), "turn"), "90 degrees after the first measurement")
    expect(fl.measure_gain(*args, 0)[:2], (True, (16384, 0)), "any turn before the first")


def test_gain_small_step():
    expect(fl.measure_gain(ZERO_BANK, ZERO_BANK, fit({0: (5, 0)}), 0, (16384, 0), 0x4000, 0, 0),
           (False, (16384, 0), "small step"), "zero step keeps the gain")
    # s = 4 LSB at E = 0 is 2^-12, step norm squared 2^-24, measured: the old
    # fit was -2^-11 and a gain of 1 leaves delta = -2^-12
    expect(fl.measure_gain(bank({0: (4, 0)}), ZERO_BANK, fit({0: (-1, 0)}), 12, (16384, 0), 0x4000, 0, 0),
           (True, (16384, 0), "kept"), "step norm of exactly 2^-12")
    expect(fl.measure_gain(bank({0: (3, 0)}), ZERO_BANK, fit({0: (-1, 0)}), 12, (16384, 0), 0x4000, 0, 0)[2],
           "small step", "step norm under 2^-12")


def test_gain_rounding_tie():
    # s = 1, g = 1, mu = 0.5; d = 16385 2^-15 makes g = 8192.5 LSB, which
    # rounds away from zero to 8193, and the negative case to -8193
    s = bank({0: (16384, 0)})
    ok, g, _ = fl.measure_gain(s, ZERO_BANK, fit({0: (16385 - 65536, 0)}), 15, (16384, 0), 0x4000, 0, 0)
    expect((ok, g), (True, (8193, 0)), "positive tie")
    ok, g, _ = fl.measure_gain(s, ZERO_BANK, fit({0: (-16385 - 65536, 0)}), 15, (16384, 0), 0x4000, 0, 0)
    expect((ok, g), (True, (-8193, 0)), "negative tie")


def test_gain_shifted_banks():
    # active 4096 at E = 2 (0.0625), inactive 512 at E = 0 (0.03125): s = 2^-5,
    # 2048 at 2^-16. g = 1, mu = 0.125: the old fit was -0.25. A gain of 0.5
    # moves it by 2^-6, so delta = -0.25 + 2^-6 = -15 2^-6.
    ok, g, _ = fl.measure_gain(bank({3: (4096, 0)}, 2), bank({3: (512, 0)}, 0), fit({3: (-15, 0)}),
                               6, (16384, 0), 0x4000, 2, 0)
    expect((ok, g), (True, (8192, 0)), "banks at different shifts")
    # the raw mantissa difference 4096 - 512 would have given 1.75 instead


def test_step_factor_and_update():
    # a = 0.5 / (0.5 + 0.5j) = 0.5 - 0.5j
    expect(fl.step_factor(0x4000, (8192, 8192)), (Fraction(1, 2), Fraction(-1, 2)), "step factor")
    # a = 0.5 / 0.75 = 2/3, 11,184,810.67 LSB of 2^-24, rounds to 11,184,811
    expect(fl.step_factor(0x4000, (12288, 0)), (Fraction(11184811, 1 << 24), Fraction(0)), "rounded factor")
    # c = 0 - (0.5 - 0.5j) 1 = -0.5 + 0.5j; +0.5 fits 16 bits up to E = 1
    mi, mq, e, fits = fl.update(ZERO_BANK, fit({0: (1, 0)}), 0, 0x4000, (8192, 8192))
    expect((mi[0], mq[0], e, fits, any(mi[1:]) or any(mq[1:])), (-16384, 16384, 1, True, False),
           "update")
    # c = 0.75 on coefficient 5, g = 1, mu = 0.5 and delta = -1.5 give 1.5, which fits at E = 0
    mi, mq, e, fits = fl.update(bank({5: (12288, 0)}), fit({5: (-3, 0)}), 1, 0x4000, (16384, 0))
    expect((mi[5], e, fits), (24576, 0, True), "update from a set")
    # 2.0 does not fit at E = 0
    mi, mq, e, fits = fl.update(ZERO_BANK, fit({0: (-4, 0)}), 0, 0x4000, (16384, 0))
    expect((mi[0], e, fits), (32767, 0, False), "update past the range")


def test_norm():
    # NORM_BOUND 4 at LSB 2^-24 is 2^26, so the limit at E = 0 is 2^30 on
    # the squared mantissas. 32767^2 is 2^30 - 65,535, so one more 256^2
    # crosses it and 255^2 does not.
    bound = 1 << 26
    one = [32767] + [0] * 11
    expect(fl.norm_exceeded([16384] + [0] * 11, [0] * 12, 0, bound), False, "one coefficient of 1")
    expect(fl.norm_exceeded(one, [255] + [0] * 11, 0, bound), False, "just inside")
    expect(fl.norm_exceeded(one, [256] + [0] * 11, 0, bound), True, "just outside")
    # 24 mantissas of 2^14: 1.5 2^32 against 2^30 at E = 0 and 2^34 at E = 2
    expect(fl.norm_exceeded([16384] * 12, [16384] * 12, 0, bound), True, "24 of 2^14 at E = 0")
    expect(fl.norm_exceeded([16384] * 12, [16384] * 12, 2, bound), False, "24 of 2^14 at E = 2")


# ---------------------------------------------------------------------------
# DECISIONS
# ---------------------------------------------------------------------------
# RB_MARGIN 0.25, MON_MARGIN 0.5, FAIL_LIMIT 4, VISIT 4, PROBE_SHIFT 2,
# STEP_MAX 3, ROUNDS 1. Residuals at energy 100, worked by hand.


def test_visit_and_monitor():
    c = fl.LoopChain(subband_enable=0x1)
    kept = (True, (8192, -8192))
    trace = []

    def run(x):
        sb, out = c.slot(x)
        st = c.sb[sb]
        trace.append((out, st.k, st.measured, st.settled, st.fail_cnt))

    run(fl.SlotInput(1000, 100))                  # probe step
    run(fl.SlotInput(500, 100, gain=kept))        # passes and lower, new step
    run(fl.SlotInput(700, 100, gain=(False, None)))   # 700 > 1.25 500: rollback, k = 0 + 1
    run(fl.SlotInput(520, 100))                   # last slot, nothing pending: HOLD, settled
    run(fl.SlotInput(700, 100))                   # monitor: 700 <= 1.5 520 = 780
    run(fl.SlotInput(800, 100))                   # monitor: 800 > 780, visit slot 0
    run(fl.SlotInput(600, 100))                   # passes and lower: k back to 0
    expect(trace, [
        (fl.OUT_UPDATE, 0, 0, 0, 0),
        (fl.OUT_UPDATE, 0, 1, 0, 0),
        (fl.OUT_ROLLBACK, 1, 1, 0, 1),
        (fl.OUT_HOLD, 1, 1, 1, 1),
        (fl.OUT_CONFIRM, 1, 1, 1, 0),
        (fl.OUT_UPDATE, 1, 1, 0, 0),
        (fl.OUT_UPDATE, 0, 1, 0, 0),
    ], "visit, settle and monitor")
    expect(c.sb[0].gain, (8192, -8192), "gain kept in slot 1")
    expect(c.sb[0].res_old, (600, 100), "baseline of the new step")
    expect(c.step(0), 0x4000, "full MU once measured and recovered")
    expect((c.updates, c.adapt_cnt), (4, 7), "UPDATE outcomes against adaptation slots")


def test_rotation_and_confirm_rule():
    c = fl.LoopChain(subband_enable=0xF)
    seen = []
    # L3: update, check passes (no gain kept) but the new solve ends
    # NORM_FAIL with the probe shift 2, so k = 3. Then an update and a
    # last-slot CONFIRM. U3 follows only after L3's four slots.
    seen.append(c.slot(fl.SlotInput(1000, 100)))
    seen.append(c.slot(fl.SlotInput(900, 100, gain=(False, None), solve=fl.OUT_NORM_FAIL)))
    expect(c.sb[0].provisional, 0, "confirmed although the solve failed")
    expect((c.sb[0].k, c.sb[0].fail_cnt), (3, 1), "NORM_FAIL charged to the step")
    seen.append(c.slot(fl.SlotInput(900, 100)))
    seen.append(c.slot(fl.SlotInput(900, 100)))
    expect(c.sb[0].fail_cnt, 0, "a passing check clears FAIL_CNT[L3]")
    seen.append(c.slot(fl.SlotInput(1000, 100)))
    expect(seen, [(0, fl.OUT_UPDATE), (0, fl.OUT_NORM_FAIL), (0, fl.OUT_UPDATE), (0, fl.OUT_CONFIRM),
                  (1, fl.OUT_UPDATE)], "rotation")
    expect((c.sb[0].settled, c.sb[0].res_old, c.sb[0].stale), (1, (900, 100), 1),
           "L3 settled on its last capture, stale after the U3 update")


def test_probe_then_failed_check():
    # The probe step is MU >> 2. Its check keeps a gain and fails, so k is
    # the failed shift plus one, 3, and the next step is MU >> 3.
    c = fl.LoopChain(subband_enable=0x1)
    expect(c.step(0), 0x1000, "probe step")
    c.slot(fl.SlotInput(1000, 100))
    c.slot(fl.SlotInput(2000, 100, gain=(True, (12000, -9000))))
    expect((c.sb[0].k, c.sb[0].measured, c.step(0)), (3, 1, 0x800), "step after the failed probe")


def test_failures_and_quarantine():
    c = fl.LoopChain(subband_enable=0x1, fail_limit=2)
    c.slot(fl.SlotInput(1000, 100))
    c.slot(fl.SlotInput(2000, 100))               # rollback, FAIL_CNT[L3] 1, k 3
    c.slot(fl.SlotInput(2000, 100, solve=fl.OUT_SOLVE_FAIL))   # FAIL_CNT[L3] 2
    expect((c.sb[0].fail_cnt, c.quarantined, c.sb[0].k), (2, True, 3), "quarantine at the limit")


def test_counted_fault_in_check():
    c = fl.LoopChain(subband_enable=0x1)
    c.slot(fl.SlotInput(1000, 100))
    sb, out = c.slot(fl.SlotInput(10, 100, fault=8))   # ORX_CLIP in the check slot
    expect((out, c.sb[0].provisional, c.sb[0].k, c.sb[0].fail_cnt), (fl.OUT_ROLLBACK, 0, 0, 1),
           "fault rolls back, k unchanged")


def test_uncounted_fault():
    c = fl.LoopChain(subband_enable=0x1)
    c.slot(fl.SlotInput(1000, 100))
    expect(c.slot(fl.SlotInput(0, 0, fault=3))[1], 3, "STREAM_GAP with a check pending")
    expect(c.sb[0].provisional, 1, "still pending")
    expect(c.slot(fl.SlotInput(500, 100))[1], fl.OUT_UPDATE, "check passes in the next slot")
    expect(c.slot(fl.SlotInput(0, 0, fault=2))[1], 2, "ORX_LOST in the last slot")
    # flipped back, baseline is the stored pair of the step, not counted
    expect((c.sb[0].provisional, c.sb[0].settled, c.sb[0].res_old, c.sb[0].fail_cnt, c.adapt_cnt),
           (0, 1, (500, 100), 0, 2), "last-slot fault flips back and settles")


def test_stale_rebase():
    c = fl.LoopChain(subband_enable=0x3)
    H = fl.OUT_HOLD
    xs = [fl.SlotInput(1000, 100), fl.SlotInput(900, 100, solve=H), fl.SlotInput(900, 100, solve=H),
          fl.SlotInput(900, 100),
          fl.SlotInput(2000, 100), fl.SlotInput(1900, 100, solve=H), fl.SlotInput(1000, 100, solve=H),
          fl.SlotInput(1000, 100),
          fl.SlotInput(5000, 100),                # L3 stale: new baseline, CONFIRM
          fl.SlotInput(1600, 100)]                # U3: 1600 > 1.5 1000, resumes
    outs = [c.slot(x) for x in xs]
    expect(outs, [(0, 0), (0, H), (0, H), (0, H), (1, 0), (1, H), (1, H), (1, H),
                  (0, fl.OUT_CONFIRM), (1, fl.OUT_UPDATE)], "rebase and resume")
    # the U3 update of the last slot makes L3 stale again
    expect((c.sb[0].res_old, c.sb[0].stale, c.sb[0].settled), ((5000, 100), 1, 1), "L3 rebased")


def test_reconfiguration():
    c = fl.LoopChain(subband_enable=0xF, loop_gain=[(16384, 0), (0, 16384), (16384, 0), (16384, 0)])
    for x in (fl.SlotInput(1000, 100), fl.SlotInput(500, 100, gain=(True, (8192, 8192))),
              fl.SlotInput(400, 100), fl.SlotInput(400, 100), fl.SlotInput(1000, 100)):
        c.slot(x)
    # L3 settled with a measured gain, U3 has a pending step
    c.sb[2].k = 2
    c.reconfigure(1)
    expect((c.sb[1].provisional, c.sb[1].gain, c.sb[0].stale), (0, (0, 16384), 1),
           "third-order pending step flipped back, L3 stale")
    expect((c.sb[2].k, c.current()), (0, 0), "fifth-order pair reset, rotation at L3")
    c.reconfigure(0)
    expect((c.sb[0].gain, c.sb[0].k, c.sb[0].measured, c.sb[0].settled), ((16384, 0), 0, 0, 0),
           "L3 back to its software gain")
    expect(c.write_loop_gain(1, (12000, -3000)), True, "software gain in range")
    expect((c.sb[1].gain, c.sb[1].measured), ((12000, -3000), 1), "software gain counts as measured")
    expect((c.write_loop_gain(1, (1000, 0)), c.sb[1].gain), (False, (12000, -3000)), "refused gain")
    c = fl.LoopChain(loop_ctrl=fl.LOOP_CTRL_RESET & ~(1 << fl.GAIN_EST_EN_BIT))
    expect((c.sb[0].measured, c.step(0)), (1, 0x4000), "no probe step with the estimate off")


def test_undefined_cases_refused():
    # VISIT 2: a NORM_FAIL leaves nothing pending, and a fault in the last
    # slot then leaves the settled baseline undefined
    c = fl.LoopChain(subband_enable=0x1, loop_ctrl=(fl.LOOP_CTRL_RESET & ~0xF) | 2)
    c.slot(fl.SlotInput(1000, 100, solve=fl.OUT_NORM_FAIL))
    for make, what in ((lambda: c.slot(fl.SlotInput(1, 1, fault=8)), "last-slot fault, nothing pending"),
                       (lambda: fl.LoopChain().slot(fl.SlotInput(1, 1, fault=13)), "ROLLBACK as a fault")):
        try:
            make()
        except ValueError:
            continue
        raise AssertionError(f"{what} was accepted")


# ---------------------------------------------------------------------------
# STABILITY CHECKER
# ---------------------------------------------------------------------------

BYPASS = {"L3": -30.0, "U3": -29.0, "L5": -52.0, "U5": -51.0}


def flat_series(delta_db, first=16, last=64):
    return {n: {r: v - delta_db for r, v in BYPASS.items()} for n in range(first, last + 1)}


def test_stability_rule():
    series = flat_series(16.0)
    _, fails = cls.stability(BYPASS, series, list(BYPASS))
    expect(fails, [], "16 dB held from update 16 to 64")
    series[40] = dict(series[40], L5=series[16]["L5"] + 1.0)
    _, fails = cls.stability(BYPASS, series, list(BYPASS))
    expect(fails, [], "a loss of exactly 1 dB")
    series[41] = dict(series[41], U5=series[16]["U5"] + 1.01)
    _, fails = cls.stability(BYPASS, series, list(BYPASS))
    expect(len(fails), 1, "a loss of 1.01 dB")
    expect(fails[0].startswith("stability: U5 at update 41"), True, "the failing point is named")


def test_stability_target_and_gaps():
    series = flat_series(14.5)
    _, fails = cls.stability(BYPASS, series, ["L3"])
    expect(fails, ["target: L3 improves by 14.50 dB at update 16, target 15.0 dB"], "target missed")
    series = flat_series(16.0)
    del series[33]
    _, fails = cls.stability(BYPASS, series, list(BYPASS))
    expect(fails, ["no PA record after update(s) [33]"], "a missing record fails")


def slot_record(index, outcome, res, status=0, gain0=0x4000, fail_cnt=0, adapt=0, quarantined=0):
    return {"slot": index, "own": 1, "outcome": outcome, "valid": 1, "subband": 0, "res": res,
            "energy": 100, "updates": 0, "loop_status": status, "gain0": gain0, "gain1": 0x4000,
            "gain2": 0x4000, "gain3": 0x4000, "fail_cnt": fail_cnt, "adapt_cnt": adapt,
            "quarantined": quarantined}


def test_quarantine_rule():
    slots = [slot_record(i, 0, 100) for i in range(4)]
    expect(cls.quarantine(slots), [], "never quarantined")
    slots[2]["quarantined"] = 1
    expect(cls.quarantine(slots), ["quarantined at slot 2"], "STATUS.QUARANTINED seen")


def test_replay():
    # test_visit_and_monitor as a bench would record it. LOOP_STATUS holds
    # settled in bit 0, m in bit 4 and k of L3 in bits 10..8.
    g = 0xE0002000
    slots = [
        slot_record(0, 0, 1000, adapt=1),
        slot_record(1, 0, 500, status=0x010, gain0=g, adapt=2),
        slot_record(2, 13, 700, status=0x110, gain0=g, fail_cnt=1, adapt=3),
        slot_record(3, 15, 520, status=0x111, gain0=g, fail_cnt=1, adapt=4),
        slot_record(4, 14, 700, status=0x111, gain0=g, adapt=5),
        slot_record(5, 0, 800, status=0x110, gain0=g, adapt=6),
    ]
    args = (0x1, fl.LOOP_CTRL_RESET, 0x4000, 0x4000, 0x8000, 4)
    expect(cls.replay(slots, *args), [], "recorded decisions agree")
    slots[4]["outcome"] = 0
    expect(cls.replay(slots, *args), ["slot 4: outcome 0 (expected 14)"], "a wrong outcome is found")
    slots[4]["outcome"] = 14
    slots[2]["loop_status"] = 0x210
    expect(cls.replay(slots, *args), [f"slot 2: LOOP_STATUS {0x210} (expected {0x110})"],
           "a wrong step shift is found")
    slots[2]["loop_status"] = 0x110
    slots[3]["gain0"] = 0x4000
    expect(cls.replay(slots, *args)[0].startswith("slot 3: LOOP_GAIN_EST"), True,
           "a gain change outside a check slot is found")
    slots[3]["gain0"] = g
    slots[3]["fail_cnt"] = 0
    expect(cls.replay(slots, *args), ["slot 3: FAIL_CNT 0 (expected 1)"], "HOLD leaves FAIL_CNT")


UNIT3 = " ".join(["1.000/  +0.0"] * 3)
UNIT4 = "1.000/  +0.0 " + UNIT3


def test_trace_replay():
    # the first slots of test_visit_and_monitor as closed_loop.py --trace
    # prints them, residual ratios 10, 5, 7, 5.2 and 6 in dB; the gain
    # printed in slot 1 changes, so the step made in slot 1 uses the full MU
    lines = [
        "slot  0 L3 UPDATE     res   10.00 gain " + UNIT4 + " step 0 0 0 0",
        "slot  1 L3 UPDATE     res    6.99 gain 0.707/ -45.0 " + UNIT3 + " step 0 0 0 0",
        "slot  2 L3 ROLLBACK   res    8.45 gain 0.707/ -45.0 " + UNIT3 + " step 1 0 0 0",
        "slot  3 L3 HOLD       res    7.16 gain 0.707/ -45.0 " + UNIT3 + " step 1 0 0 0",
        "slot  4 U3 UPDATE     res    7.78 gain 0.707/ -45.0 " + UNIT3 + " step 1 0 0 0",
    ]
    path = os.path.join(tempfile.mkdtemp(), "trace.log")
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")
    expect(loop_replay.replay(loop_replay.read_trace(path)), (5, 0, None), "trace agrees")
    with open(path, "w") as f:
        f.write("\n".join(lines[:2] + [lines[2].replace("step 1", "step 0")]) + "\n")
    agree, _, diff = loop_replay.replay(loop_replay.read_trace(path))
    expect((agree, diff is not None), (2, True), "a step shift the rule does not give")


def test_gain_against_floating_point():
    # The integer scaling against a plain complex-float form of the same
    # formulas, on random banks, shifts, gains and steps. Half the fits are
    # made from a true gain along the step plus noise, so that most of those
    # are kept. Decisions within 1e-9 of a threshold are left out.
    rng = np.random.default_rng(7)
    compared = kept = 0
    for n in range(400):
        ea, ei = int(rng.integers(0, 16)), int(rng.integers(0, 16))
        act = [int(v) for v in rng.integers(-32768, 32768, 24)]
        ina = [int(v) for v in rng.integers(-32768, 32768, 24)]
        g = (int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)))
        shift = int(rng.integers(0, 4))
        measured = int(rng.integers(0, 2))
        ca = (np.array(act[:12]) + 1j * np.array(act[12:])) * 2.0 ** -(14 + ea)
        ci = (np.array(ina[:12]) + 1j * np.array(ina[12:])) * 2.0 ** -(14 + ei)
        s = ca - ci
        gf = complex(g[0], g[1]) * 2.0 ** -14
        gm = gf * 2.0 ** shift / (0x4000 * 2.0 ** -15)
        if n % 2:
            true = rng.uniform(0.2, 2.2) * np.exp(1j * rng.uniform(-np.pi, np.pi))
            noise = rng.normal(size=12) + 1j * rng.normal(size=12)
            exact = (true - gm) * s + 0.2 * np.linalg.norm(s) / np.sqrt(24) * noise
        else:
            exact = (rng.normal(size=12) + 1j * rng.normal(size=12)) * rng.uniform(0.01, 100)
        f = int(np.clip(30 - np.ceil(np.log2(np.abs(exact).max() + 1e-300)), 0, 60))
        dlt = [int(v) for v in np.round(np.concatenate([exact.real, exact.imag]) * 2.0 ** f)]
        delta = list(zip(dlt[:12], dlt[12:]))

        d = (np.array(dlt[:12]) + 1j * np.array(dlt[12:])) * 2.0 ** -f + gm * s
        num, den, dd = np.vdot(s, d), np.vdot(s, s).real, np.vdot(d, d).real
        if den < 2.0 ** -24:
            continue
        tests = [abs(num) ** 2 * 4 - den * dd, abs(num / den) ** 2 - 1 / 16, 4 - abs(num / den) ** 2,
                 (num * np.conj(gf)).real if measured else 1.0]
        scale = [den * dd, 1, 1, abs(num) * abs(gf) + 1e-300]
        if any(abs(v) < 1e-9 * sc for v, sc in zip(tests, scale)):
            continue
        want = all(v >= 0 for v in tests[:3]) and tests[3] > 0
        ok, gn, _ = fl.measure_gain((act[:12], act[12:], ea), (ina[:12], ina[12:], ei), delta, f, g, 0x4000,
                                    shift, measured)
        expect(ok, want, "acceptance")
        if ok:
            ref = num / den * 2 ** 14
            err = max(abs(gn[0] - min(max(ref.real, -32768), 32767)),
                      abs(gn[1] - min(max(ref.imag, -32768), 32767)))
            expect(err <= 0.5 + 1e-6, True, f"g within half an LSB, off by {err}")
            kept += 1
        compared += 1
    expect((compared > 300, kept > 100), (True, True), f"{compared} cases compared, {kept} kept")


TESTS = [
    test_grown_margin,
    test_grown_normalized,
    test_lowered,
    test_visit_clamp,
    test_loop_gain_range,
    test_step_shift,
    test_loop_ctrl_reset,
    test_gain_along_step,
    test_gain_quality,
    test_gain_quality_tie,
    test_gain_magnitude_bounds,
    test_gain_turn,
    test_gain_small_step,
    test_gain_rounding_tie,
    test_gain_shifted_banks,
    test_gain_against_floating_point,
    test_step_factor_and_update,
    test_norm,
    test_visit_and_monitor,
    test_rotation_and_confirm_rule,
    test_probe_then_failed_check,
    test_failures_and_quarantine,
    test_counted_fault_in_check,
    test_uncounted_fault,
    test_stale_rebase,
    test_reconfiguration,
    test_undefined_cases_refused,
    test_stability_rule,
    test_stability_target_and_gaps,
    test_quarantine_rule,
    test_replay,
    test_trace_replay,
]


def main():
    failed = 0
    for t in TESTS:
        try:
            t()
            print(f"PASS {t.__name__}")
        except Exception as exc:  # report every failure, then fail the run
            failed += 1
            print(f"FAIL {t.__name__}: {type(exc).__name__}: {exc}")
    print(f"{len(TESTS) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
