#!/usr/bin/env python3
"""Measure line and branch coverage of the RTL over the top-level and chosen unit tests.

The second simulator builds the top-level testbench with line and user coverage counters (tools/coverage.mk),
runs the chosen tests, each writing its own data file, and merges the files. Lines and branches are counted
per RTL file and in total, after the exclusions in dv/coverage/exclusions.txt. The cover properties of the
testbench and the bound checkers and the bins of the testbench's covergroups are counted as well. The closing
line is "coverage: lines N.N% branches N.N% cover points N/N (N waived) covergroup bins N/N (N waived)". The
exit status is 0 only when lines and branches both reach the minimum, every cover point and covergroup bin is
reached or waived, and every run passed or is a known failure. A flow that cannot run exits 1.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests"))
import run_tests  # noqa: E402
import run_units  # noqa: E402

COVERAGE_MAKEFILE = "tools/coverage.mk"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
RTL_LIST = ROOT / "rtl" / "fb_rtl.f"
BUILDS = ((8, 16), (2, 16))
UNITS = ("errmap", "genc", "csr", "rdma", "ctx_s1", "ram")
ARM_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def chosen_tests(builds, only):
    """The quick tests whose build is one of the coverage builds."""
    tests = [entry for entry in run_tests.test_list()
             if entry["group"] == "quick" and (entry["lanes"], entry["max_bits"]) in builds and
             (entry["color"] is None or run_tests.HAS_COLOR)]
    if only:
        tests = [entry for entry in tests if any(re.fullmatch(pattern, entry["name"]) for pattern in only)]
    return tests


def data_name(entry):
    return f"{entry['name']}.dat"


def with_data_file(data):
    """The runner's command step, with each simulation writing its data file under its test's name."""
    plain = run_tests.run

    def run(command, log=None, cwd=ROOT, timeout=None):
        if log is not None and "sim-run" in command:
            command = [word if word != "sim-run" else "coverage-run" for word in command]
            command.append(f"COVERAGE_FILE={data / (log.parent.name + '.dat')}")
        return plain(command, log=log, cwd=cwd, timeout=timeout)
    return run


def make(target, build, *variables, timeout=None):
    command = ["make", "--no-print-directory", "-f", COVERAGE_MAKEFILE, target, f"COVERAGE_BUILD={build}",
               f"SIM_BUILD={build / 'runs'}"] + list(variables)
    return run_tests.run(command, timeout=timeout)


def run_all(args, build, tests, units):
    """Build, prepare and run every test; returns the data files of the tests that passed."""
    runs = build / "runs"
    names = [data_name(entry) for entry in tests]
    if len(set(names)) != len(names):
        raise RuntimeError("two tests would write the same coverage data file")
    data = runs / "coverage"
    data.mkdir(parents=True, exist_ok=True)
    for stale in list(data.glob("*.dat")) + list(data.glob("failed/*.dat")):
        stale.unlink()

    model_build = runs / "model"
    frames = runs / "frames"
    setup = run_tests.build_model(model_build)
    setup += run_tests.make_frames(tests, frames)
    # a design with the COLOR parameter is built as each test's build names it, as the test runner does
    configurations = sorted({(entry["lanes"], entry["max_bits"], run_tests.build_color(entry)) for entry in tests},
                            key=str)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, min(args.jobs, len(configurations)))) as pool:
        setup += pool.map(lambda build_of: make("coverage-build", build, f"LANES={build_of[0]}",
                                                f"MAX_BITS={build_of[1]}",
                                                *([f"COLOR={build_of[2]}"] if build_of[2] is not None else [])),
                          configurations)
    for result in setup:
        if result.returncode != 0:
            print(result.stdout[-3000:])
            raise RuntimeError("setup failed, no test could run")

    # the test runner's own steps, with the coverage make include in place of the plain one
    run_tests.SIM_MAKEFILE = COVERAGE_MAKEFILE
    run_tests.run = with_data_file(data)
    runner_args = argparse.Namespace(build=str(runs), sim=None, design_files=None, timeout=args.timeout)
    (runs / "measurements.txt").write_text("")
    passed = []
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_tests.run_one, entry, runner_args, frames, model_build / "fbref"): entry
                   for entry in tests}
        futures.update({pool.submit(run_unit, build, name, command, args.timeout): dict(name=f"unit_{name}")
                        for name, command in units})
        for future in concurrent.futures.as_completed(futures):
            entry = futures[future]
            _, verdict, detail = future.result()
            name = entry["name"]
            print(f"{verdict} {name} {detail}".rstrip(), flush=True)
            path = data / data_name(entry)
            if verdict == "PASS" and path.exists():
                passed.append(path)
                continue
            if verdict == "PASS":
                failed.append((name, "wrote no coverage data"))
            else:
                failed.append((name, f"{verdict.lower()} {detail}".strip()))
            # a test that did not pass counts for nothing, so its data is kept apart from the merge
            if path.exists():
                (data / "failed").mkdir(exist_ok=True)
                path.replace(data / "failed" / path.name)
    return passed, failed


def unit_variables(command):
    """The simulator-neutral parts of a unit testbench command: sources, defines, parameters, top, seed."""
    words = shlex.split(command)[2:]
    sources = []
    plusargs = []
    top = None
    seed = "1"
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F", "--timescale", "-G", "--top", "--seed"):
            value = words[index + 1]
            index += 2
            if word == "--top":
                top = value
            elif word == "--seed":
                seed = value
            elif word == "-G":
                sources.append(f"-G{value}")
            elif word != "--timescale":
                sources += [word, value]
            continue
        if word.startswith("+define+") or word.startswith("+incdir+") or word.startswith("-G"):
            sources.append(word)
        elif word.startswith("+"):
            plusargs.append(word)
        else:
            sources.append(word)
        index += 1
    if top is None:
        raise RuntimeError(f"no top module in '{command}'")
    return ["UNIT_SOURCES=" + " ".join(sources), f"UNIT_TOP={top}", f"UNIT_SEED={seed}",
            "UNIT_PLUSARGS=" + " ".join(plusargs)]


# a bench's own verdict, which a build error or a missing simulator never prints
VERDICT = re.compile(r"^\s*(PASS\b|FAIL\b|TEST PASSED|TEST FAILED)", re.MULTILINE)


def run_unit(build, name, command, timeout):
    result = make("coverage-unit", build, f"UNIT={name}", *unit_variables(command), timeout=timeout)
    text = result.stdout
    (build / "units").mkdir(parents=True, exist_ok=True)
    (build / "units" / f"{name}.log").write_text(text)
    data = build / "runs" / "coverage" / f"unit_{name}.dat"
    passed = result.returncode == 0 and run_units.PASSED.search(text) and not run_units.FAILED.search(text)
    if passed and data.exists():
        return name, "PASS", ""
    if data.exists():
        (data.parent / "failed").mkdir(exist_ok=True)
        data.replace(data.parent / "failed" / data.name)
    if not VERDICT.search(text):
        return name, "NORUN", f"no result line, log {build / 'units' / (name + '.log')}"
    return name, "FAIL", f"log {build / 'units' / (name + '.log')}"


def read_points(path):
    """Coverage points of a data file as (fields, count)."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as stream:
        for line in stream:
            match = pattern.match(line.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def span_lines(text, first):
    lines = set()
    for part in (text or str(first)).split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def relative(name):
    path = pathlib.Path(name)
    if not path.is_absolute():
        path = ROOT / path
    try:
        return str(path.resolve().relative_to(ROOT))
    except ValueError:
        return str(path)


def read_exclusions(path):
    """Entries of 'file | lines, /pattern/ or function NAME | reason'; an entry without a reason is an error."""
    entries = []
    if not path.exists():
        return entries
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 3 or not all(fields):
            raise RuntimeError(f"exclusion on line {number} needs a file, lines or a pattern, and a reason")
        name, where, reason = fields
        if where.startswith("function "):
            rule = ("function", where.split(None, 1)[1])
        elif where.startswith("/") and where.endswith("/") and len(where) > 2:
            rule = ("pattern", re.compile(where[1:-1]))
        elif re.fullmatch(r"\d+(-\d+)?", where):
            low, _, high = where.partition("-")
            rule = ("lines", range(int(low), int(high or low) + 1))
        else:
            raise RuntimeError(f"exclusion on line {number}: '{where}' is not a line range, /pattern/ or function")
        entries.append(dict(file=name, rule=rule, reason=reason, number=number, used=0))
    return entries


def excluded(entries, name, line, sources):
    for entry in entries:
        if entry["file"] != name:
            continue
        kind, rule = entry["rule"]
        if kind == "lines" and line in rule:
            return entry
        if kind == "pattern":
            text = sources.get(name, [])
            if 0 < line <= len(text) and rule.search(text[line - 1]):
                return entry
        if kind == "function" and line in function_lines(sources.get(name, []), rule):
            return entry
    return None


def function_lines(text, function):
    """Lines of a function, from its header to its endfunction."""
    header = re.compile(r"^\s*function\b.*\b" + re.escape(function) + r"\s*[;(]")
    for first, line in enumerate(text, 1):
        if header.search(line):
            for last in range(first, len(text) + 1):
                if re.match(r"^\s*endfunction\b", text[last - 1]):
                    return range(first, last + 1)
    return range(0)


def measure(merged, exclusions):
    """Per RTL file line and branch counts, the user cover points and the covergroup bins of the whole testbench."""
    rtl_files = [relative(line.strip()) for line in RTL_LIST.read_text().splitlines()
                 if line.strip().endswith(".v")]
    sources = {name: (ROOT / name).read_text().splitlines() for name in rtl_files if (ROOT / name).exists()}
    lines = {}
    arms = {}
    covers = {}
    bins = {}
    for fields, count in read_points(merged):
        name = relative(fields.get("f", ""))
        kind = fields.get("page", "").split("/")[0]
        line = int(fields.get("l", "0"))
        if kind == "v_covergroup":
            # a bin is named group.coverpoint.bin, summed over instances and builds
            key = (name, line, fields.get("h", fields.get("bin", "")))
            bins[key] = bins.get(key, 0) + count
            continue
        if kind == "v_user":
            key = (name, line, fields.get("n", ""))
            covers[key] = covers.get(key, 0) + count
            continue
        if name not in sources or kind not in ("v_line", "v_branch"):
            continue
        for number in span_lines(fields.get("S"), line):
            lines[(name, number)] = lines.get((name, number), 0) + count
        if fields.get("o") in ARM_KINDS:
            key = (name, line, fields.get("n", ""), fields.get("o"))
            arms[key] = arms.get(key, 0) + count

    table = {name: dict(lines=0, lines_hit=0, arms=0, arms_hit=0, excluded=0, missed=[]) for name in rtl_files}
    for (name, number), count in lines.items():
        entry = excluded(exclusions, name, number, sources)
        if entry:
            entry["used"] += 1
            table[name]["excluded"] += 1
            continue
        table[name]["lines"] += 1
        table[name]["lines_hit"] += count > 0
        if count == 0:
            table[name]["missed"].append(number)
    for (name, number, _column, _arm), count in arms.items():
        entry = excluded(exclusions, name, number, sources)
        if entry:
            entry["used"] += 1
            table[name]["excluded"] += 1
            continue
        table[name]["arms"] += 1
        table[name]["arms_hit"] += count > 0
    return table, covers, bins


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    numbers = sorted(set(numbers))
    parts = []
    for number in numbers:
        if parts and number == parts[-1][1] + 1:
            parts[-1][1] = number
        else:
            parts.append([number, number])
    return ",".join(f"{low}-{high}" if high > low else str(low) for low, high in parts)


def report(table, covers, bins, exclusions, minimum, build):
    problems = []
    print(f"{'file':28} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'excl':>5}")
    total = dict(lines=0, lines_hit=0, arms=0, arms_hit=0, excluded=0)
    order = sorted(table, key=lambda name: percent(table[name]["lines_hit"] + table[name]["arms_hit"],
                                                  table[name]["lines"] + table[name]["arms"]))
    missed_lines = []
    for name in order:
        row = table[name]
        for key in total:
            total[key] += row[key]
        if row["lines"] + row["arms"] + row["excluded"] == 0:
            # instances and plain assignments carry no counters, anything else must have been built
            if re.search(r"\balways", (ROOT / name).read_text()):
                print(f"{name:28} {'not built in any coverage build':>47}")
                problems.append(f"{name} has no coverage points")
            else:
                print(f"{name:28} {'structural, nothing to count':>47}")
            continue
        print(f"{name:28} {row['lines_hit']:>6}/{row['lines']:<6} {percent(row['lines_hit'], row['lines']):>6.1f} "
              f"{row['arms_hit']:>6}/{row['arms']:<6} {percent(row['arms_hit'], row['arms']):>6.1f} "
              f"{row['excluded']:>5}")
        if row["missed"]:
            missed_lines.append(f"{name}: {ranges(row['missed'])}")
    line_percent = percent(total["lines_hit"], total["lines"])
    arm_percent = percent(total["arms_hit"], total["arms"])
    print(f"{'total':28} {total['lines_hit']:>6}/{total['lines']:<6} {line_percent:>6.1f} "
          f"{total['arms_hit']:>6}/{total['arms']:<6} {arm_percent:>6.1f} {total['excluded']:>5}")
    (build / "missed_lines.txt").write_text("\n".join(missed_lines) + "\n")

    reached = sum(1 for count in covers.values() if count > 0)
    waived = 0
    texts = {}
    for (name, line, _column), count in sorted(covers.items()):
        if count > 0:
            continue
        if name not in texts and (ROOT / name).exists():
            texts[name] = (ROOT / name).read_text().splitlines()
        entry = excluded(exclusions, name, line, texts)
        if entry:
            entry["used"] += 1
            waived += 1
            print(f"cover point {name}:{line} never reached, waived: {entry['reason']}")
        else:
            problems.append(f"cover point {name}:{line} never reached")
    bins_reached = sum(1 for count in bins.values() if count > 0)
    bins_waived = 0
    for (name, line, bin_name), count in sorted(bins.items()):
        if count > 0:
            continue
        if name not in texts and (ROOT / name).exists():
            texts[name] = (ROOT / name).read_text().splitlines()
        entry = excluded(exclusions, name, line, texts)
        if entry:
            entry["used"] += 1
            bins_waived += 1
            print(f"covergroup bin {bin_name} ({name}:{line}) never reached, waived: {entry['reason']}")
        else:
            problems.append(f"covergroup bin {bin_name} ({name}:{line}) never reached")
    if not bins:
        problems.append("no covergroup bin in the coverage data")
    for entry in exclusions:
        if entry["used"] == 0:
            problems.append(f"exclusion on line {entry['number']} of the exclusion list matches nothing")
    if line_percent < minimum:
        problems.append(f"line coverage {line_percent:.1f}% is below {minimum:.0f}%")
    if arm_percent < minimum:
        problems.append(f"branch coverage {arm_percent:.1f}% is below {minimum:.0f}%")
    for problem in problems:
        print(f"problem: {problem}")
    print(f"missed lines per file: {build / 'missed_lines.txt'}, annotated sources: {build / 'annotated'}")
    print(f"coverage: lines {line_percent:.1f}% branches {arm_percent:.1f}% cover points {reached}/{len(covers)} "
          f"({waived} waived) covergroup bins {bins_reached}/{len(bins)} ({bins_waived} waived)")
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--only", nargs="*", help="test names (regular expressions)")
    parser.add_argument("--lanes", type=int, nargs="*", default=[lanes for lanes, _ in BUILDS],
                        help="LANES of the coverage builds")
    parser.add_argument("--units", nargs="*", default=list(UNITS), help="unit tests of the unit list to add")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200, help="seconds a simulation may take")
    parser.add_argument("--minimum", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--report-only", action="store_true", help="merge and count the data already there")
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()
    os.chdir(ROOT)

    try:
        exclusions = read_exclusions(EXCLUSIONS)
        if args.report_only:
            failed = []
        else:
            builds = tuple((lanes, 16) for lanes in args.lanes)
            tests = chosen_tests(builds, args.only)
            listed = dict(run_units.read_list(ROOT / "tools" / "units.txt"))
            missing = [name for name in args.units if name not in listed]
            if missing:
                raise RuntimeError(f"unit tests {', '.join(missing)} are not in the unit list")
            units = [(name, listed[name]) for name in args.units]
            if not tests and not units:
                raise RuntimeError("no test selected")
            _, failed = run_all(args, build, tests, units)
        merge = make("coverage-merge", build)
        if merge.returncode != 0:
            print(merge.stdout[-3000:])
            raise RuntimeError("the coverage data could not be merged")
        table, covers, bins = measure(build / "merged.dat", exclusions)
    except (RuntimeError, OSError, subprocess.SubprocessError) as error:
        print(f"problem: {error}")
        print("coverage: not measured")
        return 1

    status = report(table, covers, bins, exclusions, args.minimum, build)
    known = run_tests.known_failures()
    unexpected = 0
    for name, detail in sorted(failed):
        # a listed test counts as known only when it ran and failed
        if name in known and detail.startswith("fail"):
            print(f"not counted, known failure {name}: {known[name]} ({detail})")
        else:
            print(f"not counted, unexpected: {name} {detail}")
            unexpected += 1
    return 1 if unexpected else status


if __name__ == "__main__":
    sys.exit(main())
