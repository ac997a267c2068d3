#!/usr/bin/env python3
"""Checks the fuj_fwd_path unit test log against the forward-path arithmetic.

The expected output is computed in the sample domain straight from the
interface specification (section "Forward-path arithmetic"): basis terms,
NCO, mixing, decimation, predistortion, interpolation, up-shift and the
saturating sum. The predistorter, with its per-bank shift, is the reference
model's own. Every cycle with at least 42 entered beats in its reset epoch
must show the result of beat e - 42 on fp_beat_o, where e counts the beats
entered before that cycle, so the latency and the hold during stalls are
checked with the data.
"""
import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from fuj_model import predistort  # noqa: E402

NSB = 4
NCOEF = 12
EXP_WORD = 12
EXP_MAX = 15
LATENCY = 42
WINDOW = 42  # beats b0 - 42 .. b0 + 41 around a settings commit are unspecified
NHALF = 16  # programmed values of a 32-tap symmetric filter
FC_BYPASS = 0
FC_NCO3 = 1
FC_XTAP = 65
FC_ITAP = 1089


# ARITHMETIC OPERATORS
def rnd(v, s):
    return (v + (1 << (s - 1))) >> s


def sat(v, w):
    lo, hi = -(1 << (w - 1)), (1 << (w - 1)) - 1
    return np.clip(v, lo, hi)


def satu(v, w):
    return np.clip(v, 0, (1 << (w - 1)) - 1)


def s16(v):
    v &= 0xFFFF
    return v - 0x10000 if v & 0x8000 else v


# QUARTER-WAVE TABLE, computed here from its definition
def qwave():
    t = []
    for a in range(1024):
        exact = 32767 * math.sin(2 * math.pi * (a + 0.5) / 4096)
        t.append(int(math.floor(exact + 0.5)))
    return np.array(t, dtype=np.int64)


TABLE = qwave()
CLAMPS = {"z": 0, "w": 0}  # clamped predistorter and interpolator outputs seen by the model


def sincos(phi):
    k = (phi >> 20) & 0xFFF
    q = k >> 10
    a = k & 1023
    ta = TABLE[a]
    tb = TABLE[1023 - a]
    s = np.select([q == 0, q == 1, q == 2, q == 3], [ta, tb, -ta, -tb])
    c = np.select([q == 0, q == 1, q == 2, q == 3], [tb, -ta, -tb, ta])
    return s, c


class Settings:
    def __init__(self, word):
        self.bypass = (word >> FC_BYPASS) & 1
        self.freq = [(word >> (FC_NCO3 + 32 * p)) & 0xFFFFFFFF for p in range(2)]
        self.xtap = []
        self.itap = []
        for s in range(NSB):
            xt = [s16(word >> (FC_XTAP + 16 * (NHALF * s + i))) for i in range(NHALF)]
            it = [s16(word >> (FC_ITAP + 16 * (NHALF * s + i))) for i in range(NHALF)]
            self.xtap.append(np.array(xt + xt[::-1], dtype=np.int64))
            self.itap.append(np.array(it + it[::-1], dtype=np.int64))


def fir_taps(h, v, start, step, count):
    """out[j] = sum_i h[i] v[start + step j - i], v zero outside its range."""
    ntap = len(h)
    last = start + step * (count - 1)
    tail = max(0, last - len(v) + 1)
    pad = np.concatenate([np.zeros(ntap, dtype=np.int64), v, np.zeros(tail, dtype=np.int64)])
    acc = np.zeros(count, dtype=np.int64)
    idx = start + step * np.arange(count)
    for i in range(ntap):
        acc += h[i] * pad[idx - i + ntap]
    return acc


def model(xi, xq, settings, n0, coef_i, coef_q, coef_e, fifth):
    """Expected output samples for one settings segment.

    xi, xq: entered samples of the epoch. n0: per pair, first sample of the
    NCO phase. coef_i, coef_q: per sub-band arrays [M, 12] of the mantissas
    used by sub-band sample m, and coef_e per sub-band arrays [M] of the
    shifts. Also returns, per present sub-band, the predistorter output and
    its clamp flags for the per-shift tally.
    """
    n = len(xi)
    nsub = n // 4 + 8

    # basis terms
    u = satu(rnd(xi * xi + xq * xq, 16), 16)
    u2 = satu(rnd(u * u, 12), 16)
    b1 = (sat(rnd(u * xi, 12), 16), sat(rnd(u * xq, 12), 16))
    b2 = (sat(rnd(u2 * xi, 12), 16), sat(rnd(u2 * xq, 12), 16))
    b3 = (sat(rnd(u2 * b1[0], 12), 16), sat(rnd(u2 * b1[1], 12), 16))
    terms = [b1, b2, b3]

    out_i = (1 << 15) * xi
    out_q = (1 << 15) * xq
    pd_out = {}
    npair = 2 if fifth else 1
    samples = np.arange(n, dtype=np.int64)
    for p in range(npair):
        phi = ((samples - n0[p]) * settings.freq[p]) % (1 << 32)
        s, c = sincos(phi)
        w = []
        for sb in (2 * p, 2 * p + 1):
            upper = sb % 2 == 1
            y = []
            for bi, bq in terms:
                if upper:
                    vi = sat(rnd(bi * c + bq * s, 15), 16)
                    vq = sat(rnd(bq * c - bi * s, 15), 16)
                else:
                    vi = sat(rnd(bi * c - bq * s, 15), 16)
                    vq = sat(rnd(bq * c + bi * s, 15), 16)
                h = settings.xtap[sb]
                yi = sat(rnd(fir_taps(h, vi, 3, 4, nsub), 15), 16)
                yq = sat(rnd(fir_taps(h, vq, 3, 4, nsub), 15), 16)
                y.append((yi, yq))
            # memory polynomial, expected values from the reference model
            shift = coef_e[sb][:nsub]
            zi, zq = predistort(y, coef_i[sb][:nsub], coef_q[sb][:nsub], shift)

            # The sum is formed here a second time to find the clamped samples.
            # It must agree with the model wherever it did not clamp.
            pi = np.zeros(nsub, dtype=np.int64)
            pq = np.zeros(nsub, dtype=np.int64)
            for k in range(3):
                for d in range(4):
                    yi = np.concatenate([np.zeros(d, dtype=np.int64), y[k][0][: nsub - d]])
                    yq = np.concatenate([np.zeros(d, dtype=np.int64), y[k][1][: nsub - d]])
                    ci = coef_i[sb][:nsub, 4 * k + d]
                    cq = coef_q[sb][:nsub, 4 * k + d]
                    pi += ci * yi - cq * yq
                    pq += ci * yq + cq * yi
            half = np.left_shift(np.int64(1), 13 + shift)
            ri = (pi + half) >> (14 + shift)
            rq = (pq + half) >> (14 + shift)
            if np.any(sat(ri, 16) != zi) or np.any(sat(rq, 16) != zq):
                raise SystemExit("checker sum disagrees with the reference predistorter")
            clamp = (ri != zi) | (rq != zq)
            CLAMPS["z"] += int(np.count_nonzero(zi != ri) + np.count_nonzero(zq != rq))
            if not settings.bypass:
                pd_out[sb] = (zi, zq, clamp)
            if settings.bypass:
                zi = zi * 0
                zq = zq * 0
            # zero-stuffed interpolation, z[m] at 4m + 4
            zui = np.zeros(4 * nsub + 8, dtype=np.int64)
            zuq = np.zeros(4 * nsub + 8, dtype=np.int64)
            zui[4 * np.arange(nsub) + 4] = zi
            zuq[4 * np.arange(nsub) + 4] = zq
            g = settings.itap[sb]
            wi_full = rnd(fir_taps(g, zui, 2 * NHALF, 1, n), 14)
            wq_full = rnd(fir_taps(g, zuq, 2 * NHALF, 1, n), 14)
            wi = sat(wi_full, 16)
            wq = sat(wq_full, 16)
            CLAMPS["w"] += int(np.count_nonzero(wi != wi_full) + np.count_nonzero(wq != wq_full))
            w.append((wi, wq))
        (wli, wlq), (wui, wuq) = w
        ai, aq = wui + wli, wuq + wlq
        bi_, bq_ = wui - wli, wuq - wlq
        out_i = out_i + ai * c - bq_ * s
        out_q = out_q + aq * c + bi_ * s
    yi = rnd(out_i, 15)
    yq = rnd(out_q, 15)
    sat_flag = (yi != sat(yi, 16)) | (yq != sat(yq, 16))
    return sat(yi, 16), sat(yq, 16), sat_flag, pd_out


def parse(path):
    cycles = []
    events = []
    fifth = None
    with open(path, encoding="ascii") as handle:
        for line in handle:
            f = line.split()
            if not f:
                continue
            if f[0] == "F":
                fifth = int(f[1])
            elif f[0] == "D":
                continue  # internal probes of a +debug=1 run, for debugging only
            elif f[0] == "T":
                cycles.append(
                    dict(
                        t=int(f[1]),
                        rst=int(f[2]),
                        adv=int(f[3]),
                        beat=int(f[4], 16),
                        even=int(f[5]),
                        restart=int(f[6]),
                        sel=int(f[7], 16),
                        out=int(f[8], 16),
                        sat=int(f[9]),
                    )
                )
            elif f[0] == "C":
                events.append(("C", int(f[1]), int(f[2], 16)))
            elif f[0] == "K":
                events.append(("K", int(f[1]), int(f[2]), int(f[3]), int(f[4]), int(f[5], 16)))
            else:
                raise SystemExit("unparsed log line: " + line.strip())
    if fifth is None:
        raise SystemExit("log has no build line")
    return fifth, cycles, events


def check(path, verbose):
    fifth, cycles, events = parse(path)
    by_cycle = {}
    for ev in events:
        by_cycle.setdefault(ev[1], []).append(ev)

    cfg_word = 0
    bank = [[[0] * (NCOEF + 1) for _ in range(2)] for _ in range(NSB)]
    stats = dict(flips=0, restarts=0, coef_writes=0, stalls=0, bypass_beats=0, shift_flips=0)
    per_shift = {e: [0, 0, 0] for e in range(EXP_MAX + 1)}  # checked, nonzero, clamped
    beats_compared = set()
    compared = 0
    mismatches = 0
    excluded = 0
    sat_seen = 0
    epochs = 0
    report = []

    i = 0
    while i < len(cycles):
        # skip reset cycles, then collect one epoch
        if cycles[i]["rst"]:
            for ev in by_cycle.get(cycles[i]["t"], []):
                if ev[0] == "C":
                    cfg_word = ev[2]
                else:
                    store_word(bank, ev)
            i += 1
            continue
        epoch = []
        while i < len(cycles) and not cycles[i]["rst"]:
            epoch.append(cycles[i])
            i += 1
        epochs += 1

        # entered beats with the settings, selects and banks they saw
        beats = []
        commits = [(0, cfg_word, 3)]  # (beat b0, settings, restarted pairs)
        coef_at = []
        entered = []
        last_sel = 0
        for cyc in epoch:
            for ev in by_cycle.get(cyc["t"], []):
                if ev[0] == "C":
                    cfg_word = ev[2]
                    commits.append((len(beats), cfg_word, None))
                else:
                    store_word(bank, ev)
                    stats["coef_writes"] += 1
            entered.append(len(beats))
            if not cyc["adv"]:
                stats["stalls"] += 1
            if cyc["adv"]:
                b = len(beats)
                if cyc["even"] != (1 if b % 2 == 0 else 0):
                    raise SystemExit("stimulus even flag out of step at cycle %d" % cyc["t"])
                if b % 2 == 0:
                    if b > 0:
                        flipped = cyc["sel"] ^ last_sel
                        stats["flips"] += bin(flipped).count("1")
                        for s in range(NSB):
                            shifts = (bank[s][0][EXP_WORD], bank[s][1][EXP_WORD])
                            if (flipped >> s) & 1 and shifts[0] != shifts[1]:
                                stats["shift_flips"] += 1
                    last_sel = cyc["sel"]
                    coef_at.append([list(bank[s][(cyc["sel"] >> s) & 1]) for s in range(NSB)])
                if commits[-1][2] is None and commits[-1][0] == b:
                    commits[-1] = (b, commits[-1][1], cyc["restart"])
                    stats["restarts"] += bin(cyc["restart"]).count("1")
                elif cyc["restart"]:
                    raise SystemExit("restart without a commit at cycle %d" % cyc["t"])
                beats.append(cyc["beat"])
        nbeat = len(beats)
        if nbeat == 0:
            continue

        xs = np.zeros(2 * nbeat, dtype=np.int64)
        xq = np.zeros(2 * nbeat, dtype=np.int64)
        for b, word in enumerate(beats):
            xs[2 * b] = s16(word)
            xq[2 * b] = s16(word >> 16)
            xs[2 * b + 1] = s16(word >> 32)
            xq[2 * b + 1] = s16(word >> 48)
        nsub_all = (2 * nbeat) // 4 + 8
        coef_i = []
        coef_q = []
        coef_e = []
        for s in range(NSB):
            ci = np.zeros((nsub_all, NCOEF), dtype=np.int64)
            cq = np.zeros((nsub_all, NCOEF), dtype=np.int64)
            ce = np.zeros(nsub_all, dtype=np.int64)
            for m, sets in enumerate(coef_at[:nsub_all]):
                ci[m] = [s16(c) for c in sets[s][:NCOEF]]
                cq[m] = [s16(c >> 16) for c in sets[s][:NCOEF]]
                ce[m] = sets[s][EXP_WORD]
            # sub-band samples past the last even beat keep the last set
            if coef_at:
                ci[len(coef_at):] = ci[len(coef_at) - 1]
                cq[len(coef_at):] = cq[len(coef_at) - 1]
                ce[len(coef_at):] = ce[len(coef_at) - 1]
            coef_i.append(ci)
            coef_q.append(cq)
            coef_e.append(ce)

        # one model run per settings segment
        expected = {}
        shift_of = {}  # compared beat 2m -> per sub-band (shift, nonzero, clamped)
        n0 = [0, 0]
        for j, (b0, word, restarted) in enumerate(commits):
            for p in range(2):
                if restarted and (restarted >> p) & 1:
                    n0[p] = 2 * b0
            settings = Settings(word)
            lo = b0 + WINDOW if j > 0 else 0
            hi = commits[j + 1][0] - WINDOW if j + 1 < len(commits) else nbeat
            if hi <= lo:
                continue
            yi, yq, sflag, pd_out = model(xs, xq, settings, list(n0), coef_i, coef_q, coef_e,
                                          fifth)
            if settings.bypass:
                stats["bypass_beats"] += hi - lo
            for b in range(lo + lo % 2, hi, 2):
                m = b // 2
                shift_of[b] = [(int(coef_e[sb][m]), bool(zi[m] or zq[m]), bool(clamp[m]))
                               for sb, (zi, zq, clamp) in pd_out.items() if m < zi.size]
            for b in range(lo, hi):
                word = 0
                for k, v in enumerate((yi[2 * b], yq[2 * b], yi[2 * b + 1], yq[2 * b + 1])):
                    word |= (int(v) & 0xFFFF) << (16 * k)
                expected[b] = (word, int(sflag[2 * b] or sflag[2 * b + 1]))

        for cyc, e in zip(epoch, entered):
            b = e - LATENCY
            if b < 0:
                continue
            if b not in expected:
                excluded += 1
                continue
            want, want_sat = expected[b]
            compared += 1
            if (epochs, b) not in beats_compared:
                for shift, nonzero, clamped in shift_of.get(b, []):
                    per_shift[shift][0] += 1
                    per_shift[shift][1] += nonzero
                    per_shift[shift][2] += clamped
            beats_compared.add((epochs, b))
            sat_seen += want_sat
            if cyc["out"] != want or cyc["sat"] != want_sat:
                mismatches += 1
                if len(report) < 10:
                    report.append(
                        "cycle %d beat %d: expected %016x sat %d, seen %016x sat %d"
                        % (cyc["t"], b, want, want_sat, cyc["out"], cyc["sat"])
                    )

    print("fwd3 check %s: FIFTH_EN=%d epochs=%d beats compared=%d in %d cycles, mismatches=%d, "
          "excluded cycles (commit windows)=%d, saturated=%d"
          % (path, fifth, epochs, len(beats_compared), compared, mismatches, excluded, sat_seen))
    print("  stimulus: stall cycles=%d bank flips=%d (%d to another shift) NCO restarts=%d "
          "coefficient writes=%d bypassed beats=%d"
          % (stats["stalls"], stats["flips"], stats["shift_flips"], stats["restarts"],
             stats["coef_writes"], stats["bypass_beats"]))
    for line in report:
        print("  " + line)
    ok = compared > 0 and mismatches == 0
    return ok, stats, sat_seen, epochs, per_shift


def store_word(bank, ev):
    _, _, sb, bk, idx, word = ev
    if idx == EXP_WORD and word > EXP_MAX:
        raise SystemExit("shift %d outside 0..%d in the log" % (word, EXP_MAX))
    bank[sb][bk][idx] = word


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("logs", nargs="+")
    ap.add_argument("-v", action="store_true")
    args = ap.parse_args()
    ok = True
    total = dict(flips=0, restarts=0, coef_writes=0, stalls=0, bypass_beats=0, saturated=0,
                 epochs=0, shift_flips=0)
    shifts = {e: [0, 0, 0] for e in range(EXP_MAX + 1)}
    for log in args.logs:
        one_ok, stats, sat_seen, epochs, per_shift = check(log, args.v)
        ok = ok and one_ok
        for key, value in stats.items():
            total[key] += value
        total["saturated"] += sat_seen
        total["epochs"] += epochs - 1
        for e, counts in per_shift.items():
            shifts[e] = [a + b for a, b in zip(shifts[e], counts)]

    # Every shift must reach compared beats with a nonzero output, and a
    # small shift must also clamp.
    print("predistorter samples checked per shift E (checked, nonzero, clamped):")
    for e in range(EXP_MAX + 1):
        checked, nonzero, clamped = shifts[e]
        print("  E=%2d %7d %7d %6d" % (e, checked, nonzero, clamped))
        if nonzero == 0:
            print("not exercised: shift %d" % e)
            ok = False
    if sum(shifts[e][2] for e in range(1, 4)) == 0:
        print("not exercised: saturation at a shift of 1 to 3")
        ok = False
    # the runs together must have exercised every feature
    for key, value in total.items():
        if value == 0:
            print("not exercised: %s" % key)
            ok = False
    print("model clamps: predistorter outputs %d, interpolator outputs %d" % (CLAMPS["z"], CLAMPS["w"]))
    if CLAMPS["z"] == 0 or CLAMPS["w"] == 0:
        print("not exercised: internal saturation")
        ok = False
    print("PASS" if ok else "FAIL")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
