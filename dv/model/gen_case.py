import argparse
import os
import sys
import zlib

import numpy as np
from scipy.signal import firwin, remez

import fuj_model as fm

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "unit", "regs"))
import regmap_spec  # noqa: E402

SPEC = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "doc", "interface.rst")

FS = 921.6e6
OFFSET3 = 150e6
OFFSET5 = 250e6
TESTS = ("fwd_basic", "fwd_swap", "fwd_reconfig", "fwd_bypass", "regs_map", "fwd_reset", "fwd_minimal",
         "regs_minimal", "cfr_peaks", "cfr_close", "cfr_busy", "cfr_bu1", "cfr_commit", "cfr_latency", "cfr_regs",
         "regs_fields", "regs_fields_minimal", "fwd_flip_cfr", "fwd_commit_wait", "fwd_reconfig_pend")

# CHAIN WINDOW OFFSETS
CTRL, COMMIT, STATUS, SWAP = 0x000, 0x004, 0x008, 0x00C
IRQ_STATUS, IRQ_ENABLE, QUAR_RELEASE = 0x010, 0x014, 0x018
IDLE_CNT, STALL_CNT, SAT_CNT = 0x020, 0x024, 0x028
FWD_CTRL, NCO3, NCO5 = 0x040, 0x044, 0x048
NOM_DELAY, LAMBDA = 0x050, 0x054
CFR_CTRL = 0x800
CFR_TAPS = 29


def xtap(sb, i):
    return fm.xtap_offset(sb, i)


def itap(sb, i):
    return fm.itap_offset(sb, i)


def coef(sb, k, i):
    return 0x400 + 128 * sb + 64 * k + 4 * i


def cfr_thresh(t):
    return 0x804 + 4 * t


def cfr_pulse(t, i):
    return 0x900 + 256 * t + 4 * i


def coef_exp(sb, k):
    return 0x430 + 128 * sb + 64 * k


def base(c):
    return 0x1000 * (c + 1)


class Script:
    def __init__(self):
        self.lines = []

    def w(self, addr, data, strb=0xF):
        self.lines.append(f"W {addr & 0xFFFF:04x} {data & fm.MASK32:08x} {strb:x}")

    def r(self, addr):
        self.lines.append(f"R {addr & 0xFFFF:04x}")

    def wait(self, cycles):
        self.lines.append(f"WAIT {int(cycles)}")

    def sync(self):
        self.lines.append("SYNC")

    def tight(self, on=True):
        self.lines.append("TIGHT" if on else "LOOSE")

    def loose(self):
        self.tight(False)

    def hold(self, c, on=True):
        self.lines.append(f"{'HOLD' if on else 'RELEASE'} {c}")

    def text(self):
        return "\n".join(self.lines) + "\n"


# ---------------------------------------------------------------------------
# SETTINGS
# ---------------------------------------------------------------------------


def freq_word(hz):
    return int(round(hz / FS * 2 ** 32)) & fm.MASK32


def quantize(h, gain, frac_bits):
    """First half of a symmetric filter at DC gain `gain`, saturated to 16 bits."""
    h = np.asarray(h, dtype=np.float64)
    h = 0.5 * (h + h[::-1])
    h = h / h.sum() * gain
    q = np.clip(np.round(h[:fm.XTAPS] * (1 << frac_bits)), -32768, 32767)
    return [int(v) for v in q]


def design_filters(rng, gain=1.0):
    """Equiripple decimation (Q1.15, DC gain 1) and interpolation (Q2.14, DC gain 4) taps, pass band near
    80 MHz from the sub-band centre and stop band from 35 to 50 MHz further out. gain scales both."""
    pass_hz = float(rng.uniform(70e6, 85e6))
    stop_hz = pass_hz + float(rng.uniform(35e6, 50e6))
    h = remez(fm.NTAPS, [0, pass_hz, stop_hz, FS / 2], [1, 0], weight=[1, 10], fs=FS)
    return quantize(h, gain, 15), quantize(h, 4.0 * gain, 14)


def full_range_taps(rng):
    """Taps drawn over the whole 16-bit range, the end values included, so that the filter sums saturate."""
    pick = lambda: [int(v) for v in rng.choice([-32768, 32767, int(rng.integers(-32768, 32768))], fm.XTAPS)]
    return pick(), pick()


# Tap kinds of the sub-bands of chain c with wild taps, rotated by c: a designed
# filter, a full-range set and a designed filter at four times its gain, whose
# extractor clips on peaks and whose interpolator clips on a loud correction.
WILD_KINDS = ("designed", "full", "hot", "designed")


def chain_settings(rng, fifth, wild_chain=None):
    s = {
        "nco3": freq_word(OFFSET3 + rng.uniform(-5e6, 5e6)),
        "nco5": freq_word(OFFSET5 + rng.uniform(-5e6, 5e6)),
        "xtap": [],
        "itap": [],
    }
    for sb in range(4 if fifth else 2):
        kind = "designed" if wild_chain is None else WILD_KINDS[(sb + wild_chain) % len(WILD_KINDS)]
        if kind == "full":
            xt, it = full_range_taps(rng)
        else:
            xt, it = design_filters(rng, 4.0 if kind == "hot" else 1.0)
        s["xtap"].append(xt)
        s["itap"].append(it)
    return s


def random_coefs(rng, max_mag=0.5):
    mag = max_mag * np.sqrt(rng.uniform(0.0, 1.0, fm.NCOEF))
    ang = rng.uniform(0.0, 2 * np.pi, fm.NCOEF)
    ci = np.round(mag * np.cos(ang) * (1 << 14)).astype(int)
    cq = np.round(mag * np.sin(ang) * (1 << 14)).astype(int)
    return [((int(q) & 0xFFFF) << 16) | (int(i) & 0xFFFF) for i, q in zip(ci, cq)]


def n_sb(fifth):
    return 4 if fifth else 2


def program_fwd(sc, c, s, fifth, bypass=0):
    b = base(c)
    sc.w(b + FWD_CTRL, bypass)
    sc.w(b + NCO3, s["nco3"])
    if fifth:
        sc.w(b + NCO5, s["nco5"])
    for sb in range(n_sb(fifth)):
        for i in range(fm.XTAPS):
            sc.w(b + xtap(sb, i), s["xtap"][sb][i] & 0xFFFF)
            sc.w(b + itap(sb, i), s["itap"][sb][i] & 0xFFFF)


def program_bank(sc, c, sb, bank, words):
    for i, word in enumerate(words):
        sc.w(base(c) + coef(sb, bank, i), word)


def setup(sc, rng, n, fifth, sel, bypass=0, wild=False):
    """Program and commit every chain, then load bank 1 and swap it in. With wild, chain c > 0 takes the
    tap kinds of WILD_KINDS and chain 0 keeps designed filters."""
    cfg = []
    for c in range(n):
        s = chain_settings(rng, fifth, c if wild and c > 0 else None)
        cfg.append(s)
        program_fwd(sc, c, s, fifth, bypass)
        sc.w(base(c) + COMMIT, 1)
    sc.sync()
    for c in range(n):
        for sb in range(n_sb(fifth)):
            program_bank(sc, c, sb, 1 - sel[c][sb], random_coefs(rng))
        sc.w(base(c) + SWAP, (1 << n_sb(fifth)) - 1)
        for sb in range(n_sb(fifth)):
            sel[c][sb] ^= 1
    sc.sync()
    return cfg


def readback(sc, rng, n, fifth):
    for c in range(n):
        b = base(c)
        sb = int(rng.integers(0, n_sb(fifth)))
        sc.r(b + xtap(sb, int(rng.integers(0, fm.XTAPS))))
        sc.r(b + itap(sb, int(rng.integers(0, fm.XTAPS))))
        sc.r(b + NCO3)
        sc.r(b + coef(sb, 0, int(rng.integers(0, 12))))
        sc.r(b + coef(sb, 1, int(rng.integers(0, 12))))
        sc.r(b + STATUS)
        sc.r(b + FWD_CTRL)


def counters(sc, n):
    for c in range(n):
        sc.r(base(c) + SAT_CNT)
        sc.r(base(c) + IDLE_CNT)


def finish(sc, rng, n, fifth, settle=0):
    """Read every chain back and then its counters, after settle quiet cycles."""
    readback(sc, rng, n, fifth)
    if settle:
        sc.wait(settle)
    counters(sc, n)
    sc.wait(200)


# ---------------------------------------------------------------------------
# TESTS
# ---------------------------------------------------------------------------


def t_fwd_basic(sc, rng, n, fifth):
    sel = [[0] * 4 for _ in range(n)]
    setup(sc, rng, n, fifth, sel, wild=True)
    sc.wait(2000)
    finish(sc, rng, n, fifth, 2000)


def t_fwd_swap(sc, rng, n, fifth):
    sel = [[0] * 4 for _ in range(n)]
    setup(sc, rng, n, fifth, sel, wild=True)
    sc.wait(1000)
    nsb = n_sb(fifth)
    for rnd in range(4):
        for c in range(n):
            b = base(c)
            subset = [sb for sb in range(nsb) if rng.uniform() < 0.6] or [int(rng.integers(0, nsb))]
            for sb in subset:
                program_bank(sc, c, sb, 1 - sel[c][sb], random_coefs(rng))
            sb0 = subset[0]
            # refused: active bank, then partial strobe on the inactive bank
            sc.w(b + coef(sb0, sel[c][sb0], 0), 0x1234_5678)
            sc.w(b + coef(sb0, 1 - sel[c][sb0], 1), 0x0BAD_0BAD, int(rng.choice([0x1, 0x3, 0x7, 0xE, 0x0])))
            mask = sum(1 << sb for sb in subset)
            sc.w(b + SWAP, mask)
            for sb in subset:
                sel[c][sb] ^= 1
            # refused while the flip is pending
            other = int(rng.integers(0, nsb))
            sc.w(b + coef(other, 1 - sel[c][other], 2), 0x0100_0100)
            sc.w(b + SWAP, mask)
            sc.r(b + STATUS)
            sc.r(b + coef(sb0, sel[c][sb0], 0))
        sc.wait(int(rng.integers(100, 800)))
        for c in range(n):
            sc.r(base(c) + STATUS)
        sc.sync()
    finish(sc, rng, n, fifth, 1000)


def t_fwd_reconfig(sc, rng, n, fifth):
    sel = [[0] * 4 for _ in range(n)]
    cfg = setup(sc, rng, n, fifth, sel)
    sc.wait(1500)
    # third-order pair of one chain moves: new NCO word and taps
    rc = int(rng.integers(0, n))
    b = base(rc)
    sc.w(b + NCO3, freq_word(OFFSET3 + rng.uniform(5e6, 10e6)))
    for sb in (0, 1):
        xt, it = design_filters(rng)
        for i in range(fm.XTAPS):
            sc.w(b + xtap(sb, i), xt[i] & 0xFFFF)
            sc.w(b + itap(sb, i), it[i] & 0xFFFF)
    sc.w(b + COMMIT, 1)
    sc.wait(300)
    for k in range(2):
        sc.r(b + coef(0, k, 0))
        sc.r(b + coef(1, k, 5))
    if fifth:
        sc.r(b + coef(2, sel[rc][2], 3))
    sc.r(b + STATUS)
    sc.sync()
    for sb in (0, 1):
        program_bank(sc, rc, sb, 1 - sel[rc][sb], random_coefs(rng))
    sc.w(b + SWAP, 0x3)
    sc.sync()
    sc.wait(1500)
    # a commit that leaves the forward path as it is: same tap rewritten, adaptation settings changed
    nc = (rc + 1) % n
    b = base(nc)
    sc.w(b + xtap(0, 3), cfg[nc]["xtap"][0][3] & 0xFFFF)
    sc.w(b + NCO3, cfg[nc]["nco3"])
    sc.w(b + NOM_DELAY, int(rng.integers(0, 1951)))
    sc.w(b + LAMBDA, int(rng.integers(0, 0x10000)))
    sc.w(b + COMMIT, 1)
    sc.wait(500)
    sc.r(b + STATUS)
    sc.r(b + coef(0, sel[nc][0], 0))
    if fifth:
        # fifth-order pair of another chain: the upper eight XTAP and ITAP values only, NCO unchanged
        fc = (rc + 2) % n
        b = base(fc)
        xt, it = design_filters(rng)
        for i in range(fm.XTAPS // 2, fm.XTAPS):
            sc.w(b + xtap(3, i), xt[i] & 0xFFFF)
            sc.w(b + itap(2, i), it[i] & 0xFFFF)
        sc.w(b + COMMIT, 1)
        sc.wait(300)
        sc.r(b + coef(3, 0, 0))
        sc.r(b + coef(3, 1, 0))
        sc.r(b + coef(0, sel[fc][0], 1))
    sc.sync()
    sc.wait(1500)
    # the last stored ITAP value of U3 alone is a reconfiguration of the third-order pair
    b = base(nc)
    sc.w(b + itap(1, fm.XTAPS - 1), (cfg[nc]["itap"][1][fm.XTAPS - 1] + 1) & 0xFFFF)
    sc.w(b + COMMIT, 1)
    sc.wait(300)
    sc.r(b + coef(0, 0, 0))
    sc.r(b + coef(1, 1, 7))
    sc.r(b + STATUS)
    sc.sync()
    for sb in (0, 1):
        program_bank(sc, nc, sb, 1 - sel[nc][sb], random_coefs(rng))
    sc.w(b + SWAP, 0x3)
    sc.sync()
    sc.wait(1500)
    finish(sc, rng, n, fifth)


def pend_probes(sc, rng, c, sel, fifth, count, old_bank=None):
    """COEF writes to inactive banks and STATUS reads, back to back."""
    b = base(c)
    for _ in range(count):
        sb = int(rng.integers(0, n_sb(fifth)))
        i = int(rng.integers(0, 12))
        sc.w(b + coef(sb, 1 - sel[c][sb], i), random_coefs(rng)[i])
        if rng.uniform() < 0.4:
            sc.r(b + STATUS)
        if old_bank is not None and rng.uniform() < 0.3:
            sc.r(b + coef(old_bank, int(rng.integers(0, 2)), int(rng.integers(0, 12))))


def t_fwd_flip_cfr(sc, rng, n, fifth):
    sel = [[0] * 4 for _ in range(n)]
    cfg = setup(sc, rng, n, fifth, sel)
    sc.wait(1000)
    nsb = n_sb(fifth)

    # software swaps
    for _ in range(4):
        for c in range(n):
            subset = [sb for sb in range(nsb) if rng.uniform() < 0.5] or [int(rng.integers(0, nsb))]
            sc.w(base(c) + SWAP, sum(1 << sb for sb in subset))
            for sb in subset:
                sel[c][sb] ^= 1
            pend_probes(sc, rng, c, sel, fifth, 45)
            sc.wait(int(rng.integers(100, 400)))
        sc.sync()

    # reconfigurations, the last of each chain with a swap written just before the commit
    for rnd in range(6):
        for c in range(n):
            b = base(c)
            pair = int(rng.integers(0, 2)) if fifth else 0
            if pair == 0:
                cfg[c]["nco3"] = freq_word(OFFSET3 + rng.uniform(-10e6, 10e6))
                sc.w(b + NCO3, cfg[c]["nco3"])
            xt, _ = design_filters(rng)
            for i in range(fm.XTAPS):
                sc.w(b + xtap(2 * pair + 1, i), xt[i] & 0xFFFF)
            if rnd == 5:
                sc.w(b + SWAP, 1 << (2 * pair))
            sc.w(b + COMMIT, 1)
            pend_probes(sc, rng, c, sel, fifth, 35, old_bank=2 * pair)
            sc.sync()
            sc.wait(int(rng.integers(100, 400)))
            sc.r(b + STATUS)
        sc.sync()

    finish(sc, rng, n, fifth, 1000)


# ---------------------------------------------------------------------------
# AIMED COMMITS
# These run with continuous input and the output always ready, and with TIGHT
# the accesses follow each other every two cycles (writes) or four (reads), so
# every cycle maps to one beat. Each case is written twice, one cycle apart,
# so that one copy meets either beat parity at the commit.
# ---------------------------------------------------------------------------


def inactive_coef_writes(sc, rng, c, sel, sbs, count):
    b = base(c)
    for k in range(count):
        sb = sbs[k % len(sbs)]
        i = int(rng.integers(0, 12))
        sc.w(b + coef(sb, 1 - sel[c][sb], i), random_coefs(rng)[i])


def reload_banks(sc, rng, c, sel, sbs):
    """New sets into the inactive banks and a swap, so that the correction of the pairs shows again."""
    for sb in sbs:
        program_bank(sc, c, sb, 1 - sel[c][sb], random_coefs(rng))
    sc.w(base(c) + SWAP, sum(1 << sb for sb in sbs))
    for sb in sbs:
        sel[c][sb] ^= 1


def t_fwd_commit_wait(sc, rng, n, fifth):
    """Two commits a few cycles apart, the first moving NCO3_FREQ and the second a fifth-order XTAP. The
    second waits until the first set has reached the core, so the third-order NCO restarts at the first
    set's beat with the first set's frequency, which the correction reloaded afterwards shows."""
    sel = [[0] * 4 for _ in range(n)]
    cfg = setup(sc, rng, n, fifth, sel)
    sc.wait(1000)
    for rnd in range(6):
        for c in range(n):
            b = base(c)
            sc.tight()
            sc.wait(2 + (rnd & 1))
            cfg[c]["nco3"] = freq_word(OFFSET3 + rng.uniform(-10e6, 10e6))
            sc.w(b + NCO3, cfg[c]["nco3"])
            sc.w(b + COMMIT, 1)
            sc.wait(int(rng.integers(0, 6)))
            sb5 = 2 + int(rng.integers(0, 2)) if fifth else 1
            xt, _ = design_filters(rng)
            for i in range(int(rng.integers(1, 3))):
                sc.w(b + xtap(sb5, i), xt[i] & 0xFFFF)
            sc.w(b + COMMIT, 1)
            for _ in range(12):
                sc.r(b + STATUS)
            sc.loose()
            sc.wait(200)
            reload_banks(sc, rng, c, sel, [0, 1] + ([2, 3] if fifth else []))
            sc.sync()
            sc.wait(int(rng.integers(400, 700)))
    finish(sc, rng, n, fifth, 500)


def t_fwd_reconfig_pend(sc, rng, n, fifth):
    """FLIP_PEND of a pair rises in the cycle after the access that makes a pending commit a
    reconfiguration and holds until the clear, so no COEF write lands before it."""
    sel = [[0] * 4 for _ in range(n)]
    cfg = setup(sc, rng, n, fifth, sel)
    sc.wait(1000)
    nsb = n_sb(fifth)
    thresh = [9000, 8500]
    for rnd in range(4):
        for c in range(n):
            b = base(c)

            # the COMMIT itself makes the reconfiguration, COEF writes follow back to back
            sc.tight()
            sc.wait(2 + (rnd & 1))
            cfg[c]["nco3"] = freq_word(OFFSET3 + rng.uniform(-10e6, 10e6))
            sc.w(b + NCO3, cfg[c]["nco3"])
            sc.w(b + COMMIT, 1)
            inactive_coef_writes(sc, rng, c, sel, [0, 1, 0, nsb - 1], 24)
            sc.r(b + STATUS)
            inactive_coef_writes(sc, rng, c, sel, [0, 1], 20)
            sc.loose()
            sc.wait(100)
            sc.r(b + coef(0, 0, int(rng.integers(0, 12))))
            sc.r(b + coef(1, 1, int(rng.integers(0, 12))))

            # a commit that waits behind a CFR commit becomes a reconfiguration by a later shadow write
            sc.tight()
            sc.wait(2 + (rnd & 1))
            thresh[0] = int(rng.integers(8000, 11000))
            sc.w(b + cfr_thresh(0), thresh[0])
            sc.w(b + COMMIT, 1)
            sc.w(b + COMMIT, 1)
            inactive_coef_writes(sc, rng, c, sel, [0, 1], 3)
            cfg[c]["nco3"] = freq_word(OFFSET3 + rng.uniform(-10e6, 10e6))
            sc.w(b + NCO3, cfg[c]["nco3"])
            inactive_coef_writes(sc, rng, c, sel, [0, 1, nsb - 1], 30)
            sc.r(b + STATUS)
            inactive_coef_writes(sc, rng, c, sel, [0, 1], 24)
            sc.loose()
            sc.wait(100)
            sc.r(b + coef(0, sel[c][0], int(rng.integers(0, 12))))

            # a swap and a reconfiguration of its pair wait for the same boundary behind a held output
            sc.tight()
            sc.hold(c)
            sc.wait(20)
            sc.w(b + SWAP, 1 << int(rng.integers(0, 2)))
            cfg[c]["nco3"] = freq_word(OFFSET3 + rng.uniform(-10e6, 10e6))
            sc.w(b + NCO3, cfg[c]["nco3"])
            sc.w(b + COMMIT, 1)
            sc.r(b + STATUS)
            inactive_coef_writes(sc, rng, c, sel, [0, 1], 2)
            sc.wait(int(rng.integers(2, 4)))
            sc.hold(c, False)
            inactive_coef_writes(sc, rng, c, sel, [0, 1], 50)
            sc.r(b + STATUS)
            inactive_coef_writes(sc, rng, c, sel, [0, 1], 4)
            sc.r(b + STATUS)
            sc.loose()
            sc.wait(100)
            sc.r(b + STATUS)

            reload_banks(sc, rng, c, sel, [0, 1])
            sc.sync()
            sc.wait(int(rng.integers(400, 700)))
    finish(sc, rng, n, fifth, 500)


def t_fwd_bypass(sc, rng, n, fifth):
    sel = [[0] * 4 for _ in range(n)]
    setup(sc, rng, n, fifth, sel, bypass=0)
    sc.wait(1000)
    for c in range(n):
        sc.w(base(c) + FWD_CTRL, 1)
        sc.w(base(c) + COMMIT, 1)
    sc.wait(1500)
    for c in range(n):
        sc.r(base(c) + FWD_CTRL)
    # a swap while bypassed stays invisible until bypass is released
    c = int(rng.integers(0, n))
    for sb in range(n_sb(fifth)):
        program_bank(sc, c, sb, 1 - sel[c][sb], random_coefs(rng))
    sc.w(base(c) + SWAP, (1 << n_sb(fifth)) - 1)
    sc.sync()
    sc.wait(1000)
    for c in range(0, n, 2):
        sc.w(base(c) + FWD_CTRL, 0)
        sc.w(base(c) + COMMIT, 1)
    sc.wait(1500)
    finish(sc, rng, n, fifth)


def t_fwd_reset(sc, rng, n, fifth):
    sel = [[0] * 4 for _ in range(n)]
    setup(sc, rng, n, fifth, sel)
    # The testbench picks the reset cycle, so the chains are reprogrammed in
    # several rounds and every round after the reset brings a full set back.
    for _ in range(5):
        sc.wait(4000)
        sc.sync()
        for c in range(n):
            sc.r(base(c) + NCO3)
            sc.r(base(c) + xtap(0, 0))
            sc.r(base(c) + coef(0, 1, 0))
            sc.r(base(c) + STATUS)
        sc.r(0x0004)
        reprogram(sc, rng, n, fifth)
    sc.wait(3000)
    finish(sc, rng, n, fifth)


def reprogram(sc, rng, n, fifth):
    """New settings and coefficients whatever the bank select: both banks are
    written, the active one refuses, and the swap puts the new set on air."""
    for c in range(n):
        program_fwd(sc, c, chain_settings(rng, fifth), fifth)
        sc.w(base(c) + COMMIT, 1)
    sc.sync()
    for c in range(n):
        for sb in range(n_sb(fifth)):
            words = random_coefs(rng)
            program_bank(sc, c, sb, 0, words)
            program_bank(sc, c, sb, 1, words)
        sc.w(base(c) + SWAP, (1 << n_sb(fifth)) - 1)
    sc.sync()


def t_regs_map(sc, rng, n, fifth):
    # GLOBAL WINDOW
    for off in (0x000, 0x004, 0x008, 0x00C, 0x010, 0x018, 0x01C, 0x020, 0x100, 0x17C):
        sc.r(off)
    for off in (0x000, 0x004, 0x018, 0x01C, 0x020):
        sc.w(off, 0xFFFFFFFF)
    sc.w(0x008, 0xFFFFFFFF)
    sc.r(0x008)
    sc.w(0x008, 0)
    sc.r(0x008)
    for v in (0, 33, 63, 32, 1, 17):
        sc.w(0x00C, v)
    sc.r(0x00C)
    for v in (16383, 65536, 16384, 65535, 0x1FFFF, 40960):
        sc.w(0x010, v)
        sc.r(0x010)
    sc.w(0x010, 0x0000A000, 0x2)
    sc.r(0x010)
    for i in (0, 1, 7, 31):
        sc.w(0x100 + 4 * i, 0xFFFFFFF0 | (8 + (i % n)))
        sc.r(0x100 + 4 * i)
    sc.w(0x180, 1)
    sc.r(0x180)
    for i in (0, 1, 7, 31):
        sc.w(0x100 + 4 * i, 0)
    sc.w(0x014, 1)
    for off in (0x024, 0x0FC, 0x200, 0x800, 0xFFC):
        sc.r(off)
        sc.w(off, 1)

    # CHAIN WINDOWS: full sweep on the first and last chain, a sample on the others
    full = sorted({0, n - 1})
    for c in range(n):
        if c in full:
            chain_sweep(sc, rng, c, fifth)
        else:
            b = base(c)
            sc.r(b + NCO3)
            sc.w(b + NCO3, int(rng.integers(0, 2 ** 32)))
            sc.r(b + NCO3)
            sc.r(b + coef(1, 1, 11))
            sc.w(b + coef(1, 1, 11), 0x12345678)
            sc.r(b + coef(1, 1, 11))

    # windows at or above N_CHAIN
    for c in list(range(n, 15))[:3] + [14]:
        for off in (0x000, 0x044, 0x400):
            sc.r(base(c) + off)
            sc.w(base(c) + off, 1)

    sc.wait(500)
    for c in range(n):
        sc.r(base(c) + IDLE_CNT)
        sc.r(base(c) + SAT_CNT)

    # adaptation enable last: ADAPT_ACTIVE may follow at a slot boundary
    for c in full:
        b = base(c)
        sc.w(b + CTRL, 0xF1 if fifth else 0x31)
        sc.r(b + CTRL)
        sc.w(b + CTRL, 0)
        sc.r(b + CTRL)
    sc.wait(200)


def chain_sweep(sc, rng, c, fifth):
    b = base(c)
    regs = fm.chain_regs(dict(n_chain=8, frame_slots=32, cfr_en=0, fifth_en=1, farrow_en=1))
    # reset values, holes included
    write_only = [off for off, r in regs.items() if r["kind"] == fm.WO]
    for off in list(range(0x000, 0x300, 4)) + list(range(0x400, 0x600, 4)) + [0x800, 0x804, 0x808, 0x900, 0xA70, 0xFFC]:
        if off not in write_only:
            sc.r(b + off)
    # write-only registers read as zero without an error
    for off in write_only:
        sc.r(b + off)
    # read-only registers refuse writes
    for off, r in regs.items():
        if r["kind"] == fm.RO:
            sc.w(b + off, 0xFFFFFFFF)
    # RW registers: write and read back
    for off, r in sorted(regs.items()):
        if r["kind"] != fm.RW or r["cfr"] or off == CTRL:
            continue
        if r["lo"] is not None:
            lo, hi = r["lo"], r["hi"]
            sc.w(b + off, int(rng.integers(lo, hi + 1)))
            sc.r(b + off)
            if hi + 1 <= r["mask"]:
                sc.w(b + off, hi + 1)
                sc.w(b + off, r["mask"])
            if lo > 0:
                sc.w(b + off, lo - 1)
            sc.r(b + off)
            sc.w(b + off, hi)
            sc.r(b + off)
        else:
            sc.w(b + off, int(rng.integers(0, 2 ** 32)))
            sc.r(b + off)
    # byte lanes
    sc.w(b + NCO3, 0xA5A5A5A5, 0x5)
    sc.r(b + NCO3)
    sc.w(b + NCO3, 0xFFFFFFFF, 0x0)
    sc.r(b + NCO3)
    sc.w(b + 0x074, 0x0000AB00, 0x2)
    sc.r(b + 0x074)
    # paddr[1:0] is ignored
    sc.w(b + NCO3 + 2, 0x5A5A0F0F)
    sc.r(b + NCO3 + 3)
    sc.r(b + NCO3)
    # command bits need their lane: this commit must not happen
    sc.w(b + COMMIT, 0xFFFFFFFE, 0xF)
    sc.w(b + COMMIT, 1, 0xE)
    sc.r(b + STATUS)
    sc.w(b + CTRL, 0xF0 if fifth else 0x30)
    sc.r(b + CTRL)
    sc.w(b + IRQ_ENABLE, 0xFFFFFFFF)
    sc.r(b + IRQ_ENABLE)
    sc.w(b + IRQ_ENABLE, 0)
    sc.w(b + IRQ_STATUS, 0xF)
    sc.r(b + IRQ_STATUS)
    sc.w(b + QUAR_RELEASE, 1)
    for off in (IDLE_CNT, STALL_CNT, SAT_CNT):
        sc.w(b + off, 0)
    sc.r(b + IDLE_CNT)
    # a counter clear needs no strobe
    sc.w(b + SAT_CNT, 0, 0x0)
    sc.r(b + SAT_CNT)
    # CFR registers (refused while CFR_EN = 0)
    for off in (0x800, 0x804, 0x808, 0x900, 0x970, 0xA00, 0xA70):
        sc.w(b + off, 1)
    # unmapped holes
    for off in (0x01C, 0x034, 0x03C, 0x078, 0x07C, 0x2C0, 0x3FC, 0x434, 0x47C, 0x600, 0x80C, 0x974, 0xB00, 0xFFC):
        sc.w(b + off, 1)
    # commit the random settings, then the coefficient rules
    sc.w(b + COMMIT, 1)
    sc.sync()
    sc.r(b + STATUS)
    sc.w(b + coef(0, 0, 0), 0x11112222)
    sc.w(b + coef(0, 1, 0), 0x11112222, 0x7)
    sc.w(b + coef(0, 1, 0), 0x11112222, 0x0)
    for i in range(12):
        sc.w(b + coef(0, 1, i), int(rng.integers(0, 2 ** 32)))
    sc.w(b + coef_exp(0, 1), 0xFFFFFFF5)
    sc.w(b + coef_exp(0, 1), 0x3, 0x1)
    sc.w(b + coef_exp(0, 0), 0x2)
    sc.r(b + coef_exp(0, 1))
    sc.r(b + coef_exp(0, 0))
    sc.w(b + coef(2, 1, 4), 0x00400040)
    sc.r(b + coef(0, 1, 11))
    sc.r(b + coef(2, 1, 4))
    sc.w(b + SWAP, 0x1)
    sc.w(b + coef(1, 1, 0), 0x00010001)
    sc.w(b + SWAP, 0x2)
    sc.r(b + STATUS)
    sc.sync()
    sc.r(b + STATUS)
    sc.w(b + coef(0, 0, 3), 0x7FFF8000)
    sc.w(b + coef(0, 1, 3), 0x7FFF8000)
    sc.r(b + coef(0, 0, 3))
    sc.r(b + coef(0, 1, 3))
    sc.w(b + SWAP, 0x3 if not fifth else 0xC)
    sc.sync()
    sc.r(b + STATUS)


def t_regs_fields(sc, rng, n, fifth, cfr=0, farrow=None):
    """Every register word of the specification's map, on every chain: reset
    value, access type, range edges and byte lanes, then the holes."""
    cfg = dict(n_chain=n, frame_slots=32, cfr_en=cfr, fifth_en=fifth, farrow_en=fifth if farrow is None else farrow)
    regs, _ = regmap_spec.read_spec(SPEC, cfg)
    windows = [("global", 0)] + [("chain", base(c)) for c in range(n)]

    # reset values of every word, before anything is written
    for window, b in windows:
        for r in regs:
            if r["window"] == window:
                sc.r(b + r["off"])

    for window, b in windows:
        for r in regs:
            if r["window"] != window or r["base"] == "CTRL":
                continue
            a = b + r["off"]
            kind = r["access"]
            if r["coef"]:
                # bank 1 is inactive after reset: full word accepted, partial lanes refused
                if r["index"]["K"] == 1:
                    sc.w(a, int(rng.integers(0, 2 ** 32)))
                    sc.w(a, int(rng.integers(0, 2 ** 32)), int(rng.choice([0x1, 0x3, 0x7, 0xE, 0x0])))
                else:
                    sc.w(a, int(rng.integers(0, 2 ** 32)))
                sc.r(a)
            elif kind == "RO":
                sc.w(a, 0xFFFFFFFF)
                sc.w(a, 0, int(rng.integers(0, 16)))
                sc.r(a)
            elif kind == "W":
                # command bit left clear, so nothing is applied
                sc.w(a, 0xFFFFFFFF & ~r["mask"])
                sc.r(a)
            elif kind == "W1C":
                sc.w(a, 0xFFFFFFFF)
                sc.r(a)
            elif kind == "RC":
                sc.w(a, 0xFFFFFFFF, int(rng.integers(0, 16)))
            elif window == "global" and r["name"] != "MODE" and r["name"] != "FRAME_LEN" \
                    and r["name"] != "SLOT_LEN":
                # frame table entries stay invalid so that no slot starts
                sc.w(a, int(rng.integers(0, 2 ** 32)) & ~0x8)
                sc.r(a)
                sc.w(a, 0)
            else:
                lo, hi = r["range"] if r["range"] else (0, r["mask"])
                sc.w(a, 0xFFFFFFFF)
                sc.r(a)
                sc.w(a, int(rng.integers(lo, hi + 1)) | (int(rng.integers(0, 2 ** 32)) & ~r["mask"]))
                sc.r(a)
                if r["range"]:
                    if hi + 1 <= r["mask"]:
                        sc.w(a, hi + 1)
                    if lo > 0:
                        sc.w(a, lo - 1)
                    sc.w(a, lo)
                    sc.r(a)
                    sc.w(a, hi)
                    sc.r(a)
                lane = int(rng.integers(1, 15))
                sc.w(a, int(rng.integers(0, 2 ** 32)), lane)
                sc.r(a)
                sc.w(a, r["reset"] or 0)
                sc.r(a)

    # words between the listed registers, and windows above N_CHAIN
    listed = {(r["window"], r["off"]) for r in regs}
    for window, b in windows[:2]:
        for off in range(0, 0x1000, 4):
            if (window, off) not in listed:
                sc.r(b + off)
                sc.w(b + off, int(rng.integers(0, 2 ** 32)))
    for window, b in windows[2:]:
        holes = [off for off in range(0, 0x1000, 4) if (window, off) not in listed]
        for off in rng.choice(holes, 32, replace=False):
            sc.w(b + int(off), 1)
    for c in range(n, 15):
        for off in (0x000, 0x044, 0x400, 0x800, 0xFFC):
            sc.r(base(c) + off)
            sc.w(base(c) + off, 1)

    # adaptation enable last, because ADAPT_ACTIVE may follow it at a slot boundary
    for window, b in windows[1:]:
        sc.w(b + CTRL, 0xFFFFFFFF)
        sc.r(b + CTRL)
        sc.w(b + CTRL, 0)
        sc.r(b + CTRL)
    sc.wait(200)


# ---------------------------------------------------------------------------
# CFR TESTS
# ---------------------------------------------------------------------------


def carrier_pulse(rng, taps=CFR_TAPS, bandwidth=None, offset=None):
    """Pulse shaped like a carrier: a windowed low-pass of the carrier bandwidth,
    moved to the carrier offset, 1.0 (32767) in magnitude at tap 14."""
    bandwidth = rng.uniform(90e6, 110e6) if bandwidth is None else bandwidth
    offset = rng.uniform(-5e6, 5e6) if offset is None else offset
    h = firwin(taps, bandwidth / 2 / (FS / 2))
    h = h / h[taps // 2]
    k = np.arange(taps) - taps // 2
    hc = h * np.exp(2j * np.pi * offset / FS * k)
    pad = (CFR_TAPS - taps) // 2
    full = np.zeros(CFR_TAPS, dtype=complex)
    full[pad:pad + taps] = hc
    hi = np.clip(np.round(full.real * 32767), -32768, 32767).astype(int)
    hq = np.clip(np.round(full.imag * 32767), -32768, 32767).astype(int)
    return [((int(q) & 0xFFFF) << 16) | (int(i) & 0xFFFF) for i, q in zip(hi, hq)]


def edge_pulse(rng):
    """Energy on the first and last taps as well as the centre, so that a pulse
    placed one beat off shows at the edge of its 15-beat span."""
    words = carrier_pulse(rng, bandwidth=90e6, offset=0.0)
    for i, v in ((0, 9000), (1, -5000), (27, 4000), (28, -9000)):
        q = int(rng.integers(-3000, 3000))
        words[i] = ((q & 0xFFFF) << 16) | (v & 0xFFFF)
    return words


def program_cfr(sc, c, ctrl, thresh, pulses):
    b = base(c)
    for t in range(2):
        sc.w(b + cfr_thresh(t), thresh[t])
        for i, word in enumerate(pulses[t]):
            sc.w(b + cfr_pulse(t, i), word)
    sc.w(b + CFR_CTRL, ctrl)


def cfr_setup(sc, rng, n, fifth, thresh, ctrl=None, pulse=carrier_pulse, coefs=False):
    """CFR on every chain, forward settings committed; coefficient banks stay
    zero unless asked, so that the output is the CFR output itself."""
    sel = [[0] * 4 for _ in range(n)]
    for c in range(n):
        s = chain_settings(rng, fifth)
        program_fwd(sc, c, s, fifth)
        program_cfr(sc, c, (ctrl[c] if ctrl else 0), thresh, [pulse(rng), pulse(rng)])
        sc.w(base(c) + COMMIT, 1)
    sc.sync()
    if coefs:
        for c in range(n):
            for sb in range(n_sb(fifth)):
                program_bank(sc, c, sb, 1, random_coefs(rng, 0.3))
            sc.w(base(c) + SWAP, (1 << n_sb(fifth)) - 1)
            sel[c] = [1] * 4
        sc.sync()
    return sel


def cfr_readback(sc, n):
    for c in range(n):
        b = base(c)
        sc.r(b + CFR_CTRL)
        sc.r(b + cfr_thresh(0))
        sc.r(b + cfr_thresh(1))
        sc.r(b + cfr_pulse(0, 14))
        sc.r(b + cfr_pulse(1, 28))


def t_cfr_peaks(sc, rng, n, fifth):
    # chain 1 runs stage 2 alone
    cfr_setup(sc, rng, n, fifth, [9000, 8500], ctrl=[0] + [0x1] * (n - 1))
    sc.wait(3000)
    cfr_readback(sc, n)
    sc.wait(3000)
    counters(sc, n)
    sc.wait(200)


def t_cfr_close(sc, rng, n, fifth):
    # low thresholds: peaks every few samples, so pulses overlap and stage 2 sees stage 1's residue
    cfr_setup(sc, rng, n, fifth, [5000, 4500], pulse=lambda r: carrier_pulse(r, bandwidth=100e6, offset=0.0))
    sc.wait(6000)
    counters(sc, n)
    sc.wait(200)


def t_cfr_busy(sc, rng, n, fifth):
    cfr_setup(sc, rng, n, fifth, [12000, 11000])
    sc.wait(6000)
    counters(sc, n)
    sc.wait(200)


def t_cfr_bu1(sc, rng, n, fifth):
    cfr_setup(sc, rng, n, fifth, [12000, 9000], pulse=edge_pulse, coefs=True)
    sc.wait(6000)
    finish(sc, rng, n, fifth)


def t_cfr_commit(sc, rng, n, fifth):
    cfr_setup(sc, rng, n, fifth, [9000, 8000], coefs=True)
    sc.wait(1500)
    for step in range(4):
        for c in range(n):
            b = base(c)
            if step == 0:
                # a new pulse table for both stages under traffic
                program_cfr(sc, c, 0, [9000, 8000], [carrier_pulse(rng), carrier_pulse(rng)])
            elif step == 1:
                sc.w(b + cfr_thresh(int(rng.integers(0, 2))), int(rng.integers(6000, 12000)))
            elif step == 2:
                sc.w(b + CFR_CTRL, int(rng.integers(1, 4)))
            else:
                sc.w(b + CFR_CTRL, 0)
                for i in range(CFR_TAPS):
                    sc.w(b + cfr_pulse(1, i), carrier_pulse(rng)[i])
            sc.w(b + COMMIT, 1)
        sc.wait(int(rng.integers(400, 1200)))
        cfr_readback(sc, n)
        sc.sync()
    # a CFR commit and a forward-path commit of the same chain back to back
    b = base(0)
    sc.w(b + cfr_thresh(0), 7000)
    sc.w(b + NCO3, freq_word(OFFSET3 + rng.uniform(-3e6, 3e6)))
    sc.w(b + COMMIT, 1)
    sc.wait(1500)
    counters(sc, n)
    sc.wait(200)


def t_cfr_latency(sc, rng, n, fifth):
    cfr_setup(sc, rng, n, fifth, [9000, 8500], coefs=True)
    sc.wait(8000)
    counters(sc, n)
    sc.wait(200)


def t_cfr_regs(sc, rng, n, fifth):
    for c in range(n):
        b = base(c)
        # reset values
        sc.r(b + CFR_CTRL)
        for t in range(2):
            sc.r(b + cfr_thresh(t))
            sc.r(b + cfr_pulse(t, 0))
            sc.r(b + cfr_pulse(t, 28))
        # ranges, lanes and holes
        sc.w(b + cfr_thresh(0), 32768)
        sc.w(b + cfr_thresh(0), 32767)
        sc.w(b + cfr_thresh(1), 0xFFFF0123)
        sc.w(b + cfr_thresh(1), 0x80, 0x1)
        sc.w(b + cfr_thresh(1), 0x8000, 0x2)
        sc.r(b + cfr_thresh(0))
        sc.r(b + cfr_thresh(1))
        sc.w(b + CFR_CTRL, 0xFFFFFFFC)
        sc.r(b + CFR_CTRL)
        sc.w(b + CFR_CTRL, 0x2, 0x2)
        sc.r(b + CFR_CTRL)
        for t in range(2):
            for i in (0, 13, 14, 28):
                sc.w(b + cfr_pulse(t, i), int(rng.integers(0, 2 ** 32)))
                sc.r(b + cfr_pulse(t, i))
            sc.w(b + cfr_pulse(t, 5), 0xA5A5A5A5, 0x6)
            sc.r(b + cfr_pulse(t, 5))
        for off in (0x80C, 0x810, 0x8FC, 0x974, 0x9FC, 0xA74, 0xAFC):
            sc.r(b + off)
            sc.w(b + off, 1)
        sc.w(b + COMMIT, 1)
    sc.sync()
    cfr_readback(sc, n)
    sc.wait(2000)
    counters(sc, n)
    sc.wait(200)


GENERATORS = {
    "fwd_basic": t_fwd_basic,
    "fwd_swap": t_fwd_swap,
    "fwd_reconfig": t_fwd_reconfig,
    "fwd_bypass": t_fwd_bypass,
    "regs_map": t_regs_map,
    "fwd_reset": t_fwd_reset,
    "fwd_minimal": t_fwd_basic,
    "regs_minimal": t_regs_map,
    "cfr_peaks": t_cfr_peaks,
    "cfr_close": t_cfr_close,
    "cfr_busy": t_cfr_busy,
    "cfr_bu1": t_cfr_bu1,
    "cfr_commit": t_cfr_commit,
    "cfr_latency": t_cfr_latency,
    "cfr_regs": t_cfr_regs,
    "regs_fields": t_regs_fields,
    "regs_fields_minimal": t_regs_fields,
    "fwd_flip_cfr": t_fwd_flip_cfr,
    "fwd_commit_wait": t_fwd_commit_wait,
    "fwd_reconfig_pend": t_fwd_reconfig_pend,
}


def main(argv=None):
    ap = argparse.ArgumentParser(description="write the APB script of one top-level test")
    ap.add_argument("--seed", type=int, required=True)
    ap.add_argument("--test", required=True, choices=TESTS)
    ap.add_argument("--chains", type=int, required=True)
    ap.add_argument("--fifth", type=int, choices=(0, 1), required=True)
    ap.add_argument("--cfr", type=int, choices=(0, 1), default=0)
    ap.add_argument("--farrow", type=int, choices=(0, 1), default=None)
    ap.add_argument("--out", required=True)
    a = ap.parse_args(argv)
    if not 1 <= a.chains <= 8:
        ap.error("--chains must be 1 to 8")
    if a.test in ("fwd_minimal", "regs_minimal", "regs_fields_minimal") and a.fifth:
        ap.error(f"{a.test} needs --fifth 0")
    rng = np.random.default_rng([a.seed, zlib.crc32(a.test.encode())])
    sc = Script()
    if a.test.startswith("regs_fields"):
        t_regs_fields(sc, rng, a.chains, a.fifth, a.cfr, a.fifth if a.farrow is None else a.farrow)
    else:
        GENERATORS[a.test](sc, rng, a.chains, a.fifth)
    os.makedirs(a.out, exist_ok=True)
    with open(os.path.join(a.out, "apb_script.txt"), "w") as f:
        f.write(sc.text())
    return 0


if __name__ == "__main__":
    sys.exit(main())
