#!/usr/bin/env python3
"""Add up the closing lines of several test logs into one closing line."""
import re
import sys

CLOSING = re.compile(r"^(\d+) passed, (\d+) failed$")
SELFTEST = re.compile(r"^\s*(PASS|FAIL)\b")


def main():
    passed = failed = 0
    for path in sys.argv[1:]:
        try:
            lines = open(path).read().splitlines()
        except OSError as error:
            print("summary: cannot read %s: %s" % (path, error))
            return 1
        closing = [CLOSING.match(line.strip()) for line in lines]
        closing = [match for match in closing if match]
        if closing:
            passed += int(closing[-1].group(1))
            failed += int(closing[-1].group(2))
            continue
        marks = [SELFTEST.match(line).group(1) for line in lines if SELFTEST.match(line)]
        if not marks:
            print("summary: %s has no result" % path)
            return 1
        passed += marks.count("PASS")
        failed += marks.count("FAIL")
    print("%d passed, %d failed" % (passed, failed))
    return 0


if __name__ == "__main__":
    sys.exit(main())
