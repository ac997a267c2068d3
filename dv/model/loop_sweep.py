import argparse
import hashlib
import itertools
import json
import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
REGIONS = ("L3", "U3", "L5", "U5")
TARGET_DB = 15.0               # improvement over bypass within 16 updates
MAX_LOSS_DB = 1.0              # largest loss from the 16th to the 64th update
UPDATES = 16
STABILITY = 64

# Carriers other than the shipped one are drawn with its own generator
# settings and a different seed, so only the data changes.
CARRIER_ARGS = ["--samples", "32768", "--occupied", "98280000", "--qam", "64", "--papr", "9.0",
                "--rms", "-15.0", "--iterations", "6"]
SHIPPED_CARRIER = os.path.join(HERE, "..", "tests", "cases", "carrier_100m.hex")
SHIPPED_CARRIER_SEED = 1


def int_list(text):
    return [int(v, 0) for v in text.split(",") if v]


def parse(argv):
    ap = argparse.ArgumentParser(
        description="Start-phase, noise-seed and carrier sweep of the closed-loop model")
    ap.add_argument("--model", default=HERE, help="folder holding closed_loop.py and its imports")
    ap.add_argument("--pa-file", default=os.path.join(HERE, "..", "tests", "cases", "pa_model.txt"))
    ap.add_argument("--carrier-seeds", type=int_list, default=[SHIPPED_CARRIER_SEED])
    ap.add_argument("--seeds", type=int_list, default=[1], help="ORx noise seeds")
    ap.add_argument("--start-slots", type=int_list, default=[0])
    ap.add_argument("--start-offsets", type=int_list, default=[0], help="sub-band samples")
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--out", required=True)
    ap.add_argument("--table-only", action="store_true", help="print the table of finished cases")
    ap.add_argument("extra", nargs=argparse.REMAINDER,
                    help="after --, options passed to every closed_loop.py run")
    a = ap.parse_args(argv)
    a.extra = [v for v in a.extra if v != "--"]
    return a


def carrier_file(a, seed):
    if seed == SHIPPED_CARRIER_SEED:
        return os.path.abspath(SHIPPED_CARRIER)
    path = os.path.join(a.out, f"carrier_s{seed}.hex")
    if not os.path.exists(path):
        subprocess.run([sys.executable, os.path.join(a.model, "gen_carrier.py")] + CARRIER_ARGS
                       + ["--seed", str(seed), "--out", path], check=True, capture_output=True)
    return path


def case_name(c):
    return f"c{c[0]}_n{c[1]}_s{c[2]}_o{c[3]}"


def run_case(a, case):
    carrier_seed, seed, slot, offset = case
    out = os.path.join(a.out, case_name(case))
    path = os.path.join(out, "results.json")
    if not os.path.exists(path):
        cmd = [sys.executable, os.path.join(a.model, "closed_loop.py"),
               "--carrier", carrier_file(a, carrier_seed), "--pa-file", a.pa_file,
               "--f3", "85e6", "--f5", "190e6", "--orx-centre",
               "--loop-control", "--chain-updates", str(UPDATES), "--stability", str(STABILITY),
               "--seed", str(seed), "--start-slot", str(slot), "--start-offset", str(offset),
               "--out", out] + a.extra
        os.makedirs(out, exist_ok=True)
        with open(os.path.join(out, "log"), "w") as log:
            subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT)
    if not os.path.exists(path):
        return case, None
    with open(path) as f:
        return case, json.load(f)


def verdict(r):
    """Target and stability of one run. A run without its stability
    section did not measure stability and fails."""
    st = r.get("stability")
    target = all(r["improvement"][k] >= TARGET_DB for k in REGIONS)
    if not st:
        return target, False, "no stability section"
    lost = [k for k in REGIONS if st["worst_rise"][k] > MAX_LOSS_DB]
    stable = not lost and st["quarantined"] is None
    why = ", ".join(lost) + ("" if st["quarantined"] is None else f" quarantined at {st['quarantined']}")
    return target, stable, why


def counts(outcomes):
    c = {}
    for _, _, out in outcomes:
        if out not in ("UPDATE", "CONFIRM"):
            c[out] = c.get(out, 0) + 1
    return " ".join(f"{k}:{v}" for k, v in sorted(c.items())) or "-"


def table(results):
    head = ("%-18s" % "case" + "".join("%7s" % k for k in REGIONS) + " |"
            + "".join("%7s" % k for k in REGIONS) + " | quar  stab  fails in 16")
    lines = ["%-18s%28s |%28s |" % ("", "improvement at 16, dB", "worst rise 16..64, dB"), head]
    at16 = {k: [] for k in REGIONS}
    rise = {k: [] for k in REGIONS}
    stable_n = target_n = ran = 0
    for case, r in results:
        if r is None:
            lines.append("%-18s  did not run (counts as a failure)" % case_name(case))
            continue
        ran += 1
        target, stable, why = verdict(r)
        st = r.get("stability") or {}
        q = st.get("quarantined")
        lines.append("%-18s" % case_name(case)
                     + "".join("%7.2f" % r["improvement"][k] for k in REGIONS) + " |"
                     + "".join("%7.2f" % st["worst_rise"][k] if st else "    n/a" for k in REGIONS)
                     + " | %-5s %-5s %s" % ("-" if q is None else q, "pass" if stable else "FAIL",
                                           counts(r["outcomes"])))
        for k in REGIONS:
            at16[k].append(r["improvement"][k])
            if st:
                rise[k].append(st["worst_rise"][k])
        stable_n += stable
        target_n += target
    lines.append("")
    lines.append("%-18s" % "min / median / max" + "".join(
        "%7s" % k for k in REGIONS))
    for label, d in (("at 16, min", at16), ("at 16, median", at16), ("at 16, max", at16),
                     ("rise, min", rise), ("rise, median", rise), ("rise, max", rise)):
        fn = {"min": np.min, "median": np.median, "max": np.max}[label.split(", ")[1]]
        lines.append("%-18s" % label + "".join("%7.2f" % fn(d[k]) if d[k] else "    n/a"
                                              for k in REGIONS))
    total = len(results)
    lines.append(f"{ran} of {total} cases ran; target of {TARGET_DB} dB met in {target_n}; "
                 f"stability (rise <= {MAX_LOSS_DB} dB, no quarantine) met in {stable_n}")
    return "\n".join(lines), ran == total and stable_n == total and target_n == total


def main(argv=None):
    a = parse(argv)
    os.makedirs(a.out, exist_ok=True)
    with open(os.path.join(a.model, "closed_loop.py"), "rb") as f:
        digest = hashlib.sha256(f.read()).hexdigest()[:16]
    cases = list(itertools.product(a.carrier_seeds, a.seeds, a.start_slots, a.start_offsets))
    if a.table_only:
        results = []
        for c in cases:
            path = os.path.join(a.out, case_name(c), "results.json")
            if os.path.exists(path):
                with open(path) as f:
                    results.append((c, json.load(f)))
    else:
        for s in a.carrier_seeds:
            carrier_file(a, s)
        with ThreadPoolExecutor(max_workers=max(1, min(a.jobs, 2))) as pool:
            results = list(pool.map(lambda c: run_case(a, c), cases))
    text, passed = table(results)
    print(f"closed_loop.py sha256 {digest}; case c<carrier seed>_n<noise seed>_s<start slot>"
          f"_o<start offset, sub-band samples>; extra options: {' '.join(a.extra) or 'none'}")
    print(text)
    with open(os.path.join(a.out, "table.txt"), "w") as f:
        f.write(text + "\n")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
