import argparse
import re
import sys

NUMBER = r"(?:[0-9.]+(?:E[+-]?[0-9]+)?)"
COUNT_KINDS = (
    "wires|wire bits|public wires|public wire bits|ports|port bits|"
    "memories|memory bits|processes|submodules|cells"
)
STAT_SKIP = [
    re.compile(r"^Found gzip magic in file .*, decompressing using zlib\.$"),
    re.compile(r"^[0-9.]+ Printing statistics\.$"),
    re.compile(r"^\s*\+-+(Local|Count|Area).*$"),
    re.compile(r"^\s*\|\s*(\+-.*|\|\s*)?$"),
    re.compile(r"^\s*of which used for sequential elements: .*$"),
]
HEADER = re.compile(r"^=== (.+) ===$")
COUNT = re.compile(r"^\s*([0-9]+|-)\s+(?:-|" + NUMBER + r")\s+(" + COUNT_KINDS + r")$")
ITEM = re.compile(r"^\s*([0-9]+)\s+(-|" + NUMBER + r")\s+(\S+)$")
UNKNOWN_AREA = re.compile(r"^\s*Area for cell type \\?(\S+) is unknown!$")
AREA = re.compile(r"^\s*Chip area for (top )?module '\\?(.+)': (" + NUMBER + r")$")


class ReportError(Exception):
    pass


def parse_stat(path):
    """Return local cell counts, submodule instances, black boxes and the hierarchy total."""
    try:
        lines = open(path, encoding="utf-8").read().splitlines()
    except OSError as err:
        raise ReportError(f"{path}: {err}") from err

    local = {}
    subs = {}
    boxes = {}
    hier_total = None
    section = None
    in_hier = False
    after = None

    for number, line in enumerate(lines, 1):
        if not line.strip() or any(p.match(line) for p in STAT_SKIP):
            continue
        match = HEADER.match(line)
        if match:
            section = match.group(1)
            in_hier = section == "design hierarchy"
            if not in_hier:
                local[section] = 0
                subs[section] = {}
                boxes[section] = {}
            after = None
            continue
        if section is None:
            raise ReportError(f"{path}:{number}: text before the first section: {line!r}")

        match = COUNT.match(line)
        if match:
            count, kind = match.groups()
            after = kind
            if kind == "cells" and count != "-":
                if in_hier:
                    if hier_total is None:
                        hier_total = int(count)
                else:
                    local[section] = int(count)
            continue

        match = AREA.match(line) or UNKNOWN_AREA.match(line)
        if match:
            after = None
            continue

        match = ITEM.match(line)
        if match:
            count, area, name = match.groups()
            if in_hier:
                continue
            if after == "submodules":
                subs[section][name] = subs[section].get(name, 0) + int(count)
            elif after == "cells" and area == "-":
                boxes[section][name] = boxes[section].get(name, 0) + int(count)
            elif after != "cells":
                raise ReportError(f"{path}:{number}: item outside a cell or submodule list: {line!r}")
            continue

        raise ReportError(f"{path}:{number}: unrecognized line: {line!r}")

    if not local:
        raise ReportError(f"{path}: no module section")
    return local, subs, boxes, hier_total


def block_cells(path, top, blocks):
    """Cells of one run without its black boxes, and the black-box instances."""
    local, subs, boxes, hier_total = parse_stat(path)
    if top not in local:
        raise ReportError(f"{path}: no section for the top module {top}")

    # Instances of every module below the top
    count = {top: 1}
    order = [top]
    for name in order:
        if len(order) > 10000:
            raise ReportError(f"{path}: module hierarchy too deep at {name}")
        for sub, n in subs[name].items():
            if sub not in local:
                raise ReportError(f"{path}: submodule {sub} has no section of its own")
            if sub not in count:
                order.append(sub)
            count[sub] = count.get(sub, 0) + n * count[name]
    if hier_total is not None and hier_total != sum(count[m] * local[m] for m in count):
        raise ReportError(f"{path}: hierarchy total {hier_total} differs from the sum of the sections")

    parts = {}
    own = 0
    for name, n in count.items():
        own += n * (local[name] - sum(boxes[name].values()))
        for box, k in boxes[name].items():
            if box not in blocks:
                raise ReportError(f"{path}: black box {box} is not a part of {top}")
            parts[box] = parts.get(box, 0) + n * k
    return own, parts


def parse_sta(path, clocks, errors):
    """Return what the summary holds and append every problem to errors."""
    try:
        lines = open(path, encoding="utf-8").read().splitlines()
    except OSError as err:
        raise ReportError(f"{path}: {err}") from err

    worst = {}
    failing = {}
    groups = []
    checks = []
    ended = False
    for number, line in enumerate(lines, 1):
        words = line.split()
        if ended:
            raise ReportError(f"{path}:{number}: text after the end line")
        if words == ["end"]:
            ended = True
        elif len(words) == 3 and words[0] == "check" and words[1].isdigit():
            checks.append((int(words[1]), words[2].replace("_", " ")))
        elif len(words) == 2 and words[0] == "missing":
            errors.append(f"{path}: clock {words[1]} is not defined by the SDC")
        elif len(words) == 3 and words[0] == "worst":
            if words[2] == "none":
                errors.append(f"{path}: clock {words[1]} has no timed path")
            else:
                worst[words[1]] = float(words[2])
        elif len(words) == 3 and words[0] == "failing" and words[2].isdigit():
            failing[words[1]] = int(words[2])
        elif len(words) == 5 and words[0] == "group":
            groups.append((words[1], float(words[2]), words[3], words[4]))
        else:
            raise ReportError(f"{path}:{number}: unrecognized line: {line!r}")

    if not ended:
        raise ReportError(f"{path}: summary is incomplete (no end line)")
    for clock in sorted(set(clocks) | set(worst)):
        if clock in worst and clock not in failing:
            errors.append(f"{path}: no failing-endpoint count for clock {clock}")
        if clock not in worst and not any(clock in e for e in errors):
            errors.append(f"{path}: no worst slack for clock {clock}")
    return worst, failing, groups, checks


ELAPSED = re.compile(r"^Elapsed time: ([0-9:.]+)\[h:\]min:sec\. .* Peak memory: ([0-9]+)KB\.$")
STA_TIME = re.compile(r"^sta ([0-9.]+) s ([0-9]+) KB$")


def seconds(text):
    value = 0.0
    for field in text.split(":"):
        value = value * 60 + float(field)
    return value


def run_cost(paths, pattern):
    """Wall time in seconds and peak memory in KB over the steps of one run."""
    wall = 0.0
    memory = 0
    for path in paths:
        try:
            lines = open(path, encoding="utf-8", errors="replace").read().splitlines()
        except OSError as err:
            raise ReportError(f"{path}: {err}") from err
        found = [m for m in map(pattern.match, lines) if m]
        if not found:
            raise ReportError(f"{path}: no elapsed time")
        wall += seconds(found[-1].group(1))
        memory = max(memory, int(found[-1].group(2)))
    return wall, memory


def main():
    parser = argparse.ArgumentParser(
        description="Cells per block and worst slack per clock from a synthesis run."
    )
    parser.add_argument("--top", required=True)
    parser.add_argument("--clocks", nargs="+", required=True)
    parser.add_argument("--stat", help="one run: the flow's synth_stat.txt")
    parser.add_argument("--sta", help="one run: the timing summary")
    parser.add_argument("--work", help="bottom-up runs: the work folder of make synth")
    parser.add_argument("--blocks", nargs="*", default=[], help="bottom-up runs: blocks, bottom up")
    parser.add_argument(
        "--parts", nargs="*", default=[], help="bottom-up runs: block=part,part for each block"
    )
    parser.add_argument("--groups", type=int, default=30, help="failing register groups to list")
    args = parser.parse_args()
    if bool(args.work) == bool(args.stat and args.sta) or (args.work and (args.stat or args.sta)):
        parser.error("give either --work or both --stat and --sta")

    names = args.blocks + [args.top]
    allowed = {}
    for item in args.parts:
        name, _, parts = item.partition("=")
        allowed[name] = [p for p in parts.split(",") if p]
        if name not in names or any(p not in names[: names.index(name)] for p in allowed[name]):
            parser.error(f"--parts {item}: a block and parts listed before it are needed")
    errors = []
    runs = {}
    try:
        for name in names:
            if args.work:
                logs = f"{args.work}/logs/asap7/{name}/full"
                stat = f"{args.work}/reports/asap7/{name}/full/synth_stat.txt"
                sta = f"{args.work}/out/{name}.sum"
                synth_cost = run_cost(
                    [f"{logs}/1_1_yosys_canonicalize.log", f"{logs}/1_2_yosys.log"], ELAPSED
                )
                sta_cost = run_cost([f"{args.work}/out/{name}.sta.time"], STA_TIME)
            else:
                stat, sta, synth_cost, sta_cost = args.stat, args.sta, None, None
            own, parts = block_cells(stat, name, allowed.get(name, names[: names.index(name)]))
            clocks = args.clocks if name == args.top else []
            worst, failing, groups, checks = parse_sta(sta, clocks, errors)
            if not worst:
                errors.append(f"{sta}: no clock was timed")
            runs[name] = (own, parts, synth_cost, sta_cost, worst, failing, groups, checks)
    except ReportError as err:
        print(f"report: {err}", file=sys.stderr)
        return 1

    # CELLS AND INSTANCES
    total = {}
    for name in names:
        own, parts = runs[name][:2]
        total[name] = own + sum(n * total[part] for part, n in parts.items())
    instances = {args.top: 1}
    for name in reversed(names):
        for part, n in runs[name][1].items():
            instances[part] = instances.get(part, 0) + n * instances.get(name, 0)
    for name in names:
        if not instances.get(name):
            errors.append(f"block {name} is not instantiated below {args.top}")

    # TABLE PER BLOCK
    header = f"{'block':16s} {'inst':>4s} {'own cells':>10s} {'with parts':>10s}"
    header += f" {'synth':>8s} {'GB':>5s} {'sta':>6s} {'GB':>5s}"
    header += "".join(f" {c:>9s}" for c in args.clocks)
    print(header)
    for name in names:
        own, _, synth_cost, sta_cost, worst, failing = runs[name][:6]
        line = f"{name:16s} {instances.get(name, 0):4d} {own:10d} {total[name]:10d}"
        for cost, width in ((synth_cost, 8), (sta_cost, 6)):
            if cost:
                line += f" {cost[0] / 60:{width - 3}.1f}min {cost[1] / 1048576:5.1f}"
            else:
                line += f" {'-':>{width}s} {'-':>5s}"
        line += "".join(f" {worst[c]:9.1f}" if c in worst else f" {'-':>9s}" for c in args.clocks)
        print(line)
    print(f"cells {args.top} {total[args.top]}")

    # TIMING
    for name in names:
        for count, what in runs[name][7]:
            print(f"sta check {name}: {count} {what}")
    everywhere = {}
    for name in names:
        worst, failing = runs[name][4:6]
        for clock, slack in worst.items():
            if clock not in args.clocks:
                errors.append(f"{name}: clock {clock} is not one of {' '.join(args.clocks)}")
            elif clock not in everywhere or slack < everywhere[clock][0]:
                everywhere[clock] = (slack, name)
    for clock in args.clocks:
        if clock not in everywhere:
            errors.append(f"clock {clock} has no timed path in any run")
            continue
        slack, name = everywhere[clock]
        count = sum(runs[n][5].get(clock, 0) for n in names)
        print(f"worst slack {clock} {slack:.1f} ps in {name}, failing endpoints {count}")
    failing_groups = [(g[1], n, g) for n in names for g in runs[n][6]]
    for slack, name, (clock, _, group, start) in sorted(failing_groups)[: args.groups]:
        print(f"  {clock} {slack:8.1f}  {name}/{group}  from {start}")

    if errors:
        for error in errors:
            print(f"report: {error}", file=sys.stderr)
        return 1
    if any(slack < 0 for slack, _ in everywhere.values()):
        print("report: negative setup slack", file=sys.stderr)
        return 3
    return 0


if __name__ == "__main__":
    sys.exit(main())
