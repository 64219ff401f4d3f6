#!/usr/bin/env python3
import argparse
import filecmp
import os
import re
import shutil
import sys
import time
from pathlib import Path

SETTINGS = ["Vbnt_iocb.mk", "Vbnt_iocb_classes.mk"]
USER_DIR = re.compile(r"^VM_USER_DIR = \\\n(?:  .*\\\n)*", re.M)


def settings(path):
    """Returns a generated makefile without its search folders, which name the folder
    Verilator ran in; the harness sources are given by absolute path."""
    return USER_DIR.sub("", path.read_text()) if path.is_file() else None


def dependencies(depfile):
    """Returns the prerequisites that a compiler dependency file lists."""
    text = depfile.read_text().replace("\\\n", " ")
    return [word for line in text.splitlines() if ":" in line
            for word in line.split(":", 1)[1].split()]


def depfile_of(output):
    if output.suffix == ".gch":
        return output.with_name(output.name[:-len(".gch")] + ".d")
    return output.with_suffix(".d")


def inputs_of(base, output):
    """Returns the files that an object or precompiled header was made from, split into those
    of the build folder and the others, or None when its dependency file is missing."""
    depfile = depfile_of(output)
    if not depfile.is_file():
        return None
    words = set(dependencies(depfile))
    # an object built with a precompiled header also depends on what went into it
    for header in [word for word in words if not os.path.isabs(word)]:
        for kind in ("fast", "slow"):
            gch_deps = base / f"{header}.{kind}.d"
            if gch_deps.is_file():
                words |= set(dependencies(gch_deps))
    return ({word for word in words if not os.path.isabs(word)},
            {word for word in words if os.path.isabs(word)})


def main():
    parser = argparse.ArgumentParser(description="Copies into a new Verilator build folder "
                                     "each object and precompiled header of an earlier build "
                                     "whose generated inputs are byte for byte the same, so "
                                     "that make compiles only what changed.")
    parser.add_argument("base", type=Path, help="build folder of the unmutated design")
    parser.add_argument("out", type=Path, help="freshly verilated build folder")
    args = parser.parse_args()

    # other options or file lists make every object suspect
    for name in SETTINGS:
        if settings(args.base / name) != settings(args.out / name):
            print(f"reuse: {name} differs from {args.base}, nothing reused")
            return 0

    outputs = sorted(list(args.base.glob("*.o")) + list(args.base.glob("*.gch")))
    reused = []
    for output in outputs:
        inputs = inputs_of(args.base, output)
        if inputs is None:
            continue
        generated, shared = inputs
        # the harness sources and Verilator's headers must not have changed since
        built = output.stat().st_mtime_ns
        if all((args.out / name).is_file()
               and filecmp.cmp(args.base / name, args.out / name, shallow=False)
               for name in generated) and \
                all(os.path.isfile(name) and os.stat(name).st_mtime_ns <= built for name in shared):
            reused.append(output)

    # one time for all, later than every generated file, so make takes them as up to date
    copies = []
    for output in reused:
        shutil.copyfile(output, args.out / output.name)
        copies.append(args.out / output.name)
        depfile = depfile_of(output)
        shutil.copyfile(depfile, args.out / depfile.name)
        copies.append(args.out / depfile.name)
    stamp = time.time_ns()
    for path in copies:
        os.utime(path, ns=(stamp, stamp))
    rebuilt = sorted(set(p.name for p in outputs) - set(p.name for p in reused))
    print(f"reuse: {len(reused)} of {len(outputs)} objects reused, to build: {' '.join(rebuilt)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
