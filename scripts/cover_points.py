#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

COVER_LINE = re.compile(r"^COVER (\S+) (\d+)$")


def read_log(path):
    counts = {}
    passed = False
    bad = []
    for line in path.read_text(errors="replace").splitlines():
        if line.startswith("PASS "):
            passed = True
        if not line.startswith("COVER"):
            continue
        match = COVER_LINE.match(line)
        if not match:
            bad.append(line)
            continue
        name, count = match.group(1), int(match.group(2))
        if name in counts:
            bad.append(line)
        counts[name] = count
    return counts, passed, bad


def read_exclusions(path):
    """Points left out of the target, as NAME REASON lines."""
    exclusions = {}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 1)
        if len(words) < 2:
            raise ValueError(f"{path}:{number}: exclusion without a reason")
        if words[0] in exclusions:
            raise ValueError(f"{path}:{number}: {words[0]} excluded twice")
        exclusions[words[0]] = words[1]
    return exclusions


def main():
    parser = argparse.ArgumentParser(description="Sum the COVER lines of the top-level test logs.")
    parser.add_argument("--logs", required=True, type=Path, help="folder of the simulation logs")
    parser.add_argument("--prefix", default="", help="start of each log's name before the test's")
    parser.add_argument("--exclusions", required=True, type=Path, help="points left out, each with its reason")
    parser.add_argument("--known", nargs="*", default=[], help="points unhit today, listed as known issues")
    parser.add_argument("tests", nargs="+", help="tests whose logs are read")
    args = parser.parse_args()

    exclusions = read_exclusions(args.exclusions)
    problems = []
    order = []
    totals = {}
    hitters = {}
    failed_tests = []
    for test in args.tests:
        path = args.logs / f"{args.prefix}{test}.log"
        if not path.exists():
            problems.append(f"{test}: no log")
            continue
        counts, passed, bad = read_log(path)
        for line in bad:
            problems.append(f"{test}: unparsed line {line!r}")
        if not counts:
            problems.append(f"{test}: no COVER lines")
            continue
        if order and set(counts) != set(order):
            problems.append(f"{test}: points differ from the first log's")
        for name in counts:
            if name not in totals:
                order.append(name)
                totals[name] = 0
                hitters[name] = []
        # Hits of a failing test are left out of the totals
        if not passed:
            failed_tests.append(test)
            continue
        for name, count in counts.items():
            totals[name] += count
            if count:
                hitters[name].append(test)

    width = max((len(name) for name in order), default=5)
    for name in order:
        tests = " ".join(hitters[name]) if hitters[name] else "-"
        print(f"{name:<{width}}  {totals[name]:>8}  {tests}")
    for name in exclusions:
        if name not in totals:
            problems.append(f"excluded point {name} is not in the logs")
    for name in args.known:
        if name not in totals:
            problems.append(f"known point {name} is not in the logs")
        elif totals[name] != 0:
            problems.append(f"known point {name} is hit, so it leaves the known list")
    unhit = [name for name in order if totals[name] == 0 and name not in exclusions and name not in args.known]
    for test in failed_tests:
        print(f"not counted: {test} did not pass")
    for problem in problems:
        print(f"error: {problem}")
    for name, reason in exclusions.items():
        print(f"excluded: {name} ({totals.get(name, 0)} hits): {reason}")
    for name in args.known:
        print(f"unhit, known: {name}")
    for name in unhit:
        print(f"unhit: {name}")
    target = len(order) - len([name for name in exclusions if name in totals])
    hit = target - len(unhit) - len([name for name in args.known if totals.get(name) == 0 and name not in exclusions])
    summary = (f"{hit} of {target} points hit over {len(args.tests)} tests, {len(order) - target} excluded, "
               f"{len(args.known)} known unhit")
    if problems or unhit or not order:
        print(f"FAIL cover-points: {summary}, {len(problems)} log problems")
        return 1
    print(f"PASS cover-points: {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
