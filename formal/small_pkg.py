#!/usr/bin/env python3
"""Writes a copy of a package with some of its int constants set to other values.

The feed handler's units take their sizes from package constants, not parameters, so the
proofs read a copy of each package made here. Every name must be declared exactly once.
"""
import re
import sys
from pathlib import Path


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: small_pkg.py SOURCE DEST [NAME=VALUE ...]")
    source, dest = Path(sys.argv[1]), Path(sys.argv[2])
    text = source.read_text()
    for setting in sys.argv[3:]:
        name, _, value = setting.partition("=")
        if not name or not value.isdigit():
            sys.exit(f"small_pkg.py: bad setting {setting}")
        pattern = re.compile(rf"^(\s*localparam\s+int\s+{name}\s*=\s*)[^;]+;", re.M)
        text, count = pattern.subn(rf"\g<1>{value};", text)
        if count != 1:
            sys.exit(f"small_pkg.py: {name} is declared {count} times in {source}")
    dest.parent.mkdir(parents=True, exist_ok=True)
    dest.write_text(text)


if __name__ == "__main__":
    main()
