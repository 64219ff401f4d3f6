#!/usr/bin/env python3
import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from mutlib import TABLE, locate, read_table, write_table  # noqa: E402

CONTROL = re.compile(r"^\s*(end\s+)?(else\s+)?(if|unique\s+case|priority\s+case|case[zx]?)\b"
                     r"|\w*(state|valid|ready|vld|rdy|take|gnt|grant|req|ack|fire|stall|"
                     r"busy|credit|push|pop|full|empty)\w*")
SKIP = re.compile(r"^\s*(module|endmodule|import|package|endpackage|typedef|localparam|"
                  r"parameter|input|output|inout|logic|wire|reg|bit|int|integer|genvar|"
                  r"function|endfunction|task|endtask|for|foreach|initial|final)\b|\s*[`$.]")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|sequence)\b")
ASSIGNMENT = re.compile(r"^(\s*(?:assign\s+)?[\w.\[\]:+\-' ]+?\s*)(<=|=)(\s*)(.+?);\s*$")


def balanced(text, start):
    """Returns the index after the bracket group that opens at start."""
    depth = 0
    for index in range(start, len(text)):
        depth += text[index] in "([{"
        depth -= text[index] in ")]}"
        if depth == 0:
            return index + 1
    return None


def eq_ne(code):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if match:
        flip = "!=" if match.group(1) == "==" else "=="
        return code[:match.start()] + flip + code[match.end():]


def and_or(code):
    match = re.search(r"&&|\|\|", code)
    if match:
        flip = "||" if match.group(0) == "&&" else "&&"
        return code[:match.start()] + flip + code[match.end():]


def invert_cond(code):
    match = re.search(r"\bif\s*\(", code)
    if match:
        end = balanced(code, match.end() - 1)
        if end:
            return code[:match.end()] + "!(" + code[match.end():end - 1] + "))" + code[end:]


def const_pm1(code, rng):
    # outside brackets, so widths and indexes stay
    depth, spots = 0, []
    for match in re.finditer(r"[\[\]]|(\d+)'([bdh])([0-9a-fA-F_]+)|'[01]\b|(?<![\w'$])\d+\b(?!')",
                             code):
        text = match.group(0)
        if text in "[]":
            depth += 1 if text == "[" else -1
        elif depth == 0:
            spots.append(match)
    if not spots:
        return None
    match = spots[0]
    if match.group(1):
        width, base = int(match.group(1)), match.group(2)
        radix = {"b": 2, "d": 10, "h": 16}[base]
        value = (int(match.group(3).replace("_", ""), radix) + 1) % (1 << width)
        digits = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
        text = f"{width}'{base}{digits}"
    elif match.group(0).startswith("'"):
        text = "'1" if match.group(0) == "'0" else "'0"
    else:
        value = int(match.group(0))
        text = str(value - 1 if value > 0 and rng.random() < 0.5 else value + 1)
    return code[:match.start()] + text + code[match.end():]


def ternary_swap(code):
    match = ASSIGNMENT.match(code)
    if not match:
        return None
    rhs, depth, question, colon = match.group(4), 0, None, None
    nested = 0
    for index, char in enumerate(rhs):
        depth += char in "([{"
        depth -= char in ")]}"
        if depth or char not in "?:":
            continue
        if char == "?":
            if question is None:
                question = index
            else:
                nested += 1
        elif question is not None and rhs[index - 1:index + 1] != "::":
            if nested:
                nested -= 1
            else:
                colon = index
                break
    if question is None or colon is None:
        return None
    high, low = rhs[question + 1:colon].strip(), rhs[colon + 1:].strip()
    swapped = f"{rhs[:question].rstrip()} ? {low} : {high}"
    return code[:match.start(4)] + swapped + ";"


def drop_or_term(code):
    for match in re.finditer(r"(?<=[\w)\]])\s*(\|\||\|)(?![|=\->])\s*", code):
        start = match.end()
        while start < len(code) and code[start] in "!~":
            start += 1
        if start < len(code) and code[start] == "(":
            end = balanced(code, start)
        else:
            term = re.match(r"[\w.$']+", code[start:])
            end = start + term.end() if term else None
            while end and end < len(code) and code[end] in "[(":
                end = balanced(code, end)
        if end:
            return code[:match.start()] + code[end:]


def stuck(code, rng):
    match = ASSIGNMENT.match(code)
    # constants and enum names stay, the latter because '0 is no enum value
    if match and not re.fullmatch(r"'[01]|\d+'[bdh][0-9a-fA-F_]+|\d+|[A-Z][A-Z0-9_]*",
                                  match.group(4).strip()):
        return code[:match.start(4)] + rng.choice(["'0", "'1"]) + ";"


def mutations(code, rng):
    found = {
        "eq_ne": eq_ne(code),
        "and_or": and_or(code),
        "invert_cond": invert_cond(code),
        "const_pm1": const_pm1(code, rng),
        "ternary_swap": ternary_swap(code),
        "drop_or_term": drop_or_term(code),
        "stuck": stuck(code, rng),
    }
    return [(op, new) for op, new in found.items() if new and new != code]


# each block's design list, the files that belong to no unit, its unit testbenches and its
# harness group
BLOCKS = {
    "iocb": {"list": "rtl/bnt_iocb.f", "exclude": ["bnt_pkg.sv", "bnt_iocb.sv"],
             "units": lambda name: not name.startswith("feed_"), "harness": "tb"},
    "feed": {"list": "rtl/feed/bnt_feed.f",
             "exclude": ["bnt_pkg.sv", "bnt_feed_pkg.sv", "bnt_feed_seq_pkg.sv", "bnt_feed.sv"],
             "units": lambda name: name.startswith("feed_"), "harness": "feed"},
}


def candidates(path):
    """Yields (line number, text, kind) for every line that an operator can change."""
    in_comment = in_assertion = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        code = line
        if in_comment:
            if "*/" not in code:
                continue
            code, in_comment = code.split("*/", 1)[1], False
        code = re.sub(r"/\*.*?\*/", "", code.split("//")[0])
        if "/*" in code:
            code, in_comment = code.split("/*")[0], True
        if ASSERTION.search(code) or in_assertion:
            in_assertion = not re.search(r";\s*$|\bend(property|sequence)\b", code)
            continue
        if not code.strip() or SKIP.match(code):
            continue
        # generate conditions on parameters, and the reset, which every test catches
        condition = re.match(r"\s*(?:end\s+)?(?:else\s+)?if\s*\((.*)\)", code)
        if condition and (not re.search(r"[a-z]", re.sub(r"'[bdh]?\w+", "", condition.group(1)))
                          or re.fullmatch(r"\s*!\s*i_rst_n\s*", condition.group(1))):
            continue
        if mutations(code.strip(), random.Random(0)):
            yield number, line.strip(), "control" if CONTROL.search(code) else "other"


def owners(root, block):
    """Maps each unit RTL file of the block to (unit, test): one of the block's own unit
    testbenches that compiles it, else the block's top-level harness."""
    units = {}
    for files in sorted((root / "dv/unit").glob("*/files.f")):
        if block["units"](files.parent.name):
            for entry in files.read_text().split():
                units.setdefault(entry, (files.parent.name, f"unit/{files.parent.name}"))
    owner = {}
    for entry in (root / block["list"]).read_text().split():
        if entry.startswith("rtl/") and Path(entry).name not in block["exclude"]:
            owner[entry] = units.get(entry, (Path(entry).stem.removeprefix("bnt_"),
                                             block["harness"]))
    return owner


def shuf(keys, count, seed, work):
    if count <= 0 or not keys:
        return []
    source = work / f"random_{seed}.bin"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(random.Random(seed).randbytes(1 << 20))
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input="\n".join(keys) + "\n", capture_output=True, text=True,
                         check=True)
    return out.stdout.split()


def main():
    parser = argparse.ArgumentParser(description="Draws one-line RTL faults into the mutant "
                                     "table, half of them in control logic.")
    parser.add_argument("--root", type=Path, default=Path("."))
    parser.add_argument("--table", type=Path, default=None)
    parser.add_argument("--count", type=int, default=30, help="rows to add")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="iocb",
                        help="draw from this block's units")
    parser.add_argument("--work", type=Path, default=Path("build/mutants"))
    parser.add_argument("--kind", choices=["control", "other"],
                        help="draw every row from one kind")
    parser.add_argument("--prune", action="store_true",
                        help="only drop rows that did not build or whose line is gone")
    args = parser.parse_args()
    table = args.table or args.root / TABLE
    rows, last_id = read_table(table)

    if args.prune:
        kept = []
        for row in rows:
            path = args.root / row["file"]
            index = locate(path.read_text().splitlines(), row) if path.exists() else None
            if row["status"] == "no-build" or index is None:
                why = "does not build" if row["status"] == "no-build" else "line gone"
                print(f"dropped {row['id']} {row['file']}:{row['line']} ({why})")
            else:
                kept.append(row | {"line": str(index + 1)})
        write_table(kept, last_id, table)
        return 0

    owner = owners(args.root, BLOCKS[args.block])
    taken = {(row["file"], row["old"]) for row in rows}
    pools = {"control": [], "other": []}
    texts = {}
    for file in owner:
        for number, text, kind in candidates(args.root / file):
            if (file, text) not in taken:
                pools[kind].append(f"{file}:{number}")
                texts[f"{file}:{number}"] = text
    # a later draw that replaces pruned rows may take one kind only, to keep the halves
    half = {"control": args.count, "other": 0}.get(args.kind, args.count // 2)
    drawn = shuf(pools["control"], half, args.seed, args.work) + \
        shuf(pools["other"], args.count - half, args.seed + 1, args.work)
    if len(drawn) < args.count:
        print(f"warning: only {len(drawn)} lines could be drawn "
              f"({len(pools['control'])} control, {len(pools['other'])} other)",
              file=sys.stderr)

    next_id = last_id + 1
    for key in drawn:
        file, number = key.rsplit(":", 1)
        text = texts[key]
        code, _, comment = text.partition("//")
        rng = random.Random(f"{args.seed}:{key}")
        operator, new = rng.choice(mutations(code.strip(), rng))
        unit, test = owner[file]
        rows.append({"id": str(next_id), "unit": unit, "file": file, "line": number,
                     "old": text, "new": new + (f"  //{comment}" if comment else ""),
                     "operator": operator,
                     "kind": "control" if key in pools["control"] else "other",
                     "test": test, "status": "new", "note": ""})
        next_id += 1
    write_table(rows, next_id - 1, table)
    print(f"{len(drawn)} rows added to {table}, {len(rows)} in all")
    return 0


if __name__ == "__main__":
    sys.exit(main())
