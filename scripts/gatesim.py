#!/usr/bin/env python3
"""Write the file lists and test list that run unit testbenches on synthesized netlists."""
import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import flist  # noqa: E402


def words(path):
    return [word for _, word in flist.words(path)]


def binds(path):
    with open(path) as handle:
        return any(line.lstrip().startswith("bind ") for line in handle)


def testbench_words(testbench_list, unit):
    """The testbench without the unit's RTL, and without binds into its submodules, which the
    netlist no longer has. Nested testbench lists under dv/ are opened in place, because they
    may hold the unit's RTL list, as the harness of the top-level testbenches does."""
    kept = []
    stream = iter(words(testbench_list))
    for word in stream:
        if word in ("-f", "-F", "-v"):
            name = next(stream)
            if word == "-f" and os.path.normpath(name) == f"rtl/{unit}.f":
                continue
            if word in ("-f", "-F") and os.path.normpath(name).startswith("dv" + os.sep):
                kept += testbench_words(name, unit)
                continue
            kept.append(f"{word} {name}")
        elif word.startswith("+") or not binds(word):
            kept.append(word)
    return kept


def unit_list(unit, netlist, cells, testbench_list, out):
    """Packages of the unit's RTL, then its netlist, the cell models and the testbench."""
    rtl = flist.Flat()
    rtl.read(f"rtl/{unit}.f")
    lines = ["+define+FN_GATE_LEVEL", "+incdir+dv/gatesim"]
    lines += [f"+incdir+{folder}" for folder in rtl.incdirs]
    lines += [path for path in rtl.files if path.endswith("_pkg.sv")]
    lines.append(netlist)
    lines += [f"-v {cell}" for cell in cells]
    lines.append("dv/gatesim/fn_known_check.sv")
    lines.append(f"dv/gatesim/{unit}_known.sv")

    lines += testbench_words(testbench_list, unit)
    path = os.path.join(out, unit, "files.f")
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--cell", action="append", required=True, help="cell models")
    parser.add_argument("--seeds", default="1", help="seeds of each run")
    parser.add_argument("units", nargs="+", help="UNIT=NETLIST")
    args = parser.parse_args()

    tests = {}
    with open(args.tests) as handle:
        for line in handle:
            fields = line.split("#")[0].split()
            if fields:
                tests[fields[0]] = fields

    entries = []
    for item in args.units:
        unit, _, netlist = item.partition("=")
        if not os.path.isfile(netlist):
            print(f"gatesim: no netlist {netlist} for {unit}", file=sys.stderr)
            return 1
        if not os.path.isfile(f"dv/gatesim/{unit}_known.sv"):
            print(f"gatesim: no output check dv/gatesim/{unit}_known.sv", file=sys.stderr)
            return 1
        name = "tb_" + unit
        if name not in tests:
            print(f"gatesim: {name} is not in {args.tests}", file=sys.stderr)
            return 1
        _, testbench_list, top, _, *extra = tests[name]
        file_list = unit_list(unit, netlist, args.cell, testbench_list, args.out)
        entries.append(" ".join([f"{name}_gates", file_list, top, args.seeds] + extra))

    with open(os.path.join(args.out, "tests.list"), "w") as handle:
        handle.write("\n".join(entries) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
