#!/usr/bin/env python3
"""Sum a merged Verilator coverage file per RTL source and check it against the minimum."""
import argparse
import collections
import os
import re
import sys


class Point:
    def __init__(self, fields, count):
        self.file = fields.get("f", "")
        self.line = int(fields.get("l", "0"))
        self.column = fields.get("n", "")
        self.type = fields.get("t", "")
        self.comment = fields.get("o", "")
        self.hierarchy = fields.get("h", "")
        self.lines = expand(fields.get("S", ""))
        self.count = count


def expand(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    """The file holds one point a line: C '<key>' <count>, keys as \\1name\\2value pairs.
    Return the points and the numbers of the lines that are neither points nor comments."""
    points, unparsed = [], []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", line)
            if not match:
                unparsed.append(number)
                continue
            key, count = match.groups()
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            points.append(Point(fields, int(count)))
    return points, unparsed


def check_data(path):
    """None when the file holds coverage points and nothing else, else what is wrong."""
    if not os.path.isfile(path):
        return "no coverage file"
    points, unparsed = read_points(path)
    if unparsed:
        return f"{len(unparsed)} lines not understood, first line {unparsed[0]}"
    if not points:
        return "no coverage points"
    return None


def check_runs(results):
    """Every run that passed must have left a whole coverage file. A failed run's file is
    checked when it is there, and a missing one is only reported, since the failure is."""
    problems, notes = [], []
    if not os.path.isfile(results):
        return [f"{results}: not found"], notes
    folder = os.path.dirname(results)
    with open(results) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
    for row in rows:
        if len(row) < 3:
            problems.append(f"{results}: row not understood: {' '.join(row)}")
            continue
        name, seed, status = row[:3]
        if status == "build":
            continue
        path = os.path.join(folder, name, f"coverage.s{seed}.dat")
        fault = check_data(path)
        if fault and (status == "pass" or fault != "no coverage file"):
            problems.append(f"{name} seed {seed}: {fault} ({path})")
        elif fault:
            notes.append(f"{name} seed {seed}: {status}, no coverage file")
    if not rows:
        problems.append(f"{results}: no runs")
    return problems, notes


class Waiver:
    def __init__(self, where, path, lines, kind, reason):
        self.where = where
        self.path = path
        self.lines = lines
        self.kind = kind
        self.reason = reason
        self.used = 0
        self.hit = []

    def covers_line(self, path, line):
        return self.kind in ("all", "line") and path == self.path and line in self.lines

    def covers_branch(self, path, line, comment):
        return (self.kind in ("all", "branch", comment) and path == self.path
                and line in self.lines)


def read_waivers(path):
    """One exclusion a line: file, lines (12 or 12-14 or 12,20), kind, reason."""
    waivers, problems = [], []
    if not os.path.isfile(path):
        return waivers, [f"{path}: not found"]
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            fields = text.split("#")[0].split(None, 3)
            where = f"{path}:{number}"
            if not fields:
                continue
            if len(fields) < 4:
                problems.append(f"{where}: expected <file> <lines> <kind> <reason>")
                continue
            if not re.fullmatch(r"\d+(-\d+)?(,\d+(-\d+)?)*", fields[1]):
                problems.append(f"{where}: bad line range {fields[1]}")
                continue
            waivers.append(Waiver(where, fields[0], expand(fields[1]), fields[2], fields[3].strip()))
    return waivers, problems


def read_plan(path):
    """One test plan cover point a line: point name, then its description."""
    plan, problems = [], []
    if not os.path.isfile(path):
        return plan, [f"{path}: not found"]
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            fields = text.split("#")[0].split(None, 1)
            if not fields:
                continue
            if len(fields) < 2:
                problems.append(f"{path}:{number}: {fields[0]} has no description")
                continue
            plan.append((fields[0], fields[1].strip()))
    return plan, problems


def read_known(path):
    """Known issues: a name, then its reason."""
    known = {}
    if os.path.isfile(path):
        with open(path) as handle:
            for text in handle:
                fields = text.split("#")[0].split(None, 1)
                if len(fields) == 2:
                    known[fields[0]] = fields[1].strip()
    return known


def kind_of_source(path):
    with open(path, errors="replace") as handle:
        text = re.sub(r"//.*", "", handle.read())
    if re.search(r"^\s*package\b", text, re.M):
        return "package"
    if re.search(r"\b(always\w*|initial|function|task)\b", text):
        return "procedural"
    return "continuous"


def ranges(numbers):
    """12, 13, 14, 20 as 12-14,20."""
    parts, start, last = [], None, None
    for number in numbers:
        if start is not None and number == last + 1:
            last = number
            continue
        if start is not None:
            parts.append(f"{start}-{last}" if last != start else f"{start}")
        start = last = number
    if start is not None:
        parts.append(f"{start}-{last}" if last != start else f"{start}")
    return ",".join(parts)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage file")
    parser.add_argument("--source", action="append", default=[], help="RTL file to report")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--report", help="also write the report here")
    parser.add_argument("--runs", help="results of the runs, whose coverage files are checked")
    parser.add_argument("--outside", action="append", default=[],
                        help="cover point that the chosen tests do not run, reported but not failed")
    args = parser.parse_args()

    out = []
    say = out.append
    problems = []
    if not os.path.isfile(args.data):
        print(f"coverage: {args.data} not found")
        return 1
    if not args.source:
        print("coverage: no RTL sources given")
        return 1
    points, unparsed = read_points(args.data)
    if unparsed:
        problems.append(f"{args.data}: {len(unparsed)} lines not understood, "
                        f"first line {unparsed[0]}")
    if not points:
        problems.append(f"{args.data}: no coverage points")
    if args.runs:
        run_problems, run_notes = check_runs(args.runs)
        problems += run_problems
        for note in run_notes:
            say(f"note: {note}")
    waivers, waiver_problems = read_waivers(args.waivers)
    plan, plan_problems = read_plan(args.plan)
    problems += [f"--outside {name}: not a cover point of {args.plan}"
                 for name in args.outside if name not in {point for point, _ in plan}]
    known = read_known(args.known)
    problems += waiver_problems + plan_problems
    sources = set(args.source)

    # Lines and branches, merged over every instance of a source
    line_counts = collections.defaultdict(int)
    branch_counts = collections.defaultdict(int)
    user_counts = collections.defaultdict(int)
    for point in points:
        if point.file not in sources:
            continue
        if point.type in ("line", "branch"):
            for line in point.lines:
                line_counts[point.file, line] += point.count
        # Verilator files case items under lines, but each is a branch of its case
        if point.type == "branch" or (point.type == "line" and point.comment == "case"):
            branch_counts[point.file, point.line, point.column, point.comment] += point.count
        if point.type == "user":
            user_counts[point.file, point.line, point.comment] += point.count

    # Exclusions
    waived_lines, waived_branches = set(), set()
    for (path, line), count in line_counts.items():
        for waiver in waivers:
            if waiver.covers_line(path, line):
                waived_lines.add((path, line))
                waiver.used += 1
                if count:
                    waiver.hit.append(f"line {line}")
    for key, count in branch_counts.items():
        path, line, _, comment = key
        for waiver in waivers:
            if waiver.covers_branch(path, line, comment):
                waived_branches.add(key)
                waiver.used += 1
                if count:
                    waiver.hit.append(f"{comment} branch of line {line}")
    for waiver in waivers:
        if waiver.path not in sources:
            problems.append(f"{waiver.where}: {waiver.path} is not an RTL source")
        elif not waiver.used:
            problems.append(f"{waiver.where}: matches no coverage point")
        if waiver.hit:
            problems.append(f"{waiver.where}: excludes code that ran ({', '.join(waiver.hit[:4])})")

    # Per file, and per unit: the folder under rtl/, or top for the files in rtl/ itself
    rows = []
    totals = [0, 0, 0, 0]
    units = {}
    for path in sorted(sources):
        parts = path.split("/")
        unit = parts[1] if len(parts) > 2 else "top"
        units.setdefault(unit, [[0, 0, 0, 0], []])
        lines = [(line, count) for (file, line), count in line_counts.items()
                 if file == path and (file, line) not in waived_lines]
        branches = [(key, count) for key, count in branch_counts.items()
                    if key[0] == path and key not in waived_branches]
        if not lines and not branches:
            kind = kind_of_source(path)
            if kind == "procedural":
                problems.append(f"{path}: not measured by any test")
                rows.append((path, "not measured", "", "", ""))
            elif kind == "package":
                rows.append((path, "package", "", "", ""))
            else:
                rows.append((path, "assigns only", "", "", ""))
            units[unit][1].append(kind)
            continue
        figures = (sum(1 for _, count in lines if count), len(lines),
                   sum(1 for _, count in branches if count), len(branches))
        totals = [total + figure for total, figure in zip(totals, figures)]
        units[unit][0] = [total + figure for total, figure in zip(units[unit][0], figures)]
        rows.append((path, f"{figures[0]}/{figures[1]}", f"{percent(*figures[:2]):.1f}",
                     f"{figures[2]}/{figures[3]}", f"{percent(*figures[2:]):.1f}"))
    width = max([len(row[0]) for row in rows] + [10])
    say(f"{'file':<{width}}  {'lines':>11} {'%':>6}  {'branches':>11} {'%':>6}")
    for row in rows:
        say(f"{row[0]:<{width}}  {row[1]:>11} {row[2]:>6}  {row[3]:>11} {row[4]:>6}")

    # Every unit with lines or branches must reach the minimum in both on its own
    say("")
    say(f"{'unit':<{width}}  {'lines':>11} {'%':>6}  {'branches':>11} {'%':>6}")
    for unit, (figures, unmeasured) in sorted(units.items()):
        if figures[1] + figures[3] == 0:
            what = ("not measured" if "procedural" in unmeasured else
                    "packages only" if set(unmeasured) == {"package"} else
                    "instances and assignments only")
            say(f"{unit:<{width}}  {what}, no lines or branches")
            continue
        unit_lines, unit_branches = percent(*figures[:2]), percent(*figures[2:])
        low = [f"{name} {value:.1f}%" for name, value in
               (("lines", unit_lines), ("branches", unit_branches)) if value < args.min]
        say(f"{unit:<{width}}  {figures[0]:>5}/{figures[1]:<5} {unit_lines:>6.1f}  "
            f"{figures[2]:>5}/{figures[3]:<5} {unit_branches:>6.1f}"
            f"{'  below ' + format(args.min, 'g') + '%' if low else ''}")
        if low:
            problems.append(f"unit {unit}: {' and '.join(low)}, below {args.min:g}%")
    line_percent = percent(*totals[:2])
    branch_percent = percent(*totals[2:])
    say(f"{'total':<{width}}  {totals[0]:>5}/{totals[1]:<5} {line_percent:>6.1f}  "
        f"{totals[2]:>5}/{totals[3]:<5} {branch_percent:>6.1f}")
    say(f"excluded: {len(waived_lines)} lines and {len(waived_branches)} branches "
        f"by {len(waivers)} entries of {args.waivers}")

    # What no test reached, so that a test can be written for it or the reason waived
    say("")
    say("Missed lines and branches")
    for path in sorted(sources):
        lines = sorted(line for (file, line), count in line_counts.items()
                       if file == path and not count and (file, line) not in waived_lines)
        branches = sorted((key[1], key[3]) for key, count in branch_counts.items()
                          if key[0] == path and not count and key not in waived_branches)
        if lines:
            say(f"  {path} lines {ranges(lines)}")
        if branches:
            say(f"  {path} branches " + ", ".join(f"{line} {comment}" for line, comment in branches))

    # Cover properties in the RTL
    say("")
    say("RTL cover properties")
    for (path, line, name), count in sorted(user_counts.items()):
        say(f"  {'hit' if count else 'MISSED':<7} {count:>9}  {name} ({path}:{line})")

    # Test plan cover points, from the testbenches
    plan_counts = collections.defaultdict(lambda: None)
    for point in points:
        if point.type == "user":
            name = point.comment
        elif point.type == "covergroup":
            name = point.hierarchy.split(".")[0]
        else:
            continue
        plan_counts[name] = (plan_counts[name] or 0) + point.count
    say("")
    say("Test plan cover points")
    for name, description in plan:
        count = plan_counts[name]
        status = "absent" if count is None else ("hit" if count else "MISSED")
        if status != "hit" and name in known:
            say(f"  {'KNOWN':<7} {count or 0:>9}  {name}: {description} [{known[name]}]")
        elif status != "hit" and name in args.outside:
            say(f"  {'outside':<7} {count or 0:>9}  {name}: {description} [not in the chosen tests]")
        else:
            say(f"  {status:<7} {count or 0:>9}  {name}: {description}")
            if status != "hit":
                problems.append(f"cover point {name} "
                                f"{'in no test' if count is None else 'not hit'}")

    if line_percent < args.min:
        problems.append(f"line coverage {line_percent:.1f}% is below {args.min:g}%")
    if branch_percent < args.min:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {args.min:g}%")
    say("")
    for problem in problems:
        say(f"FAILED  {problem}")
    say(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
        f"minimum {args.min:g}%: {'FAILED' if problems else 'ok'}")

    text = "\n".join(out) + "\n"
    sys.stdout.write(text)
    if args.report:
        with open(args.report, "w") as handle:
            handle.write(text)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
