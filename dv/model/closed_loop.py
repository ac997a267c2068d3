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

# ORX GAIN PER SUB-BAND
# The fifth-order sub-bands hold no carrier, so the ORx runs 18 dB hotter there.
ORX_GAIN = (1.0, 1.0, 8.0, 8.0)


def freq_word(hz):
    return int(round(hz / FS * 2 ** 32)) & fm.MASK32


# ---------------------------------------------------------------------------
# FILTER DESIGN
# ---------------------------------------------------------------------------


def quantize_half(h, gain, frac_bits):
    """First eight of sixteen (or 24 of 48) symmetric taps at the given DC gain."""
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
# CLOSED LOOP
# ---------------------------------------------------------------------------


class Loop:
    def __init__(self, a):
        self.a = a
        xi, xq = gen_carrier.read_hex(a.carrier)
        self.xI, self.xQ = xi, xq
        self.period = xi.size
        self.freq = [freq_word(a.f3), freq_word(2 * a.f3)]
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
        self.coef = [(np.zeros(fm.NCOEF, dtype=np.int64), np.zeros(fm.NCOEF, dtype=np.int64))
                     for _ in range(fm.NSB)]
        self.previous = [None] * fm.NSB
        self.provisional = [False] * fm.NSB
        self.res_old = [None] * fm.NSB
        self.updates = [0] * fm.NSB
        self.outcomes = []

        # PA scaled on the bypass output
        self.pa = pa_model.MemoryPolynomialPA()
        y0 = self.chain_output(0, aclr_meas.MEASURE_SAMPLES, bypass=True)
        self.pa.scale_to_aclr(y0, a.aclr_target)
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
        tl = [[(0, list(ci), list(cq))] for ci, cq in self.coef]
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
        yI, yQ, _, _ = self.forward(n0 - WARM, count + WARM + 64, bypass)
        y = (yI + 1j * yQ) / 32768.0
        return y[WARM:WARM + count]

    def measure(self, n0=0):
        y = self.chain_output(n0, aclr_meas.MEASURE_SAMPLES)
        return aclr_meas.aclr(self.pa(y))

    # SLOT
    def capture(self, index, sb):
        """Region-filtered regenerated terms and error of one slot's capture."""
        a = self.a
        pair = fm.PAIR_OF_SB[sb]
        n_r = index * SLOT_SAMPLES + RETUNE_AT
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
        self.orx.retune(n_r, self.freq[pair], UPPER[sb], subband=sb, gain=ORX_GAIN[sb])
        if a.orx_clip is not None:
            self.orx.clip_level = a.orx_clip
        oI, oQ, _ = self.orx.samples(pa_out, n_w0, j_end)
        theta = int(fm.nco_phase(n_r, 0, self.freq[pair])) >> 20
        g = effective_gain(self.norm_gain[sb], theta, UPPER[sb])
        eI, eQ = region_filter(self.rtap[pair], *normalize(oI, oQ, g))

        # regenerated terms, region filtered from the first kept sample
        lo, hi = m_first - n_w0 // 4, m_end - n_w0 // 4
        terms = [region_filter(self.rtap[pair], t[0][lo:hi], t[1][lo:hi])
                 for t in internals["y"][sb]]
        jl, jh = m_first - m_r + self.delay, m_end - m_r + self.delay
        e = (eI[jl:jh], eQ[jl:jh])
        skip = a.rf_settle
        terms = [(t[0][skip:], t[1][skip:]) for t in terms]
        e = (e[0][skip:], e[1][skip:])
        if index == 0 or a.check_lag:
            self.lag_check(terms[pair], eI, eQ, jl + skip)
        return terms, e

    def slot(self, index, sb):
        a = self.a
        pair = fm.PAIR_OF_SB[sb]
        terms, e = self.capture(index, sb)
        acc = fm.correlate(terms, e, pair)
        res, energy = acc[fm.ACC_RES][0], acc[fm.ACC_ENERGY][0]

        # rollback check of the last update of this sub-band
        if self.provisional[sb]:
            r_old, e_old = self.res_old[sb]
            self.provisional[sb] = False
            if res * e_old * 65536 > (65536 + RB_MARGIN) * r_old * energy:
                self.coef[sb] = self.previous[sb]
                self.outcomes.append((index, fm.SB_NAMES[sb], "ROLLBACK"))
                return
        R, p = fm.acc_to_system(acc)
        ci, cq = self.coef[sb]
        r = fm.solve_update(R, p, ci, cq, a.lambda_reg, a.mu, a.norm_bound)
        if r["outcome"] != fm.OUT_UPDATE:
            name = "SOLVE_FAIL" if r["outcome"] == fm.OUT_SOLVE_FAIL else "NORM_FAIL"
            self.outcomes.append((index, fm.SB_NAMES[sb], name))
            return
        self.previous[sb] = self.coef[sb]
        self.coef[sb] = (np.asarray(r["c_new"][0], dtype=np.int64),
                         np.asarray(r["c_new"][1], dtype=np.int64))
        self.provisional[sb] = True
        self.res_old[sb] = (res, energy)
        self.updates[sb] += 1
        self.outcomes.append((index, fm.SB_NAMES[sb], "UPDATE"))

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


def settings_text(loop):
    a = loop.a
    lines = [
        f"carrier {a.carrier}, PA drive {loop.pa.drive:.4f} for {a.aclr_target} dBc",
        f"NCO3_FREQ 0x{loop.freq[0]:08x} ({loop.centre(0) / 1e6:.3f} MHz), "
        f"NCO5_FREQ 0x{loop.freq[1]:08x} ({loop.centre(2) / 1e6:.3f} MHz)",
        f"XTAP third {loop.settings['xtap'][0]}",
        f"XTAP fifth {loop.settings['xtap'][2]}",
        f"ITAP third {loop.settings['itap'][0]}",
        f"ITAP fifth {loop.settings['itap'][2]}",
        f"RTAP third {loop.rtap[0]}",
        f"RTAP fifth {loop.rtap[1]}",
        f"LAMBDA {a.lambda_reg} ({a.lambda_reg * 2.0 ** -20:.2e}), MU 0x{a.mu:04x} "
        f"({a.mu / 32768:.3f}), RB_MARGIN 0x{RB_MARGIN:04x}, NORM_BOUND 0x{a.norm_bound:08x}",
        "NORM_GAIN " + ", ".join(f"{fm.SB_NAMES[s]} ({g[0]}, {g[1]})"
                                 for s, g in zip(SB_ORDER, loop.norm_gain)),
        f"ORx delay {a.orx_delay}, loop delay {loop.delay} sub-band samples, noise "
        f"{a.orx_noise} dBFS, gains {ORX_GAIN}",
    ]
    return "\n".join(lines)


def parse(argv):
    here = os.path.relpath(os.path.dirname(os.path.abspath(__file__)))
    ap = argparse.ArgumentParser(description="Closed-loop sub-band adaptation on the reference model")
    ap.add_argument("--carrier", default=os.path.normpath(os.path.join(here, "..", "tests", "cases",
                                                                      "carrier_100m.hex")))
    ap.add_argument("--updates", type=int, default=16, help="slots per sub-band")
    ap.add_argument("--subbands", default="L3,U3,L5,U5")
    ap.add_argument("--aclr-target", type=float, default=-30.0)
    ap.add_argument("--min-improvement", type=float, default=15.0)
    ap.add_argument("--f3", type=float, default=100e6)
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
    ap.add_argument("--rf-settle", type=int, default=47,
                    help="leading region-filter outputs left out of the correlation")
    ap.add_argument("--lambda-reg", type=int, default=16384, help="LAMBDA, LSB 2^-20")
    ap.add_argument("--norm-bound", type=lambda v: int(v, 0), default=0x04000000,
                    help="NORM_BOUND, LSB 2^-24")
    ap.add_argument("--mu", type=lambda v: int(v, 0), default=0x4000, help="MU, Q1.15")
    ap.add_argument("--orx-delay", type=int, default=3)
    ap.add_argument("--orx-noise", type=float, default=-80.0)
    ap.add_argument("--orx-clip", type=int, default=None)
    ap.add_argument("--check-lag", action="store_true")
    ap.add_argument("--trace", action="store_true", help="measure ACLR after every round")
    ap.add_argument("--experiment-taps", type=int, default=None,
                    help="experiment only: XTAP and ITAP length other than the specified 16")
    ap.add_argument("--experiment-centred", action="store_true",
                    help="experiment only: subtract the projection on x from each basis term")
    ap.add_argument("--experiment-orthogonal", action="store_true",
                    help="experiment only: orthogonalize each basis term against x and the lower terms")
    ap.add_argument("--experiment-cascade", action="store_true",
                    help="experiment only: fifth-order basis from the third-order corrected signal")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--out", default=None, help="folder for results.json")
    return ap.parse_args(argv)


def main(argv=None):
    a = parse(argv)
    if a.experiment_taps:
        # Changes the model's filter length for this run only. Placement and
        # decimation phase keep their rules, so the correction delay is still
        # exactly the filter length.
        fm.NTAPS = a.experiment_taps
        print(f"EXPERIMENT: {fm.NTAPS}-tap XTAP and ITAP instead of the specified 16")
    if a.experiment_centred or a.experiment_orthogonal:
        centre_basis(a.carrier, a.experiment_orthogonal)
    if a.experiment_cascade:
        print("EXPERIMENT: fifth-order pair fed by the third-order corrected signal")
    start = time.time()
    loop = Loop(a)
    print(settings_text(loop))
    bypass = aclr_meas.aclr(loop.pa(loop.carrier_ref))
    rows = [("bypass", bypass)]
    names = a.subbands.split(",")
    order = [fm.SB_NAMES.index(n) for n in names]
    index = 0
    for rnd in range(a.updates):
        for sb in order:
            loop.slot(index, sb)
            if index == 0:
                print(f"alignment peak at lag {loop.last_lag} of the loop delay")
            index += 1
        if a.trace:
            rows.append((f"round {rnd + 1}", loop.measure()))
            print(aclr_meas.format_table(rows[-1:]), flush=True)
    final = loop.measure()
    rows.append((f"after {a.updates} slots", final))
    gain = aclr_meas.improvement(bypass, final)
    rows.append(("improvement", gain))
    print(aclr_meas.format_table([rows[0]] + rows[-2:]))
    counts = {}
    for _, sbn, out in loop.outcomes:
        counts.setdefault(sbn, {}).setdefault(out, 0)
        counts[sbn][out] += 1
    print("outcomes " + "; ".join(f"{k}: " + ", ".join(f"{o} {n}" for o, n in v.items())
                                   for k, v in counts.items()))
    print(f"{time.time() - start:.1f} s")
    if a.out:
        os.makedirs(a.out, exist_ok=True)
        with open(os.path.join(a.out, "results.json"), "w") as f:
            json.dump({"bypass": bypass, "final": final, "improvement": gain,
                       "outcomes": loop.outcomes, "settings": settings_text(loop)}, f, indent=1)
    missed = [r for r in names if gain[r] < a.min_improvement]
    if missed:
        print(f"FAIL improvement under {a.min_improvement} dB in " + ", ".join(missed))
        return 1
    print(f"PASS improvement of at least {a.min_improvement} dB in " + ", ".join(names))
    return 0


if __name__ == "__main__":
    sys.exit(main())
