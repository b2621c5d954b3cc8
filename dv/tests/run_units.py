#!/usr/bin/env python3
"""Run the unit testbenches listed in tools/units.txt and count the results."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
PASSED = re.compile(r"^\s*(PASS\b|TEST PASSED)", re.MULTILINE)
FAILED = re.compile(r"^\s*(FAIL\b|TEST FAILED)|\bError\b|\$error|Assertion failed", re.MULTILINE)


def read_list(path):
    tests = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, command = (part.strip() for part in line.split("|", 1))
        tests.append((name, command))
    return tests


def run(name, command, build, timeout, env):
    folder = build / name
    folder.mkdir(parents=True, exist_ok=True)
    log = folder / "sim.log"
    try:
        result = subprocess.run(shlex.split(command), cwd=env.get("FB_RTL_ROOT", ROOT), capture_output=True,
                                text=True, timeout=timeout, env=env)
        text = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        text = (expired.stdout or b"").decode(errors="replace") + "\ntime-out\n"
        code = -1
    except OSError as error:
        text = "could not run: %s\n" % error
        code = -1
    log.write_text(text)
    return name, passed(code, text), log


def passed(code, text):
    """A test passes when it exits with 0, prints a pass line and prints no failure."""
    return code == 0 and PASSED.search(text) is not None and FAILED.search(text) is None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=str(ROOT / "tools" / "units.txt"))
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--build", default=str(ROOT / "build" / "units"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    tests = read_list(pathlib.Path(args.list))
    if args.only:
        tests = [test for test in tests if any(re.fullmatch(pattern, test[0]) for pattern in args.only)]
    build = pathlib.Path(args.build).resolve()
    env = dict(os.environ)
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, name, command, build, args.timeout, env) for name, command in tests]
        for future in concurrent.futures.as_completed(futures):
            name, ok, log = future.result()
            print("%s %s%s" % ("PASS" if ok else "FAIL", name, "" if ok else " log " + str(log)), flush=True)
            passed += ok
            failed += not ok
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
