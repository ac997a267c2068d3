import argparse
import os
import sys

import numpy as np

import closed_loop
import fuj_model as fm
import gen_carrier
import orx_model
import pa_model

FS = 921.6e6
FULL_SCALE = 32768
UPPER = (False, True, False, True)

# TUNE CODE
# ORX_TUNE[S] = {S[1:0], distance[13:0]}, the distance of the sub-band centre
# from the carrier in units of 921.6 MHz / 65536. NCO words keep their low 16
# bits zero, so the ORx mixer and the chain's NCO run at exactly one frequency.
TUNE_UNIT_BITS = 16
NCO3_CODE = 7111                # 99.998 MHz

# LOOP DELAY
# Loop delay in sub-band samples at ORx delay 0, whose whole part sets
# NOM_DELAY. It is half the core latency less the extractor's group delay,
# plus the group delay of the ORx model's filter, the ORx fine delay and
# (15 - h) / 2 for the capture. The reference is taken at the CFR output, so
# the CFR's latency does not add to it.
# The capture term comes from the reference start of the specification. With
# a beat every cycle, the reference starts 2 orx_settle + 2 n_pre + 15 - h
# beats after the retune beat: 2 cycles to the tuning edge, 2 orx_settle +
# 2 n_pre + 2 to the edge that accepts ORx sample orx_settle + n_pre, 9 of
# front latency to its store at address 39, then the next even beat. o[0] is
# ORx sample orx_settle + n_pre + 1, the ORx origin lags the retune beat by
# 2 L + 1 samples and the extractor's newest tap is 3 samples into its output
# sample, which leaves the 15 - h beats. The alignment model reads up to 1/8
# below this on the test carrier (33 3/8 or 33 1/2 at ORx delay 0, h = 1 and
# a fine delay of 1).


def mixer_offset(lat):
    """n_r - n_a, the ORx mixer origin ahead of the retune beat, see the ORx model."""
    return 2 * lat + 1


def loop_delay_quarters(orx_delay, orx_taps=orx_model.LPF_TAPS, orx_fine=1, h=1):
    """Four times the loop delay, so in full-rate samples, at grid phase h."""
    return (2 * fm.LAT_CORE + (orx_taps - fm.NTAPS) // 2 + 30 - 2 * h + orx_fine
            + 4 * orx_delay)


def loop_delay(orx_delay, orx_taps=orx_model.LPF_TAPS, orx_fine=1):
    """Whole sub-band samples of the loop delay at h = 1, the shorter parity."""
    return loop_delay_quarters(orx_delay, orx_taps, orx_fine) // 4


# CHAIN WINDOW OFFSETS
R_CTRL, R_COMMIT, R_FWD_CTRL = 0x000, 0x004, 0x040
R_NCO3, R_NCO5, R_SETTLE, R_NOM_DELAY = 0x044, 0x048, 0x04C, 0x050
R_LAMBDA, R_MU, R_NORM_BOUND, R_RB_MARGIN = 0x054, 0x058, 0x05C, 0x060
R_ALIGN_Q, R_CLIP_LIMIT, R_FAIL_LIMIT, R_MIN_ENERGY, R_CLIP_LEVEL = 0x064, 0x068, 0x06C, 0x070, 0x074
R_ORX_TUNE, R_NORM_GAIN = 0x080, 0x090
G_FRAME_LEN, G_SLOT_LEN, G_FRAME_COMMIT, G_FRAME_TABLE = 0x00C, 0x010, 0x014, 0x100


def chain_addr(c, offset):
    return 0x1000 * (c + 1) + offset


def nco_words():
    f3 = NCO3_CODE << TUNE_UNIT_BITS
    return f3, 2 * f3


def tune_code(sb, freq_word):
    return (sb << 14) | ((freq_word >> TUNE_UNIT_BITS) & 0x3FFF)


def lowpass_taps(count=orx_model.LPF_TAPS):
    return orx_model.lowpass(taps=count)


def write_lpf(path, count=orx_model.LPF_TAPS):
    taps = lowpass_taps(count)
    with open(path, "w") as f:
        f.write(f"# ORx low-pass filter from orx_model.lowpass(), {taps.size} taps\n")
        for t in taps:
            f.write(f"{t:.17e}\n")
    return taps


def carrier_x(path):
    xi, xq = gen_carrier.read_hex(path)
    return (xi + 1j * xq) / FULL_SCALE


def norm_gain(pa, x, sb, freq_word, orx_gain, lpf_dc, lat):
    """NORM_GAIN[S] as software would program it after a loop calibration.

    The loop gain is the PA's small-signal gain at the sub-band centre, the
    ORx gain and the DC gain of its filter. The loop phase is the angle by
    which the ORx mixer origin leads the chain's latched NCO phase.
    """
    centre = (freq_word / 2.0 ** 32) * FS
    f = centre if UPPER[sb] else -centre
    g = pa.small_signal_gain(f, x) * orx_gain * lpf_dc
    w = 2 * np.pi * freq_word / 2.0 ** 32
    k = mixer_offset(lat)
    rot = np.exp(1j * w * k) if UPPER[sb] else np.exp(-1j * w * k)
    return closed_loop.q214(rot / g)


def word16(v):
    return int(v) & 0xFFFF


def tap_designs(r3_pass=None):
    """XTAP, ITAP and RTAP of each pair, the loop study's adopted design."""
    cl = closed_loop
    p = cl.parse([])
    cl.adopt(p, [])
    if r3_pass is not None:
        p.r3_pass = r3_pass
    xtap = [cl.xtap_design(p.x_pass, p.x_stop, p.x_weight),
            cl.xtap_design(p.x_pass, p.x5_stop, p.x5_weight)]
    itap = [cl.itap_design(p.i_pass, p.i_stop, p.i_weight),
            cl.itap_design(p.i_pass, p.i5_stop, p.i5_weight)]
    rtap = [cl.rtap_design(p.r3_pass, p.r3_stop, p.r_weight),
            cl.rtap_design(p.r5_pass, p.r5_stop, p.r_weight)]
    return xtap, itap, rtap


def setup_lines(a):
    """Register writes and ORx settings of one test."""
    f3, f5 = nco_words()
    freq = (f3, f3, f5, f5)
    xtap, itap, rtap = tap_designs(a.r3_pass)
    pa = pa_model.read_file(a.pa_file)
    x = carrier_x(a.carrier)
    lpf = lowpass_taps(a.orx_taps)
    orx_gain = (a.orx_gain_third, a.orx_gain_third, a.orx_gain_fifth, a.orx_gain_fifth)

    c = a.chain
    lines = ["# generated by fuj_model_adapt.py " + " ".join(a.argv)]
    lines.append(f"orx delay {a.orx_delay}")
    lines.append(f"orx gain_third {a.orx_gain_third}")
    lines.append(f"orx gain_fifth {a.orx_gain_fifth}")
    lines.append(f"orx noise {a.orx_noise}")
    lines.append(f"orx on_grid {a.on_grid}")
    lines.append(f"orx fine {a.orx_fine}")
    w = lambda off, v: lines.append(f"w {chain_addr(c, off):04x} {int(v) & 0xFFFFFFFF:08x}")

    w(R_NCO3, f3)
    w(R_NCO5, f5)
    for sb in range(fm.NSB):
        pair = fm.PAIR_OF_SB[sb]
        for i in range(fm.XTAPS):
            w(fm.xtap_offset(sb, i), word16(xtap[pair][i]))
            w(fm.itap_offset(sb, i), word16(itap[pair][i]))
    for pair in range(2):
        for i in range(fm.RTAPS):
            w(fm.rtap_offset(pair, i), word16(rtap[pair][i]))
    w(R_SETTLE, a.settle)
    w(R_NOM_DELAY, a.nom_delay)
    w(R_LAMBDA, a.lambda_reg)
    w(R_MU, a.mu)
    w(R_NORM_BOUND, a.norm_bound)
    w(R_RB_MARGIN, a.rb_margin)
    w(R_ALIGN_Q, a.align_q)
    w(R_CLIP_LIMIT, a.clip_limit)
    w(R_FAIL_LIMIT, a.fail_limit)
    w(R_MIN_ENERGY, 0)
    gains = []
    for sb in range(fm.NSB):
        w(R_ORX_TUNE + 4 * sb, tune_code(sb, freq[sb]))
        g = norm_gain(pa, x, sb, freq[sb], orx_gain[sb], lpf.sum(), a.lat)
        gains.append(g)
        w(R_NORM_GAIN + 4 * sb, (word16(g[1]) << 16) | word16(g[0]))
    w(R_FWD_CTRL, 0)
    w(R_COMMIT, 1)

    # frame: the adapting chain in entries 0 .. frame_len - 1 unless spaced
    for i in range(a.frame_len):
        owner = c if (i % a.frame_every == 0) else a.other_chain
        lines.append(f"w {G_FRAME_TABLE + 4 * i:04x} {0x8 | owner:08x}")
    lines.append(f"w {G_FRAME_LEN:04x} {a.frame_len:08x}")
    lines.append(f"w {G_SLOT_LEN:04x} {a.slot_len:08x}")
    lines.append(f"w {G_FRAME_COMMIT:04x} 00000001")
    lines.insert(1, "# NORM_GAIN " + ", ".join(f"{fm.SB_NAMES[s]} ({g[0]}, {g[1]})"
                                               for s, g in enumerate(gains)))
    return lines


def parser():
    here = os.path.dirname(os.path.abspath(__file__))
    cases = os.path.normpath(os.path.join(here, "..", "tests", "cases"))
    ap = argparse.ArgumentParser(description="Inputs of the closed-loop top-level tests")
    ap.add_argument("--out", required=True)
    ap.add_argument("--carrier", default=os.path.join(cases, "carrier_100m.hex"))
    ap.add_argument("--pa-file", default=os.path.join(cases, "pa_model.txt"))
    ap.add_argument("--chain", type=int, default=0)
    ap.add_argument("--other-chain", type=int, default=1)
    ap.add_argument("--frame-slots", type=int, default=32, help="FRAME_SLOTS of the build under test")
    ap.add_argument("--frame-len", type=int, default=2)
    ap.add_argument("--frame-every", type=int, default=1, help="adapting chain in every n-th entry")
    ap.add_argument("--slot-len", type=int, default=40960)
    ap.add_argument("--settle", type=int, default=64)
    ap.add_argument("--cfr", type=int, default=0, help="CFR_EN of the build under test")
    ap.add_argument("--nom-delay", type=int, help="NOM_DELAY, the loop delay by default")
    ap.add_argument("--orx-delay", default="3",
                    help="ORx loop delay in sub-band samples, or match to put the loop delay at NOM_DELAY")
    ap.add_argument("--orx-fine", type=int, default=1, help="ORx fine delay, full-rate samples")
    ap.add_argument("--orx-gain-third", type=float, default=1.0)
    ap.add_argument("--orx-gain-fifth", type=float, default=8.0)
    ap.add_argument("--orx-noise", type=float, default=-80.0)
    ap.add_argument("--on-grid", type=int, default=0)
    ap.add_argument("--align-q", type=int, default=4)
    ap.add_argument("--r3-pass", type=float, default=None, help="RTAP pass edge of the third-order pair")
    ap.add_argument("--lambda-reg", type=int, default=16384)
    ap.add_argument("--mu", type=lambda v: int(v, 0), default=closed_loop.PROPOSAL_MU)
    ap.add_argument("--norm-bound", type=lambda v: int(v, 0), default=0x04000000)
    ap.add_argument("--rb-margin", type=lambda v: int(v, 0), default=0x4000)
    ap.add_argument("--clip-limit", type=int, default=0)
    ap.add_argument("--fail-limit", type=int, default=15)
    ap.add_argument("--orx-taps", type=int, default=orx_model.LPF_TAPS,
                    help="length of the ORx model's filter, which sets part of the loop delay")
    ap.add_argument("--lpf-only", action="store_true", help="write the ORx filter taps only")
    return ap


def main(argv=None):
    argv = sys.argv[1:] if argv is None else argv
    a = parser().parse_args(argv)
    a.argv = argv
    a.lat = fm.forward_latency(a.cfr)
    if not 1 <= a.frame_len <= a.frame_slots:
        raise SystemExit(f"--frame-len {a.frame_len} outside 1 .. FRAME_SLOTS ({a.frame_slots})")
    if a.orx_delay == "match":
        if a.nom_delay is None:
            raise SystemExit("--orx-delay match needs --nom-delay")
        a.orx_delay = max(0, a.nom_delay - loop_delay(0, a.orx_taps, a.orx_fine))
    a.orx_delay = int(a.orx_delay)
    if a.nom_delay is None:
        a.nom_delay = loop_delay(a.orx_delay, a.orx_taps, a.orx_fine)
    os.makedirs(a.out, exist_ok=True)
    write_lpf(os.path.join(a.out, "orx_lpf.txt"), a.orx_taps)
    if a.lpf_only:
        return 0
    lines = setup_lines(a)
    with open(os.path.join(a.out, "setup.txt"), "w") as f:
        f.write("\n".join(lines) + "\n")
    print(lines[1])
    return 0


if __name__ == "__main__":
    sys.exit(main())
