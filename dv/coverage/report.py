#!/usr/bin/env python3
import argparse
import glob
import os
import re
import sys

BRANCH_ARMS = {"if", "else", "elsif", "case"}
RTL_FILE = re.compile(r"^rtl/[^/]+\.v$")
COVER_LINE = re.compile(r"^COVER (\S+) (\d+)( \(required\))?$")


class Fail(Exception):
    pass


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


# COVERAGE DATA
def read_data(path):
    if not os.path.isfile(path):
        raise Fail(f"{path}: missing")
    points = {}
    with open(path, encoding="utf-8", errors="strict") as handle:
        header = handle.readline().rstrip("\n")
        if not header.startswith("# SystemC::Coverage-"):
            raise Fail(f"{path}: not a Verilator coverage file")
        for number, text in enumerate(handle, 2):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise Fail(f"{path}:{number}: unparsed line")
            fields = match.group(1).split("\x01")[1:]
            keys = dict(field.split("\x02", 1) for field in fields)
            if not {"f", "l", "page"} <= keys.keys():
                raise Fail(f"{path}:{number}: point without file, line or page")
            kind = keys["page"].split("/")[0]
            key = (keys["f"], int(keys["l"]), keys.get("n", ""), kind, keys.get("o", ""))
            point = points.setdefault(key, {"count": 0, "lines": set(), "hier": keys.get("h", "")})
            point["count"] += int(match.group(2))
            point["lines"] |= parse_lines(keys.get("S", ""))
    return points


# EXCLUSIONS
def read_exclusions(path):
    rules = []
    if not os.path.isfile(path):
        raise Fail(f"{path}: missing")
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r'(\S+)\s+(lines|function|task|match|cover)\s+("[^"]+"|\S+)\s+(\S.*)', text)
            if not match:
                raise Fail(f"{path}:{number}: expected <file> lines|function|task|match|cover <what> <reason>")
            rules.append({"file": match.group(1), "kind": match.group(2),
                          "what": match.group(3).strip('"'), "reason": match.group(4),
                          "where": f"{path}:{number}"})
    return rules


def rule_lines(rule):
    if not os.path.isfile(rule["file"]):
        raise Fail(f"{rule['where']}: {rule['file']} does not exist")
    if rule["kind"] == "lines":
        if not re.fullmatch(r"\d+(-\d+)?", rule["what"]):
            raise Fail(f"{rule['where']}: bad line range {rule['what']}")
        return parse_lines(rule["what"])
    with open(rule["file"], encoding="utf-8") as handle:
        source = handle.read().splitlines()
    if rule["kind"] == "match":
        lines = {n for n, text in enumerate(source, 1) if rule["what"] in text}
        if not lines:
            raise Fail(f"{rule['where']}: no line of {rule['file']} contains {rule['what']}")
        return lines
    start = re.compile(rf"^\s*{rule['kind']}\b.*\b{re.escape(rule['what'])}\b")
    end = re.compile(rf"^\s*end{rule['kind']}\b")
    for first, text in enumerate(source, 1):
        if start.match(text):
            for last in range(first, len(source) + 1):
                if end.match(source[last - 1]):
                    return set(range(first, last + 1))
    raise Fail(f"{rule['where']}: {rule['kind']} {rule['what']} not found in {rule['file']}")


# PER-FILE FIGURES
def score(points, rules, problems):
    files = {}
    for (name, line, _, kind, comment), point in points.items():
        if not RTL_FILE.match(name) or kind not in ("v_line", "v_branch"):
            continue
        entry = files.setdefault(name, {"lines": {}, "branches": []})
        for covered_line in point["lines"]:
            entry["lines"][covered_line] = entry["lines"].get(covered_line, 0) + point["count"]
        if kind == "v_branch" or comment in BRANCH_ARMS:
            entry["branches"].append((line, comment, point["count"]))

    excluded = {}
    for rule in rules:
        if rule["kind"] == "cover":
            continue
        lines = rule_lines(rule)
        entry = files.get(rule["file"])
        if entry is None:
            rule["effect"] = "file not in the data"
            continue
        hit_lines = sorted(n for n in lines if entry["lines"].get(n, 0) > 0)
        hit_arms = [b for b in entry["branches"] if b[0] in lines and b[2] > 0]
        if hit_lines or hit_arms:
            problems.append(f"exclusion {rule['where']} covers code that was reached "
                            f"(lines {compress(hit_lines) or '-'}, {len(hit_arms)} branches)")
        counted = [n for n in lines if n in entry["lines"]]
        arms = [b for b in entry["branches"] if b[0] in lines]
        if not counted and not arms:
            problems.append(f"exclusion {rule['where']} matches no coverage point")
        rule["effect"] = f"{len(counted)} lines, {len(arms)} branches"
        excluded.setdefault(rule["file"], set()).update(lines)

    for name, entry in files.items():
        drop = excluded.get(name, set())
        entry["lines"] = {n: c for n, c in entry["lines"].items() if n not in drop}
        entry["branches"] = [b for b in entry["branches"] if b[0] not in drop]
    return files


def compress(numbers):
    ranges = []
    for n in sorted(numbers):
        if ranges and n == ranges[-1][1] + 1:
            ranges[-1][1] = n
        else:
            ranges.append([n, n])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in ranges)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# A build without coverage (a mutant copy, a build made by hand) says nothing
# about which files the coverage builds compiled.
def instrumented(folder):
    for classes in glob.glob(os.path.join(folder, "*_classes.mk")):
        with open(classes, encoding="utf-8") as handle:
            if re.search(r"^VM_COVERAGE\s*=\s*1\s*$", handle.read(), re.M):
                return True
    return False


# TEST RESULTS AND COVER POINTS
def read_results(path, logs, known_fail, out, problems):
    if not os.path.isfile(path):
        raise Fail(f"{path}: missing")
    passed = []
    with open(path, encoding="utf-8") as handle:
        rows = [line.split() for line in handle if line.strip()]
    for row in rows:
        if len(row) != 2:
            raise Fail(f"{path}: unparsed line {' '.join(row)}")
        status, test = row
        if status == "0":
            if not os.path.isfile(os.path.join(logs, f"{test}.dat")):
                problems.append(f"{test} passed but left no coverage data")
            passed.append(test)
        elif status == "none":
            out.append(f"  {test}: not run, no data")
            problems.append(f"{test} was not run")
        elif test in known_fail:
            out.append(f"  {test}: known failure (exit {status}), data not merged")
        else:
            out.append(f"  {test}: FAILED (exit {status}), data not merged")
            problems.append(f"{test} failed under coverage, see {logs}/{test}.log")
    return passed, len(rows)


def read_cover_points(passed, logs):
    points = {}
    for test in passed:
        log = os.path.join(logs, f"{test}.log")
        if not os.path.isfile(log):
            continue
        with open(log, encoding="utf-8", errors="replace") as handle:
            for text in handle:
                match = COVER_LINE.match(text.strip())
                if not match:
                    continue
                name, count = match.group(1), int(match.group(2))
                point = points.setdefault(name, {"hits": 0, "runs": 0, "hit_runs": 0, "required": 0})
                point["hits"] += count
                point["runs"] += 1
                point["hit_runs"] += count > 0
                point["required"] += match.group(3) is not None
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--builds", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--goal", type=float, required=True)
    parser.add_argument("--known-fail", default="")
    parser.add_argument("--known-miss", default="")
    parser.add_argument("--worst", type=int, default=5)
    parser.add_argument("--out", required=True)
    parser.add_argument("--holes", default="")
    args = parser.parse_args()

    out = []
    problems = []
    try:
        points = read_data(args.data)
        rules = read_exclusions(args.exclude)
        files = score(points, rules, problems)
        failed = []
        passed, runs = read_results(args.results, args.logs, set(args.known_fail.split()),
                                    failed, problems)
    except (Fail, OSError, UnicodeDecodeError, ValueError) as error:
        print(f"coverage report: {error}", file=sys.stderr)
        return 1

    # Files that no coverage build compiled
    built = set()
    for deps in glob.glob(os.path.join(args.builds, "**", "*__ver.d"), recursive=True):
        if f"{os.sep}mutants{os.sep}" in deps or not instrumented(os.path.dirname(deps)):
            continue
        with open(deps, encoding="utf-8") as handle:
            built.update(re.findall(r"(?<![\w/.])(rtl/[^\s/]+\.v)\b", handle.read()))
    if not built:
        problems.append("no dependency file found under the coverage builds")
    on_disk = sorted(glob.glob("rtl/*.v"))
    missing = [name for name in on_disk if name not in built]
    for name in missing:
        problems.append(f"{name} is built by no test")

    # Per-file table
    out.append(f"{'file':34} {'lines':>15} {'%':>6} {'branches':>13} {'%':>6}")
    line_hit = line_all = arm_hit = arm_all = 0
    rows = []
    for name in on_disk:
        entry = files.get(name)
        if entry is None:
            if name not in missing:
                problems.append(f"{name} is compiled but has no coverage point in any build")
            note = "built by no test" if name in missing else "no point"
            out.append(f"{name:34} {note:>15}")
            continue
        lines_total = len(entry["lines"])
        lines_hit = sum(1 for c in entry["lines"].values() if c > 0)
        arms_total = len(entry["branches"])
        arms_hit = sum(1 for b in entry["branches"] if b[2] > 0)
        line_hit += lines_hit
        line_all += lines_total
        arm_hit += arms_hit
        arm_all += arms_total
        rows.append((percent(lines_hit, lines_total), name, entry))
        out.append(f"{name:34} {lines_hit:>7}/{lines_total:<7} {percent(lines_hit, lines_total):6.1f} "
                   f"{arms_hit:>6}/{arms_total:<6} {percent(arms_hit, arms_total):6.1f}")
    for name in sorted(set(files) - set(on_disk)):
        out.append(f"{name:34} {'not on disk':>15}  (data of an older version, not counted)")
    line_total = percent(line_hit, line_all)
    arm_total = percent(arm_hit, arm_all)
    out.append(f"{'total':34} {line_hit:>7}/{line_all:<7} {line_total:6.1f} "
               f"{arm_hit:>6}/{arm_all:<6} {arm_total:6.1f}")
    out.append(f"goal {args.goal:.0f}% of lines and of branches")
    if line_all == 0:
        problems.append("no RTL line in the data")
    # A figure listed as a known miss passes under the goal, and fails once
    # it reaches the goal, like a known failure that passes.
    known_miss = set(args.known_miss.split())
    for figure in sorted(known_miss - {"line", "branch"}):
        problems.append(f"known miss {figure} is neither line nor branch")
    for figure, value in (("line", line_total), ("branch", arm_total)):
        if value < args.goal and figure in known_miss:
            out.append(f"KNOWN MISS {figure} {value:.1f} % < {args.goal:.0f} %")
        elif value < args.goal:
            problems.append(f"{figure} coverage {value:.1f}% is under {args.goal:.0f}%")
        elif figure in known_miss:
            problems.append(f"{figure} coverage {value:.1f}% reaches the goal but is listed as a known miss")

    # Tests
    out.append("")
    out.append(f"tests: {len(passed)} of {runs} runs passed and were merged")
    out.extend(failed)

    # Exclusions
    line_rules = [rule for rule in rules if rule["kind"] != "cover"]
    out.append("")
    out.append(f"exclusions ({len(line_rules)}):")
    for rule in line_rules:
        out.append(f"  {rule['file']} {rule['kind']} {rule['what']} ({rule['effect']}): {rule['reason']}")

    # Cover points that are known to be missed, each with its reason
    missed_rules = {}
    for rule in rules:
        if rule["kind"] != "cover":
            continue
        if not os.path.isfile(rule["file"]):
            problems.append(f"{rule['where']}: {rule['file']} does not exist")
        missed_rules[rule["what"]] = rule

    def status(name, hits):
        rule = missed_rules.get(name)
        if hits > 0:
            if rule is not None:
                problems.append(f"{rule['where']}: cover point {name} was hit, so its listing as missed is wrong")
            return "hit"
        if rule is None:
            return "MISSED"
        rule["seen"] = True
        return "missed, listed"

    # Cover points of the test plan
    cover = read_cover_points(passed, args.logs)
    out.append("")
    if not cover:
        out.append("cover points: no passing run printed any")
        problems.append("no cover point was reported by a passing run")
    else:
        out.append(f"{'cover point':30} {'hits':>10} {'runs hit':>9} {'required by':>12}  status")
        for name, point in cover.items():
            state = status(name, point["hits"])
            out.append(f"{name:30} {point['hits']:>10} {point['hit_runs']:>4}/{point['runs']:<4} "
                       f"{point['required']:>12}  {state}")
            if state == "MISSED":
                problems.append(f"cover point {name} was never hit")

    # Cover properties of the checkers, summed over their instances
    user = {}
    for (name, line, _, kind, comment), point in points.items():
        if kind != "v_user":
            continue
        label = comment or f"line {line}"
        entry = user.setdefault((name, line, label), 0)
        user[(name, line, label)] = entry + point["count"]
    out.append("")
    if not user:
        out.append("cover properties: none in the data")
        problems.append("no cover property in the coverage data")
    else:
        out.append("cover properties:")
        for (name, line, label), count in sorted(user.items()):
            state = status(label, count)
            out.append(f"  {name}:{line} {label} {count} {state}")
            if state == "MISSED":
                problems.append(f"cover property {label} ({name}:{line}) was never hit")
    for name, rule in missed_rules.items():
        if name not in cover and name not in {label for _, _, label in user}:
            problems.append(f"{rule['where']}: no cover point or property is named {name}")
    listed = [rule for rule in missed_rules.values() if rule.get("seen")]
    if listed:
        out.append("")
        out.append("cover points listed as missed:")
        for rule in listed:
            out.append(f"  {rule['what']}: {rule['reason']}")

    # Every hole, to its own file
    if args.holes:
        holes = []
        for name in on_disk:
            entry = files.get(name)
            if entry is None:
                continue
            lines = sorted(n for n, c in entry["lines"].items() if c == 0)
            arms = sorted((b[0], b[1]) for b in entry["branches"] if b[2] == 0)
            if not lines and not arms:
                continue
            with open(name, encoding="utf-8") as handle:
                source = handle.read().splitlines()
            holes.append(f"{name}: lines never run {compress(lines) or '-'}")
            for number in lines:
                text = source[number - 1].strip() if number <= len(source) else "(past the end of the file)"
                holes.append(f"  {number:5} {text[:100]}")
            holes.append(f"{name}: branches never taken " + " ".join(f"{n}:{o}" for n, o in arms))
            holes.append("")
        with open(args.holes, "w", encoding="utf-8") as handle:
            handle.write("\n".join(holes))

    # Uncovered code of the worst files
    start = os.path.join(args.logs, "start")
    started = os.path.getmtime(start) if os.path.isfile(start) else None
    for _, name, entry in sorted(rows)[:args.worst]:
        lines = sorted(n for n, c in entry["lines"].items() if c == 0)
        arms = sorted((b[0], b[1]) for b in entry["branches"] if b[2] == 0)
        if not lines and not arms:
            continue
        with open(name, encoding="utf-8") as handle:
            source = handle.read().splitlines()
        out.append("")
        out.append(f"{name}: lines never run {compress(lines)}")
        if started is not None and os.path.getmtime(name) > started:
            out.append(f"  (the file changed after the run started, so the text below may not match)")
        for number in lines:
            text = source[number - 1].strip() if number <= len(source) else "(past the end of the file)"
            out.append(f"  {number:5} {text[:90]}")
        out.append(f"{name}: branches never taken " + " ".join(f"{n}:{o}" for n, o in arms))

    out.append("")
    out.extend(f"FAIL {problem}" for problem in problems)
    out.append("coverage: " + ("FAILED" if problems else "PASSED"))
    report = "\n".join(out) + "\n"
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write(report)
    sys.stdout.write(report)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
