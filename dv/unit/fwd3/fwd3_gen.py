#!/usr/bin/env python3
"""Stimulus for the fuj_fwd_path unit test.

Writes one line per clock cycle (T), with settings (C), coefficient (K) and
reset (R) lines in between. The testbench applies every C and K line before
the next T line.

  T <adv> <beat hex> <even> <restart> <sel hex>
  C <forward settings hex>
  K <sub-band> <bank> <index> <coefficient hex>, index 12 being the shift E
  R <cycles>
"""
import argparse
import math
import random

NSB = 4
NCOEF = 12
EXP_WORD = 12
EXP_MAX = 15
FLIP_SETTLE = 17  # beats after a flip before its old bank may be written
NHALF = 16  # programmed values of a 32-tap symmetric filter
FC_BYPASS = 0
FC_NCO3 = 1
FC_NCO5 = 33
FC_XTAP = 65
FC_ITAP = 1089


def s16(rng, scale):
    if scale == "full":
        return rng.choice([-32768, 32767, -32767, 0, rng.randint(-32768, 32767)])
    if scale == "big":
        return rng.randint(-32768, 32767)
    if scale == "mid":
        return rng.randint(-8192, 8191)
    return rng.randint(-1024, 1023)


def pack16(values):
    word = 0
    for i, v in enumerate(values):
        word |= (v & 0xFFFF) << (16 * i)
    return word


class Settings:
    def __init__(self, rng):
        self.bypass = 0
        self.freq = [rng.getrandbits(32), rng.getrandbits(32)]
        self.xtap = [[0] * NHALF for _ in range(NSB)]
        self.itap = [[0] * NHALF for _ in range(NSB)]

    def encode(self):
        v = self.bypass << FC_BYPASS
        v |= self.freq[0] << FC_NCO3
        v |= self.freq[1] << FC_NCO5
        for s in range(NSB):
            v |= pack16(self.xtap[s]) << (FC_XTAP + 16 * NHALF * s)
            v |= pack16(self.itap[s]) << (FC_ITAP + 16 * NHALF * s)
        return v


def random_taps(rng, kind):
    if kind == "lowpass":
        # a Hann-windowed sinc near a quarter of the band with some noise, scaled to use the range
        cut = rng.uniform(0.08, 0.12)
        taps = []
        for i in range(NHALF):
            t = i - (2 * NHALF - 1) / 2
            win = 0.5 - 0.5 * math.cos(2 * math.pi * (i + 0.5) / (2 * NHALF))
            taps.append(math.sin(2 * math.pi * cut * t) / (math.pi * t) * win)
        gain = rng.randint(2, 4) * 6900 / max(taps)
        return [max(-32768, min(32767, round(v * gain) + rng.randint(-200, 200))) for v in taps]
    if kind == "full":
        return [rng.choice([-32768, 32767, rng.randint(-32768, 32767)]) for _ in range(NHALF)]
    return [rng.randint(-16384, 16383) for _ in range(NHALF)]


class ShiftDeck:
    """Deals every shift 0..15 once per round, in a shuffled order."""

    def __init__(self, rng):
        self.rng = rng
        self.deck = []

    def draw(self):
        if not self.deck:
            self.deck = list(range(EXP_MAX + 1))
            self.rng.shuffle(self.deck)
        return self.deck.pop()


def bank_set(rng, s, bank, shifts):
    """Twelve mantissas and a shift for one bank, as K lines.

    A loud set has near full-scale mantissas of one sign at a small shift, so
    the sum saturates. A quiet set at a large shift still gives a nonzero
    output.
    """
    kind = rng.choice(["loud", "quiet", "any", "any"])
    if kind == "loud":
        shift = rng.randint(0, 3)
        sign = rng.choice([1, -1])
        mant = [(sign * rng.randint(24000, 32767), sign * rng.randint(-4000, 4000))
                for _ in range(NCOEF)]
    elif kind == "quiet":
        shift = rng.randint(11, EXP_MAX)
        mant = [(s16(rng, "full"), s16(rng, "full")) for _ in range(NCOEF)]
    else:
        shift = shifts.draw()
        scale = rng.choice(["small", "mid", "big", "full"])
        mant = [(s16(rng, scale), s16(rng, scale)) for _ in range(NCOEF)]
    lines = ["K %d %d %d %x" % (s, bank, i, (ci & 0xFFFF) | ((cq & 0xFFFF) << 16))
             for i, (ci, cq) in enumerate(mant)]
    lines.append("K %d %d %d %x" % (s, bank, EXP_WORD, shift))
    return lines


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--cycles", type=int, default=6000)
    ap.add_argument("--out", required=True)
    args = ap.parse_args()
    rng = random.Random(args.seed)

    lines = []
    cfg = Settings(rng)
    for s in range(NSB):
        cfg.xtap[s] = random_taps(rng, "lowpass")
        cfg.itap[s] = random_taps(rng, "lowpass")
    lines.append("C %x" % cfg.encode())

    coef_scale = ["small", "mid", "big", "full"]
    shifts = ShiftDeck(rng)
    for s in range(NSB):
        for bank in range(2):
            lines.extend(bank_set(rng, s, bank, shifts))

    lines.append("R 3")

    sel = [0] * NSB
    last_flip = [-100] * NSB
    beat = 0  # beats entered in this epoch
    amp = "mid"
    reset_at = args.cycles // 2
    commits_left = 4
    stall_run = 0
    cycle = 0
    while cycle < args.cycles:
        if cycle == reset_at:
            lines.append("R %d" % rng.randint(1, 4))
            beat = 0
            sel = [rng.randint(0, 1) for _ in range(NSB)]
            last_flip = [-100] * NSB
            cycle += 1
            continue

        # backpressure: mostly single stalls, sometimes a long run
        if stall_run > 0:
            stall_run -= 1
            adv = 0
        else:
            r = rng.random()
            if r < 0.15:
                adv = 0
            elif r < 0.16:
                stall_run = rng.randint(5, 60)
                adv = 0
            else:
                adv = 1

        if adv == 0:
            junk = rng.getrandbits(64)
            lines.append("T 0 %x %d %d %x" % (junk, rng.randint(0, 1), rng.randint(0, 3), rng.getrandbits(4)))
            cycle += 1
            continue

        even = 1 if beat % 2 == 0 else 0
        restart = 0
        if rng.random() < 0.01:
            amp = rng.choice(["small", "mid", "big", "full"])

        if even:
            # settings commit, rare
            if commits_left > 0 and beat > 200 and rng.random() < 0.004:
                commits_left -= 1
                what = rng.choice(["freq", "taps", "bypass", "freq"])
                if what == "freq":
                    p = rng.randint(0, 1)
                    cfg.freq[p] = rng.getrandbits(32)
                    restart |= 1 << p
                elif what == "taps":
                    s = rng.randint(0, NSB - 1)
                    kind = rng.choice(["lowpass", "full", "any"])
                    cfg.xtap[s] = random_taps(rng, kind)
                    cfg.itap[s] = random_taps(rng, kind)
                else:
                    cfg.bypass ^= 1
                lines.append("C %x" % cfg.encode())
            # bank-select flips
            for s in range(NSB):
                if rng.random() < 0.02:
                    sel[s] ^= 1
                    last_flip[s] = beat
        # coefficient writes into the inactive bank
        if rng.random() < 0.05:
            s = rng.randint(0, NSB - 1)
            if beat - last_flip[s] >= FLIP_SETTLE:
                r = rng.random()
                if r < 0.3:
                    lines.extend(bank_set(rng, s, 1 - sel[s], shifts))
                elif r < 0.45:
                    lines.append("K %d %d %d %x" % (s, 1 - sel[s], EXP_WORD, shifts.draw()))
                else:
                    scale = rng.choice(coef_scale)
                    i = rng.randint(0, NCOEF - 1)
                    c = (s16(rng, scale) & 0xFFFF) | ((s16(rng, scale) & 0xFFFF) << 16)
                    lines.append("K %d %d %d %x" % (s, 1 - sel[s], i, c))

        samples = 0
        for k in range(4):
            samples |= (s16(rng, amp) & 0xFFFF) << (16 * k)
        if rng.random() < 0.02:
            samples = 0
        sel_word = sum(sel[s] << s for s in range(NSB))
        lines.append("T 1 %x %d %d %x" % (samples, even, restart, sel_word))
        beat += 1
        cycle += 1

    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
