#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants_waived.txt")
MAX_WAIVED = 2
TOTAL = 30
WINDOW = 60  # lines either side of the table's line searched for the old text
SIM_TIMEOUT = 1800  # seconds of wall clock per test run
FIELDS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test"]
RESULT_FIELDS = ["result", "caught_by", "revision"]  # filled by the record command
UNITS = ["pfc", "adm", "cell", "spill", "sched", "regs"]
FAILED_OUTCOMES = ("survived", "build error", "time-out", "line gone", "ambiguous", "base fails", "base build error")

# OPERATORS
# Fixed list, tried in this order on each drawn line
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("ge_to_gt", r">=", ">"),
    ("lt_to_le", r"(?<![<])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![->])>(?![>=])", ">="),
    ("negate_if", r"if \((.*)\) begin", r"if (!(\1)) begin"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("plus_to_minus", r"(?<=\w) \+ (?=\w)", " - "),
    ("minus_to_plus", r"(?<=\w) - (?=\w)", " + "),
    ("drop_not", r"!(?=[a-z_(])", ""),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|sof|eof|last|lock|xoff|pause|spill|grant|req)\b|==|!=|&&|\|\|")
RESET = re.compile(r"if \(!i_rst_n\) begin")
LOOP = re.compile(r"^\s*for \(")
SKIP = re.compile(r"^\s*(//|assert|a_|c_|`|import|module|endmodule|localparam|parameter|input|output|logic|typedef)")


# DRAW
def candidates():
    rows = []
    for unit in UNITS:
        folder = os.path.join(ROOT, "rtl", unit)
        if not os.path.isdir(folder):
            continue
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv"):
                continue
            path = os.path.join(folder, name)
            in_assert = False
            reset_depth = 0
            with open(path) as handle:
                for number, text in enumerate(handle, 1):
                    if "`ifndef SYNTHESIS" in text:
                        in_assert = True
                    # Reset branches and loop headers are left out because a fault
                    # there mostly changes nothing after reset or fails to build.
                    if reset_depth:
                        reset_depth += len(re.findall(r"\bbegin\b", text)) - len(re.findall(r"\bend\b", text))
                        continue
                    if RESET.search(text):
                        reset_depth = 1
                        continue
                    if in_assert or SKIP.match(text) or "property" in text or LOOP.match(text):
                        continue
                    for _, pattern, _ in OPERATORS:
                        if re.search(pattern, text):
                            kind = "control" if CONTROL.search(text) else "data"
                            rows.append((unit, kind, os.path.relpath(path, ROOT), number, text.rstrip("\n")))
                            break
    return rows


def shuf(lines, count, seed):
    if count <= 0:
        return []
    source = os.path.join(ROOT, "build", "mutants", "random_source")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), "--random-source", source],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def mutate(text):
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return name, re.sub(pattern, replacement, text, count=1)
    return None, None


def squeeze(text):
    return re.sub(r"\s+", "", text)


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [row for row in csv.DictReader((line for line in handle if not line.startswith("#")),
                                              delimiter="\t")]


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is applied to a copy of the tree, never to the product.\n")
        handle.write("# Rows up to M33 were drawn by scripts/mutants.py draw, later rows were written by hand to undo one\n")
        handle.write("# named rule each; the test column names the test that must catch it.\n")
        handle.write("# result, caught_by and revision are copied from a run by scripts/mutants.py record.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS + RESULT_FIELDS, delimiter="\t", lineterminator="\n",
                                restval="")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    taken_text = {(row["file"], squeeze(row["old"])) for row in rows}
    pool = [c for c in candidates() if c[0] in args.units and (c[2], str(c[3])) not in taken
            and (c[2], squeeze(c[4])) not in taken_text]
    keys = {f"{c[2]}:{c[3]}": c for c in pool}

    # Each kind is drawn up to its half of the total, so the table stays balanced
    picked = []
    for kind in ("control", "data"):
        target = args.total // 2 if kind == "control" else args.total - args.total // 2
        missing = target - sum(row["kind"] == kind for row in rows)
        lines = [f"{c[2]}:{c[3]}" for c in pool if c[1] == kind]
        picked += shuf(lines, missing, args.seed)

    # A more specific test may be named for one file as file=suite:test
    tests = dict(item.split("=", 1) for item in args.test)

    # Ids are never reused, so a row that left the table keeps its number
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for key in picked:
        unit, kind, path, number, text = keys[key]
        operator, new = mutate(text)
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": path, "line": number,
                     "operator": operator, "old": text.strip(), "new": new.strip(),
                     "test": tests.get(os.path.basename(path), tests[unit])})
        next_id += 1
    write_table(rows)
    print(f"{len(picked)} rows added to {os.path.relpath(TABLE, ROOT)}")


# LOCATE
def shifted_line(path, number):
    """Line number of `number` in HEAD's `path`, counted from the commit that last wrote the table."""
    try:
        base = subprocess.run(["git", "-C", ROOT, "log", "-1", "--format=%H", "--", "dv/mutants.tsv"],
                              capture_output=True, text=True, check=True).stdout.strip()
        diff = subprocess.run(["git", "-C", ROOT, "diff", "-U0", base, "HEAD", "--", path],
                              capture_output=True, text=True, check=True).stdout
    except (subprocess.CalledProcessError, FileNotFoundError):
        return None
    if not base:
        return None
    offset = 0
    for match in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", diff, re.M):
        old_start, old_count = int(match[1]), int(match[2] or 1)
        new_count = int(match[4] or 1)
        if old_count == 0:
            old_start += 1  # pure insertion after old_start
        if number < old_start:
            break
        if number < old_start + old_count:
            return None
        offset += new_count - old_count
    return number + offset


def locate(lines, row):
    """Index of the row's old text in `lines`, or an outcome string when it is missing or ambiguous."""
    number = int(row["line"])
    want = squeeze(row["old"])
    low = max(1, number - WINDOW)
    high = min(len(lines), number + WINDOW)
    hits = [n for n in range(low, high + 1) if squeeze(lines[n - 1]) == want]
    if not hits:
        return "line gone"
    if len(hits) == 1:
        return hits[0] - 1

    # The same text sits more than once near the line, so the diff since the
    # table was written picks the copy. Nearest-line guessing can pick the twin.
    moved = shifted_line(row["file"], number)
    if moved in hits:
        return moved - 1
    return "ambiguous"


# RUN
def suite_target(suite):
    return "top" if suite == "top" else f"unit-{suite}"


def test_line(suite, test):
    folder = os.path.join(ROOT, "dv", "tests") if suite == "top" else os.path.join(ROOT, "dv", "unit", suite)
    listing = "top_tests.txt" if suite == "top" else "tests.txt"
    with open(os.path.join(folder, listing)) as handle:
        for line in handle:
            words = line.split()
            if words and words[0] == test:
                return words[1:]
    raise SystemExit(f"test {suite}:{test} is not in its list")


def cause(output, status):
    """What stopped a failing run, from the first sign of it in the log."""
    signs = []
    match = re.search(r"^TEST FAILED: watchdog", output, re.M)
    if match:
        signs.append((match.start(), "watchdog"))
    match = re.search(r"%Error: (\S+?):\d+: Assertion failed", output)
    if match:
        name = os.path.basename(match[1])
        where = "RTL" if any(name in files for _, _, files in os.walk(os.path.join(ROOT, "rtl"))) else "bench"
        signs.append((match.start(), f"{where} assertion {name}"))
    match = re.search(r"^TEST FAILED:(?!\s*watchdog)\s*(.*)", output, re.M)
    if match:
        signs.append((match.start(), "test check: " + match[1].strip().replace("\t", " ")[:100]))
    match = re.search(r"^%Error", output, re.M)
    if match:
        signs.append((match.start(), "simulator error"))
    if signs:
        return min(signs)[1]
    return f"exit status {status}, no pass line" if status else "no pass line"


def simulate(binary, suite, test, log):
    """('passed' | 'failed' | 'time-out', what stopped a failing run) for one test on one simulator."""
    try:
        # The benches count coverage, which a planted-fault run throws away
        sim = subprocess.run([binary, "+verilator+rand+reset+2", "+verilator+coverage+file+/dev/null",
                              f"+TEST={test}"] + test_line(suite, test),
                             capture_output=True, text=True, timeout=SIM_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "time-out", ""
    output = sim.stdout + sim.stderr
    with open(log, "w") as handle:
        handle.write(output)
    passed = sim.returncode == 0 and re.search(r"^TEST PASSED", output, re.M) \
        and not re.search(r"^(TEST FAILED|%Error)|Assertion failed", output, re.M)
    return ("passed", "") if passed else ("failed", cause(output, sim.returncode))


def make_bench(tree, build, target, jobs, lock, stats_log=None):
    """Build one bench; a top bench build holds the lock file, if one is given."""
    command = ["make", "-C", tree, f"BUILD={build}", f"JOBS={jobs}", os.path.join(build, target, "Vtb")]
    env = dict(os.environ, CCACHE_STATSLOG=stats_log) if stats_log else None
    return subprocess.run(command + ([f"TOP_LOCK={lock}"] if lock else []), capture_output=True, text=True,
                          env=env)


def cache_hits(stats_log):
    """Compiles of one copy's build found in the compiler cache, as 'hits/compiles'."""
    try:
        with open(stats_log) as handle:
            text = handle.read()
    except OSError:
        return "no cache log"
    hits = len(re.findall(r"^(direct|preprocessed)_cache_hit$", text, re.M))
    misses = len(re.findall(r"^cache_miss$", text, re.M))
    return f"cache {hits}/{hits + misses}"


def baseline(rows, build, jobs, work, lock, pool):
    """A future per row test, giving 'passed' on the unmutated tree or why it cannot judge a fault."""
    futures = {}
    for suite in sorted({row["test"].partition(":")[0] for row in rows if row["test"] != "waived"},
                        key=lambda name: name == "top"):
        target = suite_target(suite)
        binary = os.path.join(build, target, "Vtb")
        made = make_bench(ROOT, build, target, jobs, lock)
        for name in sorted({row["test"] for row in rows if row["test"].startswith(suite + ":")}):
            if made.returncode != 0:
                futures[name] = pool.submit(lambda: "base build error")
                continue
            futures[name] = pool.submit(run_base, binary, suite, name, work)
    return futures


def run_base(binary, suite, name, work):
    start = time.monotonic()
    test = name.partition(":")[2]
    outcome, _ = simulate(binary, suite, test, os.path.join(work, f"base-{suite}-{test}.log"))
    print(f"unmutated {name}: {outcome} in {time.monotonic() - start:.0f} s", flush=True)
    return "passed" if outcome == "passed" else "base fails"


# Compiler cache use of each copy's build, by row id
cache_notes = {}


def run_one(row, work, jobs, base, lock, revision):
    """Outcome, what caught the fault, build seconds and test seconds of one row."""
    if row["test"] == "waived":
        return "waived", "", 0.0, 0.0
    if row["test"] not in base:
        return "base fails", "", 0.0, 0.0

    # The copy is of the committed tree, so files being edited take no part
    start = time.monotonic()
    tree = os.path.join(work, row["id"])
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    archive = subprocess.run(["git", "-C", ROOT, "archive", revision], capture_output=True, check=True)
    subprocess.run(["tar", "-x", "-C", tree], input=archive.stdout, check=True)

    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = locate(lines, row)
    if isinstance(index, str):
        shutil.rmtree(tree, ignore_errors=True)
        return index, "", time.monotonic() - start, 0.0
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)

    suite, _, test = row["test"].partition(":")
    target = suite_target(suite)
    stats_log = os.path.join(work, f"{row['id']}-ccache.log")
    if os.path.exists(stats_log):
        os.remove(stats_log)
    build = make_bench(tree, "build", target, jobs, lock, stats_log)
    built = time.monotonic()
    cache_notes[row["id"]] = cache_hits(stats_log)
    if build.returncode != 0:
        with open(os.path.join(work, f"{row['id']}-build.log"), "w") as handle:
            handle.write(build.stdout + build.stderr)
        shutil.rmtree(tree, ignore_errors=True)
        return "build error", "", built - start, 0.0

    # The fault is judged only by a test that passes on the unchanged tree
    if base[row["test"]].result() != "passed":
        shutil.rmtree(tree, ignore_errors=True)
        return base[row["test"]].result(), "", built - start, 0.0
    built = time.monotonic()
    outcome, how = simulate(f"{tree}/build/{target}/Vtb", suite, test, os.path.join(work, f"{row['id']}.log"))
    shutil.rmtree(tree, ignore_errors=True)
    seconds = (built - start, time.monotonic() - built)
    if outcome == "time-out":
        return "time-out", "", *seconds
    return ("survived", "", *seconds) if outcome == "passed" else ("killed", how, *seconds)


def read_waivers():
    """Rows whose test is 'waived', each with its reason as a line 'ID reason'."""
    waivers = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    key, _, reason = line.strip().partition(" ")
                    waivers[key] = reason.strip()
    return waivers


def check_tree():
    """The faults are applied to HEAD, so the baseline build must be of HEAD too."""
    status = subprocess.run(["git", "-C", ROOT, "status", "--porcelain", "--untracked-files=no", "--",
                             "rtl", "dv", "sw", "Makefile"], capture_output=True, text=True, check=True).stdout
    if status.strip():
        raise SystemExit("rtl, dv, sw or the Makefile differ from HEAD; commit them first\n" + status)


def run(args):
    table = read_table()
    waivers = read_waivers()
    waived = [row["id"] for row in table if row["test"] == "waived"]
    if len(waived) > MAX_WAIVED or any(not waivers.get(key) for key in waived):
        raise SystemExit(f"at most {MAX_WAIVED} rows may be waived, each with a reason in {WAIVERS}")
    rows = [row for row in table if (not args.units or row["unit"] in args.units)
            and (not args.ids or row["id"] in args.ids)]
    if not rows:
        raise SystemExit("no planted-fault rows match the units and ids given")

    # Top-level rows go last because their build is the longest. Ids given
    # on the command line keep their order.
    order = {key: n for n, key in enumerate(args.ids)}
    rows.sort(key=lambda row: (row["test"].startswith("top:"), order.get(row["id"], 0), row["id"]))
    work = os.path.join(os.path.abspath(args.build), "mutants")
    os.makedirs(work, exist_ok=True)

    # Every line is found in HEAD before anything is built, so a merge that
    # moved or reformatted a line fails in seconds.
    lost = {}
    for row in rows:
        text = subprocess.run(["git", "-C", ROOT, "show", f"HEAD:{row['file']}"],
                              capture_output=True, text=True).stdout
        where = locate(text.splitlines(keepends=True), row)
        if isinstance(where, str):
            lost[row["id"]] = where
            print(f"{row['id']} {row['unit']:5} {where}: {row['file']} near line {row['line']}", flush=True)
    if args.check:
        print(f"{len(rows) - len(lost)} of {len(rows)} lines found")
        return 1 if lost else 0
    check_tree()
    revision = subprocess.run(["git", "-C", ROOT, "rev-parse", "--short", "HEAD"],
                              capture_output=True, text=True, check=True).stdout.strip()

    # Copies compile through the unchanged build's compiler cache, so a fault
    # recompiles only the C++ files that it changes.
    if not os.environ.get("CCACHE_DIR"):
        os.environ["CCACHE_DIR"] = os.path.join(os.path.abspath(args.build), "ccache")

    # Baseline runs are queued ahead of every row, so a row waiting for its
    # baseline never holds the last free worker.
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base = baseline([row for row in rows if row["id"] not in lost], os.path.abspath(args.build),
                        args.build_jobs, work, args.top_lock, pool)

        def one(row):
            if row["id"] in lost:
                return lost[row["id"]], "", 0.0, 0.0
            result = run_one(row, work, args.build_jobs, base, args.top_lock, revision)
            outcome, how, build_seconds, test_seconds = result
            note = waivers[row["id"]] if outcome == "waived" else f"{row['test']}  {how}".rstrip()
            cache = cache_notes.get(row["id"], "")
            print(f"{row['id']} {row['unit']:5} {outcome:16} build {build_seconds:4.0f} s  {cache:13} "
                  f"test {test_seconds:5.0f} s  {note}", flush=True)
            return result

        results = list(pool.map(one, rows))

    # SUMMARY
    outcomes = [result[0] for result in results]
    for unit in sorted({row["unit"] for row in rows}):
        seconds = sum(result[2] + result[3] for row, result in zip(rows, results) if row["unit"] == unit)
        print(f"unit {unit}: {seconds / 60:.1f} min of build and run")
    gone = [row["id"] for row, outcome in zip(rows, outcomes) if outcome in ("line gone", "ambiguous")]
    if gone:
        print(f"rows whose line is gone or ambiguous: {' '.join(gone)}; fix the line or take the row out")
    save_results(rows, results, revision, os.path.join(work, "results.tsv"))
    killed = outcomes.count("killed")
    failed = sum(outcome in FAILED_OUTCOMES for outcome in outcomes)
    print(f"mutants: {killed} caught, {failed} not caught, {outcomes.count('waived')} waived")
    return 0 if failed == 0 else 1


def save_results(rows, results, revision, path):
    """Outcome of each row run, with the commit it was run on, for the record command."""
    with open(path, "w", newline="") as handle:
        writer = csv.writer(handle, delimiter="\t", lineterminator="\n")
        writer.writerow(["id"] + RESULT_FIELDS)
        for row, result in zip(rows, results):
            writer.writerow([row["id"], result[0], result[1], revision])
    print(f"results in {path}")


def record(args):
    """Copy the outcomes of a run into the table's result columns."""
    with open(args.results) as handle:
        done = {row["id"]: row for row in csv.DictReader(handle, delimiter="\t")}
    table = read_table()
    unknown = set(done) - {row["id"] for row in table}
    if unknown:
        raise SystemExit(f"rows not in the table: {' '.join(sorted(unknown))}")

    # The commit that writes the table is the base for finding moved lines,
    # so every row must sit exactly at its line number here.
    for row in table:
        with open(os.path.join(ROOT, row["file"])) as handle:
            lines = handle.readlines()
        number = int(row["line"])
        if number > len(lines) or squeeze(lines[number - 1]) != squeeze(row["old"]):
            raise SystemExit(f"{row['id']}: {row['file']} line {number} is not the old text; "
                             "fix the line numbers first")

    for row in table:
        if row["id"] in done:
            row.update({field: done[row["id"]][field] for field in RESULT_FIELDS})
    write_table(table)
    print(f"{len(done)} results written to {os.path.relpath(TABLE, ROOT)}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--total", type=int, default=TOTAL)
    p_draw.add_argument("--seed", default="garlic")
    p_draw.add_argument("--units", nargs="+", default=UNITS)
    p_draw.add_argument("--test", nargs="+", required=True, help="unit=suite:test for each unit")
    p_run = sub.add_parser("run")
    p_run.add_argument("--units", nargs="*", default=[])
    p_run.add_argument("--ids", nargs="*", default=[])
    p_run.add_argument("--jobs", type=int, default=1, help="faults built at once")
    p_run.add_argument("--build-jobs", type=int, default=2)
    p_run.add_argument("--build", default=os.path.join(ROOT, "build"), help="build folder of the unmutated tree")
    p_run.add_argument("--check", action="store_true", help="only find each row's line")
    p_run.add_argument("--top-lock", default="", help="file locked around every top bench build")
    p_record = sub.add_parser("record")
    p_record.add_argument("results", help="results.tsv of a run")
    args = parser.parse_args()
    if args.command == "record":
        return record(args)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
