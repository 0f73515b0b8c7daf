#!/usr/bin/env python3
import re
import sys

VIEWS = ("model", "asap7")

# Latches allowed per view, by the module they sit in, each with its reason.
LATCH_WAIVERS = {
    "model": {
        "gtm_clk_gate": "the behavioural clock gate holds its enable in a latch "
                        "while the clock is low, as the ICG cell does",
    },
    "asap7": {},
}

# Slang warnings that mean a net or variable has no driver.
SLANG_UNDRIVEN_FLAGS = {
    "-Wunassigned-variable",
    "-Wundriven-port",
    "-Wundriven-net",
    "-Wincomplete-return",
    "-Wunconnected-input-port",
}

CHECK_WARNINGS = (
    (re.compile(r"^Warning: found logic loop in module (.+):$"), "loop"),
    (re.compile(r"^Warning: multiple conflicting drivers for (.+):$"), "multidriven"),
    (re.compile(r"^Warning: Wire (.+) is used but has no driver\.$"), "undriven"),
    (re.compile(r"^Warning: Drivers conflicting with a constant (.*)$"), "multidriven"),
)

CONST_WITH_XZ = re.compile(r"\b\d+'[01xzm-]*[xz][01xzm-]*")


def fail_list(findings, what, where, detail):
    findings.append(f"{where}: {what}: {detail}")


def split_views(lines, findings):
    """Return {view: [lines]} from the ELAB_VIEW markers."""
    views = {}
    current = None
    for number, line in enumerate(lines, 1):
        begin = re.match(r"^ELAB_VIEW_BEGIN (\w+)$", line)
        end = re.match(r"^ELAB_VIEW_END (\w+)$", line)
        if begin:
            if current is not None:
                fail_list(findings, "unbalanced view markers", f"log:{number}", line)
            current = begin.group(1)
            views[current] = []
        elif end:
            if end.group(1) != current:
                fail_list(findings, "unbalanced view markers", f"log:{number}", line)
            current = None
        elif current is not None:
            views[current].append((number, line))
    return views


def check_latches(view, body, findings):
    inside = False
    seen_end = False
    latches = []
    for number, line in body:
        if line == "ELAB_LATCHES_BEGIN":
            inside = True
            continue
        if line == "ELAB_LATCHES_END":
            inside = False
            seen_end = True
            continue
        if not inside:
            continue
        match = re.match(r"^([^/\s]+)/(\S+)$", line)
        if not match:
            fail_list(findings, "unparsed latch line", f"log:{number}", line)
            continue
        module = match.group(1).split("$")[0]
        latches.append(line)
        if module not in LATCH_WAIVERS[view]:
            fail_list(findings, "latch", f"{view} view", line)
    if not seen_end:
        fail_list(findings, "latch list missing", f"{view} view", "no ELAB_LATCHES_END")
    return latches


def check_pass(view, body, findings):
    """Classify every line of the CHECK pass output."""
    inside = False
    reported = None
    counted = 0
    last_warning = False
    for number, line in body:
        if re.match(r"^\d+\. Executing CHECK pass", line):
            inside = True
            continue
        if not inside:
            continue
        done = re.match(r"^Found and reported (\d+) problems\.$", line)
        if done:
            reported = int(done.group(1))
            inside = False
            continue
        if line.strip() == "" or re.match(r"^Checking module \S+\.\.\.$", line):
            last_warning = False
            continue
        if line.startswith("    ") and last_warning:
            findings[-1] += "\n        " + line.strip()
            continue
        for pattern, kind in CHECK_WARNINGS:
            match = pattern.match(line)
            if match:
                counted += 1
                last_warning = True
                fail_list(findings, kind, f"{view} view", match.group(1))
                break
        else:
            last_warning = False
            fail_list(findings, "unparsed check line", f"log:{number}", line)
    if reported is None:
        fail_list(findings, "check pass missing or cut short", f"{view} view", "")
    elif reported != counted:
        fail_list(findings, "check count mismatch", f"{view} view",
                  f"reported {reported}, classified {counted}")


def check_other_lines(view, body, findings):
    """Any warning or error outside the CHECK pass is a finding."""
    inside_check = False
    build_ok = False
    for number, line in body:
        if re.match(r"^\d+\. Executing CHECK pass", line):
            inside_check = True
        elif re.match(r"^Found and reported \d+ problems\.$", line):
            inside_check = False
            continue
        if inside_check:
            continue
        if re.match(r"^Build succeeded: 0 errors, \d+ warnings?$", line):
            build_ok = True
            continue
        slang = re.match(r"^(\S+:\d+:\d+): (warning|error): (.*?)(?: \[(-W[\w-]+)\])?$", line)
        if slang:
            where, level, text, flag = slang.groups()
            if level == "error":
                fail_list(findings, "slang error", where, text)
            elif flag in SLANG_UNDRIVEN_FLAGS:
                fail_list(findings, "undriven", where, text)
            else:
                print(f"note: slang warning left to lint: {where}: {text} [{flag}]")
            continue
        if line.startswith("ERROR") or line.startswith("Warning:") or "error:" in line:
            fail_list(findings, "yosys message", f"log:{number}", line)
    if not build_ok:
        fail_list(findings, "slang build did not succeed", f"{view} view", "")


def check_netlist(view, text, findings):
    """Flag nets driven by undefined constants: slang ties an unassigned
    variable, an open input port or an unassigned part of a vector to x."""
    cell_type = None
    x_source = None
    cells = 0
    for line in text.split("\n"):
        stripped = line.strip()
        if stripped.startswith("cell "):
            cells += 1
            cell_type = stripped.split()[1]
            x_source = None
        elif stripped == "end" and line.startswith("  end"):
            cell_type = None
        elif stripped.startswith("connect "):
            if cell_type is None and line.startswith("  connect "):
                if CONST_WITH_XZ.search(stripped):
                    fail_list(findings, "undriven", f"{view} view", stripped[8:])
            elif cell_type == "$buf":
                if stripped.startswith("connect \\A ") and CONST_WITH_XZ.search(stripped):
                    x_source = stripped
                elif stripped.startswith("connect \\Y ") and x_source is not None:
                    target = stripped[len("connect \\Y "):]
                    bits = x_source[len("connect \\A "):]
                    fail_list(findings, "undriven", f"{view} view", f"{target} <= {bits}")
    return cells


def main():
    if len(sys.argv) != 3:
        print("usage: check_elab.py YOSYS_LOG NETLIST_RTLIL")
        return 2
    findings = []
    try:
        with open(sys.argv[1], encoding="utf-8", errors="replace") as handle:
            lines = handle.read().split("\n")
        with open(sys.argv[2], encoding="utf-8", errors="replace") as handle:
            netlist = handle.read()
    except OSError as error:
        print(f"ELAB FAILED: {error}")
        return 1

    if not any(line.startswith("End of script.") for line in lines):
        fail_list(findings, "yosys did not finish", sys.argv[1], "no 'End of script.'")

    views = split_views(lines, findings)
    netlists = netlist.split("# Generated by Yosys")[1:]
    if len(netlists) != len(VIEWS):
        fail_list(findings, "netlist views", sys.argv[2],
                  f"expected {len(VIEWS)}, found {len(netlists)}")

    for index, view in enumerate(VIEWS):
        if view not in views:
            fail_list(findings, "view missing from log", view, "")
            continue
        body = views[view]
        latches = check_latches(view, body, findings)
        check_pass(view, body, findings)
        check_other_lines(view, body, findings)
        cells = 0
        if index < len(netlists):
            cells = check_netlist(view, netlists[index], findings)
        if cells == 0:
            fail_list(findings, "empty netlist", view, "")
        print(f"{view} view: {cells} cells, {len(latches)} latches")
        waived = {}
        for latch in latches:
            module = latch.split("/")[0].split("$")[0]
            if LATCH_WAIVERS[view].get(module):
                waived[module] = waived.get(module, 0) + 1
        for module, count in waived.items():
            print(f"  {count} waived latches in {module}: {LATCH_WAIVERS[view][module]}")

    # One line per net, however many of its bits are affected
    grouped = {}
    for finding in findings:
        first, _, rest = finding.partition("\n")
        bit = re.match(r"^(.*?) ?\[\d+\]$", first)
        key = (bit.group(1), "bits") if bit else (finding, "times")
        grouped[key] = grouped.get(key, 0) + 1
    for (text, unit), count in grouped.items():
        suffix = f" ({count} {unit})" if count > 1 else ""
        print(f"FINDING {text}{suffix}")
    if findings:
        print(f"ELAB FAILED: {len(findings)} findings")
        return 1
    print("ELAB PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
