#!/usr/bin/env python3
# Mutant draw

import argparse
import hashlib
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
    ("epoch", ("bk_epoch.sv", "bk_ingress.sv", "bk_epoch_root.sv"), 5, 2),
]

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "caught_by"]

DECLARATION_WORDS = {
    "input", "output", "inout", "logic", "wire", "reg", "bit", "byte", "int", "integer",
    "longint", "shortint", "parameter", "localparam", "typedef", "genvar", "import", "module",
    "package", "interface", "modport", "export", "function", "task", "struct", "enum", "var",
}
STRUCTURE_WORDS = {
    "always", "always_ff", "always_comb", "always_latch", "initial", "final", "begin", "end",
    "endcase", "endmodule", "endfunction", "endtask", "endpackage", "endinterface", "generate",
    "endgenerate", "fork", "join", "endproperty", "endsequence", "for", "foreach", "while",
    "repeat", "forever", "case", "casez", "casex", "unique", "unique0", "priority", "break",
    "continue", "timeunit", "timeprecision",
}
KEYWORDS = DECLARATION_WORDS | STRUCTURE_WORDS | {
    "assign", "if", "else", "return", "default", "assert", "assume", "cover", "property",
    "sequence", "automatic", "signed", "unsigned", "packed", "posedge", "negedge", "or", "and",
    "not", "iff", "disable", "void",
}
CHECK_PATTERN = re.compile(
    r"\b(assert|assume|cover|restrict|property|sequence|expect)\b|\$(error|fatal|warning|info|display|write)\b"
)
EXCLUDED_DEFINES = re.compile(r"`(ifndef\s+SYNTHESIS|ifdef\s+(FORMAL|SIMULATION|VERILATOR|ASSERT\w*))\b")
OPEN = "([{"
CLOSE = ")]}"


def load_operators(path):
    operators = {}
    for raw in path.read_text().splitlines():
        text = raw.split("#", 1)[0].strip()
        if not text:
            continue
        name, kind = text.split()[:2]
        if kind not in ("control", "data"):
            sys.exit(f"draw: operator {name} has class {kind}, expected control or data")
        operators[name] = kind
    unknown = set(operators) - set(OPERATORS)
    if unknown:
        sys.exit(f"draw: no implementation for operators {sorted(unknown)}")
    return operators


# Comment removal that keeps every column in place
def blank_comments(lines):
    result = []
    in_block = False
    for text in lines:
        chars = list(text)
        index = 0
        in_string = False
        while index < len(text):
            if in_block:
                if text.startswith("*/", index):
                    chars[index] = chars[index + 1] = " "
                    index += 2
                    in_block = False
                else:
                    chars[index] = " "
                    index += 1
                continue
            char = text[index]
            if in_string:
                if char == "\\":
                    index += 2
                    continue
                if char == '"':
                    in_string = False
                index += 1
                continue
            if char == '"':
                in_string = True
            elif text.startswith("//", index):
                for position in range(index, len(text)):
                    chars[position] = " "
                break
            elif text.startswith("/*", index):
                chars[index] = chars[index + 1] = " "
                index += 1
                in_block = True
            index += 1
        result.append("".join(chars))
    return result


def depth_change(code):
    depth = 0
    for char in code:
        if char in OPEN:
            depth += 1
        elif char in CLOSE:
            depth -= 1
    return depth


def ends_statement(code, depth):
    # Return the depth after the line and whether a ';' closed a statement at depth zero
    closed = False
    for char in code:
        if char in OPEN:
            depth += 1
        elif char in CLOSE:
            depth -= 1
        elif char == ";" and depth <= 0:
            closed = True
    return depth, closed


def first_word(code):
    match = re.match(r"\s*([`$]?\w+)", code)
    return match.group(1) if match else ""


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
            if after == "=" or before in "=!>":
                continue
            return True
    return False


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
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return text[match.end():index]
    return text[match.end():]


def statement_text(code_lines, start):
    depth = 0
    parts = []
    for index in range(start, min(len(code_lines), start + 400)):
        parts.append(code_lines[index])
        depth, closed = ends_statement(code_lines[index], depth)
        if closed:
            return " ".join(parts), index
    return " ".join(parts), len(code_lines) - 1


def logic_lines(text_lines):
    code_lines = blank_comments(text_lines)
    genvars = set()
    for code in code_lines:
        for match in re.finditer(r"\bgenvar\s+(\w+(?:\s*,\s*\w+)*)", code):
            genvars.update(name.strip() for name in match.group(1).split(","))
    selected = []
    skip_until = -1
    block_end = None
    define_stack = []
    translate_off = False
    for index, code in enumerate(code_lines):
        raw = text_lines[index]
        stripped = code.strip()

        # Follow synthesis-off regions
        if "translate_off" in raw or "synthesis_off" in raw:
            translate_off = True
        if "translate_on" in raw or "synthesis_on" in raw:
            translate_off = False
            continue
        if re.match(r"\s*`(ifdef|ifndef)\b", code):
            define_stack.append(bool(EXCLUDED_DEFINES.search(code)))
            continue
        if re.match(r"\s*`(else|elsif)\b", code):
            if define_stack:
                define_stack[-1] = False
            continue
        if re.match(r"\s*`endif\b", code):
            if define_stack:
                define_stack.pop()
            continue
        if translate_off or any(define_stack):
            continue

        # Skip the rest of an excluded statement or block
        if index <= skip_until:
            continue
        if block_end:
            if re.search(block_end, code):
                block_end = None
            continue
        if not stripped or "\t" in raw:
            continue
        word = first_word(code)

        # Properties and sequences
        if word in ("property", "sequence"):
            block_end = r"\bend" + word + r"\b"
            continue

        # Checks, macros and declarations run to the end of their statement
        if CHECK_PATTERN.search(code) or word.startswith("`") or word in DECLARATION_WORDS:
            _, skip_until = statement_text(code_lines, index)
            continue
        if word == "default" and re.match(r"\s*default\s+(clocking|disable)\b", code):
            _, skip_until = statement_text(code_lines, index)
            continue

        # Conditions, whose continuation lines belong to them
        if re.search(r"\bif\s*\(", code) and word in ("if", "end", "else"):
            last = condition_end(code_lines, index)
            names = set(re.findall(r"\b[a-z_]\w*", condition_of(code_lines, index, last)))
            if names - genvars - {"rst_ni"}:
                selected.extend(range(index, last + 1))
            skip_until = last
            continue

        # Structure lines, with any header continued on the next lines
        if word in STRUCTURE_WORDS or word == "else":
            skip_until = condition_end(code_lines, index)
            continue

        # Statements that start with a name: instance, declaration or assignment
        if word and word not in KEYWORDS and re.match(r"\s*[A-Za-z_]", code):
            statement, last = statement_text(code_lines, index)
            label = re.match(r"\s*[\w']+(\s*,\s*[\w']+)*\s*:(?!:)", statement)
            if label:
                selected.append(index)
                continue
            if (re.match(r"\s*\w+(::\w+)?\s*#\s*\(", statement)
                    or re.match(r"\s*\w+(::\w+)?\s+\w+\s*\(", statement)
                    or not has_top_level_assignment(statement)):
                skip_until = last
                continue
            selected.extend(range(index, last + 1))
            skip_until = last
            continue

        # Continuous assignments, returns, default case items and stray continuations
        if word in ("assign", "return"):
            _, last = statement_text(code_lines, index)
            selected.extend(range(index, last + 1))
            skip_until = last
            continue
        if word == "default" and re.match(r"\s*default\s*:", code):
            selected.append(index)
            continue
        if stripped.startswith(("(", "!", "~", "&", "|", "^", "?", ":", "+", "-")):
            selected.append(index)
    return selected, code_lines


# Operand scanning for the term-dropping operators
def operand_end(code, start):
    index = start
    while index < len(code) and code[index] == " ":
        index += 1
    while index < len(code) and code[index] in "!~":
        index += 1
    if index < len(code) and code[index] in OPEN:
        depth = 0
        while index < len(code):
            if code[index] in OPEN:
                depth += 1
            elif code[index] in CLOSE:
                depth -= 1
                if depth == 0:
                    index += 1
                    break
            index += 1
        else:
            return None
    else:
        begin = index
        while index < len(code) and (code[index].isalnum() or code[index] in "_'.$:"):
            if code[index] == ":" and not code.startswith("::", index) and not code.startswith("::", index - 1):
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
            if code[index] == "[":
                depth += 1
            elif code[index] == "]":
                depth -= 1
                if depth == 0:
                    index += 1
                    break
            index += 1
        else:
            return None
    return index


def is_binary_at(code, index):
    before = code[:index].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


def find_all(pattern, code):
    return [match for match in re.finditer(pattern, code)]


def replace_span(line, start, end, text):
    return line[:start] + text + line[end:]


def substitute(pattern, replacement, binary=False):
    def operator(line, code):
        variants = []
        for match in find_all(pattern, code):
            if binary and not is_binary_at(code, match.start()):
                continue
            variants.append(replace_span(line, match.start(), match.end(), replacement))
        return variants
    return operator


def drop_term(pattern, binary=False):
    def operator(line, code):
        variants = []
        for match in find_all(pattern, code):
            if binary and not is_binary_at(code, match.start()):
                continue
            end = operand_end(code, match.end())
            if end is None:
                continue
            start = match.start()
            while start > 0 and code[start - 1] == " ":
                start -= 1
            variants.append(replace_span(line, start, end, ""))
        return variants
    return operator


def negate_if(line, code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return []
    open_index = match.end() - 1
    depth = 0
    for index in range(open_index, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                condition = code[open_index + 1:index]
                if not re.search(r"[a-z]", condition):
                    return []
                return [line[:open_index + 1] + "!(" + line[open_index + 1:index] + ")" + line[index:]]
    return []


def swap_ternary(line, code):
    if code.count("?") != 1:
        return []
    question = code.index("?")
    depth = 0
    colon = None
    end = None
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
            if code.startswith("::", index) or code.startswith("::", index - 1):
                continue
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
    return [replace_span(line, match.start(2), match.end(2), CONSTANTS[match.group(2)])]


def stuck(value):
    def operator(line, code):
        match = re.match(r"(\s*(?:assign\s+)?[\w.\[\]:+\- ]+?\s*(?<![=!<>])(?:<=|=)\s*)(.+?)(\s*;\s*)$", code)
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


def variants_of(line, code, operators):
    found = []
    for name, kind in operators.items():
        for new in OPERATORS[name](line, code):
            if new.strip() != line.strip():
                found.append((name, kind, new.strip()))
    return found


def random_bytes(name, path):
    path.write_bytes(hashlib.shake_256(name.encode()).digest(1 << 20))


def shuffled(items, name, work):
    # shuf takes its randomness from a stream derived from the name, so the draw repeats
    source = work / "random_source"
    random_bytes(name, source)
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="".join(item + "\n" for item in items),
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def read_table(path):
    rows = []
    dropped = []
    if not path.exists():
        return rows, dropped
    for raw in path.read_text().splitlines():
        if raw.startswith("# dropped\t"):
            fields = raw.split("\t")[1:]
            row = dict(zip(COLUMNS, fields[:len(COLUMNS)]))
            row["reason"] = fields[len(COLUMNS)] if len(fields) > len(COLUMNS) else ""
            dropped.append(row)
            continue
        if not raw or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if fields[0] == "id":
            continue
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows, dropped


def write_table(path, rows, dropped):
    lines = [
        "# Deliberate test bugs: each row is a one-line fault that run.py applies to a copy",
        "# of the RTL to check that its test fails. The product RTL never contains them.",
        "# Units: share of the mutants, control and data faults, files",
    ]
    for unit, files, share, control in UNITS:
        lines.append(f"# {unit}\t{share}\t{control} control\t{share - control} data\t{' '.join(files)}")
    lines.append("\t".join(COLUMNS))
    for row in rows:
        lines.append("\t".join(str(row[column]) for column in COLUMNS))
    for row in dropped:
        fields = [str(row.get(column, "")) for column in COLUMNS] + [row.get("reason", "")]
        lines.append("# dropped\t" + "\t".join(fields))
    path.write_text("\n".join(lines) + "\n")


def builds(rtl, file_name, line_number, new_text, work):
    # Elaborate a mutated copy of the RTL to keep faults that do not compile out of the table
    copy = work / "rtl"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(rtl, copy)
    target = copy / file_name
    lines = target.read_text().splitlines(keepends=True)
    original = lines[line_number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    ending = "\n" if original.endswith("\n") else ""
    lines[line_number - 1] = indent + new_text + ending
    target.write_text("".join(lines))
    result = subprocess.run(
        ["slang", "-q", "--top", "bk_noc", "-F", str(copy / "bk_noc.f")],
        capture_output=True,
        text=True,
    )
    return result.returncode == 0


def candidates_of(rtl, files, operators):
    found = {}
    for file_name in files:
        path = rtl / file_name
        if not path.exists():
            continue
        text_lines = path.read_text().splitlines()
        indices, code_lines = logic_lines(text_lines)
        for index in indices:
            variants = variants_of(text_lines[index], code_lines[index], operators)
            if variants:
                found[f"{file_name}:{index + 1}"] = (text_lines[index].strip(), variants)
    return found


def next_id(rows):
    numbers = [int(row["id"][1:]) for row in rows if re.fullmatch(r"M\d+", row.get("id", ""))]
    return max(numbers, default=0) + 1


def draw(args, operators, rows, dropped, work):
    rtl = Path(args.rtl)
    number = next_id(rows + dropped)
    added = []
    for unit, files, share, control in UNITS:
        if args.units and unit not in args.units:
            continue
        have = [row for row in rows if row["unit"] == unit]
        need = {
            "control": control - sum(row["class"] == "control" for row in have),
            "data": (share - control) - sum(row["class"] == "data" for row in have),
        }
        used = {(Path(row["file"]).name, row["old"]) for row in rows + dropped}
        candidates = candidates_of(rtl, files, operators)
        print(f"draw: {unit}: {len(candidates)} candidate lines, "
              f"{len(have)} rows kept, need {need['control']} control and {need['data']} data")
        if need["control"] <= 0 and need["data"] <= 0:
            continue

        # Walk the lines in shuffled order and fault each one with a drawn operator
        for key in shuffled(sorted(candidates), f"bukavu-noc mutants {unit}", work):
            if need["control"] <= 0 and need["data"] <= 0:
                break
            file_name, line_text = key.rsplit(":", 1)
            old, variants = candidates[key]
            if (file_name, old) in used:
                continue
            labels = [f"{position}" for position in range(len(variants))]
            order = shuffled(labels, f"bukavu-noc mutants {unit} {file_name} {old}", work)
            for label in order:
                name, kind, new = variants[int(label)]
                if need[kind] <= 0:
                    continue
                if not args.no_build_check and not builds(rtl, file_name, int(line_text), new, work):
                    print(f"draw: {key} {name} does not build, next")
                    continue
                row = {
                    "id": f"M{number:02d}",
                    "unit": unit,
                    "file": f"rtl/{file_name}",
                    "line": line_text,
                    "class": kind,
                    "operator": name,
                    "old": old,
                    "new": new,
                    "caught_by": "",
                }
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


def maintain(args, rows, dropped):
    # Follow rows whose line moved, and report rows whose line is gone
    rtl = Path(args.rtl)
    kept = []
    for row in rows:
        path = rtl / Path(row["file"]).name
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


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants into the mutant table.")
    parser.add_argument("--rtl", default=str(ROOT / "rtl"), help="RTL folder to draw from")
    parser.add_argument("--table", default=str(HERE / "mutants.tsv"), help="mutant table")
    parser.add_argument("--operators", default=str(HERE / "operators.txt"), help="operator list")
    parser.add_argument("--units", nargs="*", help="draw only for these units")
    parser.add_argument("--dry-run", action="store_true", help="print the draw, write nothing")
    parser.add_argument("--no-build-check", action="store_true",
                        help="keep faults without elaborating them")
    parser.add_argument("--relocate", action="store_true",
                        help="update the line of rows whose text moved, then draw")
    parser.add_argument("--drop-gone", action="store_true",
                        help="with --relocate, remove rows whose line is gone")
    parser.add_argument("--drop", nargs="*", metavar="ID",
                        help="move these rows to the dropped list, then draw")
    parser.add_argument("--reason", default="does not build",
                        help="reason recorded with --drop")
    parser.add_argument("--no-draw", action="store_true", help="only drop or relocate rows")
    parser.add_argument("--candidates", help="list the candidate lines of one unit and stop")
    args = parser.parse_args()

    operators = load_operators(Path(args.operators))
    table = Path(args.table)
    rows, dropped = read_table(table)
    unit_names = [unit for unit, _, _, _ in UNITS]
    for name in (args.units or []) + ([args.candidates] if args.candidates else []):
        if name not in unit_names:
            sys.exit(f"draw: unknown unit {name}, expected one of {' '.join(unit_names)}")

    # List candidates only
    if args.candidates:
        files = dict((unit, files) for unit, files, _, _ in UNITS)[args.candidates]
        for key, (old, variants) in candidates_of(Path(args.rtl), files, operators).items():
            print(f"{key}\t{old}\t{' '.join(sorted({name for name, _, _ in variants}))}")
        return 0

    # Drop rows that do not build
    for identifier in args.drop or []:
        match = [row for row in rows if row["id"] == identifier]
        if not match:
            sys.exit(f"draw: no row {identifier} in {table}")
        match[0]["reason"] = args.reason
        dropped.append(match[0])
        rows.remove(match[0])
        print(f"draw: {identifier} dropped ({args.reason})")

    if args.relocate:
        rows = maintain(args, rows, dropped)
    added = []
    if not args.no_draw:
        with tempfile.TemporaryDirectory() as work:
            added = draw(args, operators, rows, dropped, Path(work))
    total = sum(share for _, _, share, _ in UNITS)
    print(f"draw: {len(added)} rows added, {len(rows) + len(added)} of {total} in the table")
    if not args.dry_run:
        write_table(table, rows + added, dropped)
        print(f"draw: wrote {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
