#!/usr/bin/env python3
"""Merge the coverage data of every test and check it against the targets.

Usage: coverage.py DATA_DIR EXCLUSIONS TEST_PLAN SUITE...

Each SUITE (top or unit-NAME) has one data file per test of its list in
DATA_DIR/SUITE. A test without data fails the check unless it is a known
failure, whose run may end before the data is written.

Lines and branches are counted over rtl/ only. A line is every source line that
a Verilator line or branch point spans. A branch is every arm that Verilator
instruments: both arms of an if (an implicit else included), each case item and
each side of a conditional operator. The cover points are the names listed in
the test plan's cover-point table, read from the user points of the data.
"""
import collections
import fnmatch
import glob
import os
import re
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
BRANCH_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def test_names(suite):
    if suite == "top":
        path = os.path.join(ROOT, "dv", "tests", "top_tests.txt")
    else:
        path = os.path.join(ROOT, "dv", "unit", suite.removeprefix("unit-"), "tests.txt")
    with open(path) as handle:
        return [line.split()[0] for line in handle if line.split() and not line.startswith("#")]


def known_failures():
    with open(os.path.join(ROOT, "dv", "tests", "known_failures.txt")) as handle:
        return {line.split()[0] for line in handle if line.split() and not line.startswith("#")}


def check_data(data_dir, suites):
    """Tests of each suite that left no data file, and whether any of them counts against the run."""
    known = known_failures()
    missing = []
    status = 0
    for suite in suites:
        for name in test_names(suite):
            if os.path.exists(os.path.join(data_dir, suite, name + ".dat")):
                continue
            listed = f"{'top' if suite == 'top' else suite.removeprefix('unit-')}:{name}" in known
            missing.append(f"{suite}:{name}" + (" (known failure)" if listed else ""))
            status |= not listed
    return missing, status


def merge(data_dir, suites):
    files = sorted(path for suite in suites for path in glob.glob(os.path.join(data_dir, suite, "*.dat")))
    if not files:
        raise SystemExit(f"coverage: no data files under {data_dir}")
    merged = os.path.join(data_dir, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True)
    return files, merged


def parse(path):
    points = collections.Counter()
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            if text.startswith("#"):
                continue
            match = pattern.match(text.rstrip("\n"))
            if not match:
                raise SystemExit(f"coverage: unparsed line in {path}: {text[:80]}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            key = (fields.get("f", ""), int(fields.get("l", "0")), int(fields.get("n", "0")),
                   fields.get("t", ""), fields.get("o", ""), fields.get("S", ""))
            if fields.get("t") == "user":
                key = ("user", 0, 0, "user", fields.get("o", ""), "")
            points[key] += int(match.group(2))
    return points


def span(text):
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    """Each rule is FILE_GLOB KIND ARGUMENT -- REASON, KIND being lines, match or region."""
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            rule, sep, reason = text.partition(" -- ")
            words = rule.split(None, 2)
            if not sep or not reason.strip() or len(words) != 3 or words[1] not in ("lines", "match", "region"):
                raise SystemExit(f"coverage: {path}:{number}: expected 'FILE KIND ARG -- REASON'")
            rules.append((words[0], words[1], words[2], reason.strip(), number))
    return rules


def excluded_lines(path, rules, used):
    """Source lines of one file taken out by the rules."""
    with open(path) as handle:
        source = handle.read().splitlines()
    lines = set()
    for file_glob, kind, argument, _, number in rules:
        if not fnmatch.fnmatch(path, file_glob):
            continue
        before = len(lines)
        if kind == "lines":
            lines |= span(argument)
        elif kind == "match":
            lines |= {i + 1 for i, text in enumerate(source) if re.search(argument, text)}
        else:
            # region START_REGEX .. END_REGEX, both ends included, nesting of the start ignored
            start, _, end = argument.partition(" .. ")
            inside = False
            depth = 0
            for i, text in enumerate(source):
                if not inside and re.search(start, text):
                    inside = True
                    depth = 0
                if inside:
                    lines.add(i + 1)
                    depth += len(re.findall(r"`if(n?)def\b", text))
                    depth -= len(re.findall(r"`endif\b", text))
                    if re.search(end, text) and depth <= 0:
                        inside = False
        if len(lines) > before:
            used.add(number)
    return lines


def cover_names(plan):
    with open(plan) as handle:
        text = handle.read()
    section = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n|\Z)", text, re.M | re.S)
    if not section:
        raise SystemExit(f"coverage: no 'Cover points' section in {plan}")
    names = re.findall(r"^   \* - ``(cp_\w+)``", section.group(1), re.M)
    if not names:
        raise SystemExit(f"coverage: the cover-point table of {plan} is empty")
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    if len(sys.argv) < 5:
        raise SystemExit(__doc__)
    data_dir, exclusion_file, plan = sys.argv[1:4]
    missing, status = check_data(data_dir, sys.argv[4:])
    files, merged = merge(data_dir, sys.argv[4:])
    points = parse(merged)
    rules = read_exclusions(exclusion_file)
    used_rules = set()

    # LINES AND BRANCHES PER FILE
    line_hits = collections.defaultdict(dict)
    branches = collections.defaultdict(list)
    for (path, line, column, kind, comment, lines), count in points.items():
        if not path.startswith("rtl/") or kind == "user":
            continue
        for number in span(lines):
            line_hits[path][number] = max(line_hits[path].get(number, 0), count)
        if kind == "branch" or comment in BRANCH_COMMENTS:
            branches[path].append((line, column, comment, count))

    excluded = {path: excluded_lines(path, rules, used_rules) for path in set(line_hits) | set(branches)}
    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed_lines = []
    missed_branches = []
    for path in sorted(set(line_hits) | set(branches)):
        unit = path.split("/")[1]
        for number, count in sorted(line_hits[path].items()):
            if number in excluded[path]:
                continue
            per_unit[unit][1] += 1
            per_unit[unit][0] += count > 0
            if not count:
                missed_lines.append(f"{path}:{number}")
        for line, column, comment, count in sorted(branches[path]):
            if line in excluded[path]:
                continue
            per_unit[unit][3] += 1
            per_unit[unit][2] += count > 0
            if not count:
                missed_branches.append(f"{path}:{line}:{column} {comment}")

    report = os.path.join(data_dir, "missed.txt")
    with open(report, "w") as handle:
        handle.write("\n".join(["# lines"] + missed_lines + ["# branches"] + missed_branches) + "\n")

    print(f"coverage: {len(files)} test runs merged into {merged}")
    print(f"{'unit':8} {'lines':>16} {'branches':>16}")
    totals = [0, 0, 0, 0]
    for unit in sorted(per_unit):
        hit_l, all_l, hit_b, all_b = per_unit[unit]
        totals = [a + b for a, b in zip(totals, per_unit[unit])]
        print(f"{unit:8} {hit_l:6}/{all_l:<6} {percent(hit_l, all_l):5.1f}% "
              f"{hit_b:6}/{all_b:<6} {percent(hit_b, all_b):5.1f}%")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    print(f"{'total':8} {totals[0]:6}/{totals[1]:<6} {line_pct:5.1f}% "
          f"{totals[2]:6}/{totals[3]:<6} {branch_pct:5.1f}%")
    print(f"missed lines and branches listed in {report}")

    # EXCLUSIONS
    print("exclusions:")
    for file_glob, kind, argument, reason, number in rules:
        state = "" if number in used_rules else " (matches nothing)"
        print(f"  {file_glob} {kind} {argument}: {reason}{state}")

    # TESTS WITHOUT DATA
    for name in missing:
        print(f"coverage: no data from {name}")
    if status:
        print("coverage: a test that is not a known failure left no data")

    # COVER POINTS
    users = {comment: count for (_, _, _, kind, comment, _), count in points.items() if kind == "user"}
    names = cover_names(plan)
    hit = 0
    print("cover points:")
    for name in names:
        if name not in users:
            print(f"  {name}: not in the coverage data")
            status = 1
        elif users[name]:
            hit += 1
            print(f"  {name}: hit {users[name]}")
        else:
            print(f"  {name}: MISSED")
    missed = [name for name in names if not users.get(name)]
    print(f"cover points: {hit} of {len(names)} hit" + (f", missed: {' '.join(missed)}" if missed else ""))

    if line_pct < LINE_TARGET:
        print(f"coverage: lines {line_pct:.1f}% below the target of {LINE_TARGET:.0f}%")
        status = 1
    if branch_pct < BRANCH_TARGET:
        print(f"coverage: branches {branch_pct:.1f}% below the target of {BRANCH_TARGET:.0f}%")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
