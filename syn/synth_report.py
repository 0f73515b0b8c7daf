#!/usr/bin/env python3
import collections
import glob
import os
import re
import sys

FLOP_PREFIXES = ("DFF", "ASYNC_DFF", "SDF")
LATCH_PREFIXES = ("DHL", "DLL")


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


def unit_of(name):
    """Unit of an instance path: its first part where that is an instance."""
    first = re.split(r"[./]", name)[0]
    if "/" not in name and "." not in name:
        return "ports"
    if first.startswith("u_"):
        return first
    return "top"


def module_unit(module, top):
    """Unit of a module that synthesis kept, named module$top.path."""
    if module == top:
        return "top"
    _, _, path = module.partition(f"${top}.")
    if not path:
        return "top"
    return unit_of(path + "/")


class Stats:
    def __init__(self):
        self.cells = 0
        self.area = 0.0
        self.kinds = collections.Counter()

    def flops(self):
        return sum(v for k, v in self.kinds.items() if k.startswith(FLOP_PREFIXES))

    def latches(self):
        return sum(v for k, v in self.kinds.items() if k.startswith(LATCH_PREFIXES))

    def gates(self):
        return sum(v for k, v in self.kinds.items() if k.startswith("ICG"))

    def macros(self):
        return {k: v for k, v in self.kinds.items() if k.startswith("fake")}


def submodule_keys(modules, top):
    """Key of every kept module: its unit and the kept module directly below
    the unit (its instance name there), or the unit's own logic."""
    paths = {}
    for module in modules:
        _, _, path = module.partition(f"${top}.")
        paths[module] = path if module != top else ""

    def parent(path):
        parents = [other for other in paths.values() if other and path.startswith(other + ".")]
        return max(parents, key=len) if parents else ""

    keys = {}
    for module, path in paths.items():
        unit = module_unit(module, top)
        if not unit.startswith("u_"):
            keys[module] = unit
            continue
        while parent(path) and parent(path) != unit:
            path = parent(path)
        keys[module] = f"{unit}/top" if path == unit else f"{unit}/{path[len(unit) + 1:]}"
    return keys


def parse_stat(text, top):
    """Local figures of every module section, gathered by unit and by submodule."""
    modules = re.findall(r"^=== (.+) ===$", text, flags=re.M)
    keys = submodule_keys([m for m in modules if m != "design hierarchy"], top)
    units = collections.defaultdict(Stats)
    submodules = collections.defaultdict(Stats)
    total = Stats()
    module = None
    local = None
    sub = None
    in_submodules = False
    sections = 0
    for line in text.split("\n"):
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            name = header.group(1)
            module = None if name == "design hierarchy" else name
            local = units[module_unit(module, top)] if module else None
            sub = submodules[keys[module]] if module else None
            in_submodules = False
            sections += 1 if module else 0
            continue
        if local is None:
            continue
        count = re.match(r"^\s*(\d+)\s+(\S+)\s+cells$", line)
        if count:
            local.cells += int(count.group(1))
            sub.cells += int(count.group(1))
            total.cells += int(count.group(1))
            continue
        if re.match(r"^\s*\d+\s+-\s+submodules$", line):
            in_submodules = True
            continue
        kind = re.match(r"^\s*(\d+)\s+(\d[\d.E+-]*)\s+(\w+)$", line)
        if kind and not in_submodules:
            local.kinds[kind.group(3)] += int(kind.group(1))
            sub.kinds[kind.group(3)] += int(kind.group(1))
            total.kinds[kind.group(3)] += int(kind.group(1))
            continue
        chip = re.match(r"^\s*Chip area for (?:top )?module '\\(\S+)': ([\d.]+)$", line)
        if chip:
            local.area += float(chip.group(2))
            sub.area += float(chip.group(2))
            total.area += float(chip.group(2))
    if sections == 0 or total.cells == 0 or total.area == 0.0:
        fail("synth_stat.txt has no module with a cell count and area")
    listed = sum(total.kinds.values())
    if listed != total.cells:
        fail(f"synth_stat.txt lists {listed} cells by kind against {total.cells} in all")
    return units, submodules, total


def read_table(path, header, columns):
    rows = read(path).split("\n")
    if not rows or rows[0] != header:
        fail(f"{os.path.basename(path)} has no header")
    table = []
    for row in rows[1:]:
        if not row:
            continue
        fields = row.split("\t")
        if len(fields) != len(columns):
            fail(f"unparsed line in {os.path.basename(path)}: {row}")
        try:
            table.append(tuple(kind(value) for kind, value in zip(columns, fields)))
        except ValueError:
            fail(f"unparsed line in {os.path.basename(path)}: {row}")
    if not table:
        fail(f"{os.path.basename(path)} is empty")
    return table


def main():
    if len(sys.argv) != 3:
        fail("usage: synth_report.py WORK_DIR TOP")
    work, top = sys.argv[1], sys.argv[2]
    stats = glob.glob(os.path.join(work, "reports/asap7/*/base/synth_stat.txt"))
    if len(stats) != 1:
        fail(f"expected one synth_stat.txt under {work}, found {len(stats)}")
    units, submodules, total = parse_stat(read(stats[0]), top)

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

    paths = read_table(os.path.join(work, "timing_paths.txt"),
                       "slack_ps\tdepth\tstartpoint\tendpoint", (float, int, str, str))
    columns = (str, int, int, float, int, str, str)
    header = "unit\tendpoints\tfailing\tworst_ps\tdepth\tstartpoint\tendpoint"
    timing = {row[0]: row for row in read_table(os.path.join(work, "timing_units.txt"), header, columns)}
    sub_timing = {row[0].replace("\\", ""): row
                  for row in read_table(os.path.join(work, "timing_submodules.txt"), header, columns)}

    lines = []
    macros = total.macros()
    lines.append(f"cells {total.cells} (flops {total.flops()}, latches {total.latches()}, "
                 f"clock gates {total.gates()})")
    lines.append(f"area_um2 {total.area:.1f}")
    lines.append(f"macros {sum(macros.values())} " +
                 " ".join(f"{k}:{v}" for k, v in sorted(macros.items())))
    lines.append(f"setup at {summary['corner']}: wns_ps {wns:.1f} tns_ps {tns:.1f}")

    for title, stats_by_key, timing_by_key in (("unit", units, timing),
                                               ("submodule", submodules, sub_timing)):
        lines.append("")
        lines.append(f"{title}\tcells\tflops\tmacros\tarea_um2\tendpoints\tfailing\tworst_ps"
                     "\tdepth\tstartpoint -> endpoint")
        for key in sorted(set(stats_by_key) | set(timing_by_key)):
            stat = stats_by_key.get(key, Stats())
            row = timing_by_key.get(key)
            timed = (f"{row[1]}\t{row[2]}\t{row[3]:.1f}\t{row[4]}\t{row[5]} -> {row[6]}" if row
                     else "0\t0\t-\t-\t-")
            lines.append(f"{key}\t{stat.cells}\t{stat.flops()}\t{sum(stat.macros().values())}"
                         f"\t{stat.area:.1f}\t{timed}")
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
