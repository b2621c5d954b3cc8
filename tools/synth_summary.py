#!/usr/bin/env python3
"""Read the log of make synth and write its summary; fail where a part of the log is missing."""

import argparse
import pathlib
import re
import sys

RESULTS = re.compile(r"^(cells|registers|area|worst slack|total negative slack|cpu|peak memory) ")
MACRO = re.compile(r"^ +[0-9]+ +[0-9.]+ +RM_IHPSG13_")
NOTE = re.compile(r"FLOW-04[026]")
CLOCK = re.compile(r"FLOW-040.*the clock of [0-9.]+ ns is (missed by|met with) ([0-9.]+) ns")
USAGE = re.compile(r"^=== (.+) ===$")
USAGE_CELLS = re.compile(r"^ +([0-9]+) +([0-9.]+) cells$")
MODULE = re.compile(r"^Module (\S+): period")
PATH = re.compile(r"^Path from (\S+) to (\S+): starts at .*, slack (-?[0-9.]+)$")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)(?:, from (\S+))?$")
STARTPOINT = re.compile(r"^Startpoint (\S+),")
RECOVERY = re.compile(r"^Recovery: ([0-9]+) asynchronous reset pins$")
RECOVERY_END = "Recovery end"
UNIT_MARK = "Border paths from unit to unit"
ANY_MARK = "Border paths of any kind"
FULL_MARK = "Border paths from unit to unit, in full"
END_MARK = "Border paths end"


class Missing(Exception):
    pass


def place(pin):
    """Kept unit instance of a pin, or where it lies outside the units."""
    slashes = pin.count("/")
    if slashes >= 2:
        return pin.split("/", 1)[0]
    if slashes == 1:
        return "outside the units"
    return "port"


def section(lines, start, stop):
    try:
        first = lines.index(start)
        last = lines.index(stop, first + 1)
    except ValueError as error:
        raise Missing(f"no section '{start}'") from error
    return lines[first + 1:last]


def endpoints(lines):
    found = []
    for line in lines:
        match = ENDPOINT.match(line)
        if match:
            found.append((match.group(1), float(match.group(2)), match.group(3)))
    return found


def unit_of(module, units):
    for unit in units:
        if module == unit or module.startswith(unit + "__") or module.startswith(unit + "$"):
            return unit
    return None


def common(lines, top, out):
    results = [line for line in lines if RESULTS.match(line)]
    names = {RESULTS.match(line).group(1) for line in results}
    if len(results) != 7 or len(names) != 7:
        raise Missing("the results of the run are not all in the log")
    out.extend(results)

    # macros from the last usage of the top, which is the flat one in a kept build
    tops = [index for index, line in enumerate(lines) if line == f"=== {top} ==="]
    if not tops:
        raise Missing(f"no cell usage of {top}")
    block = []
    for line in lines[tops[-1] + 1:]:
        if USAGE.match(line) or line.startswith("Module "):
            break
        block.append(line)
    macros = [line for line in block if MACRO.match(line)]
    if not macros:
        raise Missing(f"no SRAM macro in the cell usage of {top}")
    out.extend("macros " + line for line in macros)

    notes = [line for line in lines if NOTE.search(line)]
    clock = [CLOCK.search(line) for line in notes]
    clock = [match for match in clock if match]
    if len(clock) != 1:
        raise Missing("no single FLOW-040 line with the slack of the clock")
    out.extend(notes)
    slack = float(clock[0].group(2)) * (-1 if clock[0].group(1) == "missed by" else 1)
    return slack


def recovery(lines):
    """The worst recovery path into an asynchronous reset pin, from the section that synth.tcl writes."""
    starts = [index for index, line in enumerate(lines) if RECOVERY.match(line)]
    if len(starts) != 1:
        raise Missing("no single recovery section")
    pins = int(RECOVERY.match(lines[starts[0]]).group(1))
    try:
        last = lines.index(RECOVERY_END, starts[0] + 1)
    except ValueError as error:
        raise Missing("the recovery section has no end") from error
    if pins == 0:
        raise Missing("no asynchronous reset pin")
    section_lines = lines[starts[0] + 1:last]
    ends = endpoints(section_lines)
    if not ends:
        raise Missing(f"no timed recovery path into the {pins} asynchronous reset pins")
    end, slack, _ = ends[0]
    start = next((STARTPOINT.match(line).group(1) for line in section_lines if STARTPOINT.match(line)), None)
    if start is None:
        raise Missing("the worst recovery path has no start")
    return f"recovery, worst (ideal clocks, slow corner) {slack:.3f} from {start} to {end} ({pins} asynchronous reset pins)"


def usage_by_module(lines):
    cells = {}
    current = None
    for line in lines:
        match = USAGE.match(line)
        if match:
            current = match.group(1)
            continue
        match = USAGE_CELLS.match(line)
        if match and current and current not in cells:
            cells[current] = (int(match.group(1)), float(match.group(2)))
    return cells


def estimates(lines):
    modules = {}
    current = None
    for line in lines:
        match = MODULE.match(line)
        if match:
            current = match.group(1)
            modules.setdefault(current, [])
            continue
        match = PATH.match(line)
        if match and current:
            modules[current].append((float(match.group(3)), match.group(1), match.group(2)))
    return modules


def first_module(lines):
    first = next((index for index, line in enumerate(lines) if line.startswith("Module ")), None)
    if first is None:
        raise Missing("no report of the estimate")
    return first


def kept(lines, top, units, out):
    if any(NOTE.search(line) and "not known" in line for line in lines):
        raise Missing("the paths across the borders of the units were not timed")
    cells = usage_by_module(lines)
    modules = estimates(lines)
    worst_inside = None
    for unit in units:
        names = sorted(name for name in modules if unit_of(name, units) == unit)
        if not names:
            raise Missing(f"no estimate of the kept unit {unit}")
        for name in names:
            paths = modules[name]
            if not paths:
                raise Missing(f"no path in the estimate of {name}")
            slack, start, end = min(paths)
            inner = [path for path in paths if "/" in path[1] and "/" in path[2]]
            line = f"unit {name}"
            if name in cells:
                line += f" cells {cells[name][0]} area {cells[name][1]:.0f}"
            line += f" worst {slack:.3f} from {start} to {end}"
            if inner:
                line += f", register to register {min(inner)[0]:.3f}"
            out.append(line)
            if inner and (worst_inside is None or min(inner)[0] < worst_inside[0]):
                worst_inside = (min(inner)[0], name, min(inner)[1], min(inner)[2])
    others = sorted(name for name in modules if unit_of(name, units) is None and name != top)
    for name in others:
        if modules[name]:
            out.append(f"other kept module {name} worst {min(modules[name])[0]:.3f}")
    if worst_inside is None:
        raise Missing("no register to register path in any unit's estimate")
    out.append(f"inside a unit, worst (its own estimate) {worst_inside[0]:.3f} in {worst_inside[1]} "
               f"from {worst_inside[2]} to {worst_inside[3]}")

    # the whole as report_checks times it: the first path after the estimates
    checks = lines[first_module(lines):]
    first = None
    for index, line in enumerate(checks):
        match = ENDPOINT.match(line)
        if match and index + 1 < len(checks):
            start = STARTPOINT.match(checks[index + 1])
            if start:
                first = (match.group(1), float(match.group(2)), start.group(1))
                break
    if first is None:
        raise Missing("no worst path of the whole in report_checks")
    out.append(f"whole, worst path (ideal clocks) {first[1]:.3f} from {first[2]} ({place(first[2])}) "
               f"to {first[0]} ({place(first[0])})")

    unit_paths = endpoints(section(lines, UNIT_MARK, ANY_MARK))
    any_paths = endpoints(section(lines, ANY_MARK, FULL_MARK))
    section(lines, FULL_MARK, END_MARK)
    if not unit_paths or not any_paths:
        raise Missing("a border section holds no path")
    if any(start is None for _, _, start in unit_paths + any_paths):
        raise Missing("a border path without its start")
    between = [path for path in unit_paths if place(path[2]) != place(path[0])]
    if not between:
        raise Missing(f"no path between two units among the {len(unit_paths)} worst border endpoints")
    end, slack, start = between[0]
    out.append(f"between units, worst (ideal clocks) {slack:.3f} from {start} ({place(start)}) "
               f"to {end} ({place(end)})")
    end, slack, start = unit_paths[0]
    if place(start) == place(end):
        out.append(f"out of a unit and back into it, worst (ideal clocks) {slack:.3f} from {start} to {end}")
    end, slack, start = any_paths[0]
    out.append(f"across a border of any kind, worst (ideal clocks) {slack:.3f} from {start} ({place(start)}) "
               f"to {end} ({place(end)})")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log")
    parser.add_argument("--top", default="fb_top")
    parser.add_argument("--recovery-only", action="store_true", help="print the recovery line of a unit's log")
    parser.add_argument("--mode", choices=["kept", "flat"])
    parser.add_argument("--units", default="")
    parser.add_argument("--wall")
    parser.add_argument("--paths")
    args = parser.parse_args()

    lines = pathlib.Path(args.log).read_text(errors="replace").splitlines()
    if args.recovery_only:
        try:
            print(recovery(lines))
        except Missing as error:
            print(f"synth_summary: {error}", file=sys.stderr)
            return 1
        return 0
    if not (args.mode and args.wall and args.paths):
        parser.error("--mode, --wall and --paths are needed")
    units = args.units.split()
    out = [f"mode {args.mode}" + (" (kept units: " + " ".join(units) + ")" if units else "")]
    try:
        if args.mode == "kept" and not units:
            raise Missing("a kept build without units")
        slack = common(lines, args.top, out)
        wall = pathlib.Path(args.wall).read_text().strip()
        if not re.fullmatch(r"wall [0-9]+ s", wall):
            raise Missing("no wall time")
        out.append(wall)
        out.append(f"whole slack (estimate of the layout) {slack:.2f}")
        out.append(recovery(lines))
        if args.mode == "kept":
            kept(lines, args.top, units, out)
        pathlib.Path(args.paths).write_text("\n".join(lines[first_module(lines):]) + "\n")
    except (Missing, OSError) as error:
        print("\n".join(out))
        print(f"synth_summary: {error}", file=sys.stderr)
        return 1
    print("\n".join(out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
