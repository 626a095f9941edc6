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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--header", required=True)
    parser.add_argument("--doc", required=True)
    parser.add_argument("--build", required=True)
    args = parser.parse_args()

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
    print(f"check_regs: {len(checks)} items of the specification match {args.header}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
