#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from mutlib import TABLE, read_table  # noqa: E402
from run import prepare  # noqa: E402

# simulation lists, which add the macro models to each block's design list
SIM_LISTS = {"rtl/feed/": "rtl/feed/bnt_feed_sim.f", "rtl/": "rtl/bnt_iocb_sim.f"}


def module_of(path):
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.M)
    return match.group(1) if match else None


def sources(root, file_list):
    """Returns the files of a list and of the lists it names, by absolute path."""
    files = []
    words = re.sub(r"//.*", "", (root / file_list).read_text()).split()
    for index, word in enumerate(words):
        if word == "-f":
            files += sources(root, words[index + 1])
        elif not word.startswith("-") and words[index - 1:index] != ["-f"]:
            files.append(str(root / word))
    return files


def config(module, gold, gate, depth):
    def read(files):
        return (f"read_slang --ignore-assertions --top {module} {' '.join(files)}\n"
                f"prep -top {module}\nmemory\n")
    return (f"[gold]\n{read(gold)}\n[gate]\n{read(gate)}\n"
            f"[strategy sat]\nuse sat\ndepth {depth}\n")


def main():
    parser = argparse.ArgumentParser(description="Proves rows of the mutant table equivalent "
                                     "to the unmutated RTL with eqy, on the module of the "
                                     "row's file at its default parameters.")
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--work", type=Path, default=Path("build/mutants/equiv"))
    parser.add_argument("--jobs", type=int, default=2, help="partitions proved at once")
    parser.add_argument("--depth", type=int, default=1,
                        help="cycles of each partition's proof, after matching registers")
    args = parser.parse_args()
    rows = {row["id"]: row for row in read_table(args.table)[0]}
    root = Path.cwd().resolve()
    status = 0
    for ident in args.ids:
        row = rows.get(ident)
        if row is None:
            print(f"equiv {ident}: no such row")
            status = 1
            continue
        work = (args.work / ident).resolve()
        if prepare(row, work / "gate", ["rtl"]) is None:
            print(f"equiv {ident}: line gone")
            status = 1
            continue
        module = module_of(root / row["file"])
        sim_list = next(lst for prefix, lst in SIM_LISTS.items() if row["file"].startswith(prefix))
        job = work / f"{module}.eqy"
        job.write_text(config(module, sources(root, sim_list), sources(work / "gate", sim_list),
                              args.depth))
        log = work / "eqy.log"
        with open(log, "w") as out:
            cmd = ["eqy", "-f", "-j", str(args.jobs), "-d", str(work / "eqy"), str(job)]
            code = subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT, cwd=work).returncode
        text = log.read_text(errors="replace")
        passed = code == 0 and re.search(r"DONE \(PASS, rc=0\)\s*$", text)
        print(f"equiv {ident} ({module}, {row['file']}:{row['line']}): "
              f"{'equivalent' if passed else 'not proved'}, log {log}")
        status |= not passed
    return status


if __name__ == "__main__":
    sys.exit(main())
