#!/usr/bin/env python3
# Equivalence proof of a surviving mutant

import argparse
import json
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
STRIP = ROOT / "dv" / "formal" / "strip_sva.py"
sys.path.insert(0, str(HERE))
sys.dont_write_bytecode = True
from draw import read_table  # noqa: E402
from run import apply  # noqa: E402

# Parameters of the proof build by unit: a 3x3 mesh, and the interface at its narrowest data
# and flit widths with its fewest slots and blocks
PARAMS = {
    "mesh": {"COLS": 3, "ROWS": 3, "FLIT_W": 64, "FIFO_DEPTH": 4},
    "bk_ni_req": {"COLS": 2, "ROWS": 2, "DATA_W": 32, "FLIT_W": 64, "ADDR_W": 32, "ID_W": 1,
                  "TILE_SHIFT": 24, "NI_SLOTS": 4, "W_BLOCKS": 2},
    "bk_ni_req_wr": {"DATA_W": 32, "FLIT_W": 64, "NI_SLOTS": 4, "W_BLOCKS": 2},
    "bk_ni_rob": {"DATA_W": 32, "FLIT_W": 64, "ID_W": 1, "NI_SLOTS": 4, "ROB_BLOCKS": 2},
}
TIMEOUT_S = 900

# Engines by unit. The interface miters assert every register and memory word equal, so
# induction of depth 1 closes them. Use Boolector there, because Yices and PDR did not finish
# the request unit's proofs within the time limit.
ENGINES = {"mesh": ("abc pdr", None), "ni": ("smtbmc boolector", 1)}


class Invariant:
    """The changed register equals the original one except where the condition holds.

    The condition is SystemVerilog over registers of the original copy, each written as
    {name}. Registers that the condition names are kept in the build even if nothing reads
    them, because the RTL assertions that read them are left out of the proof.
    """

    def __init__(self, register, condition):
        self.register = register
        self.condition = condition

    def names(self):
        return [self.register] + re.findall(r"\{(\w+)\}", self.condition)


# The invariant that each equivalence argument uses, by row. A row without one must keep every
# register equal.
#
# M25: the map step counter is read only in the map phase, and every phase change clears it,
# so the two copies differ only before the first phase change, in the boot phase.
# M51: a write packet that is stopped before its head is shown is discarded in that cycle, so
# the stop register only differs while no packet is held or the held one is already shown,
# where nothing reads it.
# M59: the B stability assertion reads the last B ID only after a cycle with B valid and not
# ready, and that cycle also loads the ID, so the reset value differs only while the
# assertion does not read it.
INVARIANTS = {
    "M25": Invariant("step_q", "{phase_q} == PHASE_BOOT"),
    "M51": Invariant("out_stop_q", "!{out_valid_q} || {out_shown_q}"),
    "M59": Invariant("past_bid_q", "!{past_b_q}"),
}


def log(text):
    print(f"equiv: {text}", flush=True)


def module_of(path):
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE)
    if not match:
        raise SystemExit(f"equiv: no module in {path}")
    return match.group(1)


def sources(folder):
    files = sorted(folder.glob("*.sv"))
    packages = [path for path in files if path.name.endswith("_pkg.sv")]

    # Put each package after the packages it imports
    ordered = []
    while packages:
        names = {path.stem for path in packages}
        ready = [path for path in packages
                 if not names & (set(re.findall(r"\b(\w+_pkg)::", path.read_text())) - {path.stem})]
        if not ready:
            raise SystemExit(f"equiv: packages import each other in {folder}")
        ordered += ready
        packages = [path for path in packages if path not in ready]
    return ordered + [path for path in files if path not in ordered]


def strip(source, target):
    if target.exists():
        shutil.rmtree(target)
    subprocess.run([sys.executable, str(STRIP), "--out", str(target)] + [str(path) for path in sources(source)],
                   check=True, stdout=subprocess.DEVNULL)


def params_of(row, top):
    if top in PARAMS:
        return PARAMS[top]
    if row["unit"].startswith("ni_"):
        raise SystemExit(f"equiv: no proof parameters for {top}")
    return PARAMS["mesh"]


def keep_command(invariant):
    """Yosys command that keeps the registers an invariant names"""
    if invariant is None:
        return ""
    return "setattr -set keep 1 " + " ".join(f"w:{name}" for name in invariant.names()) + "; "


def interface(folder, top, params, invariant, work):
    """Ports and register names of the flattened original module"""
    options = " ".join(f"-G {key}={value}" for key, value in params.items())
    files = " ".join(str(path) for path in sources(folder))
    json_path = work / "gold.json"
    script = (f"read_slang --top {top} {options} {files}; {keep_command(invariant)}prep -top {top}; "
              f"flatten; opt_clean; write_json {json_path}")
    done = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if done.returncode != 0:
        raise SystemExit(f"equiv: yosys could not read {top}:\n{done.stderr[-2000:]}")
    module = json.loads(json_path.read_text())["modules"][top]
    ports = [(name, port["direction"], len(port["bits"])) for name, port in module["ports"].items()]

    # Name every register by the net on its output, and note those without a reset
    flop_bits = set()
    plain_bits = set()
    for cell in module["cells"].values():
        if cell["type"] in ("$dff", "$adff", "$dffe", "$adffe", "$sdff", "$sdffe", "$aldff", "$dffsr"):
            bits = [bit for bit in cell["connections"]["Q"] if isinstance(bit, int)]
            flop_bits.update(bits)
            if cell["type"] in ("$dff", "$dffe"):
                plain_bits.update(bits)
    registers = []
    plain = []
    for name, net in module["netnames"].items():
        if net.get("hide_name") or name.startswith("$"):
            continue
        if net["bits"] and all(isinstance(bit, int) and bit in flop_bits for bit in net["bits"]):
            registers.append(name)
            if all(bit in plain_bits for bit in net["bits"]):
                plain.append(name)

    # Name every word of a written memory, which has no reset. A ROM that synthesis made from a
    # case statement keeps its initial contents
    words = []
    for cell in module["cells"].values():
        if cell["type"].startswith("$mem") and int(cell["parameters"]["WR_PORTS"], 2) > 0:
            memory = cell["parameters"]["MEMID"].lstrip("\\")
            offset = int(cell["parameters"]["OFFSET"], 2)
            words += [f"{memory}[{offset + index}]" for index in range(int(cell["parameters"]["SIZE"], 2))]
    return ports, sorted(registers), sorted(plain) + words


def reference(instance, name):
    """Hierarchical reference to a flattened net name"""
    parts = name.split(".")
    return ".".join([instance] + parts)


def miter(top, params, ports, registers, unreset, invariant):
    lines = [
        "// Miter of an original module and its mutant",
        "",
        "module fv_equiv",
        "  import bk_pkg::*;",
        "(",
    ]
    inputs = [(name, width) for name, direction, width in ports if direction == "input"]
    outputs = [(name, width) for name, direction, width in ports if direction == "output"]
    lines.append(",\n".join(f"  input logic [{width - 1}:0] {name}" for name, width in inputs))
    lines += [");", ""]
    for name, width in outputs:
        lines.append(f"  logic [{width - 1}:0] gold_{name};")
        lines.append(f"  logic [{width - 1}:0] gate_{name};")
    for instance in ("gold", "gate"):
        module = top if instance == "gold" else f"{top}_mutant"
        overrides = ", ".join(f".{key}({value})" for key, value in params.items())
        connections = [f".{name}({name})" for name, _ in inputs]
        connections += [f".{name}({instance}_{name})" for name, _ in outputs]
        lines.append(f"  {module} #({overrides}) {instance} ({', '.join(connections)});")
    lines += [
        "",
        "  // Start both copies from reset, which may come again at any time",
        "  logic started_q = 1'b0;",
        "",
        "  always_ff @(posedge clk_i) started_q <= 1'b1;",
        "",
        "  // Power both copies up alike where reset leaves the contents, in registers and memory",
        "  // words without reset",
        "  always_comb begin",
        "    if (!started_q) begin",
        "      assume (!rst_ni);",
    ]
    for name in unreset:
        lines.append(f"      assume ({reference('gold', name)} == {reference('gate', name)});")
    lines += [
        "    end",
        "  end",
        "",
        "  always_comb begin",
        "    if (started_q) begin",
    ]
    for name, _ in outputs:
        lines.append(f"    a_out_{name} : assert (gold_{name} == gate_{name});")
    by_leaf = {name.split(".")[-1]: name for name in registers}
    condition = None
    if invariant is not None:
        condition = re.sub(r"\{(\w+)\}", lambda match: reference("gold", by_leaf[match.group(1)]),
                           invariant.condition)
    for index, name in enumerate(registers):
        if invariant is not None and name.split(".")[-1] == invariant.register:
            lines.append(f"    a_invariant : assert (({condition}) "
                         f"|| {reference('gold', name)} == {reference('gate', name)});")
        else:
            lines.append(f"    a_reg_{index} : assert ({reference('gold', name)} == {reference('gate', name)});")
    for index, name in enumerate(name for name in unreset if name not in registers):
        lines.append(f"    a_word_{index} : assert ({reference('gold', name)} == {reference('gate', name)});")
    lines += ["    end", "  end", "", "endmodule", ""]
    return "\n".join(lines)


def prove(row, build):
    invariant = INVARIANTS.get(row["id"])
    work = build / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)

    # Copy the RTL, change the row's line in one copy and rename its module
    gold_src = work / "gold_tree" / "rtl"
    gate_src = work / "gate_tree" / "rtl"
    shutil.copytree(ROOT / "rtl", gold_src)
    shutil.copytree(ROOT / "rtl", gate_src)
    error = apply(row, work / "gate_tree")
    if error:
        raise SystemExit(f"equiv: {row['id']} is stale: {error}")
    target = gate_src / Path(row["file"]).name
    top = module_of(target)
    text = re.sub(rf"\bmodule\s+{top}\b", f"module {top}_mutant", target.read_text())
    target.write_text(text)
    strip(gold_src, work / "gold")
    strip(gate_src, work / "gate")

    params = params_of(row, top)
    ports, registers, unreset = interface(work / "gold", top, params, invariant, work)
    names = [name.split(".")[-1] for name in registers]
    if invariant is None:
        log(f"{row['id']}: {top}, {len(ports)} ports, {len(registers)} registers, "
            f"{len(unreset)} without reset, all equal")
    else:
        for needed in invariant.names():
            if names.count(needed) != 1:
                raise SystemExit(f"equiv: {top} has {names.count(needed)} registers named {needed}")
        log(f"{row['id']}: {top}, {len(ports)} ports, {len(registers)} registers, "
            f"{len(unreset)} without reset, {invariant.register} equal unless {invariant.condition}")

    # Read the mutant's file alone on top of the original design
    (work / "fv_equiv.sv").write_text(miter(top, params, ports, registers, unreset, invariant))
    gold_files = [path.name for path in sources(work / "gold")]
    mutant = work / f"{target.stem}_mutant.sv"
    shutil.copy(work / "gate" / target.name, mutant)
    files = [f"gold/{name}" for name in gold_files] + [mutant.name, "fv_equiv.sv"]
    engine, depth = ENGINES["ni" if row["unit"].startswith("ni_") else "mesh"]
    sby = [
        "[options]", "mode prove", f"timeout {TIMEOUT_S}",
    ] + ([f"depth {depth}"] if depth else []) + [
        "",
        "[engines]", engine, "",
        "[script]",
        "read_slang --relax-enum-conversions --top fv_equiv " + " ".join(Path(name).name for name in files),
    ] + ([keep_command(invariant).rstrip("; ")] if invariant else []) + [
        "prep -top fv_equiv", "async2sync", "",
        "[files]",
    ] + [str(work / name) for name in files]
    (work / "equiv.sby").write_text("\n".join(sby) + "\n")
    started = time.monotonic()
    done = subprocess.run(["sby", "-f", "equiv.sby"], cwd=work, capture_output=True, text=True,
                          timeout=TIMEOUT_S + 60)
    (work / "sby.log").write_text(done.stdout + done.stderr)
    match = re.search(r"DONE \((\w+), rc=(\d+)\)", done.stdout)
    status = match.group(1) if match else f"ERROR (exit {done.returncode})"
    log(f"{row['id']}: {status} in {time.monotonic() - started:.0f} s, log {work / 'sby.log'}")
    return status == "PASS"


def main():
    parser = argparse.ArgumentParser(description="Prove surviving mutants equivalent to the original.")
    parser.add_argument("--table", default=str(HERE / "mutants.tsv"))
    parser.add_argument("--build", default=str(ROOT / "build" / "equiv"))
    parser.add_argument("ids", nargs="*", help="rows to prove, every row marked equivalent when empty")
    args = parser.parse_args()

    if shutil.which("sby") is None or shutil.which("yosys") is None:
        log("sby and yosys are needed")
        return 1
    rows, _ = read_table(Path(args.table))
    selected = [row for row in rows if (row["id"] in args.ids if args.ids
                                        else row["caught_by"].startswith("equivalent:"))]
    if not selected or (args.ids and len(selected) != len(args.ids)):
        log("no such rows")
        return 1
    build = Path(args.build).resolve()
    results = [prove(row, build) for row in selected]
    print(f"{sum(results)} passed, {len(results) - sum(results)} failed")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
