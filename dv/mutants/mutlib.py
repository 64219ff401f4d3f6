import csv
import re
from pathlib import Path

TABLE = Path("dv/mutants/mutants.csv")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "kind", "test",
           "status", "note"]
NOTICE = ("# Deliberate test bugs: each row is a one-line fault that dv/mutants/run.py applies "
          "to a copy of rtl/ in build/mutants/ to check that the named test catches it. "
          "Rows are drawn by dv/mutants/draw.py.")


def read_table(path=TABLE):
    """Returns the rows and the highest id ever given, so that ids are never reused."""
    if not path.exists():
        return [], 0
    text = path.read_text().splitlines()
    rows = list(csv.DictReader(line for line in text if not line.startswith("#")))
    last = [int(m.group(1)) for line in text if (m := re.match(r"# last id (\d+)", line))]
    return rows, max(last + [int(row["id"]) for row in rows] + [0])


def write_table(rows, last_id, path=TABLE):
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "w", newline="") as out:
        out.write(NOTICE + "\n")
        out.write(f"# last id {last_id}\n")
        writer = csv.DictWriter(out, COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def locate(lines, row):
    """Returns the 0-based index of the row's line, following it if it has moved."""
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return min(matches, key=lambda i: abs(i - index)) if matches else None


def apply(lines, index, new):
    indent = re.match(r"\s*", lines[index]).group(0)
    return lines[:index] + [indent + new] + lines[index + 1:]
