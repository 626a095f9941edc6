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


# Check-only feeds

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<number>\d[\d_]*\s*'[sS]?[bBoOdDhH]\s*[\w?]+|'[sS]?[bBoOdDhH]\s*[\w?]+|'[01xXzZ]\b|\d[\d_]*(?:\.\d+)?)
  | (?P<name>[A-Za-z_][\w$]*)
  | (?P<system>\$[A-Za-z_]\w*)
  | (?P<directive>`\w+)
  | (?P<operator><<<=|>>>=|<<=|>>=|===|!==|==\?|!=\?|\|->|\|=>|->|\#\#|::|\+:|-:|<=|>=|==|!=|&&|\|\||\+\+|--
                  |\+=|-=|\*=|/=|%=|&=|\|=|\^=|~&|~\||~\^|\^~|\*\*|<<<|>>>|<<|>>|.)
""", re.VERBOSE)
ASSIGN_OPERATORS = {"=", "<=", "+=", "-=", "*=", "/=", "%=", "&=", "|=", "^=", "<<=", ">>=", "<<<=",
                    ">>>="}
PROCEDURES = {"always", "always_ff", "always_comb", "always_latch", "initial", "final"}
CHECK_WORDS = {"assert", "assume", "cover", "restrict", "expect"}
VARIABLE_TYPES = {"logic", "wire", "reg", "bit", "byte", "int", "integer", "longint", "shortint",
                  "var", "automatic", "static", "const", "signed", "unsigned", "genvar"}
SKIPPED_ITEMS = {"import", "typedef", "localparam", "parameter", "genvar", "export", "timeunit",
                 "timeprecision"}
ENDS = {"property": "endproperty", "sequence": "endsequence", "clocking": "endclocking",
        "covergroup": "endgroup", "checker": "endchecker"}
CHECK = "<check>"
ROOT_NODE = "<root>"


class Token:
    def __init__(self, kind, text, line):
        self.kind = kind
        self.text = text
        self.line = line


def tokens_of(text_lines):
    """Tokens of a file without comments, strings and code for simulation only"""
    code_lines = blank_comments(text_lines)
    kept = []
    defines = []
    translate_off = False
    for raw, code in zip(text_lines, code_lines):
        if "translate_off" in raw or "synthesis_off" in raw:
            translate_off = True
        if "translate_on" in raw or "synthesis_on" in raw:
            translate_off = False
            kept.append("")
            continue
        if re.match(r"\s*`(ifdef|ifndef)\b", code):
            defines.append(bool(SIMULATION_ONLY.search(code)))
            code = ""
        elif re.match(r"\s*`(else|elsif)\b", code):
            defines[-1:] = [False] * len(defines[-1:])
            code = ""
        elif re.match(r"\s*`endif\b", code):
            defines[-1:] = []
            code = ""
        kept.append("" if translate_off or any(defines) else code)
    text = re.sub(r'"(?:\\.|[^"\\\n])*"', '""', "\n".join(kept))
    tokens = []
    line = 1
    for match in TOKEN.finditer(text):
        kind = match.lastgroup
        if kind != "space":
            tokens.append(Token(kind, match.group(), line))
        line += match.group().count("\n")
    return tokens


class Construct:
    """A piece of logic: the names it writes, the names it reads and the lines it stands on"""

    def __init__(self, sources=()):
        self.targets = set()
        self.sources = set(sources)
        self.lines = set()


class Module:
    def __init__(self, name, path):
        self.name = name
        self.path = path
        self.ports = {}
        self.constructs = []
        self.instances = []
        self.live = None


class Parser:
    """Statement-level reader of the synthesizable subset that the RTL uses.

    Each assignment, condition, case item and instance connection becomes a construct with the
    names it writes and reads. A condition writes every name that the statements under it write.
    Checks (concurrent and immediate assertions, cover points, properties, system tasks such as
    $error, initial and final blocks) write the check node only. A statement that the reader
    does not recognise writes the root node, so it is always counted as taped-out logic.
    """

    def __init__(self, tokens, path):
        self.tokens = tokens
        self.path = path
        self.index = 0
        self.module = None
        self.modules = []
        self.controls = []
        self.function = None

    # Token access

    def peek(self, offset=0):
        index = self.index + offset
        return self.tokens[index] if index < len(self.tokens) else None

    def text(self, offset=0):
        token = self.peek(offset)
        return token.text if token else ""

    def take(self):
        token = self.peek()
        self.index += 1
        return token

    def group_end(self, start):
        """Index past the bracket group that opens at start"""
        depth = 0
        for index in range(start, len(self.tokens)):
            text = self.tokens[index].text
            if text in OPEN:
                depth += 1
            elif text in CLOSE:
                depth -= 1
                if depth == 0:
                    return index + 1
        raise ValueError(f"unbalanced bracket on line {self.tokens[start].line}")

    def statement_end(self, start):
        """Index past the ';' that ends the statement at start, at bracket depth zero"""
        index = start
        while index < len(self.tokens):
            text = self.tokens[index].text
            if text in OPEN:
                index = self.group_end(index)
                continue
            if text == ";":
                return index + 1
            index += 1
        raise ValueError(f"statement without ';' from line {self.tokens[start].line}")

    def skip_to_word(self, word):
        while self.peek() and self.text() != word:
            self.index += 1
        self.index += 1
        self.skip_label()

    def skip_label(self):
        if self.text() == ":" and self.peek(1) and self.peek(1).kind == "name":
            self.index += 2

    # Names

    @staticmethod
    def names(tokens):
        found = set()
        for position, token in enumerate(tokens):
            if token.kind != "name" or token.text in KEYWORDS or token.text in VARIABLE_TYPES:
                continue
            before = tokens[position - 1].text if position else ""
            after = tokens[position + 1].text if position + 1 < len(tokens) else ""
            if before in (".", "::") or after == "::":
                continue
            found.add(token.text)
        return found

    @staticmethod
    def written(tokens):
        """Names written by the left-hand side of an assignment, and names read by its indices"""
        targets = set()
        sources = set()
        depth = 0
        for position, token in enumerate(tokens):
            if token.text == "[":
                depth += 1
            elif token.text == "]":
                depth -= 1
            elif token.kind == "name":
                before = tokens[position - 1].text if position else ""
                if before in (".", "::") or token.text in KEYWORDS:
                    continue
                (sources if depth else targets).add(token.text)
        return targets, sources

    def add(self, construct, tokens, targets=None):
        construct.lines.update(token.line for token in tokens)
        if targets is not None:
            self.write(construct, targets)
        self.module.constructs.append(construct)
        return construct

    def write(self, construct, targets):
        construct.targets.update(targets)
        for control in self.controls:
            control.targets.update(targets)

    def check(self, start):
        """Record the tokens from start to here as a check"""
        self.add(Construct(), self.tokens[start:self.index], {CHECK})

    def unknown(self, start):
        """Record a statement the reader does not know as taped-out logic that reads its names"""
        tokens = self.tokens[start:self.index]
        self.add(Construct(self.names(tokens)), tokens, {ROOT_NODE})

    # Files and modules

    def parse(self):
        while self.peek():
            if self.text() in ("module", "macromodule"):
                self.parse_module()
            elif self.text() in ("package", "interface", "program"):
                self.skip_to_word("end" + self.text())
            else:
                self.index += 1
        return self.modules

    def parse_module(self):
        self.index += 1
        self.module = Module(self.take().text, self.path)
        self.modules.append(self.module)
        while self.text() == "import":
            self.index = self.statement_end(self.index)
        if self.text() == "#":
            self.index = self.group_end(self.index + 1)
        if self.text() == "(":
            end = self.group_end(self.index)
            self.parse_ports(self.tokens[self.index + 1:end - 1])
            self.index = end
        self.index = self.statement_end(self.index)
        self.parse_items(("endmodule",))
        self.index += 1
        self.skip_label()

    def parse_ports(self, tokens):
        direction = None
        segment = []
        depth = 0
        for token in tokens + [Token("operator", ",", 0)]:
            if token.text in OPEN:
                depth += 1
            elif token.text in CLOSE:
                depth -= 1
            if token.text == "," and depth == 0:
                names = [item.text for item in segment if item.kind == "name"]
                words = set(names)
                for word in ("input", "output", "inout", "ref"):
                    if word in words:
                        direction = word
                level = 0
                name = None
                for item in segment:
                    if item.text in OPEN:
                        level += 1
                    elif item.text in CLOSE:
                        level -= 1
                    elif item.text == "=" and level == 0:
                        break
                    elif item.kind == "name" and level == 0:
                        name = item.text
                if name and direction:
                    self.module.ports[name] = direction
                segment = []
            else:
                segment.append(token)

    # Module items

    def parse_items(self, stops):
        while self.peek() and self.text() not in stops:
            self.parse_item()

    def parse_block_items(self):
        if self.text() == "begin":
            self.index += 1
            self.skip_label()
            self.parse_items(("end",))
            self.index += 1
            self.skip_label()
        else:
            self.parse_item()

    def parse_item(self):
        start = self.index
        word = self.text()
        if word in (";", "generate", "endgenerate"):
            self.index += 1
        elif self.peek().kind == "directive":
            line = self.peek().line
            while self.peek() and self.peek().line == line:
                self.index += 1
        elif word == "begin":
            self.parse_block_items()
        elif word in SKIPPED_ITEMS:
            self.index = self.statement_end(self.index)
        elif word in ENDS:
            self.skip_to_word(ENDS[word])
            self.check(start)
        elif word == "default" and self.text(1) in ("clocking", "disable"):
            if self.text(1) == "clocking":
                self.skip_to_word("endclocking")
            else:
                self.index = self.statement_end(self.index)
            self.check(start)
        elif word in ("function", "task"):
            self.parse_function()
        elif word == "assign":
            self.parse_assign()
        elif word in PROCEDURES:
            self.index += 1
            if self.text() == "@":
                self.index += 1
                self.index = self.group_end(self.index) if self.text() == "(" else self.index + 1
            tokens = self.tokens[start:self.index]
            self.controls.append(self.add(Construct(self.names(tokens)), tokens))
            self.parse_statement(checking=word in ("initial", "final"))
            self.controls.pop()
        elif word in CHECK_WORDS or (self.text(1) == ":" and self.text(2) in CHECK_WORDS):
            self.parse_statement(checking=True)
        elif word == "if":
            self.parse_generate_if()
        elif word == "for":
            self.index += 1
            self.index = self.group_end(self.index)
            self.parse_block_items()
        elif word in ("case", "casez", "casex"):
            self.parse_case(generate=True)
        elif self.peek().kind == "system":
            self.index = self.statement_end(self.index)
            self.check(start)
        elif word in ("end", "else", "endcase", "endfunction", "endtask", "join"):
            raise ValueError(f"unexpected '{word}' on line {self.peek().line}")
        elif self.peek().kind == "name":
            self.parse_declaration_or_instance()
        else:
            self.index = self.statement_end(self.index)
            self.unknown(start)

    def parse_function(self):
        start = self.index
        header_end = self.statement_end(self.index)
        header = self.tokens[start:header_end]
        opening = next((position for position, token in enumerate(header) if token.text in "(;"), 0)
        name = header[opening - 1].text
        closing = "end" + self.text()
        self.index = header_end
        outer_controls, outer_function = self.controls, self.function
        self.controls, self.function = [], name
        self.add(Construct(), header, {name})
        while self.peek() and self.text() != closing:
            self.parse_statement()
        self.index += 1
        self.skip_label()
        self.controls, self.function = outer_controls, outer_function

    def parse_assign(self):
        self.index += 1
        end = self.statement_end(self.index)
        depth = 0
        part = [self.tokens[self.index - 1]]
        for token in self.tokens[self.index:end]:
            if token.text in OPEN:
                depth += 1
            elif token.text in CLOSE:
                depth -= 1
            if token.text in (",", ";") and depth == 0:
                if not self.assignment(part, "="):
                    raise ValueError(f"assign without '=' on line {part[0].line}")
                part = []
            else:
                part.append(token)
        self.index = end

    def assignment(self, tokens, operator_text=None):
        """Record an assignment statement; return False when it has no assignment operator"""
        depth = 0
        for position, token in enumerate(tokens):
            if token.text in OPEN:
                depth += 1
            elif token.text in CLOSE:
                depth -= 1
            elif depth == 0 and (token.text in ASSIGN_OPERATORS if operator_text is None
                                 else token.text == operator_text):
                targets, index_names = self.written(tokens[:position])
                sources = index_names | self.names(tokens[position + 1:])
                if token.text != "=" and token.text != "<=":
                    sources |= targets
                self.add(Construct(sources), tokens, targets)
                return True
            elif depth == 0 and token.text in ("++", "--"):
                targets, index_names = self.written([item for item in tokens if item is not token])
                self.add(Construct(targets | index_names), tokens, targets)
                return True
        return False

    def parse_generate_if(self):
        control = Construct()
        start = self.index
        self.index += 1
        self.index = self.group_end(self.index)
        self.add(control, self.tokens[start:self.index])
        self.controls.append(control)
        self.parse_block_items()
        if self.text() == "else":
            control.lines.add(self.peek().line)
            self.index += 1
            if self.text() == "if":
                self.parse_generate_if()
            else:
                self.parse_block_items()
        self.controls.pop()

    def parse_declaration_or_instance(self):
        start = self.index
        end = self.statement_end(self.index)
        tokens = self.tokens[start:end]
        position = 0
        if len(tokens) > 2 and tokens[1].text == "::":
            position = 2
        position += 1
        if position < len(tokens) and tokens[position].text == "#":
            position = self.group_end(start + position + 1) - start
        if (position + 1 < len(tokens) and tokens[position].kind == "name"
                and tokens[position + 1].text == "("):
            self.parse_instance(tokens[0].text, tokens, position)
            self.index = end
            return
        self.index = end
        self.declaration(tokens)

    def declaration(self, tokens):
        """Record the initial values of a declaration, which are assignments"""
        depth = 0
        part = []
        for token in tokens:
            if token.text in OPEN:
                depth += 1
            elif token.text in CLOSE:
                depth -= 1
            if token.text in (",", ";") and depth == 0:
                if any(item.text == "=" for item in part):
                    equals = next(index for index, item in enumerate(part) if item.text == "=")
                    name = [item for item in part[:equals] if item.kind == "name"][-1:]
                    self.add(Construct(self.names(part[equals + 1:])), part,
                             {name[0].text} if name else {ROOT_NODE})
                part = []
            else:
                part.append(token)

    def parse_instance(self, module_name, tokens, position):
        node = f"<instance {len(self.module.instances)}>"
        header = Construct()
        self.add(header, tokens[:position + 2], {node})
        connections = []
        inner = tokens[position + 2:-2]
        depth = 0
        part = []
        for token in inner + [Token("operator", ",", 0)]:
            if token.text in OPEN:
                depth += 1
            elif token.text in CLOSE:
                depth -= 1
            if token.text == "," and depth == 0:
                if part and part[0].text == "." and len(part) > 1 and part[1].text != "*":
                    port = part[1].text
                    expression = part[2:] if len(part) > 2 else [part[1]]
                    construct = Construct(self.names(expression))
                    self.add(construct, part)
                    connections.append((port, construct))
                elif part:
                    construct = Construct(self.names(part))
                    self.add(construct, part)
                    connections.append((None, construct))
                part = []
            else:
                part.append(token)
        self.module.instances.append((module_name, node, header, connections, list(self.controls)))

    # Procedural statements

    def parse_statement(self, checking=False):
        start = self.index
        word = self.text()
        if word in ("unique", "unique0", "priority"):
            self.index += 1
            word = self.text()
        if self.peek() is None:
            return
        if word == "begin" or word == "fork":
            self.index += 1
            self.skip_label()
            closing = ("end",) if word == "begin" else ("join", "join_any", "join_none")
            while self.peek() and self.text() not in closing:
                self.parse_statement(checking)
            self.index += 1
            self.skip_label()
        elif word == ";":
            self.index += 1
        elif word in ("end", "else", "endcase", "endmodule", "endfunction", "endtask"):
            raise ValueError(f"unexpected '{word}' on line {self.peek().line}")
        elif checking or word in CHECK_WORDS or (self.text(1) == ":" and self.text(2) in CHECK_WORDS):
            self.parse_check(start)
        elif word == "if":
            self.parse_if(start)
        elif word in ("case", "casez", "casex"):
            self.parse_case(generate=False, start=start)
        elif word in ("for", "while", "repeat", "foreach"):
            control = Construct()
            self.index += 1
            self.index = self.group_end(self.index)
            tokens = self.tokens[start:self.index]
            control.sources = self.names(tokens)
            self.add(control, tokens)
            self.controls.append(control)
            self.parse_statement()
            self.controls.pop()
        elif word in ("forever", "do"):
            self.index += 1
            self.parse_statement()
        elif word in ("@", "#"):
            self.index += 1
            self.index = self.group_end(self.index) if self.text() == "(" else self.index + 1
            self.parse_statement()
        elif word in ("break", "continue"):
            self.index = self.statement_end(self.index)
        elif word == "return":
            self.index = self.statement_end(self.index)
            tokens = self.tokens[start:self.index]
            self.add(Construct(self.names(tokens)), tokens, {self.function or ROOT_NODE})
        elif self.peek().kind == "system":
            self.index = self.statement_end(self.index)
            self.check(start)
        elif word in VARIABLE_TYPES or (self.peek().kind == "name" and self.peek(1)
                                        and (self.peek(1).kind == "name" or self.text(1) == "::")):
            self.index = self.statement_end(self.index)
            self.declaration(self.tokens[start:self.index])
        else:
            self.index = self.statement_end(self.index)
            if not self.assignment(self.tokens[start:self.index - 1]):
                self.unknown(start)

    def parse_check(self, start):
        """Skip an assertion, a cover point or any statement under a check"""
        if self.text(1) == ":" and self.text(2) in CHECK_WORDS:
            self.index += 2
        if self.text() in CHECK_WORDS:
            self.index += 1
            while self.text() in ("property", "final", "#", "0"):
                self.index += 1
            self.index = self.group_end(self.index)
            if self.text() == ";":
                self.index += 1
            else:
                if self.text() != "else":
                    self.parse_statement(checking=True)
                if self.text() == "else":
                    self.index += 1
                    self.parse_statement(checking=True)
            self.check(start)
            return
        word = self.text()
        if word in ("begin", "if", "case", "casez", "casex", "for", "while", "repeat", "foreach"):
            if word == "begin":
                self.index += 1
                self.skip_label()
                while self.peek() and self.text() != "end":
                    self.parse_statement(checking=True)
                self.index += 1
                self.skip_label()
            elif word in ("case", "casez", "casex"):
                self.skip_to_word("endcase")
            else:
                self.index += 1
                self.index = self.group_end(self.index)
                self.parse_statement(checking=True)
                if word == "if" and self.text() == "else":
                    self.index += 1
                    self.parse_statement(checking=True)
        else:
            self.index = self.statement_end(self.index)
        self.check(start)

    def parse_if(self, start):
        self.index += 1
        self.index = self.group_end(self.index)
        tokens = self.tokens[start:self.index]
        control = self.add(Construct(self.names(tokens)), tokens)
        self.controls.append(control)
        self.parse_statement()
        if self.text() == "else":
            control.lines.add(self.peek().line)
            self.index += 1
            self.parse_statement()
        self.controls.pop()

    def parse_case(self, generate, start=None):
        start = self.index if start is None else start
        self.index += 1
        self.index = self.group_end(self.index)
        if self.text() == "inside":
            self.index += 1
        tokens = self.tokens[start:self.index]
        control = self.add(Construct(self.names(tokens)), tokens)
        self.controls.append(control)
        while self.peek() and self.text() != "endcase":
            label_start = self.index
            if self.text() == "default":
                self.index += 1
                if self.text() == ":":
                    self.index += 1
            else:
                depth = 0
                while self.peek():
                    text = self.text()
                    if text in OPEN:
                        depth += 1
                    elif text in CLOSE:
                        depth -= 1
                    elif text == ":" and depth == 0:
                        break
                    self.index += 1
                self.index += 1
            label = self.tokens[label_start:self.index]
            item = self.add(Construct(self.names(label) | control.sources), label)
            self.controls.append(item)
            if generate:
                self.parse_block_items()
            else:
                self.parse_statement()
            self.controls.pop()
        control.lines.add(self.peek().line if self.peek() else 0)
        self.index += 1
        self.controls.pop()


def rtl_modules(rtl):
    modules = {}
    for path in sorted(Path(rtl).glob("*.sv")):
        parser = Parser(tokens_of(path.read_text().splitlines()), path.name)
        try:
            found = parser.parse()
        except (ValueError, IndexError, AttributeError) as error:
            sys.exit(f"draw: cannot read {path}: {error}")
        for module in found:
            modules[module.name] = module
    return modules


def live_names(module, modules, stack=()):
    """Names of a module that reach an output port, an instance that keeps them or other logic"""
    if module.live is not None:
        return module.live
    feeds = {}
    for construct in module.constructs:
        for target in construct.targets:
            feeds.setdefault(target, set()).update(construct.sources)

    # An instance keeps the nets on its inputs that reach logic in the child module
    roots = {ROOT_NODE} | {name for name, direction in module.ports.items()
                           if direction in ("output", "inout", "ref")}
    for child_name, node, header, connections, controls in module.instances:
        child = modules.get(child_name)
        child_live = None
        if child is not None and child_name not in stack:
            child_live = live_names(child, modules, stack + (module.name,))
        keeps = child_live is None or any(port is None for port, _ in connections)
        for port, construct in connections:
            direction = child.ports.get(port) if child is not None else None
            if child_live is None or direction is None or direction in ("inout", "ref"):
                keeps = True
                construct.targets.add(node)
            elif direction == "input":
                construct.targets.add(node if port in child_live else CHECK)
                keeps = keeps or port in child_live
            else:
                construct.targets.update(construct.sources)
                construct.sources = set()
            for control in controls:
                control.targets.update(construct.targets)
            if node in construct.targets:
                feeds.setdefault(node, set()).update(construct.sources)
        if keeps:
            roots.add(node)

    live = set()
    work = list(roots)
    while work:
        name = work.pop()
        if name in live:
            continue
        live.add(name)
        work.extend(feeds.get(name, ()))
    module.live = live
    return live


LINE_TARGETS = {}


def check_only_lines(rtl, file_name):
    """Map each line of a file whose logic reaches only checks to the names it writes"""
    key = str(Path(rtl).resolve())
    if key not in LINE_TARGETS:
        modules = rtl_modules(rtl)
        lines = {}
        for module in modules.values():
            live = live_names(module, modules)
            for construct in module.constructs:
                for line in construct.lines:
                    entry = lines.setdefault((module.path, line), [set(), False])
                    entry[0].update(construct.targets)
                    entry[1] = entry[1] or bool(construct.targets & live)
        LINE_TARGETS[key] = lines
    return {line: sorted(name for name in targets if not name.startswith("<")) or ["checks"]
            for (path, line), (targets, alive) in LINE_TARGETS[key].items()
            if path == file_name and targets and not alive}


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


def candidates_of(rtl, files, operators, left_out=None):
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
        check_only = check_only_lines(rtl, file_name)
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


def draw(args, operators, rows, dropped, work):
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
        candidates = candidates_of(rtl, files, operators, left_out)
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


def mark_check_only(rows):
    """Take rows whose line feeds only checks out of their unit's share"""
    for row in rows:
        file_name = Path(row["file"]).name
        path = ROOT / "rtl" / file_name
        lines = path.read_text().splitlines() if path.exists() else []
        number = int(row["line"])
        if not counted(row) or not 0 < number <= len(lines) or lines[number - 1].strip() != row["old"]:
            continue
        names = check_only_lines(ROOT / "rtl", file_name).get(number)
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
    args = parser.parse_args()

    operators = load_operators(HERE / "operators.txt")
    table = HERE / "mutants.tsv"
    rows, dropped = read_table(table)
    unit_files = {unit: files for unit, files, _, _ in UNITS}
    for name in (args.units or []) + [name for name in (args.candidates, args.check_only) if name]:
        if name not in unit_files:
            sys.exit(f"draw: unknown unit {name}, expected one of {' '.join(unit_files)}")

    if args.candidates:
        for key, (old, variants) in candidates_of(ROOT / "rtl", unit_files[args.candidates],
                                                  operators).items():
            print(f"{key}\t{old}\t{' '.join(sorted({name for name, _, _ in variants}))}")
        return 0
    if args.check_only:
        left_out = {}
        candidates_of(ROOT / "rtl", unit_files[args.check_only], operators, left_out)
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
    mark_check_only(rows)

    added = []
    if not args.no_draw:
        with tempfile.TemporaryDirectory() as work:
            added = draw(args, operators, rows, dropped, Path(work))
    print(f"draw: {len(added)} rows added, {len(rows) + len(added)} in the table")
    for line in share_lines(rows + added):
        print(f"draw: {line}")
    if not args.dry_run:
        write_table(table, rows + added, dropped)
        print(f"draw: wrote {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
