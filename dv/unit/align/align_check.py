#!/usr/bin/env python3
import argparse
import json
import os
import sys
from collections import Counter

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from fuj_model_align import LAG_MAX, LAG_MIN, WARM, align_search, used_delay  # noqa: E402

N_REF = 1024
OUTCOMES = {0: "UPDATE", 9: "ALIGN_FAIL"}
# search limit of the alignment phase in the interface specification
SEARCH_LIMIT = 11500
# stored delays that count, relative to the slot's nominal delay
WINDOW_LO = -33
WINDOW_HI = 32
# directed cases of the outcome rules that every run must reach
DIRECTED = ("stored delay at a window edge", "stored delay outside the window",
            "loaded bank, no usable delay", "no correlation", "stored delay moved down",
            "stored delay moved up", "edge peak on a loaded bank",
            "slot ended during a storing search", "slot ended before the done cycle",
            "slot ended in the done cycle", "slot ended in the done cycle alone",
            "slot ended after the done cycle", "pair reconfigured in the done cycle",
            "pair reconfigured and slot ended in the done cycle",
            "reference energy below 2^16 stored")
# al_live_i drops of the case file, counted from the done cycle
DROP_NONE, DROP_BEFORE_DONE, DROP_AT_DONE, DROP_DONE_ONLY, DROP_AFTER_DONE = range(5)
DROP_PLACE = {DROP_BEFORE_DONE: (-1, 0), DROP_AT_DONE: (0, 0), DROP_DONE_ONLY: (0, 1),
              DROP_AFTER_DONE: (1, 0)}
EMPTY = (False, 0, 0, 0)


def spec_outcome(result, entry, bank_zero, half, farrow_en):
    """(outcome, di, f, store) by the outcome table and the half-bit rule."""
    valid, sdi, sf, shalf = entry
    d0 = result["d0"]
    usable = valid and d0 + WINDOW_LO <= sdi <= d0 + WINDOW_HI
    eighths = 8 * sdi + sf + 4 * (shalf - half)
    used = used_delay(eighths // 8, eighths % 8, farrow_en)
    edge = result["lag"] in (LAG_MIN, LAG_MAX)
    if usable and not bank_zero:
        return "UPDATE", used[0], used[1], False
    if result["quality"]:
        if edge:
            return "ALIGN_FAIL", None, None, False
        return ("UPDATE",) + used_delay(result["di"], result["f"], farrow_en) + (True,)
    if usable:
        return "UPDATE", used[0], used[1], False
    if not bank_zero:
        return "UPDATE", d0, 0, False
    return "ALIGN_FAIL", None, None, False


def signed12(v):
    v &= 0xFFF
    return v - 0x1000 if v & 0x800 else v


def delay_word(entry):
    valid, di, f, _ = entry
    if not valid:
        return 0
    return (1 << 15) | (f << 12) | (di & 0xFFF)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--farrow-en", type=int, required=True)
    parser.add_argument("--chains", type=int, default=2)
    args = parser.parse_args()

    data = np.load(args.data)
    ops = json.loads(str(data["ops"]))
    with open(args.results) as f:
        lines = [line.split() for line in f if line.strip()]

    nentry = args.chains * 4
    table = [EMPTY] * nentry
    errors = []
    cycles = []
    budget_cycles = []
    seen = Counter()

    def fail(msg):
        errors.append(msg)
        print("FAIL", msg)

    def check_table(words, where):
        got = [int(w, 16) for w in words]
        want = [delay_word(e) for e in table]
        if got != want:
            fail(f"{where}: stored delays {[hex(g) for g in got]}, expected {[hex(w) for w in want]}")

    if len(lines) != len(ops):
        fail(f"{len(lines)} result lines for {len(ops)} operations")

    last_done_at = None
    for op, res in zip(ops, lines):
        kind = res[0]
        if op["op"] == "reset":
            if kind != "RESET":
                fail(f"expected RESET, got {kind}")
                continue
            table = [EMPTY] * nentry
            check_table(res[1:], "after reset")
            continue
        if op["op"] == "reconfig":
            if kind != "RECONFIG":
                fail(f"expected RECONFIG, got {kind}")
                continue
            base = op["chain"] * 4 + op["pair"] * 2
            table[base] = EMPTY
            table[base + 1] = EMPTY
            check_table(res[3:], f"reconfiguration of chain {op['chain']} pair {op['pair']}")
            continue

        sid = op["id"]
        where = f"search {sid} ({op['note']})"
        if kind != "SEARCH" or int(res[1]) != sid:
            fail(f"{where}: result line {' '.join(res[:2])}")
            continue
        done, outcome, energy, di, frac, ncycles, fell, rose, reconfig_cycle = (
            int(v) for v in res[2:11])
        words = res[11:]
        placed_done, last_done_at = last_done_at, ncycles if done else None
        if op["abort_at"] and not done:
            seen["aborted by reset" if op["abort_at"] < 0 else "aborted by slot_clear"] += 1
            if op["abort_at"] < 0:
                table = [EMPTY] * nentry
            check_table(words, where)
            continue
        if not done:
            fail(f"{where}: no done")
            continue

        # The bench reports the cycles in which it moved al_live_i and
        # al_reconfig_i, so a case that missed its cycle fails here.
        drop = op.get("live_drop", DROP_NONE)
        if drop in DROP_PLACE:
            offset, width = DROP_PLACE[drop]
            want_fell = ncycles + offset
            want_rose = want_fell + width if width else 0
            if (fell, rose) != (want_fell, want_rose):
                fail(f"{where}: al_live_i low from cycle {fell} to {rose}, "
                     f"placed for {want_fell} to {want_rose}, done cycle {ncycles}")
        if drop == DROP_BEFORE_DONE and ncycles != placed_done:
            fail(f"{where}: done in cycle {ncycles}, the drop was placed by the search "
                 f"before for done cycle {placed_done}")
        if op["reconfig_at"] < 0 and reconfig_cycle != ncycles:
            fail(f"{where}: reconfiguration pulse in cycle {reconfig_cycle}, "
                 f"done cycle {ncycles}")
        if op["reconfig_at"] > 0 and reconfig_cycle != op["reconfig_at"]:
            fail(f"{where}: reconfiguration pulse in cycle {reconfig_cycle}, "
                 f"placed for {op['reconfig_at']}")
        live_in_done = not (fell and fell <= ncycles and not (rose and rose <= ncycles))
        reconfigured = reconfig_cycle and reconfig_cycle <= ncycles
        if reconfigured:
            base = op["chain"] * 4 + (op["sb"] >> 1) * 2
            table[base] = EMPTY
            table[base + 1] = EMPTY
        ref = data[f"ref{sid}"]
        obs = data[f"obs{sid}"]
        pair = op["sb"] >> 1
        a = ref[:N_REF, pair, :]
        # The bench feeds kept sample m with obs[n_pre + delay + m], which is the
        # capture of the specification with its pre-roll 8 samples shorter.
        model = align_search(a, obs, op["n_pre"] - WARM, op["d0"], op["q"], args.farrow_en)
        entry = op["chain"] * 4 + op["sb"]
        valid, sdi, sf, shalf = table[entry]
        half = op.get("half", 0)
        want_out, want_di, want_f, store = spec_outcome(model, table[entry],
                                                        bool(op["bank_zero"]), half,
                                                        args.farrow_en)
        got_out = OUTCOMES.get(outcome, f"code {outcome}")
        offset = sdi - op["d0"]
        usable = valid and WINDOW_LO <= offset <= WINDOW_HI
        if valid and offset in (WINDOW_LO, WINDOW_HI):
            seen["stored delay at a window edge"] += 1
        if valid and not usable:
            seen["stored delay outside the window"] += 1
        if not model["quality"] and not usable and not op["bank_zero"]:
            seen["loaded bank, no usable delay"] += 1
        if max(model["pw"]) == 0:
            seen["no correlation"] += 1
        if usable and want_out == "UPDATE" and not store and shalf != half:
            seen["stored delay moved down" if half else "stored delay moved up"] += 1
        if (usable and not op["bank_zero"] and model["quality"]
                and model["lag"] in (LAG_MIN, LAG_MAX)):
            seen["edge peak on a loaded bank"] += 1
        seen["quality pass" if model["quality"] else "quality fail"] += 1
        seen[f"k {model['k']:+d}"] += 1
        seen[f"{want_out}{' store' if store else ''}"] += 1
        stored = f"stored {sdi - op['d0']:+d}" if valid else "none stored"
        print(f"search {sid:2d}: lag {model['lag']:+3d} k {model['k']:+d} quality "
              f"{int(model['quality'])}, {stored} -> {want_out} di {want_di} f {want_f}, "
              f"{ncycles} cycles, {op['note']}")
        if got_out != want_out:
            fail(f"{where}: outcome {got_out}, expected {want_out}")
        if energy != model["ea"]:
            fail(f"{where}: energy {energy}, expected {model['ea']}")
        if want_out == "UPDATE" and (signed12(di) != want_di or frac != want_f):
            fail(f"{where}: delay {signed12(di)} + {frac}/8, expected {want_di} + {want_f}/8")
        # A measured delay is stored at the end of the done cycle when
        # al_live_i is high in it and no reconfiguration of the pair came.
        if store and op.get("ended_at", 0) > 0 and not live_in_done:
            seen["slot ended during a storing search"] += 1
        if store and drop != DROP_NONE:
            name = {DROP_BEFORE_DONE: "slot ended before the done cycle",
                    DROP_AT_DONE: "slot ended in the done cycle",
                    DROP_DONE_ONLY: "slot ended in the done cycle alone",
                    DROP_AFTER_DONE: "slot ended after the done cycle"}[drop]
            if op["reconfig_at"] < 0:
                name = "pair reconfigured and slot ended in the done cycle"
            seen[name] += 1
        if store and op["reconfig_at"] < 0 and drop == DROP_NONE:
            seen["pair reconfigured in the done cycle"] += 1
        if store and live_in_done and not reconfigured and model["ea"] >> 16 == 0:
            seen["reference energy below 2^16 stored"] += 1
        if store and live_in_done and not reconfigured:
            table[entry] = (True, model["di"], model["f"], half)
        check_table(words, where)
        cycles.append(ncycles)
        if op["budget"]:
            budget_cycles.append(ncycles)
            if ncycles > SEARCH_LIMIT:
                fail(f"{where}: search took {ncycles} cycles, limit {SEARCH_LIMIT}")

    print("cases:", ", ".join(f"{k} {v}" for k, v in sorted(seen.items()) if v))
    for name in DIRECTED:
        if not seen[name]:
            fail(f"no search reached the case: {name}")
    if cycles:
        print(f"search cycles: min {min(cycles)}, max {max(cycles)}")
    if budget_cycles:
        print(f"search cycles at the full replay rate: max {max(budget_cycles)} "
              f"(limit {SEARCH_LIMIT})")
    else:
        fail("no search ran at the full replay rate")
    if errors:
        print(f"{len(errors)} failed checks")
        sys.exit(1)
    print("all checks passed")


if __name__ == "__main__":
    main()
