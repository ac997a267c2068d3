import argparse
import re
import sys

import fuj_model_loop as fl

OUTCOME = {"UPDATE": fl.OUT_UPDATE, "SOLVE_FAIL": fl.OUT_SOLVE_FAIL, "NORM_FAIL": fl.OUT_NORM_FAIL,
           "ROLLBACK": fl.OUT_ROLLBACK, "CONFIRM": fl.OUT_CONFIRM, "HOLD": fl.OUT_HOLD}
NAME = {v: k for k, v in OUTCOME.items()}
TRACE = re.compile(r"^slot\s+(\d+) (L3|U3|L5|U5) (\w+)\s+res\s+(-?[\d.]+) gain (.*) "
                   r"step (\d) (\d) (\d) (\d)\s*$")
GAIN = re.compile(r"[\d.]+/\s*[+-]?[\d.]+")
ENERGY = 1 << 40

# The trace gives each residual ratio in dB to two decimals, so a ratio is
# known to about 0.12 %. A compare whose two sides are closer than this is
# reported as undecided instead of being scored.
CLOSE = 10 ** (0.011 / 10) - 1


def read_trace(path):
    rows = []
    with open(path) as f:
        for line in f:
            m = TRACE.match(line)
            if m:
                rows.append({"slot": int(m.group(1)), "sb": fl.SB_NAMES.index(m.group(2)),
                             "outcome": m.group(3), "res_db": float(m.group(4)),
                             "gains": GAIN.findall(m.group(5)), "k": [int(m.group(i)) for i in range(6, 10)]})
            elif line.startswith("slot ") and "reconfigured" in line:
                raise ValueError("the replay does not take a reconfiguration")
    return rows


def close(a, b):
    return abs(a - b) <= CLOSE * max(abs(a), abs(b))


def replay(rows, margin=0x4000, mon_margin=fl.MON_MARGIN_RESET, loop_ctrl=fl.LOOP_CTRL_RESET):
    """The trace of closed_loop.py --loop-control against the reference
    decisions. Returns (agreeing slots, undecided slots, first disagreement).
    A printed gain that changes marks a kept measurement; its value does not
    enter any decision."""
    chain = fl.LoopChain(subband_enable=0xF, loop_ctrl=loop_ctrl, margin=margin, mon_margin=mon_margin,
                         fail_limit=1 << 30)
    last_gains = None
    agree = undecided = 0
    for r in rows:
        if r["outcome"] not in OUTCOME:
            return agree, undecided, f"slot {r['slot']}: outcome {r['outcome']} not replayed"
        sb = chain.current()
        st = chain.sb[sb]
        ratio = 10 ** (r["res_db"] / 10)
        res = int(round(ratio * ENERGY))

        # compares on a ratio known to two decimals in dB
        doubtful = False
        base = st.res_old[0] / st.res_old[1] if st.res_old else None
        if base is not None:
            doubtful = (close(ratio, base * (1 + margin / 65536)) or close(ratio, base)
                        or close(ratio, base * (1 + mon_margin / 65536)))

        changed = last_gains is not None and r["gains"][sb] != last_gains[sb]
        last_gains = r["gains"]
        out = OUTCOME[r["outcome"]]
        solve = out if out in (fl.OUT_SOLVE_FAIL, fl.OUT_NORM_FAIL, fl.OUT_HOLD) else fl.OUT_UPDATE
        x = fl.SlotInput(res, ENERGY, gain=(True, st.gain) if changed else None, solve=solve)
        want_sb, want = chain.slot(x)
        got = (r["sb"], out, r["k"])
        exp = (want_sb, want, [chain.sb[s].k for s in range(fl.NSB)])
        if got != exp:
            if doubtful:
                undecided += 1
                return agree, undecided, f"slot {r['slot']}: undecided compare, replay stopped"
            return agree, undecided, (f"slot {r['slot']}: model {fl.SB_NAMES[got[0]]} {r['outcome']} "
                                      f"k {got[2]}, reference {fl.SB_NAMES[exp[0]]} {NAME[exp[1]]} "
                                      f"k {exp[2]}")
        agree += 1
    return agree, undecided, None


def main(argv=None):
    ap = argparse.ArgumentParser(description="Replay a closed_loop.py --trace log through the reference")
    ap.add_argument("logs", nargs="+")
    a = ap.parse_args(argv)
    bad = 0
    for path in a.logs:
        rows = read_trace(path)
        if not rows:
            print(f"FAIL {path}: no trace lines")
            bad += 1
            continue
        agree, undecided, diff = replay(rows)
        print(f"{'FAIL' if diff else 'PASS'} {path}: {agree} of {len(rows)} slots agree"
              + (f"; {diff}" if diff else ""))
        bad += diff is not None
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
