import argparse
import glob
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SLACK = re.compile(r"^slack (\S+) (setup|hold) (-?[0-9]+\.[0-9]|none)$")
COUNT = re.compile(r"^(cells|macros|unrouted) ([0-9]+)$")
CLOCKS = re.compile(r"^clocks( \S+)+$")
CROSSING = re.compile(r"^crossing (\S+) (\S+) (\S+) (setup|hold) (-?[0-9]+\.[0-9]|none)$")
DRC_HEAD = re.compile(r"^\s*violation type: .+$")
DRC_BODY = re.compile(r"^\s*(srcs: .*|bbox = .*|congestion information: .*|)$")
DRC_PASS = re.compile(r"^\[INFO DRT-0199\]\s+Number of violations = ([0-9]+)\.$")
SYNTH_CELLS = re.compile(r"^\s*([0-9]+)\s+[0-9.]+(?:E[+-][0-9]+)?\s+cells$")
ELAPSED = re.compile(r"^Elapsed time: (?:([0-9]+):)?([0-9]+):([0-9.]+)\[h:\]min:sec\. "
                     r"CPU time: .* Peak memory: ([0-9]+)KB\.$")


class ReportError(Exception):
    pass


def read(path):
    try:
        return open(path, encoding="utf-8").read().splitlines()
    except OSError as err:
        raise ReportError(f"{path}: {err}") from err


def slack_value(path, number, value, what):
    if value == "none":
        raise ReportError(f"{path}:{number}: no timed path {what}")
    # A slack printed as -0.0 is still below zero.
    return -1e-3 if value == "-0.0" else float(value)


def parse_corners(path, want_clocks):
    slacks = {}
    counts = {}
    clocks = None
    crossings = {}
    for number, line in enumerate(read(path), 1):
        match = SLACK.match(line)
        if match:
            corner, check, value = match.groups()
            if (corner, check) in slacks:
                raise ReportError(f"{path}:{number}: second {check} slack at {corner}")
            slacks[corner, check] = slack_value(path, number, value, f"at {corner} {check}")
            continue
        match = COUNT.match(line)
        if match:
            if match.group(1) in counts:
                raise ReportError(f"{path}:{number}: second {match.group(1)} count")
            counts[match.group(1)] = int(match.group(2))
            continue
        if CLOCKS.match(line):
            if clocks is not None:
                raise ReportError(f"{path}:{number}: second clock list")
            clocks = line.split()[1:]
            continue
        match = CROSSING.match(line)
        if match:
            source, target, corner, check, value = match.groups()
            key = (source, target, corner, check)
            if key in crossings:
                raise ReportError(f"{path}:{number}: second {check} slack from {source} to {target} at {corner}")
            crossings[key] = slack_value(path, number, value, f"from {source} to {target} at {corner} {check}")
            continue
        raise ReportError(f"{path}:{number}: unparsed line {line!r}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise ReportError(f"{path}: no {check} slack at {corner}")
    for kind in ("cells", "macros", "unrouted"):
        if kind not in counts:
            raise ReportError(f"{path}: no {kind} count")
    # Every pair of clocks is timed both ways at every corner.
    if clocks is None:
        raise ReportError(f"{path}: no clock list")
    if sorted(clocks) != sorted(want_clocks):
        raise ReportError(f"{path}: clocks {' '.join(clocks)}, not {' '.join(want_clocks)}")
    pairs = [(a, b) for a in clocks for b in clocks if a != b]
    expected = {(a, b, corner, check) for a, b in pairs for corner in CORNERS for check in CHECKS}
    for key in sorted(expected - set(crossings)):
        raise ReportError(f"{path}: no {key[3]} slack from {key[0]} to {key[1]} at {key[2]}")
    for key in sorted(set(crossings) - expected):
        raise ReportError(f"{path}: crossing from {key[0]} to {key[1]} outside the clock list")
    return slacks, counts, crossings


def parse_drc(path):
    violations = 0
    for number, line in enumerate(read(path), 1):
        if DRC_HEAD.match(line):
            violations += 1
        elif not DRC_BODY.match(line):
            raise ReportError(f"{path}:{number}: unparsed line {line!r}")
    return violations


def parse_route_log(path):
    passes = [int(m.group(1)) for m in map(DRC_PASS.match, read(path)) if m]
    if not passes:
        raise ReportError(f"{path}: no violation count of a routing pass")
    return passes[-1]


def parse_synth_cells(path):
    # The first cell count is that of the unit itself.
    for line in read(path):
        match = SYNTH_CELLS.match(line)
        if match:
            return int(match.group(1))
    raise ReportError(f"{path}: no cell count")


def parse_run_time(logs):
    # Every step log of the flow ends with the time and memory of its step.
    paths = sorted(p for p in glob.glob(f"{logs}/*.log") if not p.endswith(".tmp.log"))
    if not paths:
        raise ReportError(f"{logs}: no step logs")
    seconds = 0.0
    peak = 0
    for path in paths:
        times = [m for m in map(ELAPSED.match, read(path)) if m]
        if len(times) != 1:
            raise ReportError(f"{path}: {len(times)} elapsed time lines")
        hours, minutes, secs, memory = times[0].groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak = max(peak, int(memory))
    return seconds, peak


def state_of(base, unit):
    # Last step reached and the violations after its last routing pass.
    logs = f"{base}/logs/asap7/{unit}/base"
    steps = sorted(os.path.basename(p)[:-4] for p in glob.glob(f"{logs}/*.log"))
    if not steps:
        return "not started"
    state = f"last step {steps[-1]}"
    for name in ("5_2_route.log", "5_2_route.tmp.log"):
        if os.path.exists(f"{logs}/{name}"):
            passes = [int(m.group(1)) for m in map(DRC_PASS.match, read(f"{logs}/{name}")) if m]
            if passes:
                state += f", {len(passes)} routing passes, {passes[-1]} violations after the last"
            break
    return state


def check_run(work, unit, clocks):
    base = f"{work}/{unit}"
    reports = f"{base}/reports/asap7/{unit}/base"
    logs = f"{base}/logs/asap7/{unit}/base"
    if not os.path.exists(f"{logs}/6_report.log"):
        raise ReportError(f"no final report ({state_of(base, unit)})")
    slacks, counts, crossings = parse_corners(f"{reports}/6_corners.rpt", clocks)
    counts["synth"] = parse_synth_cells(f"{reports}/synth_stat.txt")
    drc = parse_drc(f"{reports}/5_route_drc.rpt")
    last_pass = parse_route_log(f"{logs}/5_2_route.log")
    if last_pass != drc:
        raise ReportError(f"{unit}: {drc} violations in the report, {last_pass} after the last pass")
    counts["seconds"], counts["peak"] = parse_run_time(logs)
    misses = [f"{check} {corner} {slacks[corner, check]:+.1f} ps"
              for corner in CORNERS for check in CHECKS if slacks[corner, check] < 0]
    misses += [f"{check} {corner} from {source} to {target} {slack:+.1f} ps"
               for (source, target, corner, check), slack in sorted(crossings.items()) if slack < 0]
    if drc:
        misses.append(f"{drc} DRC violations")
    if counts["unrouted"]:
        misses.append(f"{counts['unrouted']} unrouted nets")
    return slacks, counts, crossings, drc, misses


def worst_crossing(crossings, check):
    values = [slack for key, slack in crossings.items() if key[3] == check]
    return f"{min(values):+.1f}" if values else "-"


def main():
    parser = argparse.ArgumentParser(description="Summary of the layout runs")
    parser.add_argument("--work", required=True)
    parser.add_argument("runs", nargs="+", help="unit:NAME=VALUE,...:CLOCK,...")
    args = parser.parse_args()

    head = ["unit", "parameters", "synth cells", "cells", "macros"]
    head += [f"{'WNS' if c == 'setup' else 'WHS'} {k}" for k in CORNERS for c in CHECKS]
    head += ["crossing WNS", "crossing WHS"]
    head += ["DRC", "unrouted", "minutes", "peak GB", "result"]
    rows = [head]
    failed = 0
    for run in args.runs:
        unit, params, clocks = run.split(":")
        params = params.replace(",", " ") or "-"
        try:
            slacks, counts, crossings, drc, misses = check_run(args.work, unit, clocks.split(","))
        except ReportError as err:
            rows.append([unit, params] + ["-"] * (len(head) - 3) + ["ERROR"])
            print(f"{unit}: {err}", file=sys.stderr)
            failed += 1
            continue
        row = [unit, params, str(counts["synth"]), str(counts["cells"]), str(counts["macros"])]
        row += [f"{slacks[k, c]:+.1f}" for k in CORNERS for c in CHECKS]
        row += [worst_crossing(crossings, c) for c in CHECKS]
        row += [str(drc), str(counts["unrouted"])]
        row += [f"{counts['seconds'] / 60:.0f}", f"{counts['peak'] / 1048576:.1f}"]
        row += ["FAIL" if misses else "PASS"]
        rows.append(row)
        if misses:
            print(f"{unit}: " + ", ".join(misses), file=sys.stderr)
            failed += 1

    widths = [max(len(row[i]) for row in rows) for i in range(len(head))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(f"{len(rows) - 1 - failed} of {len(rows) - 1} runs pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
