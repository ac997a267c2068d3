import argparse
import os
import sys

import numpy as np

import aclr as aclr_meas
import fuj_model as fm
import fuj_model_loop as fl
import pa_model

TARGET_DB = 15.0               # improvement over bypass at the 16th update
MAX_LOSS_DB = 1.0              # largest loss after the 16th update
FIRST_UPDATE = 16
LAST_UPDATE = 64
PA_TOLERANCE_LSB = 1
OUT_IDLE = 1
NOT_REPLAYED = frozenset((fl.OUT_RECONFIG,))
SLOT_KEYS = ("slot", "own", "outcome", "valid", "subband", "res", "energy", "updates", "loop_status",
             "gain0", "gain1", "gain2", "gain3", "fail_cnt", "adapt_cnt", "quarantined")


# ---------------------------------------------------------------------------
# RECORDS
# ---------------------------------------------------------------------------


def read_pa(path):
    """Recorded PA beats: output and input samples, consecutive beats only."""
    beats, out, inp = [], [], []
    with open(path) as f:
        for line in f:
            w = line.split()
            if len(w) != 3:
                raise ValueError(f"{path}: bad line {line.strip()!r}")
            beats.append(int(w[0]))
            out.append(int(w[1], 16))
            inp.append(int(w[2], 16))
    beats = np.array(beats, dtype=np.int64)
    if beats.size == 0 or np.any(np.diff(beats) != 1):
        raise ValueError(f"{path}: beats missing or not consecutive")
    if 2 * beats.size < aclr_meas.MEASURE_SAMPLES:
        raise ValueError(f"{path}: {2 * beats.size} samples, the Welch estimate needs "
                         f"{aclr_meas.MEASURE_SAMPLES}")
    return fm.unpack_beats(np.array(out, dtype=np.uint64)), fm.unpack_beats(np.array(inp, dtype=np.uint64))


def pa_record_aclr(pa, path):
    """ACLR of one record, and the largest difference of the bench's PA
    model from pa_model.py. The first four samples lack the PA memory."""
    (yI, yQ), (xI, xQ) = read_pa(path)
    pI, pQ = pa.q15((xI + 1j * xQ) / 32768.0)
    worst = int(max(np.abs(pI - yI)[4:].max(), np.abs(pQ - yQ)[4:].max()))
    return aclr_meas.aclr((yI + 1j * yQ) / 32768.0), worst


def read_slots(path):
    """slots.txt as dicts; every key of SLOT_KEYS must be present."""
    slots = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            w = line.split()
            if len(w) % 2:
                raise ValueError(f"{path}:{number}: odd number of fields")
            d = {w[i]: int(w[i + 1], 0) for i in range(0, len(w), 2)}
            missing = [k for k in SLOT_KEYS if k not in d]
            if missing:
                raise ValueError(f"{path}:{number}: no {', '.join(missing)}")
            slots.append(d)
    return slots


# ---------------------------------------------------------------------------
# VERDICTS
# ---------------------------------------------------------------------------


def stability(bypass, series, regions, first=FIRST_UPDATE, last=LAST_UPDATE):
    """series maps an update count to its ACLR (dBc per region). Every count
    from first to last must be there. Returns (improvement rows, failures)."""
    fails = []
    missing = [n for n in range(first, last + 1) if n not in series]
    if missing:
        fails.append(f"no PA record after update(s) {missing[:8]}{' ...' if len(missing) > 8 else ''}")
    rows = [(n, aclr_meas.improvement(bypass, series[n])) for n in sorted(series) if first <= n <= last]
    if first not in series:
        return rows, fails
    base = series[first]
    for r in regions:
        gain = bypass[r] - base[r]
        if gain < TARGET_DB:
            fails.append(f"target: {r} improves by {gain:.2f} dB at update {first}, "
                         f"target {TARGET_DB} dB")
    for n, now in sorted(series.items()):
        if first < n <= last:
            for r in regions:
                loss = now[r] - base[r]
                if loss > MAX_LOSS_DB:
                    fails.append(f"stability: {r} at update {n} is {loss:.2f} dB above its ACLR at "
                                 f"update {first}, limit {MAX_LOSS_DB} dB")
    return rows, fails


def quarantine(slots):
    """The chain is never quarantined (STATUS.QUARANTINED after every slot).
    The per-sub-band failure counts behind it are checked by the replay."""
    for s in slots:
        if s["quarantined"]:
            return [f"quarantined at slot {s['slot']}"]
    return []


def replay(slots, subband_enable, loop_ctrl, mu, margin, mon_margin, fail_limit, loop_gain=None):
    """The chain's owned slots against the reference decisions.

    The record supplies what the reference cannot compute: this capture's
    RES_POWER and REF_ENERGY, the solver's outcome of a new step, a fault
    outcome and whether the gain estimate changed. Sub-band, outcome,
    LOOP_STATUS, LOOP_GAIN_EST, FAIL_CNT and ADAPT_CNT are then predicted and
    compared slot by slot. A counted fault in a check slot is recorded as
    ROLLBACK and cannot be told from a failed check, so a run with injected
    faults needs the fault in its record.
    """
    chain = fl.LoopChain(subband_enable=subband_enable, loop_ctrl=loop_ctrl, mu=mu, margin=margin,
                         mon_margin=mon_margin, fail_limit=fail_limit, loop_gain=loop_gain)
    fails = []
    gains = [fl.gain_word(g) for g in chain.loop_gain]
    for s in slots:
        if not (s["own"] and s["valid"]):
            continue
        out = s["outcome"]
        if out == OUT_IDLE:
            continue
        if out in NOT_REPLAYED:
            fails.append(f"slot {s['slot']}: the reference does not replay outcome {out} yet")
            break
        new_gains = [s[f"gain{i}"] for i in range(fl.NSB)]
        sb = chain.current()
        gain = None
        if new_gains[sb] != gains[sb]:
            gain = (True, fl.gain_from_word(new_gains[sb]))
        fault = out if out in fl.COUNTED_FAULTS or out in fl.UNCOUNTED_FAULTS else None
        solve = out if out in (fl.OUT_SOLVE_FAIL, fl.OUT_NORM_FAIL, fl.OUT_HOLD) else fl.OUT_UPDATE
        x = fl.SlotInput(s["res"], s["energy"], gain=gain, solve=solve, fault=fault)
        try:
            want_sb, want = chain.slot(x)
        except ValueError as exc:
            fails.append(f"slot {s['slot']}: the reference cannot decide it: {exc}")
            break
        regs = chain.registers()
        got = (s["subband"], out, s["loop_status"], new_gains, s["fail_cnt"], s["adapt_cnt"])
        exp = (want_sb, want, regs["LOOP_STATUS"], regs["LOOP_GAIN_EST"], regs["FAIL_CNT"], regs["ADAPT_CNT"])
        if got != exp:
            names = ("sub-band", "outcome", "LOOP_STATUS", "LOOP_GAIN_EST", "FAIL_CNT", "ADAPT_CNT")
            diff = [f"{n} {g} (expected {e})" for n, g, e in zip(names, got, exp) if g != e]
            fails.append(f"slot {s['slot']}: " + ", ".join(diff))
            break
        gains = new_gains
        if chain.quarantined:
            break
    return fails


# ---------------------------------------------------------------------------
# RUN
# ---------------------------------------------------------------------------


def check_run(d, a):
    fails = []
    pa = pa_model.read_file(a.pa_file)
    regions = a.regions.split(",")
    names = {}
    for name in os.listdir(d):
        if name.startswith("pa_u") and name.endswith(".txt"):
            names[int(name[4:-4])] = name
    records = [("bypass", "pa_bypass.txt")] + [(n, names[n]) for n in sorted(names)]
    series, bypass = {}, None
    for key, name in records:
        path = os.path.join(d, name)
        if not os.path.exists(path):
            fails.append(f"no {name}")
            continue
        value, worst = pa_record_aclr(pa, path)
        if worst > PA_TOLERANCE_LSB:
            fails.append(f"PA model differs from pa_model.py by {worst} LSB in {name}")
        if key == "bypass":
            bypass = value
        else:
            series[key] = value
    if bypass is None:
        return fails
    rows, more = stability(bypass, series, regions, a.first, a.last)
    fails += more
    print("improvement over bypass, dB, after each update")
    print("update " + " ".join(f"{r:>7s}" for r in regions))
    for n, gain in rows:
        print(f"{n:6d} " + " ".join(f"{gain[r]:7.2f}" for r in regions))

    slots = read_slots(os.path.join(d, "slots.txt"))
    fails += quarantine(slots)
    fails += replay(slots, a.subband_enable, a.loop_ctrl, a.mu, a.rb_margin, a.mon_margin, a.fail_limit)
    return fails


def main(argv=None):
    here = os.path.dirname(os.path.abspath(__file__))
    ap = argparse.ArgumentParser(description="Stability and loop-control decisions of a top-level run")
    ap.add_argument("dir")
    ap.add_argument("--pa-file", default=os.path.join(here, "..", "tests", "cases", "pa_model.txt"))
    ap.add_argument("--regions", default="L3,U3,L5,U5", help="linearized sub-bands")
    ap.add_argument("--subband-enable", type=lambda v: int(v, 0), default=0xF)
    ap.add_argument("--loop-ctrl", type=lambda v: int(v, 0), default=fl.LOOP_CTRL_RESET)
    ap.add_argument("--mu", type=lambda v: int(v, 0), default=0x4000)
    ap.add_argument("--rb-margin", type=lambda v: int(v, 0), default=0x4000)
    ap.add_argument("--mon-margin", type=lambda v: int(v, 0), default=fl.MON_MARGIN_RESET)
    ap.add_argument("--fail-limit", type=int, default=4)
    ap.add_argument("--first", type=int, default=FIRST_UPDATE, help="first adaptation slot (ADAPT_CNT)")
    ap.add_argument("--last", type=int, default=LAST_UPDATE)
    a = ap.parse_args(argv)
    try:
        fails = check_run(a.dir, a)
    except (OSError, ValueError) as exc:
        fails = [f"records unreadable: {exc}"]
    for f in fails:
        print("FAIL " + f)
    if fails:
        return 1
    print("PASS stability and loop-control decisions")
    return 0


if __name__ == "__main__":
    sys.exit(main())
