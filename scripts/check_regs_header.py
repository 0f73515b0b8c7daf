#!/usr/bin/env python3
"""Check sw/gtm_regs.h against the register tables of doc/registers.rst and
the address constants of rtl/regs/gtm_regs_pkg.sv.

Usage: check_regs_header.py [--doc FILE] [--header FILE] [--rtl FILE]
Exits 1 and lists every mismatch, or prints a count of what it compared.
"""
import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# Header macros that are not register offsets, fields or resets. Their values
# are compared with the RTL constant named here.
LIMITS = {
    "GTM_QUANTA_STEP_MIN": "QUANTA_STEP_MIN",
    "GTM_PAUSE_TIME_MIN": "PAUSE_TIME_MIN",
    "GTM_DRR_QUANTUM_MIN": "DRR_QUANTUM_MIN",
    "GTM_REFILL_CELLS_MIN": "REFILL_CELLS_MIN",
    "GTM_RESERVE_CELLS_MIN": "RESERVE_CELLS_MIN",
    "GTM_ALPHA_CODE_MAX": "ALPHA_CODE_MAX",
    "GTM_SEG_COUNT_MIN": "SEG_COUNT_MIN",
    "GTM_SEG_COUNT_MAX": "SEG_COUNT_MAX",
}
# Plain constants of the programming model, compared with these values
CONSTANTS = {
    "GTM_RATE_25G": 0,
    "GTM_RATE_50G": 1,
    "GTM_RATE_100G": 2,
    "GTM_CNT_HI": 4,
}


def fail(errors, text):
    errors.append(text)


def strip_literal(cell):
    return cell.replace("``", "").strip()


def parse_list_tables(text):
    """Return every list-table as a list of rows, each a list of cell strings."""
    tables = []
    lines = text.splitlines()
    i = 0
    while i < len(lines):
        if lines[i].startswith(".. list-table::"):
            rows = []
            i += 1
            while i < len(lines) and (lines[i].startswith("   ") or lines[i].strip() == ""):
                line = lines[i]
                if line.startswith("   * - "):
                    rows.append([line[len("   * - "):].strip()])
                elif line.startswith("     - "):
                    rows[-1].append(line[len("     - "):].strip())
                elif line.startswith("       ") and rows:
                    rows[-1][-1] += " " + line.strip()
                i += 1
            tables.append(rows)
        else:
            i += 1
    return tables


def parse_int(text):
    text = text.replace(",", "").strip()
    return int(text, 0)


def parse_offset(cell):
    """'0x0120 + 4c' gives (0x120, 4); '0x0104' gives (0x104, None)."""
    match = re.fullmatch(r"(0x[0-9A-Fa-f]+)(?:\s*\+\s*(\d+)([a-z]))?", strip_literal(cell))
    if not match:
        raise ValueError(f"offset '{cell}'")
    stride = int(match.group(2)) if match.group(2) else None
    return int(match.group(1), 16), stride


def parse_bits(cell):
    """'15:8' gives (8, 8, None); '4p+2:4p' gives (0, 3, 4)."""
    cell = cell.strip()
    match = re.fullmatch(r"(\d+)([a-z])\+(\d+):(\d+)\2(?:\+(\d+))?", cell)
    if match:
        stride = int(match.group(1))
        high = int(match.group(3))
        low = int(match.group(5) or 0)
        return low, high - low + 1, stride
    match = re.fullmatch(r"(\d+)(?::(\d+))?", cell)
    if not match:
        raise ValueError(f"bits '{cell}'")
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return low, high - low + 1, None


def parse_header(text):
    macros = {}
    for match in re.finditer(r"^#define\s+(GTM_\w+)(\(\w\))?\s+(.+?)\s*$", text, re.M):
        name, arg, body = match.groups()
        body = re.sub(r"/\*.*?\*/", "", body).strip()
        macros[name] = (arg is not None, body)
    return macros


def header_value(body):
    match = re.fullmatch(r"\(?(0x[0-9A-Fa-f]+|\d+)u\)?", body)
    if match:
        return int(match.group(1), 0)
    match = re.fullmatch(r"\(1u << (\d+)\)", body)
    if match:
        return 1 << int(match.group(1))
    return None


def header_array(body):
    """'(0x0120u + 4u * (c))' gives (0x120, 4); '(4u * (p))' gives (0, 4)."""
    match = re.fullmatch(r"\((0x[0-9A-Fa-f]+)u \+ (\d+)u \* \(\w\)\)", body)
    if match:
        return int(match.group(1), 16), int(match.group(2))
    match = re.fullmatch(r"\((\d+)u \* \(\w\)\)", body)
    if match:
        return 0, int(match.group(1))
    return None


def parse_rtl(text):
    constants = {}
    for match in re.finditer(
        r"localparam\s+(?:logic\s*\[[^\]]+\]|\w+)\s+(\w+)\s*=\s*([^;]+);", text
    ):
        name, value = match.groups()
        value = value.strip()
        literal = re.fullmatch(r"(?:\d+)?'([hd])([0-9A-Fa-f_]+)", value)
        if literal:
            base = 16 if literal.group(1) == "h" else 10
            constants[name] = int(literal.group(2).replace("_", ""), base)
        elif re.fullmatch(r"[\d_]+", value):
            constants[name] = int(value.replace("_", ""))
    return constants


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--doc", default=ROOT / "doc" / "registers.rst", type=Path)
    parser.add_argument("--header", default=ROOT / "sw" / "gtm_regs.h", type=Path)
    parser.add_argument("--rtl", default=ROOT / "rtl" / "regs" / "gtm_regs_pkg.sv", type=Path)
    args = parser.parse_args()

    errors = []
    macros = parse_header(args.header.read_text())
    rtl = parse_rtl(args.rtl.read_text())
    used = set()
    registers = {}
    counters = {}
    causes = {}

    # Doc tables
    for rows in parse_list_tables(args.doc.read_text()):
        if not rows:
            continue
        head = [strip_literal(cell) for cell in rows[0]]
        if head == ["Offset", "Register", "Bits", "Field", "Access", "Reset"]:
            for row in rows[1:]:
                offset, name, bits, field, access, reset = (strip_literal(c) for c in row)
                name = name.replace("[c]", "")
                base, stride = parse_offset(offset)
                entry = registers.setdefault(name, {"base": base, "stride": stride, "fields": []})
                if (entry["base"], entry["stride"]) != (base, stride):
                    fail(errors, f"doc: {name} listed at two offsets")
                low, width, field_stride = parse_bits(bits)
                entry["fields"].append((field.upper(), low, width, field_stride, reset, access))
        elif head == ["Offset", "Counter", "Counts"]:
            for row in rows[1:]:
                offset, name = strip_literal(row[0]), strip_literal(row[1]).replace("[c]", "")
                counters[name] = parse_offset(offset)
        elif head == ["Bit", "Cause", "Set by"]:
            for row in rows[1:]:
                causes[strip_literal(row[1]).upper()] = int(strip_literal(row[0]))

    if not registers or not counters or not causes:
        fail(errors, "doc: register, counter or interrupt table not found")

    def check_offset(name, base, stride):
        macro = f"GTM_{name}"
        if macro not in macros:
            fail(errors, f"header: {macro} missing")
            return
        used.add(macro)
        is_function, body = macros[macro]
        if stride is None:
            value = header_value(body)
            if is_function or value != base:
                fail(errors, f"header: {macro} is '{body}', doc has 0x{base:04X}")
        elif not is_function or header_array(body) != (base, stride):
            fail(errors, f"header: {macro} is '{body}', doc has 0x{base:04X} + {stride}n")
        rtl_name = f"ADDR_{name}"
        if rtl_name not in rtl:
            fail(errors, f"rtl: {rtl_name} missing")
        elif rtl[rtl_name] != base:
            fail(errors, f"rtl: {rtl_name} is 0x{rtl[rtl_name]:04X}, doc has 0x{base:04X}")

    # Registers, fields and reset values
    for name, entry in registers.items():
        check_offset(name, entry["base"], entry["stride"])
        reset_word = 0
        for field, low, width, field_stride, reset, _access in entry["fields"]:
            mask = (1 << width) - 1
            shift_macro = f"GTM_{name}_{field}_SHIFT"
            mask_macro = f"GTM_{name}_{field}_MASK"
            for macro in (shift_macro, mask_macro):
                if macro not in macros:
                    fail(errors, f"header: {macro} missing")
                used.add(macro)
            if shift_macro in macros:
                is_function, body = macros[shift_macro]
                if field_stride is None:
                    if is_function or header_value(body) != low:
                        fail(errors, f"header: {shift_macro} is '{body}', doc has {low}")
                elif not is_function or header_array(body) != (low, field_stride):
                    fail(errors, f"header: {shift_macro} is '{body}', doc has {field_stride}n+{low}")
            if mask_macro in macros and header_value(macros[mask_macro][1]) != mask:
                fail(errors, f"header: {mask_macro} is '{macros[mask_macro][1]}', doc has 0x{mask:X}")
            slots = range(32 // field_stride) if field_stride else [None]
            for slot in slots:
                if re.fullmatch(r"[a-z]", reset):
                    value = slot
                else:
                    value = parse_int(reset)
                if value is None or value > mask:
                    fail(errors, f"doc: {name}.{field} reset '{reset}' does not fit")
                    continue
                reset_word |= value << (low + (field_stride * slot if field_stride else 0))
        reset_macro = f"GTM_{name}_RESET"
        if reset_macro not in macros:
            fail(errors, f"header: {reset_macro} missing")
        else:
            used.add(reset_macro)
            value = header_value(macros[reset_macro][1])
            if value != reset_word:
                fail(errors, f"header: {reset_macro} is '{macros[reset_macro][1]}', doc gives 0x{reset_word:08X}")

    # Reset values that the RTL names, for example L2S_HEADROOM_RESET
    rtl_resets = 0
    for name, entry in registers.items():
        for field, _low, _width, _stride, reset, _access in entry["fields"]:
            candidates = [f"{name}_RESET", re.sub(r"^(LOCAL|SPAN|L2S|S2L)_", "", name) + "_RESET"]
            for rtl_name in candidates:
                if rtl_name in rtl and len(entry["fields"]) == 1 and not re.fullmatch(r"[a-z]", reset):
                    rtl_resets += 1
                    if rtl[rtl_name] != parse_int(reset):
                        fail(errors, f"rtl: {rtl_name} is {rtl[rtl_name]}, doc has {name}.{field} {reset}")
                    break
    if rtl_resets == 0:
        fail(errors, "rtl: no reset constants found")

    # Counters
    for name, (base, stride) in counters.items():
        check_offset(name, base, stride)

    # Interrupt causes
    for cause, bit in causes.items():
        macro = f"GTM_IRQ_{cause}"
        if macro not in macros:
            fail(errors, f"header: {macro} missing")
            continue
        used.add(macro)
        if header_value(macros[macro][1]) != 1 << bit:
            fail(errors, f"header: {macro} is '{macros[macro][1]}', doc has bit {bit}")
        rtl_name = f"IRQ_{cause}"
        if rtl.get(rtl_name) != bit:
            fail(errors, f"rtl: {rtl_name} is {rtl.get(rtl_name)}, doc has bit {bit}")

    # Limits and constants
    for macro, rtl_name in LIMITS.items():
        used.add(macro)
        if macro not in macros:
            fail(errors, f"header: {macro} missing")
        elif rtl_name not in rtl:
            fail(errors, f"rtl: {rtl_name} missing")
        elif header_value(macros[macro][1]) != rtl[rtl_name]:
            fail(errors, f"header: {macro} is '{macros[macro][1]}', rtl {rtl_name} is {rtl[rtl_name]}")
    for macro, value in CONSTANTS.items():
        used.add(macro)
        if macro not in macros or header_value(macros[macro][1]) != value:
            fail(errors, f"header: {macro} missing or not {value}")

    for macro in sorted(set(macros) - used - {"GTM_REGS_H"}):
        fail(errors, f"header: {macro} is not in the register map")

    for error in errors:
        print(error)
    if errors:
        print(f"{len(errors)} mismatches")
        return 1
    print(
        f"header matches: {len(registers)} registers, {len(counters)} counters, "
        f"{len(causes)} interrupt causes, {len(used)} macros, {rtl_resets} RTL reset values"
    )
    return 0


if __name__ == "__main__":
    sys.exit(main())
