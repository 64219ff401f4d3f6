#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import json
import os
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from mutlib import TABLE, apply, locate, read_table, write_table  # noqa: E402

COPIED = ["rtl", "dv", "sw"]
MAX_WAIVED = 2


def known(name):
    """True when the test is on the known-issues list."""
    path = Path("dv/known_issues.txt")
    if not path.is_file():
        return False
    for line in path.read_text().splitlines():
        words = line.split(None, 1)
        if words and not words[0].startswith("#") and fnmatch.fnmatch(name, words[0]):
            return True
    return False


def run_mutant(row, args):
    """Applies one row to a fresh copy of the sources and runs its test there."""
    work = (args.work / row["id"]).resolve()
    shutil.rmtree(work, ignore_errors=True)
    for folder in COPIED:
        if Path(folder).exists():
            shutil.copytree(folder, work / folder, symlinks=True,
                            ignore=shutil.ignore_patterns("build", "obj_dir", "__pycache__"))
    path = work / row["file"]
    lines = path.read_text().split("\n")
    index = locate(lines, row)
    if index is None:
        return "line-gone", row["line"], ""
    path.write_text("\n".join(apply(lines, index, row["new"])))

    result = work / "result.json"
    cmd = [sys.executable, "dv/run_tests.py", "--only", row["test"], "--build", "build",
           "--first-fail", "--quick-build", "--jobs", "1", "--verilator-jobs",
           str(args.verilator_jobs), "--timeout", str(args.timeout), "--json", str(result)]
    with open(work / "run.log", "w") as log:
        subprocess.run(cmd, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                       stdin=subprocess.DEVNULL)
    shutil.rmtree(work / "build" / "unit", ignore_errors=True)
    if not result.exists():
        return "no-result", str(index + 1), f"{work}/run.log"
    tests = json.loads(result.read_text())
    statuses = {test["status"] for test in tests.values()}
    # a test on the known-issues list fails without the mutant, so it kills nothing
    failing = sorted(name for name, test in tests.items()
                     if test["status"] == "fail" and not known(name))
    # a build error, time-out or crash is no kill, even beside a failing seed
    for status, verdict in (("build", "no-build"), ("timeout", "timeout"),
                            ("crash", "crash"), ("missing", "no-test"),
                            ("no-result", "no-result")):
        if status in statuses:
            return verdict, str(index + 1), f"{work}/run.log"
    if failing:
        return "killed", str(index + 1), failing[0]
    if not tests:
        return "no-test", str(index + 1), ""
    return "survived", str(index + 1), ""


def main():
    parser = argparse.ArgumentParser(description="Applies each mutant of the table to a copy "
                                     "of the sources and runs the test that should catch it.")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--enabled", type=Path, help="run only the rows of the units listed")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--work", type=Path, default=Path("build/mutants"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--verilator-jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=300, help="seconds for one run")
    parser.add_argument("--update", action="store_true", help="write results into the table")
    args = parser.parse_args()

    rows, last_id = read_table(args.table)
    units = None
    if args.enabled:
        units = {line.split()[0] for line in args.enabled.read_text().splitlines()
                 if line.strip() and not line.startswith("#")}
        if not units:
            print(f"mutants: no unit is enabled in {args.enabled}, so no mutant ran")
            return 0
        if not rows:
            print(f"error: units are enabled but {args.table} has no rows", file=sys.stderr)
            return 1
        for unit in sorted(units - {row["unit"] for row in rows}):
            print(f"mutants: unit {unit} has no row in {args.table}")
    chosen = [row for row in rows
              if (units is None or row["unit"] in units) and (not args.ids or row["id"] in args.ids)]
    if not chosen:
        print("error: no mutant selected", file=sys.stderr)
        return 1

    counts = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = {pool.submit(run_mutant, row, args): row for row in chosen}
        for job in concurrent.futures.as_completed(jobs):
            row = jobs[job]
            verdict, line, detail = job.result()
            excused = verdict == "survived" and row["status"] in ("waived", "equivalent")
            outcome = "excused" if excused else verdict
            counts[outcome] = counts.get(outcome, 0) + 1
            print(f"mutant {row['id']} ({row['unit']}, {row['file']}:{line}, {row['operator']}): "
                  f"{verdict}{' (' + row['status'] + ')' if excused else ''}"
                  f"{', ' + detail if detail else ''}", flush=True)
            if args.update and not excused:
                row["status"], row["line"] = verdict, line

    if args.update:
        write_table(rows, last_id, args.table)
    print("mutants: " + ", ".join(f"{n} {outcome}" for outcome, n in sorted(counts.items())))
    waived = sum(row["status"] == "waived" for row in rows)
    if waived > MAX_WAIVED:
        print(f"error: {waived} rows are waived, more than {MAX_WAIVED}", file=sys.stderr)
        return 1
    return 0 if set(counts) <= {"killed", "excused"} else 1


if __name__ == "__main__":
    sys.exit(main())
