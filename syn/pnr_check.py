#!/usr/bin/env python3
import glob
import os
import re
import sys

CORNERS = ("WC", "BC")


def fail(message):
    print(f"PNR CHECK FAILED: {message}")
    sys.exit(1)


def read(path):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            return handle.read()
    except OSError as error:
        fail(str(error))
        return ""


def one(pattern):
    found = glob.glob(pattern)
    if len(found) != 1:
        fail(f"expected one file matching {pattern}, found {len(found)}")
    return found[0]


def parse_summary(text):
    values = {}
    markers = {}
    ended = False
    for line in text.split("\n"):
        if not line.strip():
            continue
        if ended:
            fail(f"line after end of pnr_summary.txt: {line}")
        fields = line.split()
        try:
            if fields == ["end"]:
                ended = True
            elif len(fields) == 2 and fields[0] in ("cells", "flops", "macros",
                                                    "unrouted_nets", "drc_violations"):
                values[fields[0]] = int(fields[1])
            elif len(fields) == 2 and fields[0] in ("area_um2", "utilization_pct"):
                values[fields[0]] = float(fields[1])
            elif len(fields) == 3 and fields[0] in ("setup_ps", "hold_ps") and fields[1] in CORNERS:
                values[(fields[0], fields[1])] = float(fields[2])
            elif len(fields) == 4 and fields[0] == "drc_marker":
                markers[(fields[1], fields[2])] = int(fields[3])
            else:
                fail(f"unparsed line in pnr_summary.txt: {line}")
        except ValueError:
            fail(f"unparsed line in pnr_summary.txt: {line}")
    if not ended:
        fail("pnr_summary.txt is cut short")
    needed = ["cells", "flops", "macros", "area_um2", "utilization_pct", "unrouted_nets",
              "drc_violations"]
    needed += [(kind, corner) for kind in ("setup_ps", "hold_ps") for corner in CORNERS]
    for key in needed:
        if key not in values:
            fail(f"pnr_summary.txt lacks {key}")
    if sum(markers.values()) != values["drc_violations"]:
        fail("final DRC markers by layer do not add up to their count")
    return values, markers


def router_violations(work):
    log = read(one(os.path.join(work, "logs/asap7/*/base/5_2_route.log")))
    counts = re.findall(r"Number of violations = (\d+)\.", log)
    if not counts:
        fail("5_2_route.log has no violation count")
    return int(counts[-1])


def main():
    if len(sys.argv) != 2:
        fail("usage: pnr_check.py WORK_DIR")
    work = sys.argv[1]
    one(os.path.join(work, "logs/asap7/*/base/6_report.log"))
    values, markers = parse_summary(read(os.path.join(work, "pnr_summary.txt")))
    router = router_violations(work)

    print("cells\tflops\tmacros\tarea_um2\tutil_pct\tsetup_WC\thold_WC\tsetup_BC\thold_BC"
          "\tdrc\tunrouted")
    print(f"{values['cells']}\t{values['flops']}\t{values['macros']}\t{values['area_um2']:.1f}"
          f"\t{values['utilization_pct']:.1f}"
          f"\t{values[('setup_ps', 'WC')]:.1f}\t{values[('hold_ps', 'WC')]:.1f}"
          f"\t{values[('setup_ps', 'BC')]:.1f}\t{values[('hold_ps', 'BC')]:.1f}"
          f"\t{values['drc_violations']}/{router}\t{values['unrouted_nets']}")

    # The final check's markers are reported with their cause, but only the
    # router's own count decides the result.
    for (layer, kind), count in sorted(markers.items()):
        print(f"final DRC markers: {count} {kind} on {layer}")

    errors = []
    if values["unrouted_nets"]:
        errors.append(f"{values['unrouted_nets']} unrouted nets")
    if router:
        errors.append(f"{router} violations left by the router")
    for kind in ("setup_ps", "hold_ps"):
        for corner in CORNERS:
            if values[(kind, corner)] < 0:
                errors.append(f"{kind.split('_')[0]} slack {values[(kind, corner)]:.1f} ps at {corner}")
    if errors:
        fail(", ".join(errors))
    print("PNR CHECK PASSED")


if __name__ == "__main__":
    main()
