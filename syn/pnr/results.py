#!/usr/bin/env python3
"""Reads the reports of each laid-out unit, writes one results line a unit, and fails on anything unmet."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
SLACKS = [f"{check}_slack_{corner}" for corner in CORNERS for check in ("setup", "hold", "recovery", "removal")]
RESET_PINS = [f"{check}_pins_{corner}" for corner in CORNERS for check in ("recovery", "removal")]
FIGURES = ["cells", "macros", "area_um2", "core_um2", "utilization_pct", "unrouted_nets", "reset_pins"]
FIGURES += SLACKS + RESET_PINS


def read_pairs(path, names):
    values = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 2 or fields[0] not in names:
            raise ValueError(f"{path}: unparsed line '{line}'")
        try:
            values[fields[0]] = float(fields[1])
        except ValueError:
            raise ValueError(f"{path}: no value in line '{line}'") from None
    missing = [name for name in names if name not in values]
    if missing:
        raise ValueError(f"{path}: no {', '.join(missing)}")
    return values


def drc_count(reports, logs):
    report = reports / "5_route_drc.rpt"
    listed = sum(1 for line in report.read_text().splitlines() if line.startswith("violation type:"))
    counts = re.findall(r"Number of violations = (\d+)", (logs / "5_2_route.log").read_text())
    if not counts:
        raise ValueError(f"{logs / '5_2_route.log'}: no violation count")
    if int(counts[-1]) != listed:
        raise ValueError(f"{report}: {listed} violations listed, the log counts {counts[-1]}")
    return listed


def unit_line(unit_dir):
    unit = unit_dir.name
    base = Path("ihp-sg13g2") / unit / "base"
    reports = unit_dir / "flow" / "reports" / base
    logs = unit_dir / "flow" / "logs" / base
    figures = read_pairs(reports / "6_layout.rpt", FIGURES)
    runtime = read_pairs(unit_dir / "runtime.txt", ["synthesis_s", "layout_s"])
    if not (unit_dir / "final.v").is_file() or not (unit_dir / "synth.v").is_file():
        raise ValueError(f"{unit_dir}: no final.v or synth.v")
    drc = drc_count(reports, logs)

    unmet = []
    if figures["unrouted_nets"] > 0:
        unmet.append(f"{int(figures['unrouted_nets'])} unrouted nets")
    if drc > 0:
        unmet.append(f"{drc} router DRC violations")
    for name in SLACKS:
        if figures[name] < 0:
            unmet.append(f"{name} {figures[name]:.3f} ns")
    if figures["reset_pins"] < 1:
        unmet.append("rst_ni reaches no asynchronous reset pin")
    for name in RESET_PINS:
        if figures[name] != figures["reset_pins"]:
            unmet.append(f"{name} {int(figures[name])} of {int(figures['reset_pins'])} reset pins timed")

    minutes = (runtime["synthesis_s"] + runtime["layout_s"]) / 60
    line = (
        f"{unit:<14} cells {int(figures['cells']):>7} macros {int(figures['macros']):>2}"
        f" area_mm2 {figures['area_um2'] / 1e6:6.3f} util_pct {figures['utilization_pct']:4.1f}"
        + "".join(f" {name} {figures[name]:6.3f}" for name in SLACKS)
        + f" reset_pins {int(figures['reset_pins'])}"
        + f" drc {drc} minutes {minutes:5.1f}"
    )
    return line, unmet


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("units", type=Path, nargs="+")
    args = parser.parse_args()

    lines = {}
    if args.out.is_file():
        for line in args.out.read_text().splitlines():
            if line.split():
                lines[line.split()[0]] = line
    failed = False
    for unit_dir in args.units:
        try:
            line, unmet = unit_line(unit_dir)
        except (OSError, ValueError) as error:
            line, unmet = f"{unit_dir.name:<14} not measured", [str(error)]
        if unmet:
            failed = True
            line += " unmet: " + "; ".join(unmet)
        lines[unit_dir.name] = line
        print(line)
    args.out.write_text("".join(line + "\n" for line in lines.values()))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
