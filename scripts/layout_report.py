#!/usr/bin/env python3
"""Print the sign-off figures of layout runs, one table row per design and corner."""
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
SIDES = ("setup", "hold")
LIMITS = (("slew", "max slew", "Slew"), ("cap", "max capacitance", "Cap"))
NUMBER = r"-?[0-9]+(?:\.[0-9]*)?(?:e[-+]?[0-9]+)?"


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing {path}")
    with open(path, errors="replace") as handle:
        return handle.read().splitlines()


def endpoint_slacks(path):
    """Slacks and verdicts of an endpoint report (report_checks -format end)."""
    slacks = []
    for line in read(path):
        text = line.strip()
        if not text or set(text) <= set("-") or text == "No paths found.":
            continue
        if re.match(r"^(min|max)_delay/(hold|setup) group \S+$", text):
            continue
        if re.match(r"^Required\s+Actual$", text) or re.match(r"^Endpoint\s+Delay\s+Delay\s+Slack$", text):
            continue
        match = re.match(rf"^\S+( \(\S+\))?\s+({NUMBER})\s+({NUMBER})\s+({NUMBER}) \((VIOLATED|MET)\)$", text)
        if not match:
            raise ReportError(f"{path}: unparsed line: {line}")
        slacks.append((float(match.group(4)), match.group(5) == "VIOLATED"))
    return slacks


def limit_checks(path):
    """Slacks and verdicts per limit of a limit report (report_check_types -max_slew -max_capacitance)."""
    checks = {}
    current = None
    for line in read(path):
        text = line.strip()
        if not text or set(text) <= set("-"):
            continue
        titles = [key for key, title, _ in LIMITS if text == title]
        if titles:
            current = titles[0]
            if current in checks:
                raise ReportError(f"{path}: {text} twice")
            checks[current] = []
            continue
        column = {key: heading for key, _, heading in LIMITS}.get(current)
        if column and re.match(rf"^Pin\s+Limit\s+{column}\s+Slack$", text):
            continue
        match = re.match(rf"^\S+\s+({NUMBER})\s+({NUMBER})\s+({NUMBER}) \((VIOLATED|MET)\)$", text)
        if not match or current is None:
            raise ReportError(f"{path}: unparsed line: {line}")
        checks[current].append((float(match.group(3)), match.group(4) == "VIOLATED"))
    return checks


def limit_violations(prefix):
    """Violation count per limit of one corner, from its worst and failing limit reports."""
    worst = limit_checks(prefix + "_worst.rpt")
    failing = limit_checks(prefix + "_failing.rpt")
    counts = {}
    for key, title, _ in LIMITS:
        if len(worst.get(key, [])) != 1:
            raise ReportError(f"{prefix}_worst.rpt: expected one {title} check")
        rows = failing.get(key, [])
        if not all(violated for _, violated in rows):
            raise ReportError(f"{prefix}_failing.rpt: lists a {title} check that is met")
        if worst[key][0][1] != bool(rows):
            raise ReportError(f"{prefix}_worst.rpt and _failing.rpt disagree on {title}")
        counts[key] = len(rows)
    return counts


def routing(path):
    """Signal nets and the unrouted ones among them, from the routing report of the sign-off hook."""
    figures = {}
    names = []
    for line in read(path):
        match = re.match(r"^(signal nets|unrouted nets|design routed) ([0-9]+)$", line)
        if match:
            if match.group(1) in figures:
                raise ReportError(f"{path}: {match.group(1)} twice")
            figures[match.group(1)] = int(match.group(2))
            continue
        match = re.match(r"^unrouted (\S+)$", line)
        if not match:
            raise ReportError(f"{path}: unparsed line: {line}")
        names.append(match.group(1))
    for key in ("signal nets", "unrouted nets", "design routed"):
        if key not in figures:
            raise ReportError(f"{path}: no {key}")
    if not figures["signal nets"]:
        raise ReportError(f"{path}: no signal nets")
    if len(names) != figures["unrouted nets"]:
        raise ReportError(f"{path}: {figures['unrouted nets']} unrouted nets but {len(names)} named")
    return figures["unrouted nets"], figures["design routed"] == 1


def resources(path):
    """Wall time in seconds and peak memory in GB of the flow call, where it was timed."""
    if not os.path.isfile(path):
        return None
    wall = peak = None
    for line in read(path):
        text = line.strip()
        match = re.match(r"^Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (?:([0-9]+):)?([0-9]+):([0-9.]+)$",
                         text)
        if match:
            wall = int(match.group(1) or 0) * 3600 + int(match.group(2)) * 60 + float(match.group(3))
        match = re.match(r"^Maximum resident set size \(kbytes\): ([0-9]+)$", text)
        if match:
            peak = int(match.group(1)) / 1024 ** 2
    if wall is None or peak is None:
        raise ReportError(f"{path}: no wall time or peak memory")
    return wall, peak


def clock_latency(path):
    """Earliest and latest clock arrival at a sink, rising edge (report_clock_latency)."""
    in_rise = False
    for line in read(path):
        text = line.strip()
        if text == "rise -> rise":
            in_rise = True
        match = re.match(rf"^({NUMBER})\s+({NUMBER}) latency$", text)
        if in_rise and match:
            return float(match.group(1)), float(match.group(2))
    raise ReportError(f"{path}: no rising clock latency")


def power(path, corner):
    """Total power of one corner from the final report, in watts."""
    lines = read(path)
    in_power = in_corner = False
    for line in lines:
        if line.strip().endswith("report_power"):
            in_power = True
        elif in_power and line.strip().startswith("Corner:"):
            in_corner = line.strip() == f"Corner: {corner}"
        elif in_corner and line.startswith("Total"):
            match = re.match(rf"^Total\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+({NUMBER})\s", line)
            if not match:
                raise ReportError(f"{path}: unparsed line: {line}")
            return float(match.group(1))
    raise ReportError(f"{path}: no power total for corner {corner}")


def insertions(path):
    """Input and output insertion set in the SDC that the run copied from the unit."""
    values = {}
    used = set()
    for line in read(path):
        match = re.match(rf"^\s*set\s+(input|output)_insertion\s+({NUMBER})\s*$", line)
        if match:
            if match.group(1) in values:
                raise ReportError(f"{path}: {match.group(1)}_insertion set twice")
            values[match.group(1)] = float(match.group(2))
        match = re.match(r"^\s*set_(input|output)_delay\s+-min\s.*\$(input|output)_insertion\b", line)
        if match and match.group(1) == match.group(2):
            used.add(match.group(1))
    for side in ("input", "output"):
        if side not in values:
            raise ReportError(f"{path}: no {side}_insertion")
        if side not in used:
            raise ReportError(f"{path}: no minimum {side} delay takes {side}_insertion")
    return values["input"], values["output"]


def metrics(path, keys):
    if not os.path.isfile(path):
        raise ReportError(f"missing {path}")
    with open(path) as handle:
        data = json.load(handle)
    missing = [key for key in keys if key not in data]
    if missing:
        raise ReportError(f"{path}: no {' '.join(missing)}")
    return [data[key] for key in keys]


def design(run):
    """Figures of one run folder of the stock flow."""
    logs = os.path.join(run, "logs", "asap7")
    names = os.listdir(logs) if os.path.isdir(logs) else []
    if len(names) != 1:
        raise ReportError(f"{run}: expected one design under {logs}")
    name = names[0]
    logs = os.path.join(logs, name, "base")
    reports = os.path.join(run, "reports", "asap7", name, "base")

    figures = {"design": name}
    figures["insertion"] = insertions(os.path.join(run, "results", "asap7", name, "base", "1_2_yosys.sdc"))
    for corner in CORNERS:
        for side in SIDES:
            prefix = os.path.join(reports, f"signoff_{corner}_{side}")
            worst = endpoint_slacks(prefix + "_worst.rpt")
            failing = endpoint_slacks(prefix + "_failing.rpt")
            if not worst:
                raise ReportError(f"{prefix}_worst.rpt: no path")
            # A slack printed as 0.00 may still be violated by less than its last digit
            if not all(violated for _, violated in failing):
                raise ReportError(f"{prefix}_failing.rpt: lists a path that meets timing")
            figures[corner, side] = (min(slack for slack, _ in worst), sum(slack for slack, _ in failing),
                                     len(failing))
        figures[corner, "limits"] = limit_violations(os.path.join(reports, f"signoff_{corner}_limits"))
        figures[corner, "power"] = power(os.path.join(reports, "6_finish.rpt"), corner)
        figures[corner, "clock"] = clock_latency(os.path.join(reports, f"signoff_{corner}_clock.rpt"))

    cells, macros, area, utilization = metrics(
        os.path.join(logs, "6_report.json"),
        ["finish__design__instance__count__stdcell", "finish__design__instance__count__macros",
         "finish__design__instance__area", "finish__design__instance__utilization"])
    (drc,) = metrics(os.path.join(logs, "5_2_route.json"), ["detailedroute__route__drc_errors"])
    unrouted, routed = routing(os.path.join(reports, "signoff_routing.rpt"))
    figures.update(cells=cells, macros=macros, area=area, utilization=utilization, drc=drc,
                   unrouted=unrouted, routed=routed, resources=resources(os.path.join(run, "time.txt")))
    return figures


def misses(figures):
    """Every way in which a layout misses sign-off."""
    found = []
    for corner in CORNERS:
        for side in SIDES:
            worst, _, failing = figures[corner, side]
            if worst < 0 or failing:
                found.append(f"{side} at {corner}")
        for key, title, _ in LIMITS:
            if figures[corner, "limits"][key]:
                found.append(f"{title} at {corner}")
    if figures["drc"] > 0:
        found.append("DRC")
    if figures["unrouted"] or not figures["routed"]:
        found.append("unrouted nets")
    input_insertion, output_insertion = figures["insertion"]
    if not input_insertion <= figures["BC", "clock"][0] <= output_insertion:
        found.append("clock arrival")
    return found


def main():
    signoff = "--signoff" in sys.argv[1:]
    runs = [word for word in sys.argv[1:] if word != "--signoff"]
    if not runs:
        print("usage: layout_report.py [--signoff] RUN_FOLDER...", file=sys.stderr)
        return 2
    status = 0
    header = (f"{'design':<16} {'corner':<6} {'setup ws':>9} {'setup tns':>11} {'fail':>6} "
              f"{'hold ws':>8} {'hold tns':>10} {'fail':>6} {'slew':>5} {'cap':>5} {'clock':>13} "
              f"{'L in':>6} {'L out':>6} {'power mW':>9} "
              f"{'cells':>9} {'macros':>6} {'area um2':>10} {'util %':>6} {'drc':>5} {'open':>5} "
              f"{'wall s':>7} {'peak GB':>7}")
    print(header)
    for run in runs:
        try:
            figures = design(run)
        except (ReportError, ValueError, OSError) as error:
            print(f"{os.path.basename(run.rstrip('/')):<16} FAILED: {error}")
            status = 1
            continue
        input_insertion, output_insertion = figures["insertion"]
        found = misses(figures)
        if signoff and found:
            status = 1
        if figures["resources"]:
            wall, peak = f"{figures['resources'][0]:7.0f}", f"{figures['resources'][1]:7.1f}"
        else:
            wall, peak = f"{'-':>7}", f"{'-':>7}"
        for corner in CORNERS:
            setup, hold, clock = figures[corner, "setup"], figures[corner, "hold"], figures[corner, "clock"]
            limits = figures[corner, "limits"]
            print(f"{figures['design']:<16} {corner:<6} {setup[0]:9.1f} {setup[1]:11.1f} {setup[2]:6d} "
                  f"{hold[0]:8.1f} {hold[1]:10.1f} {hold[2]:6d} {limits['slew']:5d} {limits['cap']:5d} "
                  f"{clock[0]:6.1f} {clock[1]:6.1f} "
                  f"{input_insertion:6.1f} {output_insertion:6.1f} "
                  f"{figures[corner, 'power'] * 1e3:9.2f} "
                  f"{figures['cells']:9d} {figures['macros']:6d} {figures['area']:10.0f} "
                  f"{figures['utilization'] * 100:6.1f} {figures['drc']:5d} {figures['unrouted']:5d} "
                  f"{wall} {peak}")
        if "clock arrival" in found:
            print(f"{figures['design']:<16} earliest clock arrival at BC {figures['BC', 'clock'][0]:.1f} ps "
                  f"outside L in {input_insertion:.1f} to L out {output_insertion:.1f} ps")
        if signoff and found:
            print(f"{figures['design']:<16} misses sign-off: {', '.join(found)}")
    legend = ("times in ps, slew and cap count the pins past the library's limits, clock is the earliest and "
              "latest arrival at a sink, L in and L out the input and output insertion of the run's SDC, "
              "open counts the unrouted signal nets, wall and peak are those of the flow call; ")
    if signoff:
        print(legend + "a negative slack, a slew or capacitance violation, a DRC fault, an unrouted net, "
              "an earliest arrival at BC outside L in to L out, a missing report or an unparsed line fails")
    else:
        print(legend + "a missing report or an unparsed line fails")
    return status


if __name__ == "__main__":
    sys.exit(main())
