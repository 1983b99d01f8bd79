#!/usr/bin/env python3
# ============================================================================
# test_summary.py : sort test results against the expected-failure lists
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

LIST_LINE = re.compile(r'^(\S+)\s+"((?:[^"\\]|\\.)+)"\s+(\S.*)$')
EXIT_STATUS = re.compile(r"\(exit (\d+)")
CLOSING_LINE = re.compile(r"^FAIL (top \S+|tb_\S+(?: \S+)?): (\d+) errors$")
OVERFLOW = "further errors are counted but not printed"
TIMEOUT_STATUS = 124


def read_lists(paths):
    """Map each listed test to its expected messages."""
    expected = {}
    problems = []
    for path in paths:
        for number, line in enumerate(Path(path).read_text().splitlines(), 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            match = LIST_LINE.match(line)
            if not match:
                problems.append(f"{path}:{number} is not <test> \"<message>\" <reason>")
                continue
            message = re.sub(r"\\(.)", r"\1", match.group(2))
            expected.setdefault(match.group(1), []).append(message)
    return expected, problems


def failing_lines(log):
    return [
        line
        for line in log.splitlines()
        if line.startswith(("ERROR", "FAIL")) or "%Error" in line or "%Fatal" in line
    ]


def judge_listed(test, result, log_path, messages):
    """Return the reasons a listed test is not a known failure, or none."""
    status = EXIT_STATUS.search(result)
    if status and int(status.group(1)) == TIMEOUT_STATUS:
        return ["its run hit the time-out"]
    if not log_path.is_file():
        return [f"it left no log ({log_path})"]

    lines = failing_lines(log_path.read_text(errors="replace"))
    problems = []
    closing = [line for line in lines if CLOSING_LINE.match(line)]
    others = [line for line in lines if not CLOSING_LINE.match(line)]

    if any("watchdog" in line for line in lines):
        problems.append("it hit its watchdog")
    if any(OVERFLOW in line for line in lines):
        problems.append("it printed only part of its errors")
    if len(closing) > 1:
        problems.append("it has more than one closing line")

    # The closing count must match the errors printed, so none went unseen.
    for line in closing:
        count = int(CLOSING_LINE.match(line).group(2))
        prefix = "ERROR" if line.startswith("FAIL top ") else "FAIL tb_"
        printed = sum(
            1
            for other in others
            if other.startswith(prefix) and OVERFLOW not in other and "watchdog" not in other
        )
        if count != printed:
            problems.append(f"its closing line counts {count} errors, {printed} printed")

    for line in others:
        if OVERFLOW in line or "watchdog" in line:
            continue
        if not any(message in line for message in messages):
            problems.append(f"unlisted failing line: {line}")
    for message in messages:
        if not any(message in line for line in others):
            problems.append(f'listed message not seen: "{message}"')
    if not lines:
        problems.append("its log has no failing line")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", required=True, help="folder of <test>.result and <test>.log")
    parser.add_argument("--list", action="append", default=[], help="expected-failure list")
    parser.add_argument("--verbose", action="store_true", help="one line for every test")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    expected, problems = read_lists(path for path in args.list if Path(path).is_file())
    for problem in problems:
        print(f"ERROR {problem}")

    results = Path(args.results)
    passed = failed = known = fixed = 0
    for test in args.tests:
        result_path = results / f"{test}.result"
        result = result_path.read_text() if result_path.is_file() else ""
        listed = test in expected
        if result.startswith("PASS"):
            passed += 1
            if listed:
                print(f"XPASS {test} is listed as a known failure")
                fixed += 1
            elif args.verbose:
                print(f"PASS  {test}")
        elif not result:
            print(f"ERROR {test} has no result")
            failed += 1
        elif listed:
            reasons = judge_listed(test, result, results / f"{test}.log", expected[test])
            if reasons:
                for reason in reasons:
                    print(f"FAIL  {test} is listed, but {reason}")
                failed += 1
            else:
                print(f"XFAIL {test} (known failure)")
                known += 1
        else:
            if args.verbose:
                print(f"FAIL  {test} (see {results / test}.log)")
            failed += 1

    print(f"{passed} passed, {failed} failed, {known} known failures, {fixed} listed but passing")
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
