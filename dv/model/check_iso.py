import argparse
import json
import os
import sys

import numpy as np

import fuj_model as fm
import fuj_model_adapt as model_adapt
import fuj_model_sched as ms

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.normpath(os.path.join(HERE, "..", "tests", "cases"))

N_CHAIN = 8  # chains of the bench build, from --chains
FRAME_SLOTS = None  # frame entries of the bench build, from --frame-slots
LAT = fm.LAT_CORE
FS = 921.6e6
ORIGIN = 2  # first slot start, edges after the anchor
RESET_SLOT_LEN = 40960

# REGISTER MAP
G_SCHED_STATUS = 0x018
G_QUAR_STATUS = 0x01C
G_IRQ_SUMMARY = 0x020
C_STATUS = 0x008
C_SWAP = 0x00C
C_IRQ_STATUS = 0x010
C_IRQ_ENABLE = 0x014
C_LAST_OUTCOME = 0x02C
C_FAIL_CNT = 0x030
C_NCO3 = 0x044
C_NCO5 = 0x048
C_SETTLE = 0x04C
C_NOM_DELAY = 0x050
C_LAMBDA = 0x054
C_MU = 0x058
C_NORM_BOUND = 0x05C
C_RB_MARGIN = 0x060
C_ALIGN_Q = 0x064
C_MIN_ENERGY = 0x070
C_ORX_TUNE = 0x080
C_NORM_GAIN = 0x090
C_RES_POWER = 0x0A0
C_UPDATE_CNT = 0x0C0
C_REF_ENERGY = 0x0D0
C_DELAY = 0x0F0
C_COEF = 0x400

FAULT_KINDS = {"clip": 1, "tag": 2, "stop": 3, "stall": 4, "norm": 0}
FAULT_OUTCOME = {"clip": "ORX_CLIP", "tag": "ORX_TAG", "stop": "ORX_TIMEOUT",
                 "stall": "STREAM_GAP", "norm": "NORM_FAIL"}

# SETTINGS SHARED BY EVERY TEST
SETTLE = 64  # clk_obs cycles
# Whole part of the bench's loop delay at ORx delay 0, with no fine delay in
# the ORx model: 33 1/4 at an even retune beat and 33 3/4 at an odd one. The
# delay cases check the measurement against the alignment model.
ORX_FINE = 0
NOM_DELAY = model_adapt.loop_delay(0, orx_fine=ORX_FINE)
LAMBDA = 16384
MU = 0x4000
NORM_BOUND = 0x04000000
RB_MARGIN = 0x4000
ALIGN_Q = 6
ORX_GAIN = (1.0, 1.0, 8.0, 8.0)
F3_HZ = 100e6


def chain_base(c):
    return 0x1000 * (c + 1)


def pack16(i, q):
    return (q & 0xFFFF) << 16 | i & 0xFFFF


# ---------------------------------------------------------------------------
# CHAIN SETTINGS
# ---------------------------------------------------------------------------


def chain_settings(pa_file="pa_model.txt"):
    """Taps, words and gains of a chain, from the closed-loop design helpers."""
    sys.path.insert(0, HERE)
    import fuj_model_adapt as fa
    import gen_carrier
    import pa_model

    word3 = int(round(F3_HZ / FS * 65536)) << 16
    words = [word3, 2 * word3]
    xtap, itap, rtap = fa.tap_designs()
    pa = pa_model.read_file(os.path.join(CASES, pa_file))
    xi, xq = gen_carrier.read_hex(os.path.join(CASES, "carrier_100m.hex"))
    x = (xi + 1j * xq) / 32768.0
    gains = []
    tunes = []
    for s in range(4):
        pair = s // 2
        upper = s % 2 == 1
        w = 2 * np.pi * words[pair] / 2 ** 32
        centre = words[pair] / 2 ** 32 * FS
        g = pa.small_signal_gain(centre if upper else -centre, x) * ORX_GAIN[s]
        rot = np.exp((1j if upper else -1j) * w * (2 * LAT + 1))
        z = rot / g
        gains.append((int(round(z.real * 2 ** 14)), int(round(z.imag * 2 ** 14))))
        tunes.append(s << 14 | (words[pair] >> 16) & 0x3FFF)
    return {"words": words, "xtap": xtap, "itap": itap, "rtap": rtap, "gains": gains,
            "tunes": tunes}


# ---------------------------------------------------------------------------
# SCRIPT
# ---------------------------------------------------------------------------


class Script:
    def __init__(self):
        self.events = []

    def add(self, t, ops, exact=False, packed=False):
        self.events.append((t, len(self.events), ops, exact, packed))

    def text(self):
        # Every access starts at its own AT line, one idle cycle after the one
        # before. Packed events keep psel high from one access to the next.
        lines = []
        free = 20
        for t, _, ops, exact, packed in sorted(self.events):
            if t < free:
                if exact:
                    raise ValueError(f"event at {t} overlaps the access before it (free at {free})")
                t = free
            if packed:
                lines.append(f"AT {t}")
            for op in ops:
                if not packed:
                    lines.append(f"AT {t}")
                lines.append(op)
                if op.startswith("W "):
                    t += 2 if packed else 3
                elif op.startswith("R "):
                    t += 4 if packed else 5
            free = t + 1 if packed else t
        lines.append("END")
        return "\n".join(lines) + "\n"


def w(addr, data, strb=0xF):
    return f"W {addr:04x} {data & 0xFFFFFFFF:08x} {strb:x}"


def r(addr):
    return f"R {addr:04x}"


def program_chain(cfg, c, fail_limit=4, norm_bound=NORM_BOUND, rb_margin=RB_MARGIN,
                  gain_sign=1, nom_delay=NOM_DELAY, align_q=ALIGN_Q):
    b = chain_base(c)
    ops = [w(b + C_NCO3, cfg["words"][0]), w(b + C_NCO5, cfg["words"][1])]
    for s in range(4):
        for i in range(fm.XTAPS):
            ops.append(w(b + fm.xtap_offset(s, i), cfg["xtap"][s // 2][i] & 0xFFFF))
            ops.append(w(b + fm.itap_offset(s, i), cfg["itap"][s // 2][i] & 0xFFFF))
    for p in range(2):
        for i in range(fm.RTAPS):
            ops.append(w(b + fm.rtap_offset(p, i), cfg["rtap"][p][i] & 0xFFFF))
    for s in range(4):
        gi, gq = cfg["gains"][s]
        ops.append(w(b + C_ORX_TUNE + 4 * s, cfg["tunes"][s]))
        ops.append(w(b + C_NORM_GAIN + 4 * s, pack16(gain_sign * gi, gain_sign * gq)))
    ops += [w(b + C_SETTLE, SETTLE), w(b + C_NOM_DELAY, nom_delay), w(b + C_LAMBDA, LAMBDA),
            w(b + C_MU, MU), w(b + C_NORM_BOUND, norm_bound), w(b + C_RB_MARGIN, rb_margin),
            w(b + C_ALIGN_Q, align_q), w(b + ms.C_FAIL_LIMIT, fail_limit),
            w(b + C_IRQ_ENABLE, 0xF), w(b + ms.C_COMMIT, 1)]
    return ops


def frame_ops(mode, frame_len, slot_len, table):
    if frame_len > FRAME_SLOTS or len(table) > FRAME_SLOTS:
        raise SystemExit(f"a frame of {frame_len} entries needs a bench built with that many, "
                         f"this one has {FRAME_SLOTS}")
    ops = [w(ms.G_MODE, mode), w(ms.G_FRAME_LEN, frame_len), w(ms.G_SLOT_LEN, slot_len)]
    for i in range(FRAME_SLOTS):
        e = table[i] if i < len(table) else None
        ops.append(w(ms.G_FRAME_TABLE + 4 * i, 0 if e is None else 8 | e))
    ops.append(w(ms.G_FRAME_COMMIT, 1))
    return ops


def ctrl(adapt, sb_en):
    return (1 if adapt else 0) | sb_en << 4


class Plan:
    """Slot starts of a test, from the frame lengths it programs."""

    def __init__(self):
        self.frames = [(FRAME_SLOTS, RESET_SLOT_LEN)]
        self.tail = None

    def then(self, frame_len, slot_len, count):
        self.frames += [(frame_len, slot_len)] * count

    def cut(self, count):
        """Ends the run count slots early."""
        n, length = self.frames.pop()
        assert 0 < count < n
        self.frames.append((n - count, length))

    def end_in_idle_slot(self):
        """Ends the run IDLE_TAIL cycles into its last slot, which must idle.
        That slot is listed with the cycles that run."""
        self.tail = IDLE_TAIL

    def starts(self):
        out = []
        t = ORIGIN
        for f, (n, length) in enumerate(self.frames):
            for i in range(n):
                out.append((t, f, i, length))
                t += length
        if self.tail is not None:
            t0, f, i, length = out.pop()
            out.append((t0, f, i, self.tail))
            t = t0 + self.tail
        return out, t


def polls(sc, starts, with_end=True, regs_every=1, no_scan=()):
    """Status reads after every slot start and near every slot end."""
    for k, (t, f, i, length) in enumerate(starts):
        # boundary scan: the slot index read from 2 cycles before to 2 after
        if t > 1000 and t not in no_scan:
            sc.add(t - 3 + k % 5, [r(G_SCHED_STATUS)])
        ops = [r(G_SCHED_STATUS), r(G_QUAR_STATUS)]
        for c in range(N_CHAIN):
            ops += [r(chain_base(c) + C_LAST_OUTCOME), r(chain_base(c) + C_FAIL_CNT)]
        sc.add(t + 40, ops)
        if with_end:
            ops = [r(G_SCHED_STATUS)] + [r(chain_base(c) + C_LAST_OUTCOME) for c in range(N_CHAIN)]
            sc.add(t + length - 60, ops)


def final_reads(sc, t):
    ops = [r(chain_base(c) + C_LAST_OUTCOME) for c in range(N_CHAIN)]
    ops += [r(G_QUAR_STATUS), r(G_IRQ_SUMMARY)]
    for c in range(N_CHAIN):
        b = chain_base(c)
        ops += [r(b + C_STATUS), r(b + C_IRQ_STATUS), r(b + C_FAIL_CNT)]
        ops += [r(b + C_UPDATE_CNT + 4 * s) for s in range(4)]
        ops += [r(b + C_DELAY + 4 * s) for s in range(4)]
    sc.add(t, ops)


# ---------------------------------------------------------------------------
# TESTS
# ---------------------------------------------------------------------------

ISO_SLOT_LEN = 32768
# A test whose last slot idles reads the outcome of the slot before and its
# final state within 6,000 cycles of that slot's start, and the rest of the
# slot is not run.
IDLE_TAIL = 6000
ISO_FRAMES = 2
# Frame table and fail limits of the isolation runs by bench size. The
# faulted chains (3 and 6 of eight, 3 and 2 of four) have a limit of one and
# sit in the second and the last entry.
ISO_TABLE = {8: [0, 3, 5, 6], 4: [0, 3, 1, 2]}
ISO_LIMITS = {8: [2, 2, 2, 1, 2, 2, 1, 2], 4: [2, 2, 1, 1]}


def setup_all(sc, cfg, t0, limits=None, **kw):
    ops = []
    for c in range(N_CHAIN):
        extra = dict(kw)
        if limits is not None:
            extra["fail_limit"] = limits[c]
        ops += program_chain(cfg, c, **extra)
    sc.add(t0, ops)
    return t0 + 3 * len(ops)


def gen_isolation(cfg, kind, fault_chain):
    sc = Script()
    plan = Plan()
    table = ISO_TABLE[N_CHAIN]
    plan.then(len(table), ISO_SLOT_LEN, ISO_FRAMES)
    starts, t_end = plan.starts()
    t = setup_all(sc, cfg, 100, limits=ISO_LIMITS[N_CHAIN])
    if kind == "norm":
        sc.add(t + 10, [w(chain_base(fault_chain) + C_NORM_BOUND, 1),
                        w(chain_base(fault_chain) + ms.C_COMMIT, 1)])
        t += 20
    sc.add(t + 10, [w(chain_base(c) + ms.C_CTRL, ctrl(True, 0x3)) for c in range(N_CHAIN)])
    sc.add(t + 100, frame_ops(0, len(table), ISO_SLOT_LEN, table))
    polls(sc, starts)
    final_reads(sc, t_end + 200)
    meta = {"plan": plan.frames, "run": t_end + 1200, "fault_kind": kind,
            "fault_chain": fault_chain, "fault_mask": 0 if kind in (None, "norm") else 1 << fault_chain,
            "settle": SETTLE}
    plus = []
    if kind is not None and kind != "norm":
        plus.append(f"+FAULT={FAULT_KINDS[kind]}")
        sc.add(20, [f"FAULT {1 << fault_chain:02x}"])
    return sc, starts, meta, plus


TRACE_SLOT_LEN = 16384


def gen_trace(cfg, wc_first):
    """Chains of every kind across three tables, committed at frame boundaries."""
    sc = Script()
    plan = Plan()
    plan.then(4, TRACE_SLOT_LEN, 4)
    plan.then(3, TRACE_SLOT_LEN, 2)
    starts, t_end = plan.starts()
    limits = [15] * N_CHAIN
    limits[3] = 1
    t = setup_all(sc, cfg, 100, limits=limits)
    if N_CHAIN == 8:
        # 0 all sub-bands, 1 none enabled, 2 not adapting, 3 quarantined after
        # one slot, 4 U3 and U5 only, 5 disabled for a while, 6 L5 only, 7 in
        # no table
        ctl = {0: ctrl(True, 0xF), 1: ctrl(True, 0x0), 2: ctrl(False, 0xF), 3: ctrl(True, 0x3),
               4: ctrl(True, 0xA), 5: ctrl(True, 0x3), 6: ctrl(True, 0x4), 7: ctrl(True, 0x1)}
        tables = ([0, 1, 0, 3], [2, None, 4, 5], [6, 2, 3])
        toggled = 5
    else:
        # The same kinds on four chains: 0 all sub-bands, 1 none enabled, then
        # U3 and U5 only from frame 3 and disabled for a while, 2 not adapting
        # and in no table of frames 1 and 2, 3 quarantined after one slot and
        # L5 only after its release.
        ctl = {0: ctrl(True, 0xF), 1: ctrl(True, 0x0), 2: ctrl(False, 0xF), 3: ctrl(True, 0x3)}
        tables = ([0, 1, 0, 3], [2, None, 1, 0], [3, 2, 0])
        toggled = 1
    sc.add(t + 10, [w(chain_base(c) + ms.C_CTRL, v) for c, v in ctl.items()])
    mode = 1 if wc_first else 0
    sc.add(t + 200, frame_ops(mode, 4, TRACE_SLOT_LEN, tables[0]))
    frame = lambda f: [x for x in starts if x[1] == f]

    # frames 3 and 4: a second table with a not-adapting chain and an empty entry
    sc.add(frame(2)[1][0] + 5000, frame_ops(mode, 4, TRACE_SLOT_LEN, tables[1]))
    if N_CHAIN == 4:
        sc.add(frame(2)[1][0] + 6000, [w(chain_base(1) + ms.C_CTRL, ctrl(True, 0xA))])
    # one chain off from frame 3, slot 1, back on in frame 4, slot 1
    on = ctrl(True, 0xA if N_CHAIN == 4 else 0x3)
    sc.add(frame(3)[1][0] + 3000, [w(chain_base(toggled) + ms.C_CTRL, ctrl(False, 0x3))])
    sc.add(frame(4)[1][0] + 3000, [w(chain_base(toggled) + ms.C_CTRL, on)])
    # chain 3 released in frame 4 with its fault removed
    release = ["FAULT 00", w(chain_base(3) + ms.C_QUAR_RELEASE, 1)]
    if N_CHAIN == 4:
        release.append(w(chain_base(3) + ms.C_CTRL, ctrl(True, 0x4)))
    sc.add(frame(4)[0][0] + 2000, release)
    # frames 5 and 6: three entries in the other mode; chain 2 adapts from frame 5
    sc.add(frame(4)[2][0] + 5000, frame_ops(1 - mode, 3, TRACE_SLOT_LEN, tables[2]))
    sc.add(frame(5)[0][0] + 5000, [w(chain_base(2) + ms.C_CTRL, ctrl(True, 0x1))])
    # chain 1 gets U3 in frame 5
    sc.add(frame(5)[1][0] + 3000, [w(chain_base(1) + ms.C_CTRL, ctrl(True, 0x2))])
    polls(sc, starts)
    final_reads(sc, t_end + 200)
    sc.add(20, ["FAULT 08"])
    meta = {"plan": plan.frames, "run": t_end + 1200, "fault_kind": "clip", "fault_chain": 3,
            "fault_mask": 8, "settle": SETTLE}
    return sc, starts, meta, ["+FAULT=1"]


# Table of frames 2 to 4 of the quarantine run, by bench size
QUAR_SECOND_TABLE = {8: [4, 5, 6, 7], 4: [2, 3, 1, 0]}


def gen_quar_all(cfg):
    """Every chain quarantined at once, the frame runs idle, then releases."""
    sc = Script()
    plan = Plan()
    plan.then(4, TRACE_SLOT_LEN, 5)
    starts, t_end = plan.starts()
    t = setup_all(sc, cfg, 100, limits=[1] * N_CHAIN)
    sc.add(t + 10, [w(chain_base(c) + ms.C_CTRL, ctrl(True, 0x3)) for c in range(N_CHAIN)])
    sc.add(t + 200, frame_ops(0, 4, TRACE_SLOT_LEN, [0, 1, 2, 3]))
    everyone = (1 << N_CHAIN) - 1
    sc.add(20, [f"FAULT {everyone:02x}"])
    frame = lambda f: [x for x in starts if x[1] == f]
    second = QUAR_SECOND_TABLE[N_CHAIN]
    sc.add(frame(1)[1][0] + 5000, frame_ops(0, 4, TRACE_SLOT_LEN, second))
    # frame 3 runs with every chain quarantined; from then on each slot
    # releases one chain, those of the second table in frame 3 and the rest
    # in frame 4
    mask = everyone
    rest = [c for c in range(N_CHAIN) if c not in second]
    order = [(3, i, c) for i, c in enumerate(second)] + [(4, i, c) for i, c in enumerate(rest)]
    for f, i, c in order:
        mask &= ~(1 << c)
        b = chain_base(c)
        t0 = frame(f)[i][0]
        sc.add(t0 + 2000, [w(b + ms.C_FAIL_LIMIT, 15), w(b + ms.C_COMMIT, 1)])
        sc.add(t0 + 4000, [f"FAULT {mask:02x}", w(b + ms.C_QUAR_RELEASE, 1), r(G_QUAR_STATUS)])
    sc.add(frame(4)[1][0] + 6000, frame_ops(0, 4, TRACE_SLOT_LEN, [0, 1, 2, 3]))
    sc.add(frame(3)[0][0] + 600, [r(G_IRQ_SUMMARY)])
    polls(sc, starts)
    final_reads(sc, t_end + 200)
    meta = {"plan": plan.frames, "run": t_end + 1200, "fault_kind": "clip", "fault_chain": None,
            "fault_mask": everyone, "settle": SETTLE, "second_table": second}
    return sc, starts, meta, ["+FAULT=1"]


def gen_single_chain(cfg, frames, frame_len=2, table=(0, 1), sb_en=0x1, **kw):
    sc = Script()
    plan = Plan()
    plan.then(frame_len, ISO_SLOT_LEN, frames)
    starts, t_end = plan.starts()
    t = setup_all(sc, cfg, 100, limits=[15] * N_CHAIN, **kw)
    sc.add(t + 10, [w(chain_base(c) + ms.C_CTRL, ctrl(True, sb_en)) for c in set(table)])
    sc.add(t + 200, frame_ops(0, frame_len, ISO_SLOT_LEN, list(table)))
    return sc, plan, starts, t_end


# Reconfiguration offsets within a slot, one per phase of the slot budget:
# settle, capture, alignment, correlation, solve.
RECONFIG_OFFSETS = (60, 2500, 10000, 22000, 29500)


def gen_reconfig(cfg, commits=True):
    sc, plan, starts, t_end = gen_single_chain(cfg, 7, sb_en=0x3)
    word = cfg["words"][0]
    own = [s for s in starts if s[1] >= 1 and s[2] == 0]
    other = [s for s in starts if s[1] >= 1 and s[2] == 1]
    events = []
    b = chain_base(0)
    for n, off in enumerate(RECONFIG_OFFSETS):
        t = own[n + 1][0] + off
        word ^= 1 << 16
        if commits:
            sc.add(t, [w(b + C_NCO3, word), w(b + ms.C_COMMIT, 1)])
        events.append({"slot_start": own[n + 1][0], "offset": off, "own": True})
    # LE-5: chain 0 reconfigured while chain 1 owns the engine
    t = other[-2][0] + 12000
    word ^= 1 << 16
    if commits:
        sc.add(t, [w(b + C_NCO3, word), w(b + ms.C_COMMIT, 1)])
    events.append({"slot_start": other[-2][0], "offset": 12000, "own": False})
    polls(sc, starts)
    # pair state of chain 0 just after each reconfiguration slot
    for e in events:
        s0 = e["slot_start"]
        ops = [r(b + C_STATUS)] + [r(b + C_DELAY + 4 * s) for s in range(2)]
        ops += [r(b + C_RES_POWER + 8 * s) for s in range(2)]
        ops += [r(b + C_COEF + 128 * s + 64 * k + 4 * i) for s in range(2) for k in range(2)
                for i in range(13)]
        sc.add(s0 + ISO_SLOT_LEN + 200, ops)
    final_reads(sc, t_end + 200)
    # chain 0 is the reconfigured one; chain 1 must match the run without commits
    meta = {"plan": plan.frames, "run": t_end + 1200, "fault_kind": None, "fault_chain": 0,
            "fault_mask": 0, "settle": SETTLE, "reconfig": events if commits else []}
    return sc, starts, meta, []


# R4-10 AND R4-3
# These cases run continuous traffic, so the owner enters a beat in every
# cycle from the third edge after the anchor on, and beat b enters at edge
# b + 3. A COMMIT that completes at edge t is applied at the first odd edge
# after t. Slots start on even edges and last an even number of cycles, so
# a slot's last cycle is odd and can take an application. The checker works
# the application out again from the ready log.
BEAT_EDGE = 3
RECONFIG_AFTER_SOLVE = 31500


def timed_commit(sc, c, word, t_apply):
    """NCO3_FREQ written ahead, then a COMMIT that completes in the cycle
    before the application edge t_apply."""
    assert (t_apply - BEAT_EDGE) % 2 == 0, "application on an odd beat"
    b = chain_base(c)
    sc.add(t_apply - 4000, [w(b + C_NCO3, word)])
    sc.add(t_apply - 2, [w(b + ms.C_COMMIT, 1)], exact=True)


def pair_state_reads(b):
    ops = [r(b + C_STATUS), r(b + C_DELAY), r(b + C_RES_POWER), r(b + C_RES_POWER + 4),
           r(b + C_UPDATE_CNT), r(b + C_FAIL_CNT), r(b + C_LAST_OUTCOME)]
    ops += [r(b + C_COEF + 64 * k + 4 * i) for k in range(2) for i in range(13)]
    return ops


def gen_reconfig_last(cfg):
    """R4-10: NCO3_FREQ of chain 0 applied in its L3 slot after the solve, in
    the slot's last cycle, and one boundary after the slot."""
    sc = Script()
    plan = Plan()
    plan.then(2, ISO_SLOT_LEN, 7)
    plan.end_in_idle_slot()
    starts, t_end = plan.starts()
    t = setup_all(sc, cfg, 100, limits=[15] * N_CHAIN, rb_margin=0xFFFF)
    b = chain_base(0)
    sc.add(t + 10, [w(b + ms.C_CTRL, ctrl(True, 0x1))])
    sc.add(t + 200, frame_ops(0, 2, ISO_SLOT_LEN, [0, None]))
    own = {x[1]: x for x in starts if x[2] == 0 and x[1] >= 1}
    word = cfg["words"][0]
    events = []
    for frame, where in ((2, "last"), (4, "after_solve"), (6, "next")):
        s0, _, _, length = own[frame]
        last = s0 + length - 1
        t_apply = {"last": last, "after_solve": s0 + RECONFIG_AFTER_SOLVE + 1,
                   "next": last + 2}[where]
        word ^= 1 << 16
        timed_commit(sc, 0, word, t_apply)
        sc.add(s0 + 200, [r(b + C_STATUS), r(b + C_UPDATE_CNT), r(b + C_FAIL_CNT)])
        sc.add(s0 + length + 600, pair_state_reads(b))
        events.append({"slot_start": s0, "where": where, "aim": t_apply})
    polls(sc, starts, no_scan={x["slot_start"] + ISO_SLOT_LEN for x in events})
    final_reads(sc, t_end + 200)
    meta = {"plan": plan.frames, "run": t_end + 1200, "fault_kind": None, "fault_chain": None,
            "fault_mask": 0, "settle": SETTLE, "reconfig": events}
    return sc, starts, meta, ["+TRAFFIC=0"]


def gen_reconfig_quar(cfg):
    """R4-3: the third-order pair reconfigured 10 cycles before an L5 slot
    quarantines the chain while L3 holds a provisional update, then the same
    quarantine without the reconfiguration."""
    sc = Script()
    plan = Plan()
    plan.then(2, ISO_SLOT_LEN, 4)
    plan.end_in_idle_slot()
    starts, t_end = plan.starts()
    t = setup_all(sc, cfg, 100, limits=[1] * N_CHAIN)
    b = chain_base(0)
    sc.add(t + 10, [w(b + ms.C_CTRL, ctrl(True, 0x5))])
    sc.add(t + 200, frame_ops(0, 2, ISO_SLOT_LEN, [0, None]))
    frame = lambda f: [x for x in starts if x[1] == f]
    quar = []
    for f, reconfig in ((2, True), (4, False)):
        s0, _, _, length = frame(f)[0]
        last = s0 + length - 1
        sc.add(s0 - 1000, ["FAULT 01"])
        sc.add(s0 + 200, [r(b + C_STATUS)])
        if reconfig:
            timed_commit(sc, 0, cfg["words"][0] ^ 1 << 16, last - 10)
        # FLIP_PEND of a flip requested in the last cycle lasts to beat b0 + 15
        sc.add(last + 3, [r(b + C_STATUS)] * 4, exact=True)
        sc.add(s0 + length + 600, pair_state_reads(b))
        idle = frame(f)[1][0]
        sc.add(idle + 1000, ["FAULT 00"])
        sc.add(idle + 2000, [w(b + ms.C_QUAR_RELEASE, 1)])
        quar.append({"slot_start": s0, "reconfig": reconfig,
                     "aim": last - 10 if reconfig else None})
    polls(sc, starts, no_scan={x["slot_start"] + ISO_SLOT_LEN for x in quar})
    final_reads(sc, t_end + 200)
    meta = {"plan": plan.frames, "run": t_end + 1200, "fault_kind": "clip", "fault_chain": 0,
            "fault_mask": 0, "settle": SETTLE, "quar": quar}
    return sc, starts, meta, ["+TRAFFIC=0", "+FAULT=1"]


def gen_swap_boundary(cfg):
    """Software swap just before adaptation is enabled, then a hardware flip at
    a slot end held by an output stall into the next slot (LE-2 writes)."""
    sc = Script()
    plan = Plan()
    plan.then(2, ISO_SLOT_LEN, 4)
    # the last slot idles with adaptation off after the reads of the flip
    plan.cut(1)
    plan.end_in_idle_slot()
    starts, t_end = plan.starts()
    # a wide rollback margin, so that the check slot before the boundary
    # normally ends with UPDATE and leaves a hardware flip behind
    t = setup_all(sc, cfg, 100, limits=[15] * N_CHAIN, rb_margin=0xFFFF)
    b = chain_base(0)
    sc.add(t + 10, [w(chain_base(1) + ms.C_CTRL, ctrl(True, 0x1)),
                    w(b + ms.C_CTRL, ctrl(False, 0x1))])
    sc.add(t + 200, frame_ops(0, 2, ISO_SLOT_LEN, [0, 0]))
    # bank 1 of L3 gets a small set, then the swap and ADAPT_EN right after it
    coef = [pack16(64 * (i + 1), -32 * i) for i in range(12)] + [0]
    f2 = [s for s in starts if s[1] == 2]
    ops = [w(b + C_COEF + 64 + 4 * i, v) for i, v in enumerate(coef)]
    sc.add(f2[0][0] - 20 - 3 * len(ops) - 6, ops)
    # the swap completes 5 cycles and ADAPT_EN 2 cycles before the slot starts,
    # so the flip is still pending when the owner's retune comes
    sc.add(f2[0][0] - 6, [w(b + C_SWAP, 1), w(b + ms.C_CTRL, ctrl(True, 0x1)), r(b + C_STATUS)],
           exact=True)
    # frame 3: adaptation off during slot 1, so its end holds a hardware flip
    # (the stall window is set by plusargs); coefficient writes every second
    # cycle from 2 cycles before the boundary
    f3 = [s for s in starts if s[1] == 3]
    sc.add(f3[1][0] + 20000, [w(b + ms.C_CTRL, ctrl(False, 0x1)), r(b + C_STATUS)])
    bound = f3[1][0] + ISO_SLOT_LEN
    # the banks alternate, so that every second write targets the inactive one
    le2 = [w(b + C_COEF + 64 * (i % 2), 0x00010001) for i in range(40)]
    sc.add(bound - 12, [r(b + C_STATUS)], exact=True)
    sc.add(bound - 1, le2[:40], exact=True)  # the first write completes at bound
    sc.add(bound + 400, [r(b + C_LAST_OUTCOME), r(b + C_STATUS), w(b + C_COEF, 0x00010001),
                         w(b + C_COEF + 64, 0x00010001)])
    polls_skip = {bound}
    polls(sc, [s for s in starts if s[0] not in polls_skip and s[0] - 2 not in (bound,)],
          with_end=False)
    final_reads(sc, t_end + 200)
    meta = {"plan": plan.frames, "run": t_end + 1200, "fault_kind": None, "fault_chain": None,
            "fault_mask": 0, "settle": SETTLE, "swap_slot": f2[0][0], "le2_bound": bound}
    plus = ["+FAULT=0", "+HOLD_CHAIN=0", f"+HOLD_AT={bound - 30}", "+HOLD_LEN=150"]
    return sc, starts, meta, plus


def gen_rollback_check(cfg):
    """LE-3: an update, then an ORx clip in its check slot."""
    sc = Script()
    plan = Plan()
    plan.then(2, ISO_SLOT_LEN, 2)
    plan.end_in_idle_slot()
    starts, t_end = plan.starts()
    t = setup_all(sc, cfg, 100, limits=[15] * N_CHAIN, gain_sign=-1)
    sc.add(t + 10, [w(chain_base(0) + ms.C_CTRL, ctrl(True, 0x1))])
    sc.add(t + 200, frame_ops(0, 2, ISO_SLOT_LEN, [0, None]))
    f2 = [s for s in starts if s[1] == 2]
    sc.add(f2[0][0] - 1000, ["FAULT 01"])
    sc.add(f2[0][0] + ISO_SLOT_LEN + 100, ["FAULT 00"])
    polls(sc, starts)
    final_reads(sc, t_end + 200)
    meta = {"plan": plan.frames, "run": t_end + 1200, "fault_kind": "clip", "fault_chain": 0,
            "fault_mask": 0, "settle": SETTLE, "check_slot": f2[0][0]}
    return sc, starts, meta, ["+FAULT=1"]


# OP-5 SETUP
# The specified PA (-30 dBc) never lets L3 converge. The closed-loop model
# alternates UPDATE and ROLLBACK after three updates at that drive, as the
# block does, and a 2 dB step there also raises the model's normalized
# residual well past the margin. The test therefore uses the same PA at
# -45 dBc (iso_pa_45dbc.txt, from pa_model.py --target -45) and runs the
# chain 2 dB below the carrier file's level until the step brings it back.
POWER_PA = "iso_pa_45dbc.txt"
POWER_LOW = 10 ** (-2 / 20)
POWER_MIN_UPDATES = 6


def residual_reads(sc, b, sb, t):
    sc.add(t, [r(b + C_RES_POWER + 8 * sb), r(b + C_RES_POWER + 8 * sb + 4),
               r(b + C_REF_ENERGY + 8 * sb), r(b + C_REF_ENERGY + 8 * sb + 4)])


def gen_power_step(cfg):
    """OP-5: a converged chain gets a 2 dB input step and must not roll back."""
    sc = Script()
    plan = Plan()
    plan.then(2, ISO_SLOT_LEN, 6)
    starts, t_end = plan.starts()
    sc.add(20, [f"AMP {POWER_LOW:.6f}"])
    t = setup_all(sc, cfg, 100, limits=[15] * N_CHAIN)
    b = chain_base(0)
    sc.add(t + 10, [w(b + ms.C_CTRL, ctrl(True, 0x1))])
    sc.add(t + 200, frame_ops(0, 2, ISO_SLOT_LEN, [0, 0]))
    f5 = [s for s in starts if s[1] == 5]
    step = f5[0][0] - 2000
    sc.add(step, ["AMP 1.000000"])
    polls(sc, starts)
    # residual and reference energy of every slot, read early in the next one
    for x in starts[FRAME_SLOTS:]:
        residual_reads(sc, b, 0, x[0] + x[3] + 1000)
    final_reads(sc, t_end + 200)
    meta = {"plan": plan.frames, "run": t_end + 1200, "fault_kind": None, "fault_chain": None,
            "fault_mask": 0, "settle": SETTLE, "step": step}
    return sc, starts, meta, [f"+PA_MODEL={os.path.relpath(os.path.join(CASES, POWER_PA))}"]


# FEEDBACK DELAY CASES
# The ORx runs DELAY_BASE samples late and D0 is NOM_DELAY + DELAY_BASE, so
# the loop delay is D0 plus a fraction that moves by half a sample with the
# parity of the owner's beat at the retune. These cases run continuous
# traffic, and the _stall variants add output holds between the slots to
# change that parity. The reference slot retunes at an even beat (h = 1) and
# must measure a delay within DELAY_TOLERANCE of D0, so that a shift of 32
# puts the peak on the search edge and a shift of 48 puts it outside.
# At an odd beat the loop is 5/8 past D0, so a slot of that parity finds the
# -32 shift at lag -31. With a stored delay and a nonzero bank the table
# gives that slot the same outcome as one with its peak on the edge.
# ALIGN_Q is 4 in these cases. With the alignment model below, the peak passes
# with a ratio of about 13 at the loop delay and 10 on the edge, and the best
# lag of a delay 48 outside the window stays under 0.2 (q = 6 leaves that
# under 0.8).
DELAY_SHIFT_OUTSIDE = 48
DELAY_BASE = 32  # ORx delay of these cases, so that the ORx can also move 32 earlier
DELAY_ALIGN_Q = 4
DELAY_TOLERANCE = 3  # eighths
DELAY_RB_MARGIN = 0xFFFF


# Output holds in the idle slots move the owner's beat parity against
# clk_obs. Lengths 7 and 8 alternate, so that whatever number of beats a hold
# costs, both retune parities occur.
PARITY_HOLDS = (7, 8)


def idle_holds(sc, starts):
    idle = [x for x in starts if x[1] >= 1 and x[2] == 1]
    for n, x in enumerate(idle):
        sc.add(x[0] + 5000, [f"HOLD 0 {PARITY_HOLDS[n % 2]}"])


def gen_delay(cfg, case):
    holds = case.endswith("_stall")
    case = case[:-len("_stall")] if holds else case
    sc = Script()
    plan = Plan()
    plan.then(2, ISO_SLOT_LEN, 3)
    plan.end_in_idle_slot()
    starts, t_end = plan.starts()
    # A margin near 1 keeps residual rollbacks out of the edge cases, so that a
    # ROLLBACK there points at the alignment
    t = setup_all(sc, cfg, 100, limits=[15] * N_CHAIN, nom_delay=NOM_DELAY + DELAY_BASE,
                  align_q=DELAY_ALIGN_Q, rb_margin=DELAY_RB_MARGIN)
    sc.add(t + 10, [w(chain_base(0) + ms.C_CTRL, ctrl(True, 0x1))])
    sc.add(t + 200, frame_ops(0, 2, ISO_SLOT_LEN, [0, None]))
    f2 = [x for x in starts if x[1] == 2]
    plus = [f"+ORX_DELAY={DELAY_BASE}", "+TRAFFIC=0"]
    if case == "outside":
        sc.add(30, [f"EXTRA {DELAY_SHIFT_OUTSIDE}"])
    else:
        sc.add(f2[0][0] - 3000, [f"EXTRA {32 if case == 'edge_plus' else -32}"])
    if holds:
        idle_holds(sc, starts)
    polls(sc, starts)
    b = chain_base(0)
    for x in starts:
        if x[1] >= 1:
            sc.add(x[0] + x[3] - 400, [r(b + C_DELAY), r(b + C_UPDATE_CNT), r(b + C_STATUS)])
            if x[2] == 0:
                residual_reads(sc, b, 0, x[0] + x[3] + 1000)
    final_reads(sc, t_end + 200)
    meta = {"plan": plan.frames, "run": t_end + 1200, "fault_kind": None, "fault_chain": None,
            "fault_mask": 0, "settle": SETTLE, "delay_case": case, "shift_at": f2[0][0] - 3000,
            "holds": holds}
    return sc, starts, meta, plus


# PARITY OF THE STORED DELAY
# With a norm bound of 1 every update ends with NORM_FAIL, so the bank stays
# zero and every slot measures and stores the loop delay again. A slot whose
# reference start falls one cycle before the observation sample (h = 1, an
# even retune beat) sees the loop 4 eighths shorter. Each measurement is
# quantized to 1/8, so the means per parity may differ from 4 eighths by at
# most 1. Every delay must also lie within 1/8 of the alignment model's at
# the slot's grid phase (33 1/8 or 33 2/8 at h = 1).
PARITY_SLOTS = 8


def gen_delay_parity(cfg):
    sc = Script()
    plan = Plan()
    plan.then(2, ISO_SLOT_LEN, PARITY_SLOTS)
    plan.end_in_idle_slot()
    starts, t_end = plan.starts()
    t = setup_all(sc, cfg, 100, limits=[15] * N_CHAIN)
    b = chain_base(0)
    sc.add(t + 10, [w(b + C_NORM_BOUND, 1), w(b + ms.C_COMMIT, 1),
                    w(b + ms.C_CTRL, ctrl(True, 0x1))])
    sc.add(t + 200, frame_ops(0, 2, ISO_SLOT_LEN, [0, None]))
    idle_holds(sc, starts)
    for x in starts:
        if x[1] >= 1 and x[2] == 0:
            sc.add(x[0] + x[3] + 1000, [r(b + C_DELAY), r(b + C_STATUS)])
    polls(sc, starts)
    final_reads(sc, t_end + 200)
    meta = {"plan": plan.frames, "run": t_end + 1200, "fault_kind": None, "fault_chain": None,
            "fault_mask": 0, "settle": SETTLE}
    return sc, starts, meta, ["+TRAFFIC=0"]


# ALIGNMENT MODEL
# The search of one L3 slot on the closed-loop model's chain, PA and ORx,
# with the loop delay moved by a whole number of sub-band samples and the ORx
# grid by a number of full-rate samples. model_grid() picks the grid at which
# the model's lags are those of the bench, counted from NOM_DELAY at ORx
# delay 0, for each grid phase h of a bench slot.
MODEL_SEGMENTS = 4  # model slots on other carrier segments, for the reference delay


def align_model_loop():
    sys.path.insert(0, HERE)
    import closed_loop as cl
    argv = ["--mu", "0x4000"]
    a = cl.parse(argv)
    cl.adopt(a, argv)
    return cl.Loop(a)


def align_model_search(loop, index, offset, grid, q):
    import closed_loop as cl
    import orx_model
    import fuj_model as fm
    import fuj_model_align as fa
    sb = 0
    n_r = index * cl.SLOT_SAMPLES + cl.RETUNE_AT
    m_r = n_r // 4
    m_ref = m_r + cl.SETTLE + cl.REF_GAP
    m_end = m_ref + cl.REF_SAMPLES // 4
    j_end = m_end - m_r + loop.delay + offset + 64
    n_w0 = n_r - cl.WARM
    n_w1 = n_r + 4 * j_end + 512
    yI, yQ, _, internals = loop.forward(n_w0, n_w1 - n_w0)
    pa_out = loop.pa((yI + 1j * yQ) / 32768.0)
    orx = orx_model.ObservationReceiver(delay=loop.a.orx_delay + offset, noise_dbfs=-80.0,
                                        seed=index + 1)
    orx.retune(n_r - grid, loop.freq[0], False, subband=sb, gain=1.0)
    oI, oQ, _ = orx.samples(pa_out, n_w0, j_end)
    theta = int(fm.nco_phase(n_r, 0, loop.freq[0])) >> 20
    g = cl.effective_gain(loop.norm_gain[sb], theta, False)
    eI, eQ = cl.region_filter(loop.rtap[0], *cl.normalize(oI, oQ, g))
    # alignment reference: region-filtered b1 from the reference start, 8 discarded
    lo = m_ref - n_w0 // 4
    bI, bQ = internals["y"][sb][0]
    aI, aQ = cl.region_filter(loop.rtap[0], bI[lo:lo + 1100], bQ[lo:lo + 1100])
    a = np.stack([aI[8:8 + 1024], aQ[8:8 + 1024]], axis=1)
    o = np.stack([eI, eQ], axis=1)
    res = fa.align_search(a, o, m_ref - m_r + loop.delay, 0, q, True)
    res["ratio"] = res["pw"][res["lag"] + 32] * (1 << q) / max(res["ea"] * res["eo"], 1)
    return res


def model_grid(loop, h):
    """ORx grid of the model whose lags equal the bench's at grid phase h.

    A grid of g full-rate samples lengthens the model's loop by g / 4. At grid
    0 the model's lag 0 puts the centre of the ORx filter on that of the
    extractor, and the bench's loop lies loop_delay_quarters / 4 - NOM_DELAY
    past the bench's lag 0."""
    bench = model_adapt.loop_delay_quarters(0, orx_fine=ORX_FINE, h=h) - 4 * NOM_DELAY
    centres = loop.orx.group_delay - (fm.NTAPS - 1) / 2
    model = 4 * (loop.delay - loop.a.orx_delay) - 3 - centres
    if model != int(model):
        raise ValueError(f"model ORx {model} full-rate samples off the extractor's grid")
    return bench + int(model)


def align_model_reference(loop, h, q):
    """Eighths past D0 that the model measures at grid phase h on the first
    MODEL_SEGMENTS slots, with a zero bank."""
    grid = model_grid(loop, h)
    found = []
    for index in range(MODEL_SEGMENTS):
        res = align_model_search(loop, index, 0, grid, q)
        found.append(8 * res["lag"] + res["k"] if res["quality"] else None)
    return found


def align_model_outcome(case):
    """Outcome of the specification's table for the case's slots at each grid
    phase h, from the model's search at the grid of the bench. A row gives the
    grid, the search, the outcome with the bank of the case and the outcome
    with a zero bank and the stored delay of the case. The edge cases also
    give the eighths past D0 that the reference slot measures."""
    import fuj_model_align as fa
    loop = align_model_loop()
    rows = {}
    if case == "outside":
        # first slot: bank all zero, no delay stored
        for h in (1, 0):
            grid = model_grid(loop, h)
            res = align_model_search(loop, 0, DELAY_SHIFT_OUTSIDE, grid, DELAY_ALIGN_Q)
            out = fa.align_outcome(res, False, 0, 0, True)[0]
            rows[h] = {"grid": grid, "res": res, "out": out, "zero": out}
    else:
        reference = {h: align_model_reference(loop, h, DELAY_ALIGN_Q) for h in (1, 0)}
        # one update first, so the bank is not zero and a delay is stored
        loop.slot(0, 0)
        shift = 32 if case == "edge_plus" else -32
        for h in (1, 0):
            grid = model_grid(loop, h)
            res = align_model_search(loop, 1, shift, grid, DELAY_ALIGN_Q)
            rows[h] = {"grid": grid, "res": res, "reference": reference[h],
                       "out": fa.align_outcome(res, True, res["d0"], 0, False)[0],
                       "zero": fa.align_outcome(res, True, res["d0"], 0, True)[0]}
    for h, row in rows.items():
        res = row["res"]
        print(f"MODEL {case} h {h} grid {row['grid']:+d}: lag {res['lag']} k {res['k']} quality "
              f"{res['quality']} ratio {res['ratio']:.3f} -> {row['out']}, with a zero bank "
              f"{row['zero']}")
        if "reference" in row:
            print(f"MODEL reference slot at h {h}: eighths past D0 {row['reference']}")
    return rows


# R2-2: MIN_ENERGY sits 20 dB under the reference energy of this carrier
# (about 1,600 in bits 47:16 by the alignment model), so valid zero beats and
# traffic 20 dB down (60 dB less third-order energy) both end with LOW_SIGNAL.
LOW_MIN_ENERGY = 16
LOW_STEPS = (0.0, 0.1)


def gen_low_signal(cfg):
    sc = Script()
    plan = Plan()
    plan.then(2, ISO_SLOT_LEN, 4)
    plan.end_in_idle_slot()
    starts, t_end = plan.starts()
    t = setup_all(sc, cfg, 100, limits=[15] * N_CHAIN)
    b = chain_base(0)
    sc.add(t + 10, [w(b + C_MIN_ENERGY, LOW_MIN_ENERGY), w(b + ms.C_COMMIT, 1),
                    w(b + ms.C_CTRL, ctrl(True, 0x1))])
    sc.add(t + 200, frame_ops(0, 2, ISO_SLOT_LEN, [0, None]))
    frame = lambda f: [x for x in starts if x[1] == f]
    # frame 1 updates at full level, frames 2 and 3 run low, frame 4 full again
    for f, amp in ((2, LOW_STEPS[0]), (3, LOW_STEPS[1]), (4, 1.0)):
        sc.add(frame(f - 1)[1][0] + 5000, [f"AMP {amp:.6f}"])
    polls(sc, starts)
    # state of chain 0 after each of its slots, read in the idle slot after it
    for f in range(1, 5):
        sc.add(frame(f)[1][0] + 1500, [r(b + C_STATUS), r(b + C_DELAY), r(b + C_UPDATE_CNT),
                                       r(b + C_RES_POWER), r(b + C_RES_POWER + 4),
                                       r(b + C_FAIL_CNT)])
    final_reads(sc, t_end + 200)
    meta = {"plan": plan.frames, "run": t_end + 1200, "fault_kind": None, "fault_chain": None,
            "fault_mask": 0, "settle": SETTLE, "snap_at": [frame(f)[1][0] + 1500
                                                            for f in range(1, 5)]}
    return sc, starts, meta, []


# APB BACK TO BACK
# Pairs of accesses with psel held high from one into the next, as APB4
# allows, each group far enough from the next for the bench's hang limit.
G_ID = 0x000
G_BUILD = 0x004
APB_GROUP_GAP = 1200


def apb_groups():
    b = chain_base(0)
    return [[r(G_ID), r(G_BUILD)],
            [r(G_ID), w(b + C_NOM_DELAY, 0x123)],
            [w(b + C_NOM_DELAY, 0x124), r(b + C_NOM_DELAY)],
            [w(b + C_NOM_DELAY, 0x125), w(b + C_LAMBDA, 0x1234)],
            [r(b + C_NOM_DELAY), r(b + C_LAMBDA), r(G_ID)]]


def gen_apb_back_to_back(cfg):
    sc = Script()
    plan = Plan()
    starts, _ = plan.starts()
    groups = apb_groups()
    for n, ops in enumerate(groups):
        sc.add(100 + APB_GROUP_GAP * n, ops, exact=True, packed=True)
    b = chain_base(0)
    sc.add(100 + APB_GROUP_GAP * len(groups), [r(b + C_NOM_DELAY), r(b + C_LAMBDA)], exact=True)
    run = 100 + APB_GROUP_GAP * (len(groups) + 1)
    meta = {"plan": [], "run": run, "fault_kind": None, "fault_chain": None, "fault_mask": 0,
            "settle": SETTLE}
    return sc, starts[:1], meta, []


def check_apb_back_to_back(run, ck):
    build = run.n | run.meta["frame_slots"] << 4 | 1 << 17 | 1 << 18
    b = chain_base(0)
    shadow = {}
    expect_read = {G_ID: 0x46554A44, G_BUILD: build}
    with open(os.path.join(run.dir, "apb.log")) as f:
        acc = [line.split() for line in f if line[0] in "RW"]
    want = [op for ops in apb_groups() for op in ops] + [r(b + C_NOM_DELAY), r(b + C_LAMBDA)]
    ck.expect(len(acc) == len(want), f"{len(acc)} accesses logged, {len(want)} in the script")
    sizes = [len(ops) for ops in apb_groups()]
    first = {sum(sizes[:n]) for n in range(len(sizes))} | set(range(sum(sizes), len(want)))
    for n, (a, op) in enumerate(zip(acc, want)):
        kind, setup, done, addr, data, err = a[0], int(a[1]), int(a[2]), int(a[3], 16), \
            int(a[4], 16), int(a[-1])
        waits = done - setup - 1
        tag = f"access {n} ({op}) set up at {setup}"
        ck.expect(err == 0, f"{tag}: pslverr")
        ck.expect(waits == (0 if kind == "W" else 2), f"{tag}: {waits} wait states")
        if n not in first:
            ck.expect(setup == int(acc[n - 1][2]) + 1, f"{tag}: not back to back with the access "
                      f"before, which ended at {acc[n - 1][2]}")
        if kind == "W":
            shadow[addr] = data
        else:
            exp = shadow.get(addr, expect_read.get(addr))
            ck.expect(data == exp, f"{tag}: read {data:08x}, expected "
                      f"{exp if exp is None else f'{exp:08x}'}")
    print(f"APB back to back: {len(acc)} accesses, {len(sizes)} groups")


BUDGET_LENS = (40960, 32768, 28672, 24576, 22528, 20480, 18432, 16384)


def gen_slot_budget(cfg):
    """One slot per frame at falling slot lengths, to find where OVERRUN starts."""
    sc = Script()
    plan = Plan()
    for n in BUDGET_LENS:
        plan.then(1, n, 1)
    starts, t_end = plan.starts()
    t = setup_all(sc, cfg, 100, limits=[15] * N_CHAIN)
    sc.add(t + 10, [w(chain_base(0) + ms.C_CTRL, ctrl(True, 0x1))])
    sc.add(t + 200, frame_ops(0, 1, BUDGET_LENS[0], [0]))
    for k, n in enumerate(BUDGET_LENS[1:]):
        sc.add(starts[FRAME_SLOTS + k][0] + 1000, [w(ms.G_SLOT_LEN, n), w(ms.G_FRAME_COMMIT, 1)])
    polls(sc, starts)
    final_reads(sc, t_end + 200)
    meta = {"plan": plan.frames, "run": t_end + 1200, "fault_kind": None, "fault_chain": None,
            "fault_mask": 0, "settle": SETTLE}
    return sc, starts, meta, []


def generate(test, cfg):
    if test == "iso_base":
        return gen_isolation(cfg, None, None)
    if test.startswith("iso_"):
        _, kind, chain = test.split("_")
        return gen_isolation(cfg, kind, int(chain[1:]))
    if test == "trace_strict":
        return gen_trace(cfg, False)
    if test == "trace_wc":
        return gen_trace(cfg, True)
    if test == "quar_all":
        return gen_quar_all(cfg)
    if test == "reconfig":
        return gen_reconfig(cfg)
    if test == "reconfig_ref":
        return gen_reconfig(cfg, commits=False)
    if test == "swap_boundary":
        return gen_swap_boundary(cfg)
    if test == "reconfig_last":
        return gen_reconfig_last(cfg)
    if test == "reconfig_quar":
        return gen_reconfig_quar(cfg)
    if test == "rollback_check":
        return gen_rollback_check(cfg)
    if test == "power_step":
        return gen_power_step(cfg)
    if test == "slot_budget":
        return gen_slot_budget(cfg)
    if test == "delay_parity":
        return gen_delay_parity(cfg)
    if test == "apb_back_to_back":
        return gen_apb_back_to_back(cfg)
    if test.startswith("delay_"):
        return gen_delay(cfg, test[len("delay_"):])
    if test == "low_signal":
        return gen_low_signal(cfg)
    raise SystemExit(f"unknown test {test}")


def cmd_gen(a):
    global FRAME_SLOTS, N_CHAIN
    FRAME_SLOTS = a.frame_slots
    N_CHAIN = a.chains
    cfg = chain_settings(POWER_PA if a.test == "power_step" else "pa_model.txt")
    sc, starts, meta, plus = generate(a.test, cfg)
    os.makedirs(a.out, exist_ok=True)
    with open(os.path.join(a.out, "apb_script.txt"), "w") as f:
        f.write(sc.text())
    with open(os.path.join(a.out, "bounds.txt"), "w") as f:
        f.write("".join(f"{s[0]}\n" for s in starts))
    lpf = os.path.join(a.out, "orx_lpf.txt")
    sys.path.insert(0, HERE)
    import orx_model
    with open(lpf, "w") as f:
        f.write("".join(f"{v:.12e}\n" for v in orx_model.lowpass()))
    meta.update({"test": a.test, "seed": a.seed, "cfg": cfg, "n_chain": N_CHAIN,
                 "frame_slots": FRAME_SLOTS})
    with open(os.path.join(a.out, "meta.json"), "w") as f:
        json.dump(meta, f, indent=1)
    plus += [f"+CYCLES={meta['run']}", f"+ORX_LPF={lpf}"]
    with open(os.path.join(a.out, "plusargs.txt"), "w") as f:
        f.write(" ".join(plus) + "\n")
    return 0


# ---------------------------------------------------------------------------
# LOGS
# ---------------------------------------------------------------------------


class Run:
    def __init__(self, d):
        self.dir = d
        with open(os.path.join(d, "meta.json")) as f:
            self.meta = json.load(f)
        self.n = self.meta["n_chain"]
        self.writes = []
        self.reads = []
        self.marks = []
        with open(os.path.join(d, "apb.log")) as f:
            for line in f:
                p = line.split()
                if not p or p[0] == "#":
                    continue
                if p[0] == "W":
                    self.writes.append((int(p[2]), int(p[3], 16), int(p[4], 16), int(p[5], 16),
                                        int(p[6])))
                elif p[0] == "R":
                    # the value is that of the first cycle of the access phase
                    self.reads.append((int(p[1]) + 1, int(p[3], 16), int(p[4], 16), int(p[6])))
                else:
                    self.marks.append((p[0], int(p[1]), p[3]))
        self.retunes = []
        self.holds = []
        with open(os.path.join(d, "orx_ctl.log")) as f:
            for line in f:
                p = line.split()
                if p[0] == "RETUNE":
                    self.retunes.append((int(p[1]), int(p[2]), int(p[3], 16), int(p[4]), int(p[5])))
                elif p[0] == "HOLD":
                    self.holds.append((int(p[1]), int(p[2]), int(p[3], 16), int(p[4])))
        self.ready = [[] for _ in range(self.n)]
        with open(os.path.join(d, "ready.log")) as f:
            for line in f:
                t, c, v = map(int, line.split())
                self.ready[c].append((t, v))

    def out_lines(self, c):
        with open(os.path.join(self.dir, f"out{c}.log")) as f:
            return f.read().splitlines()

    def reads_of(self, addr, lo=None, hi=None):
        return [x for x in self.reads if x[1] == addr and (lo is None or x[0] >= lo)
                and (hi is None or x[0] < hi)]

    def ready_at(self, c, t):
        v = 0
        for tt, vv in self.ready[c]:
            if tt > t:
                break
            v = vv
        return v


class Checker:
    def __init__(self):
        self.errors = 0
        self.checks = 0
        self.skipped = 0

    def expect(self, cond, msg):
        self.checks += 1
        if not cond:
            self.errors += 1
            if self.errors <= 60:
                print("MISMATCH " + msg)


# ---------------------------------------------------------------------------
# SLOT TRACE
# ---------------------------------------------------------------------------


def find_origin(run):
    """Slot origin from the boundary-scan reads of SCHED_STATUS."""
    plan = run.meta["plan"]
    best = None
    for origin in (ORIGIN - 1, ORIGIN, ORIGIN + 1):
        bad = 0
        starts = []
        t = origin
        for n, length in plan:
            for i in range(n):
                starts.append((t, i))
                t += length
        for a, addr, v, err in run.reads_of(G_SCHED_STATUS):
            idx = [i for (s, i) in starts if s <= a]
            if idx and (v >> 8 & 0x1F) != idx[-1]:
                bad += 1
        if best is None or bad < best[1]:
            best = (origin, bad)
    return best


def outcome_reader(run, slots_hint):
    def outcome_of(k, slot):
        c = slot["owner"]
        t_end = slot["start"] + slot["len"]
        addr = chain_base(c) + C_LAST_OUTCOME
        # The outcome is read after the slot end. A read before it could still
        # show the slot before, because the specification does not say when
        # LAST_OUTCOME changes within the slot.
        after = run.reads_of(addr, t_end, t_end + 2000)
        for a, _, v, err in after[:1]:
            if err or not v >> 8 & 1:
                continue
            out = v & 0xF
            if out == ms.OUT_IDLE:
                continue
            slot["outcome_sb"] = v >> 4 & 3
            return out
        return None
    return outcome_of


def check_trace(run, ck, origin):
    m = run.meta
    model = ms.SchedModel(m["n_chain"], m["frame_slots"], 1, origin)
    t_end = m["run"] - 1200
    writes = sorted(run.writes)
    slots = model.run(writes, outcome_reader(run, None), t_end,
                      apply_edge=lambda c, t: application_edge(run, c, t))
    tunes = m["cfg"]["tunes"]
    last = slots[-1]
    if last["start"] + last["len"] > t_end:
        ck.expect(last["owner"] is None, f"the run ends inside slot {last['k']}, which chain "
                  f"{last['owner']} owns")

    # retunes per slot
    rt = sorted(run.retunes)
    owned = 0
    for s in slots:
        lo, hi = s["start"], s["start"] + s["len"]
        inside = [x for x in rt if lo <= x[0] < hi]
        if s["owner"] is None:
            ck.expect(not inside, f"slot {s['k']} (frame {s['frame']} index {s['index']}): no "
                      f"owner expected, retune seen {inside[:1]}")
            continue
        owned += 1
        ck.expect(len(inside) == 1, f"slot {s['k']}: {len(inside)} retunes, expected one for "
                  f"chain {s['owner']}")
        if not inside:
            continue
        t, c, tune, settle, rdy = inside[0]
        ck.expect(c == s["owner"], f"slot {s['k']}: retune for chain {c}, model owner "
                  f"{s['owner']}")
        ck.expect(tune == tunes[s["sb"]], f"slot {s['k']}: orx_tune {tune:04x}, expected "
                  f"{tunes[s['sb']]:04x} (chain {s['owner']} {ms.SB_NAMES[s['sb']]})")
        ck.expect(settle == SETTLE, f"slot {s['k']}: orx_settle {settle}")
        ck.expect(rdy == 1, f"slot {s['k']}: owner entered no beat in the retune cycle")
        # first cycle from the second of the slot with a beat and a clk_obs rise
        first = None
        for tt in range(lo + 1, t + 1):
            if (tt - t) % 2 == 0 and run.ready_at(c, tt):
                first = tt
                break
        ck.expect(first == t, f"slot {s['k']}: retune at offset {t - lo}, first qualifying "
                  f"offset {None if first is None else first - lo}")
        if "outcome_sb" in s:
            ck.expect(s["outcome_sb"] == s["sb"], f"slot {s['k']}: LAST_OUTCOME sub-band "
                      f"{s['outcome_sb']}, model {s['sb']}")
        if s["outcome"] is not None:
            got = s["outcome"] == ms.OUT_RECONFIG
            ck.expect(got == s["reconfig"], f"slot {s['k']}: outcome "
                      f"{ms.OUT_NAMES[s['outcome']]}, a reconfiguration of the slot's pair "
                      f"{'was' if s['reconfig'] else 'was not'} applied in it")
    extra = [x for x in rt if x[0] < slots[0]["start"]]
    ck.expect(not extra, f"retunes outside every slot: {extra[:2]}")

    # parity of the owner's beat at each retune, for review case R2-4
    parity = [0, 0]
    for t, c, *_ in rt:
        parity[beats_before(run, c, t) % 2] += 1
    run.retune_parity = parity
    print(f"RETUNE beat parity even {parity[0]} odd {parity[1]}")

    # held control outputs change only at a slot start
    starts = set(s["start"] for s in slots) | {slots[-1]["start"] + slots[-1]["len"]}
    for t, c, tune, settle in run.holds:
        if t < slots[0]["start"] + 2:
            continue
        ck.expect(t in starts or t - 1 in starts, f"ORx control changed at {t}, not at a slot start")

    # status reads
    for a, addr, v, err in run.reads:
        if err:
            ck.expect(False, f"read of {addr:04x} at {a} answered pslverr")
            continue
        s = slot_at(slots, a)
        if s is None:
            continue
        near = a - s["start"] <= 2 or s["start"] + s["len"] - a <= 2
        if addr == G_SCHED_STATUS:
            ck.expect((v >> 8 & 0x1F) == s["index"], f"SCHED_STATUS at {a}: slot index "
                      f"{v >> 8 & 0x1F}, model {s['index']} (slot {s['k']})")
            if not near:
                valid = v >> 19 & 1
                ck.expect(valid == (s["owner"] is not None), f"SCHED_STATUS at {a}: owner valid "
                          f"{valid}, model owner {s['owner']}")
                if valid and s["owner"] is not None:
                    ck.expect((v >> 16 & 7) == s["owner"], f"SCHED_STATUS at {a}: owner "
                              f"{v >> 16 & 7}, model {s['owner']}")
                pend = pending_at(run, slots, a)
                if pend is not None:
                    ck.expect((v & 1) == pend, f"SCHED_STATUS at {a}: commit pending {v & 1}, "
                              f"model {pend}")
        elif addr == G_QUAR_STATUS and 20 <= a - s["start"] <= 400:
            exp = quarantine_at(run, s, a)
            ck.expect((v & 0xFF) == exp, f"QUAR_STATUS at {a}: {v & 0xFF:02x}, model {exp:02x}")
        elif (addr & 0xFFF) == C_FAIL_CNT and addr >> 12 and 20 <= a - s["start"] <= 400:
            c = (addr >> 12) - 1
            prev = slots[s["k"] - 1] if s["k"] > 0 else None
            if prev is not None and (prev["owner"] != c or prev["outcome"] is not None):
                exp = prev["fail_cnt_after"][c]
                if not released_between(run, c, prev["start"], a):
                    ck.expect((v & 0xF) == exp, f"FAIL_CNT of chain {c} at {a}: {v & 0xF}, model "
                              f"{exp}")
        elif (addr & 0xFFF) == C_LAST_OUTCOME and addr >> 12 and 20 <= a - s["start"] <= 400:
            c = (addr >> 12) - 1
            prev = slots[s["k"] - 1] if s["k"] > 0 else None
            if prev is not None and prev["owner"] is None and prev.get("idle_chain") == c:
                ck.expect(v >> 8 & 1 and (v & 0xF) == ms.OUT_IDLE,
                          f"LAST_OUTCOME of chain {c} at {a}: {v:03x}, IDLE expected after idle "
                          f"slot {prev['k']}")

    # slot counts per frame in strict mode
    counts = ms.slot_counts(slots, m["n_chain"])
    seen = {}
    for s in slots:
        row = seen.setdefault(s["frame"], [0] * m["n_chain"])
        for x in rt:
            if s["start"] <= x[0] < s["start"] + s["len"]:
                row[x[1]] += 1
    for f in sorted(counts):
        print(f"FRAME {f} owned slots per chain {seen.get(f)} model {counts[f]}")
        ck.expect(seen.get(f) == counts[f], f"frame {f}: owned slots {seen.get(f)}, model "
                  f"{counts[f]}")

    # strict mode: a chain ready at each of its entries gets exactly its weight
    for f in sorted(counts):
        fs = [x for x in slots if x["frame"] == f]
        if not fs or fs[0]["mode"] != ms.MODE_STRICT:
            continue
        weight = [0] * m["n_chain"]
        ready = [True] * m["n_chain"]
        for x in fs:
            if x["entry"] is not None:
                weight[x["entry"]] += 1
                ready[x["entry"]] &= x["owner"] == x["entry"]
        for c in range(m["n_chain"]):
            if weight[c] and ready[c]:
                ck.expect(seen[f][c] == weight[c], f"strict frame {f}: chain {c} owned "
                          f"{seen[f][c]} slots, weight {weight[c]}")
    unknown = [n for n in model.notes]
    for n in unknown[:10]:
        print("NOTE " + n)
    print(f"SLOTS {len(slots)} owned {owned} idle {len(slots) - owned} retunes {len(rt)} "
          f"origin {origin}")
    return slots, model


def beats_before(run, c, t):
    """Beats that chain c entered before cycle t, from the ready log."""
    n, cur, last = 0, 0, 0
    for tt, v in run.ready[c]:
        if tt >= t:
            break
        if cur:
            n += tt - last
        cur, last = v, tt
    if cur:
        n += t - last
    return n


def slot_at(slots, t):
    for s in slots:
        if s["start"] <= t < s["start"] + s["len"]:
            return s
    return None


def pending_at(run, slots, a):
    commits = [x[0] for x in run.writes if x[1] == ms.G_FRAME_COMMIT and not x[4]]
    # a frame commit is pending from the cycle after its write to the last cycle
    # of that frame; reads within 2 cycles of either end are not checked
    for t in commits:
        s = slot_at(slots, t)
        if s is None:
            continue
        end = s["start"] + s["len"] * (s["frame_len"] - s["index"])
        if abs(a - t) <= 2 or abs(a - end) <= 2:
            return None
        if t < a < end:
            return 1
    return 0


def released_between(run, c, lo, hi):
    return any(x[1] == chain_base(c) + ms.C_QUAR_RELEASE and lo <= x[0] <= hi for x in run.writes)


def quarantine_at(run, s, a):
    q = list(s["quarantined"])
    for x in run.writes:
        if s["start"] - 2 <= x[0] < a and (x[1] & 0xFFF) == ms.C_QUAR_RELEASE and not x[4]:
            q[(x[1] >> 12) - 1] = False
    return sum(1 << c for c, v in enumerate(q) if v)


# ---------------------------------------------------------------------------
# TEST EXPECTATIONS
# ---------------------------------------------------------------------------


def owned_outcomes(slots, c):
    return [(s["k"], s["outcome"]) for s in slots if s["owner"] == c]


def final_value(run, addr):
    v = run.reads_of(addr)
    return None if not v else v[-1][2]


def check_fault(run, ck, slots):
    m = run.meta
    kind, fc = m["fault_kind"], m["fault_chain"]
    names = ms.OUT_NAMES
    for c in range(m["n_chain"]):
        outs = owned_outcomes(slots, c)
        print(f"CHAIN {c} outcomes " + " ".join(
            f"{k}:{names[o] if o is not None else '?'}" for k, o in outs))
    if m["test"].startswith("iso_") and kind is not None and fc is not None:
        want = names.index(FAULT_OUTCOME[kind])
        outs = owned_outcomes(slots, fc)
        ck.expect(bool(outs), f"faulted chain {fc} owned no slot")
        for k, o in outs:
            ck.expect(o == want, f"faulted chain {fc} slot {k}: {names[o] if o is not None else '?'}"
                      f", expected {FAULT_OUTCOME[kind]}")
        ucnt = [final_value(run, chain_base(fc) + C_UPDATE_CNT + 4 * s) for s in range(4)]
        ck.expect(all(u == 0 for u in ucnt), f"faulted chain {fc} UPDATE_CNT {ucnt}")
        q = final_value(run, G_QUAR_STATUS)
        counted = want in ms.COUNTED
        ck.expect(q is not None and bool(q >> fc & 1) == counted,
                  f"faulted chain {fc} quarantine {q}, expected {counted}")


def check_quar_all(run, ck, slots):
    frame = lambda f: [x for x in slots if x["frame"] == f]
    for s in frame(3):
        inside = [x for x in run.retunes if s["start"] <= x[0] < s["start"] + s["len"]]
        ck.expect(not inside, f"frame 3 slot {s['index']}: retune while every chain is quarantined")
    t3 = frame(3)[0]["start"]
    q = run.reads_of(G_QUAR_STATUS, t3, t3 + 1000)
    everyone = (1 << run.n) - 1
    ck.expect(q and q[0][2] & 0xFF == everyone, f"QUAR_STATUS at the start of frame 3: "
              f"{q[0][2] if q else None}")
    irq = run.reads_of(G_IRQ_SUMMARY, t3, t3 + 1000)
    ck.expect(irq and irq[0][2] & 0xFF == everyone, f"IRQ_SUMMARY at the start of frame 3: "
              f"{irq[0][2] if irq else None}")
    idx = [x[2] >> 8 & 0x1F for x in run.reads_of(G_SCHED_STATUS, t3 + 20,
                                                    frame(3)[-1]["start"] + TRACE_SLOT_LEN - 20)]
    ck.expect(sorted(set(idx)) == list(range(4)), f"slot index during the idle frame: "
              f"{sorted(set(idx))}")
    owners = [[x["owner"] for x in frame(f)] for f in (3, 4, 5)]
    print(f"owners of frames 3, 4 and 5: {owners}")
    ck.expect(owners[0] == [None] * 4, f"frame 3 owners {owners[0]}")
    second = run.meta["second_table"]
    ck.expect(owners[1] == second, f"frame 4 owners after the releases {owners[1]}, "
              f"table {second}")
    ck.expect(owners[2] == [0, 1, 2, 3], f"frame 5 owners after the releases {owners[2]}")


def check_reconfig(run, ck, slots):
    m = run.meta
    b = chain_base(0)
    for e in m["reconfig"]:
        s = slot_at(slots, e["slot_start"])
        if e["own"]:
            ck.expect(s["owner"] == 0 and s["outcome"] == 4,
                      f"reconfiguration at offset {e['offset']} of chain 0's slot {s['k']}: outcome "
                      f"{s['outcome']}, expected RECONFIG")
        else:
            ck.expect(s["outcome"] != 4, f"reconfiguration of chain 0 in chain {s['owner']}'s slot "
                      f"{s['k']} ended it with RECONFIG")
        lo = e["slot_start"] + ISO_SLOT_LEN + 190
        hi = lo + 1000
        st = run.reads_of(b + C_STATUS, lo, hi)
        if st:
            ck.expect((st[0][2] >> 12 & 3) == 0, f"after reconfiguration {e}: PROVISIONAL "
                      f"{st[0][2] >> 12 & 0xF:x}")
        for sb in range(2):
            d = run.reads_of(b + C_DELAY + 4 * sb, lo, hi)
            rp = run.reads_of(b + C_RES_POWER + 8 * sb, lo, hi)
            ck.expect(d and not d[0][2] >> 15 & 1, f"after reconfiguration {e}: DELAY[{sb}] "
                      f"{d[0][2] if d else None:}")
            ck.expect(rp and rp[0][2] == 0, f"after reconfiguration {e}: RES_POWER[{sb}] "
                      f"{rp[0][2] if rp else None}")
        # the slot after a reconfiguration slot of its own pair cannot have
        # written anything before this read, because the read falls in the
        # next slot's settle phase
        words = [x for x in run.reads if lo <= x[0] < hi and (x[1] - b - C_COEF) in range(0, 256)]
        nz = [f"{x[1]:04x}={x[2]:08x}" for x in words if x[2] != 0]
        ck.expect(len(words) == 52 and not nz, f"after reconfiguration {e}: banks not clear "
                  f"({len(words)} words read, non-zero {nz[:4]})")


def application_edge(run, c, t_done):
    """Edge at which a commit or flip of chain c completing at t_done is
    applied: the first even beat entered after t_done."""
    for t in range(t_done + 1, t_done + 5000):
        if run.ready_at(c, t) and beats_before(run, c, t) % 2 == 0:
            return t
    return None


def commit_write_before(run, c, aim):
    """Completion edge of the COMMIT of chain c aimed at the edge aim."""
    done = [x for x in run.writes if x[1] == chain_base(c) + ms.C_COMMIT and not x[4]
            and aim - 20 <= x[0] < aim]
    return done[-1][0] if done else None


def pair_state(run, b, lo, hi):
    """Registers read by pair_state_reads in [lo, hi), by offset."""
    return {x[1] - b: x[2] for x in run.reads if lo <= x[0] < hi and b <= x[1] < b + 0x1000}


def check_cleared(ck, what, st):
    """L3 state after a reconfiguration of the third-order pair."""
    ck.expect(C_STATUS in st and (st[C_STATUS] >> 12 & 1) == 0 and (st[C_STATUS] >> 4 & 1) == 0,
              f"{what}: STATUS {st.get(C_STATUS, 0):04x}, L3 still provisional or flip pending")
    ck.expect(C_DELAY in st and not st[C_DELAY] >> 15 & 1, f"{what}: DELAY of L3 still valid "
              f"({st.get(C_DELAY)})")
    ck.expect(st.get(C_RES_POWER) == 0 and st.get(C_RES_POWER + 4) == 0,
              f"{what}: RES_POWER of L3 not cleared")
    words = [st.get(C_COEF + 64 * k + 4 * i) for k in range(2) for i in range(13)]
    ck.expect(all(v == 0 for v in words), f"{what}: L3 banks not clear "
              f"({sum(1 for v in words if v)} nonzero or unread words)")


def check_reconfig_last(run, ck, slots):
    b = chain_base(0)
    reconfig = ms.OUT_NAMES.index("RECONFIG")
    for e in run.meta["reconfig"]:
        s = slot_at(slots, e["slot_start"])
        last = s["start"] + s["len"] - 1
        done = commit_write_before(run, 0, e["aim"])
        ta = None if done is None else application_edge(run, 0, done)
        tag = f"reconfiguration {e['where']} (slot {s['k']}, applied at {ta} with the last " \
              f"cycle at {last})"
        ck.expect(ta == e["aim"], f"{tag}: aimed at {e['aim']}, the case is not reached")
        if ta is None:
            continue
        pre = pair_state(run, b, s["start"] + 190, s["start"] + 300)
        post = pair_state(run, b, last + 590, last + 1000)
        sel = lambda st: st.get(C_STATUS, 0) >> 8 & 1
        print(f"R4-10 {e['where']}: slot {s['k']} outcome "
              f"{ms.OUT_NAMES[s['outcome']] if s['outcome'] is not None else None}, BANK_SEL of "
              f"L3 {sel(pre)} before and {sel(post)} after, UPDATE_CNT "
              f"{pre.get(C_UPDATE_CNT)} -> {post.get(C_UPDATE_CNT)}")
        ck.expect(C_STATUS in pre and C_STATUS in post, f"{tag}: status reads missing")
        if ta <= last:
            ck.expect(s["outcome"] == reconfig, f"{tag}: outcome {s['outcome']}, expected "
                      f"RECONFIG")
            ck.expect(post.get(C_UPDATE_CNT) == pre.get(C_UPDATE_CNT), f"{tag}: UPDATE_CNT "
                      f"{pre.get(C_UPDATE_CNT)} -> {post.get(C_UPDATE_CNT)}, an update was counted")
            ck.expect(post.get(C_FAIL_CNT) == pre.get(C_FAIL_CNT), f"{tag}: FAIL_CNT changed")
        else:
            # the slot ends on its own, and its swap meets the reconfiguration
            # at the same boundary, which cancels it
            ck.expect(s["outcome"] != reconfig, f"{tag}: RECONFIG after the slot's last cycle")
        ck.expect(sel(post) == sel(pre), f"{tag}: BANK_SEL of L3 flipped from {sel(pre)} to "
                  f"{sel(post)}, no swap expected")
        check_cleared(ck, tag, post)


def check_reconfig_quar(run, ck, slots):
    b = chain_base(0)
    clip = ms.OUT_NAMES.index("ORX_CLIP")
    own = [x for x in slots if x["owner"] == 0]
    print("OUTCOMES " + " ".join(f"{x['k']}:{ms.SB_NAMES[x['sb']]}={x['outcome']}" for x in own))
    for q in run.meta["quar"]:
        s = slot_at(slots, q["slot_start"])
        last = s["start"] + s["len"] - 1
        prev = [x for x in own if x["k"] < s["k"]]
        tag = f"quarantine in slot {s['k']} {'with' if q['reconfig'] else 'without'} the " \
              f"reconfiguration"
        ck.expect(bool(prev) and prev[-1]["sb"] == 0 and prev[-1]["outcome"] == ms.OUT_UPDATE,
                  f"{tag}: the L3 slot before did not end with UPDATE, the case needs a "
                  f"provisional L3")
        ck.expect(s["sb"] == 2 and s["outcome"] == clip, f"{tag}: {ms.SB_NAMES[s['sb']]} slot "
                  f"ended {s['outcome']}, expected ORX_CLIP in L5")
        pre = run.reads_of(b + C_STATUS, s["start"] + 190, s["start"] + 300)
        flips = run.reads_of(b + C_STATUS, last + 1, last + 30)
        post = pair_state(run, b, last + 590, last + 1000)
        ck.expect(bool(pre) and len(flips) == 4 and C_STATUS in post, f"{tag}: status reads "
                  f"missing")
        if not pre or not flips or C_STATUS not in post:
            continue
        sel0, sel1 = pre[0][2] >> 8 & 1, post[C_STATUS] >> 8 & 1
        pend = [x[2] >> 4 & 1 for x in flips]
        print(f"R4-3 {tag}: BANK_SEL of L3 {sel0} -> {sel1}, FLIP_PEND of L3 after the last "
              f"cycle {pend}, STATUS {post[C_STATUS]:04x}")
        ck.expect(post[C_STATUS] >> 2 & 1 == 1, f"{tag}: chain not quarantined")
        if q["reconfig"]:
            done = commit_write_before(run, 0, q["aim"])
            ta = None if done is None else application_edge(run, 0, done)
            ck.expect(ta == q["aim"], f"{tag}: applied at {ta}, aimed at {q['aim']}, the case is "
                      f"not reached")
            # the flags were cleared at b0, so the quarantine has nothing of L3
            # to roll back
            ck.expect(sel1 == sel0 and not any(pend), f"{tag}: L3 flipped back "
                      f"(BANK_SEL {sel0} -> {sel1}, FLIP_PEND {pend}) after its provisional "
                      f"flag was cleared")
            check_cleared(ck, tag, post)
        else:
            ck.expect(sel1 != sel0 and any(pend), f"{tag}: L3 not flipped back (BANK_SEL {sel0} "
                      f"-> {sel1}, FLIP_PEND {pend})")


def check_swap(run, ck, slots):
    m = run.meta
    b = chain_base(0)
    t0 = m["swap_slot"]
    ws = [x for x in run.writes if t0 - 10 <= x[0] < t0 and x[1] in (b + C_SWAP, b + ms.C_CTRL)]
    ck.expect(len(ws) == 2 and not any(x[4] for x in ws), f"swap and ADAPT_EN before the slot: {ws}")
    st = run.reads_of(b + C_STATUS, t0 - 20, t0 + 200)
    if st:
        print(f"STATUS after the swap {st[0][2]:08x} at {st[0][0]}")
    s = slot_at(slots, t0)
    ck.expect(s["owner"] == 0, f"chain 0 does not own the slot after ADAPT_EN (owner {s['owner']})")
    ck.expect(bool(st) and st[0][2] >> 8 & 1 == 1, "software swap of L3 not applied at the slot "
              "start")
    ck.expect(s["outcome"] == 0, f"slot after the swap ended {s['outcome']}, expected UPDATE")
    bound = m["le2_bound"]
    le2 = [x for x in run.writes if bound - 4 <= x[0] <= bound + 100 and (x[1] - b - C_COEF) < 128
           and x[1] >= b + C_COEF]
    prev = slot_at(slots, bound - 10)
    print(f"LE-2 slot {prev['k']} outcome {prev['outcome']}; writes " +
          " ".join(f"{x[0] - bound}:{x[4]}" for x in le2))
    ck.expect(prev["outcome"] == 0, f"LE-2: slot before the boundary ended {prev['outcome']}, the "
              f"test needs UPDATE")
    # FLIP_PEND holds from bound through the beat b0 + 15; with the output
    # held the first beat after the boundary enters only after the stall
    acc = [x for x in le2 if not x[4]]
    first_ok = acc[0][0] if acc else None
    flip = flip_pend_end(run, 0, bound - 1)
    pre = run.reads_of(b + C_STATUS, bound - 20, bound)
    print(f"LE-2 first accepted write at {None if first_ok is None else first_ok - bound}, "
          f"flip applied at {None if flip is None else flip[0] - bound}, FLIP_PEND falls after "
          f"{None if flip is None else flip[1] - bound}")
    ck.expect(flip is not None and bool(pre), "LE-2: no flip found in the ready log or no status "
              "read before the boundary")
    if flip is None or not pre:
        return
    sel = pre[0][2] >> 8 & 1
    tested = 0
    for x in le2:
        bank = (x[1] - b - C_COEF) // 64
        if abs(x[0] - flip[0]) <= 1 or x[0] > flip[1]:
            continue
        active = sel if x[0] < flip[0] else 1 - sel
        if bank != active:
            tested += 1
            ck.expect(x[4] == 1, f"LE-2: write to the inactive bank {bank} at "
                      f"boundary{x[0] - bound:+d} accepted with a hardware flip pending")
    print(f"LE-2 writes to the inactive bank while the flip was pending: {tested}")
    ck.expect(tested >= 5, f"LE-2: only {tested} writes met the pending flip")
    # after the flip, with adaptation off, the inactive bank takes a write and
    # the active one refuses it
    st = run.reads_of(b + C_STATUS, bound + 300, bound + 600)
    late = [x for x in run.writes if bound + 300 <= x[0] < bound + 600 and x[1] in
            (b + C_COEF, b + C_COEF + 64)]
    if st and len(late) == 2:
        active = st[0][2] >> 8 & 1
        for x in late:
            bank = (x[1] - b - C_COEF) // 64
            ck.expect(x[4] == (1 if bank == active else 0), f"after the flip: write to bank "
                      f"{bank} with bank {active} active answered pslverr {x[4]}")
    else:
        ck.expect(False, "after the flip: status read or writes missing")


def flip_pend_end(run, c, t):
    """Cycle of beat b0, the first even beat entered after cycle t, and the
    last cycle of FLIP_PEND, in which beat b0 + 15 enters."""
    beat = 0
    ev = run.ready[c]
    entered = []
    j = 0
    cur = 0
    for tt in range(0, t + 4000):
        while j < len(ev) and ev[j][0] <= tt:
            cur = ev[j][1]
            j += 1
        if cur:
            entered.append((tt, beat))
            beat += 1
    after = [(tt, bb) for tt, bb in entered if tt > t]
    b0 = next(((tt, bb) for tt, bb in after if bb % 2 == 0), None)
    if b0 is None:
        return None
    target = b0[1] + 15
    end = next((tt for tt, bb in after if bb == target), None)
    return None if end is None else (b0[0], end)


def check_rollback(run, ck, slots):
    m = run.meta
    s = slot_at(slots, m["check_slot"])
    prev = [x for x in slots if x["owner"] == 0 and x["k"] < s["k"]]
    ck.expect(prev and prev[-1]["outcome"] == 0, f"LE-3: the slot before the check slot ended "
              f"{prev[-1]['outcome'] if prev else None}, the test needs UPDATE")
    ck.expect(s["outcome"] == 13, f"LE-3: check slot with an ORx clip ended {s['outcome']}, expected "
              f"ROLLBACK")
    b = chain_base(0)
    st = run.reads_of(b + C_STATUS)
    if st:
        print("STATUS " + " ".join(f"{x[0]}:{x[2]:04x}" for x in st[-3:]))


def wide_value(run, addr, lo, hi):
    """48-bit register read as a low and a high word in [lo, hi), or None."""
    low = run.reads_of(addr, lo, hi)
    high = run.reads_of(addr + 4, lo, hi)
    if not low or not high or low[0][3] or high[0][3]:
        return None
    return low[0][2] | (high[0][2] & 0xFFFF) << 32


def residual_trace(run, slots, c, sb):
    """(slot, res, energy) of every slot of chain c on sub-band sb, read
    after the slot's end and before the next one's correlation."""
    b = chain_base(c)
    rows = []
    for s in slots:
        if s["owner"] != c or s["sb"] != sb:
            continue
        end = s["start"] + s["len"]
        rows.append((s, wide_value(run, b + C_RES_POWER + 8 * sb, end, end + 2000),
                     wide_value(run, b + C_REF_ENERGY + 8 * sb, end, end + 2000)))
    return rows


def check_residual_rule(ck, rows, margin):
    """Every check slot's decision against the rule on the measured values.
    Returns (checked, rollbacks whose residual is not visible)."""
    checked = 0
    hidden = 0
    for (prev, r0, e0), (s, r1, e1) in zip(rows, rows[1:]):
        if prev["outcome"] != ms.OUT_UPDATE or s["outcome"] not in (ms.OUT_UPDATE, 13):
            continue
        if None in (r0, e0, r1, e1):
            ck.expect(False, f"slot {s['k']}: residual or energy not read")
            continue
        grown = r1 * e0 * 65536 > (65536 + margin) * r0 * e1
        if s["outcome"] == 13 and (r1, e1) == (r0, e0):
            hidden += 1
            continue
        checked += 1
        ck.expect(grown == (s["outcome"] == 13), f"slot {s['k']}: {ms.OUT_NAMES[s['outcome']]} "
                  f"with res {r1} E {e1} against res {r0} E {e0}, the rule gives "
                  f"{'ROLLBACK' if grown else 'UPDATE'}")
    return checked, hidden


def db(v):
    return 10 * np.log10(v) if v else float("-inf")


def check_power_step(run, ck, slots):
    m = run.meta
    rows = residual_trace(run, slots, 0, 0)
    for s, res, e in rows:
        norm = f"{db(res) - db(e):7.2f}" if res and e else "      ?"
        name = ms.OUT_NAMES[s["outcome"]] if s["outcome"] is not None else "?"
        print(f"OP-5 slot {s['k']:2d} {name:9s} res/E {norm} dB E {db(e) if e else float('nan'):6.2f} dB"
              f"{'  after the step' if s['start'] > m['step'] else ''}")
    before = [x for x in rows if x[0]["start"] < m["step"]]
    after = [x for x in rows if x[0]["start"] > m["step"]]
    ups = sum(1 for x in before if x[0]["outcome"] == ms.OUT_UPDATE)
    settled = [x[0]["outcome"] for x in before[-4:]]
    print(f"OP-5 updates before the step {ups}; outcomes after " +
          " ".join(str(x[0]["outcome"]) for x in after))

    # the case: a converged chain whose last update is checked after the step
    ck.expect(ups >= POWER_MIN_UPDATES and 13 not in settled, f"OP-5 precondition: {ups} "
              f"updates and outcomes {settled} in the last four slots before the step, the "
              f"chain is not converged")
    ck.expect(bool(before) and bool(after) and before[-1][0]["outcome"] == ms.OUT_UPDATE,
              "OP-5 precondition: the slot before the step did not end with UPDATE, so the "
              "first slot after it checks nothing")
    if before and after and None not in (before[-1][1], after[0][1], before[-1][2], after[0][2]):
        raw = after[0][1] / max(before[-1][1], 1)
        energy = after[0][2] / max(before[-1][2], 1)
        print(f"OP-5 check slot: raw residual ratio {db(raw):+.2f} dB, energy ratio "
              f"{db(energy):+.2f} dB, normalized {db(raw) - db(energy):+.2f} dB")
        # a raw comparison must roll this update back, or the case tests nothing
        ck.expect(raw * 65536 > 65536 + RB_MARGIN, f"OP-5 precondition: the raw residual grew "
                  f"by only {db(raw):+.2f} dB, so a raw comparison would not roll back either")
    else:
        ck.expect(False, "OP-5: residual of the check slot not read")

    ck.expect(not any(x[0]["outcome"] == 13 for x in after), "OP-5: rollback after a 2 dB step")
    checked, hidden = check_residual_rule(ck, rows, RB_MARGIN)
    print(f"OP-5 rollback decisions checked against the measured residuals: {checked}, "
          f"rollbacks with the residual not visible: {hidden}")


def delay_value(word):
    """DELAY register word as (valid, delay in eighths)."""
    di = word & 0xFFF
    di -= (di & 0x800) << 1
    return word >> 15 & 1, 8 * di + (word >> 12 & 7)


def grid_phase(parity):
    """h of a slot from the parity of its retune beat, None when unknown."""
    return None if parity is None else 1 - parity


def check_delay(run, ck, slots):
    m = run.meta
    case = m["delay_case"]
    own = [x for x in slots if x["owner"] == 0]
    b = chain_base(0)
    delays = [(x[0], x[2]) for x in run.reads_of(b + C_DELAY)]
    print("OUTCOMES " + " ".join(f"{x['k']}:{x['outcome']}" for x in own))
    print("DELAY reads " + " ".join(f"{t}:{v:04x}" for t, v in delays))
    parity = [retune_parity(run, x) for x in own]
    print(f"retune beat parity of the slots {parity}")
    fail = ms.OUT_NAMES.index("ALIGN_FAIL")

    # the model decides what the specification's table gives for the case
    rows = align_model_outcome(case)
    d0 = 8 * (NOM_DELAY + DELAY_BASE)
    if case == "outside":
        ck.expect(all(row["out"] == "ALIGN_FAIL" for row in rows.values()),
                  f"model: the {case} case does not give ALIGN_FAIL at both grid phases, the case "
                  f"is not what it claims")
        ck.expect(bool(own) and all(x["outcome"] == fail for x in own), f"loop delay "
                  f"{DELAY_SHIFT_OUTSIDE} outside the window: outcomes "
                  f"{[x['outcome'] for x in own]}, expected ALIGN_FAIL in every slot")
        ck.expect(bool(delays) and all(not v >> 15 & 1 for _, v in delays),
                  "a delay was stored although the loop delay is outside the window")
        ucnt = final_value(run, b + C_UPDATE_CNT)
        ck.expect(ucnt == 0, f"UPDATE_CNT of L3 {ucnt} with the loop delay outside the window")
        return

    # R4-9: at the grid phase of the reference slot the peak must sit on the
    # edge with the quality passing, so that only the stored delay keeps the
    # slot from ALIGN_FAIL
    edge = 32 if case == "edge_plus" else -32
    first = own[0] if own else None
    h_ref = grid_phase(parity[0]) if own else None
    ck.expect(first is not None and first["outcome"] == 0, f"reference slot ended "
              f"{first['outcome'] if first else None}, the case needs UPDATE")
    ck.expect(h_ref == 1, f"reference slot at grid phase h {h_ref}, the case is fitted to h 1")
    if h_ref not in rows:
        return
    row = rows[h_ref]
    ck.expect(row["res"]["lag"] == edge and row["res"]["quality"],
              f"model: the {case} case does not put a passing peak on lag {edge} at h {h_ref}, "
              f"the case is not what it claims")
    ck.expect(row["zero"] == "ALIGN_FAIL", f"model: the table does not give ALIGN_FAIL with a "
              f"zero bank at h {h_ref}")
    ck.expect(all(r["out"] == "UPDATE" for r in rows.values()),
              "model: the table does not give the stored delay with a nonzero bank")
    fits = [e for e in row["reference"] if e is not None and abs(e) <= DELAY_TOLERANCE]
    ck.expect(len(fits) == len(row["reference"]), f"model: the reference slot measures "
              f"{row['reference']} eighths past D0, not within {DELAY_TOLERANCE}/8, the case is "
              f"not what it claims")

    # the measured delay within the tolerance of D0, and within 1/8 of the
    # model, which does not run the bench's own noise or carrier segment
    before = [v for t, v in delays if t < m["shift_at"]]
    valid, eighths = delay_value(before[-1]) if before else (0, None)
    got = f"{eighths / 8} valid {valid}" if before else "not read"
    print(f"reference slot: DELAY {got}, D0 {d0 / 8}, model {[(d0 + e) / 8 for e in fits]}")
    ck.expect(bool(valid) and abs(eighths - d0) <= DELAY_TOLERANCE,
              f"precondition: measured delay {got}, the case needs {d0 / 8} within "
              f"{DELAY_TOLERANCE}/8")
    ck.expect(bool(valid) and bool(fits) and min(abs(eighths - d0 - e) for e in fits) <= 1,
              f"measured delay {got}, the model gives "
              f"{[(d0 + e) / 8 for e in fits]} within 1/8")

    # After the shift a nonzero bank uses the stored delay and never fails the
    # alignment. A rollback to the zero bank of the reference slot makes the
    # next slot a measurement, whose peak on the edge gives ALIGN_FAIL.
    after = [x for x in own if x["start"] > m["shift_at"]]
    ck.expect(bool(after), "no slot after the delay shift")
    trace = residual_trace(run, slots, 0, 0)
    measured = {s["k"]: (res, e) for s, res, e in trace}
    zero, zero_before = False, True
    for x in after:
        o = x["outcome"]
        name = ms.OUT_NAMES[o] if o is not None else None
        h = grid_phase(retune_parity(run, x))
        if zero:
            covered = h in rows and rows[h]["zero"] == "ALIGN_FAIL"
            ck.expect(covered, f"slot {x['k']} with a zero bank at h {h}, where the model does "
                      f"not give ALIGN_FAIL, which the case does not cover")
            ck.expect(o == fail, f"slot {x['k']} with a zero bank: {name}, expected ALIGN_FAIL")
        else:
            ck.expect(o is not None and o != fail, f"slot {x['k']} with a stored delay and a "
                      f"nonzero bank: {name}, the stored delay must be used (R4-9)")
            # a rollback here must come from a measured residual that grew
            if o == 13:
                prev = [s for s, _, _ in trace if s["k"] < x["k"]]
                r0, e0 = measured[prev[-1]["k"]] if prev else (None, None)
                r1, e1 = measured[x["k"]]
                grown = None not in (r0, e0, r1, e1) and (r1, e1) != (r0, e0) and \
                    r1 * e0 * 65536 > (65536 + DELAY_RB_MARGIN) * r0 * e1
                ck.expect(grown, f"slot {x['k']}: ROLLBACK without a measured residual that "
                          f"grew (res {r1} E {e1} after res {r0} E {e0}), so the alignment "
                          f"failed before the check (R4-9)")
        if o == ms.OUT_UPDATE:
            zero, zero_before = False, zero
        elif o == 13:
            zero = zero_before
    later = [v for t, v in delays if t > m["shift_at"]]
    ck.expect(bool(before) and bool(later) and all(v == before[-1] for v in later),
              "stored delay changed after the edge case")
    if m.get("holds"):
        ck.expect(None not in parity and any(p != parity[0] for p in parity[1:]),
                  f"retune parities {parity}: no later "
                  f"slot changes parity against the reference slot, the case is not what it "
                  f"claims")
    checked, hidden = check_residual_rule(ck, trace, DELAY_RB_MARGIN)
    print(f"rollback decisions checked against the measured residuals: {checked}, not visible "
          f"{hidden}")


def retune_parity(run, s):
    """Parity of the owner's beat at the retune of slot s, or None."""
    rt = [x for x in run.retunes if s["start"] <= x[0] < s["start"] + s["len"]]
    return beats_before(run, s["owner"], rt[0][0]) % 2 if rt else None


def check_delay_parity(run, ck, slots):
    import fuj_model_align as fa
    b = chain_base(0)
    norm = ms.OUT_NAMES.index("NORM_FAIL")
    rows = []
    for s in slots:
        if s["owner"] != 0:
            continue
        end = s["start"] + s["len"]
        d = run.reads_of(b + C_DELAY, end, end + 2000)
        valid, eighths = delay_value(d[0][2]) if d else (0, None)
        rows.append((s, retune_parity(run, s), valid, eighths))
        name = ms.OUT_NAMES[s["outcome"]] if s["outcome"] is not None else "?"
        print(f"PARITY slot {s['k']}: {name}, retune beat parity {rows[-1][1]}, DELAY "
              f"{'%.3f' % (eighths / 8) if valid else 'invalid'}")
    ck.expect(len(rows) == PARITY_SLOTS, f"{len(rows)} slots of chain 0, expected {PARITY_SLOTS}")
    for s, p, valid, eighths in rows:
        ck.expect(s["outcome"] == norm, f"slot {s['k']}: {s['outcome']}, expected NORM_FAIL with a "
                  f"norm bound of 1")
        ck.expect(bool(valid) and p is not None, f"slot {s['k']}: no delay stored or no retune")
    by = {0: [], 1: []}
    for s, p, valid, eighths in rows:
        if valid and p is not None:
            by[p].append(eighths)
    ck.expect(all(by.values()), f"retune parities {[len(v) for v in by.values()]}: one parity "
              f"never occurred, the case is not what it claims")
    if not all(by.values()):
        return
    for p, v in by.items():
        ck.expect(max(v) - min(v) <= 1, f"parity {p}: measured delays {v} eighths spread by more "
                  f"than 1")
    # h is 1 at even retune beats, which see the loop 4 eighths shorter
    diff = float(np.mean(by[0]) - np.mean(by[1]))
    want = 4 * (fa.grid_phase(1) - fa.grid_phase(0))
    print(f"PARITY mean delay at even retune beats {np.mean(by[0]) / 8:.3f}, at odd "
          f"{np.mean(by[1]) / 8:.3f}, difference {diff:+.2f} eighths")
    ck.expect(abs(diff - want) <= 1, f"delays at even retune beats minus those at odd ones: "
              f"{diff:+.2f} eighths, the specification gives {want:+d}")

    # each delay within 1/8 of the model's on one of its carrier segments
    loop = align_model_loop()
    d0 = 8 * NOM_DELAY
    for p, v in by.items():
        h = grid_phase(p)
        model = [d0 + e for e in align_model_reference(loop, h, ALIGN_Q) if e is not None]
        print(f"PARITY model at h {h}: {[e / 8 for e in model]}")
        ck.expect(bool(model) and all(min(abs(x - e) for e in model) <= 1 for x in v),
                  f"parity {p}: measured delays {[x / 8 for x in v]}, the model gives "
                  f"{[e / 8 for e in model]} within 1/8")


def check_low_signal(run, ck, slots):
    b = chain_base(0)
    own = [x for x in slots if x["owner"] == 0]
    print("OUTCOMES " + " ".join(f"{x['k']}:{x['outcome']}" for x in own))
    snaps = []
    for t0 in run.meta["snap_at"]:
        rd = {x[1]: x[2] for x in run.reads if t0 <= x[0] < t0 + 200}
        snaps.append(rd)
        print(f"STATE at {t0}: " + " ".join(f"{a - b:03x}={v:08x}" for a, v in sorted(rd.items())))
    low = ms.OUT_NAMES.index("LOW_SIGNAL")
    ck.expect(len(own) == 4 and own[0]["outcome"] == 0, f"R2-2: the first slot at full level "
              f"ended {own[0]['outcome'] if own else None}, the case needs UPDATE")
    ck.expect(len(own) == 4 and own[1]["outcome"] == low and own[2]["outcome"] == low,
              f"R2-2: zero beats and traffic 20 dB down ended "
              f"{[x['outcome'] for x in own[1:3]]}, expected LOW_SIGNAL")
    ck.expect(len(own) == 4 and own[3]["outcome"] != low, "R2-2: full level again ended with "
              "LOW_SIGNAL")
    if len(snaps) < 3 or any(len(x) != 6 for x in snaps[:3]):
        ck.expect(False, "R2-2: state reads missing")
        return
    ref = snaps[0]
    ck.expect(ref[b + C_STATUS] >> 12 & 1 == 1, "R2-2: L3 not provisional after the update")
    for k in (1, 2):
        for a in (b + C_STATUS, b + C_DELAY, b + C_UPDATE_CNT, b + C_RES_POWER,
                  b + C_RES_POWER + 4, b + C_FAIL_CNT):
            ck.expect(snaps[k][a] == ref[a], f"R2-2: register {a - b:03x} after LOW_SIGNAL slot "
                      f"{k}: {snaps[k][a]:08x}, before {ref[a]:08x}")


def check_slot_budget(run, ck, slots):
    rows = [(s["len"], s["outcome"]) for s in slots if s["owner"] == 0]
    for n, o in rows:
        print(f"SLOT_LEN {n} outcome {ms.OUT_NAMES[o] if o is not None else '?'}")
    done = [n for n, o in rows if o is not None and o != 12]
    print(f"SHORTEST SLOT_LEN without OVERRUN {min(done) if done else None}")
    first = rows[0] if rows else None
    ck.expect(first is not None and first[1] == 0, f"slot of 40,960 cycles ended {first}, "
              f"expected UPDATE")


def cmd_check(a):
    run = Run(a.dir)
    ck = Checker()
    if run.meta["test"] == "apb_back_to_back":
        check_apb_back_to_back(run, ck)
        print(f"CHECKS {ck.checks} mismatches {ck.errors}")
        print("FAIL" if ck.errors else "PASS")
        return 1 if ck.errors else 0
    origin, bad = find_origin(run)
    print(f"ORIGIN {origin} ({bad} boundary reads disagree)")
    slots, model = check_trace(run, ck, origin)
    check_fault(run, ck, slots)
    t = run.meta["test"]
    if t.startswith("trace_"):
        ck.expect(min(run.retune_parity) > 0, f"R2-4: retunes at owner beats of one parity only "
                  f"{run.retune_parity}")
    if t == "quar_all":
        check_quar_all(run, ck, slots)
    elif t == "reconfig":
        check_reconfig(run, ck, slots)
    elif t == "swap_boundary":
        check_swap(run, ck, slots)
    elif t == "reconfig_last":
        check_reconfig_last(run, ck, slots)
    elif t == "reconfig_quar":
        check_reconfig_quar(run, ck, slots)
    elif t == "rollback_check":
        check_rollback(run, ck, slots)
    elif t == "power_step":
        check_power_step(run, ck, slots)
    elif t == "slot_budget":
        check_slot_budget(run, ck, slots)
    elif t == "delay_parity":
        check_delay_parity(run, ck, slots)
    elif t.startswith("delay_"):
        check_delay(run, ck, slots)
    elif t == "low_signal":
        check_low_signal(run, ck, slots)
    with open(os.path.join(a.dir, "slots.json"), "w") as f:
        json.dump(slots, f)
    print(f"CHECKS {ck.checks} mismatches {ck.errors}")
    if ck.errors:
        print("FAIL")
        return 1
    print("PASS")
    return 0


def cmd_compare(a):
    base, test = Run(a.base), Run(a.test)
    ck = Checker()
    fc = test.meta["fault_chain"]
    for c in range(test.n):
        if c == fc:
            continue
        x, y = base.out_lines(c), test.out_lines(c)
        diff = next((i for i, (p, q) in enumerate(zip(x, y)) if p != q), None)
        ck.expect(diff is None and len(x) == len(y), f"chain {c}: output differs from the unfaulted "
                  f"run (beats {len(x)} and {len(y)}, first difference at line {diff})")
        print(f"CHAIN {c} {len(y)} output beats, identical {diff is None and len(x) == len(y)}")
    rb = [x for x in base.retunes if x[1] != fc]
    rt = [x for x in test.retunes if x[1] != fc]
    ck.expect(rb == rt, f"retunes of the other chains differ ({len(rb)} and {len(rt)})")
    for c in range(test.n):
        if c == fc:
            continue
        ob = {x[0]: x[2] for x in base.reads if x[1] == chain_base(c) + C_LAST_OUTCOME}
        ot = {x[0]: x[2] for x in test.reads if x[1] == chain_base(c) + C_LAST_OUTCOME}
        common = sorted(set(ob) & set(ot))
        diff = [t for t in common if ob[t] != ot[t]]
        ck.expect(len(common) > 0 and not diff, f"chain {c}: LAST_OUTCOME reads differ at "
                  f"{diff[:3]} ({len(common)} compared)")
    with open(os.path.join(a.base, "slots.json")) as f:
        sb = json.load(f)
    with open(os.path.join(a.test, "slots.json")) as f:
        st = json.load(f)
    for p, q in zip(sb, st):
        if p["owner"] != fc:
            ck.expect(p["owner"] == q["owner"], f"slot {p['k']}: owner {q['owner']}, unfaulted "
                      f"{p['owner']}")
    print(f"COMPARE checks {ck.checks} mismatches {ck.errors}")
    if ck.errors:
        print("FAIL")
        return 1
    print("PASS")
    return 0


def main(argv=None):
    ap = argparse.ArgumentParser()
    sub = ap.add_subparsers(dest="cmd", required=True)
    g = sub.add_parser("gen")
    g.add_argument("--test", required=True)
    g.add_argument("--seed", type=int, default=1)
    g.add_argument("--out", required=True)
    g.add_argument("--frame-slots", type=int, required=True)
    g.add_argument("--chains", type=int, choices=(4, 8), default=8)
    c = sub.add_parser("check")
    c.add_argument("dir")
    p = sub.add_parser("compare")
    p.add_argument("base")
    p.add_argument("test")
    a = ap.parse_args(argv)
    return {"gen": cmd_gen, "check": cmd_check, "compare": cmd_compare}[a.cmd](a)


if __name__ == "__main__":
    sys.exit(main())
