from math import isqrt

import numpy as np

import fuj_model as fm
from fuj_model import check_width, rnd, sat

N_STAGES = 2
PULSE_TAPS = 29
PULSE_CENTRE = 14
RSQ_FIRST = 64
RSQ_LAST = 255
Q_CLAMP = (1 << 31) - 1


# ---------------------------------------------------------------------------
# RECIPROCAL SQUARE ROOT TABLE
# ---------------------------------------------------------------------------


def rsq_entry(i):
    """round(2^18.5 / sqrt(i + 0.5)), half away from zero, in integers.

    r is the largest integer with (2r - 1)^2 (2i + 1) <= 2^40, which is the
    same as r - 0.5 <= 2^18.5 / sqrt(i + 0.5).
    """
    t = isqrt((1 << 40) // (2 * i + 1))
    return (t + 1) // 2


def rsq_table():
    """Array of 256 entries; only indices 64..255 are defined, the rest are zero."""
    table = np.zeros(RSQ_LAST + 1, dtype=np.int64)
    for i in range(RSQ_FIRST, RSQ_LAST + 1):
        table[i] = rsq_entry(i)
    return table


RSQ = rsq_table()


# ---------------------------------------------------------------------------
# ONE STAGE
# ---------------------------------------------------------------------------


def peaks(q, thresh):
    """Boolean peak flags of the squared magnitudes q; zero before and after the sequence."""
    prev = np.concatenate([[0], q[:-1]])
    nxt = np.concatenate([q[1:], [0]])
    return (q > thresh * thresh) & (q > prev) & (q >= nxt)


def rnd0(v, s):
    """rnd with a shift of 0 taken as the identity."""
    return v if s == 0 else rnd(v, s)


def gain(q, thresh):
    """gq for one peak with squared magnitude q (Python ints)."""
    qc = min(int(q), Q_CLAMP)
    e = 0
    while (qc << (2 * e)) < (1 << 29):
        e += 1
    qn = qc << (2 * e)
    r = int(RSQ[qn >> 23])
    tq = rnd0(int(thresh) * r, 15 - e)
    return min(max(32768 - tq, 0), 32767)


def cfr_stage(vI, vQ, thresh, pulse_I, pulse_Q, bypass):
    """One stage over a whole sequence from sample 0; returns (yI, yQ) int64.

    Samples after the end of the arrays are taken as zero, which is what an
    input that ends in idle beats gives.
    """
    vI = np.asarray(vI, dtype=np.int64)
    vQ = np.asarray(vQ, dtype=np.int64)
    check_width(vI, 16, "CFR input I")
    check_width(vQ, 16, "CFR input Q")
    if bypass:
        return vI.copy(), vQ.copy()
    hI = np.asarray(pulse_I, dtype=np.int64)
    hQ = np.asarray(pulse_Q, dtype=np.int64)
    if hI.size != PULSE_TAPS or hQ.size != PULSE_TAPS:
        raise ValueError("a pulse has 29 taps")
    check_width(hI, 16, "pulse I")
    check_width(hQ, 16, "pulse Q")
    if not 0 <= thresh <= 32767:
        raise ValueError("threshold outside 0..32767")

    N = vI.size
    q = vI * vI + vQ * vQ
    at = np.flatnonzero(peaks(q, thresh))
    gq = np.array([gain(q[n], thresh) for n in at], dtype=np.int64)
    wI = rnd(gq * vI[at], 15)
    wQ = rnd(gq * vQ[at], 15)

    PI = np.zeros(N, dtype=np.int64)
    PQ = np.zeros(N, dtype=np.int64)
    for k in range(PULSE_TAPS):
        n = at + k - PULSE_CENTRE
        keep = (n >= 0) & (n < N)
        np.add.at(PI, n[keep], (wI * hI[k] - wQ * hQ[k])[keep])
        np.add.at(PQ, n[keep], (wI * hQ[k] + wQ * hI[k])[keep])
    yI = sat(rnd((vI << 15) - PI, 15), 16)
    yQ = sat(rnd((vQ << 15) - PQ, 15), 16)
    return yI, yQ


def cfr(vI, vQ, ctrl, thresholds, pulses_I, pulses_Q):
    """Both stages; ctrl bit t bypasses stage t."""
    yI, yQ = vI, vQ
    for t in range(N_STAGES):
        yI, yQ = cfr_stage(yI, yQ, thresholds[t], pulses_I[t], pulses_Q[t], (ctrl >> t) & 1)
    return yI, yQ


def cfr_peaks(vI, vQ, thresh):
    """Sample indices that a stage with this threshold treats as peaks."""
    vI = np.asarray(vI, dtype=np.int64)
    vQ = np.asarray(vQ, dtype=np.int64)
    return np.flatnonzero(peaks(vI * vI + vQ * vQ, thresh))


# ---------------------------------------------------------------------------
# SETTINGS FROM REGISTER WORDS
# ---------------------------------------------------------------------------


def pulse_from_words(words):
    """CFR_PULSE words {Q, I} to (I, Q) lists of signed ints."""
    def s16(v):
        v &= 0xFFFF
        return v - 0x10000 if v & 0x8000 else v
    return [s16(w) for w in words], [s16(w >> 16) for w in words]


def cfr_settings(s, vI, vQ):
    """cfr() with a settings dict like fuj_model.default_cfr_settings()."""
    return cfr(vI, vQ, s["ctrl"], s["thresh"], s["pulse_I"], s["pulse_Q"])


# ---------------------------------------------------------------------------
# FORWARD PATH WITH THE CFR
# ---------------------------------------------------------------------------


def forward_beats_cfr(tdata, cfr_regimes=None, regimes=None, coef_timeline=None, fifth_en=1):
    """Chain output beats and saturation flags of a CFR_EN = 1 build.

    cfr_regimes: list of (b0, settings) sorted by b0, the first at beat 0.
    Each regime runs over the whole input and supplies the beats from its b0
    to the next one; the beats within fm.CFR_WINDOW of a later b0 are unspecified.
    """
    if cfr_regimes is None:
        cfr_regimes = [(0, fm.default_cfr_settings())]
    d = np.asarray(tdata, dtype=np.uint64)
    xI, xQ = fm.unpack_beats(d)
    n_beats = d.size
    out = np.zeros(n_beats, dtype=np.uint64)
    flag = np.zeros(n_beats, dtype=bool)
    starts = [b0 for b0, _ in cfr_regimes] + [n_beats]
    for (b0, st), b1 in zip(cfr_regimes, starts[1:]):
        lo, hi = min(b0, n_beats), min(b1, n_beats)
        if hi <= lo:
            continue
        yI, yQ = cfr_settings(st, xI, xQ)
        e, f = fm.forward_beats(fm.pack_beats(yI, yQ), regimes, coef_timeline, fifth_en)
        out[lo:hi] = e[lo:hi]
        flag[lo:hi] = f[lo:hi]
    return out, flag
