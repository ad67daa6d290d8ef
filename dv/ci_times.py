#!/usr/bin/env python3
"""Runs one phase of make ci and records its wall and CPU time, or prints the
recorded phases."""

import argparse
import os
import resource
import subprocess
import sys
import time


def run(args):
    start = time.time()
    status = subprocess.call(args.command)
    wall = time.time() - start
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = usage.ru_utime + usage.ru_stime
    with open(args.record, "a") as handle:
        handle.write(f"{args.lane}\t{args.name}\t{wall:.0f}\t{cpu:.0f}\t"
                     f"{'ok' if status == 0 else 'FAILED'}\n")
    return status


def report(args):
    rows = []
    if not os.path.exists(args.record):
        print(f"no phase times in {args.record}")
        return 1
    with open(args.record) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 5:
                print(f"{args.record}:{number}: unparsed line")
                return 1
            rows.append(fields)
    rows.sort(key=lambda r: r[0] != "sims")
    print(f"{'lane':8} {'phase':14} {'wall s':>8} {'CPU s':>8}")
    for lane, name, wall, cpu, status in rows:
        mark = "" if status == "ok" else "  FAILED"
        print(f"{lane:8} {name:14} {int(wall):8} {int(cpu):8}{mark}")
    cpu = sum(int(r[3]) for r in rows)
    lanes = {}
    for lane, _, wall, _, _ in rows:
        lanes[lane] = lanes.get(lane, 0) + int(wall)
    for lane, wall in sorted(lanes.items()):
        print(f"{lane} lane: {wall} s")
    print(f"CPU time of all phases: {cpu} s ({cpu / 60:.1f} min) on {os.cpu_count()} "
          f"logical cores, {len(os.sched_getaffinity(0))} of them usable")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--record", required=True, help="file of the phase times")
    sub = parser.add_subparsers(dest="action", required=True)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("lane")
    run_parser.add_argument("name")
    run_parser.add_argument("command", nargs=argparse.REMAINDER)
    sub.add_parser("report")
    args = parser.parse_args()
    if args.action == "run":
        if args.command[:1] == ["--"]:
            args.command = args.command[1:]
        return run(args)
    return report(args)


if __name__ == "__main__":
    sys.exit(main())
