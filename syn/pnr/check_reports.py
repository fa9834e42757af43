#!/usr/bin/env python3
# Layout release check

import argparse
import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

# Period of the core clock at the specified 450 MHz, in ps
CLOCK_PERIOD = 2222.0


class Miss(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise Miss(f"missing {path}")
    return path.read_text()


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise Miss(f"unparsed {path}: {error}") from error


def metric(metrics, name, path):
    if name not in metrics:
        raise Miss(f"no {name} in {path}")
    value = metrics[name]
    if not isinstance(value, (int, float)) or not math.isfinite(value):
        raise Miss(f"{name} in {path} is not a number: {value!r}")
    return value


def read_signoff(path):
    """Slack of each corner and check, clock figures and unrouted nets."""
    slack = {}
    negative = set()
    insertion = {}
    clocks = {}
    nets = None
    wiring = None
    for line in read_text(path).splitlines():
        if not line.strip() or line.startswith("generated-by:"):
            continue
        match = re.fullmatch(
            r"slack (\S+) (setup|hold) worst (\S+) total (\S+)", line)
        if match:
            corner, check, worst, total = match.groups()
            slack[(corner, check)] = (float(worst), float(total))
            # A slack that rounds to zero from below still misses
            if worst.startswith("-") or total.startswith("-"):
                negative.add((corner, check))
            continue
        match = re.fullmatch(r"insertion (\S+) min (\S+) max (\S+)", line)
        if match:
            corner, low, high = match.groups()
            insertion[corner] = (float(low), float(high))
            continue
        match = re.fullmatch(r"core_clock propagated ([01])", line)
        if match:
            clocks["propagated"] = match.group(1) == "1"
            continue
        match = re.fullmatch(r"(core_clock|port_clock) period (\S+)", line)
        if match:
            clocks[f"{match.group(1)} period"] = float(match.group(2))
            continue
        match = re.fullmatch(r"wiring faults (\d+)", line)
        if match:
            wiring = int(match.group(1))
            continue
        match = re.fullmatch(r"constraint messages (\d+)", line)
        if match:
            clocks["messages"] = int(match.group(1))
            continue
        match = re.fullmatch(r"port_clock source latency (\S+) configured (\S+)", line)
        if match:
            source, configured = match.groups()
            if source == "none":
                raise Miss(f"no source latency of port_clock in {path}")
            clocks["source"], clocks["configured"] = float(source), float(configured)
            continue
        match = re.fullmatch(r"nets (\d+) unrouted (\d+)", line)
        if match:
            nets = (int(match.group(1)), int(match.group(2)))
            continue
        raise Miss(f"unparsed line in {path}: {line}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise Miss(f"no {check} slack of corner {corner} in {path}")
            if not all(math.isfinite(value) for value in slack[(corner, check)]):
                raise Miss(f"{check} slack of corner {corner} in {path} is not a number")
        if corner not in insertion:
            raise Miss(f"no clock insertion delay of corner {corner} in {path}")
        if not all(math.isfinite(value) for value in insertion[corner]):
            raise Miss(f"clock insertion delay of corner {corner} in {path} is not a number")
    names = {"propagated": "propagation of core_clock", "core_clock period": "period of core_clock",
             "port_clock period": "period of port_clock",
             "messages": "count of constraint messages", "source": "port_clock latency"}
    for key, name in names.items():
        if key not in clocks:
            raise Miss(f"no {name} in {path}")
    if nets is None:
        raise Miss(f"no count of unrouted nets in {path}")
    if wiring is None:
        raise Miss(f"no count of wiring faults in {path}")
    return slack, negative, insertion, clocks, nets, wiring


def count_drc(path):
    """Violations listed in the detailed router's report."""
    count = 0
    for line in read_text(path).splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line.startswith(("\t", " ", "generated-by:")):
            raise Miss(f"unparsed line in {path}: {line}")
    return count


def runtime(log_dir):
    """Seconds of all steps, from the flow's timing line in each log."""
    total = 0.0
    logs = sorted(log_dir.glob("[0-9]_*.log"))
    if not logs:
        raise Miss(f"no step logs in {log_dir}")
    for log in logs:
        times = re.findall(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec",
                           log.read_text(errors="replace"), re.MULTILINE)
        if not times:
            raise Miss(f"no elapsed time in {log}")
        for hours, minutes, seconds in times:
            total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def synth_cells(path):
    match = re.search(r"^cells (\d+)$", read_text(path), re.MULTILINE)
    if not match:
        raise Miss(f"no cell count in {path}")
    return int(match.group(1))


def check_unit(unit, args):
    """Figures of one unit and the list of its misses."""
    base = Path(args.work)
    reports = base / "reports" / args.platform / unit / args.variant
    logs = base / "logs" / args.platform / unit / args.variant
    figures = {"unit": unit}
    misses = []

    def attempt(step):
        try:
            step()
        except Miss as miss:
            misses.append(str(miss))

    def read_synth():
        figures["synth_cells"] = synth_cells(Path(args.synth) / unit / "results.txt")

    def read_finish():
        path = logs / "6_report.json"
        metrics = read_metrics(path)
        figures["cells"] = int(metric(metrics, "finish__design__instance__count__stdcell", path))
        figures["macros"] = int(metric(metrics, "finish__design__instance__count__macros", path))
        figures["die_area"] = metric(metrics, "finish__design__die__area", path)
        figures["setup_ws"] = metric(metrics, "finish__timing__setup__ws", path)
        figures["hold_ws"] = metric(metrics, "finish__timing__hold__ws", path)

    def read_route():
        path = logs / "5_2_route.json"
        metrics = read_metrics(path)
        figures["drc"] = int(metric(metrics, "detailedroute__route__drc_errors", path))
        listed = count_drc(reports / "5_route_drc.rpt")
        if listed != figures["drc"]:
            raise Miss(f"the router counts {figures['drc']} violations, "
                       f"its report lists {listed}")

    def read_corners():
        slack, negative, insertion, clocks, nets, wiring = read_signoff(reports / "6_signoff.rpt")
        figures["slack"] = slack
        figures["negative"] = negative
        figures["wiring"] = wiring
        figures["insertion"] = insertion
        figures["latency"] = clocks["configured"]
        figures["clocks"] = clocks
        figures["nets"], figures["unrouted"] = nets

    def read_runtime():
        figures["runtime"] = runtime(logs)

    for step in (read_synth, read_finish, read_route, read_corners, read_runtime):
        attempt(step)

    # Judge the figures that were read
    if "slack" in figures:
        for corner in CORNERS:
            for check in CHECKS:
                worst, total = figures["slack"][(corner, check)]
                if worst < 0 or total < 0 or (corner, check) in figures["negative"]:
                    misses.append(f"{check} at {corner}: worst slack {worst:.2f} ps, "
                                  f"total negative slack {total:.2f} ps")
        if "setup_ws" in figures:
            for check in CHECKS:
                worst = min(figures["slack"][(corner, check)][0] for corner in CORNERS)
                overall = figures[f"{check}_ws"]
                if overall < 0:
                    misses.append(f"{check} worst slack of the flow's metric {overall:.2f} ps")
                if abs(worst - overall) > args.tolerance:
                    misses.append(f"{check} worst slack of the corners ({worst:.2f} ps) "
                                  f"differs from the flow's metric ({overall:.2f} ps)")
    if "clocks" in figures:
        clocks = figures["clocks"]
        least = min(figures["insertion"][corner][0] for corner in CORNERS)
        if not clocks["propagated"]:
            misses.append("core_clock is not propagated at the end")
        for clock in ("core_clock", "port_clock"):
            period = clocks[f"{clock} period"]
            if abs(period - CLOCK_PERIOD) > 0.005:
                misses.append(f"{clock} period {period:.2f} ps, not {CLOCK_PERIOD:.0f} ps")
        if clocks["messages"] > 0:
            misses.append(f"{clocks['messages']} lines of the constraint check on ports without "
                          f"delays and unconstrained endpoints, see the final report's log")
        if abs(clocks["source"] - clocks["configured"]) > 0.005:
            misses.append(f"port_clock source latency {clocks['source']:.2f} ps at the end, "
                          f"configured {clocks['configured']:.2f} ps")
        if clocks["configured"] > least:
            misses.append(f"configured clock latency {clocks['configured']:.2f} ps exceeds the "
                          f"least insertion delay of the layout, {least:.2f} ps")
    if figures.get("drc", 0) > 0:
        misses.append(f"{figures['drc']} detailed-routing DRC violations")
    if figures.get("wiring", 0) > 0:
        misses.append(f"{figures['wiring']} wiring faults (opens, dead ends or loops)")
    if figures.get("unrouted", 0) > 0:
        misses.append(f"{figures['unrouted']} of {figures['nets']} nets unrouted")
    if figures.get("nets") == 0:
        misses.append("no signal nets counted")
    return figures, misses


def cell(figures, key, form):
    return form.format(figures[key]) if key in figures else "-"


def slack_cell(figures, corner, check, part):
    if "slack" not in figures:
        return "-"
    return f"{figures['slack'][(corner, check)][part]:.1f}"


def insertion_cell(figures, corner):
    if "insertion" not in figures:
        return "-"
    low, high = figures["insertion"][corner]
    return f"{low:.1f}/{high:.1f}"


def main():
    parser = argparse.ArgumentParser(description="Layout release check")
    parser.add_argument("--work", required=True, help="the flow's WORK_HOME")
    parser.add_argument("--synth", required=True, help="folder of the synthesis results")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--tolerance", type=float, default=0.5,
                        help="ps between the corner figures and the flow's metric")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    columns = ("unit", "synth cells", "cells", "macros", "die um2",
               "setup WC worst", "setup WC tns", "setup BC worst",
               "hold BC worst", "hold BC tns", "hold WC worst",
               "drc", "unrouted", "insertion WC", "insertion BC", "latency",
               "runtime s")
    rows = []
    failed = []
    for unit in args.units:
        print(f"pnr: checking {unit}", flush=True)
        figures, misses = check_unit(unit, args)
        rows.append((
            unit,
            cell(figures, "synth_cells", "{:d}"),
            cell(figures, "cells", "{:d}"),
            cell(figures, "macros", "{:d}"),
            cell(figures, "die_area", "{:.0f}"),
            slack_cell(figures, "WC", "setup", 0),
            slack_cell(figures, "WC", "setup", 1),
            slack_cell(figures, "BC", "setup", 0),
            slack_cell(figures, "BC", "hold", 0),
            slack_cell(figures, "BC", "hold", 1),
            slack_cell(figures, "WC", "hold", 0),
            cell(figures, "drc", "{:d}"),
            cell(figures, "unrouted", "{:d}"),
            insertion_cell(figures, "WC"),
            insertion_cell(figures, "BC"),
            cell(figures, "latency", "{:.0f}"),
            cell(figures, "runtime", "{:.0f}"),
        ))
        for miss in misses:
            print(f"pnr: {unit} misses: {miss}")
        if misses:
            failed.append(unit)
        else:
            print(f"pnr: {unit} meets every criterion")

    # Print the table, slacks in ps
    widths = [max(len(column), *(len(row[i]) for row in rows))
              for i, column in enumerate(columns)]
    print("  ".join(column.rjust(width) for column, width in zip(columns, widths)))
    for row in rows:
        print("  ".join(value.rjust(width) for value, width in zip(row, widths)))

    if failed:
        print(f"pnr: failed: {' '.join(failed)}")
        return 1
    print(f"pnr: all {len(rows)} units pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
