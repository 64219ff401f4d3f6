#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import json
import os
import re
import signal
import subprocess
import sys
import threading
from pathlib import Path

SEEDS = (1, 2, 3)
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
             "--x-assign", "unique", "--x-initial", "unique"]
# results of the second simulator end in this
SECOND = "@sim2"
RESULT_LINE = re.compile(r"^(?:\w+:\s*)?(\d+) passed, (\d+) failed", re.M)
CASE_LINE = re.compile(r"^\s*(PASS|FAIL)(?:ED)?:?\s+([^\s:]+)"
                       r"(?:.*, log \S*/(\S+)\.log$)?", re.M)

lock = threading.Lock()
results = {}


def run(cmd, log, timeout, cwd=None):
    # own process group, so a time-out ends the whole tree
    log.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = proc.wait(timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            code = None
    return code, log.read_text(errors="replace")


def record(name, status, log, detail=""):
    with lock:
        results[name] = {"status": status, "log": str(log), "detail": detail}
        line = f"PASS {name}" if status == "pass" else f"FAIL {name}: {status}"
        if detail:
            line += f" ({detail})"
        print(line if status == "pass" else f"{line}, log {log}", flush=True)


def verdict(code, text, passed):
    if code is None:
        return "timeout"
    if code < 0:
        return "crash"
    return "pass" if code == 0 and passed(text) else "fail"


def build_unit(name, files, args):
    """Builds a unit testbench with Verilator and returns its binary, or None."""
    build = args.build / "unit" / name
    build.mkdir(parents=True, exist_ok=True)
    log = args.build / "test" / f"unit_{name}_build.log"
    quick = ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"] * args.quick_build
    coverage = ["--coverage-line"] if args.coverage else []
    code, _ = run(VERILATOR + quick + coverage + ["-j", str(args.verilator_jobs), "-f", str(files),
                                       "--top-module", f"tb_{name}", "--Mdir", str(build),
                                       "-o", "sim"], log, args.build_timeout)
    if code == 0 and (build / "sim").exists():
        return build / "sim"
    for seed in SEEDS:
        record(f"unit/{name}/seed{seed}", "timeout" if code is None else "build", log,
               "build failed")
    return None


def unit(name, args):
    files = Path("dv/unit", name, "files.f")
    sim = build_unit(name, files, args)
    if not sim:
        return
    for seed in SEEDS:
        log = args.build / "test" / f"unit_{name}_seed{seed}.log"
        cmd = [str(sim), f"+seed={seed}", "+verilator+rand+reset+2"]
        if args.coverage:
            data = args.coverage / f"unit_{name}_seed{seed}.dat"
            cmd.append(f"+verilator+coverage+file+{data}")
        code, text = run(cmd, log, args.timeout)
        status = verdict(code, text, lambda t: re.search(
            rf"^TEST PASSED seed={seed}\s*$", t, re.M))
        record(f"unit/{name}/seed{seed}", status, log)
        if status != "pass" and args.first_fail:
            return


def second_unit(name, args):
    """Compiles and runs a unit testbench in the second simulator, one command a seed."""
    files = Path("dv/unit", name, "files.f")
    for seed in SEEDS:
        log = args.build / "test" / f"unit_{name}_seed{seed}_sim2.log"
        cmd = args.sim2_unit.format(files=files, top=f"tb_{name}", seed=seed).split()
        try:
            code, text = run(cmd, log, args.timeout)
        except OSError as error:
            record(f"unit/{name}/seed{seed}{SECOND}", "missing", log, error.strerror)
            continue
        status = verdict(code, text, lambda t: re.search(
            rf"^TEST PASSED seed={seed}\s*$", t, re.M))
        record(f"unit/{name}/seed{seed}{SECOND}", status, log)
        if status != "pass" and args.first_fail:
            return


# reference models and register headers of each block
MODELS = {"refmodel": Path("dv/refmodel"), "feed_refmodel": Path("dv/feed/refmodel")}
HEADERS = {"regs_header": Path("sw/bnt_iocb_regs.h"), "feed_regs_header": Path("sw/bnt_feed_regs.h"),
           "gate_regs_header": Path("sw/bnt_gate_regs.h")}
# top-level harnesses, each with its own build folder and result prefix
# each harness with the make target that runs its list; tb_small runs the bridge's size-free
# tests in its NTRK = 16, NCHAIN = 4 build, in Verilator only
BENCHES = {"tb": (Path("dv/tb"), "test"), "tb_small": (Path("dv/tb"), "small"),
           "feed": (Path("dv/feed/tb"), "test")}
SECOND_BENCHES = ("tb", "feed")


def refmodel(name, args):
    folder = MODELS[name]
    log = args.build / "test" / f"{name}.log"
    if not (folder / "Makefile").exists():
        return record(name, "missing", log, f"no {folder}/Makefile")
    code, text = run(["make", "-C", str(folder), "test"], log, args.build_timeout)
    counts = RESULT_LINE.findall(text)
    record(name, verdict(code, text, lambda t: not counts or counts[-1][1] == "0"), log)


def regs_header(name, args):
    header = HEADERS[name]
    log = args.build / "test" / f"{name}.log"
    if not header.exists():
        return record(name, "missing", log, f"no {header}")
    source = args.build / "test" / f"{name}.c"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_text(f'#include "{header.name}"\n')
    code, text = run(["cc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-fsyntax-only",
                      "-I", str(header.parent), str(source)], log, 60)
    record(name, verdict(code, text, lambda t: True), log)


def harness(bench, args, second=False):
    suffix = SECOND if second else ""
    folder, target = BENCHES[bench]
    log = args.build / "test" / (f"{bench}_sim2.log" if second else f"{bench}.log")
    if not (folder / "Makefile").exists():
        return record(bench + suffix, "missing", log, f"no {folder}/Makefile")
    cmd = ["make", "-C", str(folder), target]
    if second:
        # its own build folder, with the second simulator's Verilator-compatible command
        cmd += [f"BUILD={(args.build / f'{bench}_sim2').resolve()}",
                f"VERILATOR={args.sim2_verilate}"]
    elif args.coverage:
        cmd += [f"BUILD={(args.build / bench).resolve()}",
                f"COVERAGE_DIR={args.coverage.resolve()}"]
    code, text = run(cmd, log, args.tb_timeout)
    counts = RESULT_LINE.findall(text)
    cases = CASE_LINE.findall(text)
    if code is None or code < 0:
        return record(bench + suffix, verdict(code, text, None), log)
    if not counts:
        return record(bench + suffix, "no-result", log, "no 'N passed, M failed' line")
    passed, failed = map(int, counts[-1])
    if cases and len(cases) != passed + failed:
        record(bench + suffix, "fail", log, "per-test lines disagree with the closing line")
    for word, case, run_log in cases:
        # a run with options (t_random --full) keeps them in its name, apart from the plain run
        stem = case.replace("/", "_")
        options = run_log[len(stem):].strip("_") if run_log.startswith(stem) else ""
        name = f"{bench}/{case}/{options}" if options else f"{bench}/{case}"
        record(name + suffix, "pass" if word == "PASS" else "fail", log)
    if not cases:
        for index in range(passed + failed):
            record(f"{bench}/{index + 1}{suffix}", "pass" if index < passed else "fail", log,
                   "" if index < passed else "harness names no failing test")
    if code != 0 and failed == 0:
        record(bench + suffix, "fail", log, f"exit code {code} with no failed test")


def second_harness(bench, args):
    harness(bench, args, second=True)


def known_issues(path):
    issues = []
    if path and path.is_file():
        for line in path.read_text().splitlines():
            words = line.split(None, 1)
            if words and not words[0].startswith("#"):
                issues.append((words[0], words[1].strip() if len(words) > 1 else ""))
    return issues


def main():
    parser = argparse.ArgumentParser(description="Runs the project's tests and closes "
                                     "with 'N passed, M failed'.")
    parser.add_argument("--only", action="append", default=[],
                        help="groups to run: unit/NAME, refmodel, feed_refmodel, regs_header, "
                        "feed_regs_header, gate_regs_header, tb, feed (globs)")
    parser.add_argument("--build", type=Path, default=Path("build"))
    parser.add_argument("--known", type=Path, default=Path("dv/known_issues.txt"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--verilator-jobs", type=int, default=0)
    parser.add_argument("--timeout", type=int, default=300, help="seconds for one run")
    parser.add_argument("--build-timeout", type=int, default=1200)
    parser.add_argument("--tb-timeout", type=int, default=3600)
    parser.add_argument("--first-fail", action="store_true",
                        help="stop a unit's seeds at its first failure")
    parser.add_argument("--quick-build", action="store_true",
                        help="compile the unit models without optimization")
    parser.add_argument("--sim2-unit", help="also run the unit testbenches in the second "
                        "simulator, by one command that compiles and runs a testbench, with "
                        "{files}, {top} and {seed}; its results end in " + SECOND)
    parser.add_argument("--sim2-verilate", help="also build and run the harness with this "
                        "Verilator-compatible command of the second simulator")
    parser.add_argument("--json", type=Path, help="write the results here")
    parser.add_argument("--coverage", type=Path, help="build with line and branch coverage "
                        "and write one coverage file a run into this folder")
    args = parser.parse_args()
    if args.coverage and (args.sim2_unit or args.sim2_verilate):
        print("error: --coverage takes the Verilator builds alone", file=sys.stderr)
        return 1
    if args.coverage:
        args.coverage.mkdir(parents=True, exist_ok=True)

    units = [p.parent.name for p in sorted(Path("dv/unit").glob("*/files.f"))]
    groups = {f"unit/{name}": (unit, name) for name in units}
    groups.update({name: (refmodel, name) for name in MODELS})
    groups.update({name: (regs_header, name) for name in HEADERS})
    groups.update({bench: (harness, bench) for bench in BENCHES})
    if args.sim2_verilate:
        groups.update({f"{bench}{SECOND}": (second_harness, bench) for bench in SECOND_BENCHES})
    if args.sim2_unit:
        groups.update({f"unit/{name}{SECOND}": (second_unit, name) for name in units})
    chosen = [g for g in groups if not args.only or any(fnmatch.fnmatch(g, p) for p in args.only)]
    if not chosen:
        print(f"error: no test group matches {args.only}", file=sys.stderr)
        return 1

    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        jobs = [pool.submit(groups[g][0], *groups[g][1:], args) for g in chosen]
        for job in jobs:
            job.result()

    issues = known_issues(args.known)
    def reason(name):
        return next((why for pattern, why in issues if fnmatch.fnmatch(name, pattern)), None)

    passed = [n for n, r in results.items() if r["status"] == "pass"]
    failed = [n for n, r in results.items() if r["status"] != "pass" and reason(n) is None]
    known = [n for n, r in results.items() if r["status"] != "pass" and reason(n) is not None]
    for name in sorted(known):
        print(f"known issue, still failing: {name} ({reason(name)})")
    for name in sorted(n for n in passed if reason(n) is not None):
        print(f"known issue now passes, take it off the list: {name}")
    for name in sorted(failed):
        print(f"failed: {name}: {results[name]['status']}, log {results[name]['log']}")
    if args.json:
        args.json.parent.mkdir(parents=True, exist_ok=True)
        args.json.write_text(json.dumps(results, indent=1, sort_keys=True))
    if known:
        print(f"{len(known)} known failures, listed in {args.known}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
