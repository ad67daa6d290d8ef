#!/usr/bin/env python3
"""Print the layout figures of each unit and fail on any miss."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def read_metric(path, key):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"cannot parse {path}: {error}")
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return metrics[key]


def parse_status(path):
    match = re.fullmatch(r"status (\d+) seconds (\d+)\n?", read_text(path))
    if not match:
        raise ReportError(f"cannot parse {path}")
    return int(match.group(1)), int(match.group(2))


def parse_unit_report(path):
    slack = {}
    nets = None
    for line in read_text(path).splitlines():
        match = re.fullmatch(
            r"slack (\w+) (setup|hold) worst (-?[\d.]+) tns (-?[\d.]+)", line)
        if match:
            corner, check, worst, total = match.groups()
            slack[(corner, check)] = (float(worst), float(total))
            continue
        match = re.fullmatch(r"nets (\d+) unrouted (\d+)", line)
        if match:
            nets = (int(match.group(1)), int(match.group(2)))
            continue
        raise ReportError(f"cannot parse line of {path}: {line!r}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"no {corner} {check} slack in {path}")
    if nets is None:
        raise ReportError(f"no net count in {path}")
    return slack, nets


def count_drc(path):
    text = read_text(path)
    return sum(1 for line in text.splitlines() if line.startswith("violation type"))


def peak_memory(log_dir):
    peaks = []
    for log in sorted(log_dir.glob("*.log")):
        for match in re.finditer(r"Peak memory: (\d+)KB", log.read_text(errors="replace")):
            peaks.append(int(match.group(1)))
    if not peaks:
        raise ReportError(f"no peak memory in the logs of {log_dir}")
    return max(peaks) / 1024 / 1024


def unit_figures(pnr_dir, unit):
    work = pnr_dir / unit
    reports = work / "reports" / "asap7" / unit / "base"
    logs = work / "logs" / "asap7" / unit / "base"
    stages = sorted(log.name.split(".")[0] for log in logs.glob("[0-9]_*.log"))
    reached = f", last stage {stages[-1]}" if stages else ""
    if not (work / "flow.status").is_file():
        raise ReportError(f"flow did not finish{reached}")
    status, seconds = parse_status(work / "flow.status")
    if status != 0:
        route = logs / "5_2_route.json"
        if route.is_file():
            drc = read_metric(route, "detailedroute__route__drc_errors")
            reached += f", {drc} router DRC violations"
        raise ReportError(f"flow ended with status {status} after {seconds} s{reached}, "
                          f"see {work / 'flow.log'}")
    slack, nets = parse_unit_report(reports / "6_unit.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")
    drc_metric = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    if drc != drc_metric:
        raise ReportError(f"{drc} violations in 5_route_drc.rpt but {drc_metric} in 5_2_route.json")
    final = logs / "6_report.json"
    return {
        "slack": slack,
        "nets": nets,
        "drc": drc,
        "cells": read_metric(final, "finish__design__instance__count__stdcell")
        + read_metric(final, "finish__design__instance__count__macros"),
        "area": read_metric(final, "finish__design__instance__area"),
        "utilization": read_metric(final, "finish__design__instance__utilization"),
        "seconds": seconds,
        "memory": peak_memory(logs),
    }


def misses(figures):
    found = []
    for (corner, check), (worst, total) in figures["slack"].items():
        if worst < 0 or total < 0:
            found.append(f"{corner} {check}")
    if figures["nets"][1]:
        found.append("unrouted")
    if figures["drc"]:
        found.append("drc")
    return found


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: report.py PNR_DIR UNIT...")
    pnr_dir = Path(sys.argv[1])
    header = ["unit", "cells", "area", "util"]
    for corner in CORNERS:
        for check in CHECKS:
            header += [f"{corner} {check} worst", f"{corner} {check} tns"]
    header += ["nets", "unrouted", "drc", "min", "GiB", "result"]
    print(" | ".join(header))
    failed = 0
    for unit in sys.argv[2:]:
        try:
            figures = unit_figures(pnr_dir, unit)
        except ReportError as error:
            print(f"{unit} | FAIL: {error}")
            failed += 1
            continue
        row = [unit, str(figures["cells"]), f"{figures['area']:.1f}",
               f"{100 * figures['utilization']:.1f}%"]
        for corner in CORNERS:
            for check in CHECKS:
                worst, total = figures["slack"][(corner, check)]
                row += [f"{worst:.1f}", f"{total:.1f}"]
        unit_misses = misses(figures)
        row += [str(figures["nets"][0]), str(figures["nets"][1]), str(figures["drc"]),
                f"{figures['seconds'] / 60:.1f}", f"{figures['memory']:.1f}",
                "FAIL: " + ", ".join(unit_misses) if unit_misses else "pass"]
        print(" | ".join(row))
        failed += bool(unit_misses)
    if failed:
        sys.exit(f"{failed} of {len(sys.argv) - 2} units fail")


if __name__ == "__main__":
    main()
