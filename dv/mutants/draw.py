#!/usr/bin/env python3
"""Draw RTL lines for the mutation test and give each one a fault."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

import mutant_table
from mutant_table import ROOT, Row

OPERATORS = ROOT / "dv/mutants/operators.txt"
RANDOM_SOURCE = ROOT / "dv/tests/cases/mutants.random"

# Units in table order, with the bench that should catch each one's faults.
# rtl/top only connects the units and rtl/macros holds simulation models, so
# neither is drawn from.
UNITS = ("common", "fp", "regs", "qmgr", "csr", "agen", "cache", "rob", "deq", "red", "upd", "fin", "out", "pf")
OWN_BENCH = {"common": "common", "fp": "fp", "cache": "cache", "red": "red", "fin": "fin", "upd": "upd", "pf": "pf"}
FALLBACK_BENCH = "top"

# Signal name words for the control and datapath split. The last word of a
# name found in either list decides, so fetch_addr is datapath and
# fetch_valid is control.
CONTROL_WORDS = set("""
    valid vld ready rdy state st fsm ptr pointer head tail count cnt credit credits
    busy full empty push pop grant req request ack en enable we re wen ren done start
    last first stall hold flush abort rst reset resetting pending pend alloc release
    timeout take taken fire accept idle running sel select hit miss match wait lock
    settle retire retiring retired issue load arm clash ok go stop pause fetched
    slot used jobs promised inflight any found beat beats phase wrap turn eoj sop eop
""".split())
DATAPATH_WORDS = set("""
    data wdata rdata addr address sum acc product mant mantissa exp exponent frac sign
    round sticky guard carry syndrome parity code check value weight row lane lanes
    bits flip word payload bytes byte offset index scale result err reason opcode
    desc ctx tag dim mask base limit end len length size inf nan zero zeros denorm subnormal
    overflow underflow special class normalized shift seed entry leading quotient recip
""".split())

KEYWORDS_DECL = ("logic", "wire", "reg", "bit", "byte", "int", "integer", "genvar", "input", "output",
                 "inout", "parameter", "localparam", "typedef", "import", "export", "module", "endmodule",
                 "package", "endpackage", "function", "endfunction", "task", "endtask", "always_ff",
                 "always_comb", "always_latch", "always", "initial", "final", "interface", "endinterface",
                 "modport", "struct", "union", "enum", "automatic", "static", "const", "var")
SIM_ONLY = {"$fatal", "$error", "$warning", "$info", "$display", "$write", "$finish", "$stop",
            "assert", "assume", "cover", "property", "sequence", "disable", "expect"}
ELAB_FUNCTIONS = ("$bits", "$clog2", "$size", "$high", "$low", "$left", "$right", "type")

TOKEN = re.compile(r"""
    (?P<ws>\s+)
  | (?P<sized>\d[\d_]*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+)
  | (?P<based>'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+)
  | (?P<unbased>'[01xXzZ](?![\w(]))
  | (?P<number>\d[\d_]*(\.\d+)?)
  | (?P<ident>[A-Za-z_][\w$]*|\$[A-Za-z_]\w*|`[A-Za-z_]\w*)
  | (?P<string>"(\\.|[^"])*")
  | (?P<op><<<=|>>>=|===|!==|==\?|!=\?|<<<|>>>|\|->|\|=>|<->|->|<<=|>>=|\+=|-=|\*=|/=|&=|\|=|\^=
         |==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\+\+|--|\+:|-:|::|\*\*
         |[-+*/%&|^~!<>=?:;,.()\[\]{}#@'])
""", re.VERBOSE)


class Token:
    def __init__(self, kind, text, start):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = start + len(text)
        self.in_index = False
        self.in_elab = False


def tokenize(code):
    tokens = []
    position = 0
    while position < len(code):
        match = TOKEN.match(code, position)
        if not match:
            raise ValueError(f"cannot read '{code[position:]}'")
        if match.lastgroup != "ws":
            tokens.append(Token(match.lastgroup, match.group(), position))
        position = match.end()
    mark_groups(tokens)
    return tokens


def mark_groups(tokens):
    """Mark tokens inside brackets and inside elaboration-time expressions."""
    stack = []
    for index, token in enumerate(tokens):
        if token.text == "[":
            stack.append(("[", index))
        elif token.text == "(":
            previous = tokens[index - 1].text if index else ""
            stack.append(("(elab" if previous in ELAB_FUNCTIONS else "(", index))
        elif token.text in ("]", ")") and stack:
            kind, opened = stack.pop()
            if kind == "[":
                for item in tokens[opened + 1:index]:
                    item.in_index = True
            elif kind == "(elab" or index + 1 < len(tokens) and tokens[index + 1].text in ("'", "{"):
                # Elaboration-time call, the width of a cast or a replication count
                for item in tokens[opened + 1:index]:
                    item.in_elab = True
    # A bracket still open at the end of a continued line
    for kind, opened in stack:
        if kind == "[":
            for item in tokens[opened + 1:]:
                item.in_index = True


def operand_end(token):
    return token is not None and (token.kind in ("ident", "number", "sized", "based", "unbased")
                                  or token.text in (")", "]", "}"))


def strip_comments(lines):
    """Code part of each line, with // and /* */ comments blanked."""
    out = []
    in_block = False
    for text in lines:
        code = []
        position = 0
        while position < len(text):
            if in_block:
                close = text.find("*/", position)
                if close < 0:
                    position = len(text)
                else:
                    in_block = False
                    position = close + 2
                continue
            if text.startswith("//", position):
                break
            if text.startswith("/*", position):
                in_block = True
                position += 2
                continue
            if text[position] == '"':
                close = position + 1
                while close < len(text) and text[close] != '"':
                    close += 2 if text[close] == "\\" else 1
                code.append(text[position:close + 1])
                position = close + 1
                continue
            code.append(text[position])
            position += 1
        out.append("".join(code).rstrip())
    return out


def collect_fields(files):
    """Types of the fields of every struct in the design, by field name."""
    fields = {}
    pattern = re.compile(r"typedef\s+(?:struct|union)\b[^{]*\{(?P<body>[^}]*)\}\s*\w+\s*;", re.S)
    for path in files:
        code = "\n".join(strip_comments(path.read_text().splitlines()))
        for match in pattern.finditer(code):
            for item in match.group("body").split(";"):
                found = DECLARATION.match(item.strip() + ";") if item.strip() else None
                if found:
                    for name in re.findall(r"([A-Za-z_]\w*)(?:\s*\[[^\]]*\])*", found.group("names")):
                        fields.setdefault(name, set()).add(found.group("type"))
    return fields


def collect_enums(files):
    """Members of every enum type in the design, by member name."""
    members = {}
    types = set()
    pattern = re.compile(r"typedef\s+enum\b[^{]*\{(?P<body>[^}]*)\}\s*(?P<name>\w+)\s*;", re.S)
    for path in files:
        code = "\n".join(strip_comments(path.read_text().splitlines()))
        for match in pattern.finditer(code):
            names = [re.match(r"\s*(\w+)", item).group(1) for item in match.group("body").split(",")
                     if item.strip()]
            types.add(match.group("name"))
            for position, name in enumerate(names):
                members[name] = names[(position + 1) % len(names)] if len(names) > 1 else None
    return members, types


DECLARATION = re.compile(r"""^\s*(?:(?:input|output|inout)\s+)?(?:var\s+)?
    (?P<type>[A-Za-z_]\w*(?:::\w+)?)(?:\s+(?:signed|unsigned))?
    (?P<packed>(?:\s*\[[^\]]*\])*)\s+
    (?P<names>[A-Za-z_]\w*(?:\s*\[[^\]]*\])*(?:\s*,\s*[A-Za-z_]\w*(?:\s*\[[^\]]*\])*)*)\s*[,;]?\s*$""", re.X)


def declarations(code_lines):
    """Declared type and packed width presence of each signal in one file."""
    found = {}
    for code in code_lines:
        match = DECLARATION.match(code)
        if not match or match.group("type") in ("assign", "return", "else", "begin", "end", "case"):
            continue
        for name in re.findall(r"([A-Za-z_]\w*)(?:\s*\[[^\]]*\])*", match.group("names")):
            found[name] = (match.group("type"), bool(match.group("packed").strip()))
    return found


def is_declaration(code):
    first = code.split()[0] if code.split() else ""
    first = first.split("[")[0]
    if first in KEYWORDS_DECL:
        return True
    match = DECLARATION.match(code)
    return bool(match) and match.group("type") not in ("assign", "return", "else", "begin", "end")


ASSIGN_OPS = ("=", "<=", "+=", "-=", "&=", "|=", "^=", "<<=", ">>=")


def find_assignment(tokens, in_case):
    """Index of the assignment operator of a statement that starts on this
    line, the index where its left-hand side starts, and whether a case label
    leads the line."""
    index = 0
    labelled = False
    if in_case:
        # Case item label: constants or names up to a single colon
        probe = 0
        while probe < len(tokens) and tokens[probe].text not in (":", ";", "=", "<=", "("):
            probe += 1
        if probe < len(tokens) and tokens[probe].text == ":" and probe > 0:
            index = probe + 1
            labelled = True
    if index < len(tokens) and tokens[index].text == "assign":
        index += 1
    start = index
    if index < len(tokens) and tokens[index].text == "{":
        depth = 0
        while index < len(tokens):
            depth += tokens[index].text == "{"
            depth -= tokens[index].text == "}"
            index += 1
            if depth == 0:
                break
    elif index < len(tokens) and tokens[index].kind == "ident":
        index += 1
        while index < len(tokens):
            if tokens[index].text == "[":
                depth = 0
                while index < len(tokens):
                    depth += tokens[index].text == "["
                    depth -= tokens[index].text == "]"
                    index += 1
                    if depth == 0:
                        break
            elif tokens[index].text == "." and index + 1 < len(tokens) and tokens[index + 1].kind == "ident":
                index += 2
            else:
                break
    else:
        return None, start, labelled
    if index < len(tokens) and tokens[index].text in ASSIGN_OPS and index > start:
        return index, start, labelled
    return None, start, labelled


class Line:
    """One logic line with what the operators need to know about it."""

    def __init__(self, number, text, code, tokens, assign_index, lhs_start, labelled, condition, lhs_name,
                 one_line):
        self.number = number
        self.text = text
        self.code = code
        self.tokens = tokens
        self.assign_index = assign_index
        self.lhs_start = lhs_start
        self.labelled = labelled
        self.condition = condition
        self.lhs_name = lhs_name
        self.one_line = one_line


def replace(line, start, end, new):
    return line.text[:start] + new + line.text[end:]


def usable(line, index):
    """Tokens the operators may change: right of the assignment, outside
    brackets and elaboration-time calls."""
    token = line.tokens[index]
    if token.in_index or token.in_elab:
        return False
    return line.assign_index is None or index > line.assign_index


def op_swap(pairs):
    def apply(line, enums):
        for index, token in enumerate(line.tokens):
            if token.kind == "op" and token.text in pairs and usable(line, index):
                return replace(line, token.start, token.end, pairs[token.text])
        return None
    return apply


def op_bit(line, enums):
    pairs = {"&": "|", "|": "&", "&=": "|=", "|=": "&="}
    for index, token in enumerate(line.tokens):
        if token.kind != "op" or token.text not in pairs:
            continue
        if token.text in ("&=", "|=") and index == line.assign_index:
            return replace(line, token.start, token.end, pairs[token.text])
        if usable(line, index):
            return replace(line, token.start, token.end, pairs[token.text])
    return None


def op_xor(line, enums):
    for index, token in enumerate(line.tokens):
        if token.kind == "op" and token.text in ("^", "~^", "^~") and usable(line, index):
            return replace(line, token.start, token.end, "~^" if token.text == "^" else "^")
    return None


def op_not(line, enums):
    for index, token in enumerate(line.tokens):
        if token.kind == "op" and token.text in ("!", "~") and usable(line, index):
            return replace(line, token.start, token.end, "")
    return None


def op_cond(line, enums):
    tokens = line.tokens
    for index, token in enumerate(tokens):
        if token.text != "if" or index + 1 >= len(tokens) or tokens[index + 1].text != "(":
            continue
        depth = 0
        for close in range(index + 1, len(tokens)):
            depth += tokens[close].text == "("
            depth -= tokens[close].text == ")"
            if depth == 0:
                inner = line.text[tokens[index + 1].end:tokens[close].start]
                return replace(line, tokens[index + 1].start, tokens[close].end, f"(!({inner}))")
        return None
    return None


def op_arith(line, enums):
    for index, token in enumerate(line.tokens):
        if token.kind != "op" or token.text not in ("+", "-") or not usable(line, index):
            continue
        # A continued line that starts with + or - continues a sum
        if index == 0 or operand_end(line.tokens[index - 1]):
            return replace(line, token.start, token.end, "-" if token.text == "+" else "+")
    return None


def flip_literal(text):
    match = re.fullmatch(r"(\d[\d_]*)?\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", text)
    if not match:
        return None
    size, signed, base, digits = match.groups()
    radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
    value = int(digits.replace("_", ""), radix) ^ 1
    width = len(digits.replace("_", "")) if radix != 10 else 1
    shown = {2: "{:0{}b}", 8: "{:0{}o}", 10: "{:0{}d}", 16: "{:0{}x}"}[radix].format(value, width)
    if digits.isupper():
        shown = shown.upper()
    return f"{size or ''}'{signed}{base}{shown}"


def op_const(line, enums):
    tokens = line.tokens
    for index, token in enumerate(tokens):
        if not usable(line, index):
            continue
        following = tokens[index + 1].text if index + 1 < len(tokens) else ""
        if token.kind in ("sized", "based"):
            new = flip_literal(token.text)
        elif token.kind == "unbased":
            new = {"'0": "'1", "'1": "'0"}.get(token.text)
        elif token.kind == "number" and "." not in token.text and following != "'":
            new = str(int(token.text.replace("_", "")) ^ 1)
        elif token.kind == "ident" and enums.get(token.text):
            new = enums[token.text]
        else:
            new = None
        if new:
            return replace(line, token.start, token.end, new)
    return None


def op_stuck(line, enums):
    if line.assign_index is None or not line.one_line:
        return None
    tokens = line.tokens
    first = tokens[line.assign_index + 1] if line.assign_index + 1 < len(tokens) else None
    last = tokens[-1]
    if first is None or last.text != ";":
        return None
    rhs = line.text[first.start:last.start].strip()
    if rhs in ("'0", "'1") or tokens[line.assign_index].text != "=" and tokens[line.assign_index].text != "<=":
        return None
    lhs = line.text[tokens[line.lhs_start].start:tokens[line.assign_index].start].strip()
    zero = "'0" if line.lhs_name[1] else f"type({lhs})'('0)"
    return replace(line, first.start, last.start, zero)


APPLY = {
    "eq": op_swap({"==": "!=", "!=": "=="}),
    "rel": op_swap({"<": "<=", "<=": "<", ">": ">=", ">=": ">"}),
    "logic": op_swap({"&&": "||", "||": "&&"}),
    "bit": op_bit,
    "xor": op_xor,
    "not": op_not,
    "cond": op_cond,
    "arith": op_arith,
    "shift": op_swap({"<<": ">>", ">>": "<<", "<<<": ">>>", ">>>": "<<<"}),
    "const": op_const,
    "stuck": op_stuck,
}


def read_operators():
    names = []
    for number, text in enumerate(OPERATORS.read_text().splitlines(), 1):
        text = text.split("#")[0].strip()
        if not text:
            continue
        name = text.split()[0]
        if name not in APPLY:
            raise SystemExit(f"{OPERATORS}:{number}: operator '{name}' is not implemented in draw.py")
        names.append(name)
    if not names:
        raise SystemExit(f"{OPERATORS}: no operator listed")
    return names


def name_words(name):
    name = re.sub(r"^[io]_", "", name)
    name = re.sub(r"_(r|nxt|q|d)$", "", name)
    return name.split("_")


def classify(line, signals):
    if line.condition:
        return "control"
    name = line.lhs_name[0] if line.lhs_name else None
    if name is None:
        return "datapath"
    for word in reversed(name_words(name)):
        if word in CONTROL_WORDS:
            return "control"
        if word in DATAPATH_WORDS:
            return "datapath"
    declared = signals.get(name)
    if declared and declared[0] == "logic" and not declared[1]:
        return "control"
    return "datapath"


def scan(path, enums, enum_types, fields):
    """Logic lines of one file, each with its class."""
    text_lines = path.read_text().splitlines()
    code_lines = strip_comments(text_lines)
    signals = declarations(code_lines)
    lines = []
    sim_stack = []
    header_depth = None
    header_paren = False
    typedef_depth = None
    case_depth = 0
    statement = None
    condition_depth = 0
    elab_function = False

    for position, code in enumerate(code_lines):
        number = position + 1
        stripped = code.strip()
        directive = re.match(r"`(ifndef|ifdef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            word, macro = directive.groups()
            # Only the simulation side of a SYNTHESIS test is left out
            if word in ("ifdef", "ifndef"):
                sim_stack.append([macro == "SYNTHESIS", word == "ifndef"])
            elif word == "else" and sim_stack:
                sim_stack[-1][1] = not sim_stack[-1][1]
            elif word == "elsif" and sim_stack:
                sim_stack[-1] = [macro == "SYNTHESIS", False]
            elif word == "endif" and sim_stack:
                sim_stack.pop()
            continue
        if any(synthesis and simulation for synthesis, simulation in sim_stack) or not stripped:
            continue

        # Module headers and type definitions hold no logic
        if header_depth is None and re.match(r"(module|interface)\b", stripped):
            header_depth = 0
            header_paren = False
        if header_depth is not None:
            header_depth += stripped.count("(") - stripped.count(")")
            header_paren = header_paren or "(" in stripped
            if header_depth == 0 and stripped.endswith(";") and (header_paren or stripped.startswith("module")):
                header_depth = None
            continue
        if typedef_depth is None and stripped.startswith("typedef"):
            typedef_depth = 0
        if typedef_depth is not None:
            typedef_depth += stripped.count("{") - stripped.count("}")
            if typedef_depth == 0 and stripped.endswith(";"):
                typedef_depth = None
            continue

        # Functions without input ports are constant functions, run only at
        # elaboration, and their faults change the structure instead
        if re.match(r"function\b", stripped):
            elab_function = "input" not in stripped
        if stripped.startswith("endfunction"):
            elab_function = False
        if elab_function:
            continue

        try:
            tokens = tokenize(code)
        except ValueError as error:
            raise SystemExit(f"{path}:{number}: {error}") from None
        words = [token.text for token in tokens]
        if "case" in words or "casez" in words:
            case_depth += 1
        if "endcase" in words:
            case_depth = max(0, case_depth - 1)

        continuing = statement is not None or condition_depth > 0
        in_condition = condition_depth > 0
        if condition_depth > 0:
            condition_depth += words.count("(") - words.count(")")
        lhs_name = statement

        assign_index, lhs_start, labelled = (None, 0, False) if continuing else find_assignment(tokens, case_depth > 0)
        if assign_index is not None:
            base = tokens[lhs_start].text if tokens[lhs_start].kind == "ident" else None
            member = any(token.text == "." for token in tokens[lhs_start:assign_index])
            named = [token.text for token in tokens[lhs_start:assign_index]
                     if token.kind == "ident" and not token.in_index]
            # Only an enum needs a cast to take '0
            if member:
                types = fields.get(named[-1], {"?"}) if named else {"?"}
            else:
                types = {signals[base][0]} if base in signals else {"?"}
            plain = not any(kind == "?" or kind in enum_types or kind.endswith("_e") for kind in types)
            lhs_name = (named[-1] if named else base, plain)
            statement = None if words[-1:] == [";"] else lhs_name
        elif not continuing and (words[:1] in (["if"], ["else"]) or words[:2] == ["end", "else"]):
            if "(" in words:
                opened = words.index("(")
                depth = words[opened:].count("(") - words[opened:].count(")")
                condition_depth = depth
            in_condition = True
        elif statement is not None and words[-1:] == [";"]:
            statement = None

        skip = (
            is_declaration(code) and assign_index is None and not continuing
            or stripped.startswith((".", ")"))
            or words[:1] in (["for"], ["begin"], ["end"], ["endcase"], ["endgenerate"], ["generate"])
            and words[:3] != ["end", "else", "if"]
            or any(word in SIM_ONLY for word in words)
            or re.search(r"begin\s*:\s*g_", stripped)
            or re.match(r"\w+\s*#\s*\(", stripped)
            or re.match(r"\w+\s+u_\w+\s*\(", stripped)
        )
        # An if whose body stops elaboration is a parameter check
        if not skip and words[:1] == ["if"]:
            following = next((later for later in code_lines[position + 1:] if later.strip()), "")
            skip = any(marker in following for marker in ("$fatal", "$error"))
        # Lint sinks for unused bits have no effect to test
        if not skip and lhs_name and lhs_name[0] and lhs_name[0].startswith("unused"):
            skip = True
        if skip:
            continue
        lines.append(Line(number, text_lines[position], code, tokens, assign_index, lhs_start, labelled,
                          in_condition or (labelled and assign_index is None), lhs_name,
                          assign_index is not None and words[-1:] == [";"]))
    return lines, signals


def candidates(units, operator_names):
    rtl_files = sorted((ROOT / "rtl").glob("*/*.sv"))
    enums, enum_types = collect_enums(rtl_files)
    fields = collect_fields(rtl_files)
    found = []
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            # A generated constant table is not hand-written logic
            if any("generated by" in text.lower() for text in path.read_text().splitlines()[:3]):
                continue
            lines, signals = scan(path, enums, enum_types, fields)
            for line in lines:
                for name in operator_names:
                    new = APPLY[name](line, enums)
                    if new is not None and new != line.text:
                        found.append({
                            "unit": unit,
                            "file": str(path.relative_to(ROOT)),
                            "line": line.number,
                            "class": classify(line, signals),
                            "operator": name,
                            "old": line.text.strip(),
                            "new": new.strip(),
                        })
                        break
    return found


def added_lines(since):
    """Lines of rtl/ that the work tree adds or changes against a revision."""
    result = subprocess.run(["git", "diff", "--unified=0", "--no-color", since, "--", "rtl"], cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"git diff against {since} failed: {result.stderr.strip()}")
    added = set()
    path = None
    for text in result.stdout.splitlines():
        if text.startswith("+++ "):
            path = None if text == "+++ /dev/null" else text[len("+++ b/"):]
            continue
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if hunk and path:
            start, count = int(hunk.group(1)), int(hunk.group(2) or 1)
            added.update((path, number) for number in range(start, start + count))
    return added


def share(total, weights):
    """Largest-remainder split of total over the units by weight."""
    whole = sum(weights.values())
    if whole == 0:
        return {unit: 0 for unit in weights}
    exact = {unit: total * weight / whole for unit, weight in weights.items()}
    counts = {unit: int(value) for unit, value in exact.items()}
    order = sorted(weights, key=lambda unit: (-(exact[unit] - counts[unit]), UNITS.index(unit)))
    for unit in order[:total - sum(counts.values())]:
        counts[unit] += 1
    return counts


def shuf(keys, count):
    if count == 0:
        return []
    if not RANDOM_SOURCE.is_file():
        raise SystemExit(f"{RANDOM_SOURCE} is missing")
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={RANDOM_SOURCE}"],
                            input="\n".join(keys) + "\n", capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"shuf failed: {result.stderr.strip()}")
    picked = result.stdout.split()
    if len(picked) != count:
        raise SystemExit(f"shuf gave {len(picked)} lines, expected {count}")
    return picked


def bench_for(unit):
    bench = OWN_BENCH.get(unit, FALLBACK_BENCH)
    if not (ROOT / "dv/tests" / bench / "Makefile").is_file():
        bench = FALLBACK_BENCH
    return bench


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--count", type=int, default=30, help="lines to draw, half of them control")
    parser.add_argument("--units", default=",".join(UNITS), help="comma-separated units to draw from")
    parser.add_argument("--add", action="store_true", help="append to the existing table instead of starting it")
    parser.add_argument("--list", action="store_true", help="print the candidates and draw nothing")
    parser.add_argument("--table", type=Path, default=mutant_table.TABLE)
    parser.add_argument("--since", metavar="REV",
                        help="draw only from lines that the work tree adds or changes against REV")
    args = parser.parse_args()

    units = [unit for unit in args.units.split(",") if unit]
    unknown = [unit for unit in units if unit not in UNITS]
    if unknown:
        raise SystemExit(f"unknown units: {' '.join(unknown)}")
    missing = [unit for unit in units if not (ROOT / "rtl" / unit).is_dir()]
    if missing:
        raise SystemExit(f"no rtl folder for units: {' '.join(missing)}")

    found = candidates(units, read_operators())
    if args.since:
        added = added_lines(args.since)
        found = [item for item in found if (item["file"], item["line"]) in added]
    if args.list:
        for item in found:
            print("\t".join(str(item[key]) for key in ("unit", "file", "line", "class", "operator", "old", "new")))
        return 0

    existing = mutant_table.read(args.table) if args.add else []
    if not args.add and args.table.exists():
        raise SystemExit(f"{args.table} exists: rows are never redrawn, use --add for a later draw")
    taken = {(row.file, row.line) for row in existing}
    found = [item for item in found if (item["file"], item["line"]) not in taken]

    control = (args.count + 1) // 2
    wanted = {"control": control, "datapath": args.count - control}
    drawn = []
    for klass, total in wanted.items():
        pool = [item for item in found if item["class"] == klass]
        weights = {unit: sum(item["unit"] == unit for item in pool) for unit in units}
        counts = share(total, weights)
        print(f"{klass}: " + ", ".join(f"{unit} {counts[unit]} of {weights[unit]}" for unit in units))
        for unit in units:
            keyed = {f"{item['file']}:{item['line']}": item for item in pool if item["unit"] == unit}
            drawn += [keyed[key] for key in shuf(sorted(keyed), counts[unit])]

    drawn.sort(key=lambda item: (UNITS.index(item["unit"]), item["file"], item["line"]))
    next_id = max((int(row.id[1:]) for row in existing), default=0) + 1
    rows = list(existing)
    for offset, item in enumerate(drawn):
        rows.append(Row(f"M{next_id + offset:02d}", item["unit"], item["file"], item["line"], item["class"],
                        item["operator"], bench_for(item["unit"]), "not run", item["old"], item["new"]))
    mutant_table.write(rows, args.table)
    print(f"{len(drawn)} rows written to {args.table.relative_to(ROOT) if args.table.is_relative_to(ROOT) else args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
