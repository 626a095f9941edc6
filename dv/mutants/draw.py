#!/usr/bin/env python3
# Mutant draw

import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent

# Units with their files, share of mutants and how many of those are control faults
UNITS = [
    ("in_port", ("bk_in_port.sv",), 5, 3),
    ("route", ("bk_route.sv",), 5, 2),
    ("alloc", ("bk_alloc.sv",), 4, 2),
    ("xbar_out", ("bk_xbar_out.sv",), 5, 3),
    ("turn_ctl", ("bk_turn_ctl.sv",), 3, 2),
    ("region", ("bk_region.sv",), 3, 1),
    ("epoch", ("bk_epoch.sv", "bk_ingress.sv", "bk_epoch_root.sv", "bk_epoch_apb.sv"), 5, 2),
    ("ni_req", ("bk_ni_req.sv", "bk_ni_req_chan.sv", "bk_ni_req_rd.sv", "bk_ni_req_wr.sv"), 8, 4),
    ("ni_rob", ("bk_ni_rob.sv", "bk_ni_rob_pick.sv", "bk_ni_rob_rd.sv", "bk_ni_rob_timeout.sv"),
     9, 5),
    ("ni_tgt", ("bk_ni_tgt.sv", "bk_ni_tgt_in.sv", "bk_ni_tgt_time.sv", "bk_ni_tgt_pack.sv"), 8, 4),
    ("ni_regs", ("bk_ni_regs.sv",), 3, 1),
    ("ni_top", ("bk_ni.sv", "bk_retire_seq.sv", "bk_axi_noc.sv", "bk_ram.sv"), 2, 1),
]

# Top and file lists that elaborate a changed copy of each unit's files
MESH_BUILD = ("bk_noc", ("bk_noc.f",))
AXI_BUILD = ("bk_axi_noc", ("bk_noc.f", "bk_ram_models.f", "bk_axi_noc.f"))


def build_of(file_name):
    """Top and file lists of the design that holds an RTL file"""
    return AXI_BUILD if Path(file_name).name.startswith(("bk_ni", "bk_retire", "bk_ram",
                                                         "bk_axi")) else MESH_BUILD

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "caught_by", "counts"]


def block_of(unit):
    return "interface" if unit.startswith("ni_") else "mesh"


def counted(row):
    """Whether a row counts toward its unit's share"""
    return not row.get("counts", "").startswith("no")

DECLARATIONS = set("""
    input output inout logic wire reg bit byte int integer longint shortint parameter localparam
    typedef genvar import module package interface modport export function task struct enum var
""".split())
STRUCTURE = set("""
    always always_ff always_comb always_latch initial final begin end endcase endmodule
    endfunction endtask endpackage endinterface generate endgenerate fork join endproperty
    endsequence for foreach while repeat forever case casez casex unique unique0 priority break
    continue timeunit timeprecision
""".split())
KEYWORDS = DECLARATIONS | STRUCTURE | set("""
    assign if else return default assert assume cover property sequence automatic signed unsigned
    packed posedge negedge or and not iff disable void
""".split())
CHECKS = re.compile(r"\b(assert|assume|cover|restrict|property|sequence|expect)\b"
                    r"|\$(error|fatal|warning|info|display|write)\b")
SIMULATION_ONLY = re.compile(r"`(ifndef\s+SYNTHESIS|ifdef\s+(FORMAL|SIMULATION|VERILATOR|ASSERT\w*))\b")
OPEN = "([{"
CLOSE = ")]}"


# Candidate lines

COMMENT = re.compile(r'("(?:\\.|[^"\\\n])*")|//[^\n]*|/\*.*?\*/', re.DOTALL)


def blank_comments(lines):
    """Replace comments by blanks, keeping every column in place"""
    def blank(match):
        return match.group(1) or re.sub(r"[^\n]", " ", match.group(0))
    return COMMENT.sub(blank, "\n".join(lines)).split("\n")


def depth_change(code):
    return sum(char in OPEN for char in code) - sum(char in CLOSE for char in code)


def statement_text(code_lines, start):
    """Join the lines up to the ';' that ends the statement at depth zero"""
    depth = 0
    for index in range(start, min(len(code_lines), start + 400)):
        closed = False
        for char in code_lines[index]:
            if char in OPEN:
                depth += 1
            elif char in CLOSE:
                depth -= 1
            elif char == ";" and depth <= 0:
                closed = True
        if closed:
            return " ".join(code_lines[start:index + 1]), index
    return " ".join(code_lines[start:start + 400]), len(code_lines) - 1


def condition_end(code_lines, start):
    depth = 0
    for index in range(start, min(len(code_lines), start + 100)):
        depth += depth_change(code_lines[index])
        if depth <= 0:
            return index
    return start


def condition_of(code_lines, start, last):
    text = " ".join(code_lines[start:last + 1])
    match = re.search(r"\bif\s*\(", text)
    depth = 0
    for index in range(match.end() - 1, len(text)):
        depth += (text[index] == "(") - (text[index] == ")")
        if text[index] == ")" and depth == 0:
            return text[match.end():index]
    return text[match.end():]


def has_top_level_assignment(code):
    depth = 0
    for index, char in enumerate(code):
        if char in OPEN:
            depth += 1
        elif char in CLOSE:
            depth -= 1
        elif char == "=" and depth == 0:
            before = code[index - 1] if index else ""
            after = code[index + 1] if index + 1 < len(code) else ""
            if after != "=" and before not in "=!>":
                return True
    return False


def logic_lines(text_lines):
    """Return the indices of the logic lines, and the lines without comments"""
    code_lines = blank_comments(text_lines)
    genvars = set()
    for code in code_lines:
        for match in re.finditer(r"\bgenvar\s+(\w+(?:\s*,\s*\w+)*)", code):
            genvars.update(name.strip() for name in match.group(1).split(","))
    selected = []
    skip_until = -1
    block_end = None
    defines = []
    translate_off = False
    for index, code in enumerate(code_lines):
        raw = text_lines[index]
        stripped = code.strip()

        # Leave out code for simulation only
        if "translate_off" in raw or "synthesis_off" in raw:
            translate_off = True
        if "translate_on" in raw or "synthesis_on" in raw:
            translate_off = False
            continue
        if re.match(r"\s*`(ifdef|ifndef)\b", code):
            defines.append(bool(SIMULATION_ONLY.search(code)))
            continue
        if re.match(r"\s*`(else|elsif)\b", code):
            defines[-1:] = [False] * len(defines[-1:])
            continue
        if re.match(r"\s*`endif\b", code):
            defines[-1:] = []
            continue
        if translate_off or any(defines) or index <= skip_until:
            continue
        if block_end:
            if re.search(block_end, code):
                block_end = None
            continue
        if not stripped or "\t" in raw:
            continue
        match = re.match(r"\s*([`$]?\w+)", code)
        word = match.group(1) if match else ""

        # Leave out properties, checks, macros and declarations
        if word in ("property", "sequence"):
            block_end = r"\bend" + word + r"\b"
            continue
        if (CHECKS.search(code) or word.startswith("`") or word in DECLARATIONS
                or re.match(r"\s*default\s+(clocking|disable)\b", code)):
            _, skip_until = statement_text(code_lines, index)
            continue

        # Keep conditions unless they test only the reset and generate indices
        if re.search(r"\bif\s*\(", code) and word in ("if", "end", "else"):
            last = condition_end(code_lines, index)
            names = set(re.findall(r"\b[a-z_]\w*", condition_of(code_lines, index, last)))
            if names - genvars - {"rst_ni"}:
                selected.extend(range(index, last + 1))
            skip_until = last
            continue
        if word in STRUCTURE or word == "else":
            skip_until = condition_end(code_lines, index)
            continue

        # Keep labelled case items and assignments, leave out instances and declarations
        if word and word not in KEYWORDS and re.match(r"\s*[A-Za-z_]", code):
            statement, last = statement_text(code_lines, index)
            if re.match(r"\s*[\w']+(\s*,\s*[\w']+)*\s*:(?!:)", statement):
                selected.append(index)
                continue
            if not (re.match(r"\s*\w+(::\w+)?\s*#\s*\(", statement)
                    or re.match(r"\s*\w+(::\w+)?\s+\w+\s*\(", statement)
                    or not has_top_level_assignment(statement)):
                selected.extend(range(index, last + 1))
            skip_until = last
            continue

        # Keep continuous assignments, returns, default items and continuations
        if word in ("assign", "return"):
            _, last = statement_text(code_lines, index)
            selected.extend(range(index, last + 1))
            skip_until = last
        elif re.match(r"\s*default\s*:", code) or stripped.startswith(tuple("(!~&|^?:+-")):
            selected.append(index)
    return selected, code_lines


# Lines that feed only checks

STRIP = ROOT / "dv" / "formal" / "strip_sva.py"

# Builds that synthesis judges, with their tops, sizes and file lists
SYNTHESIS = {
    "mesh": (MESH_BUILD[0], "-G COLS=3 -G ROWS=3 -G FLIT_W=64", MESH_BUILD[1]),
    "axi": (AXI_BUILD[0], "-G COLS=2 -G ROWS=2 -G DATA_W=64 -G FLIT_W=72", AXI_BUILD[1]),
}
WRITTEN = re.compile(r"(?:^|[;:)]|\bassign\b|\bbegin\b|\belse\b)\s*([A-Za-z_]\w*)"
                     r"(?:\s*\[[^\]]*\]|\s*\.\s*\w+)*\s*(?:<=|[-+*/%&|^]?=)(?!=)")


def written_names(code):
    """Names on the left-hand side of the assignments of a line"""
    return sorted({match.group(1) for match in WRITTEN.finditer(code)} - KEYWORDS)


class Synthesis:
    """Names of each module that synthesis keeps once the checks are taken out"""

    def __init__(self, folder):
        self.folder = folder
        self.kept = None
        self.lines = {}

    def run(self, build):
        top, parameters, lists = SYNTHESIS[build]
        folder = self.folder / build
        files = " ".join(f"-F rtl/{name}" for name in lists)
        script = "; ".join([
            f"read_slang --keep-hierarchy --disable-instance-caching --top {top} {parameters} "
            f"{files}",
            f"hierarchy -top {top}",
            "tee -q -o modules.txt ls",
            "proc -noopt",
            "chformal -remove",
            "delete t:$print",
            "flatten",
            "opt_clean",
            "tee -q -o netlist.txt select -list w:* c:* m:*",
        ])

        # Reuse the last result while the RTL and the script are unchanged
        digest = hashlib.sha256(script.encode() + STRIP.read_bytes())
        for path in sorted((ROOT / "rtl").rglob("*")):
            if path.is_file():
                digest.update(str(path.relative_to(ROOT)).encode() + path.read_bytes())
        stamp = folder / "key"
        if stamp.exists() and stamp.read_text() == digest.hexdigest():
            print(f"draw: {build} build: synthesis result of {folder} is current")
            return self.survivors(folder, top)

        # Copy the RTL without its concurrent assertions and cover points
        if folder.exists():
            shutil.rmtree(folder)
        shutil.copytree(ROOT / "rtl", folder / "rtl")
        for directory in sorted({path.parent for path in (folder / "rtl").rglob("*.sv")}):
            sources = sorted(str(path) for path in directory.glob("*.sv"))
            result = subprocess.run([sys.executable, str(STRIP), "--out", str(directory)] + sources,
                                    capture_output=True, text=True)
            if result.returncode != 0:
                sys.exit(f"draw: {result.stderr.strip() or 'strip_sva failed'}")

        # Yosys hangs in abc with a long TMPDIR, so give it /tmp
        print(f"draw: {build} build: in {folder}: yosys -q -l yosys.log -p '{script}'", flush=True)
        if shutil.which("yosys") is None:
            sys.exit("draw: yosys is not on PATH")
        result = subprocess.run(["yosys", "-q", "-l", "yosys.log", "-p", script], cwd=folder,
                                env=dict(os.environ, TMPDIR="/tmp"), capture_output=True, text=True)
        if result.returncode != 0:
            log = (folder / "yosys.log").read_text() if (folder / "yosys.log").exists() else ""
            errors = [line for line in log.splitlines() if "error" in line.lower()][:20]
            sys.exit(f"draw: synthesis of the {build} build failed:\n"
                     + "\n".join(errors or [result.stderr.strip()]))
        stamp.write_text(digest.hexdigest())
        return self.survivors(folder, top)

    @staticmethod
    def survivors(folder, top):
        """Map each module in the build to the names that survive in any of its instances"""
        instances = {"": top}
        for line in (folder / "modules.txt").read_text().splitlines():
            module, _, path = line.strip().partition("$")
            if path.startswith(top + "."):
                instances[path[len(top) + 1:]] = module
        names = {module: set() for module in instances.values()}
        for line in (folder / "netlist.txt").read_text().splitlines():
            entry = line.partition("/")[2].replace("$flatten\\", "").replace("\\", "")
            parts = entry.replace("$driver$", "").split(".")
            cut = len(parts) - 1
            while ".".join(parts[:cut]) not in instances:
                cut -= 1
            names[instances[".".join(parts[:cut])]].update(re.sub(r"\[[^\]]*\]", "", part)
                                                           for part in parts[cut:])
        return names

    def check_only_lines(self, file_name):
        """Map each line of a file that writes names, none of which survives, to those names"""
        if file_name in self.lines:
            return self.lines[file_name]
        if self.kept is None:
            self.kept = [self.run(build) for build in SYNTHESIS]
        text = (ROOT / "rtl" / file_name).read_text()
        match = re.search(r"^\s*module\s+(\w+)", text, re.MULTILINE)
        builds = [kept[match.group(1)] for kept in self.kept if match and match.group(1) in kept]
        if not builds:
            sys.exit(f"draw: no synthesis build holds the module of {file_name}")
        kept = set().union(*builds)

        # Note the names that each line writes
        writes = {}
        blocks = []
        pending = []
        function = False
        for index, code in enumerate(blank_comments(text.splitlines())):
            # Skip functions and tasks, whose logic is judged where they are called
            if re.search(r"\b(function|task)\b", code):
                function = True
            if function:
                function = not re.search(r"\bend(function|task)\b", code)
                continue
            # Give a statement's names to its continued lines, and a block's to its condition
            names = written_names(code) or pending
            pending = names if ";" not in code else []
            writes.setdefault(index, set()).update(names)
            for _, under in blocks:
                under.update(names)
            for word in re.findall(r"\b(?:begin|end)\b", code):
                if word == "begin":
                    condition = re.search(r"\b(if|else)\b|^\s*[\w':, ]+:\s*begin", code)
                    blocks.append((index if condition else None, set()))
                elif blocks:
                    opener, under = blocks.pop()
                    if opener is not None:
                        writes[opener].update(under)

        found = {index + 1: sorted(names) for index, names in writes.items()
                 if names and not kept.intersection(names)}
        self.lines[file_name] = found
        return found


# Operators

def operand_end(code, start):
    """Return the index past the operand that starts at start, or None"""
    index = start
    while index < len(code) and code[index] == " ":
        index += 1
    while index < len(code) and code[index] in "!~":
        index += 1
    if index < len(code) and code[index] in OPEN:
        depth = 0
        while index < len(code):
            depth += (code[index] in OPEN) - (code[index] in CLOSE)
            index += 1
            if depth == 0:
                break
        else:
            return None
    else:
        begin = index
        while index < len(code) and (code[index].isalnum() or code[index] in "_'.$:"):
            if code[index] == ":" and not code.startswith("::", index) \
                    and not code.startswith("::", index - 1):
                break
            index += 1
        if index == begin:
            return None
    while index < len(code) and code[index] in "[.":
        if code[index] == ".":
            index += 1
            while index < len(code) and (code[index].isalnum() or code[index] == "_"):
                index += 1
            continue
        depth = 0
        while index < len(code):
            depth += (code[index] == "[") - (code[index] == "]")
            index += 1
            if depth == 0:
                break
        else:
            return None
    return index


def is_binary_at(code, index):
    before = code[:index].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


def substitute(pattern, replacement, binary=False):
    def operator(line, code):
        return [line[:match.start()] + replacement + line[match.end():]
                for match in re.finditer(pattern, code)
                if not binary or is_binary_at(code, match.start())]
    return operator


def drop_term(pattern, binary=False):
    def operator(line, code):
        variants = []
        for match in re.finditer(pattern, code):
            if binary and not is_binary_at(code, match.start()):
                continue
            end = operand_end(code, match.end())
            if end is None:
                continue
            start = match.start()
            while start > 0 and code[start - 1] == " ":
                start -= 1
            variants.append(line[:start] + line[end:])
        return variants
    return operator


def negate_if(line, code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return []
    start = match.end() - 1
    depth = 0
    for index in range(start, len(code)):
        depth += (code[index] == "(") - (code[index] == ")")
        if code[index] == ")" and depth == 0:
            if not re.search(r"[a-z]", code[start + 1:index]):
                return []
            return [line[:start + 1] + "!(" + line[start + 1:index] + ")" + line[index:]]
    return []


def swap_ternary(line, code):
    if code.count("?") != 1:
        return []
    question = code.index("?")
    depth = 0
    colon = end = None
    for index in range(question + 1, len(code)):
        char = code[index]
        if char in OPEN:
            depth += 1
        elif char in CLOSE:
            if depth == 0:
                end = index
                break
            depth -= 1
        elif depth == 0 and char == ":" and colon is None:
            if not code.startswith("::", index) and not code.startswith("::", index - 1):
                colon = index
        elif depth == 0 and char in ";," and colon is not None:
            end = index
            break
    if colon is None or end is None:
        return []
    first = line[question + 1:colon].strip()
    second = line[colon + 1:end].strip()
    if not first or not second or first == second:
        return []
    return [line[:question + 1] + " " + second + " : " + first + line[end:]]


CONSTANTS = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}


def invert_constant(line, code):
    match = re.search(r"(?<![=!<>])(<=|=)\s*('0|'1|1'b0|1'b1)\s*;", code)
    if not match:
        return []
    return [line[:match.start(2)] + CONSTANTS[match.group(2)] + line[match.end(2):]]


def stuck(value):
    def operator(line, code):
        match = re.match(r"(\s*(?:assign\s+)?[\w.\[\]:+\- ]+?\s*(?<![=!<>])(?:<=|=)\s*)(.+?)(\s*;\s*)$",
                         code)
        if not match or re.search(r"\b(if|for|case)\b", match.group(1)):
            return []
        rhs = match.group(2).strip()
        if rhs in CONSTANTS or rhs == value or "==" in match.group(1):
            return []
        return [line[:match.start(2)] + value + line[match.end(2):]]
    return operator


OPERATORS = {
    "negate_if": negate_if,
    "and_to_or": substitute(r"&&", "||"),
    "or_to_and": substitute(r"\|\|", "&&"),
    "drop_and_term": drop_term(r"&&"),
    "drop_or_term": drop_term(r"\|\|"),
    "eq_to_ne": substitute(r"(?<![=!<>])==(?!=)", "!="),
    "ne_to_eq": substitute(r"!=(?!=)", "=="),
    "lt_to_le": substitute(r"(?<![<])<(?![<=\-])", "<=", binary=True),
    "gt_to_ge": substitute(r"(?<![>\-=])>(?![>=])", ">=", binary=True),
    "ge_to_gt": substitute(r"(?<![>])>=", ">", binary=True),
    "swap_ternary": swap_ternary,
    "drop_not": substitute(r"!(?!=)", ""),
    "invert_constant": invert_constant,
    "plus_one_zero": substitute(r"(?<=\+ )1(?![\w'.])|(?<=\+)1(?![\w'.])|(?<=\+ 1'b)1|(?<=\+ 1'd)1", "0"),
    "minus_one_zero": substitute(r"(?<=- )1(?![\w'.])|(?<=-)1(?![\w'.])|(?<=- 1'b)1|(?<=- 1'd)1", "0"),
    "and_to_or_bits": substitute(r"(?<![&])&(?![&=])", "|", binary=True),
    "or_to_and_bits": substitute(r"(?<![|])\|(?![|=])", "&", binary=True),
    "drop_and_bits": drop_term(r"(?<![&])&(?![&=])", binary=True),
    "drop_or_bits": drop_term(r"(?<![|])\|(?![|=])", binary=True),
    "xor_to_xnor": substitute(r"(?<![~])\^(?![~=])", "~^", binary=True),
    "drop_invert": substitute(r"~(?![&|^])", ""),
    "stuck_zero": stuck("'0"),
    "stuck_one": stuck("'1"),
}


def load_operators(path):
    operators = {}
    for raw in path.read_text().splitlines():
        text = raw.split("#", 1)[0].strip()
        if text:
            name, kind = text.split()[:2]
            if kind not in ("control", "data"):
                sys.exit(f"draw: operator {name} has class {kind}, expected control or data")
            operators[name] = kind
    unknown = set(operators) - set(OPERATORS)
    if unknown:
        sys.exit(f"draw: no implementation for operators {sorted(unknown)}")
    return operators


def candidates_of(rtl, files, operators, synthesis, left_out=None):
    """Map file:line to the line's text and every change that the operators allow.

    Lines whose logic reaches only checks go to left_out instead, with the names they write.
    """
    found = {}
    for file_name in files:
        path = rtl / file_name
        if not path.exists():
            continue
        text_lines = path.read_text().splitlines()
        indices, code_lines = logic_lines(text_lines)
        check_only = synthesis.check_only_lines(file_name)
        for index in indices:
            line = text_lines[index]
            variants = [(name, kind, new.strip())
                        for name, kind in operators.items()
                        for new in OPERATORS[name](line, code_lines[index])
                        if new.strip() != line.strip()]
            if variants and index + 1 in check_only:
                if left_out is not None:
                    left_out[f"{file_name}:{index + 1}"] = (line.strip(), check_only[index + 1])
            elif variants:
                found[f"{file_name}:{index + 1}"] = (line.strip(), variants)
    return found


# The table

def read_table(path):
    """Rows and dropped rows, by the columns of the table's header line"""
    rows = []
    dropped = []
    if not path.exists():
        return rows, dropped
    columns = COLUMNS
    for raw in path.read_text().splitlines():
        if raw.startswith("id\t"):
            columns = raw.split("\t")
        elif raw.startswith("# dropped\t"):
            fields = raw.split("\t")[1:]
            row = dict.fromkeys(COLUMNS, "")
            row.update(zip(columns, fields[:len(columns)]))
            row["reason"] = fields[len(columns)] if len(fields) > len(columns) else ""
            dropped.append(row)
        elif raw and not raw.startswith("#"):
            row = dict.fromkeys(COLUMNS, "")
            row.update(zip(columns, raw.split("\t")))
            row["counts"] = row["counts"] or "yes"
            rows.append(row)
    return rows, dropped


def write_table(path, rows, dropped):
    lines = [
        "# Deliberate test bugs: each row is a one-line fault that run.py applies to a copy",
        "# of the RTL to check that its test fails. The product RTL never contains them.",
        "# A row counts toward its unit's share unless its counts cell reads no, with the reason.",
        "# Units: share of the mutants, control and data faults, files",
    ]
    for unit, files, share, control in UNITS:
        lines.append(f"# {unit}\t{share}\t{control} control\t{share - control} data\t{' '.join(files)}")
    lines.append("\t".join(COLUMNS))
    lines += ["\t".join(str(row[column]) for column in COLUMNS) for row in rows]
    lines += ["# dropped\t" + "\t".join([str(row.get(column, "")) for column in COLUMNS]
                                      + [row.get("reason", "")]) for row in dropped]
    path.write_text("\n".join(lines) + "\n")


# The draw

def shuffled(items, name, work):
    """Order items with shuf, from a random source derived from name"""
    source = work / "random_source"
    source.write_bytes(hashlib.shake_256(name.encode()).digest(1 << 20))
    result = subprocess.run(["shuf", f"--random-source={source}"],
                            input="".join(item + "\n" for item in items),
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def builds(rtl, file_name, line_number, new_text, work):
    """Elaborate a changed copy of the RTL"""
    copy = work / "rtl"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(rtl, copy)
    target = copy / file_name
    lines = target.read_text().splitlines(keepends=True)
    original = lines[line_number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[line_number - 1] = indent + new_text + ("\n" if original.endswith("\n") else "")
    target.write_text("".join(lines))
    top, lists = build_of(file_name)
    command = ["slang", "-q", "--top", top]
    for name in lists:
        command += ["-F", str(copy / name)]
    result = subprocess.run(command, capture_output=True, text=True)
    return result.returncode == 0


def draw(args, operators, synthesis, rows, dropped, work):
    rtl = ROOT / "rtl"
    numbers = [int(row["id"][1:]) for row in rows + dropped if re.fullmatch(r"M\d+", row.get("id", ""))]
    number = max(numbers, default=0) + 1
    added = []
    for unit, files, share, control in UNITS:
        if args.units and unit not in args.units:
            continue
        have = [row for row in rows if row["unit"] == unit and counted(row)]
        need = {
            "control": control - sum(row["class"] == "control" for row in have),
            "data": (share - control) - sum(row["class"] == "data" for row in have),
        }
        used = {(Path(row["file"]).name, row["old"]) for row in rows + dropped}
        left_out = {}
        candidates = candidates_of(rtl, files, operators, synthesis, left_out)
        print(f"draw: {unit}: {len(candidates)} candidate lines, {len(left_out)} left out that "
              f"feed only checks, {len(have)} rows counted, need {need['control']} control and "
              f"{need['data']} data")
        if need["control"] <= 0 and need["data"] <= 0:
            continue

        # Walk the lines in shuffled order and take the first change of a class still needed
        for key in shuffled(sorted(candidates), f"bukavu-noc mutants {unit}", work):
            if need["control"] <= 0 and need["data"] <= 0:
                break
            file_name, line_number = key.rsplit(":", 1)
            old, variants = candidates[key]
            if (file_name, old) in used:
                continue
            labels = [str(position) for position in range(len(variants))]
            for label in shuffled(labels, f"bukavu-noc mutants {unit} {file_name} {old}", work):
                name, kind, new = variants[int(label)]
                if need[kind] <= 0:
                    continue
                if not builds(rtl, file_name, int(line_number), new, work):
                    print(f"draw: {key} {name} does not build, next")
                    continue
                row = dict(zip(COLUMNS, [f"M{number:02d}", unit, f"rtl/{file_name}", line_number,
                                         kind, name, old, new, "", "yes"]))
                number += 1
                need[kind] -= 1
                used.add((file_name, old))
                added.append(row)
                print(f"draw: {row['id']} {unit} {kind} {key} {name}")
                break
        if need["control"] > 0 or need["data"] > 0:
            print(f"draw: {unit}: short by {max(need['control'], 0)} control and "
                  f"{max(need['data'], 0)} data faults, draw again when the unit has more logic")
    return added


def relocate(args, rows, dropped):
    """Follow rows whose line moved, and drop or report rows whose line is gone"""
    kept = []
    for row in rows:
        path = ROOT / "rtl" / Path(row["file"]).name
        lines = path.read_text().splitlines() if path.exists() else []
        number = int(row["line"])
        if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
            kept.append(row)
            continue
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) == 1:
            print(f"draw: {row['id']} moved from line {number} to {matches[0]}")
            row["line"] = str(matches[0])
            kept.append(row)
        elif not matches and args.drop_gone:
            print(f"draw: {row['id']} dropped, its line is gone from {row['file']}")
            row["reason"] = "line gone"
            dropped.append(row)
        else:
            where = "gone" if not matches else f"found on {len(matches)} lines"
            print(f"draw: {row['id']} line {number} of {row['file']} no longer matches ({where})")
            kept.append(row)
    return kept


def share_lines(rows):
    """Counted rows and control rows of each block against its share"""
    lines = []
    for block in ("mesh", "interface"):
        units = [unit for unit, _, _, _ in UNITS if block_of(unit) == block]
        kept = [row for row in rows if row["unit"] in units and counted(row)]
        share = sum(share for unit, _, share, _ in UNITS if unit in units)
        control = sum(control for unit, _, _, control in UNITS if unit in units)
        lines.append(f"{block}: {len(kept)} rows counted of its share of {share}, "
                     f"{sum(row['class'] == 'control' for row in kept)} control of {control}, "
                     f"{len([row for row in rows if row['unit'] in units]) - len(kept)} not counted")
    return lines


def mark_check_only(rows, synthesis):
    """Take rows whose line feeds only checks out of their unit's share"""
    for row in rows:
        file_name = Path(row["file"]).name
        path = ROOT / "rtl" / file_name
        lines = path.read_text().splitlines() if path.exists() else []
        number = int(row["line"])
        if not counted(row) or not 0 < number <= len(lines) or lines[number - 1].strip() != row["old"]:
            continue
        names = synthesis.check_only_lines(file_name).get(number)
        if names:
            verb = "feeds" if len(names) == 1 else "feed"
            row["counts"] = f"no: {', '.join(names)} {verb} only checks"
            print(f"draw: {row['id']} no longer counts toward {row['unit']}, "
                  f"{', '.join(names)} {verb} only checks")


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants into the mutant table.")
    parser.add_argument("--units", nargs="*", help="draw only for these units")
    parser.add_argument("--dry-run", action="store_true", help="print the draw, write nothing")
    parser.add_argument("--relocate", action="store_true",
                        help="update the line of rows whose text moved, then draw")
    parser.add_argument("--drop-gone", action="store_true",
                        help="with --relocate, remove rows whose line is gone")
    parser.add_argument("--drop", nargs="*", metavar="ID",
                        help="move these rows to the dropped list, then draw")
    parser.add_argument("--reason", default="does not build", help="reason recorded with --drop")
    parser.add_argument("--candidates", help="list the candidate lines of one unit and stop")
    parser.add_argument("--check-only", metavar="UNIT",
                        help="list the lines of one unit left out as they feed only checks, and stop")
    parser.add_argument("--no-draw", action="store_true",
                        help="drop, relocate and mark rows, but draw none")
    parser.add_argument("--build", default="build/mutants",
                        help="folder for the synthesis results that judge the checks")
    args = parser.parse_args()

    operators = load_operators(HERE / "operators.txt")
    table = HERE / "mutants.tsv"
    rows, dropped = read_table(table)
    synthesis = Synthesis((ROOT / args.build).resolve() / "checks")
    unit_files = {unit: files for unit, files, _, _ in UNITS}
    for name in (args.units or []) + [name for name in (args.candidates, args.check_only) if name]:
        if name not in unit_files:
            sys.exit(f"draw: unknown unit {name}, expected one of {' '.join(unit_files)}")

    if args.candidates:
        for key, (old, variants) in candidates_of(ROOT / "rtl", unit_files[args.candidates],
                                                  operators, synthesis).items():
            print(f"{key}\t{old}\t{' '.join(sorted({name for name, _, _ in variants}))}")
        return 0
    if args.check_only:
        left_out = {}
        candidates_of(ROOT / "rtl", unit_files[args.check_only], operators, synthesis, left_out)
        for key, (old, names) in left_out.items():
            print(f"{key}\t{old}\t{' '.join(names)}")
        return 0

    for identifier in args.drop or []:
        match = [row for row in rows if row["id"] == identifier]
        if not match:
            sys.exit(f"draw: no row {identifier} in {table}")
        match[0]["reason"] = args.reason
        dropped.append(match[0])
        rows.remove(match[0])
        print(f"draw: {identifier} dropped ({args.reason})")
    if args.relocate:
        rows = relocate(args, rows, dropped)
    mark_check_only(rows, synthesis)

    added = []
    if not args.no_draw:
        with tempfile.TemporaryDirectory() as work:
            added = draw(args, operators, synthesis, rows, dropped, Path(work))
    print(f"draw: {len(added)} rows added, {len(rows) + len(added)} in the table")
    for line in share_lines(rows + added):
        print(f"draw: {line}")
    if not args.dry_run:
        write_table(table, rows + added, dropped)
        print(f"draw: wrote {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
