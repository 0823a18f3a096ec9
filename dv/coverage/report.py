#!/usr/bin/env python3
"""Merge the Verilator coverage of every test and report the RTL's lines, branches and cover points."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

STATUS_NAMES = ["ok", "rs_fail", "hdr_fail", "truncated"]
RATE_NAMES = ["1/2", "2/3", "3/4", "5/6", "7/8"]
REPORT_LINE = re.compile(r"report for burst \d+: ch \d+ status (\d+) rot (\d+) rate (\d+) rs (\d+) I (\d+)")


def parse_arguments():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--depth", type=int, required=True)
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--tests", nargs="*", default=[])
    parser.add_argument("--goal", type=float, default=90.0)
    return parser.parse_args()


def verdict(log):
    if not log.exists():
        return "no log"
    for line in log.read_text(errors="replace").splitlines():
        if line.startswith("PASS"):
            return "PASS"
        if line.startswith("FAIL"):
            return line
    return "no verdict"


def read_points(path):
    """Coverage points summed over instances, keyed by file, line, column, type and comment."""
    points = {}
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        ident = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields.get("t", ""), fields.get("o", ""))
        if ident not in points:
            points[ident] = {"count": 0, "span": span_lines(fields.get("S", ""))}
        points[ident]["count"] += int(count)
    return points


def span_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3:
            sys.exit(f"{path}:{number}: a pattern needs a file, a source pattern and a reason")
        rules.append({"file": parts[0], "source": re.compile(parts[1], re.DOTALL), "reason": parts[2],
                      "line": number, "hits": 0})
    return rules


class Sources:
    def __init__(self):
        self.cache = {}

    def text(self, name):
        if name not in self.cache:
            path = Path(name)
            self.cache[name] = path.read_text(errors="replace").splitlines() if path.exists() else []
        return self.cache[name]

    def line(self, name, number):
        text = self.text(name)
        return text[number - 1] if 0 < number <= len(text) else ""

    def header(self, name, number):
        """The first line of the function or task around a line, if there is one."""
        text = self.text(name)
        for index in range(min(number, len(text)) - 1, -1, -1):
            if SUBROUTINE_END.match(text[index]) and index != number - 1:
                return ""
            if SUBROUTINE_START.match(text[index]):
                return text[index]
        return ""


SUBROUTINE_START = re.compile(r"\s*(function|task)\b")
SUBROUTINE_END = re.compile(r"\s*end(function|task)\b")


def excluded_by(rules, sources, ident, span):
    """A pattern matches the point's line and span, or the header of the function around it."""
    name, line = ident[0], ident[1]
    text = "\n".join(sources.line(name, number) for number in [line] + sorted(span - {line}))
    for rule in rules:
        if not fnmatch.fnmatch(name, rule["file"]):
            continue
        if rule["source"].search(text) or rule["source"].search(sources.header(name, line)):
            rule["hits"] += 1
            return rule
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def uncovered_regions(lines_by_file, sources):
    """Runs of uncovered lines, bridging lines that carry no coverage point, largest first."""
    regions = []
    for name, lines in lines_by_file.items():
        run = []
        for number in sorted(lines) + [None]:
            if number is not None and not lines[number]:
                run.append(number)
                continue
            if run:
                regions.append((len(run), name, run[0], run[-1], sources.line(name, run[0]).strip()))
            run = []
    return sorted(regions, key=lambda region: (-region[0], region[1], region[2]))


def main():
    args = parse_arguments()
    out = args.out
    failures = []

    # Test verdicts and coverage files
    runs = [(f"unit {unit}", out / "unit" / unit) for unit in args.units]
    runs += [(f"top {test}", out / "tests" / test) for test in args.tests]
    data_files = []
    passed = set()
    print("Tests")
    for name, folder in runs:
        result = verdict(folder / "sim.log")
        data = folder / "coverage.dat"
        if data.exists():
            data_files.append(str(data))
        else:
            result += ", no coverage data"
        if result == "PASS":
            passed.add(name)
        else:
            failures.append(f"{name}: {result}")
        print(f"  {name:24s} {result}")

    if not data_files:
        print("FAIL coverage: no coverage data")
        return 1

    # Merge
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + data_files, check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1", str(merged)],
                   check=True, stdout=subprocess.DEVNULL)
    points = read_points(merged)
    rules = read_exclusions(args.exclusions)
    sources = Sources()

    # Line and branch figures per unit
    unit_lines = defaultdict(lambda: defaultdict(dict))
    unit_branches = defaultdict(lambda: [0, 0])
    excluded_points = defaultdict(int)
    excluded_listing = []
    covers = []
    for ident, point in sorted(points.items()):
        name, line, _, kind, comment = ident
        if kind == "user":
            covers.append((ident, point))
            continue
        if not name.startswith("rtl/") or name.startswith("rtl/chk/"):
            continue
        unit = name.split("/")[1]
        rule = excluded_by(rules, sources, ident, point["span"])
        if rule:
            excluded_points[unit] += 1
            excluded_listing.append(f"{name}:{line} {comment} count {point['count']}, exclusion line {rule['line']}")
            continue
        hit = point["count"] > 0
        for number in point["span"]:
            file_lines = unit_lines[unit][name]
            file_lines[number] = file_lines.get(number, False) or hit
        if comment != "block":
            unit_branches[unit][0] += hit
            unit_branches[unit][1] += 1

    print()
    print(f"RTL coverage against {args.goal:.0f} %")
    print(f"  {'unit':8s} {'lines':>16s} {'branches':>16s} {'excluded':>9s}")
    totals = [0, 0, 0, 0, 0]
    short = []
    for unit in sorted(set(unit_lines) | set(unit_branches)):
        lines = [hit for file_lines in unit_lines[unit].values() for hit in file_lines.values()]
        line_hit, line_total = sum(lines), len(lines)
        branch_hit, branch_total = unit_branches[unit]
        line_percent = percent(line_hit, line_total)
        branch_percent = percent(branch_hit, branch_total)
        mark = ""
        if line_percent < args.goal or branch_percent < args.goal:
            short.append(unit)
            mark = "  short"
        print(f"  {unit:8s} {line_hit:5d}/{line_total:5d} {line_percent:5.1f} % {branch_hit:5d}/{branch_total:5d} "
              f"{branch_percent:5.1f} % {excluded_points[unit]:9d}{mark}")
        for index, value in enumerate([line_hit, line_total, branch_hit, branch_total, excluded_points[unit]]):
            totals[index] += value
    print(f"  {'total':8s} {totals[0]:5d}/{totals[1]:5d} {percent(totals[0], totals[1]):5.1f} % "
          f"{totals[2]:5d}/{totals[3]:5d} {percent(totals[2], totals[3]):5.1f} % {totals[4]:9d}")
    if short:
        failures.append("below the goal: " + ", ".join(short))

    (out / "excluded.txt").write_text("".join(entry + "\n" for entry in excluded_listing))
    for rule in rules:
        if rule["hits"] == 0:
            print(f"  note: exclusion on line {rule['line']} matches no coverage point")

    # Least-covered regions
    all_lines = {}
    for unit in unit_lines:
        all_lines.update(unit_lines[unit])
    regions = uncovered_regions(all_lines, sources)
    with open(out / "uncovered.txt", "w") as listing:
        for size, name, first, last, text in regions:
            listing.write(f"{name}:{first}-{last} {size} {'line' if size == 1 else 'lines'}  {text}\n")
    print()
    print(f"Largest uncovered regions ({len(regions)} in all, listed in {out / 'uncovered.txt'})")
    for size, name, first, last, text in regions[:20]:
        print(f"  {name}:{first}-{last} ({size} {'line' if size == 1 else 'lines'}) {text[:60]}")

    # Cover properties
    print()
    print("Cover properties")
    for ident, point in covers:
        name, line = ident[0], ident[1]
        label = ident[4] if ident[4] != "cover" else sources.line(name, line).strip()
        if point["count"] == 0:
            failures.append(f"cover point {name}:{line} never hit")
        print(f"  {name + ':' + str(line):40s} {point['count']:8d}  {label[:60]}")

    # Test plan cover points from the scoreboard's report lines
    seen = defaultdict(set)
    for name, folder in runs:
        if not name.startswith("top ") or name not in passed:
            continue
        for match in REPORT_LINE.finditer((folder / "sim.log").read_text(errors="replace")):
            status, rotation, rate, rs_code, depth = (int(value) for value in match.groups())
            seen["status"].add(status)
            seen["rotation"].add(rotation)
            seen["inner rate"].add(rate)
            seen["RS code"].add(rs_code)
            if status <= 1:
                seen["interleave depth"].add(depth)
    wanted = {
        "status": dict(enumerate(STATUS_NAMES)),
        "rotation": {turn: f"{90 * turn}" for turn in range(4)},
        "inner rate": dict(enumerate(RATE_NAMES)),
        "RS code": {0: "RS(255,223)", 1: "RS(255,239)"},
        "interleave depth": {depth: str(depth) for depth in range(1, args.depth + 1)},
    }
    print()
    print("Test plan cover points (reports of passing top-level tests)")
    for group, bins in wanted.items():
        missing = [label for value, label in bins.items() if value not in seen[group]]
        state = "all seen" if not missing else "missing " + ", ".join(missing)
        if missing:
            failures.append(f"{group} {', '.join(missing)} never reported")
        print(f"  {group:18s} {state}")
    for test, what in [("reset", "sample and register access after reset"), ("pps", "PPS edge inside a burst")]:
        state = "seen" if f"top {test}" in passed else "not seen"
        if state != "seen":
            failures.append(f"{what} not covered, test {test} did not pass")
        print(f"  {what:40s} {state} (test {test})")

    print()
    if failures:
        print("FAIL coverage: " + "; ".join(failures))
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
