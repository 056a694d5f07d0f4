#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

COVER_LINE = re.compile(r"^COVER (\S+) (\d+)$")
DATA_POINT = re.compile(r"^C '(.*)' (\d+)$")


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


def run_passed(base):
    """A run passed when it exited 0 and its log has a PASS line."""
    try:
        status = Path(f"{base}.rc").read_text().strip()
        log = Path(f"{base}.log").read_text(errors="replace")
    except OSError:
        return False
    return status == "0" and any(line.startswith("PASS") for line in log.splitlines())


def read_checker_points(path, checker):
    """Counts of the cover statements of every instance of a checker in a Verilator coverage file, by name."""
    counts = {}
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if text.startswith("#"):
            continue
        match = DATA_POINT.match(text)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if not fields.get("page", "").startswith("v_user"):
            continue
        scope = fields.get("h", "").split(".")
        if checker not in scope[:-1]:
            continue
        name = scope[-1]
        counts[name] = counts.get(name, 0) + int(match.group(2))
    return counts


def sum_runs(runs, checker, problems):
    """Totals and hitting runs over the passing runs, given as paths without a suffix."""
    totals = {}
    hitters = {}
    for base in runs:
        data = Path(f"{base}.dat")
        if not run_passed(base):
            problems.append(f"{Path(base).name}: no passing run")
            continue
        if not data.exists():
            problems.append(f"{Path(base).name}: no coverage data")
            continue
        counts = read_checker_points(data, checker)
        if not counts:
            problems.append(f"{Path(base).name}: no cover point of {checker}")
        for name, count in counts.items():
            totals[name] = totals.get(name, 0) + count
            hitters.setdefault(name, [])
            if count:
                hitters[name].append(Path(base).name)
    return totals, hitters


def checker_main(args):
    bench_only = read_exclusions(args.bench_only)
    problems = []
    top, top_hitters = sum_runs(args.top_runs, args.checker, problems)
    bench, _ = sum_runs(args.bench_runs, args.checker, problems)
    names = sorted(set(top) | set(bench))
    width = max((len(name) for name in names), default=5)
    print(f"{'point':<{width}}  {'top':>8}  {'bench':>8}  top runs that hit it")
    for name in names:
        tests = " ".join(top_hitters.get(name, [])) or "-"
        print(f"{name:<{width}}  {top.get(name, 0):>8}  {bench.get(name, 0):>8}  {tests}")
    for name in args.require:
        if name not in names:
            problems.append(f"required point {name} is not in the data")
    for name in bench_only:
        if name not in names:
            problems.append(f"point {name} of the bench-only list is not in the data")
        elif top.get(name, 0) != 0:
            problems.append(f"point {name} is hit at the top, so it leaves the bench-only list")
    unhit = []
    for name in names:
        if top.get(name, 0) == 0 and bench.get(name, 0) == 0:
            unhit.append(f"{name} (hit nowhere)")
        elif top.get(name, 0) == 0 and name not in bench_only:
            unhit.append(f"{name} (hit in the unit bench only, with no reason listed)")
    for problem in problems:
        print(f"error: {problem}")
    for name, reason in bench_only.items():
        print(f"unit bench only: {name} ({bench.get(name, 0)} hits): {reason}")
    for name in unhit:
        print(f"unhit at the top: {name}")
    at_top = len([name for name in names if top.get(name, 0) != 0])
    summary = (f"{args.checker}: {at_top} of {len(names)} points hit at the top over {len(args.top_runs)} runs, "
               f"{len([name for name in bench_only if name in names])} in the unit bench alone")
    if problems or unhit or not names:
        print(f"FAIL cover-points {summary}, {len(problems)} data problems")
        return 1
    print(f"PASS cover-points {summary}")
    return 0


def main():
    if "--checker" in sys.argv[1:]:
        parser = argparse.ArgumentParser(description="Sum a checker's cover statements over Verilator coverage runs.")
        parser.add_argument("--checker", required=True, help="instance name of the bound checker")
        parser.add_argument("--bench-only", required=True, type=Path,
                            help="points hit in the unit bench alone, each with its reason")
        parser.add_argument("--top-runs", nargs="+", required=True, help="top runs, as paths without a suffix")
        parser.add_argument("--bench-runs", nargs="+", required=True, help="unit bench runs, the same way")
        parser.add_argument("--require", nargs="*", default=[], help="points that must be in the data")
        return checker_main(parser.parse_args())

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
