#!/usr/bin/env python3
"""Verdicts of top-level tests and model comparisons, held to the known-issue list."""
import argparse
import os
import re
import sys
from collections import Counter

LIST = os.path.join(os.path.dirname(os.path.abspath(__file__)), "tests", "known_issues.txt")
ENTRY = re.compile(r"(\S+)((?:\s+\[[^\]]+\])*)\s+(\S.*)")
ERROR = re.compile(r"ERROR @\d+(?: \[([^\]]+)\])?: (.*)")
ERROR_COUNT = re.compile(r"(?:^|, )(\d+) errors$")
DISAGREEMENT = re.compile(r"\s+burst (\d+) rate .*: block .*, model ")


def read_list(path):
    """Expected keys of every listed test, from all of its lines"""
    expected = {}
    problems = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            match = ENTRY.fullmatch(line.strip())
            keys = re.findall(r"\[([^\]]+)\]", match.group(2)) if match else []
            if not keys:
                problems.append(f"line {number} needs a test name, at least one [key] and a reason")
                continue
            expected.setdefault(match.group(1), Counter()).update(keys)
    return expected, problems


def verdict_line(lines):
    return next((line for line in lines if line.startswith(("PASS", "FAIL"))), None)


def sim_keys(lines, test, verdict):
    """Keys of every error line, and of the verdict's reasons besides the error count"""
    keys = Counter()
    printed = 0
    for line in lines:
        match = ERROR.fullmatch(line)
        if match:
            keys[match.group(1) or match.group(2)] += 1
            printed += 1
        elif line.startswith("%Error"):
            keys[line] += 1
    reason = verdict[len(f"FAIL {test}: "):] if verdict.startswith("FAIL") else ""
    count = ERROR_COUNT.search(reason)
    if count:
        reason = reason[:count.start()]
        if int(count.group(1)) > printed:
            keys[f"{int(count.group(1)) - printed} errors not printed"] += 1
    if reason:
        keys[reason] += 1
    return keys


def model_keys(lines, verdict):
    """A failed comparison's keys are the bursts on which the block and the model disagree"""
    if verdict.startswith("PASS"):
        return Counter()
    keys = Counter(f"model burst {m.group(1)}" for m in map(DISAGREEMENT.match, lines) if m)
    return keys or Counter([verdict])


def listed(keys):
    return " ".join(f"[{key}]" for key in keys.elements())


def judge(label, shown, found, expected):
    """Prints the test's line and returns whether it holds"""
    if not expected:
        print(shown)
        return not found
    if found == expected:
        print(f"KNOWN ISSUE {label}: waived {listed(expected)}")
        return True
    if not found:
        print(f"FAIL {label}: passes, so its keys must leave the known-issue list")
        return False
    parts = []
    if found - expected:
        parts.append(f"unexpected {listed(found - expected)}")
    if expected - found:
        parts.append(f"expected but not seen {listed(expected - found)}")
    print(f"FAIL {label}: known issue changed, {', '.join(parts)}")
    return False


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=["top", "model"])
    parser.add_argument("directory", help="folder holding one folder per test")
    parser.add_argument("tests", nargs="+")
    parser.add_argument("--list", default=LIST)
    args = parser.parse_args()
    expected, problems = read_list(args.list)
    for problem in problems:
        print(f"FAIL known-issue list: {problem}")
    passed = not problems

    for test in args.tests:
        path = os.path.join(args.directory, test, "sim.log" if args.mode == "top" else "model.log")
        lines = open(path, errors="replace").read().splitlines() if os.path.exists(path) else []
        wanted = Counter({k: n for k, n in expected.get(test, Counter()).items()
                          if k.startswith("model ") == (args.mode == "model")})
        if args.mode == "top":
            verdict = verdict_line(lines) or f"FAIL {test}: no verdict"
            passed &= judge(test, verdict, sim_keys(lines, test, verdict), wanted)
        else:
            verdict = verdict_line(lines) or "FAIL no verdict"
            label = f"{test} against the model"
            passed &= judge(label, f"{label}: {verdict}", model_keys(lines, verdict), wanted)

    if args.mode == "model":
        for test in sorted(set(expected) - set(args.tests)):
            if any(key.startswith("model ") for key in expected[test]):
                print(f"FAIL {test}: listed for its model comparison, which does not run")
                passed = False
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
