"""Reading and writing the mutant table shared by draw.py and run.py."""

from dataclasses import dataclass, fields
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
COLUMNS = ("id", "unit", "file", "line", "class", "operator", "bench", "status", "old", "new")

HEADER = """\
# Deliberate test faults for the mutation test. Each one is applied only to a
# copy of rtl/ that run.py makes under build/, never to the design itself.
# Rows are drawn by draw.py (shuf with the random source
# dv/tests/cases/mutants.random) and later draws only add rows. A row leaves
# only when its copy does not build or its line is gone.
# status is one of: not run, killed, waived: REASON, equivalent: PROOF.
# old and new are the whole line without its indentation.
"""

STATUSES = ("not run", "killed", "waived:", "equivalent:")
MAX_WAIVED = 2


@dataclass
class Row:
    id: str
    unit: str
    file: str
    line: int
    klass: str
    operator: str
    bench: str
    status: str
    old: str
    new: str

    def cells(self):
        return [str(getattr(self, field.name)) for field in fields(self)]


def read(path=TABLE):
    """Rows of the table; any malformed line is an error, never skipped."""
    path = Path(path)
    if not path.is_file():
        raise SystemExit(f"{path}: mutant table is missing")
    rows = []
    header_seen = False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        cells = text.split("\t")
        if not header_seen:
            if tuple(cells) != COLUMNS:
                raise SystemExit(f"{path}:{number}: expected the column line {' '.join(COLUMNS)}")
            header_seen = True
            continue
        if len(cells) != len(COLUMNS):
            raise SystemExit(f"{path}:{number}: {len(cells)} cells, expected {len(COLUMNS)}")
        try:
            line = int(cells[3])
        except ValueError:
            raise SystemExit(f"{path}:{number}: line number '{cells[3]}' is not a number") from None
        row = Row(cells[0], cells[1], cells[2], line, *cells[4:])
        if row.klass not in ("control", "datapath"):
            raise SystemExit(f"{path}:{number}: class '{row.klass}' is neither control nor datapath")
        if not row.status.startswith(STATUSES) or row.status.endswith(":"):
            raise SystemExit(f"{path}:{number}: status '{row.status}' is not one of {', '.join(STATUSES)} (with a reason)")
        rows.append(row)
    if not header_seen:
        raise SystemExit(f"{path}: no column line")
    ids = [row.id for row in rows]
    repeated = sorted({name for name in ids if ids.count(name) > 1})
    if repeated:
        raise SystemExit(f"{path}: repeated ids {' '.join(repeated)}")
    waived = [row.id for row in rows if row.status.startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        raise SystemExit(f"{path}: {len(waived)} rows waived ({' '.join(waived)}), at most {MAX_WAIVED} allowed")
    return rows


def write(rows, path=TABLE):
    lines = [HEADER.rstrip("\n"), "\t".join(COLUMNS)]
    for row in rows:
        cells = row.cells()
        if any("\t" in cell or "\n" in cell for cell in cells):
            raise SystemExit(f"{row.id}: a cell holds a tab or a line break")
        lines.append("\t".join(cells))
    Path(path).write_text("\n".join(lines) + "\n")
