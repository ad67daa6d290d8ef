#!/usr/bin/env python3
import argparse
import math
import re
import sys
from pathlib import Path

PERIOD_PS = 2600.0

UNITS = {
    "u_regs": "frs_regs",
    "u_queue": "frs_queue",
    "u_slots": "frs_slots",
    "u_derive": "frs_derive",
    "u_seq": "frs_seq",
    "u_dma_rd": "frs_dma_rd",
    "u_dma_wr": "frs_dma_wr",
    "u_intt": "frs_intt",
    "u_garner": "frs_garner",
    "u_recon": "frs_recon",
    "u_packer": "frs_packer",
}

NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"


class ReportError(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    lines = [line for line in path.read_text().splitlines() if not line.startswith("# generated-by:")]
    if not any(line.strip() for line in lines):
        raise ReportError(f"empty report {path}")
    return path, lines


def single_value(folder, name, key):
    path, lines = read(folder, name)
    lines = [line for line in lines if line.strip()]
    if len(lines) != 1:
        raise ReportError(f"{path}: expected one line, found {len(lines)}")
    match = re.fullmatch(rf"{key} ({NUMBER})", lines[0].strip())
    if not match:
        raise ReportError(f"{path}: cannot parse: {lines[0]!r}")
    return float(match.group(1))


def parse_estimate(folder):
    path, lines = read(folder, "layout_estimate.txt")
    lines = [line.strip() for line in lines if line.strip()]
    if len(lines) != 2:
        raise ReportError(f"{path}: expected two lines, found {len(lines)}")
    match = re.fullmatch(rf"period ({NUMBER}) slack ({NUMBER})", lines[0])
    if not match:
        raise ReportError(f"{path}: cannot parse: {lines[0]!r}")
    latest = re.fullmatch(r"latest (\S+) (\S+) (\S+)", lines[1])
    if not latest:
        raise ReportError(f"{path}: cannot parse: {lines[1]!r}")
    module = None if latest.group(3) == "-" else latest.group(3)
    return float(match.group(1)), float(match.group(2)), (latest.group(1), latest.group(2), module)


def cell_name(pin):
    # register or macro of a pin, without the pin and the cell kind
    name = pin.rsplit("/", 1)[0] if re.search(r"/[A-Za-z_]+(\[\d+\])?$", pin) else pin
    return re.sub(r"\$_[A-Z0-9_]+_$", "", name)


def unit_of(name, top):
    if top != "frs_top":
        return top
    head = re.split(r"[./]", name, maxsplit=1)[0]
    return UNITS.get(head, top)


def family_name(name):
    return re.sub(r"\[\d+\]", "[*]", name)


def parse_checks(folder, count):
    path, lines = read(folder, "checks.txt")
    paths = []
    current = None
    patterns = [
        ("end", re.compile(rf"Endpoint (\S+), slack ({NUMBER})")),
        ("start", re.compile(r"Startpoint (\S+), (?:rising|falling) edge of (\S+)")),
        ("head", re.compile(r"delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net")),
        ("step", re.compile(rf"{NUMBER}\s+{NUMBER}\s+[\^v]\s+\d+\s+{NUMBER}\s+{NUMBER}\s+\S.*")),
        ("fixed", re.compile(rf"{NUMBER}\s+{NUMBER}\s+[a-z][a-z ]+")),
        ("arrival", re.compile(rf"({NUMBER})\s+arrival at (\S+) \((\S+)\)")),
        ("required", re.compile(rf"({NUMBER})\s+required")),
        ("slack", re.compile(rf"({NUMBER})\s+slack \((met|violated|VIOLATED)\)")),
    ]
    for line in lines:
        text = line.strip()
        if not text:
            continue
        for kind, pattern in patterns:
            match = pattern.fullmatch(text)
            if match:
                break
        else:
            raise ReportError(f"{path}: cannot parse: {line!r}")
        if kind == "end":
            current = {"end": match.group(1), "slack": float(match.group(2))}
            paths.append(current)
        elif current is None:
            raise ReportError(f"{path}: path line before an endpoint: {line!r}")
        elif kind == "start":
            current["start"] = match.group(1)
        elif kind == "arrival":
            current["arrival"] = float(match.group(1))
        elif kind == "required":
            current["required"] = float(match.group(1))
        elif kind == "slack":
            current["closing_slack"] = float(match.group(1))
    if not paths:
        raise ReportError(f"{path}: no path")
    for entry in paths:
        for key in ("start", "arrival", "required", "closing_slack"):
            if key not in entry:
                raise ReportError(f"{path}: path to {entry['end']} lacks its {key}")
        if abs(entry["closing_slack"] - entry["slack"]) > 0.2:
            raise ReportError(f"{path}: path to {entry['end']} gives two slacks")

    # the worst path of each pair of register families, which differ in names
    # other than their indices
    worst = {}
    for entry in paths:
        pair = (family_name(cell_name(entry["start"])), family_name(cell_name(entry["end"])))
        worst.setdefault(pair, entry)
    return paths[0], list(worst.values())[:count]


def parse_cells(folder, top):
    path, lines = read(folder, "cells.txt")
    modules = {}
    total = None
    current = None
    for line in lines:
        text = line.strip()
        if not text:
            continue
        match = re.fullmatch(r"=== (.+) ===", text)
        if match:
            current = {"cells": None, "area": None, "kinds": {}, "submodules": {}}
            if match.group(1) == "design hierarchy":
                total = current
            else:
                modules[match.group(1)] = current
            continue
        if current is None:
            raise ReportError(f"{path}: line before a module: {line!r}")
        if re.fullmatch(r"\d+\s+-\s+(ports|port bits|submodules)", text):
            continue
        match = re.fullmatch(r"(\d+)\s+-\s+(\S+)", text)
        if match:
            current["submodules"][match.group(2)] = int(match.group(1))
            continue
        match = re.fullmatch(rf"(\d+)\s+({NUMBER})\s+cells", text)
        if match:
            current["cells"] = int(match.group(1))
            current["area"] = float(match.group(2))
            continue
        match = re.fullmatch(rf"(\d+)\s+({NUMBER})\s+(\S+)", text)
        if match:
            current["kinds"][match.group(3)] = (int(match.group(1)), float(match.group(2)))
            continue
        if re.fullmatch(rf"Chip area for (top )?module '\\?\S+': {NUMBER}", text):
            continue
        if re.fullmatch(rf"of which used for sequential elements: {NUMBER} \({NUMBER}%\)", text):
            continue
        raise ReportError(f"{path}: cannot parse: {line!r}")
    if top not in modules:
        raise ReportError(f"{path}: no section for {top}")
    for name, entry in list(modules.items()) + [("design hierarchy", total or {"cells": 0})]:
        if entry["cells"] is None:
            raise ReportError(f"{path}: section {name} has no cell count")
    if total is None:
        if len(modules) != 1:
            raise ReportError(f"{path}: several modules and no design hierarchy")
        total = modules[top]
    return modules, total


def report(folder, top, count):
    worst = single_value(folder, "worst_slack.txt", "worst slack")
    tns = single_value(folder, "tns.txt", "tns")
    area = single_value(folder, "area.txt", "area")
    worst_path, paths = parse_checks(folder, count)
    modules, total = parse_cells(folder, top)
    period, estimate_slack, latest = parse_estimate(folder)
    read(folder, "estimate.txt")
    if period != PERIOD_PS:
        raise ReportError(f"{folder}: clock of {period:.0f} ps, {PERIOD_PS:.0f} ps expected")
    if abs(worst - worst_path["slack"]) > 0.2:
        raise ReportError(f"{folder}: worst slack {worst} differs from the worst path {worst_path['slack']}")
    if abs(total["area"] - area) > 0.01:
        raise ReportError(f"{folder}: the cell report and the area report disagree")

    print(f"synthesis of {top} in {folder}")
    latest_start, latest_end = cell_name(latest[0]), cell_name(latest[1])
    latest_unit = latest[2] or unit_of(latest_end, top)
    print(f"  worst setup slack {estimate_slack:.0f} ps at a period of {period:.0f} ps"
          " after the setup uncertainty (layout estimate, which decides)")
    print(f"    latest path in {latest_unit}: {latest_start} -> {latest_end}")
    print(f"  timing report before repair: worst setup slack {worst:.1f} ps,"
          f" total negative slack {tns:.1f} ps")
    print(f"  cells {total['cells']}, area {area:.1f} um2")
    macros = [(name, number) for name, (number, _) in sorted(total["kinds"].items())
              if name.startswith("fakeregfile")]
    if macros:
        print("  macros " + ", ".join(f"{number} {name}" for name, number in macros))

    print(f"  {len(paths)} worst paths of the timing report, the worst of each pair of register families:")
    print(f"    {'slack':>8}  {'unit':<22} start -> end")
    for entry in paths:
        start, end = cell_name(entry["start"]), cell_name(entry["end"])
        start_unit, end_unit = unit_of(start, top), unit_of(end, top)
        unit = end_unit if start_unit == end_unit else f"{start_unit}->{end_unit}"
        print(f"    {entry['slack']:8.1f}  {unit:<22} {start} -> {end}")

    # a unit counts the modules kept below it, once for each instance
    def whole(name, depth=0):
        if name not in modules or depth > 32:
            raise ReportError(f"{folder}: module {name} has no section or nests too deep")
        entry = modules[name]
        cells, unit_area = entry["cells"], entry["area"]
        for sub, number in entry["submodules"].items():
            sub_cells, sub_area = whole(sub, depth + 1)
            cells += number * sub_cells
            unit_area += number * sub_area
        return cells, unit_area

    own = modules[top]
    units = [(name, whole(name)) for name in own["submodules"]]
    if abs(sum(unit_area for _, (_, unit_area) in units) + own["area"] - area) > 0.01 * max(area, 1.0):
        raise ReportError(f"{folder}: the units' area does not add up to the design's")
    print("  cells and area by unit:")
    print(f"    {'unit':<16} {'cells':>9} {'area':>11}")
    for name, (cells, unit_area) in units:
        print(f"    {name:<16} {cells:>9} {unit_area:>11.1f}")
    label = f"{top} glue" if units else top
    print(f"    {label:<16} {own['cells']:>9} {own['area']:>11.1f}")
    return estimate_slack


def main():
    parser = argparse.ArgumentParser(description="summary of a synthesis run")
    parser.add_argument("folder", type=Path, help="folder of the reports")
    parser.add_argument("--top", default="frs_top")
    parser.add_argument("--paths", type=int, default=10)
    args = parser.parse_args()
    try:
        estimate_slack = report(args.folder, args.top, args.paths)
    except ReportError as error:
        print(f"report.py: {error}", file=sys.stderr)
        return 2
    # a miss of under 1 ps is written as a slack of -0, and is still a miss
    if math.copysign(1.0, estimate_slack) < 0:
        print(f"  the {PERIOD_PS:.0f} ps clock is missed")
        return 1
    print(f"  the {PERIOD_PS:.0f} ps clock is met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
