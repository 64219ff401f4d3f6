#!/usr/bin/env python3
import argparse
import collections
import re
import shutil
import subprocess
import sys
from pathlib import Path

TARGET = 90.0
TYPES = ("line", "branch")
UNITS = Path("dv/unit")
SEEDS = (1, 2, 3)
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")
SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*([\d.]+)% \(\s*(\d+)/\s*(\d+)\)\s*$", re.M)
EXCLUSION = re.compile(r"^(\S+):(\d+)(?:-(\d+))?\s*\|\s*(.*?)\s*\|\s*(.*?)\s*$")


class Failure(Exception):
    pass


def expected_runs(units, tests, prefix):
    """Names the coverage files that the unit and harness runs must leave."""
    names = [f"unit_{files.parent.name}_seed{seed}.dat"
             for files in sorted(UNITS.glob("*/files.f")) for seed in SEEDS
             if not units or files.parent.name in units]
    for line in tests.read_text().splitlines():
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        # the same name as dv/tb/run_tests.sh gives its run
        options = re.sub(r"[^a-zA-Z0-9]", "_", " ".join(words[2:]))
        names.append(f"{prefix}_{words[0]}_seed{words[1]}{options}.dat")
    return names


def rtl_files(rtl_list):
    # the shipped list, so the macro's simulation model under rtl/sim counts as testbench
    files = []
    for line in rtl_list.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.endswith(".sv"):
            files.append(line)
    if not files:
        raise Failure(f"no source files in {rtl_list}")
    return files


def read_exclusions(path, files):
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        match = EXCLUSION.match(line)
        if not match or not match.group(5):
            raise Failure(f"{path}:{number}: expected 'FILE:FIRST[-LAST] | text | reason'")
        name, first, last, text, reason = match.groups()
        # the file holds the exclusions of both blocks, each taken by the block that lists the file
        if not Path(name).is_file():
            raise Failure(f"{path}:{number}: no file {name}")
        if name not in files:
            continue
        first = int(first)
        last = int(last or first)
        source = Path(name).read_text().splitlines() if Path(name).is_file() else []
        if last < first or last > len(source) or text not in source[first - 1]:
            raise Failure(f"{path}:{number}: '{text}' is not on {name}:{first}, "
                          "so the exclusion is out of date")
        exclusions.append({"file": name, "first": first, "last": last, "reason": reason,
                           "where": f"{path}:{number}", "points": 0, "hit": 0})
    return exclusions


def parse_key(key):
    fields = {}
    for field in key.split("\x01")[1:]:
        name, _, value = field.partition("\x02")
        fields[name] = value
    return fields


def make_key(fields):
    return "".join(f"\x01{name}\x02{value}" for name, value in fields.items())


def collapse(merged, files, exclusions, bins, cover):
    """Folds instances into source points and drops the excluded ones."""
    # Verilator keeps a point a source location and instance, so a point of the source
    # counts once, as covered when any instance in any run reached it
    points = {}
    for line in merged.read_text(errors="replace").splitlines():
        if line.startswith("#") or not line.strip():
            continue
        match = POINT.match(line)
        if not match:
            raise Failure(f"{merged}: unparsed line {line[:80]!r}")
        fields = parse_key(match.group(1))
        name = fields.get("f", "")
        if name.startswith(str(Path.cwd()) + "/"):
            name = name[len(str(Path.cwd())) + 1:]
        if fields.get("t") == "covergroup" and Path(name) == cover:
            # a bin counts hits summed over runs, named group.coverpoint.bin
            point = fields.get("h", "")
            if not point:
                raise Failure(f"{merged}: cover bin without a name, {line[:80]!r}")
            bins[point] = bins.get(point, 0) + int(match.group(2))
            continue
        if name not in files or fields.get("t") not in TYPES:
            continue
        identity = (name, int(fields["l"]), fields.get("n"), fields["t"], fields.get("o"))
        if identity not in points:
            kept = {key: value for key, value in fields.items() if key != "h"}
            kept["f"] = name
            kept["page"] = f"v_{fields['t']}/{Path(name).stem}"
            points[identity] = [make_key(kept), 0]
        points[identity][1] += int(match.group(2))

    kept = {}
    for identity, point in points.items():
        name, line = identity[0], identity[1]
        rule = next((rule for rule in exclusions if rule["file"] == name
                     and rule["first"] <= line <= rule["last"]), None)
        if rule:
            rule["points"] += 1
            rule["hit"] += point[1] > 0
        else:
            kept[identity] = point
    return kept


def percent(covered, total):
    return 100.0 * covered / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Merges the coverage files of make coverage, "
                                     "reports the RTL's line and branch figures and the hits of "
                                     "every cover point, and fails below the target or on a "
                                     "cover point never hit.")
    parser.add_argument("--data", type=Path, required=True, help="one coverage file a run")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--exclude", type=Path, required=True)
    parser.add_argument("--units", nargs="*", default=[],
                        help="the unit testbenches that ran, all of dv/unit if none is given")
    parser.add_argument("--rtl-list", type=Path, default=Path("rtl/bnt_iocb.f"),
                        help="the block's shipped file list, whose files are measured")
    parser.add_argument("--tests", type=Path, default=Path("dv/tb/tests.list"),
                        help="the harness list that ran")
    parser.add_argument("--prefix", default="tb", help="the prefix of the harness's coverage files")
    parser.add_argument("--cover", type=Path, default=Path("dv/cover/bnt_iocb_cov.sv"),
                        help="the cover module whose bins are the block's cover points")
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    missing = [name for name in expected_runs(args.units, args.tests, args.prefix)
               if not (args.data / name).is_file()]
    if missing:
        raise Failure(f"{len(missing)} runs left no coverage file, first {args.data / missing[0]}")
    files = rtl_files(args.rtl_list)
    exclusions = read_exclusions(args.exclude, set(files))

    # merge every run, then fold instances
    merged = args.out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)]
                   + sorted(str(path) for path in args.data.glob("*.dat")), check=True)
    bins = {}
    points = collapse(merged, set(files), exclusions, bins, args.cover)
    if not points:
        raise Failure(f"{merged} holds no line or branch point of the RTL")
    rtl = args.out / "rtl.dat"
    rtl.write_text("# SystemC::Coverage-3\n" + "".join(
        f"C '{key}' {count}\n" for key, count in sorted(points.values())))

    # annotated sources and the tool's own totals
    annotated = args.out / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-all",
                    "--annotate-min", "1", str(rtl)], check=True, stdout=subprocess.DEVNULL)
    report = subprocess.run(["verilator_coverage", "--report", "summary", str(rtl)],
                            check=True, capture_output=True, text=True).stdout
    tool = {kind: (int(hit), int(total)) for kind, _, hit, total in SUMMARY.findall(report)}

    counts = collections.defaultdict(lambda: [0, 0])
    uncovered = []
    for (name, line, _, kind, what), (_, count) in sorted(points.items()):
        counts[name, kind][1] += 1
        counts[name, kind][0] += count > 0
        if count == 0:
            uncovered.append(f"{name}:{line} {kind} {what}")
    (args.out / "uncovered.txt").write_text("".join(f"{line}\n" for line in uncovered))

    width = max(len(name) for name in files + ["file"]) + 2
    print(f"{'file':{width}} {'line':>18} {'branch':>18}")
    below = []
    totals = {}
    for name in files + ["total"]:
        cells = []
        for kind in TYPES:
            if name == "total":
                hit = sum(counts[key][0] for key in counts if key[1] == kind)
                total = sum(counts[key][1] for key in counts if key[1] == kind)
                if tool.get(kind) != (hit, total):
                    raise Failure(f"verilator_coverage counts {kind} {tool.get(kind)}, "
                                  f"the folded points {(hit, total)}")
                totals[kind] = (hit, total)
            else:
                hit, total = counts[name, kind]
            cells.append(f"{percent(hit, total):5.1f}% {hit:4}/{total:<4}" if total
                         else f"{'no points':>18}")
            if total and percent(hit, total) < TARGET:
                below.append(f"below {TARGET:g}%: {name} {kind} {percent(hit, total):.1f}%")
        print(f"{name:{width}} {cells[0]:>18} {cells[1]:>18}")

    for rule in exclusions:
        print(f"excluded {rule['file']}:{rule['first']}-{rule['last']}, points: {rule['points']}, "
              f"reached: {rule['hit']} ({rule['reason']})")
    for line in below:
        print(line)
    print(f"annotated sources in {annotated}, uncovered points in {args.out / 'uncovered.txt'}")

    # cover points of dv/cover, one line each
    (args.out / "cover_points.txt").write_text("".join(
        f"{count:12} {point}\n" for point, count in sorted(bins.items())))
    for point, count in sorted(bins.items()):
        print(f"cover {point}: {count}")
    missed = sorted(point for point, count in bins.items() if count == 0)
    for point in missed:
        print(f"cover point never hit: {point}")
    print(f"cover points: {len(bins)}, hit: {len(bins) - len(missed)}, never hit: {len(missed)}")

    stale = [rule for rule in exclusions if rule["points"] == 0]
    if stale:
        raise Failure(f"{stale[0]['where']} excludes no coverage point")
    if not bins:
        raise Failure(f"{merged} holds no cover point of {args.cover}, so the cover build is missing")
    short = [kind for kind in TYPES if percent(*totals[kind]) < TARGET]
    if short:
        raise Failure("RTL " + " and ".join(f"{kind} coverage {percent(*totals[kind]):.1f}%"
                                            for kind in short) + f" below the {TARGET:g}% target")
    if missed:
        raise Failure(f"{len(missed)} cover points never hit, first {missed[0]}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Failure, OSError, subprocess.CalledProcessError) as error:
        print(f"coverage failed: {error}", file=sys.stderr)
        sys.exit(1)
