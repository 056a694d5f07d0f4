#!/usr/bin/env python3
"""Merge the coverage runs with verilator_coverage and report the RTL's lines, branches and cover points."""

import argparse
import collections
import fnmatch
import os
import re
import subprocess
import sys

POINT = re.compile(r"^C '(.*)' (\d+)$")
RANGE = re.compile(r"^(\d+)(?:-(\d+))?$")
AREAS_PER_UNIT = 6


def parse_key(text):
    fields = {}
    for item in text.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def line_numbers(text):
    numbers = set()
    for part in text.split(","):
        match = RANGE.match(part)
        if not match:
            raise ValueError(f"line list {text!r}")
        first = int(match.group(1))
        numbers.update(range(first, int(match.group(2) or first) + 1))
    return numbers


def read_points(path):
    points = []
    with open(path) as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if text.startswith("#"):
                continue
            match = POINT.match(text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            points.append((parse_key(match.group(1)), int(match.group(2))))
    return points


def read_exclusions(path):
    exclusions = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 1)
            if len(words) < 2:
                raise ValueError(f"{path}:{number}: exclusion without a reason")
            pattern, _, lines = words[0].partition(":")
            exclusions.append({"pattern": pattern, "lines": line_numbers(lines) if lines else None,
                               "reason": words[1], "text": words[0], "points": 0})
    return exclusions


def excluded(exclusions, file, line):
    for exclusion in exclusions:
        if fnmatch.fnmatch(file, exclusion["pattern"]) and (exclusion["lines"] is None or line in exclusion["lines"]):
            return exclusion
    return None


def unit_of(file):
    name = os.path.basename(file).split(".")[0].split("_")
    return "top" if name[1] == "ldpc" else name[1]


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def run_verdicts(args):
    verdicts = []
    for name in open(args.runs).read().split():
        base = os.path.join(args.out, "runs", name)
        try:
            status = open(base + ".rc").read().strip()
            passed = status == "0" and any(line.startswith("PASS") for line in open(base + ".log", errors="replace"))
            seconds = open(base + ".time").read().strip()
        except OSError:
            passed, seconds = False, "-"
        verdict = "PASS" if passed else ("KNOWN" if name in args.known else "FAIL")
        verdicts.append((name, verdict, seconds, base))
    return verdicts


def uncovered_areas(lines):
    by_file = collections.defaultdict(dict)
    for (file, line), count in lines.items():
        by_file[file][line] = count
    areas = []
    for file, counts in by_file.items():
        area = []
        for line in sorted(counts):
            if counts[line] == 0:
                area.append(line)
            elif area:
                areas.append((file, area))
                area = []
        if area:
            areas.append((file, area))
    return sorted(areas, key=lambda item: -len(item[1]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True)
    parser.add_argument("--not-run", required=True)
    parser.add_argument("--known", nargs="*", default=[])
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    # RUNS
    verdicts = run_verdicts(args)
    passing = [base + ".dat" for _, verdict, _, base in verdicts if verdict == "PASS"]
    missing = [path for path in passing if not os.path.exists(path)]
    if not passing or missing:
        print(f"FAIL coverage: no passing run or missing data {missing}")
        return 1

    # MERGE
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + passing, check=True)
    exclusions = read_exclusions(args.exclusions)

    # LINES AND BRANCHES OF THE RTL
    lines = {}
    branches = collections.Counter()
    user = collections.Counter()
    for key, count in read_points(merged):
        file, line, page = key["f"], int(key["l"]), key.get("page", "")
        if page.startswith("v_user") or page.startswith("v_covergroup"):
            user[(key.get("h") or key.get("o", ""), file, line)] += count
            continue
        if not file.startswith("rtl/") or not page.startswith(("v_line", "v_branch")):
            continue
        exclusion = excluded(exclusions, file, line)
        if exclusion:
            exclusion["points"] += 1
            continue
        for number in line_numbers(key["S"]) if "S" in key else {line}:
            if not excluded(exclusions, file, number):
                lines[(file, number)] = max(lines.get((file, number), 0), count)
        if page.startswith("v_branch"):
            branches[(file, line, key.get("n", ""), key.get("o", ""))] += count

    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (file, _), count in lines.items():
        units[unit_of(file)][0] += count > 0
        units[unit_of(file)][1] += 1
    for (file, *_), count in branches.items():
        units[unit_of(file)][2] += count > 0
        units[unit_of(file)][3] += 1
    total = [sum(unit[index] for unit in units.values()) for index in range(4)]
    line_percent, branch_percent = percent(total[0], total[1]), percent(total[2], total[3])

    # SUMMARY
    report = [f"Coverage of rtl/ by Verilator, target {args.target:g}% of lines and of branches", "",
              f"{'unit':<8}{'lines':>16}{'%':>8}{'branches':>16}{'%':>8}"]
    for name in sorted(units) + ["total"]:
        hit_lines, all_lines, hit_branches, all_branches = units[name] if name != "total" else total
        low = percent(hit_lines, all_lines) < args.target or percent(hit_branches, all_branches) < args.target
        report.append(f"{name:<8}{hit_lines:>7} of {all_lines:<6}{percent(hit_lines, all_lines):>7.1f}"
                      f"{hit_branches:>7} of {all_branches:<6}{percent(hit_branches, all_branches):>7.1f}"
                      f"{'  under target' if low else ''}")

    report += ["", "Largest areas never reached, per unit under target (file first-last, lines)"]
    areas = uncovered_areas(lines)
    for name in sorted(units):
        hit_lines, all_lines, hit_branches, all_branches = units[name]
        if percent(hit_lines, all_lines) >= args.target and percent(hit_branches, all_branches) >= args.target:
            continue
        for file, area in [item for item in areas if unit_of(item[0]) == name][:AREAS_PER_UNIT]:
            report.append(f"  {name:<6}{file} {area[0]}-{area[-1]} ({len(area)})")

    report += ["", "Exclusions (points removed, region, reason)"]
    stale = [exclusion["text"] for exclusion in exclusions if exclusion["points"] == 0]
    for exclusion in exclusions:
        report.append(f"  {exclusion['points']:>5}  {exclusion['text']}  {exclusion['reason']}")

    report += ["", f"Cover points ({len(user)}, {sum(count == 0 for count in user.values())} never hit)"]
    for (name, file, line), count in sorted(user.items()):
        report.append(f"  {count:>9}  {name}  {file}:{line}")
    report += ["", "Cover points never hit"]
    report += [f"  {name}" for (name, _, _), count in sorted(user.items()) if count == 0]

    report += ["", "Runs (verdict, seconds, name); only passing runs are merged"]
    report += [f"  {verdict:<6}{seconds:>6}  {name}" for name, verdict, seconds, _ in verdicts]
    report += ["", "Tests not run under Verilator"]
    report += [f"  {name}" for name in open(args.not_run).read().split()]

    failed = [name for name, verdict, _, _ in verdicts if verdict == "FAIL"]
    problems = []
    if line_percent < args.target or branch_percent < args.target:
        problems.append(f"lines {line_percent:.1f}% and branches {branch_percent:.1f}% against {args.target:g}%")
    if failed:
        problems.append(f"failed runs {' '.join(failed)}")
    if stale:
        problems.append(f"exclusions that match nothing {' '.join(stale)}")
    verdict = f"FAIL coverage: {'; '.join(problems)}" if problems else \
        f"PASS coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%"
    report += ["", verdict]
    with open(os.path.join(args.out, "summary.txt"), "w") as summary:
        summary.write("\n".join(report) + "\n")
    print("\n".join(report[:len(units) + 4]))
    print(verdict)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
