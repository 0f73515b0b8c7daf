#!/usr/bin/env python3
import collections
import glob
import os
import re
import sys


def fail(message):
    print(f"SYNTH REPORT FAILED: {message}")
    sys.exit(1)


def read(path):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            return handle.read()
    except OSError as error:
        fail(str(error))
        return ""


def parse_stat(text):
    cells = None
    area = None
    kinds = collections.Counter()
    for line in text.split("\n"):
        total = re.match(r"^\s*(\d+)\s+\S+\s+cells$", line)
        if total:
            cells = int(total.group(1))
            continue
        kind = re.match(r"^\s*(\d+)\s+\S+\s+(\w+)$", line)
        if kind and cells is not None:
            kinds[kind.group(2)] += int(kind.group(1))
        chip = re.match(r"^\s*Chip area for (?:top )?module '\\\S+': ([\d.]+)$", line)
        if chip:
            area = float(chip.group(1))
    if cells is None or area is None or not kinds:
        fail("synth_stat.txt has no cell count or area")
    return cells, area, kinds


def unit_of(name):
    first = name.split(".")[0].split("/")[0]
    if first.startswith(("u_", "g_")) and "." in name:
        return first
    if "/" not in name and "." not in name:
        return "ports"
    return "top level"


def main():
    if len(sys.argv) != 2:
        fail("usage: synth_report.py WORK_DIR")
    work = sys.argv[1]
    stats = glob.glob(os.path.join(work, "reports/asap7/*/base/synth_stat.txt"))
    if len(stats) != 1:
        fail(f"expected one synth_stat.txt under {work}, found {len(stats)}")
    cells, area, kinds = parse_stat(read(stats[0]))
    macros = {k: v for k, v in kinds.items() if k.startswith("fake")}
    flops = sum(v for k, v in kinds.items() if k.startswith(("DFF", "ASYNC_DFF", "SDF")))
    latches = sum(v for k, v in kinds.items() if k.startswith(("DHL", "DLL")))
    gates = sum(v for k, v in kinds.items() if k.startswith("ICG"))

    summary = {}
    for line in read(os.path.join(work, "timing_summary.txt")).split("\n"):
        if line.strip():
            key, _, value = line.partition(" ")
            summary[key] = value
    for key in ("corner", "wns_ps", "tns_ps"):
        if key not in summary:
            fail(f"timing_summary.txt lacks {key}")
    wns = float(summary["wns_ps"])
    tns = float(summary["tns_ps"])

    paths = []
    rows = read(os.path.join(work, "timing_paths.txt")).split("\n")
    if not rows or rows[0] != "slack_ps\tdepth\tstartpoint\tendpoint":
        fail("timing_paths.txt has no header")
    for row in rows[1:]:
        if not row:
            continue
        fields = row.split("\t")
        if len(fields) != 4:
            fail(f"unparsed path line: {row}")
        try:
            paths.append((float(fields[0]), int(fields[1]), fields[2], fields[3]))
        except ValueError:
            fail(f"unparsed path line: {row}")
    if not paths:
        fail("no timed paths")

    lines = []
    lines.append(f"cells {cells} (flops {flops}, latches {latches}, clock gates {gates})")
    lines.append(f"area_um2 {area:.1f}")
    lines.append(f"macros {sum(macros.values())} " +
                 " ".join(f"{k}:{v}" for k, v in sorted(macros.items())))
    lines.append(f"setup at {summary['corner']}: wns_ps {wns:.1f} tns_ps {tns:.1f}")

    by_unit = collections.defaultdict(list)
    for path in paths:
        by_unit[unit_of(path[3])].append(path)
    lines.append("")
    lines.append("unit\tendpoints\tfailing\tworst_ps\tdepth\tstartpoint -> endpoint")
    for unit, group in sorted(by_unit.items(), key=lambda item: min(p[0] for p in item[1])):
        worst = min(group)
        failing = sum(1 for p in group if p[0] < 0)
        lines.append(f"{unit}\t{len(group)}\t{failing}\t{worst[0]:.1f}\t{worst[1]}\t"
                     f"{worst[2]} -> {worst[3]}")
    lines.append("")
    lines.append("worst paths")
    for slack, depth, start, end in sorted(paths)[:15]:
        lines.append(f"{slack:.1f}\t{depth}\t{start} -> {end}")

    text = "\n".join(lines)
    print(text)
    with open(os.path.join(work, "synth_summary.txt"), "w", encoding="utf-8") as handle:
        handle.write(text + "\n")
    if wns < 0:
        print(f"SYNTH TIMING NOT MET: wns {wns:.1f} ps")
        sys.exit(1)
    print("SYNTH TIMING MET")


if __name__ == "__main__":
    main()
