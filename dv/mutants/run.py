#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from mutlib import TABLE, apply, locate, read_table, write_table  # noqa: E402

REPO = Path(__file__).resolve().parents[2]
HARNESS_LIST = Path("dv/mutants/harness.list")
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


def read_harness_list(path):
    """Returns (row ids or None, test, seed, options) for each line of the harness list."""
    entries = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        rows = None
        match = re.match(r"(\d+(?:\s*,\s*\d+)*)\s*:\s*(.*)", text)
        if match:
            rows = {word.strip() for word in match.group(1).split(",")}
            text = match.group(2)
        words = text.split()
        if len(words) < 2 or not words[1].isdigit():
            raise ValueError(f"{path}:{number}: expected 'test seed [options]', got '{line}'")
        entries.append((rows, words[0], words[1], words[2:]))
    return entries


def harness_tests(row, entries):
    """The row's own tests first, then the list that every harness row runs."""
    own = [entry[1:] for entry in entries if entry[0] and row["id"] in entry[0]]
    return own + [entry[1:] for entry in entries if entry[0] is None]


def run(cmd, log, timeout, cwd=None):
    """Runs a command in its own process group, so that a time-out ends the whole tree, and
    returns its exit code, or None after a time-out."""
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            return proc.wait(timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None


def harness_run(binary, test, log, timeout):
    """Runs one harness test and returns pass, fail, timeout, crash or no-result. Only fail,
    the harness's own verdict (its cycle watchdog included), can kill a mutant."""
    name, seed, options = test
    code = run([str(binary), "--test", name, "--seed", seed, *options], log, timeout)
    if code is None:
        return "timeout"
    if code < 0:
        return "crash"
    text = log.read_text(errors="replace")
    label = re.escape(f"{name}/seed{seed}")
    if code == 0 and re.search(rf"^PASS {label} ", text, re.M):
        return "pass"
    if code == 1 and re.search(rf"^FAIL {label}: ", text, re.M):
        return "fail"
    return "no-result"


def label(test):
    name, seed, options = test
    return " ".join([f"tb/{name}/seed{seed}", *options])


def prepare(row, work, folders):
    """Copies the sources and applies the row; returns the line index, or None."""
    shutil.rmtree(work, ignore_errors=True)
    for folder in folders:
        if Path(folder).exists():
            shutil.copytree(folder, work / folder, symlinks=True,
                            ignore=shutil.ignore_patterns("build", "obj_dir", "__pycache__"))
    path = work / row["file"]
    lines = path.read_text().split("\n")
    index = locate(lines, row)
    if index is not None:
        path.write_text("\n".join(apply(lines, index, row["new"])))
    return index


def run_harness_mutant(row, args, entries):
    """Builds the harness around the mutated RTL and runs the row's harness tests in order
    until one fails."""
    work = (args.work / row["id"]).resolve()
    index = prepare(row, work, ["rtl"])
    if index is None:
        return "line-gone", row["line"], ""
    line = str(index + 1)

    build = work / "tb"
    cmd = ["make", "-C", str(REPO / "dv/tb"), "mutant", f"SRC={work}", f"OUT={build}",
           f"JOBS={args.verilator_jobs}", f"MUTANT_BASE={args.base}"]
    code = run(cmd, work / "make.log", args.build_timeout)
    shutil.rmtree(build / "obj", ignore_errors=True)
    if code is None:
        return "timeout", line, f"build, {work}/make.log"
    if code != 0 or not (build / "bnt_tb").is_file():
        return "no-build", line, f"{work}/make.log"

    logs = work / "logs"
    logs.mkdir(exist_ok=True)
    for test in harness_tests(row, entries):
        log = logs / (re.sub(r"\W", "_", label(test)) + ".log")
        status = harness_run(build / "bnt_tb", test, log, args.tb_timeout)
        if status == "fail":
            return "killed", line, label(test)
        if status != "pass":
            return status, line, f"{label(test)}, {log}"
    return "survived", line, ""


def run_unit_mutant(row, args):
    """Applies one row to a fresh copy of the sources and runs its unit test group there."""
    work = (args.work / row["id"]).resolve()
    index = prepare(row, work, COPIED)
    if index is None:
        return "line-gone", row["line"], ""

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


def check_base(args, entries, tb_rows):
    """Builds the unmutated harness that the mutants reuse, and runs every listed test on it:
    a test that fails or is missing there could kill nothing. Returns an error or None."""
    log = args.work / "base.log"
    args.work.mkdir(parents=True, exist_ok=True)
    cmd = ["make", "-C", str(REPO / "dv/tb"), "mutant-base",
           f"JOBS={args.jobs * args.verilator_jobs}", f"MUTANT_BASE={args.base}"]
    if run(cmd, log, args.build_timeout) != 0:
        return f"the unmutated harness does not build, log {log}"
    binary = args.base / "bnt_tb"
    listing = subprocess.run([str(binary), "--list"], capture_output=True, text=True)
    names = set(listing.stdout.split()) if listing.returncode == 0 else set()
    tests = []
    for row in tb_rows:
        for test in harness_tests(row, entries):
            if test[0] not in names:
                return f"row {row['id']}: the harness has no test {test[0]}"
            if test not in tests:
                tests.append(test)
    logs = args.base / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(args.jobs * args.verilator_jobs) as pool:
        jobs = {pool.submit(harness_run, binary, test, logs / (re.sub(r"\W", "_", label(test))
                                                                 + ".log"), args.tb_timeout): test
                for test in tests}
        failed = [f"{label(jobs[job])} ({job.result()})" for job in jobs if job.result() != "pass"]
    if failed:
        return f"without a mutant these harness tests do not pass: {', '.join(failed)}"
    return None


def main():
    parser = argparse.ArgumentParser(description="Applies each mutant of the table to a copy "
                                     "of the sources and runs the tests that should catch it.")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--harness-list", type=Path, default=HARNESS_LIST)
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--work", type=Path, default=Path("build/mutants"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2),
                        help="mutants built and run at once")
    parser.add_argument("--verilator-jobs", type=int, default=2,
                        help="compile jobs of each mutant")
    parser.add_argument("--timeout", type=int, default=300, help="seconds for one unit test run")
    parser.add_argument("--tb-timeout", type=int, default=900,
                        help="seconds for one harness test, past its longest cycle watchdog")
    parser.add_argument("--build-timeout", type=int, default=1200)
    parser.add_argument("--update", action="store_true", help="write results into the table")
    args = parser.parse_args()
    args.work = args.work.resolve()
    args.base = args.work / "harness"

    rows, last_id = read_table(args.table)
    chosen = [row for row in rows if not args.ids or row["id"] in args.ids]
    if not chosen:
        print("error: no mutant selected", file=sys.stderr)
        return 1
    waived = [row["id"] for row in rows if row["status"] == "waived"]
    if len(waived) > MAX_WAIVED:
        print(f"error: rows {', '.join(waived)} are waived, more than {MAX_WAIVED}",
              file=sys.stderr)
        return 1
    for row in chosen:
        if row["status"] == "waived" and not row["note"]:
            print(f"error: row {row['id']} is waived without a reason", file=sys.stderr)
            return 1

    start = time.monotonic()
    tb_rows = [row for row in chosen if row["test"] == "tb"]
    entries = []
    if tb_rows:
        entries = read_harness_list(args.harness_list)
        error = check_base(args, entries, tb_rows)
        if error:
            print(f"error: {error}", file=sys.stderr)
            return 1
        print(f"mutants: unmutated harness built and its {len(entries)} listed tests pass "
              f"({time.monotonic() - start:.0f} s)", flush=True)

    counts = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = {pool.submit(run_harness_mutant, row, args, entries) if row["test"] == "tb"
                else pool.submit(run_unit_mutant, row, args): row for row in chosen}
        for job in concurrent.futures.as_completed(jobs):
            row = jobs[job]
            verdict, line, detail = job.result()
            excused = verdict == "survived" and row["status"] in ("waived", "equivalent")
            outcome = "excused" if excused else verdict
            counts[outcome] = counts.get(outcome, 0) + 1
            print(f"mutant {row['id']} ({row['test']}, {row['file']}:{line}, "
                  f"{row['operator']}): {verdict}"
                  f"{' (' + row['status'] + ')' if excused else ''}"
                  f"{', ' + detail if detail else ''}", flush=True)
            if args.update and not excused:
                row["status"], row["line"] = verdict, line

    if args.update:
        write_table(rows, last_id, args.table)
    print("mutants: " + ", ".join(f"{n} {outcome}" for outcome, n in sorted(counts.items()))
          + f" ({time.monotonic() - start:.0f} s)")
    return 0 if set(counts) <= {"killed", "excused"} else 1


if __name__ == "__main__":
    sys.exit(main())
