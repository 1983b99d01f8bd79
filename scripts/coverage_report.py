#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : line, branch and cover point coverage per unit
# ============================================================================

import argparse
import os
import re
import sys

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '((?:\x01[^\x01\x02]+\x02[^\x01\x02]*)+)' (\d+)$")
FIELD = re.compile(r"\x01([^\x01\x02]+)\x02([^\x01\x02]*)")
RANGE = re.compile(r"^(\d+)(?:-(\d+))?$")
EXCLUSION = re.compile(r'^(\S+)\s+("(?:[^"\\]|\\.)*"|\S+)\s*(.*)$')
COVER = re.compile(r"\bcover\s+property\b")
LABEL = re.compile(r"\b(\w+)\s*:\s*$")
PLAN_COVER = re.compile(r"``(c_\w+)``")

# Arms of a conditional operator are branches only; their line is counted by
# the statement that holds it.
EXPRESSION_ARMS = ("cond_then", "cond_else")
POINT_TYPES = ("line", "branch", "user")


class Point:
    def __init__(self, path, line, kind, comment, lines):
        self.path = path
        self.line = line
        self.kind = kind
        self.comment = comment
        self.lines = lines
        self.count = 0
        self.excluded = None

    @property
    def is_branch(self):
        return self.kind == "branch" or (self.kind == "line" and self.comment == "case")

    @property
    def spans_lines(self):
        return self.kind in ("line", "branch") and self.comment not in EXPRESSION_ARMS


def fail(message):
    print(f"FAIL coverage: {message}")
    sys.exit(1)


def parse_ranges(text, where):
    lines = set()
    for part in text.split(","):
        match = RANGE.match(part)
        if not match:
            raise ValueError(f"{where}: line range '{text}' not understood")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


def read_data(path):
    points = {}
    covers = {}
    errors = []
    with open(path, encoding="utf-8") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            where = f"{path}:{number}"
            if number == 1:
                if text != HEADER:
                    errors.append(f"{where}: not a Verilator coverage file")
                continue
            match = POINT.match(text)
            if not match:
                errors.append(f"{where}: line not parsed: {text[:80]!r}")
                continue
            fields = dict(FIELD.findall(match.group(1)))
            missing = [key for key in ("f", "l", "n", "t", "o") if key not in fields]
            if missing or fields["t"] not in POINT_TYPES or not fields["l"].isdigit():
                errors.append(f"{where}: point not understood: {text[:80]!r}")
                continue
            source = os.path.relpath(os.path.normpath(fields["f"]))
            count = int(match.group(2))
            if fields["t"] == "user":
                key = (source, fields["o"])
                covers[key] = covers.get(key, 0) + count
                continue
            try:
                spanned = parse_ranges(fields.get("S", fields["l"]), where)
            except ValueError as error:
                errors.append(str(error))
                continue
            key = (source, int(fields["l"]), fields["n"], fields["t"], fields["o"])
            if key not in points:
                points[key] = Point(source, int(fields["l"]), fields["t"], fields["o"], set())
            points[key].lines |= spanned
            points[key].count += count
    return list(points.values()), covers, errors


def read_list(path, files):
    base = os.path.dirname(path)
    with open(path, encoding="utf-8") as listing:
        for text in listing:
            text = text.split("//")[0].strip()
            if not text or text.startswith(("+", "-")):
                continue
            files.append(os.path.relpath(os.path.normpath(os.path.join(base, text))))


def unit_of(path, rtl_dir):
    parts = os.path.relpath(path, rtl_dir).split(os.sep)
    return parts[0] if len(parts) > 1 else "top"


def read_exclusions(path, files, errors):
    exclusions = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            match = EXCLUSION.match(text)
            if not match or not match.group(3).strip():
                errors.append(f"{where}: an exclusion needs a file, a line or construct and a reason")
                continue
            source, place, reason = match.groups()
            source = os.path.relpath(os.path.normpath(source))
            if source not in files:
                errors.append(f"{where}: {source} is not an RTL file of the build lists")
                continue
            with open(source, encoding="utf-8") as text_file:
                source_lines = text_file.read().split("\n")
            if place == "file":
                lines = None
            elif place.startswith('"'):
                construct = place[1:-1].replace('\\"', '"')
                lines = {n for n, line in enumerate(source_lines, 1) if construct in line}
                if not lines:
                    errors.append(f"{where}: construct {place} not found in {source}")
                    continue
            else:
                try:
                    lines = parse_ranges(place, where)
                except ValueError as error:
                    errors.append(str(error))
                    continue
                if max(lines) > len(source_lines):
                    errors.append(f"{where}: line {max(lines)} is past the end of {source}")
                    continue
            exclusions.append({"where": where, "file": source, "place": place,
                               "lines": lines, "reason": reason.strip(), "used": False})
    return exclusions


def apply_exclusions(points, exclusions):
    for point in points:
        for exclusion in exclusions:
            if point.path != exclusion["file"]:
                continue
            if exclusion["lines"] is None or point.line in exclusion["lines"]:
                point.excluded = exclusion
                exclusion["used"] = True
                break


def line_figures(points, exclusions):
    # A source line is covered when every point that spans it was reached.
    status = {}
    for point in points:
        if point.excluded or not point.spans_lines:
            continue
        for line in point.lines:
            key = (point.path, line)
            status[key] = status.get(key, True) and point.count > 0
    for exclusion in exclusions:
        if exclusion["lines"] is None:
            continue
        for line in exclusion["lines"]:
            if (exclusion["file"], line) in status:
                del status[(exclusion["file"], line)]
                exclusion["used"] = True
    return status


def percent(hit, total):
    return f"{100.0 * hit / total:.2f}" if total else "-"


def compact(numbers):
    numbers = sorted(numbers)
    runs = []
    for number in numbers:
        if runs and number == runs[-1][1] + 1:
            runs[-1][1] = number
        else:
            runs.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in runs)


def checker_covers(directory, errors):
    names = {}
    for name in sorted(os.listdir(directory)):
        if not name.endswith(".sv"):
            continue
        path = os.path.join(directory, name)
        with open(path, encoding="utf-8") as source:
            text = re.sub(r"//[^\n]*", "", source.read())
        for cover in COVER.finditer(text):
            label = LABEL.search(text[:cover.start()])
            if label:
                names[label.group(1)] = path
            else:
                line = text.count("\n", 0, cover.start()) + 1
                errors.append(f"{path}:{line}: a cover property without a label")
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--data-dir", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--list", action="append", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--checkers", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--rtl-dir", default="rtl")
    arguments = parser.parse_args()

    errors = []

    # Tests and their data
    tests = arguments.tests.split()
    missing = [t for t in tests if not os.path.isfile(os.path.join(arguments.data_dir, t + ".dat"))]
    if missing:
        errors.append("no coverage data from " + " ".join(missing))
    if not os.path.isfile(arguments.data):
        fail(f"{arguments.data} does not exist")
    points, covers, parse_errors = read_data(arguments.data)
    errors += parse_errors

    # RTL files
    files = []
    for listing in arguments.list:
        read_list(listing, files)
    rtl_dir = os.path.relpath(arguments.rtl_dir)
    included = {p.path for p in points if p.path.endswith(".vh") and p.path.startswith(rtl_dir + os.sep)}
    files = sorted(set(files) | included)
    points = [p for p in points if p.path in files]

    # Exclusions
    exclusions = read_exclusions(arguments.exclusions, files, errors)
    apply_exclusions(points, exclusions)
    status = line_figures(points, exclusions)
    for exclusion in exclusions:
        whole_empty = exclusion["lines"] is None and not any(p.path == exclusion["file"] for p in points)
        if not exclusion["used"] and not whole_empty:
            errors.append(f"{exclusion['where']}: exclusion matches no coverage point")

    # Figures per file
    rows = []
    for path in files:
        file_lines = [hit for (source, _), hit in status.items() if source == path]
        branches = [p for p in points if p.path == path and p.is_branch and not p.excluded]
        whole = any(e["file"] == path and e["lines"] is None for e in exclusions)
        if not any(p.path == path for p in points) and not whole:
            errors.append(f"{path} has no coverage point; no test reaches it or it needs an exclusion")
        rows.append((path, unit_of(path, rtl_dir), sum(file_lines), len(file_lines),
                     sum(1 for p in branches if p.count > 0), len(branches)))

    width = max(len(r[0]) for r in rows) + 2
    heading = f"{'lines':>8}{'of':>7}{'%':>8}{'branches':>11}{'of':>7}{'%':>8}"

    def figures_line(name, line_hit, line_total, branch_hit, branch_total):
        return (f"{name:<{width}}{line_hit:>8}{line_total:>7}{percent(line_hit, line_total):>8}"
                f"{branch_hit:>11}{branch_total:>7}{percent(branch_hit, branch_total):>8}")

    print("Line and branch coverage of the RTL")
    print()
    print(f"{'file':<{width}}{heading}")
    for path, _, line_hit, line_total, branch_hit, branch_total in rows:
        print(figures_line(path, line_hit, line_total, branch_hit, branch_total))
    print()

    units = {}
    for _, unit, line_hit, line_total, branch_hit, branch_total in rows:
        figures = units.setdefault(unit, [0, 0, 0, 0])
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            figures[index] += value
    total = [sum(f[i] for f in units.values()) for i in range(4)]
    print(f"{'unit':<{width}}{heading}")
    for unit, figures in sorted(units.items()) + [("total", total)]:
        print(figures_line(unit, *figures))
    print()

    # Cover points of the test plan
    declared = checker_covers(arguments.checkers, errors)
    with open(arguments.plan, encoding="utf-8") as plan:
        planned = set(PLAN_COVER.findall(plan.read()))
    counts = {}
    for (source, label), count in covers.items():
        counts[label] = counts.get(label, 0) + count
    print("Cover points")
    print()
    print(f"{'cover point':<36}{'hits':>10}  checker")
    for label in sorted(set(declared) | planned):
        hits = counts.get(label)
        shown = "-" if hits is None else str(hits)
        print(f"{label:<36}{shown:>10}  {declared.get(label, '-')}")
        if label not in declared:
            errors.append(f"cover point {label} of the test plan is in no checker")
        elif label not in planned:
            errors.append(f"cover point {label} of {declared[label]} is not in the test plan")
        elif hits is None:
            errors.append(f"cover point {label} is in no coverage data")
        elif hits == 0:
            errors.append(f"cover point {label} was never hit")
    print()

    # Exclusions and what is left
    print("Exclusions")
    print()
    for exclusion in exclusions:
        print(f"{exclusion['file']} {exclusion['place']}: {exclusion['reason']}")
    print()
    print("Lines not covered")
    print()
    for path in files:
        lines = [line for (source, line), hit in status.items() if source == path and not hit]
        if lines:
            print(f"{path}: {compact(lines)}")
    print()
    print("Branches not covered")
    print()
    for path in files:
        arms = sorted((p.line, p.comment) for p in points
                      if p.path == path and p.is_branch and not p.excluded and p.count == 0)
        if arms:
            print(f"{path}: " + ", ".join(f"{line} {comment}" for line, comment in arms))
    print()

    # Verdict
    for name, hit, count in (("lines", total[0], total[1]), ("branches", total[2], total[3])):
        if count == 0:
            errors.append(f"no {name} in the coverage data")
        elif 100.0 * hit / count < arguments.minimum:
            errors.append(f"{name} {100.0 * hit / count:.2f}% below {arguments.minimum:g}%")
    for error in errors:
        print(f"FAIL coverage: {error}")
    if errors:
        sys.exit(1)
    print(f"PASS coverage: lines {percent(total[0], total[1])}%, "
          f"branches {percent(total[2], total[3])}%, {len(declared)} cover points hit")


if __name__ == "__main__":
    main()
