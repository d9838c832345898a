#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# name, unit and number pattern of each line of the hook's report
FIGURES = {
    "cells": ("", r"\d+"),
    "macros": ("", r"\d+"),
    "core area": (" um2", r"[\d.]+"),
    "utilization": (" %", r"[\d.]+"),
    "nets": ("", r"\d+"),
    "unrouted nets": ("", r"\d+"),
    "design routed": ("", r"[01]"),
    "drc violations": ("", r"\d+"),
}
for corner in CORNERS:
    for side in ("setup", "hold"):
        FIGURES[f"{side} slack {corner}"] = (" ps", r"-?[\d.]+")

DRC_LINE = re.compile(r"\s*(violation type:|srcs:|comment:|bbox =|layer:|type:)")


def read_figures(path, misses):
    figures = {}
    if not path.is_file():
        misses.append(f"{path} is missing")
        return figures
    for line in path.read_text().splitlines():
        if line.startswith("unrouted ") and not line.startswith("unrouted nets"):
            continue
        for name, (unit, number) in FIGURES.items():
            match = re.fullmatch(f"{name} ({number}){re.escape(unit)}", line)
            if match:
                if name in figures:
                    misses.append(f"{path.name} gives {name} twice")
                figures[name] = float(match.group(1))
                break
        else:
            misses.append(f"{path.name} has an unknown line: {line}")
    for name in FIGURES:
        if name not in figures:
            misses.append(f"{path.name} has no {name}")
    return figures


def count_drc(path, misses):
    if not path.is_file():
        misses.append(f"{path} is missing")
        return None
    count = 0
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            misses.append(f"{path.name} has an unknown line: {line}")
        elif line.strip().startswith("violation type:"):
            count += 1
    return count


# margins of the last timing repair in a stage log, from the command that the flow
# echoes; a margin left out is the flow's default of 0 ps
def read_margins(log, misses):
    if not log.is_file():
        misses.append(f"{log} is missing")
        return None
    margins = None
    for line in log.read_text().splitlines():
        if not line.startswith("repair_timing ") or "-recover_power" in line:
            continue
        words = line.split()
        margins = {}
        for side in ("setup", "hold"):
            option = f"-{side}_margin"
            margins[side] = float(words[words.index(option) + 1]) if option in words else 0.0
    if margins is None:
        misses.append(f"{log.name} shows no timing repair")
    return margins


def check_port_delays(netlist, sdc, misses):
    if not netlist.is_file() or not sdc.is_file():
        return
    ports = {}
    for line in netlist.read_text().splitlines():
        match = re.fullmatch(r"\s*(input|output)\s*(?:\[(\d+):(\d+)\])?\s*(\S+);", line)
        if match:
            direction, high, low, name = match.groups()
            if high is None:
                ports[name] = direction
            else:
                for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                    ports[f"{name}[{bit}]"] = direction
        elif re.match(r"\s*(wire|endmodule)\b", line):
            break
    if not ports:
        misses.append(f"{netlist.name} declares no ports")
        return
    clocks = set()
    delays = {}
    for line in sdc.read_text().splitlines():
        clock = re.match(r"create_clock .*\[get_ports \{([^}]*)\}\]", line)
        if clock:
            clocks.update(clock.group(1).split())
        delay = re.match(r"set_(input|output)_delay .*\[get_ports \{([^}]*)\}\]", line)
        if delay:
            sides = {side for side in ("min", "max") if f" -{side} " in line} or {"min", "max"}
            for port in delay.group(2).split():
                delays.setdefault((delay.group(1), port), set()).update(sides)
    missing = [
        port for port, direction in ports.items()
        if port not in clocks and delays.get((direction, port)) != {"min", "max"}
    ]
    if missing:
        misses.append(f"{len(missing)} ports lack a minimum or maximum delay, such as {missing[0]}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--flow-status", type=Path, required=True)
    parser.add_argument("--wall", type=Path, nargs=2, required=True)
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--results", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--macros", type=int, required=True)
    args = parser.parse_args()

    misses = []
    status = args.flow_status.read_text().strip() if args.flow_status.is_file() else ""
    if status != "0":
        misses.append(f"the flow ended with status '{status}'")
    for name in ("6_final.v", "6_final.sdc", "6_final.def"):
        if not (args.results / name).is_file():
            misses.append(f"{name} is missing")

    check_port_delays(args.results / "6_final.v", args.results / "6_final.sdc", misses)
    figures = read_figures(args.reports / "6_checks.txt", misses)
    drc = count_drc(args.reports / "5_route_drc.rpt", misses)
    margins = read_margins(args.logs / "5_1_grt.log", misses)

    print(f"build {args.build}")
    for name, (unit, _) in FIGURES.items():
        if name in figures:
            print(f"{name} {figures[name]:g}{unit}")
    if drc is not None:
        print(f"violations left by the router {drc}")
    try:
        start, end = (int(path.read_text()) for path in args.wall)
        print(f"wall time {(end - start) / 60:.0f} min")
    except (OSError, ValueError):
        misses.append("the wall time is missing")

    if figures.get("macros", args.macros) != args.macros:
        misses.append(f"{figures['macros']:g} macros placed, {args.macros} expected")
    if figures.get("unrouted nets", 0) > 0:
        misses.append(f"{figures['unrouted nets']:g} nets are not routed")
    if figures.get("design routed", 1) != 1:
        misses.append("the design is not fully routed")
    if drc:
        misses.append(f"{drc} violations left by the router")
    if figures.get("drc violations", 0) > 0:
        misses.append(f"{figures['drc violations']:g} violations in the rule check of the final layout")
    for corner in CORNERS:
        for side in ("setup", "hold"):
            slack = figures.get(f"{side} slack {corner}", 0.0)
            if slack < 0:
                misses.append(f"negative {side} slack at {corner}: {slack:g} ps")
            # the timer gives an unbounded slack where no path is timed
            if slack > 1e6:
                misses.append(f"no {side} path is timed at {corner}")

    # the margins of the last timing repair are reported, not required
    for side in ("setup", "hold") if margins else ():
        verdicts = []
        for corner in CORNERS:
            slack = figures.get(f"{side} slack {corner}")
            if slack is None:
                continue
            if slack >= margins[side]:
                verdicts.append(f"met at {corner}")
            else:
                verdicts.append(f"missed at {corner} by {margins[side] - slack:.1f} ps")
        print(f"{side} margin {margins[side]:g} ps, {', '.join(verdicts)} (information)")

    for miss in misses:
        print(f"miss: {miss}")
    print(f"{'FAIL' if misses else 'PASS'} pnr {args.build}")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
