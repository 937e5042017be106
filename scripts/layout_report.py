#!/usr/bin/env python3
"""Print the sign-off figures of layout runs, one table row per design and corner."""
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
SIDES = ("setup", "hold")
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
        figures[corner, "power"] = power(os.path.join(reports, "6_finish.rpt"), corner)
        figures[corner, "clock"] = clock_latency(os.path.join(reports, f"signoff_{corner}_clock.rpt"))

    cells, macros, area, utilization = metrics(
        os.path.join(logs, "6_report.json"),
        ["finish__design__instance__count__stdcell", "finish__design__instance__count__macros",
         "finish__design__instance__area", "finish__design__instance__utilization"])
    (drc,) = metrics(os.path.join(logs, "5_2_route.json"), ["detailedroute__route__drc_errors"])
    figures.update(cells=cells, macros=macros, area=area, utilization=utilization, drc=drc)
    return figures


def main():
    signoff = "--signoff" in sys.argv[1:]
    runs = [word for word in sys.argv[1:] if word != "--signoff"]
    if not runs:
        print("usage: layout_report.py [--signoff] RUN_FOLDER...", file=sys.stderr)
        return 2
    status = 0
    header = (f"{'design':<10} {'corner':<6} {'setup ws':>9} {'setup tns':>11} {'fail':>6} "
              f"{'hold ws':>8} {'hold tns':>10} {'fail':>6} {'clock':>13} {'L in':>6} {'L out':>6} "
              f"{'power mW':>9} "
              f"{'cells':>9} {'macros':>6} {'area um2':>10} {'util %':>6} {'drc':>5}")
    print(header)
    for run in runs:
        try:
            figures = design(run)
        except (ReportError, ValueError, OSError) as error:
            print(f"{os.path.basename(run.rstrip('/')):<10} FAILED: {error}")
            status = 1
            continue
        input_insertion, output_insertion = figures["insertion"]
        earliest = figures["BC", "clock"][0]
        outside = not input_insertion <= earliest <= output_insertion
        for corner in CORNERS:
            setup, hold, clock = figures[corner, "setup"], figures[corner, "hold"], figures[corner, "clock"]
            if signoff and (setup[0] < 0 or hold[0] < 0 or setup[2] or hold[2] or figures["drc"] > 0 or outside):
                status = 1
            print(f"{figures['design']:<10} {corner:<6} {setup[0]:9.1f} {setup[1]:11.1f} {setup[2]:6d} "
                  f"{hold[0]:8.1f} {hold[1]:10.1f} {hold[2]:6d} {clock[0]:6.1f} {clock[1]:6.1f} "
                  f"{input_insertion:6.1f} {output_insertion:6.1f} "
                  f"{figures[corner, 'power'] * 1e3:9.2f} "
                  f"{figures['cells']:9d} {figures['macros']:6d} {figures['area']:10.0f} "
                  f"{figures['utilization'] * 100:6.1f} {figures['drc']:5d}")
        if outside:
            print(f"{figures['design']:<10} earliest clock arrival at BC {earliest:.1f} ps "
                  f"outside L in {input_insertion:.1f} to L out {output_insertion:.1f} ps")
    legend = ("times in ps, clock is the earliest and latest arrival at a sink, "
              "L in and L out the input and output insertion of the run's SDC; ")
    if signoff:
        print(legend + "a negative slack, a DRC fault, an earliest arrival at BC outside L in to L out, "
              "a missing report or an unparsed line fails")
    else:
        print(legend + "a missing report or an unparsed line fails")
    return status


if __name__ == "__main__":
    sys.exit(main())
