#!/usr/bin/env python3
import math
import sys

BG_LAT = 6
XT_LAT = 7  # adv cycles from beat 2m+1 at the extractor input to y_L[m]; y_U[m] follows one cycle later
TAPS = 32  # real symmetric taps per sub-band, TAPS / 2 programmed values
PAIRS = 2
TERMS = 3


def rnd(v, s):
    return (v + (1 << (s - 1))) >> s


def sat(v, w):
    hi = (1 << (w - 1)) - 1
    lo = -(1 << (w - 1))
    return hi if v > hi else lo if v < lo else v


def satu(v, w):
    hi = (1 << (w - 1)) - 1
    return hi if v > hi else 0 if v < 0 else v


def s16(v):
    v &= 0xFFFF
    return v - 0x10000 if v & 0x8000 else v


def quarter_table():
    table = []
    for a in range(1024):
        exact = 32767 * math.sin(2 * math.pi * (a + 0.5) / 4096)
        table.append(int(math.floor(abs(exact) + 0.5)) * (1 if exact >= 0 else -1))
    return table


T = quarter_table()


def sin_cos(k):
    q, a = k >> 10, k & 1023
    if q == 0:
        return T[a], T[1023 - a]
    if q == 1:
        return T[1023 - a], -T[a]
    if q == 2:
        return -T[a], -T[1023 - a]
    return -T[1023 - a], T[a]


class Stats:
    def __init__(self):
        self.counts = {}

    def add(self, name, n=1):
        self.counts[name] = self.counts.get(name, 0) + n


def basis(xi, xq, stats):
    """b1, b2, b3 of one sample, each (I, Q)."""
    mag = rnd(xi * xi + xq * xq, 16)
    u = satu(mag, 16)
    u2_raw = rnd(u * u, 12)
    u2 = satu(u2_raw, 16)
    stats.add("u saturated", u != mag)
    stats.add("u2 saturated", u2 != u2_raw)
    b1 = []
    for x in (xi, xq):
        raw = rnd(u * x, 12)
        b1.append(sat(raw, 16))
        stats.add("b1 saturated", b1[-1] != raw)
    b2 = []
    for x in (xi, xq):
        raw = rnd(u2 * x, 12)
        b2.append(sat(raw, 16))
        stats.add("b2 saturated", b2[-1] != raw)
    b3 = []
    for x in b1:
        raw = rnd(u2 * x, 12)
        b3.append(sat(raw, 16))
        stats.add("b3 saturated", b3[-1] != raw)
    return [tuple(b1), tuple(b2), tuple(b3)]


def mix(b, s, c, stats):
    """(vL, vU) of one sample of one basis term."""
    bi, bq = b
    raw = {
        "UI": rnd(bi * c + bq * s, 15),
        "UQ": rnd(bq * c - bi * s, 15),
        "LI": rnd(bi * c - bq * s, 15),
        "LQ": rnd(bq * c + bi * s, 15),
    }
    v = {key: sat(val, 16) for key, val in raw.items()}
    stats.add("mixer saturated", sum(v[k] != raw[k] for k in raw))
    return (v["LI"], v["LQ"]), (v["UI"], v["UQ"])


def fir(half, seq, side, m, stats):
    """y[m] of one sub-band, newest input at n = 4m+3, zero before n = 0."""
    h = list(half) + list(reversed(half))
    if len(h) != TAPS:
        raise SystemExit(f"{len(half)} programmed taps in the trace, the filter has {TAPS // 2}")
    out = []
    for comp in range(2):
        acc = 0
        for i in range(TAPS):
            n = 4 * m + 3 - i
            if n >= 0:
                acc += h[i] * seq[n][side][comp]
        raw = rnd(acc, 15)
        out.append(sat(raw, 16))
        stats.add("fir saturated", out[-1] != raw)
    return tuple(out)


def split_taps(text):
    """Programmed values of one sub-band, value 0 in the low 16 bits of the hex word."""
    word = int(text, 16)
    return [s16(word >> (16 * i)) for i in range(len(text) // 4)]


class Segment:
    """Everything between two resets."""

    def __init__(self, taps):
        self.taps = taps  # [pair][0 lower, 1 upper] -> programmed values
        self.records = []  # (count, fields) of every record out of reset
        self.beats = []  # (x beat, restart[2], freq[2]) per committed beat


def parse(path):
    segments = []
    resets = []
    taps = None
    seg = None
    ended = False
    with open(path, encoding="ascii") as handle:
        for lineno, line in enumerate(handle, 1):
            f = line.split()
            if not f:
                raise SystemExit(f"{path}:{lineno}: empty line")
            if f[0] == "T" and len(f) == 5:
                taps = [[split_taps(f[1]), split_taps(f[2])],
                        [split_taps(f[3]), split_taps(f[4])]]
                continue
            if f[0] == "E" and len(f) == 1:
                ended = True
                continue
            if f[0] != "C" or len(f) != 17 or ended:
                raise SystemExit(f"{path}:{lineno}: cannot parse '{line.strip()}'")
            rec = {
                "rst_n": int(f[1]),
                "adv": int(f[2]),
                "x": int(f[3], 16),
                "restart": (int(f[4]), int(f[6])),
                "freq": (int(f[5], 16), int(f[7], 16)),
                "b": (int(f[8], 16), int(f[9], 16), int(f[10], 16)),
                "ph": (int(f[11], 16), int(f[14], 16)),
                "y": (int(f[12], 16), int(f[15], 16)),
                "upper": (int(f[13]), int(f[16])),
                "line": lineno,
            }
            if rec["rst_n"] == 0:
                resets.append(rec)
                seg = None
                continue
            if seg is None:
                if taps is None:
                    raise SystemExit(f"{path}:{lineno}: no taps before traffic")
                seg = Segment(taps)
                segments.append(seg)
            seg.records.append((len(seg.beats), rec))
            if rec["adv"]:
                seg.beats.append((rec["x"], rec["restart"], rec["freq"]))
    if not ended:
        raise SystemExit(f"{path}: trace has no end marker, the simulation stopped early")
    return segments, resets


def beat_samples(x):
    """[(I, Q) of sample 0, (I, Q) of sample 1]"""
    return [(s16(x), s16(x >> 16)), (s16(x >> 32), s16(x >> 48))]


def pack_beat(samples):
    word = 0
    for i, (vi, vq) in enumerate(samples):
        word |= (vi & 0xFFFF) << (32 * i) | (vq & 0xFFFF) << (32 * i + 16)
    return word


def pack_y(terms):
    word = 0
    for t, (vi, vq) in enumerate(terms):
        word |= (vi & 0xFFFF) << (32 * t) | (vq & 0xFFFF) << (32 * t + 16)
    return word


# Expected outputs per adv index of one segment. Basis terms leave BG_LAT adv
# cycles after their beat, xt_ph_o holds the table indexes of the beat at the
# extractor input in the same cycle, and y_L[m] and y_U[m] appear XT_LAT and
# XT_LAT + 1 adv cycles after beat 2m+1 reaches the extractor.
def model_segment(seg, stats):
    nbeats = len(seg.beats)
    horizon = nbeats + 1  # the last record may sit one index past the last beat

    # basis terms per chain sample n >= 0
    bterms = []  # bterms[n][term] = (I, Q)
    for x, _, _ in seg.beats:
        for smp in beat_samples(x):
            bterms.append(basis(smp[0], smp[1], stats))

    # phase per chain sample, n from -2*BG_LAT. The extractor's first beat
    # after reset has phase 0 on sample 0, so n0 starts at -2*BG_LAT, and a
    # restart with beat b sets n0 = 2b.
    expected = {}
    ph = [dict() for _ in range(PAIRS)]
    v = [[[None] * (2 * nbeats) for _ in range(TERMS)] for _ in range(PAIRS)]  # [pair][term][n] = (vL, vU)
    for p in range(PAIRS):
        first_freq = seg.beats[0][2][p] if nbeats else None
        n0 = -2 * BG_LAT
        freq = first_freq
        for b in range(-BG_LAT, horizon - BG_LAT):
            if b >= 0 and b < nbeats:
                restart, freq_b = seg.beats[b][1][p], seg.beats[b][2][p]
                if restart:
                    n0 = 2 * b
                    stats.add("restarts")
                elif freq_b != freq:
                    raise SystemExit("testbench changed a frequency without a restart")
                freq = freq_b
            elif b >= nbeats:
                break
            ks = []
            for n in (2 * b, 2 * b + 1):
                phase = ((n - n0) * freq) % (1 << 32)
                k = phase >> 20
                ks.append(k)
                if n >= 0:
                    s, c = sin_cos(k)
                    for t in range(TERMS):
                        v[p][t][n] = mix(bterms[n][t], s, c, stats)
            ph[p][b + BG_LAT] = ks[0] | ks[1] << 12

    def y_of(p, upper, m):
        if m < 0:
            return 0
        side = 1 if upper else 0
        return pack_y([fir(seg.taps[p][side], v[p][t], side, m, stats) for t in range(TERMS)])

    for a in range(horizon):
        exp = {}
        if a >= BG_LAT and a - BG_LAT < nbeats:
            beat = a - BG_LAT
            exp["b"] = tuple(
                pack_beat([bterms[2 * beat][t], bterms[2 * beat + 1][t]]) for t in range(TERMS))
        elif a < BG_LAT:
            exp["b"] = (0, 0, 0)
        for p in range(PAIRS):
            if a in ph[p]:
                exp[f"ph{p}"] = ph[p][a]
            if a < BG_LAT:
                exp[f"y{p}"] = (0, 0)
            elif (a - 1 - BG_LAT - XT_LAT) % 2 == 0:
                m = (a - 1 - BG_LAT - XT_LAT) // 2
                if 4 * m + 3 < 2 * nbeats:
                    exp[f"y{p}"] = (y_of(p, False, m), 0)
            else:
                m = (a - 2 - BG_LAT - XT_LAT) // 2
                if 4 * m + 3 < 2 * nbeats:
                    exp[f"y{p}"] = (y_of(p, True, m), 1)
        expected[a] = exp
    return expected


def main():
    if len(sys.argv) != 2:
        raise SystemExit("usage: check_fwd1.py TRACE")
    segments, resets = parse(sys.argv[1])
    stats = Stats()
    mismatches = []
    compared = {"records": 0, "basis beats": 0, "phase pairs": 0, "sub-band samples": 0}

    for rec in resets:
        # every output is at its reset value while rst_n is low
        compared["records"] += 1
        bad = rec["b"] != (0, 0, 0) or rec["y"] != (0, 0) or rec["upper"] != (0, 0)
        for p in range(PAIRS):
            bad |= rec["ph"][p] != (rec["freq"][p] >> 20) << 12
        if bad:
            mismatches.append(f"line {rec['line']}: output not at reset value")

    for seg in segments:
        if not seg.beats:
            continue
        expected = model_segment(seg, stats)
        last = None
        for count, rec in seg.records:
            exp = expected.get(count)
            if exp is None:
                raise SystemExit(f"line {rec['line']}: no model value for adv index {count}")
            compared["records"] += 1
            fresh = rec["adv"] and count != last
            last = count
            if "b" in exp:
                if rec["b"] != exp["b"]:
                    mismatches.append(f"line {rec['line']} index {count}: basis {rec['b']} != {exp['b']}")
                elif rec["adv"]:
                    compared["basis beats"] += 1
            for p in range(PAIRS):
                key = f"ph{p}"
                if key in exp:
                    if rec["ph"][p] != exp[key]:
                        mismatches.append(
                            f"line {rec['line']} index {count}: pair {p} ph {rec['ph'][p]:06x} != {exp[key]:06x}")
                    elif fresh:
                        compared["phase pairs"] += 1
                key = f"y{p}"
                if key in exp:
                    y, up = exp[key]
                    if rec["y"][p] != y or rec["upper"][p] != up:
                        mismatches.append(
                            f"line {rec['line']} index {count}: pair {p} y {rec['y'][p]:024x}/{rec['upper'][p]}"
                            f" != {y:024x}/{up}")
                    elif fresh and count >= 1 + BG_LAT + XT_LAT:
                        compared["sub-band samples"] += 1

    for name, value in compared.items():
        print(f"compared {name}: {value}")
    for name in sorted(stats.counts):
        print(f"model {name}: {stats.counts[name]}")
    print(f"segments: {len(segments)}, reset records: {len(resets)}")
    print(f"mismatches: {len(mismatches)}")
    for line in mismatches[:10]:
        print("  " + line)
    if mismatches:
        sys.exit(1)
    if compared["sub-band samples"] == 0 or compared["basis beats"] == 0:
        print("nothing compared")
        sys.exit(1)
    for name in ("u saturated", "b1 saturated", "b3 saturated", "mixer saturated", "fir saturated", "restarts"):
        if stats.counts.get(name, 0) == 0:
            print(f"stimulus never reached: {name}")
            sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
