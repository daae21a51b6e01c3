"""Rows of one bench built once: each fault behind a run-time switch in one copy.

A row's line is rewritten so that the copy keeps the old text unless the
simulator runs with +nh_mutant=N, N being the row's number, and then behaves
as the row's new text. Only the forms below are rewritten. The old and new
text must share everything but the expression that the fault changes, and
that expression becomes (N selected ? new : old). A line inside a continuous
assignment that spans several lines, such as one that starts with an
operator, makes the choice over the whole right-hand side, written on the
assignment's first line with its other lines left empty, so that no line
moves. A line of any other form keeps a copy of its own.

  assign LHS = EXPR;
  [LABEL:] LHS <= EXPR;   or   [LABEL:] LHS = EXPR;
  return EXPR;
  [end else] if (EXPR) [begin]
  && (EXPR) ...);   or   || (EXPR) ...);   (an operand on a line of its own)
"""

import re

PACKAGE = "nh_mutant_pkg"
PACKAGE_FILE = "nh_mutant_pkg.sv"
PLUSARG = "nh_mutant"

# The selected row. A package variable with an initializer is set before any
# process runs, so every line reads the number from the first cycle on.
PACKAGE_TEXT = f"""\
// Deliberate test faults: the row that this run of the mutant copy selects
package {PACKAGE};

  function automatic int unsigned selected_row();
    int unsigned row;

    row = 0;
    void'($value$plusargs("{PLUSARG}=%d", row));
    return row;
  endfunction

  int unsigned active = selected_row();

endpackage
"""

KEYWORDS = {"if", "else", "end", "begin", "for", "case", "unique", "priority", "return", "assign", "always_comb",
            "always_ff", "default"}
LABEL = re.compile(r"^([A-Za-z_]\w*)\s*:(?!:)\s*(.*)$")
ASSIGN = re.compile(r"^assign\s+([^=]+?)\s*=(?!=)\s*(.*);$")
STATEMENT = re.compile(r"^([A-Za-z_][\w.\[\]:+\-*' ]*?)\s*(<=|=)(?![=])\s*(.*);$")
RETURN = re.compile(r"^return\s+(.*);$")
OPERAND = re.compile(r"^(&&|\|\|)\s*(\(.*)$")


def number(row_id):
    """The number that selects a row: M06 is 6."""
    digits = re.sub(r"\D", "", row_id)
    return int(digits) if digits else None


def select(row_id):
    return f"{PACKAGE}::active == 32'd{number(row_id)}"


def _closing(text, start):
    """Index of the parenthesis that closes the one at start, or None."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def _frame(text):
    """(form, frame, expression) of a line, the frame being all but the
    expression that a fault may change, or None."""
    label = ""
    match = LABEL.match(text)
    if match and match.group(1) not in KEYWORDS:
        label, text = match.group(1) + ": ", match.group(2)

    match = ASSIGN.match(text)
    if match:
        return "assign", (label, match.group(1)), match.group(2)
    match = RETURN.match(text)
    if match:
        return "return", (label,), match.group(1)
    match = re.match(r"^((?:end\s+else\s+)?if\s*)\(", text)
    if match:
        start = match.end() - 1
        end = _closing(text, start)
        if end is not None and text[end + 1:].strip() in ("", "begin"):
            return "if", (label, match.group(1), text[end + 1:]), text[start + 1:end]
        return None
    match = OPERAND.match(text)
    if match:
        body = match.group(2)
        end = _closing(body, 0)
        if end is not None and re.fullmatch(r"[)\s]*;?", body[end + 1:]):
            return "operand", (label, match.group(1), body[end + 1:]), body[1:end]
        return None
    match = STATEMENT.match(text)
    if match and match.group(1).split("[")[0].split(".")[0].strip() not in KEYWORDS:
        return "statement", (label, match.group(1).strip(), match.group(2)), match.group(3)
    return None


def rewrite(row_id, old, new):
    """The line that runs old unless the row is selected, then new; None
    when the two lines have no such form in common."""
    if number(row_id) is None:
        return None
    before, after = _frame(old.strip()), _frame(new.strip())
    if before is None or after is None or before[:2] != after[:2]:
        return None
    form, frame, old_expression = before
    choice = f"({select(row_id)}) ? ({after[2]}) : ({old_expression})"
    if form == "assign":
        return f"{frame[0]}assign {frame[1]} = {choice};"
    if form == "return":
        return f"{frame[0]}return {choice};"
    if form == "if":
        return f"{frame[0]}{frame[1]}({choice}){frame[2]}"
    if form == "operand":
        return f"{frame[0]}{frame[1]} ({choice}){frame[2]}"
    return f"{frame[0]}{frame[1]} {frame[2]} {choice};"


def rewrite_statement(lines, index, row_id, old, new):
    """Changes {line number: text} that make the continuous assignment
    holding line index (from zero) run old unless the row is selected, then
    new; None when the line is not inside such an assignment."""
    if number(row_id) is None or lines[index].strip() != old.strip():
        return None
    start = index
    while not lines[start].strip().startswith("assign "):
        start -= 1
        if start < 0 or lines[start].rstrip().endswith(";") or not lines[start].strip():
            return None
    end = index
    while not lines[end].rstrip().endswith(";"):
        end += 1
        if end >= len(lines) or not lines[end].strip():
            return None
    body = lines[start:end + 1]
    if any("//" in line or "/*" in line for line in body):
        return None
    changed = list(body)
    changed[index - start] = new
    before = ASSIGN.match(" ".join(line.strip() for line in body))
    after = ASSIGN.match(" ".join(line.strip() for line in changed))
    if before is None or after is None or before.group(1) != after.group(1):
        return None
    text = f"assign {before.group(1)} = ({select(row_id)}) ? ({after.group(2)}) : ({before.group(2)});"
    return {start + 1 + offset: (text if offset == 0 else "") for offset in range(end - start + 1)}
