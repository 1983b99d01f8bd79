#!/usr/bin/env python3
# ============================================================================
# synth_report.py : cells, area and setup slack per unit
# ============================================================================

import argparse
import re
import sys

PERIOD_PS = 3125.0
AIM_PS = 2600.0

UNIT_NAMES = {
    "u_rx": "RX ingress",
    "u_login": "login table",
    "u_lookup": "exchange lookup",
    "u_tracker": "sequence tracker",
    "u_place": "placement engine",
    "u_axi": "AXI manager",
    "u_host": "host queues",
    "u_regs": "registers",
    "u_timer": "timer wheel",
    "u_timer_tick": "timer tick",
    "u_reclaim": "login reclaim",
    "u_tx": "transmit sequencer",
    "top": "top and clock gates",
    "ports": "top-level ports",
}

BLOCK = re.compile(r"^=== (.+) ===$")
COUNT = re.compile(r"^(\d+|-)\s+(-|[0-9.]+(?:[eE][+-]?\d+)?)\s+(\S.*)$")
CHIP_AREA = re.compile(r"^Chip area for (?:top )?module '\\?(.+)': ([0-9.]+)$")
SEQUENTIAL = re.compile(r"^of which used for sequential elements: ")
PREAMBLE = re.compile(r"^(Found gzip magic in file .*|\d+\. Printing statistics\.)$")
RULER = re.compile(r"^[+|]")
FLOP = re.compile(r"^(DFF|SDF|DHL|DLL|ASYNC_DFF)")
MACRO = re.compile(r"^fake(ram|regfile)")
ENDPOINT = re.compile(r"^(\S+)(?:\s+\(\S+\))?\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+(-?[0-9.]+)(?:\s+\((?:VIOLATED|MET)\))?$")


def fail(message):
    print(f"FAIL synth report: {message}")
    sys.exit(1)


# ---- Cell statistics ----------------------------------------------------------
def read_stat(path, top):
    modules = {}
    current = None
    in_submodules = False
    in_hierarchy = False
    hierarchy = {}
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    for number, raw in enumerate(lines, 1):
        line = raw.strip()
        if not line or PREAMBLE.match(line) or RULER.match(line) or SEQUENTIAL.match(line):
            continue
        block = BLOCK.match(line)
        if block:
            name = block.group(1)
            in_hierarchy = name == "design hierarchy"
            in_submodules = False
            current = None
            if not in_hierarchy:
                current = modules.setdefault(
                    name, {"cells": 0, "area": None, "flops": 0, "macros": {}, "children": []})
            continue
        if in_hierarchy:
            count = COUNT.match(line)
            area = CHIP_AREA.match(line)
            if count and count.group(3).strip() == "cells":
                hierarchy["cells"] = int(count.group(1))
            elif area:
                hierarchy["area"] = float(area.group(2))
            elif not count:
                fail(f"{path}:{number}: unparsed line: {raw!r}")
            continue
        area = CHIP_AREA.match(line)
        if area and current is not None:
            current["area"] = float(area.group(2))
            continue
        count = COUNT.match(line)
        if count and current is not None:
            value, what = int(count.group(1)), count.group(3).strip()
            if count.group(1) == "-":
                fail(f"{path}:{number}: no count: {raw!r}")
            if what in ("wires", "wire bits", "public wires", "public wire bits", "ports",
                        "port bits", "memories", "memory bits", "processes"):
                continue
            if what == "cells":
                current["cells"] = value
                continue
            if what == "submodules":
                in_submodules = True
                continue
            if in_submodules:
                current["children"] += [what] * value
            elif FLOP.match(what):
                current["flops"] += value
            elif MACRO.match(what):
                current["macros"][what] = current["macros"].get(what, 0) + value
            continue
        fail(f"{path}:{number}: unparsed line: {raw!r}")
    if top not in modules:
        fail(f"{path}: no {top} module")
    for name, module in modules.items():
        if module["area"] is None:
            fail(f"{path}: module {name} has no chip area line")
        for child in module["children"]:
            if child not in modules:
                fail(f"{path}: module {name} instantiates {child}, which has no block")
    # Yosys prints hierarchy totals only for a design of more than one module.
    if not hierarchy and len(modules) == 1 and top in modules and not modules[top]["children"]:
        hierarchy = {"cells": modules[top]["cells"], "area": modules[top]["area"]}
    if "cells" not in hierarchy or "area" not in hierarchy:
        fail(f"{path}: no design hierarchy totals")
    cells = sum(module["cells"] for module in modules.values())
    area = sum(module["area"] for module in modules.values())
    if cells != hierarchy["cells"] or abs(area - hierarchy["area"]) > 0.01 * hierarchy["area"]:
        fail(f"{path}: module sums ({cells} cells, {area:.0f} um2) differ from the hierarchy "
             f"totals ({hierarchy['cells']} cells, {hierarchy['area']:.0f} um2)")
    return modules


def unit_of_module(name, top):
    if name == top:
        return "top"
    path = name.split("$", 1)[1] if "$" in name else ""
    if not path.startswith(top + "."):
        fail(f"module {name} has no instance path")
    return path[len(top) + 1:].split(".")[0]


def sum_units(modules, top):
    units = {}
    for name, module in modules.items():
        unit = units.setdefault(unit_of_module(name, top),
                                {"cells": 0, "area": 0.0, "flops": 0, "macros": {}})
        unit["cells"] += module["cells"]
        unit["area"] += module["area"]
        unit["flops"] += module["flops"]
        for macro, count in module["macros"].items():
            unit["macros"][macro] = unit["macros"].get(macro, 0) + count
    return units


# ---- Setup endpoints ----------------------------------------------------------
def read_timing(path):
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    if "CFX_ENDPOINTS_BEGIN" not in lines or "CFX_ENDPOINTS_END" not in lines:
        fail(f"{path}: endpoint section missing")
    if "CFX_PATHS_BEGIN" not in lines or "CFX_PATHS_END" not in lines:
        fail(f"{path}: path section missing")
    first = lines.index("CFX_ENDPOINTS_BEGIN") + 1
    last = lines.index("CFX_ENDPOINTS_END")
    endpoints = []
    for number in range(first, last):
        line = lines[number].strip()
        if (not line or line.startswith("max_delay/setup group") or line.startswith("Required")
                or line.startswith("Endpoint") or set(line) == {"-"}):
            continue
        match = ENDPOINT.match(line)
        if not match:
            fail(f"{path}:{number + 1}: unparsed endpoint line: {line!r}")
        endpoints.append((match.group(1), float(match.group(4))))
    if not endpoints:
        fail(f"{path}: no endpoint was reported")
    paths = lines[lines.index("CFX_PATHS_BEGIN") + 1:lines.index("CFX_PATHS_END")]
    return endpoints, paths


def unit_of_endpoint(name):
    if "/" not in name and "." not in name:
        return "ports"
    cell = name.rsplit("/", 1)[0]
    if "/" not in cell:
        return "top"
    return re.split(r"[/.]", name, 1)[0]


# ---- Report -------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", default="cfx_top", help="synthesized module")
    parser.add_argument("stat")
    parser.add_argument("timing")
    args = parser.parse_args()

    units = sum_units(read_stat(args.stat, args.top), args.top)
    endpoints, paths = read_timing(args.timing)
    slack = {}
    for name, value in endpoints:
        unit = unit_of_endpoint(name)
        entry = slack.setdefault(unit, {"worst": None, "count": 0, "failing": 0, "over_aim": 0})
        entry["count"] += 1
        entry["failing"] += value < 0
        entry["over_aim"] += value < PERIOD_PS - AIM_PS
        if entry["worst"] is None or value < entry["worst"]:
            entry["worst"] = value

    print(f"Setup at the slow corner before placement, period {PERIOD_PS:.0f} ps, aim "
          f"{AIM_PS:.0f} ps; paths from rst are left out (unbuffered before placement).")
    header = (f"{'unit':<22} {'cells':>8} {'area um2':>10} {'flops':>7} {'macros':>6} "
              f"{'worst ps':>9} {'endpoints':>9} {'failing':>7} {'over aim':>8}")
    print(header)
    print("-" * len(header))
    total = {"cells": 0, "area": 0.0, "flops": 0, "macros": 0}
    for unit in sorted(set(units) | set(slack), key=lambda name: list(UNIT_NAMES).index(name)
                       if name in UNIT_NAMES else len(UNIT_NAMES)):
        cells = units.get(unit, {"cells": 0, "area": 0.0, "flops": 0, "macros": {}})
        timing = slack.get(unit, {"worst": None, "count": 0, "failing": 0, "over_aim": 0})
        macros = sum(cells["macros"].values())
        worst = "-" if timing["worst"] is None else f"{PERIOD_PS - timing['worst']:.0f}"
        print(f"{UNIT_NAMES.get(unit, unit):<22} {cells['cells']:>8} {cells['area']:>10.0f} "
              f"{cells['flops']:>7} {macros:>6} {worst:>9} {timing['count']:>9} "
              f"{timing['failing']:>7} {timing['over_aim']:>8}")
        total["cells"] += cells["cells"]
        total["area"] += cells["area"]
        total["flops"] += cells["flops"]
        total["macros"] += macros
    print(f"{'whole block':<22} {total['cells']:>8} {total['area']:>10.0f} {total['flops']:>7} "
          f"{total['macros']:>6}")
    print("'worst ps' is the period minus the worst slack of the unit's endpoints.")

    print("\nMacros used:")
    every = {}
    for cells in units.values():
        for macro, count in cells["macros"].items():
            every[macro] = every.get(macro, 0) + count
    for macro in sorted(every):
        print(f"  {macro:<20} {every[macro]:>4}")

    print("\nWorst setup paths:")
    print("\n".join(paths).strip())


if __name__ == "__main__":
    main()
