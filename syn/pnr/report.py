#!/usr/bin/env python3
"""Print the layout figures of the whole top and fail on any miss."""

import argparse
import json
import re
import sys
from pathlib import Path

# violations left out of the router's count, among them those at the
# blockages of macro_pins.tcl
UNCOUNTED = r"\[INFO DRT-9951\] Not counted as violations: .*?, (\d+) as told by DRT-9828 and 9916\."

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

# units of frs_top, each kept as a module of the routed top
TOP_UNITS = ("frs_regs", "frs_queue", "frs_slots", "frs_derive", "frs_seq", "frs_dma_rd",
             "frs_dma_wr", "frs_intt", "frs_garner", "frs_recon", "frs_packer")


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
    drawn = None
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
        match = re.fullmatch(r"drawn drc (\d+)", line)
        if match:
            drawn = int(match.group(1))
            continue
        raise ReportError(f"cannot parse line of {path}: {line!r}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"no {corner} {check} slack in {path}")
    if nets is None:
        raise ReportError(f"no net count in {path}")
    if drawn is None:
        raise ReportError(f"no rule check of the drawn layout in {path}")
    return slack, nets, drawn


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


def count_uncounted(path):
    """The router prints the count only when it is not 0."""
    text = read_text(path)
    if "[INFO DRT-0198] Complete detail routing." not in text:
        raise ReportError(f"no end of the detailed route in {path}")
    matches = re.findall(UNCOUNTED, text)
    return int(matches[-1]) if matches else 0


def last_slack(logs):
    """Worst setup and hold slack of the latest stage that timed the design."""
    found = None
    for path in sorted(logs.glob("[0-9]_*.json")):
        try:
            metrics = json.loads(path.read_text())
        except json.JSONDecodeError:
            continue
        slack = {}
        for key, value in metrics.items():
            match = re.fullmatch(r"\w+__timing__(setup|hold)__ws", key)
            if match and isinstance(value, (int, float)):
                slack[match.group(1)] = value
        if len(slack) == 2:
            found = (path.stem, slack["setup"], slack["hold"])
    if found is None:
        return ""
    stage, setup, hold = found
    return f", worst slack at {stage} {setup:.1f} setup {hold:.1f} hold"


def kept_units(path, top, parts):
    """Fail unless the routed netlist holds every unit as a module instanced in
    the top, and every part as a module."""
    text = read_text(path)
    modules = {}
    for match in re.finditer(r"^module\s+(\S+?)\s*\((.*?)^endmodule", text, re.M | re.S):
        modules[match.group(1)] = match.group(2)
    if top not in modules:
        raise ReportError(f"no module {top} in {path}")
    missing = [unit for unit in TOP_UNITS if unit not in modules]
    if missing:
        raise ReportError(f"units not kept in {path}: {', '.join(missing)}")
    loose = [unit for unit in TOP_UNITS
             if len(re.findall(rf"^\s*{unit}\s+\S+\s*\(", modules[top], re.M)) != 1]
    if loose:
        raise ReportError(f"units not instanced once in {top} of {path}: {', '.join(loose)}")
    lost = [part for part in parts
            if not any(name == part or name.startswith(part + "__") for name in modules)]
    if lost:
        raise ReportError(f"parts not kept in {path}: {', '.join(lost)}")


def top_figures(pnr_dir, top, parts):
    work = pnr_dir / top
    reports = work / "reports" / "asap7" / top / "base"
    logs = work / "logs" / "asap7" / top / "base"
    results = work / "results" / "asap7" / top / "base"
    stages = sorted(log.name.split(".")[0] for log in logs.glob("[0-9]_*.log"))
    reached = f", last stage {stages[-1]}" if stages else ""
    if not (work / "flow.status").is_file():
        raise ReportError(f"flow did not finish{reached}{last_slack(logs)}")
    status, seconds = parse_status(work / "flow.status")
    if status != 0:
        route = logs / "5_2_route.json"
        if route.is_file():
            drc = read_metric(route, "detailedroute__route__drc_errors")
            reached += f", {drc} router DRC violations"
        raise ReportError(f"flow ended with status {status} after {seconds} s{reached}"
                          f"{last_slack(logs)}, see {work / 'flow.log'}")
    kept_units(results / "6_final.v", top, parts)
    slack, nets, drawn = parse_unit_report(reports / "6_unit.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")
    drc_metric = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    if drc != drc_metric:
        raise ReportError(f"{drc} violations in 5_route_drc.rpt but {drc_metric} in 5_2_route.json")
    final = logs / "6_report.json"
    return {
        "slack": slack,
        "nets": nets,
        "drc": drc,
        "uncounted": count_uncounted(logs / "5_2_route.log"),
        "drawn": drawn,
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
    if figures["drawn"]:
        found.append("drawn drc")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("pnr_dir", type=Path)
    parser.add_argument("--top", required=True,
                        help="design of the run, whose routed netlist must keep every "
                        "unit as a module")
    parser.add_argument("--parts", nargs="*", default=[],
                        help="modules below the units that the routed top must keep")
    args = parser.parse_args()
    header = ["unit", "cells", "area", "util"]
    for corner in CORNERS:
        for check in CHECKS:
            header += [f"{corner} {check} worst", f"{corner} {check} tns"]
    header += ["nets", "unrouted", "drc", "uncounted", "drawn drc", "min", "GiB", "result"]
    print(" | ".join(header))

    try:
        figures = top_figures(args.pnr_dir, args.top, args.parts)
    except ReportError as error:
        print(f"{args.top} | FAIL: {error}")
        sys.exit("1 of 1 runs fail")

    row = [args.top, str(figures["cells"]), f"{figures['area']:.1f}",
           f"{100 * figures['utilization']:.1f}%"]
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = figures["slack"][(corner, check)]
            row += [f"{worst:.1f}", f"{total:.1f}"]
    top_misses = misses(figures)
    row += [str(figures["nets"][0]), str(figures["nets"][1]), str(figures["drc"]),
            str(figures["uncounted"]), str(figures["drawn"]),
            f"{figures['seconds'] / 60:.1f}", f"{figures['memory']:.1f}",
            "FAIL: " + ", ".join(top_misses) if top_misses else "pass"]
    print(" | ".join(row))
    if top_misses:
        sys.exit("1 of 1 runs fail")


if __name__ == "__main__":
    main()
