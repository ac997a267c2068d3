from fractions import Fraction

NSB = 4
SB_NAMES = ("L3", "U3", "L5", "U5")
PAIR_OF_SB = (0, 0, 1, 1)
NCOEF = 12

OUT_UPDATE = 0
OUT_RECONFIG = 4
OUT_SOLVE_FAIL = 10
OUT_NORM_FAIL = 11
OUT_ROLLBACK = 13
OUT_CONFIRM = 14
OUT_HOLD = 15
COUNTED = frozenset(range(6, 14))
UNCOUNTED_FAULTS = frozenset((2, 3, 5))        # ORX_LOST, STREAM_GAP, LOW_SIGNAL
COUNTED_FAULTS = frozenset((6, 7, 8, 9, 12))   # ORX_TIMEOUT, ORX_TAG, ORX_CLIP, ALIGN_FAIL, OVERRUN
ADAPTATION = frozenset((OUT_UPDATE, OUT_CONFIRM, OUT_HOLD, OUT_ROLLBACK, OUT_NORM_FAIL, OUT_SOLVE_FAIL))

GAIN_FRAC = 14                 # LOOP_GAIN and LOOP_GAIN_EST, Q2.14 per component
GAIN_ONE = 1 << GAIN_FRAC
MU_FRAC = 15                   # MU, Q1.15
MARGIN_FRAC = 16               # RB_MARGIN and MON_MARGIN, LSB 2^-16
COEF_FRAC = 14                 # coefficient mantissa at shift 0
COEF_EXP_MAX = 15
FACTOR_FRAC = 24               # step factor a, LSB 2^-24
FAIL_CNT_MAX = 15
VISITS_MAX = 3

# Gain acceptance, as ratios of integers
QUALITY_DEN = 4                # abs(num)^2 >= den dd / 4
GAIN_MIN2 = Fraction(1, 16)    # abs(g)^2 from 1/16
GAIN_MAX2 = Fraction(4)        # to 4
STEP_NORM2_MIN_LOG2 = -24      # no measurement for a step norm under 2^-12

# LOOP_CTRL fields
VISIT_LSB, VISIT_W = 0, 4
PROBE_LSB, PROBE_W = 4, 3
STEP_MAX_LSB, STEP_MAX_W = 8, 3
ROUNDS_LSB, ROUNDS_W = 11, 2
GAIN_EST_EN_BIT = 13
SETTLE_EN_BIT = 14
LOOP_CTRL_RESET = (4 << VISIT_LSB) | (2 << PROBE_LSB) | (3 << STEP_MAX_LSB) | (1 << ROUNDS_LSB) \
    | (1 << GAIN_EST_EN_BIT) | (1 << SETTLE_EN_BIT)
LOOP_GAIN_RESET = GAIN_ONE
MON_MARGIN_RESET = 0x8000


# ---------------------------------------------------------------------------
# WORDS AND FIELDS
# ---------------------------------------------------------------------------


def signed(v, w):
    v &= (1 << w) - 1
    return v - (1 << w) if v >> (w - 1) else v


def sat(v, w):
    lo, hi = -(1 << (w - 1)), (1 << (w - 1)) - 1
    return lo if v < lo else hi if v > hi else v


def round_half_away(x):
    """Nearest integer to a Fraction, ties away from zero."""
    x = Fraction(x)
    n = (abs(x.numerator) * 2 + x.denominator) // (2 * x.denominator)
    return n if x >= 0 else -n


def loop_ctrl_fields(word):
    return {
        "visit": (word >> VISIT_LSB) & ((1 << VISIT_W) - 1),
        "probe_shift": (word >> PROBE_LSB) & ((1 << PROBE_W) - 1),
        "step_max": (word >> STEP_MAX_LSB) & ((1 << STEP_MAX_W) - 1),
        "rounds": max(1, (word >> ROUNDS_LSB) & ((1 << ROUNDS_W) - 1)),
        "gain_est_en": (word >> GAIN_EST_EN_BIT) & 1,
        "settle_en": (word >> SETTLE_EN_BIT) & 1,
    }


def gain_word(g):
    gi, gq = g
    return (gi & 0xFFFF) | ((gq & 0xFFFF) << 16)


def gain_from_word(word):
    return signed(word, 16), signed(word >> 16, 16)


def loop_status_word(settled, measured, shifts):
    """LOOP_STATUS: [3:0] settled, [7:4] m, k of sub-band S at bits 3S+10..3S+8."""
    return (sum(v << s for s, v in enumerate(settled)) | sum(v << (4 + s) for s, v in enumerate(measured))
            | sum((k & 7) << (8 + 3 * s) for s, k in enumerate(shifts)))


def fail_cnt_word(counts):
    """FAIL_CNT: FAIL_CNT[S] at bits 4S+3..4S."""
    return sum((c & 15) << (4 * s) for s, c in enumerate(counts))


def loop_gain_accepted(g):
    """A software LOOP_GAIN write is accepted for abs(g) from 1/4 to 2."""
    mag2 = g[0] * g[0] + g[1] * g[1]
    return 1 << 24 <= mag2 <= 1 << 30


def visit_length(visit, enabled):
    """VISIT clamped to 2..Vmax, Vmax = 16 / enabled sub-bands, at most 15."""
    return min(max(visit, 2), min(15, 16 // enabled))


# ---------------------------------------------------------------------------
# RESIDUAL COMPARES
# ---------------------------------------------------------------------------
# res and energy are the 48-bit unsigned RES_POWER and REF_ENERGY of one
# capture, margin is RB_MARGIN. Products are exact.


def grown(res_new, energy_new, res_old, energy_old, margin):
    """Check fails, or a settled sub-band rose: res_new E_old > (1 + margin) res_old E_new."""
    return (res_new * energy_old) << MARGIN_FRAC > ((1 << MARGIN_FRAC) + margin) * res_old * energy_new


def lowered(res_new, energy_new, res_old, energy_old):
    """Strictly lower normalized residual, which lets the step recover."""
    return res_new * energy_old < res_old * energy_new


# ---------------------------------------------------------------------------
# STEP CONTROL
# ---------------------------------------------------------------------------


def step_shift(k, measured, probe_shift):
    """Shift of MU used for a step: the probe shift until the first kept
    measurement."""
    return k if measured else max(k, probe_shift)


def step_mu(mu, shift):
    return mu >> shift


def shrink(shift_used, step_max):
    """One more than the shift of the step that failed."""
    return min(shift_used + 1, step_max)


def recover(k):
    return max(k - 1, 0)


# ---------------------------------------------------------------------------
# GAIN MEASUREMENT
# ---------------------------------------------------------------------------


def bank_step(active, inactive):
    """s = c_act - c_inact as integers at 2^-(14 + E), E the larger shift.

    A bank is (mantissas I, mantissas Q, shift). The set with the smaller
    shift is moved up to the larger one, which is exact.
    """
    (ai, aq, ea), (ii, iq, ei) = active, inactive
    e = max(ea, ei)
    sa, si = e - ea, e - ei
    s = [((ai[n] << sa) - (ii[n] << si), (aq[n] << sa) - (iq[n] << si)) for n in range(NCOEF)]
    return s, e


def measure_gain(active, inactive, delta, delta_exp, gain, mu, shift_used, measured):
    """Gain along the pending step, from the new fit of the check slot.

    active, inactive: the two banks of the sub-band; delta: 12 (I, Q)
    integers, the new fit is delta 2^-delta_exp; gain: g (I, Q) in Q2.14 used
    for the step; mu: MU (Q1.15) and shift_used the shift of the step;
    measured: m. Returns (accepted, g_new, reason) with g_new in Q2.14
    rounded half away from zero and saturated, computed exactly.
    """
    s, e = bank_step(active, inactive)
    scale_s = 1 << (COEF_FRAC + e)                          # s = s_int / scale_s
    scale_d = mu << (delta_exp + COEF_FRAC + e)             # d = d_int / scale_d
    gi, gq = gain

    # d = delta + (g 2^shift / MU) s, with g 2^shift / MU = 2^(shift + 1) g_int / MU_int
    d = []
    for (di, dq), (si, sq) in zip(delta, s):
        pi = gi * si - gq * sq
        pq = gi * sq + gq * si
        d.append(((di * mu << (COEF_FRAC + e)) + (pi << (delta_exp + 1 + shift_used)),
                  (dq * mu << (COEF_FRAC + e)) + (pq << (delta_exp + 1 + shift_used))))

    # num = s^H d, den = s^H s, dd = d^H d, each times its scale
    num_i = sum(si * di + sq * dq for (si, sq), (di, dq) in zip(s, d))
    num_q = sum(si * dq - sq * di for (si, sq), (di, dq) in zip(s, d))
    den = sum(si * si + sq * sq for si, sq in s)
    dd = sum(di * di + dq * dq for di, dq in d)
    num2 = num_i * num_i + num_q * num_q

    # step norm squared den 2^-2(14 + e) under 2^-24
    if mu == 0 or den < 1 << (2 * (COEF_FRAC + e) + STEP_NORM2_MIN_LOG2):
        return False, gain, "small step"
    if num2 * QUALITY_DEN < den * dd:
        return False, gain, "change not along the step"

    # g_new = num / den = num_int scale_s / (scale_d den)
    g2 = Fraction(num2 * scale_s * scale_s, scale_d * scale_d * den * den)
    if not GAIN_MIN2 <= g2 <= GAIN_MAX2:
        return False, gain, "magnitude"
    if measured and num_i * gi + num_q * gq <= 0:
        return False, gain, "turn"
    unit = Fraction(scale_s << GAIN_FRAC, scale_d * den)
    g_new = (sat(round_half_away(num_i * unit), 16), sat(round_half_away(num_q * unit), 16))
    return True, g_new, "kept"


def step_factor(mu_step, gain):
    """a = mu conj(g) / abs(g)^2, rounded once per component to 2^-24, half
    away from zero; mu_step is MU >> shift."""
    gi, gq = gain
    mag2 = gi * gi + gq * gq
    if mag2 == 0:
        raise ValueError("loop gain of zero has no step factor")
    k = Fraction(mu_step, 2 * mag2)       # mu 2^-15 and g 2^-14 leave a factor 1/2
    one = 1 << FACTOR_FRAC
    return Fraction(round_half_away(k * gi * one), one), Fraction(round_half_away(-k * gq * one), one)


def coef_shift_exact(c):
    """Mantissas, shift and fit of c (12 complex Fraction pairs), as the
    specification's solve and update section writes c_new. A set that does
    not fit 16 bits at shift 0 is returned saturated with fits False, which
    the solver ends with SOLVE_FAIL."""
    parts = [v for pair in c for v in pair]
    fits = False
    for e in range(COEF_EXP_MAX, -1, -1):
        r = [round_half_away(v * (1 << (COEF_FRAC + e))) for v in parts]
        if all(-32768 <= v <= 32767 for v in r):
            fits = True
            break
    r = [sat(v, 16) for v in r]
    return [r[2 * n] for n in range(NCOEF)], [r[2 * n + 1] for n in range(NCOEF)], e, fits


def update(active, delta, delta_exp, mu_step, gain):
    """c_new = c_act - a delta with the rounded a, exact, then written as
    mantissas and shift. A result equal to the active bank is a HOLD."""
    ai, aq, ea = active
    ar, aim = step_factor(mu_step, gain)
    c = []
    for n in range(NCOEF):
        ci = Fraction(ai[n], 1 << (COEF_FRAC + ea))
        cq = Fraction(aq[n], 1 << (COEF_FRAC + ea))
        di = Fraction(delta[n][0], 1 << delta_exp)
        dq = Fraction(delta[n][1], 1 << delta_exp)
        c.append((ci - (ar * di - aim * dq), cq - (ar * dq + aim * di)))
    return coef_shift_exact(c)


def norm_exceeded(mant_i, mant_q, exp, norm_bound):
    total = sum(a * a + b * b for a, b in zip(mant_i, mant_q))
    return total > (norm_bound << (4 + 2 * exp))


# ---------------------------------------------------------------------------
# SUB-BAND AND CHAIN STATE
# ---------------------------------------------------------------------------


class SubbandState:
    def __init__(self, loop_gain, measured):
        self.reset(loop_gain, measured)

    def reset(self, loop_gain, measured):
        self.gain = loop_gain
        self.k = 0
        self.measured = measured
        self.settled = 0
        self.stale = 0
        self.visits = 0
        self.fail_cnt = 0
        self.provisional = 0
        self.res_old = None            # (res, energy) of the pending step or the baseline


class SlotInput:
    """What one slot of the chain's sub-band delivers to the decision.

    res, energy: this capture's RES_POWER and REF_ENERGY. gain: result of
    measure_gain for a check slot, (accepted, g_new). solve: OUT_UPDATE,
    OUT_HOLD, OUT_SOLVE_FAIL or OUT_NORM_FAIL for the new step. fault: a
    fault outcome of the slot, or None.
    """

    def __init__(self, res, energy, gain=None, solve=OUT_UPDATE, fault=None):
        self.res = res
        self.energy = energy
        self.gain = gain
        self.solve = solve
        self.fault = fault


class LoopChain:
    """Decisions of one chain's loop control, slot by slot."""

    def __init__(self, subband_enable=0xF, loop_ctrl=LOOP_CTRL_RESET, mu=0x4000, margin=0x4000,
                 mon_margin=MON_MARGIN_RESET, fail_limit=4, loop_gain=None):
        self.enable = subband_enable
        self.ctrl = loop_ctrl_fields(loop_ctrl)
        self.mu = mu
        self.margin = margin
        self.mon_margin = mon_margin
        self.fail_limit = fail_limit
        self.loop_gain = list(loop_gain or [(GAIN_ONE, 0)] * NSB)
        self.sb = [SubbandState(self.loop_gain[s], self._m0()) for s in range(NSB)]
        self.order = [s for s in range(NSB) if subband_enable >> s & 1]
        if not self.order:
            raise ValueError("no enabled sub-band")
        self.length = visit_length(self.ctrl["visit"], len(self.order))
        self.visit_index = 0
        self.slot_in_visit = 0
        self.quarantined = False
        self.adapt_cnt = 0             # adaptation slots, ADAPT_CNT
        self.updates = 0               # UPDATE outcomes, as UPDATE_CNT counts them

    def _m0(self):
        return 0 if self.ctrl["gain_est_en"] else 1

    def current(self):
        return self.order[self.visit_index % len(self.order)]

    def shift(self, s):
        st = self.sb[s]
        return step_shift(st.k, st.measured, self.ctrl["probe_shift"])

    def step(self, s):
        return step_mu(self.mu, self.shift(s))

    def _end_visit(self):
        self.visit_index += 1
        self.slot_in_visit = 0

    def _on_air_changed(self, s):
        for o in self.order:
            if o != s:
                self.sb[o].stale = 1

    def _fail(self, st):
        st.fail_cnt = min(st.fail_cnt + 1, FAIL_CNT_MAX)
        if st.fail_cnt >= self.fail_limit:
            self.quarantined = True

    def slot(self, x):
        """One owned slot; returns (sub-band, outcome)."""
        if self.quarantined:
            raise ValueError("a quarantined chain owns no slot")
        s = self.current()
        outcome = self._decide(s, self.sb[s], x)
        if outcome in ADAPTATION:
            self.adapt_cnt += 1
        if outcome == OUT_UPDATE:
            self.updates += 1
        return s, outcome

    def _decide(self, s, st, x):
        j = self.slot_in_visit
        fault = x.fault
        if fault is not None and fault not in COUNTED_FAULTS and fault not in UNCOUNTED_FAULTS:
            raise ValueError(f"outcome {fault} is not a fault")

        # monitor slot of a settled sub-band
        if j == 0 and st.settled:
            if fault is not None:
                if fault in COUNTED_FAULTS:
                    self._fail(st)
                self._end_visit()
                return fault
            if st.stale:
                st.res_old = (x.res, x.energy)
                st.stale = 0
            elif grown(x.res, x.energy, *st.res_old, self.mon_margin):
                st.settled = 0
                return self._active(s, st, x, j)
            st.fail_cnt = 0
            self._end_visit()
            return OUT_CONFIRM
        return self._active(s, st, x, j)

    def _active(self, s, st, x, j):
        last = j == self.length - 1
        fault = x.fault
        passed = False

        # check of the pending step
        if st.provisional:
            used = self.shift(s)
            if fault in COUNTED_FAULTS:
                self._flip_back(s, st)
                self._fail(st)
                return self._after(s, st, last, OUT_ROLLBACK, st.res_old)
            if fault is not None:
                if last:
                    self._flip_back(s, st)
                    return self._after(s, st, last, fault, st.res_old)
                return self._after(s, st, last, fault, None)
            if self.ctrl["gain_est_en"] and x.gain is not None and x.gain[0]:
                st.gain = x.gain[1]
                st.measured = 1
            r_old, e_old = st.res_old
            if grown(x.res, x.energy, r_old, e_old, self.margin):
                st.k = shrink(used, self.ctrl["step_max"])
                self._flip_back(s, st)
                self._fail(st)
                return self._after(s, st, last, OUT_ROLLBACK, st.res_old)
            st.provisional = 0
            st.fail_cnt = 0
            passed = True
            if lowered(x.res, x.energy, r_old, e_old):
                st.k = recover(st.k)
        elif fault is not None:
            if fault in COUNTED_FAULTS:
                self._fail(st)
            return self._after(s, st, last, fault, None)

        kept = (x.res, x.energy)
        if last:
            return self._after(s, st, last, OUT_CONFIRM if passed else OUT_HOLD, kept)

        # new step
        if x.solve == OUT_HOLD:
            return self._after(s, st, last, OUT_HOLD, kept)
        if x.solve != OUT_UPDATE:
            st.k = shrink(self.shift(s), self.ctrl["step_max"])
            self._fail(st)
            return self._after(s, st, last, x.solve, kept)
        st.provisional = 1
        st.res_old = kept
        self._on_air_changed(s)
        return self._after(s, st, last, OUT_UPDATE, kept)

    def _flip_back(self, s, st):
        st.provisional = 0
        self._on_air_changed(s)

    def _after(self, s, st, last, outcome, kept):
        if not last:
            self.slot_in_visit += 1
            return outcome
        st.visits = min(st.visits + 1, VISITS_MAX)
        if self.ctrl["settle_en"] and st.visits >= self.ctrl["rounds"]:
            if kept is None:
                raise ValueError("a visit ending in a fault with nothing pending has no defined "
                                 "baseline")
            st.settled = 1
            st.stale = 0
            st.res_old = kept
        self._end_visit()
        return outcome

    def reconfigure(self, pair):
        """A commit that changes the pair's NCO word, taps or REGEN_OFFSET.
        The other pair's pending update is flipped back, not counted."""
        for s in range(NSB):
            st = self.sb[s]
            if PAIR_OF_SB[s] == pair:
                st.reset(self.loop_gain[s], self._m0())
            else:
                st.provisional = 0
                st.stale = 1
        self.visit_index = 0
        self.slot_in_visit = 0

    def write_loop_gain(self, s, g):
        """LOOP_GAIN[S] taken at a visit boundary; False if the write is refused."""
        if not loop_gain_accepted(g):
            return False
        self.loop_gain[s] = g
        self.sb[s].gain = g
        self.sb[s].measured = 1
        return True

    def registers(self):
        return {
            "LOOP_GAIN_EST": [gain_word(self.sb[s].gain) for s in range(NSB)],
            "LOOP_STATUS": loop_status_word([st.settled for st in self.sb], [st.measured for st in self.sb],
                                            [st.k for st in self.sb]),
            "FAIL_CNT": fail_cnt_word([st.fail_cnt for st in self.sb]),
            "ADAPT_CNT": self.adapt_cnt,
        }
