#!/usr/bin/env python3
"""Layout figures of one unit from the OpenROAD flow's reports."""

import math
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def parse_figures(text, path):
    """Read the key lines of the unit's figure report."""
    figures = {}
    for line in text.splitlines():
        fields = line.split()
        if not fields or not re.fullmatch(r"[a-z_]+", fields[0]):
            break
        figures[" ".join(fields[:2]) if fields[1] in ("WC", "BC") else fields[0]] = fields
    needed = ["design", "setup_wns WC", "setup_tns WC", "setup_wns_budget WC",
              "setup_wns_through WC", "setup_wns BC", "hold_wns WC", "hold_wns BC",
              "hold_tns BC", "antenna_violations", "die", "core", "macros", "cells", "design_area",
              "utilization"]
    for key in needed:
        if key not in figures:
            raise ReportError(f"{path}: no '{key}' line")
    return figures


def number(fields, index, path):
    try:
        return float(fields[index])
    except (IndexError, ValueError):
        raise ReportError(f"{path}: cannot parse '{' '.join(fields)}'") from None


def slack(fields, path):
    """A worst slack in ps. A corner with no timed path has no figure and fails."""
    value = number(fields, 2, path)
    if not math.isfinite(value) or abs(value) >= 1e9:
        raise ReportError(f"{path}: no timed path for '{' '.join(fields[:2])}' ({fields[2]})")
    return value


def parse_power(text, path):
    """Total power in W from the report_power table."""
    match = re.search(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)\s+100\.0%", text, re.M)
    if not match:
        raise ReportError(f"{path}: no Total line in the power report")
    try:
        return float(match.group(4))
    except ValueError:
        raise ReportError(f"{path}: cannot parse the power total") from None


def count_drc(text):
    """Count the violations in the detailed router's report."""
    return len(re.findall(r"^\s*violation type:", text, re.M))


def parse_elapsed(log_dir):
    """Sum the elapsed time of the flow's steps, in seconds."""
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    if not logs:
        raise ReportError(f"no step logs in {log_dir}")
    total = 0
    for log in logs:
        times = re.findall(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)", log.read_text(), re.M)
        if not times:
            raise ReportError(f"{log}: no elapsed time")
        for hours, minutes, seconds in times:
            total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def main():
    args = sys.argv[1:]
    retimed = "--retimed" in args
    if retimed:
        args.remove("--retimed")
    if len(args) != 2:
        print("usage: layout_report.py PNR_DIR UNIT [--retimed]", file=sys.stderr)
        return 1
    work, unit = Path(args[0]), args[1]
    reports = work / "reports" / PLATFORM / unit / VARIANT
    results = work / "results" / PLATFORM / unit / VARIANT
    logs = work / "logs" / PLATFORM / unit / VARIANT

    try:
        print(f"layout: reading the reports of {unit}")
        figures_path = reports / ("6_retime.rpt" if retimed else "6_layout.rpt")
        figures_text = read(figures_path)
        figures = parse_figures(figures_text, figures_path)
        if figures["design"][1:] != [unit]:
            raise ReportError(f"{figures_path}: written for {' '.join(figures['design'][1:])}")

        def value(key, index=2):
            return number(figures[key], index, figures_path)

        setup_wns = {corner: slack(figures[f"setup_wns {corner}"], figures_path) for corner in CORNERS}
        hold_wns = {corner: slack(figures[f"hold_wns {corner}"], figures_path) for corner in CORNERS}
        setup_tns = value("setup_tns WC")
        budget_wns = value("setup_wns_budget WC")
        through = figures["setup_wns_through WC"]
        through_wns = None if through[2:] == ["none"] else value("setup_wns_through WC")
        hold_tns = value("hold_tns BC")
        antennas = int(value("antenna_violations", 1))
        die = [value("die", i) for i in (1, 2, 3)]
        core = [value("core", i) for i in (1, 2, 3)]
        macros = int(value("macros", 1))
        cells = int(value("cells", 1))
        area = value("design_area", 1)
        utilization = value("utilization", 1)
        power = parse_power(figures_text, figures_path)
        drc = count_drc(read(reports / "5_route_drc.rpt"))
        if not (results / "6_final.gds").is_file():
            raise ReportError(f"missing layout {results / '6_final.gds'}")
        elapsed = parse_elapsed(logs)
    except ReportError as error:
        print(f"layout: {error}", file=sys.stderr)
        return 1

    print(f"unit               {unit}")
    print(f"cells              {cells} and {macros} macros")
    print(f"setup WNS at WC    {setup_wns['WC']:.1f} ps")
    print(f"setup TNS at WC    {setup_tns:.1f} ps")
    print(f"  register paths   {budget_wns:.1f} ps")
    if through_wns is None:
        print("  port to port     none")
    else:
        print(f"  port to port     {through_wns:.1f} ps")
    print(f"setup WNS at BC    {setup_wns['BC']:.1f} ps")
    print(f"hold WNS at WC     {hold_wns['WC']:.1f} ps")
    print(f"hold WNS at BC     {hold_wns['BC']:.1f} ps (TNS {hold_tns:.1f} ps)")
    print(f"DRC violations     {drc}")
    print(f"antenna violations {antennas}")
    print(f"die                {die[0]:.2f} x {die[1]:.2f} um, {die[2]:.0f} um^2")
    print(f"core               {core[0]:.2f} x {core[1]:.2f} um, {core[2]:.0f} um^2")
    print(f"utilization        {utilization:.1f} % ({area:.0f} um^2 of cells and macros)")
    print(f"power at WC        {power * 1e3:.3f} mW")
    print(f"flow run time      {elapsed / 60:.1f} min")

    missed = []
    for check, wns in (("setup", setup_wns), ("hold", hold_wns)):
        missed += [f"{check} at {corner}" for corner in CORNERS if wns[corner] < 0]
    if drc:
        missed.append("DRC")
    if antennas:
        missed.append("antenna")
    if missed:
        print(f"layout: {unit} misses {', '.join(missed)}")
        return 2
    print(f"layout: {unit} meets timing at both corners with no DRC or antenna violation")
    return 0


if __name__ == "__main__":
    sys.exit(main())
