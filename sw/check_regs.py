#!/usr/bin/env python3
"""Check the C register header against the register tables of the specification."""

import argparse
import pathlib
import re
import subprocess
import sys


def table_rows(text, caption):
    """Return the rows of the first list-table after a line that starts with caption."""
    start = text.find(caption)
    if start < 0:
        raise SystemExit(f"check_regs: no table after '{caption}'")
    block = text[start:]
    table = block.find(".. list-table::")
    if table < 0:
        raise SystemExit(f"check_regs: no list-table after '{caption}'")
    rows = []
    for line in block[table:].splitlines()[1:]:
        if line and not line.startswith(" "):
            break
        stripped = line.strip()
        if stripped.startswith("* - "):
            rows.append([stripped[4:]])
        elif stripped.startswith("- ") and rows:
            rows[-1].append(stripped[2:])
        elif stripped and rows and not stripped.startswith(":"):
            rows[-1][-1] += " " + stripped
    return rows[1:]


# Header names of the interface window's fields, in the order in which the
# register table gives their bit ranges. BUILD takes the names from the table.
NI_FIELDS = {
    "BUILD": None,
    "INIT_TIMEOUT": ["VALUE"],
    "TGT_TIMEOUT": ["VALUE"],
    "PRESCALE": ["VALUE"],
    "DEAD": [],
    "DEAD_CLEAR": ["VALID", "OVERFLOW"],
    "RELEASE": ["TILE"],
    "ISOLATION": ["ISOLATED", "CAUSE"],
    "IRQ_STATUS": ["INIT_TIMEOUT", "TGT_TIMEOUT", "ISOLATION", "DEAD_OVERFLOW", "LATE_DROP"],
    "IRQ_ENABLE": [],
    "STATE": ["INIT_IDLE", "TGT_IDLE", "RELEASE_WAITING", "DRAINED"],
    "REQUESTS": [],
    "RESPONSES": [],
    "REFUSALS": [],
    "INIT_TIMEOUTS": [],
    "TGT_TIMEOUTS": [],
    "LATE_DROPS": [],
    "ISOLATED_REQS": [],
    "RELEASE_REFUSALS": [],
}
NUMBERS = {"two": 2, "three": 3, "four": 4, "five": 5, "six": 6, "eight": 8}


def bit_ranges(fields):
    """Bit ranges of a field description, in order and without repeats, as (high, low)."""
    ranges = []
    for high, low in re.findall(r"\[(\d+)(?::(\d+))?\]", fields):
        item = (int(high), int(low or high))
        if item not in ranges:
            ranges.append(item)
    return ranges


def ni_checks(text, axi_pkg):
    """Items of the interface's specification: windows of the AXI top, offsets and fields."""
    checks = []
    problems = []

    # Window select of the AXI top and the interface windows
    match = re.search(r"APB4 accesses use ``paddr_i\[(\d+):(\d+)\]`` to select a window", text)
    if not match:
        raise SystemExit("check_regs: no window select in the interface specification")
    checks.append(("BK_AXI_WINDOW_SHIFT", int(match.group(2))))
    window_shift = int(match.group(2))
    windows = table_rows(text, "APB4 accesses use")
    names = {"Request mesh": "REQ_MESH", "Response mesh": "RSP_MESH", "Interface of tile": "NI"}
    seen = set()
    for row in windows:
        if len(row) != 2 or not row[0].isdigit():
            problems.append(f"unparsed window row {row}")
            continue
        for start, name in names.items():
            if row[1].startswith(start):
                checks.append((f"BK_AXI_WINDOW_{name}", int(row[0])))
                seen.add(name)
        if row[1].startswith("Interface of tile"):
            place = re.fullmatch(
                r"Interface of tile ``x = paddr_i\[(\d+):(\d+)\]``, ``y = paddr_i\[(\d+):(\d+)\]``, "
                r"offset ``paddr_i\[(\d+):0\]``,.*", row[1])
            if not place:
                problems.append(f"unparsed interface window row {row}")
                continue
            x_high, x_low, y_high, y_low, offset_high = (int(value) for value in place.groups())
            checks.append(("BK_NI_X_SHIFT", x_low))
            checks.append(("BK_NI_Y_SHIFT", y_low))
            checks.append(("BK_NI_SIZE", 1 << (offset_high + 1)))
            checks.append(("BK_NI_BASE(3, 5)", (int(row[0]) << window_shift) | (5 << y_low) | (3 << x_low)))
            checks.append(("BK_NI_TILE_Y_SHIFT", x_high - x_low + 1))
            checks.append(("BK_NI_TILE(3, 5)", (5 << (x_high - x_low + 1)) | 3))
        elif not row[1].startswith(("Request mesh", "Response mesh", "Unmapped")):
            problems.append(f"unknown window {row}")
    if seen != set(names.values()):
        problems.append(f"windows found: {sorted(seen)}")

    # Size of the dead list
    match = re.search(r"The dead list holds (\w+) destinations", text)
    if not match or match.group(1) not in NUMBERS:
        raise SystemExit("check_regs: no size of the dead list in the interface specification")
    checks.append(("BK_NI_DEAD_ENTRIES", NUMBERS[match.group(1)]))

    # Registers of the interface window
    rows = table_rows(text, "Interface window (offsets")
    offsets = {}
    for row in rows:
        if len(row) != 5:
            problems.append(f"unparsed register row {row}")
            continue
        offset, name, access, reset, fields = row
        name = name.strip("`")
        if not re.fullmatch(r"0x[0-9A-F]{3}", offset) or access not in ("RO", "RW", "WO", "RW1C"):
            problems.append(f"unparsed register row {row}")
            continue
        if name not in NI_FIELDS:
            problems.append(f"register {name} has no header names in check_regs.py")
            continue
        offsets[name] = int(offset, 16)
        checks.append((f"BK_NI_{name}_OFFSET", int(offset, 16)))
        if reset not in ("build", "0"):
            checks.append((f"BK_NI_{name}_RESET", int(reset, 16)))
        ranges = bit_ranges(fields)
        if name == "BUILD":
            named = re.findall(r"\[(\d+):(\d+)\] ``(\w+)``", fields)
            if len(named) != len(ranges) or not named:
                problems.append(f"unparsed BUILD fields '{fields}'")
            fields_of = [(int(high), int(low), field) for high, low, field in named]
        elif name == "DEAD":
            if "``[8i+7:8i]``" not in fields:
                problems.append(f"unparsed DEAD fields '{fields}'")
            checks.append(("BK_NI_DEAD_ENTRY_SHIFT(1)", 8))
            checks.append(("BK_NI_DEAD_ENTRY_MASK", 0xFF))
            fields_of = []
        else:
            if len(ranges) != len(NI_FIELDS[name]):
                problems.append(f"{name}: {len(ranges)} bit ranges in '{fields}', "
                                f"{len(NI_FIELDS[name])} names in check_regs.py")
                continue
            fields_of = [(high, low, field) for (high, low), field in zip(ranges, NI_FIELDS[name])]
        for high, low, field in fields_of:
            checks.append((f"BK_NI_{name}_{field}_SHIFT", low))
            checks.append((f"BK_NI_{name}_{field}_MASK", (1 << (high - low + 1)) - 1))
        if name == "ISOLATION":
            causes = re.search(r"cause \(([^)]*)\)", fields)
            if not causes:
                problems.append(f"no isolation causes in '{fields}'")
                continue
            for item in causes.group(1).split(", "):
                cause = re.fullmatch(r"(\d+) (?:``(\w+)``|(\w+)\b.*)", item)
                if not cause:
                    problems.append(f"unparsed isolation cause '{item}'")
                    continue
                checks.append((f"BK_NI_ISO_CAUSE_{(cause.group(2) or cause.group(3)).upper()}",
                               int(cause.group(1))))
    missing = sorted(set(NI_FIELDS) - set(offsets))
    if missing:
        problems.append(f"registers not in the table: {', '.join(missing)}")

    # The RTL package gives the same offsets
    package = dict((name, int(value, 16)) for name, value in re.findall(
        r"localparam logic \[NI_OFFSET_W-1:0\] NI_REG_(\w+) = 10'h([0-9A-Fa-f]+);",
        pathlib.Path(axi_pkg).read_text()))
    if package != offsets:
        wrong = sorted(set(package.items()) ^ set(offsets.items()))
        problems.append(f"{axi_pkg} differs from the table in {wrong}")

    if problems:
        for problem in problems:
            print(f"check_regs: FAIL: {problem}")
        return None
    print(f"check_regs: {len(offsets)} interface registers parsed")
    return checks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--header", required=True)
    parser.add_argument("--doc", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--ni-doc", help="interface specification, by default ni.rst beside --doc")
    parser.add_argument("--axi-pkg",
                        help="RTL package of the interface offsets, by default rtl/bk_axi_pkg.sv")
    args = parser.parse_args()
    ni_doc = pathlib.Path(args.ni_doc or pathlib.Path(args.doc).with_name("ni.rst"))
    root = pathlib.Path(args.doc).resolve().parent.parent
    axi_pkg = pathlib.Path(args.axi_pkg or root / "rtl" / "bk_axi_pkg.sv")
    for path in (ni_doc, axi_pkg):
        if not path.is_file():
            raise SystemExit(f"check_regs: {path} not found")

    text = pathlib.Path(args.doc).read_text()
    checks = []

    # Largest value of each parameter
    largest = {}
    for row in table_rows(text, "Parameters\n----------"):
        match = re.fullmatch(r"(\d+) to (\d+)", row[1])
        if match:
            largest[row[0].strip("`")] = int(match.group(2))
    if "MAX_LEN" not in largest:
        raise SystemExit("check_regs: no range of MAX_LEN in the parameter table")

    # Registers and fields of the global window. A build field, named as its parameter or
    # with the parameter in parentheses, must hold the parameter's largest value.
    too_narrow = []
    for row in table_rows(text, "Global window:"):
        offset, name, _access, reset, fields = row
        name = name.strip("`")
        checks.append((f"BK_{name}_OFFSET", int(offset, 16)))
        if name == "ID":
            checks.append(("BK_ID_VALUE", int(reset, 16)))
        for high, low, field, parameter in re.findall(
                r"\[(\d+):(\d+)\] ``(\w+)``(?: \(``(\w+)``\))?", fields):
            width = int(high) - int(low) + 1
            checks.append((f"BK_{name}_{field}_SHIFT", int(low)))
            checks.append((f"BK_{name}_{field}_MASK", (1 << width) - 1))
            limit = largest.get(parameter or field) if name.startswith("BUILD") else None
            if limit is not None and limit >= 1 << width:
                too_narrow.append(f"{name}.{field} ({width} bits) cannot hold {limit}")
    if too_narrow:
        print(f"check_regs: FAIL: {'; '.join(too_narrow)}")
        return 1

    # Router window layout
    layout = table_rows(text, "Router windows\n~~~~~~~~~~~~~~")
    if layout != [["1", "``y``", "``x``", "Register offset"]]:
        raise SystemExit(f"check_regs: unexpected router window layout {layout}")
    checks.append(("BK_WINDOW_ROUTER", 1))
    checks.append(("BK_RTR_Y_SHIFT", 14))
    checks.append(("BK_RTR_X_SHIFT", 10))
    checks.append(("BK_RTR_SIZE", 1 << 10))
    checks.append(("BK_RTR_BASE(3, 5)", (1 << 18) | (5 << 14) | (3 << 10)))

    # Registers and fields of the router windows. A register whose fields are
    # those of another one has no macros of its own.
    router_rows = table_rows(text, "Router window:")
    if len(router_rows) < 18:
        raise SystemExit(f"check_regs: only {len(router_rows)} router window registers parsed")
    for row in router_rows:
        offset, name, _access, reset, fields = row
        name = name.strip("`")
        checks.append((f"BK_RTR_{name}_OFFSET", int(offset, 16)))
        for high, low, field in re.findall(r"\[(\d+):(\d+)\] ``(\w+)``", fields):
            width = int(high) - int(low) + 1
            checks.append((f"BK_RTR_{name}_{field}_SHIFT", int(low)))
            checks.append((f"BK_RTR_{name}_{field}_MASK", (1 << width) - 1))

    # Error codes
    for row in table_rows(text, "bits 34:32 are the code"):
        code, name = row[0], row[1].strip("`")
        checks.append((f"BK_{name}", int(code)))

    # Epoch phases
    for row in table_rows(text, "Epoch phases"):
        value, phase = row[0], row[1].split(",")[0].split()[0].upper()
        checks.append((f"BK_PHASE_{phase}", int(value)))

    if len(checks) < 20:
        raise SystemExit(f"check_regs: only {len(checks)} items parsed from {args.doc}")

    interface = ni_checks(ni_doc.read_text(), axi_pkg)
    if interface is None:
        return 1
    if len(interface) < 60:
        raise SystemExit(f"check_regs: only {len(interface)} items parsed from {ni_doc}")
    checks += interface

    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    source = build / "check_regs.c"
    header = pathlib.Path(args.header).resolve()
    lines = [f'#include "{header}"']
    for macro, value in checks:
        lines.append(f'_Static_assert(({macro}) == {value}u, "{macro} differs from the specification");')
    lines.append("int main(void) { return 0; }")
    source.write_text("\n".join(lines) + "\n")

    result = subprocess.run(["cc", "-std=c11", "-Wall", "-Werror", "-o", str(build / "check_regs"), str(source)],
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.stderr.write(result.stderr)
        print(f"check_regs: FAIL ({len(checks)} items)")
        return 1
    print(f"check_regs: {len(checks)} items of the specifications match {args.header}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
