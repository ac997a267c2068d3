import argparse
import json
import os
import sys
import time

import numpy as np
from scipy.signal import remez

import aclr as aclr_meas
import fuj_model as fm
import gen_carrier
import orx_model
import pa_model

FS = 921.6e6
FS_SB = FS / fm.DECIM
SB_ORDER = (fm.SB_L3, fm.SB_U3, fm.SB_L5, fm.SB_U5)
UPPER = (False, True, False, True)

# SLOT TIMING
# One chain owns every slot, so slots of the chain follow each other at the
# slot length. Retune and reference start fall on sub-band boundaries.
SLOT_CYCLES = 40960
SLOT_SAMPLES = 2 * SLOT_CYCLES
RETUNE_AT = 64                 # full-rate samples after the slot start
SETTLE = 64                    # ORX_SETTLE, clk_obs cycles
REF_GAP = 8                    # sub-band samples from settle to reference start
REF_SAMPLES = 8192             # full-rate reference samples
REGEN_WARMUP = 8               # regenerated samples discarded
WARM = 1024                    # chain samples simulated ahead of the retune

# REGISTER VALUES
RB_MARGIN = 0x4000             # 0.25
FAIL_LIMIT = 4
MAX_LOSS = 1.0                 # dB, stability requirement from update 16 to 64

# ADOPTED FORWARD PATH
PROPOSAL_TAPS = 32             # XTAP and ITAP
PROPOSAL_RTAPS = 96            # region filter
PROPOSAL_PASS = 80e6           # extractor and interpolator pass edge, both pairs
PROPOSAL_STOP3 = 120e6
PROPOSAL_STOP5 = 130e6
PROPOSAL_RPASS = 45e6
PROPOSAL_MU = 0x2000           # 0.25

# SPECIFICATION BEFORE THE ADOPTED FORWARD PATH
LEGACY_TAPS = 16
LEGACY_RTAPS = 48

# LOOP CONTROL
GAIN_MIN2 = 1.0 / 16           # measured gain accepted for 1/4 <= abs(g) <= 2
GAIN_MAX2 = 4.0
GAIN_QUALITY = 1.0 / 4
VISIT = 4                      # slots per visit of a sub-band
PROBE_SHIFT = 2                # step MU >> 2 until the first gain measurement
STEP_MAX = 3
SETTLE_SHIFT = -1              # negative: every visit settles its sub-band
MON_MARGIN = 0x8000            # 0.5, rise that resumes a settled sub-band

# ORX GAIN PER SUB-BAND
# The fifth-order sub-bands hold no carrier, so the ORx runs 18 dB hotter there.
ORX_GAIN = (1.0, 1.0, 8.0, 8.0)


def freq_word(hz):
    return int(round(hz / FS * 2 ** 32)) & fm.MASK32


# ---------------------------------------------------------------------------
# FILTER DESIGN
# ---------------------------------------------------------------------------


def quantize_half(h, gain, frac_bits):
    """First half of a symmetric filter's taps at the given DC gain."""
    h = np.asarray(h, dtype=np.float64)
    h = 0.5 * (h + h[::-1])
    h = h / h.sum() * gain
    half = np.round(h[:h.size // 2] * (1 << frac_bits)).astype(np.int64)
    return [int(v) for v in half]


def xtap_design(pass_hz, stop_hz, stop_weight):
    h = remez(fm.NTAPS, [0, pass_hz, stop_hz, FS / 2], [1, 0], weight=[1, stop_weight], fs=FS)
    return quantize_half(h, 1.0, 15)


def itap_design(pass_hz, stop_hz, stop_weight):
    h = remez(fm.NTAPS, [0, pass_hz, stop_hz, FS / 2], [1, 0], weight=[1, stop_weight], fs=FS)
    return quantize_half(h, 4.0, 14)


def rtap_design(pass_hz, stop_hz, stop_weight):
    h = remez(2 * fm.RTAPS, [0, pass_hz, stop_hz, FS_SB / 2], [1, 0],
              weight=[1, stop_weight], fs=FS_SB)
    return quantize_half(h, 1.0, 15)


def region_filter(rtap, xI, xQ):
    """Bit-exact 48-tap region filter, zero history before the first sample."""
    h = np.concatenate([rtap, rtap[::-1]]).astype(np.int64)
    out = []
    for v in (xI, xQ):
        acc = np.convolve(np.asarray(v, dtype=np.int64), h)[:len(v)]
        out.append(fm.sat(fm.rnd(acc, 15), 16))
    return out[0], out[1]


# ---------------------------------------------------------------------------
# OBSERVATION FRONT
# ---------------------------------------------------------------------------


def effective_gain(norm_gain, theta_index, upper):
    """NORM_GAIN[S] rotated by the latched phase, Q2.14."""
    s, c = fm.nco_sincos(np.int64(theta_index) << 20)
    s, c = int(s), int(c)
    NI, NQ = norm_gain
    if upper:
        gI = fm.sat(fm.rnd(NI * c + NQ * s, 15), 16)
        gQ = fm.sat(fm.rnd(NQ * c - NI * s, 15), 16)
    else:
        gI = fm.sat(fm.rnd(NI * c - NQ * s, 15), 16)
        gQ = fm.sat(fm.rnd(NQ * c + NI * s, 15), 16)
    return int(gI), int(gQ)


def normalize(xI, xQ, g):
    gI, gQ = g
    eI = fm.sat(fm.rnd(xI * gI - xQ * gQ, 14), 16)
    eQ = fm.sat(fm.rnd(xI * gQ + xQ * gI, 14), 16)
    return eI, eQ


def q214(z):
    v = (int(np.round(z.real * 2 ** 14)), int(np.round(z.imag * 2 ** 14)))
    if max(abs(v[0]), abs(v[1])) >= 1 << 15:
        raise ValueError("normalization gain outside Q2.14")
    return v


# ---------------------------------------------------------------------------
# EXPERIMENT: CENTRED BASIS
# ---------------------------------------------------------------------------


def centre_basis(carrier, orthogonal=False):
    """Replace the model's basis generator for this run.

    Centred: b_k - B_k x, with B_k (Q3.12) the projection of the specified
    b_k on x for the carrier, so each term loses its linear in-band part.
    Orthogonal: each term also loses its projection on the lower centred
    terms (Gram-Schmidt in the order x, b1, b2, b3). The terms keep their
    content in the fifth-order regions, and in the third-order regions they
    span the same space, so the loop sees equivalent regressors.
    """
    xi, xq = gen_carrier.read_hex(carrier)
    spec_basis = fm.basis
    raw = spec_basis(xi, xq)

    def project(t, ref):
        energy = float(np.sum(ref[0] * ref[0] + ref[1] * ref[1]))
        return int(round(float(np.sum(t[0] * ref[0] + t[1] * ref[1])) / energy * 4096))

    def reduce(t, refs, gains):
        vI, vQ = t[0].copy(), t[1].copy()
        for (rI, rQ), g in zip(refs, gains):
            vI = vI - fm.rnd(g * rI, 12)
            vQ = vQ - fm.rnd(g * rQ, 12)
        return fm.sat(vI, 16), fm.sat(vQ, 16)

    table = []
    done = [(xi, xq)]
    for t in raw:
        refs = done if orthogonal else done[:1]
        gains = []
        work = t
        for r in refs:
            gains.append(project(work, r))
            work = reduce(work, [r], gains[-1:])
        table.append(gains)
        done.append(work)
    kind = "orthogonal" if orthogonal else "centred"
    print(f"EXPERIMENT: {kind} basis, gains (Q3.12) {table}")

    def modified(xI, xQ):
        terms = spec_basis(xI, xQ)
        out = [(xI, xQ)]
        for t, gains in zip(terms, table):
            refs = out if orthogonal else out[:1]
            work = t
            for r, g in zip(refs, gains):
                work = reduce(work, [r], [g])
            out.append(work)
        return out[1:]

    fm.basis = modified


# ---------------------------------------------------------------------------
# FORWARD PATH WITH OTHER BASIS TERMS
# ---------------------------------------------------------------------------

TERM_NAMES = ("b1", "b2", "b3", "ub1", "ub2", "ss", "so", "sp")


def envelope_terms(u, y, centre):
    """u b1 and u b2 at the sub-band rate: u at the centre tap of each output.

    u is the basis generator's 4 abs(x)^2 (Q3.12). abs(x)^2 is band-limited to
    twice the carrier half-width, under the sub-band Nyquist rate, so taking
    every fourth sample needs no filter.
    """
    m = np.arange(y[0][0].size)
    n = 4 * m + 3 - centre
    uc = np.where((n >= 0) & (n < u.size), u[np.clip(n, 0, u.size - 1)], 0)
    out = []
    for k in (0, 1):
        yI, yQ = y[k]
        out.append((fm.sat(fm.rnd(uc * yI, 12), 16), fm.sat(fm.rnd(uc * yQ, 12), 16)))
    return out


def cmul12(a, b, conj_b=False):
    """sat(rnd(a b, 12), 16) of two sub-band streams, b conjugated if asked."""
    (aI, aQ), (bI, bQ) = a, b
    if conj_b:
        bQ = -bQ
    return (fm.sat(fm.rnd(aI * bI - aQ * bQ, 12), 16), fm.sat(fm.rnd(aI * bQ + aQ * bI, 12), 16))


def spill_terms(envelope, square, z, sb, lag):
    """Spill of the third-order correction into fifth-order sub-band sb.

    Same side: abs(x)^2 times the same-side third-order output (L3 into L5).
    Opposite side: x^2 times the conjugate of the other third-order output (U3
    into L5). abs(x)^2 and x^2 are taken through the same-side third-order
    mixer and extractor. The third-order outputs arrive lag sub-band samples
    late, so the whole product is delayed by lag.
    """
    same, other = sb - 2, 3 - sb
    ss = cmul12(envelope[same], z[same])
    so = cmul12(square[same], z[other], conj_b=True)
    sp = (fm.sat(ss[0] + fm.rnd(so[0], 1), 16), fm.sat(ss[1] + fm.rnd(so[1], 1), 16))
    return [(fm.lag(t[0], lag), fm.lag(t[1], lag)) for t in (ss, so, sp)]


def forward_terms(xI, xQ, s, coef, terms, spill_lag=1):
    """One chain's forward path with the predistorter terms of each pair chosen
    from TERM_NAMES; otherwise the arithmetic of the forward-path model.
    Coefficients apply to the chosen terms in order, four memory taps each.
    The spill terms (ss, so, sp) exist in the fifth-order pair only."""
    xI = np.asarray(xI, dtype=np.int64)
    xQ = np.asarray(xQ, dtype=np.int64)
    N = xI.size
    M = (N + fm.NTAPS) // fm.DECIM + 2
    n = np.arange(N, dtype=np.int64)
    b_terms = fm.basis(xI, xQ)
    u = fm.satu(fm.rnd(xI * xI + xQ * xQ, 16), 16)
    sqI = fm.sat(fm.rnd(xI * xI - xQ * xQ, 16), 16)
    sqQ = fm.sat(fm.rnd(2 * xI * xQ, 16), 16)
    centre = (fm.NTAPS - 1) // 2 + 1
    internals = {"b": b_terms, "y": {}, "z": {}, "w": {}, "sc": {}}
    r_list = []
    envelope, square, z_third = {}, {}, {}
    for pair in range(2):
        ph = fm.nco_phase(n, s["n0"][pair], s["freq"][pair])
        sn, cs = fm.nco_sincos(ph)
        w = {}
        for sb in (2 * pair, 2 * pair + 1):
            taps = fm.sym_taps(s["xtap"][sb])

            def extract(tI, tQ):
                vU, vL = fm.mix(tI, tQ, sn, cs)
                v = vU if sb % 2 else vL
                return fm.decimate(v[0], taps, M), fm.decimate(v[1], taps, M)

            y = [extract(bI, bQ) for bI, bQ in b_terms]
            y += envelope_terms(u, y, centre)
            if pair == 0:
                envelope[sb] = extract(u, u * 0)
                square[sb] = extract(sqI, sqQ)
                y += [y[0]] * 3
            else:
                y += spill_terms(envelope, square, z_third, sb, spill_lag)
            chosen = [y[TERM_NAMES.index(t)] for t in terms[pair]]
            CI = np.tile(np.asarray(coef[sb][0], dtype=np.int64), (M, 1))
            CQ = np.tile(np.asarray(coef[sb][1], dtype=np.int64), (M, 1))
            zI, zQ = fm.predistort(chosen, CI, CQ, np.full(M, coef[sb][2]))
            if s["bypass"]:
                zI, zQ = zI * 0, zQ * 0
            itaps = fm.sym_taps(s["itap"][sb])
            w[sb] = (fm.interpolate(zI, itaps, N), fm.interpolate(zQ, itaps, N))
            internals["y"][sb] = chosen
            internals["z"][sb] = (zI, zQ)
            if pair == 0:
                z_third[sb] = (zI, zQ)
        r_list.append(fm.upshift(w[2 * pair], w[2 * pair + 1], sn, cs))
    yI, yQ, flag = fm.combine(xI, xQ, r_list)
    return yI, yQ, flag, internals


def forward_ideal(xI, xQ, s, coef, terms, edge, inner=None):
    """Double-precision forward path with brick-wall sub-band filters.

    The terms are formed, mixed and band-limited to +-edge around each
    sub-band centre by FFT over the whole block, decimated on the chain's
    grid, predistorted without rounding and brought back through the same
    brick wall. For study only: the result depends on the block, so the
    block must run well past the measured samples on both sides.
    """
    x = (np.asarray(xI) + 1j * np.asarray(xQ)) / 32768.0
    N = x.size
    n = np.arange(N)
    u = 4.0 * np.abs(x) ** 2
    b = [u * x, u * u * x, u * u * u * x]
    f = np.fft.fftfreq(N, 1.0 / FS)
    mask = np.abs(f) <= edge
    M = N // fm.DECIM
    centre = (n[3::4][:M]).astype(int)
    internals = {"y": {}}
    r = np.zeros(N, dtype=np.complex128)
    for pair in range(2):
        phi = 2 * np.pi * ((n - s["n0"][pair]) * s["freq"][pair] % 2 ** 32) / 2 ** 32
        for sb in (2 * pair, 2 * pair + 1):
            rot = np.exp(-1j * phi) if sb % 2 else np.exp(1j * phi)
            if inner is not None:
                # the carrier lies above a lower sub-band and below an upper one
                toward = -f if sb % 2 else f
                mask = (toward <= inner) & (toward >= -edge)
            y = [np.fft.ifft(np.fft.fft(t * rot) * mask)[centre] for t in b]
            y += [u[centre] * y[0], u[centre] * y[1]]
            chosen = [y[TERM_NAMES.index(t)] for t in terms[pair]]
            c = fm.coef_value(*coef[sb])
            c = c * (0 if s["bypass"] else 1)
            z = np.zeros(M, dtype=np.complex128)
            for k, yk in enumerate(chosen):
                for d in range(fm.NMEM):
                    z[d:] += c[k * fm.NMEM + d] * yk[:M - d]
            zu = np.zeros(N, dtype=np.complex128)
            zu[centre] = 4 * z
            w = np.fft.ifft(np.fft.fft(zu) * mask)
            r += w * np.conj(rot)
            internals["y"][sb] = chosen
    y = x + r
    return np.round(y.real * 32768), np.round(y.imag * 32768), None, internals


# ---------------------------------------------------------------------------
# CLOSED LOOP
# ---------------------------------------------------------------------------


class Loop:
    def __init__(self, a):
        self.a = a
        xi, xq = gen_carrier.read_hex(a.carrier)
        self.xI, self.xQ = xi, xq
        self.period = xi.size
        self.terms = None
        self.newton = None
        self.secant = [None] * fm.NSB
        self.gain = [1.0] * fm.NSB
        if a.terms3 or a.terms5:
            self.terms = ((a.terms3 or "b1,b2,b3").split(","), (a.terms5 or "b1,b2,b3").split(","))
        self.freq = [freq_word(a.f3), freq_word(a.f5 if a.f5 else 2 * a.f3)]
        xtap = [xtap_design(a.x_pass, a.x_stop, a.x_weight),
                xtap_design(a.x_pass, a.x5_stop, a.x5_weight)]
        itap = [itap_design(a.i_pass, a.i_stop, a.i_weight),
                itap_design(a.i_pass, a.i5_stop, a.i5_weight)]
        self.rtap = [rtap_design(a.r3_pass, a.r3_stop, a.r_weight),
                     rtap_design(a.r5_pass, a.r5_stop, a.r_weight)]
        self.settings = fm.default_fwd_settings()
        self.settings["freq"] = list(self.freq)
        self.settings["xtap"] = [list(xtap[fm.PAIR_OF_SB[sb]]) for sb in range(fm.NSB)]
        self.settings["itap"] = [list(itap[fm.PAIR_OF_SB[sb]]) for sb in range(fm.NSB)]
        # mantissas and shift of the active bank of every sub-band
        self.coef = [(np.zeros(fm.NCOEF, dtype=np.int64), np.zeros(fm.NCOEF, dtype=np.int64), 0)
                     for _ in range(fm.NSB)]
        self.previous = [None] * fm.NSB
        self.provisional = [False] * fm.NSB
        self.res_old = [None] * fm.NSB
        self.updates = [0] * fm.NSB
        self.outcomes = []

        # loop control state, software gain LOOP_GAIN[S] = 1
        self.gain_sw = [1.0 + 0j] * fm.NSB
        self.ghat = [None] * fm.NSB
        self.kstep = [0] * fm.NSB
        self.measured = [0] * fm.NSB
        self.settled = [False] * fm.NSB
        self.visits = [0] * fm.NSB
        self.base = [None] * fm.NSB
        self.commits = [0, 0]          # commits of each pair
        self.base_commits = [0] * fm.NSB
        self.reset_control(range(fm.NSB))

        # PA from its parameter file, drive set on the carrier without DPD
        self.pa = pa_model.read_file(a.pa_file)
        if a.pa_memoryless:
            for k in (1, 3, 5):
                self.pa.coef[(k, 0)] = sum(self.pa.coef.pop((k, d)) for d in range(3))
        if a.pa_drive:
            out = self.pa.out * self.pa.drive
            self.pa.drive = a.pa_drive
            self.pa.out = out / a.pa_drive
        y0 = self.chain_output(0, aclr_meas.MEASURE_SAMPLES, bypass=True)
        self.carrier_ref = y0

        # ORx, loop delay and normalization gains
        self.orx = orx_model.ObservationReceiver(delay=a.orx_delay, noise_dbfs=a.orx_noise,
                                                 seed=a.seed)
        self.delay = int(round((self.orx.group_delay + 3 - (fm.NTAPS - 1) / 2) / 4)) + a.orx_delay
        self.norm_gain = []
        for sb in SB_ORDER:
            f = (1 if UPPER[sb] else -1) * self.centre(sb)
            g = self.pa.small_signal_gain(f, y0) * ORX_GAIN[sb]
            self.norm_gain.append(q214(1.0 / g))

    def orx_freq(self, pair):
        """ORx tune of a pair: the region centre with --orx-centre, else the NCO."""
        if self.a.orx_centre:
            return freq_word((pair + 1) * 100e6)
        return self.freq[pair]

    def centre(self, sb):
        return self.freq[fm.PAIR_OF_SB[sb]] / 2 ** 32 * FS

    def window(self, n0, count):
        idx = (n0 + np.arange(count)) % self.period
        return self.xI[idx], self.xQ[idx]

    def forward(self, n0, count, bypass=False):
        """Chain output and internals for chain samples n0 .. n0 + count - 1."""
        xI, xQ = self.window(n0, count)
        s = dict(self.settings, bypass=1 if bypass else 0, b=0,
                 n0=[(-n0) & fm.MASK32, (-n0) & fm.MASK32])
        tl = [[(0, list(ci), list(cq), e)] for ci, cq, e in self.coef]
        if self.a.ideal_filters:
            terms = self.terms or (TERM_NAMES[:3], TERM_NAMES[:3])
            return forward_ideal(xI, xQ, s, self.coef, terms, self.a.ideal_filters,
                                 self.a.ideal_inner)
        if self.terms is not None:
            return forward_terms(xI, xQ, s, self.coef, self.terms, self.a.spill_lag)
        if not self.a.experiment_cascade:
            return fm.forward(xI, xQ, regimes=[s], coef_timeline=tl, return_internals=True)
        zero = [(0, [0] * fm.NCOEF, [0] * fm.NCOEF)]
        third = [tl[sb] if fm.PAIR_OF_SB[sb] == 0 else zero for sb in range(fm.NSB)]
        fifth = [tl[sb] if fm.PAIR_OF_SB[sb] == 1 else zero for sb in range(fm.NSB)]
        yI, yQ, _, inner = fm.forward(xI, xQ, regimes=[s], coef_timeline=third, return_internals=True)
        yI, yQ, flag, outer = fm.forward(yI, yQ, regimes=[s], coef_timeline=fifth,
                                         return_internals=True)
        for sb in (fm.SB_L5, fm.SB_U5):
            inner["y"][sb] = outer["y"][sb]
        return yI, yQ, flag, inner

    def chain_output(self, n0, count, bypass=False):
        if self.a.ideal_filters:
            # one carrier period, measured away from the wrap of the FFT filters
            margin = (self.period - count) // 2
            yI, yQ, _, _ = self.forward(n0 - margin, self.period, bypass)
            return ((yI + 1j * yQ) / 32768.0)[margin:margin + count]
        yI, yQ, _, _ = self.forward(n0 - WARM, count + WARM + 64, bypass)
        y = (yI + 1j * yQ) / 32768.0
        return y[WARM:WARM + count]

    def measure(self, n0=0):
        y = self.chain_output(n0, aclr_meas.MEASURE_SAMPLES)
        return pa_aclr(self.pa, y)

    # SLOT
    def capture(self, index, sb):
        """Region-filtered regenerated terms and error of one slot's capture."""
        a = self.a
        pair = fm.PAIR_OF_SB[sb]
        n_r = (index + a.start_slot) * SLOT_SAMPLES + RETUNE_AT + 4 * a.start_offset
        m_r = n_r // 4
        m_ref = m_r + SETTLE + REF_GAP
        m_first = m_ref + REGEN_WARMUP
        m_end = m_ref + REF_SAMPLES // 4
        j_end = m_end - m_r + self.delay
        n_w0 = n_r - WARM
        n_w1 = n_r + 4 * j_end + 64
        yI, yQ, _, internals = self.forward(n_w0, n_w1 - n_w0)
        pa_out = self.pa((yI + 1j * yQ) / 32768.0)

        # ORx from the retune edge, normalized and region filtered
        self.orx.retune(n_r, self.orx_freq(pair), UPPER[sb], subband=sb, gain=ORX_GAIN[sb])
        if a.orx_clip is not None:
            self.orx.clip_level = a.orx_clip
        oI, oQ, _ = self.orx.samples(pa_out, n_w0, j_end)
        theta = int(fm.nco_phase(n_r, 0, self.freq[pair])) >> 20
        g = effective_gain(self.norm_gain[sb], theta, UPPER[sb])
        eI, eQ = region_filter(self.rtap[pair], *normalize(oI, oQ, g))

        # regenerated terms, region filtered from the first kept sample
        lo, hi = m_first - n_w0 // 4, m_end - n_w0 // 4
        if a.output_reference:
            # terms regenerated from the chain output instead of the CFR output
            s_out = dict(self.settings, bypass=1, b=0,
                         n0=[(-n_w0) & fm.MASK32, (-n_w0) & fm.MASK32])
            if self.terms is not None:
                internals = forward_terms(yI, yQ, s_out, self.coef, self.terms, a.spill_lag)[3]
            else:
                internals = fm.forward(yI, yQ, regimes=[s_out], return_internals=True)[3]
        raw = [(t[0][lo:hi], t[1][lo:hi]) for t in internals["y"][sb]]
        offset = (self.orx_freq(pair) - self.freq[pair]) & fm.MASK32
        if offset:
            # The ORx stays on the region centre while the pair NCO sits
            # nearer the carrier, so the regenerated terms are moved by the
            # difference, with zero phase at the retune edge. Sample m is
            # timed at the extractor's centre tap.
            n = 4 * np.arange(m_first, m_end, dtype=np.int64) + 3 - fm.NTAPS // 2 - n_r
            sn, cs = fm.nco_sincos(fm.nco_phase(n, 0, offset))
            raw = [fm.mix(tI, tQ, sn, cs)[0 if UPPER[sb] else 1] for tI, tQ in raw]
        terms = [region_filter(self.rtap[pair], *t) for t in raw]
        jl, jh = m_first - m_r + self.delay, m_end - m_r + self.delay
        e = (eI[jl:jh], eQ[jl:jh])
        skip = a.rf_settle
        terms = [(t[0][skip:], t[1][skip:]) for t in terms]
        e = (e[0][skip:], e[1][skip:])
        if index == 0 or a.check_lag:
            self.lag_check(terms[pair], eI, eQ, jl + skip)
        return terms, e

    def fit(self, index, sb):
        """Regularized least-squares fit of one capture, with no update."""
        terms, e = self.capture(index, sb)
        acc = fm.correlate(terms, e, fm.PAIR_OF_SB[sb])
        R, p = fm.acc_to_system(acc)
        lam = self.a.lambda_reg * 2.0 ** -20
        A = R + lam * np.real(np.trace(R)) / fm.NCOEF * np.eye(fm.NCOEF)
        return np.linalg.solve(A, p), acc[fm.ACC_RES][0]

    def set_coef(self, sb, c):
        self.coef[sb] = fm.coef_shift(np.asarray(c, dtype=np.complex128))

    def loop_gains(self, step=0.25):
        """Loop gain of every sub-band and the coupling into the others.

        A coefficient step s = -step delta0 along the first fit is applied to
        one sub-band with the capture data held fixed. The gain is the
        projection of the change of the fit on s, which is 1 for an ideal
        loop. Coupling is the change of another sub-band's fit relative to
        its own first fit.
        """
        zero = np.zeros(fm.NCOEF, dtype=np.int64)
        base = {sb: self.fit(0, sb) for sb in range(fm.NSB)}
        gains, coupling = {}, {}
        for sb in range(fm.NSB):
            self.set_coef(sb, -step * base[sb][0])
            s = fm.coef_value(*self.coef[sb])
            for other in range(fm.NSB):
                d1, res1 = self.fit(0, other)
                change = d1 - base[other][0]
                if other == sb:
                    gains[sb] = (np.vdot(s, change) / np.vdot(s, s), res1 / base[sb][1])
                else:
                    coupling[(sb, other)] = np.linalg.norm(change) / np.linalg.norm(base[other][0])
            self.set_coef(sb, zero)
        return gains, coupling

    def gain_matrix(self, sb, step=0.02):
        """12 x 12 loop gain of one sub-band at zero coefficients, one capture per
        coefficient; column i is the change of the fit for a step of coefficient i."""
        d0, _ = self.fit(0, sb)
        G = np.zeros((fm.NCOEF, fm.NCOEF), dtype=np.complex128)
        for i, unit in enumerate(np.eye(fm.NCOEF)):
            self.set_coef(sb, step * unit)
            G[:, i] = (self.fit(0, sb)[0] - d0) / fm.coef_value(*self.coef[sb])[i].real
        self.set_coef(sb, np.zeros(fm.NCOEF))
        return G

    def slot(self, index, sb):
        a = self.a
        pair = fm.PAIR_OF_SB[sb]
        if a.freeze_third and pair == 0:
            self.outcomes.append((index, fm.SB_NAMES[sb], "FROZEN"))
            return
        terms, e = self.capture(index, sb)
        acc = fm.correlate(terms, e, pair)
        res, energy = acc[fm.ACC_RES][0], acc[fm.ACC_ENERGY][0]

        # rollback check of the last update of this sub-band
        if self.provisional[sb] and a.no_rollback:
            self.provisional[sb] = False
        if self.provisional[sb]:
            r_old, e_old = self.res_old[sb]
            self.provisional[sb] = False
            if res * e_old * 65536 > (65536 + a.rb_margin) * r_old * energy:
                self.coef[sb] = self.previous[sb]
                self.outcomes.append((index, fm.SB_NAMES[sb], "ROLLBACK"))
                return r_old, e_old
        R, p = fm.acc_to_system(acc)
        ci, cq, e = self.coef[sb]
        mu = a.mu_first if self.updates[sb] == 0 and a.mu_first is not None else a.mu
        if self.newton is not None:
            # study only: the fit mapped through the measured loop gain matrix
            lam = a.lambda_reg * 2.0 ** -20
            A = R + lam * np.real(np.trace(R)) / fm.NCOEF * np.eye(fm.NCOEF)
            step = np.linalg.lstsq(self.newton[sb], np.linalg.solve(A, p), rcond=0.1)[0]
            R, p = np.eye(fm.NCOEF), step
            r = fm.solve_update(R, p, ci, cq, 0, mu, a.norm_bound, e)
        elif a.secant:
            # study only: scale the fit by the gain seen along the last step
            lam = a.lambda_reg * 2.0 ** -20
            A = R + lam * np.real(np.trace(R)) / fm.NCOEF * np.eye(fm.NCOEF)
            fit = np.linalg.solve(A, p)
            last = self.secant[sb]
            if last is not None:
                step, fit_before = last
                g = np.vdot(step, fit - fit_before) / np.vdot(step, step)
                if abs(g) > 0.25:
                    self.gain[sb] = g
            r = fm.solve_update(R, p / self.gain[sb], ci, cq, a.lambda_reg, mu, a.norm_bound, e)
            if r["outcome"] == fm.OUT_UPDATE:
                self.secant[sb] = (r["c_new_real"] - fm.coef_value(ci, cq, e), fit)
        else:
            r = fm.solve_update(R, p, ci, cq, a.lambda_reg, mu, a.norm_bound, e)
        if r["outcome"] != fm.OUT_UPDATE:
            name = "SOLVE_FAIL" if r["outcome"] == fm.OUT_SOLVE_FAIL else "NORM_FAIL"
            self.outcomes.append((index, fm.SB_NAMES[sb], name))
            return res, energy
        self.previous[sb] = self.coef[sb]
        self.coef[sb] = (np.asarray(r["mant"][0], dtype=np.int64),
                         np.asarray(r["mant"][1], dtype=np.int64), int(r["exp"]))
        self.provisional[sb] = True
        self.res_old[sb] = (res, energy)
        self.updates[sb] += 1
        self.outcomes.append((index, fm.SB_NAMES[sb], "UPDATE"))

    # LOOP CONTROL
    def seen(self, sb):
        """Commits that make the baseline of sb stale: the chain's, or with
        --rebase-scope pair only those of its own pair."""
        if self.a.rebase_scope == "pair":
            return self.commits[fm.PAIR_OF_SB[sb]]
        return sum(self.commits)

    def reset_control(self, subbands):
        """Gain corrections to their software value, steps to MU, no measurement."""
        for sb in subbands:
            self.ghat[sb] = [self.gain_sw[sb]] * fm.NORD
            self.kstep[sb] = 0
            self.measured[sb] = 0
            self.settled[sb] = False
            self.visits[sb] = 0

    def reconfigure(self, pair):
        """A commit that changes a pair's NCO word or taps: both banks cleared,
        no check pending, loop state reset."""
        zero = np.zeros(fm.NCOEF, dtype=np.int64)
        for sb in (2 * pair, 2 * pair + 1):
            self.coef[sb] = (zero.copy(), zero.copy(), 0)
            self.previous[sb] = None
            self.provisional[sb] = False
            self.res_old[sb] = None
        self.commits[pair] += 1
        self.reset_control((2 * pair, 2 * pair + 1))

    def gain_q214(self, g):
        """Loop gain as held in the block, Q2.14 per component."""
        gi = int(fm.sat(np.int64(np.round(g.real * 2 ** 14)), 16))
        gq = int(fm.sat(np.int64(np.round(g.imag * 2 ** 14)), 16))
        return complex(gi, gq) / 2 ** 14

    def step_shift(self, sb):
        """MU >> k, with the probe shift until the first gain measurement."""
        if self.measured[sb] == 0 and self.a.gain_est != "off":
            return max(self.kstep[sb], self.a.probe_shift)
        return self.kstep[sb]

    def measure_gain(self, sb, fit):
        """Secant gain along the step under check, one per group of terms.

        s = c_active - c_previous was made as s = -(mu / g) delta_old, so
        delta_old = -(g / mu) s, the change of the fit is
        d = fit - delta_old, and the gain along s is s^H d / s^H s. The
        measurement is kept only if the change lies mostly along the step,
        abs(s^H d)^2 >= GAIN_QUALITY s^H s d^H d, which rejects checks where
        the fit is dominated by what the step did not move.
        """
        a = self.a
        c_new = fm.coef_value(*self.coef[sb])
        c_old = fm.coef_value(*self.previous[sb])
        mu = (a.mu >> self.step_shift(sb)) / 32768.0
        groups = self.gain_groups()
        kept = False
        for gi, sel in enumerate(groups):
            step = (c_new - c_old)[sel]
            change = fit[sel] + self.ghat[sb][gi] / mu * step
            den = float(np.real(np.vdot(step, step)))
            num = np.vdot(step, change)
            if den < 2.0 ** -24:
                # no measurement from a step of norm under 2^-12
                continue
            if abs(num) ** 2 < a.gain_quality * den * float(np.real(np.vdot(change, change))):
                continue
            g = num / den
            if not GAIN_MIN2 <= abs(g) ** 2 <= GAIN_MAX2:
                continue
            if a.gain_turn and self.measured[sb] and (g * np.conj(self.ghat[sb][gi])).real <= 0:
                # a later measurement more than 90 degrees from the estimate
                # comes from a step the gain model does not describe
                continue
            if self.measured[sb] == 0 or a.gain_avg == 0:
                new = g
            else:
                new = self.ghat[sb][gi] + (g - self.ghat[sb][gi]) * 2.0 ** -a.gain_avg
            self.ghat[sb][gi] = self.gain_q214(new)
            kept = True
        if kept:
            self.measured[sb] += 1

    def gain_groups(self):
        if self.a.gain_per_order:
            return [slice(k * fm.NMEM, (k + 1) * fm.NMEM) for k in range(fm.NORD)]
        return [slice(0, fm.NCOEF)]

    def expand(self, gains):
        out = np.ones(fm.NCOEF, dtype=np.complex128)
        for gi, sel in enumerate(self.gain_groups()):
            out[sel] = gains[gi]
        return out

    def gain_vector(self, sb):
        """1 / g per coefficient, applied to the fit before the step."""
        out = np.ones(fm.NCOEF, dtype=np.complex128)
        for gi, sel in enumerate(self.gain_groups()):
            out[sel] = 1.0 / self.ghat[sb][gi]
        return out

    def slot_control(self, index, sb, may_update, monitor=False):
        """One slot with the loop control: check, gain measurement, step rule,
        then a new update unless the rotation rule forbids it. A monitor slot
        of a settled sub-band only compares the residual with the settled
        baseline and goes on as a normal slot if it rose. Returns the residual
        and energy of the set kept at the end of the slot."""
        a = self.a
        pair = fm.PAIR_OF_SB[sb]
        terms, e = self.capture(index, sb)
        acc = fm.correlate(terms, e, pair)
        res, energy = acc[fm.ACC_RES][0], acc[fm.ACC_ENERGY][0]
        self.measured_now = (res, energy)
        self.check_passed = False
        if monitor and a.rebase and self.seen(sb) != self.base_commits[sb]:
            # Another sub-band of the chain has changed what is on air since
            # this baseline was taken, so the rise is not this sub-band's own
            # drift. The capture becomes the new baseline.
            self.base[sb] = (res, energy)
            self.base_commits[sb] = self.seen(sb)
            self.outcomes.append((index, fm.SB_NAMES[sb], "CONFIRM"))
            self.last_residual = 10 * np.log10(res / energy) if res > 0 else -999.0
            return res, energy
        if monitor:
            r_b, e_b = self.base[sb]
            if res * e_b * 65536 <= (65536 + a.monitor_margin) * r_b * energy:
                self.outcomes.append((index, fm.SB_NAMES[sb], "CONFIRM"))
                self.last_residual = 10 * np.log10(res / energy) if res > 0 else -999.0
                return res, energy
            self.settled[sb] = False
        self.last_residual = 10 * np.log10(res / energy) if res > 0 else -999.0
        R, p = fm.acc_to_system(acc)
        lam = a.lambda_reg * 2.0 ** -20
        A = R + lam * np.real(np.trace(R)) / fm.NCOEF * np.eye(fm.NCOEF)
        fit = np.linalg.solve(A, p)

        # check of the provisional update, gain along its step
        if self.provisional[sb]:
            r_old, e_old = self.res_old[sb]
            self.provisional[sb] = False
            shift_used = self.step_shift(sb)
            mu_used, gain_used = a.mu >> shift_used, list(self.ghat[sb])
            if a.check_same:
                # Residual that the set before the step would have had on
                # this capture, from the scalar gain used for the step:
                # abs(e - g phi s)^2 = res - 2 Re(g s^H p) + abs(g)^2 s^H R s.
                # Both sides of the check then come from the same samples.
                step = fm.coef_value(*self.coef[sb]) - fm.coef_value(*self.previous[sb])
                g = gain_used[0]
                before = res * 2.0 ** -30 - 2 * (g * np.vdot(step, p)).real \
                    + abs(g) ** 2 * np.vdot(step, R @ step).real
                r_old, e_old = max(before, 0.0) * 2.0 ** 30, energy
            if a.gain_est != "off" and not (a.gain_est == "first" and self.measured[sb]):
                self.measure_gain(sb, fit)
            if res * e_old * 65536 > (65536 + a.rb_margin) * r_old * energy:
                # one more than the shift of the failed step, so a failed
                # probe never doubles the step
                self.kstep[sb] = min(shift_used + 1, a.step_max)
                if a.retry and may_update:
                    # Backtrack along the rejected step with the new step and
                    # gain: c = c_old + rho s, rho = (mu' g) / (mu g'), which
                    # is the step c_old - mu' delta_old / g' that the new
                    # estimate would have made. The baseline stays.
                    rho = (a.mu >> self.step_shift(sb)) / mu_used * self.gain_vector(sb) \
                        / np.array([1.0 / v for v in self.expand(gain_used)])
                    c_old = fm.coef_value(*self.previous[sb])
                    c_try = c_old + rho * (fm.coef_value(*self.coef[sb]) - c_old)
                    mI, mQ, E = fm.coef_shift(c_try)
                    self.coef[sb] = (np.asarray(mI), np.asarray(mQ), int(E))
                    self.provisional[sb] = True
                    self.commits[fm.PAIR_OF_SB[sb]] += 1
                    self.outcomes.append((index, fm.SB_NAMES[sb], "RETRY"))
                    return r_old, e_old
                self.coef[sb] = self.previous[sb]
                self.commits[fm.PAIR_OF_SB[sb]] += 1
                self.outcomes.append((index, fm.SB_NAMES[sb], "ROLLBACK"))
                return r_old, e_old
            lowered = r_old * energy
            if a.recover_shift:
                lowered -= (r_old * energy) >> a.recover_shift
            self.check_passed = True
            if res * e_old < lowered:
                self.kstep[sb] = max(self.kstep[sb] - 1, 0)
        if not may_update:
            self.outcomes.append((index, fm.SB_NAMES[sb], "CONFIRM" if self.check_passed else "HOLD"))
            return res, energy

        # new step
        ci, cq, ex = self.coef[sb]
        mu = a.mu >> self.step_shift(sb)
        r = fm.solve_update(R, p, ci, cq, a.lambda_reg, 0, a.norm_bound, ex)
        if r["outcome"] == fm.OUT_UPDATE:
            c_new = fm.coef_value(ci, cq, ex) - mu / 32768.0 * self.gain_vector(sb) * r["delta"]
            mI, mQ, E = fm.coef_shift(c_new)
            r["mant"], r["exp"] = (mI, mQ), E
            if fm.norm_exceeded(mI, mQ, a.norm_bound, E):
                r["outcome"] = fm.OUT_NORM_FAIL
        if r["outcome"] != fm.OUT_UPDATE:
            self.kstep[sb] = min(self.step_shift(sb) + 1, a.step_max)
            name = "SOLVE_FAIL" if r["outcome"] == fm.OUT_SOLVE_FAIL else "NORM_FAIL"
            self.outcomes.append((index, fm.SB_NAMES[sb], name))
            return res, energy
        if (all(np.array_equal(x, y) for x, y in zip(r["mant"], (ci, cq)))
                and int(r["exp"]) == int(ex)):
            # a step that rounds to the active set is no step
            self.outcomes.append((index, fm.SB_NAMES[sb], "HOLD"))
            return res, energy
        self.previous[sb] = self.coef[sb]
        self.coef[sb] = (np.asarray(r["mant"][0], dtype=np.int64),
                         np.asarray(r["mant"][1], dtype=np.int64), int(r["exp"]))
        self.provisional[sb] = True
        self.res_old[sb] = (res, energy)
        self.updates[sb] += 1
        self.commits[fm.PAIR_OF_SB[sb]] += 1
        self.outcomes.append((index, fm.SB_NAMES[sb], "UPDATE"))
        return None

    def lag_check(self, ref, eI, eQ, j0):
        """Cross-correlation peak of the alignment reference against the
        error over +-8 lags; lag 0 is the loop delay in use."""
        rI, rQ = ref[0].astype(np.float64), ref[1].astype(np.float64)
        r = (rI + 1j * rQ)[8:-8]
        j0 += 8
        e = eI.astype(np.float64) + 1j * eQ.astype(np.float64)
        lags = range(-8, 9)
        mags = []
        for lag in lags:
            seg = e[j0 + lag:j0 + lag + r.size]
            mags.append(abs(np.vdot(r, seg)))
        self.last_lag = list(lags)[int(np.argmax(mags))]


def oracle(loop, order, iterations, band):
    """Best coefficients the forward path can hold, found with knowledge of the PA.

    Gauss-Newton on the coefficients of the given sub-bands, minimizing the PA
    output in the measured regions of those sub-bands (+-band/2 around each
    centre) with a finite-difference Jacobian. This is a ceiling for any loop,
    not a loop.
    """
    N = aclr_meas.MEASURE_SAMPLES
    f = np.fft.fftfreq(N, 1.0 / FS)
    mask = np.zeros(N, dtype=bool)
    for sb in order:
        mask |= np.abs(f - aclr_meas.REGION_CENTRES[fm.SB_NAMES[sb]]) <= band / 2
    window = np.hanning(N)

    def apply(v):
        for j, sb in enumerate(order):
            loop.set_coef(sb, v[24 * j:24 * j + 12] + 1j * v[24 * j + 12:24 * j + 24])

    def region(v):
        apply(v)
        if loop.a.oracle_loop:
            # the loop's own error: region-filtered ORx of one capture per sub-band
            parts = []
            for sb in order:
                e = loop.capture(0, sb)[1]
                parts += [e[0].astype(np.float64), e[1].astype(np.float64)]
            return np.concatenate(parts) / 32768.0
        Y = np.fft.fft(loop.pa(loop.chain_output(0, N)) * window)[mask]
        return np.concatenate([Y.real, Y.imag])

    v = np.zeros(24 * len(order))
    h = 0.01
    for _ in range(iterations):
        r0 = region(v)
        J = np.stack([(region(v + h * e) - r0) / h for e in np.eye(v.size)], axis=1)
        v = v + np.linalg.lstsq(J, -r0, rcond=1e-6)[0]
    apply(v)
    return loop.measure()


def gain_table(gains, coupling):
    names = fm.SB_NAMES
    lines = ["%-6s%10s%8s%10s" % ("step", "gain", "phase", "residual") + "".join(
        "%9s" % ("to " + n) for n in names)]
    for sb in range(fm.NSB):
        g, res = gains[sb]
        row = "%-6s%10.3f%8.1f%10.3f" % (names[sb], abs(g), np.degrees(np.angle(g)), res)
        row += "".join("%9s" % ("-" if t == sb else "%.3f" % coupling[(sb, t)]) for t in range(fm.NSB))
        lines.append(row)
    return "\n".join(lines)


def pa_aclr(pa, y):
    yi, yq = pa.q15(y)
    return aclr_meas.aclr((yi + 1j * yq) / 32768.0)


def settings_text(loop):
    a = loop.a
    lines = [
        f"carrier {a.carrier}, PA {a.pa_file}, drive {loop.pa.drive:.6f}",
        f"NCO3_FREQ 0x{loop.freq[0]:08x} ({loop.centre(0) / 1e6:.3f} MHz), "
        f"NCO5_FREQ 0x{loop.freq[1]:08x} ({loop.centre(2) / 1e6:.3f} MHz)",
        f"XTAP third {loop.settings['xtap'][0]}",
        f"XTAP fifth {loop.settings['xtap'][2]}",
        f"ITAP third {loop.settings['itap'][0]}",
        f"ITAP fifth {loop.settings['itap'][2]}",
        f"RTAP third {loop.rtap[0]}",
        f"RTAP fifth {loop.rtap[1]}",
        f"LAMBDA {a.lambda_reg} ({a.lambda_reg * 2.0 ** -20:.2e}), MU 0x{a.mu:04x} "
        f"({a.mu / 32768:.3f}), RB_MARGIN 0x{a.rb_margin:04x}, NORM_BOUND 0x{a.norm_bound:08x}",
        "NORM_GAIN " + ", ".join(f"{fm.SB_NAMES[s]} ({g[0]}, {g[1]})"
                                 for s, g in zip(SB_ORDER, loop.norm_gain)),
        f"ORx delay {a.orx_delay}, loop delay {loop.delay} sub-band samples, noise "
        f"{a.orx_noise} dBFS, gains {ORX_GAIN}, tuned to "
        + ("the region centres" if a.orx_centre else "the pair NCOs"),
    ]
    if a.loop_control:
        lines.append(f"loop control: VISIT {a.visit}, PROBE_SHIFT {a.probe_shift}, STEP_MAX "
                     f"{a.step_max}, gain estimate {a.gain_est}, gain quality {a.gain_quality}, "
                     f"retry {'on' if a.retry else 'off'}, settle {a.settle}, rounds {a.rounds}, "
                     f"rebase {'on' if a.rebase else 'off'}, MON_MARGIN 0x{a.monitor_margin:04x}, "
                     f"check {'same capture' if a.check_same else 'stored baseline'}")
    return "\n".join(lines)


def parse(argv):
    here = os.path.relpath(os.path.dirname(os.path.abspath(__file__)))
    ap = argparse.ArgumentParser(description="Closed-loop sub-band adaptation on the reference model")
    ap.add_argument("--carrier", default=os.path.normpath(os.path.join(here, "..", "tests", "cases",
                                                                      "carrier_100m.hex")))
    ap.add_argument("--chain-updates", type=int, default=16,
                    help="slots of the chain, shared by the sub-bands in rotation")
    ap.add_argument("--subbands", default="L3,U3,L5,U5")
    ap.add_argument("--pa-file", default=os.path.normpath(os.path.join(here, "..", "tests", "cases",
                                                                      "pa_model.txt")))
    ap.add_argument("--min-improvement", type=float, default=15.0)
    ap.add_argument("--f3", type=float, default=100e6)
    ap.add_argument("--f5", type=float, default=None, help="NCO5 frequency, twice --f3 if not given")
    ap.add_argument("--x-pass", type=float, default=50e6)
    ap.add_argument("--x-stop", type=float, default=115.2e6)
    ap.add_argument("--x-weight", type=float, default=10.0)
    ap.add_argument("--x5-stop", type=float, default=150e6)
    ap.add_argument("--x5-weight", type=float, default=10.0)
    ap.add_argument("--i-pass", type=float, default=50e6)
    ap.add_argument("--i-stop", type=float, default=115.2e6)
    ap.add_argument("--i-weight", type=float, default=10.0)
    ap.add_argument("--i5-stop", type=float, default=150e6)
    ap.add_argument("--i5-weight", type=float, default=10.0)
    ap.add_argument("--r3-pass", type=float, default=33e6)
    ap.add_argument("--r3-stop", type=float, default=50.86e6)
    ap.add_argument("--r5-pass", type=float, default=33e6)
    ap.add_argument("--r5-stop", type=float, default=50.86e6)
    ap.add_argument("--r-weight", type=float, default=10.0)
    ap.add_argument("--rtaps", type=int, default=None,
                    help="study only: region filter length other than the adopted 96")
    ap.add_argument("--rf-settle", type=int, default=0,
                    help="leading region-filter outputs left out of the correlation")
    ap.add_argument("--lambda-reg", type=int, default=16384, help="LAMBDA, LSB 2^-20")
    ap.add_argument("--norm-bound", type=lambda v: int(v, 0), default=0x04000000,
                    help="NORM_BOUND, LSB 2^-24")
    ap.add_argument("--mu", type=lambda v: int(v, 0), default=None,
                    help="MU, Q1.15 (0x4000, or the proposal's)")
    ap.add_argument("--mu-first", type=lambda v: int(v, 0), default=None,
                    help="MU of the first update of a sub-band, Q1.15")
    ap.add_argument("--gain-cal", action="store_true",
                    help="fold the measured loop gain of each sub-band into NORM_GAIN")
    ap.add_argument("--loop-gain", action="store_true",
                    help="print the loop gain and coupling of every sub-band and stop")
    ap.add_argument("--output-reference", action="store_true",
                    help="regenerate the regressors from the chain output")
    ap.add_argument("--pa-drive", type=float, default=None,
                    help="study only: PA drive other than the parameter file's")
    ap.add_argument("--newton", action="store_true",
                    help="study only: map every fit through the loop gain matrix measured at zero")
    ap.add_argument("--sweep", action="store_true",
                    help="run the given loop over start offsets and ORx seeds and print one table")
    ap.add_argument("--study", action="store_true",
                    help="run every study case and print one table of improvements")
    ap.add_argument("--oracle", type=int, default=0, metavar="ITERATIONS",
                    help="study only: print the ceiling of the forward path for the sub-bands and stop")
    ap.add_argument("--oracle-band", type=float, default=aclr_meas.MEASURE_BW,
                    help="study only: band around each region centre that the ceiling minimizes")
    ap.add_argument("--oracle-loop", action="store_true",
                    help="study only: the ceiling minimizes the loop's own region-filtered error")
    ap.add_argument("--pa-memoryless", action="store_true",
                    help="study only: fold the PA's memory taps into tap 0")
    ap.add_argument("--secant", action="store_true",
                    help="study only: divide every fit by the gain measured along the last step")
    ap.add_argument("--freeze-third", action="store_true",
                    help="study only: hold the third-order pair at zero")
    ap.add_argument("--no-rollback", action="store_true", help="study only: never roll back")
    ap.add_argument("--orx-delay", type=int, default=3)
    ap.add_argument("--orx-noise", type=float, default=-80.0)
    ap.add_argument("--orx-clip", type=int, default=None)
    ap.add_argument("--check-lag", action="store_true")
    ap.add_argument("--trace", action="store_true", help="measure ACLR after every round")
    ap.add_argument("--taps", type=int, default=None,
                    help="study only: XTAP and ITAP length other than the adopted 32")
    ap.add_argument("--proposal", action="store_true",
                    help="study only: the first proposal's loop, NORM_GAIN over the loop gain "
                         "measured by the model and MU 0x2000")
    ap.add_argument("--legacy", action="store_true",
                    help="study only: the 16-tap XTAP and ITAP and 48-tap region filter of the "
                         "specification before the adopted forward path")
    ap.add_argument("--experiment-centred", action="store_true",
                    help="experiment only: subtract the projection on x from each basis term")
    ap.add_argument("--experiment-orthogonal", action="store_true",
                    help="experiment only: orthogonalize each basis term against x and the lower terms")
    ap.add_argument("--experiment-cascade", action="store_true",
                    help="experiment only: fifth-order basis from the third-order corrected signal")
    ap.add_argument("--ideal-filters", type=float, default=None, metavar="HZ",
                    help="study only: double-precision brick-wall sub-band filters of +-HZ")
    ap.add_argument("--ideal-inner", type=float, default=None, metavar="HZ",
                    help="study only: brick-wall edge on the carrier side, if other than --ideal-filters")
    ap.add_argument("--terms3", default=None, help="predistorter terms of the third-order pair")
    ap.add_argument("--terms5", default=None, help="predistorter terms of the fifth-order pair")
    ap.add_argument("--spill-lag", type=int, default=1,
                    help="study only: sub-band samples by which the spill terms lag")
    ap.add_argument("--orx-centre", action="store_true",
                    help="tune the ORx to the region centre and move the regenerated terms "
                         "by its offset from the pair NCO")
    ap.add_argument("--loop-control", action="store_true",
                    help="loop gain estimate, step rule and visit rotation (not yet in the RTL)")
    ap.add_argument("--gain-est", choices=("off", "first", "every"), default=None,
                    help="gain measurement in check slots: off, the first check only, every check")
    ap.add_argument("--gain-avg", type=int, default=0,
                    help="a new gain measurement moves the estimate by 2^-N of the difference")
    ap.add_argument("--gain-any-turn", dest="gain_turn", action="store_false",
                    help="accept a later gain measurement more than 90 degrees from the estimate")
    ap.add_argument("--gain-quality", type=float, default=GAIN_QUALITY,
                    help="a gain measurement is kept if abs(s^H d)^2 >= Q s^H s d^H d")
    ap.add_argument("--gain-per-order", action="store_true",
                    help="one gain per basis order instead of one per sub-band")
    ap.add_argument("--rb-margin", type=lambda v: int(v, 0), default=RB_MARGIN,
                    help="RB_MARGIN, Q0.16")
    ap.add_argument("--recover-shift", type=int, default=0,
                    help="the step recovers only if the residual fell by 2^-N of itself (0: any fall)")
    ap.add_argument("--settle", type=int, default=SETTLE_SHIFT, metavar="N",
                    help="a visit that lowers the residual by less than 2^-N settles the sub-band")
    ap.add_argument("--check-same", action="store_true",
                    help="the check compares the residual with the one predicted for the set "
                         "before the step on the same capture")
    ap.add_argument("--rounds", type=int, default=1,
                    help="active visits of a sub-band before it can settle")
    ap.add_argument("--no-rebase", dest="rebase", action="store_false",
                    help="study only: a monitor slot compares with its baseline even after "
                         "another sub-band's commit (the previous plan)")
    ap.add_argument("--rebase-scope", choices=("chain", "pair"), default="chain",
                    help="study only: commits that make a baseline stale, the chain's or the pair's")
    ap.add_argument("--monitor-margin", type=lambda v: int(v, 0), default=MON_MARGIN,
                    help="MON_MARGIN, rise over the settled baseline that resumes a sub-band, Q0.16")
    ap.add_argument("--retry", action="store_true",
                    help="study only: a failed check inside a visit backtracks along its step "
                         "instead of rolling back")
    ap.add_argument("--probe-shift", type=int, default=PROBE_SHIFT,
                    help="step MU >> N for updates before the first gain measurement")
    ap.add_argument("--step-max", type=int, default=STEP_MAX, help="largest step shift, MU >> N")
    ap.add_argument("--visit", type=int, default=VISIT, help="slots per visit of a sub-band")
    ap.add_argument("--stability", type=int, default=None, metavar="SLOTS",
                    help="run to SLOTS slots and report the worst loss after --chain-updates")
    ap.add_argument("--drift-at", type=int, default=None, metavar="SLOT",
                    help="study only: change the PA drive at the start of this slot")
    ap.add_argument("--drift-db", type=float, default=1.0, help="study only: drive change, dB")
    ap.add_argument("--reconfig-at", type=int, default=None,
                    help="study only: reconfigure both pairs, same settings, at this slot")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--start-slot", type=int, default=0,
                    help="slot index of the chain's first slot (the captures move by half a "
                         "carrier period per slot)")
    ap.add_argument("--start-offset", type=int, default=0, metavar="SAMPLES",
                    help="sub-band samples by which every slot of the chain is moved")
    ap.add_argument("--out", default=None, help="folder for results.json")
    return ap.parse_args(argv)


def adopt(a, argv):
    """Adopted forward path: filter lengths, the region filter's transient
    skip, and the tap design edges unless given on the command line."""
    given = set(v.split("=")[0] for v in (argv if argv is not None else sys.argv[1:]))
    a.taps = a.taps or PROPOSAL_TAPS
    a.rtaps = a.rtaps or PROPOSAL_RTAPS
    if "--rf-settle" not in given:
        a.rf_settle = a.rtaps - 1
    edges = {"x_pass": PROPOSAL_PASS, "i_pass": PROPOSAL_PASS,
             "x_stop": PROPOSAL_STOP3, "i_stop": PROPOSAL_STOP3,
             "x5_stop": PROPOSAL_STOP5, "i5_stop": PROPOSAL_STOP5,
             "r3_pass": PROPOSAL_RPASS, "r5_pass": PROPOSAL_RPASS}
    for name, hz in edges.items():
        if "--" + name.replace("_", "-") not in given:
            setattr(a, name, hz)


def main(argv=None):
    a = parse(argv)
    if a.study:
        return study(a)
    if a.sweep:
        given = argv if argv is not None else sys.argv[1:]
        extra = [v for v in given if v != "--sweep"]
        skip = {"--out", "--carrier", "--pa-file"}
        kept, i = [], 0
        while i < len(extra):
            if extra[i] in skip:
                i += 2
                continue
            kept.append(extra[i])
            i += 1
        return sweep(a, kept)
    if a.ideal_filters and not a.oracle:
        print("--ideal-filters needs --oracle: the capture path takes 16-bit terms")
        return 2
    if a.legacy:
        a.taps = a.taps or LEGACY_TAPS
        a.rtaps = a.rtaps or LEGACY_RTAPS
        print("LEGACY: 16-tap XTAP and ITAP, 48-tap region filter")
    else:
        adopt(a, argv)
    if a.proposal:
        a.gain_cal = True
        a.mu = PROPOSAL_MU if a.mu is None else a.mu
        print("PROPOSAL: NORM_GAIN over the loop gain measured by the model")
    if a.mu is None:
        a.mu = 0x4000
    # The model's filter lengths are set for this run. Placement and
    # decimation phase keep their rules, so the correction delay is still
    # exactly the filter length.
    fm.NTAPS, fm.XTAPS, fm.RTAPS = a.taps, a.taps // 2, a.rtaps // 2
    print(f"{a.taps}-tap XTAP and ITAP, {a.rtaps}-tap region filter, "
          f"{a.rf_settle} region-filter outputs skipped")
    if a.experiment_centred or a.experiment_orthogonal:
        centre_basis(a.carrier, a.experiment_orthogonal)
    if a.experiment_cascade:
        print("EXPERIMENT: fifth-order pair fed by the third-order corrected signal")
    if a.gain_est is None:
        a.gain_est = "every" if a.loop_control else "off"
    start = time.time()
    loop = Loop(a)
    if a.loop_gain or a.gain_cal:
        gains, coupling = loop.loop_gains()
        print(gain_table(gains, coupling))
        if a.loop_gain:
            return 0
        for sb in SB_ORDER:
            g = loop.norm_gain[sb]
            loop.norm_gain[sb] = q214(complex(g[0], g[1]) / 2 ** 14 / gains[sb][0])
    if a.newton:
        loop.newton = {sb: loop.gain_matrix(sb) for sb in range(fm.NSB)}
    print(settings_text(loop))
    names = a.subbands.split(",")
    order = [fm.SB_NAMES.index(n) for n in names]
    bypass = pa_aclr(loop.pa, loop.carrier_ref)
    if a.oracle:
        final = oracle(loop, order, a.oracle, a.oracle_band)
        outcomes = []
    elif a.loop_control:
        final, outcomes = run_controlled(loop, order, bypass)
    else:
        rounds = a.chain_updates // len(order)
        index = 0
        for rnd in range(rounds):
            for sb in order:
                loop.slot(index, sb)
                if index == 0 and hasattr(loop, "last_lag"):
                    print(f"alignment peak at lag {loop.last_lag} of the loop delay")
                index += 1
            if a.trace:
                print(aclr_meas.format_table([(f"round {rnd + 1}", loop.measure())]), flush=True)
        final = loop.measure()
        outcomes = loop.outcomes
    gain = aclr_meas.improvement(bypass, final)
    after = "ceiling" if a.oracle else f"after {a.chain_updates} updates"
    print(result_table(names, bypass, final, gain, outcomes, after))
    print(f"{time.time() - start:.1f} s")
    if a.out:
        os.makedirs(a.out, exist_ok=True)
        with open(os.path.join(a.out, "results.json"), "w") as f:
            json.dump({"bypass": bypass, "final": final, "improvement": gain,
                       "outcomes": outcomes, "settings": settings_text(loop),
                       "stability": getattr(loop, "stability", None)}, f, indent=1)
    if a.oracle:
        return 0
    failed = False
    missed = [r for r in names if gain[r] < a.min_improvement]
    if missed:
        print(f"FAIL improvement under {a.min_improvement} dB in " + ", ".join(missed))
        failed = True
    else:
        print(f"PASS improvement of at least {a.min_improvement} dB in " + ", ".join(names))
    st = getattr(loop, "stability", None)
    if st is not None:
        lost = [r for r in names if st["worst_rise"][r] > MAX_LOSS]
        if lost or st["quarantined"] is not None:
            print(f"FAIL stability: ACLR rose by more than {MAX_LOSS} dB after slot "
                  f"{a.chain_updates} in " + (", ".join(lost) or "none")
                  + ("" if st["quarantined"] is None else f", quarantined at slot {st['quarantined']}"))
            failed = True
        else:
            print(f"PASS stability: no sub-band lost more than {MAX_LOSS} dB after slot "
                  f"{a.chain_updates}, no quarantine")
    return 1 if failed else 0


COUNTED = ("ROLLBACK", "RETRY", "NORM_FAIL", "SOLVE_FAIL")


def run_controlled(loop, order, bypass):
    """Slots of one chain under the rotation rule: the chain stays on a
    sub-band for VISIT slots, and the last slot of a visit checks the pending
    update but commits none, so no update is left for another sub-band's
    commits to confound. Returns the ACLR after --chain-updates slots and,
    with --stability, the worst loss over the later slots."""
    a = loop.a
    index, visit, slots = 0, 0, a.chain_updates
    fail_count, quarantined = [0] * fm.NSB, None
    at_target = None
    worst = {}
    total = max(slots, a.stability or 0)
    while index < total:
        sb = order[visit % len(order)]
        start = kept = None
        restart = False
        monitor = a.settle != 0 and loop.settled[sb]
        for j in range(a.visit):
            if index >= total:
                break
            if a.drift_at is not None and index == a.drift_at:
                # study only: the PA is driven harder from this slot on
                scale = 10 ** (a.drift_db / 20)
                held = loop.measure()
                loop.pa.drive *= scale
                loop.pa.out /= scale
                drifted = loop.measure()
                bypass_now = pa_aclr(loop.pa, loop.chain_output(0, aclr_meas.MEASURE_SAMPLES, bypass=True))
                loop.drift = {"held": held, "drifted": drifted, "bypass": bypass_now}
                print(f"slot {index}: PA drive {a.drift_db:+.1f} dB; ACLR before, after, bypass after: "
                      + ", ".join(f"{r} {held[r]:.2f} {drifted[r]:.2f} {bypass_now[r]:.2f}"
                                  for r in aclr_meas.REGIONS), flush=True)
            if a.reconfig_at is not None and index == a.reconfig_at:
                for pair in (0, 1):
                    loop.reconfigure(pair)
                loop.outcomes.append((index, fm.SB_NAMES[sb], "RECONFIG"))
                # the rotation starts again at the first enabled sub-band, so
                # the third-order pair adapts ahead of the fifth-order pair
                print(f"slot {index}: both pairs reconfigured, the rotation starts again")
                index += 1
                restart = True
                visit = 0
                break
            kept = loop.slot_control(index, sb, may_update=j < a.visit - 1, monitor=monitor and j == 0)
            if start is None:
                start = loop.measured_now
            out = loop.outcomes[-1][2]
            # per sub-band: a passing check or a monitor CONFIRM clears the
            # count before the slot's own failure adds to it
            if loop.check_passed or (monitor and j == 0 and out == "CONFIRM"):
                fail_count[sb] = 0
            if out in COUNTED:
                fail_count[sb] += 1
            if max(fail_count) >= FAIL_LIMIT and quarantined is None:
                quarantined = index
            if a.trace:
                print(f"slot {index:2d} {fm.SB_NAMES[sb]} {out:10s} res {loop.last_residual:7.2f} gain "
                      + " ".join(f"{abs(g[0]):.3f}/{np.degrees(np.angle(g[0])):+6.1f}" for g in loop.ghat)
                      + " step " + " ".join(str(k) for k in loop.kstep), flush=True)
            index += 1
            if index == slots:
                at_target = loop.measure()
            if a.stability and index >= slots:
                now = loop.measure()
                for r in aclr_meas.REGIONS:
                    worst[r] = max(worst.get(r, -1e9), now[r] - at_target[r])
            if monitor and j == 0 and loop.settled[sb]:
                break
        if restart:
            continue

        # settle rule: with --settle N > 0 a visit that lowered the residual
        # by less than 2^-N of itself settles, with N < 0 every visit does
        if kept is not None and not loop.settled[sb]:
            loop.visits[sb] += 1
        if a.settle != 0 and kept is not None and start is not None and not loop.settled[sb]:
            (r0, e0), (rk, ek) = start, kept
            if loop.visits[sb] < a.rounds:
                pass
            elif a.settle < 0 or rk * e0 >= r0 * ek - ((r0 * ek) >> a.settle):
                loop.settled[sb] = True
                loop.base[sb] = kept
                loop.base_commits[sb] = loop.seen(sb)
        visit += 1
    if a.stability:
        final = loop.measure()
        print("stability over slots %d to %d, worst rise of ACLR from slot %d, dB: " % (slots, total, slots)
              + ", ".join(f"{r} {worst[r]:.2f}" for r in aclr_meas.REGIONS))
        gain = aclr_meas.improvement(bypass, final)
        print(f"after {total} slots, improvement: " + ", ".join(f"{r} {gain[r]:.2f}" for r in aclr_meas.REGIONS))
        print("quarantine: " + ("none" if quarantined is None else f"at slot {quarantined}"))
        if getattr(loop, "drift", None):
            d = loop.drift
            print(f"after {total} slots, improvement over the bypass of the driven PA: " + ", ".join(
                f"{r} {d['bypass'][r] - final[r]:.2f} (at the drift {d['bypass'][r] - d['drifted'][r]:.2f})"
                for r in aclr_meas.REGIONS))
        loop.stability = {"worst_rise": worst, "final": final, "improvement": gain,
                          "quarantined": quarantined, "slots": total}
    return at_target, loop.outcomes[:sum(1 for o in loop.outcomes if o[0] < slots)]


def result_table(names, bypass, final, gain, outcomes, after):
    counts = {}
    for _, sbn, out in outcomes:
        counts.setdefault(sbn, {}).setdefault(out, 0)
        counts[sbn][out] += 1
    lines = ["%-9s%12s%22s%13s  %s" % ("sub-band", "bypass dBc", after + " dBc",
                                      "improvement", "outcomes")]
    for r in aclr_meas.REGIONS:
        text = ", ".join(f"{o} {n}" for o, n in counts.get(r, {}).items())
        if r not in names:
            text = "not linearized"
        lines.append("%-9s%12.2f%22.2f%13.2f  %s" % (r, bypass[r], final[r], gain[r], text))
    return "\n".join(lines)


# ---------------------------------------------------------------------------
# STUDY
# ---------------------------------------------------------------------------

ADOPTED_NCO = ["--f3", "85e6", "--f5", "190e6", "--orx-centre"]
# The study's loop-control cases keep the rules of the previous plan, which
# its table records: no rebase, gain quality 1/16, MON_MARGIN equal to
# RB_MARGIN, MU 0x4000.
CONTROL = ["--loop-control", "--stability", "64", "--no-rebase", "--gain-quality", "0.0625",
           "--monitor-margin", "0x4000"]

STUDY = [
    ("ceiling, adopted forward path", ["--oracle", "2"]),
    ("ceiling, L3 and U3 alone", ["--oracle", "2", "--subbands", "L3,U3"]),
    ("ceiling, L5 and U5 alone", ["--oracle", "2", "--subbands", "L5,U5"]),
    ("ceiling, 16-tap filters before the change", ["--oracle", "2", "--legacy"]),
    ("ceiling, XTAP and ITAP pass 70 MHz", ["--oracle", "2", "--x-pass", "70e6", "--i-pass", "70e6"]),
    ("ceiling, pass 90 MHz, stop 125 MHz",
     ["--oracle", "2", "--x-pass", "90e6", "--i-pass", "90e6", "--x-stop", "125e6", "--i-stop", "125e6"]),
    ("ceiling, third-order stop weight 1", ["--oracle", "2", "--x-weight", "1", "--i-weight", "1"]),
    ("ceiling, NCO3 90 MHz", ["--oracle", "2", "--f3", "90e6", "--f5", "200e6"]),
    ("ceiling, NCO3 85 MHz", ["--oracle", "2", "--f3", "85e6", "--f5", "200e6"]),
    ("ceiling, NCO3 80 MHz", ["--oracle", "2", "--f3", "80e6", "--f5", "200e6"]),
    ("ceiling, NCO5 185 MHz", ["--oracle", "2", "--f5", "185e6"]),
    ("ceiling, NCO3 85, NCO5 190 MHz", ["--oracle", "2"] + ADOPTED_NCO),
    ("ceiling, NCO3 85 MHz, third-order weight 1",
     ["--oracle", "2", "--f3", "85e6", "--f5", "200e6", "--x-weight", "1", "--i-weight", "1"]),
    ("ceiling, NCO3 85, NCO5 190, L3 and U3 alone", ["--oracle", "2", "--subbands", "L3,U3"] + ADOPTED_NCO),
    ("ceiling, NCO3 85, NCO5 190, L5 and U5 alone", ["--oracle", "2", "--subbands", "L5,U5"] + ADOPTED_NCO),
    ("ceiling, spill term, both sides, lag 0", ["--oracle", "2", "--terms5", "sp,b2,b3", "--spill-lag", "0"]),
    ("ceiling, spill term, both sides, lag 1", ["--oracle", "2", "--terms5", "sp,b2,b3", "--spill-lag", "1"]),
    ("ceiling, spill term, both sides, lag 2", ["--oracle", "2", "--terms5", "sp,b2,b3", "--spill-lag", "2"]),
    ("ceiling, spill term, same side, lag 1", ["--oracle", "2", "--terms5", "ss,b2,b3", "--spill-lag", "1"]),
    ("ceiling, spill term, opposite side, lag 1", ["--oracle", "2", "--terms5", "so,b2,b3", "--spill-lag", "1"]),
    ("ceiling on the loop's own error, L3 alone",
     ["--oracle", "2", "--oracle-loop", "--subbands", "L3", "--orx-noise", "-200"]),
    ("ceiling, L3 alone", ["--oracle", "2", "--subbands", "L3"]),
    ("loop, 12 x 12 gain at zero, L3 alone, no ORx noise",
     ["--newton", "--subbands", "L3", "--chain-updates", "4", "--mu", "0x7fff", "--orx-noise", "-200"]),
    ("loop, present loop, 16-tap filters", ["--legacy"]),
    ("loop, present loop", []),
    ("loop, first proposal (model-measured gain)", ["--proposal"]),
    ("loop control, NCO3 85, NCO5 190 MHz", CONTROL + ADOPTED_NCO),
    ("loop control, NCO3 100, NCO5 200 MHz", CONTROL),
    ("loop control, no gain estimate", CONTROL + ADOPTED_NCO + ["--gain-est", "off"]),
    ("loop control, retry", CONTROL + ADOPTED_NCO + ["--retry"]),
    ("loop control, no settling", CONTROL + ADOPTED_NCO + ["--settle", "0"]),
    ("loop control, gain per basis order", CONTROL + ADOPTED_NCO + ["--gain-per-order"]),
    ("loop control, VISIT 2", CONTROL + ADOPTED_NCO + ["--visit", "2"]),
    ("loop control, VISIT 8", CONTROL + ADOPTED_NCO + ["--visit", "8"]),
    ("loop control, reconfiguration at slot 24", CONTROL + ADOPTED_NCO + ["--reconfig-at", "24"]),
    ("loop control, started one slot later", CONTROL[:1] + ["--stability", "65", "--chain-updates", "17",
                                                            "--reconfig-at", "0"] + CONTROL[3:]
     + ADOPTED_NCO),
]


SWEEP_OFFSETS = range(0, 8192, 1024)
SWEEP_SEEDS = (1, 2)


def sweep(a, extra):
    """The loop control over start offsets and ORx noise seeds, two processes
    at a time. Fails if any case misses the stability limit or does not run."""
    import subprocess
    import tempfile
    from concurrent.futures import ThreadPoolExecutor

    here = os.path.abspath(__file__)
    root = a.out or tempfile.mkdtemp()
    cases = [(seed, off) for seed in SWEEP_SEEDS for off in SWEEP_OFFSETS]

    def one(case):
        seed, off = case
        out = os.path.join(root, f"seed{seed}_offset{off}")
        cmd = [sys.executable, here, "--out", out, "--carrier", a.carrier, "--pa-file", a.pa_file,
               "--seed", str(seed), "--start-offset", str(off)] + extra
        done = subprocess.run(cmd, capture_output=True, text=True)
        path = os.path.join(out, "results.json")
        if not os.path.exists(path):
            return case, None, (done.stdout + done.stderr).strip().splitlines()[-1:]
        with open(path) as f:
            return case, json.load(f), ""

    with ThreadPoolExecutor(max_workers=2) as pool:
        results = list(pool.map(one, cases))
    regions = aclr_meas.REGIONS
    print("%-6s%8s" % ("seed", "offset") + "".join("%8s" % r for r in regions)
          + "".join("%8s" % ("rise " + r) for r in regions) + "  quarantine")
    failed = 0
    worst = {r: -1e9 for r in regions}
    low = {r: 1e9 for r in regions}
    for (seed, off), r, err in results:
        if r is None or not r.get("stability"):
            print("%-6d%8d  did not run: %s" % (seed, off, err))
            failed += 1
            continue
        st = r["stability"]
        for k in regions:
            worst[k] = max(worst[k], st["worst_rise"][k])
            low[k] = min(low[k], r["improvement"][k])
        bad = st["quarantined"] is not None or any(st["worst_rise"][k] > MAX_LOSS for k in regions)
        failed += bad
        print("%-6d%8d" % (seed, off) + "".join("%8.2f" % r["improvement"][k] for k in regions)
              + "".join("%8.2f" % st["worst_rise"][k] for k in regions) + "  "
              + ("none" if st["quarantined"] is None else f"slot {st['quarantined']}")
              + ("  FAIL" if bad else ""))
    print("lowest improvement at update 16: " + ", ".join(f"{k} {low[k]:.2f}" for k in regions))
    print("largest rise from update 16 to 64: " + ", ".join(f"{k} {worst[k]:.2f}" for k in regions))
    print(f"{len(cases) - failed} of {len(cases)} cases meet the stability limit")
    return 1 if failed else 0


def study(a):
    """Run every study case in its own process, two at a time, and print one table."""
    import subprocess
    import tempfile
    from concurrent.futures import ThreadPoolExecutor

    here = os.path.abspath(__file__)
    root = a.out or tempfile.mkdtemp()

    def one(item):
        i, (label, extra) = item
        out = os.path.join(root, f"study{i:02d}")
        cmd = [sys.executable, here, "--out", out, "--carrier", a.carrier,
               "--pa-file", a.pa_file] + extra
        done = subprocess.run(cmd, capture_output=True, text=True)
        path = os.path.join(out, "results.json")
        if not os.path.exists(path):
            return label, None, done.stdout + done.stderr
        with open(path) as f:
            return label, json.load(f), ""

    with ThreadPoolExecutor(max_workers=2) as pool:
        results = list(pool.map(one, enumerate(STUDY)))
    lines = ["%-46s" % "case (improvement over bypass, dB)" +
             "".join("%8s" % r for r in aclr_meas.REGIONS) + "  outcomes"]
    failed = 0
    for label, r, err in results:
        if r is None:
            lines.append("%-46s  did not run: %s" % (label, err.strip().splitlines()[-1:]))
            failed += 1
            continue
        counts = {}
        for _, sbn, out in r["outcomes"]:
            if out not in ("UPDATE", "CONFIRM"):
                counts[out] = counts.get(out, 0) + 1
        text = ", ".join(f"{o} {n}" for o, n in counts.items()) or "-"
        lines.append("%-46s" % label + "".join("%8.2f" % r["improvement"][k]
                                                for k in aclr_meas.REGIONS) + "  " + text)
        st = r.get("stability")
        if st:
            lines.append("%-46s" % "  worst rise after slot 16, dB" + "".join(
                "%8.2f" % st["worst_rise"][k] for k in aclr_meas.REGIONS) + "  quarantine "
                + ("none" if st["quarantined"] is None else f"at slot {st['quarantined']}"))
            lines.append("%-46s" % f"  improvement after {st['slots']} slots" + "".join(
                "%8.2f" % st["improvement"][k] for k in aclr_meas.REGIONS))
    print("\n".join(lines))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
