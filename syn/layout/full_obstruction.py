#!/usr/bin/env python3
"""Write a copy of a macro LEF whose obstructions cover the whole macro on every layer they name."""
import os
import re
import sys


def full_obstruction(text):
    size = re.search(r"^\s*SIZE\s+([0-9.]+)\s+BY\s+([0-9.]+)\s*;", text, re.MULTILINE)
    if not size:
        raise ValueError("no SIZE line")
    outline = f"RECT 0 0 {size.group(1)} {size.group(2)} ;"

    lines = []
    in_obstruction = False
    for line in text.splitlines():
        word = line.split()[0] if line.split() else ""
        if word == "OBS":
            in_obstruction = True
        elif in_obstruction and word == "END":
            in_obstruction = False
        elif in_obstruction and word == "RECT":
            line = line[: len(line) - len(line.lstrip())] + outline
        lines.append(line)
    if not any(line.split()[:1] == ["OBS"] for line in lines):
        raise ValueError("no OBS section")
    return "\n".join(lines) + "\n"


def main():
    if len(sys.argv) != 3:
        print("usage: full_obstruction.py IN.lef OUT.lef", file=sys.stderr)
        return 2
    source, target = sys.argv[1:]
    with open(source) as handle:
        text = full_obstruction(handle.read())
    os.makedirs(os.path.dirname(os.path.abspath(target)), exist_ok=True)
    with open(target + ".tmp", "w") as handle:
        handle.write(text)
    os.replace(target + ".tmp", target)
    print(os.path.abspath(target))
    return 0


if __name__ == "__main__":
    sys.exit(main())
