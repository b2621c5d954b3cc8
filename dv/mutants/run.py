#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of rtl/ and run its test; every mutant must be caught."""
import argparse
import collections
import concurrent.futures
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests"))
import run_units  # noqa: E402

COMPILE_ERROR = re.compile(r"^\S+:\d+:\s*error:|^%Error", re.MULTILINE)


def read_table(path):
    """Rows of a table. An optional tenth column is a pattern that the test's log must hold for a kill."""
    rows = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        number, unit, file, line_no, kind, operator, old, new, test = fields[:9]
        rows.append(dict(id=number, unit=unit, file=file, line=int(line_no), kind=kind, operator=operator,
                         old=old, new=new, test=test, expect=fields[9] if len(fields) > 9 else ""))
    return rows


def read_notes(name):
    """Mutant id, a space, then the rest of the line, for each line that is no comment."""
    notes = {}
    for line in (ROOT / "dv" / "mutants" / name).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            number, rest = line.split(" ", 1)
            notes[number] = rest.strip()
    return notes


def mutate(row, lines):
    """Change the row's line in a list of lines; false when the line is gone."""
    index = row["line"] - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # a line that moved is still the same line when its text is unique in the file
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    current = lines[index]
    indent = current[:len(current) - len(current.lstrip())]
    lines[index] = indent + row["new"]
    return True


def prepare(row, build):
    folder = build / ("m%s" % row["id"])
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    # file lists name their files relative to the list, so the testbenches are copied beside the rtl
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    shutil.copytree(ROOT / "dv", folder / "dv", ignore=shutil.ignore_patterns("__pycache__"))
    for name in ("tools", "Makefile", "build"):
        (folder / name).symlink_to(ROOT / name)
    target = folder / row["file"]
    lines = target.read_text().split("\n")
    if not mutate(row, lines):
        return None, "line gone"
    target.write_text("\n".join(lines))
    return folder, None


def tidy(folder):
    """Remove a mutant's copy and build but its log, which keeps a full run within little disk."""
    for child in folder.iterdir():
        if child.is_symlink() or child.is_file():
            if child.name != "sim.log":
                child.unlink()
        else:
            shutil.rmtree(child)


def run(row, build, units, timeout, keep):
    try:
        outcome = attempt(row, build, units, timeout)
    except Exception as error:  # a runner fault is reported as the row's outcome, never as a kill
        outcome = "runner error: %s" % error
    folder = build / ("m%s" % row["id"])
    if not keep and folder.exists():
        try:
            tidy(folder)
        except OSError as error:
            print("mutant %s: copy not removed: %s" % (row["id"], error), flush=True)
    return row, outcome


def attempt(row, build, units, timeout):
    folder, problem = prepare(row, build)
    if problem:
        return problem
    if row["test"].startswith("top:"):
        # a top-level test, run by the test runner in the copy with its own build folder
        name = row["test"][len("top:"):]
        command = "%s dv/tests/run_tests.py --only %s --jobs 1 --build %s" % (sys.executable, name, folder / "top")
        sim_log = folder / "top" / "tests" / name / "sim.log"
    else:
        command = units.get(row["test"])
        sim_log = None
    if command is None:
        return "no such test"
    log = folder / "sim.log"
    # a killed mutant can print an error every cycle, so the output goes to a file and is read line by line
    with open(log, "w") as out:
        try:
            code = subprocess.run(shlex.split(command), cwd=folder, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "time-out"
    logs = [log]
    if sim_log is not None:
        if not sim_log.exists():
            return "no simulator log"
        logs.append(sim_log)
    found = scan(logs, row["expect"])
    shorten(log)
    if found["compile"]:
        return "does not build"
    if code == 0 and found["passed"] and not found["failed"]:
        return "survived"
    if row["expect"] and not found["expect"]:
        return "failed elsewhere"
    return "killed"


def scan(logs, expect):
    """The markers that decide a row, looked for in every line of the logs."""
    found = dict(compile=False, passed=False, failed=False, expect=False)
    pattern = re.compile(expect) if expect else None
    for path in logs:
        with open(path, errors="replace") as text:
            for line in text:
                found["compile"] = found["compile"] or COMPILE_ERROR.search(line) is not None
                found["passed"] = found["passed"] or run_units.PASSED.search(line) is not None
                found["failed"] = found["failed"] or run_units.FAILED.search(line) is not None
                if pattern is not None and not found["expect"]:
                    found["expect"] = pattern.search(line) is not None
    return found


def shorten(path, keep=2000):
    """Keep the first and last lines of a long log."""
    head = []
    tail = collections.deque(maxlen=keep)
    count = 0
    with open(path, errors="replace") as text:
        for line in text:
            if count < keep:
                head.append(line)
            else:
                tail.append(line)
            count += 1
    if count > 2 * keep:
        path.write_text("".join(head) + "... %d lines left out ...\n" % (count - 2 * keep) + "".join(tail))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", nargs="+", default=[str(ROOT / "dv" / "mutants" / name)
                                                       for name in ("mutants.tsv", "probes.tsv")])
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", nargs="*", default=[], help="mutant ids")
    parser.add_argument("--keep", action="store_true", help="keep each mutant's copy and build")
    args = parser.parse_args()

    units = dict(run_units.read_list(ROOT / "tools" / "units.txt"))
    waived = read_notes("waivers.txt")
    known = read_notes("known_survivors.txt")
    proofs = read_notes("equivalent.txt")
    rows = [row for table in args.table for row in read_table(pathlib.Path(table))]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    build = pathlib.Path(args.build).resolve()
    killed = survived = unexpected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, row, build, units, args.timeout, args.keep) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, outcome = future.result()
            print("%-14s mutant %s %s %s:%d (%s)" % (outcome, row["id"], row["unit"], row["file"], row["line"],
                                                   row["test"]), flush=True)
            if outcome == "killed":
                killed += 1
            elif outcome == "survived" and row["id"] in proofs:
                proof = subprocess.run(["bash", str(ROOT / proofs[row["id"]]), str(build / ("e%s" % row["id"]))],
                                       capture_output=True, text=True)
                lines = proof.stdout.strip().splitlines() or ["no output"]
                print("  " + lines[-1])
                if proof.returncode == 0:
                    killed += 1
                else:
                    for line in lines[:-1][-5:] + proof.stderr.strip().splitlines()[-5:]:
                        print("    " + line)
                    survived += 1
                    unexpected += 1
            elif outcome == "survived" and row["id"] in waived:
                print("  waived: %s" % waived[row["id"]])
                killed += 1
            elif outcome == "survived" and row["id"] in known:
                print("  known survivor: %s" % known[row["id"]])
                survived += 1
            else:
                survived += 1
                unexpected += 1
    if len(waived) > 2:
        print("mutants: more than two waivers")
        unexpected += 1
    print("%d passed, %d failed" % (killed, survived))
    return 0 if unexpected == 0 and killed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
