#!/usr/bin/env python3
import argparse
import math
import sys

import numpy as np

# Field offsets of the active adaptation settings vector.
AC_CLIP_LIMIT = 112
AC_CLIP_LEVEL = 161
AC_NORM_GAIN = 241
AC_RTAP = 369
RTAPS = 48  # programmed values of the 96-tap region filter

GAIN_AT = 4  # settings apply to pops from t0 + 4
STATUS_AT = 9  # status cleared in t0 + 9, armed from t0 + 10
OUT_DELAY = 6
STALL_CYCLES = 32
LOST_SET_MAX = 4  # dp cycles from an observation reset to ORX_LOST
LOST_WINDOW = 60  # dp cycles a closed crossing may outlast its reset pin
CLIP_CNT_MAX = (1 << 13) - 1


def rnd(v, s):
    return (v + (1 << (s - 1))) >> s


def sat(v, w=16):
    lo, hi = -(1 << (w - 1)), (1 << (w - 1)) - 1
    return lo if v < lo else hi if v > hi else v


def s16(v):
    v &= 0xFFFF
    return v - 0x10000 if v & 0x8000 else v


def qwave():
    table = []
    for a in range(1024):
        v = 32767 * math.sin(2 * math.pi * (a + 0.5) / 4096)
        table.append(int(math.floor(abs(v) + 0.5)) * (1 if v >= 0 else -1))
    return table


TABLE = qwave()


def sin_cos(k):
    q, a = k >> 10, k & 1023
    t, tc = TABLE[a], TABLE[1023 - a]
    return [(t, tc), (tc, -t), (-t, -tc), (-tc, t)][q]


def field(ac, lsb, width):
    return (ac >> lsb) & ((1 << width) - 1)


class Settings:
    def __init__(self, theta=0, sb=0, chain=0, ac=None):
        if ac is None:
            self.g = (0, 0)
            self.h = np.zeros(2 * RTAPS, dtype=object)
            self.tag = 0
            self.level = 0x7FFF
            self.limit = 0
            return
        ng = field(ac, AC_NORM_GAIN + 32 * sb, 32)
        ni, nq = s16(ng), s16(ng >> 16)
        s, c = sin_cos(theta)
        if sb & 1:  # U3, U5: e^(-j theta)
            gi, gq = sat(rnd(ni * c + nq * s, 15)), sat(rnd(nq * c - ni * s, 15))
        else:  # L3, L5: e^(+j theta)
            gi, gq = sat(rnd(ni * c - nq * s, 15)), sat(rnd(nq * c + ni * s, 15))
        self.g = (gi, gq)
        pair = sb >> 1
        taps = [s16(field(ac, AC_RTAP + 16 * (RTAPS * pair + i), 16)) for i in range(RTAPS)]
        self.h = np.array(taps + taps[::-1], dtype=object)
        self.tag = (sb << 3) | chain
        self.level = field(ac, AC_CLIP_LEVEL, 16)
        self.limit = field(ac, AC_CLIP_LIMIT, 13)


def parse(path):
    ev = []
    with open(path) as f:
        for line in f:
            p = line.split()
            if not p:
                continue
            ev.append(p)
    return ev


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--log", required=True)
    args = ap.parse_args()
    ev = parse(args.log)
    errors = []

    def err(msg):
        if len(errors) < 40:
            print("ERROR:", msg)
        errors.append(msg)

    if not ev or ev[-1][0] != "E":
        print("FAIL: log incomplete (no end record)")
        return 1

    # CROSSING: every pop is the next write, or the first write after a reset.
    # An edge in the same time step as a reset pin falling samples the state
    # before the reset, so a transfer there comes before the reset, and a
    # write there is lost with it.
    writes = {}
    pops = []
    fifo_ev = []
    for n, p in enumerate(ev):
        if p[0] == "W":
            writes[int(p[1])] = (int(p[2], 16), int(p[3], 16))
            fifo_ev.append((int(p[4]), 0, n, p))
        elif p[0] == "P":
            fifo_ev.append((int(p[3]), 0, n, p))
        elif p[0] == "X":
            fifo_ev.append((int(p[4]), 1, n, p))
    fifo_ev.sort()
    prev = -1
    reset_next = None
    last_write = {}
    for t, _, _, p in fifo_ev:
        if p[0] == "W":
            last_write[t] = int(p[1])
        elif p[0] == "X":
            count = int(p[1])
            reset_next = count + 1 if last_write.get(t) == count else count
        elif p[0] == "P":
            cyc, entry = int(p[1]), int(p[2], 16)
            tag, data = entry >> 32, entry & 0xFFFFFFFF
            want = reset_next if reset_next is not None else prev + 1
            reset_next = None
            if writes.get(want) != (tag, data):
                err(f"pop in cycle {cyc}: {tag:x} {data:08x} is not write {want} {writes.get(want)}")
            prev = want
            pops.append((cyc, tag, data))
    if writes and prev != max(writes):
        err(f"writes {prev + 1} to {max(writes)} never popped")

    # EVENTS BY CYCLE
    strobes = {}
    clears = set()
    dp_level = []  # (cycle, rst_dp_n)
    outs = []
    status_log = []
    obs_resets = []  # dp cycle of every reset pin assertion, from the log order
    last_cycle = 0
    for p in ev:
        if p[0] == "S":
            strobes[int(p[1])] = Settings(int(p[2]), int(p[3]), int(p[4]), int(p[5], 16))
        elif p[0] == "C":
            clears.add(int(p[1]))
        elif p[0] == "D":
            dp_level.append((int(p[1]), int(p[2])))
        elif p[0] == "O":
            outs.append((int(p[1]), int(p[2], 16), int(p[3], 16), int(p[4]), int(p[5])))
        elif p[0] == "T":
            status_log.append((int(p[1]), p[2]))
        elif p[0] == "E":
            last_cycle = int(p[1])
    all_resets = []
    for p in ev:
        if p[0] == "X":
            all_resets.append(int(p[3]))
            if p[2] == "obs":
                obs_resets.append(int(p[3]))

    start = next((c for c, v in dp_level if v == 1), None)
    if start is None:
        print("FAIL: the datapath never left reset")
        return 1
    in_reset = np.zeros(last_cycle + 2, dtype=bool)
    level, since = 1, 0
    for c, v in dp_level:
        if level == 0:
            in_reset[since:c] = True
        level, since = v, c
    if level == 0:
        in_reset[since:] = True
    in_reset[:start] = True

    for t0 in strobes:
        bad = [c for c in clears if t0 < c <= t0 + STATUS_AT] + \
              [t for t in strobes if t0 < t < t0 + 10]
        if bad:
            err(f"test plan breaks the retune spacing rule at cycle {t0}")

    # ARITHMETIC AND OUTPUT TIMING
    def settings_at(cyc, before):
        """Settings of the last retune t0 with t0 + before <= cyc after the last reset."""
        best = None
        for t0, st in strobes.items():
            if t0 + before <= cyc and not in_reset[t0:cyc + 1].any():
                if best is None or t0 > best[0]:
                    best = (t0, st)
        return best[1] if best else Settings()

    expected = []
    hist_i = [0] * (2 * RTAPS)
    hist_q = [0] * (2 * RTAPS)
    last_pop = -1
    strobe_list = sorted(strobes)
    for cyc, tag, data in pops:
        if in_reset[last_pop + 1:cyc + 1].any():
            hist_i = [0] * (2 * RTAPS)
            hist_q = [0] * (2 * RTAPS)
        last_pop = cyc
        st = settings_at(cyc, GAIN_AT)
        xi, xq = s16(data), s16(data >> 16)
        gi, gq = st.g
        ei = sat(rnd(xi * gi - xq * gq, 14))
        eq = sat(rnd(xi * gq + xq * gi, 14))
        hist_i = [ei] + hist_i[:2 * RTAPS - 1]
        hist_q = [eq] + hist_q[:2 * RTAPS - 1]
        yi = sat(rnd(int(np.dot(st.h, np.array(hist_i, dtype=object))), 15))
        yq = sat(rnd(int(np.dot(st.h, np.array(hist_q, dtype=object))), 15))
        clip = int(abs(xi) >= st.level or abs(xq) >= st.level)
        out_cyc = cyc + OUT_DELAY
        if not in_reset[cyc + 1:out_cyc + 1].any():
            expected.append((out_cyc, ((yq & 0xFFFF) << 16) | (yi & 0xFFFF), tag, clip,
                             int(tag == st.tag)))
    del strobe_list

    n_cmp = 0
    for k, (e, o) in enumerate(zip(expected, outs)):
        if e[:4] != o[:4]:
            err(f"output {k}: expected cycle {e[0]} data {e[1]:08x} tag {e[2]:x} clip {e[3]},"
                f" got cycle {o[0]} data {o[1]:08x} tag {o[2]:x} clip {o[3]}")
        n_cmp += 1
    if len(expected) != len(outs):
        err(f"{len(expected)} outputs expected, {len(outs)} seen")

    # SLOT STATUS, cycle by cycle
    out_at = {e[0]: (e, o[4]) for e, o in zip(expected, outs)}
    arm_at = {}
    for t0, st in strobes.items():
        arm_at[t0 + STATUS_AT] = (t0, st)
    exp_status = {}
    armed = False
    seen = changed = over = stalled = 0
    count = idle = 0
    limit = 0
    lost_checked = 0
    for c in range(start, last_cycle + 1):
        if in_reset[c]:
            armed = False
            seen = changed = over = stalled = 0
            count = idle = limit = 0
        # value visible in cycle c
        exp_status[c] = (seen, changed, over, stalled)
        if in_reset[c]:
            continue
        loaded = c in arm_at and not in_reset[arm_at[c][0]:c + 1].any()
        if c in clears or loaded:
            armed = c not in clears
            seen = changed = over = stalled = 0
            count = idle = 0
            if loaded:
                limit = arm_at[c][1].limit
            continue
        if not armed:
            continue
        o = out_at.get(c)
        valid = o is not None
        tag_ok = valid and o[0][4] == 1
        cap = valid and o[1] == 1
        if cap and o[0][3] and count < CLIP_CNT_MAX:
            count += 1
        if count > limit:
            over = 1
        if cap and not tag_ok:
            changed = 1
        # idle cycles counted while the seen flag is visible
        if valid:
            idle = 0
        elif seen:
            idle += 1
            if idle >= STALL_CYCLES:
                stalled = 1
        if tag_ok:
            seen = 1

    got = {}
    cur = None
    it = iter(status_log)
    nxt = next(it, None)
    for c in range(0, last_cycle + 1):
        while nxt is not None and nxt[0] <= c:
            cur = nxt[1]
            nxt = next(it, None)
        got[c] = cur
    mismatches = 0
    for c in range(start, last_cycle + 1):
        g = got[c]
        if g is None or 'x' in g.lower():
            err(f"status unknown in cycle {c}")
            break
        bits = tuple(int(b) for b in g[::-1][:4])  # seen, changed, over, stalled
        if bits != exp_status[c]:
            mismatches += 1
            if mismatches <= 10:
                err(f"status in cycle {c}: expected seen/changed/over/stalled {exp_status[c]},"
                    f" got {bits}")
    if mismatches:
        err(f"{mismatches} status cycles differ")

    # ORX_LOST: set only near a reset, and set within its bound by every
    # observation reset that falls in a slot
    lost = {c: int(got[c][0]) for c in range(start, last_cycle + 1) if got[c] is not None}
    resets = sorted(all_resets + [start])
    for c in range(start + 1, last_cycle + 1):
        if lost.get(c) == 1 and lost.get(c - 1) == 0:
            if not any(r <= c <= r + LOST_WINDOW for r in resets):
                err(f"ORX_LOST rose in cycle {c} with no reset before it")
    for r in obs_resets:
        if r < start or in_reset[r:r + LOST_SET_MAX + 2].any():
            continue
        if any(r <= c <= r + LOST_SET_MAX for c in clears):
            continue
        if lost.get(r + LOST_SET_MAX) != 1:
            err(f"observation reset in cycle {r} did not set ORX_LOST within {LOST_SET_MAX} cycles")
        lost_checked += 1

    n_clip = sum(e[3] for e in expected)
    n_cap = sum(1 for e, o in zip(expected, outs) if o[4])
    flags = {k: sum(1 for c in range(start + 1, last_cycle + 1)
                    if exp_status[c][i] and not exp_status[c - 1][i])
             for i, k in enumerate(("seen", "changed", "over", "stalled"))}
    print(f"obs_check: {len(pops)} pops, {n_cmp} outputs compared, {n_cap} in capture,"
          f" {n_clip} clipped, {len(strobes)} retunes, {len(obs_resets)} observation and"
          f" {len(all_resets) - len(obs_resets)} datapath resets"
          f" ({lost_checked} ORX_LOST checks), flag rises {flags}")
    for k in ("seen", "changed", "over", "stalled"):
        if flags[k] == 0:
            err(f"status flag {k} never exercised")
    if len(outs) < 1000 or n_clip == 0:
        err("too little traffic to mean anything")
    if errors:
        print(f"FAIL: {len(errors)} errors")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
