#!/usr/bin/env python3
"""Merges the coverage.dat files of a coverage run and checks the line and
branch figures of the RTL and the cover points of the test plans, for
Forsterite-CRT and for the four-step NTT block apart."""

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
PLAN_NAME = re.compile(r"``((?:cg_\w+\.\w+\.\w+)|(?:c_\w+))``")


# blocks reported apart: name, test-plan section and the RTL files counted
BLOCKS = [
    ("Forsterite-CRT", "Cover points", lambda s: not os.path.basename(s).startswith("frs_ntt_")),
    ("four-step NTT", "Coverage of the four-step NTT block",
     lambda s: os.path.basename(s).startswith("frs_ntt_")),
]


class CoverageError(Exception):
    pass


def read_data(path):
    points = []
    with open(path, errors="replace") as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path}: not a coverage data file")
    for number, line in enumerate(lines[1:], 2):
        if not line.strip():
            continue
        match = POINT_LINE.match(line)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    if not points:
        raise CoverageError(f"{path}: no coverage points")
    return points


def read_known(path):
    known = {}
    with open(path) as handle:
        for line in handle:
            text = line.strip()
            if text and not text.startswith("#"):
                name, _, reason = text.partition(" ")
                known[name] = reason.strip()
    return known


def read_exclusions(path):
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or not re.match(r"^\d+(-\d+)?$", parts[1]):
                raise CoverageError(f"{path}:{number}: needs a file, a line or range, and a reason")
            first, _, last = parts[1].partition("-")
            exclusions.append([parts[0], int(first), int(last or first), parts[2], 0])
    return exclusions


def read_plan(path, section):
    with open(path) as handle:
        text = handle.read()
    match = re.search(r"^" + re.escape(section) + r"\n[-~]+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n|\Z)",
                      text, re.MULTILINE | re.DOTALL)
    if not match:
        raise CoverageError(f"{path}: no section '{section}'")
    names = PLAN_NAME.findall(match.group(1))
    if not names:
        raise CoverageError(f"{path}: section '{section}' names no cover point")
    return list(dict.fromkeys(names))


def merge(data_files, work):
    merged = os.path.join(work, "merged.dat")
    info = os.path.join(work, "merged.info")
    for path in (merged, info):
        if os.path.exists(path):
            os.remove(path)
    subprocess.run(["verilator_coverage", "--write", merged] + data_files, check=True)
    subprocess.run(["verilator_coverage", "--write-info", info, merged], check=True)
    if not os.path.exists(info):
        raise CoverageError("verilator_coverage wrote no info file")
    return merged, info


def read_info(path, counted):
    lines = {}
    branches = {}
    source = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if line.startswith("SF:"):
                source = os.path.relpath(os.path.join(ROOT, line[3:]), ROOT)
            elif line == "end_of_record":
                source = None
            elif line.startswith("DA:") and source and counted(source):
                line_no, count = line[3:].split(",")[:2]
                key = (source, int(line_no))
                lines[key] = lines.get(key, 0) + int(count)
            elif line.startswith("BRDA:") and source and counted(source):
                line_no, block, branch, count = line[5:].split(",")
                key = (source, int(line_no), block, branch)
                branches[key] = branches.get(key, 0) + (0 if count == "-" else int(count))
            elif line.startswith(("DA:", "BRDA:", "TN:", "FN", "LF:", "LH:", "BRF:", "BRH:")):
                pass
            elif line:
                raise CoverageError(f"{path}:{number}: unparsed line")
    return lines, branches


def excluded(exclusions, source, line_no):
    for entry in exclusions:
        if entry[0] == source and entry[1] <= line_no <= entry[2]:
            entry[4] += 1
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True,
                        help="build folder of the run, with coverage_tests.txt and a folder per test")
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv/coverage/exclusions.txt"))
    parser.add_argument("--plan", default=os.path.join(ROOT, "doc/verification.rst"))
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    parser.add_argument("--report", default=None, help="file for the per-file table")
    args = parser.parse_args()

    with open(os.path.join(args.build, "coverage_tests.txt")) as handle:
        names = [line.strip() for line in handle if line.strip()]
    if not names:
        raise CoverageError("the run names no test")
    known = read_known(os.path.join(ROOT, "dv/known_failures.txt"))
    data_files = []
    missing = []
    for name in names:
        path = os.path.join(args.build, name, "coverage.dat")
        if os.path.exists(path):
            data_files.append(path)
        elif name in known:
            print(f"not counted: {name}, a known failure ({known[name]})")
        else:
            missing.append(name)
    if missing:
        raise CoverageError(f"{len(missing)} of {len(names)} tests wrote no coverage data: " +
                            ", ".join(missing))
    if not data_files:
        raise CoverageError("no coverage data")
    user = {}
    for path in data_files:
        for fields, count in read_data(path):
            if fields.get("t") == "covergroup":
                key = fields.get("h", "")
            elif fields.get("t") == "user":
                key = fields.get("o", "")
            else:
                continue
            user[key] = user.get(key, 0) + count

    work = os.path.join(args.build, "merged")
    os.makedirs(work, exist_ok=True)
    merged, info = merge(data_files, work)
    exclusions = read_exclusions(args.exclusions)

    def counted(source):
        return source.startswith("rtl/") and not source.startswith("rtl/sva/")

    # Lines come from the lcov file. Branches come from the merged data, because
    # the lcov file lists every point as a branch. Verilator counts case items
    # as lines, and they are counted as branches too.
    lines, _ = read_info(info, counted)
    branches = {}
    for fields, count in read_data(merged):
        source = os.path.relpath(os.path.join(ROOT, fields.get("f", "")), ROOT)
        is_branch = fields.get("t") == "branch" or (fields.get("t") == "line" and
                                                     fields.get("o") == "case")
        if is_branch and counted(source):
            key = (source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branches[key] = branches.get(key, 0) + count
    if not lines or not branches:
        raise CoverageError("no RTL line or branch in the merged data")
    per_file = {}
    for (source, line_no), count in lines.items():
        if excluded(exclusions, source, line_no):
            continue
        entry = per_file.setdefault(source, [0, 0, 0, 0, []])
        entry[0] += 1
        entry[1] += count > 0
        if count == 0:
            entry[4].append(line_no)
    for (source, line_no, _, _), count in branches.items():
        if excluded(exclusions, source, line_no):
            continue
        entry = per_file.setdefault(source, [0, 0, 0, 0, []])
        entry[2] += 1
        entry[3] += count > 0

    failed = False
    report = []
    for block, section, members in BLOCKS:
        files = {s: v for s, v in per_file.items() if members(s)}
        if not files:
            raise CoverageError(f"no {block} file in the merged data")
        table = [f"{block}", "file                       lines hit/total      "
                 "branches hit/total   uncovered lines"]
        for source in sorted(files, key=lambda s: files[s][0] - files[s][1], reverse=True):
            total, hit, br_total, br_hit, missed = files[source]
            ranges = []
            for line_no in sorted(missed):
                if ranges and line_no <= ranges[-1][1] + 2:
                    ranges[-1][1] = line_no
                else:
                    ranges.append([line_no, line_no])
            text = ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in ranges)
            table.append(f"{source:26} {hit:5}/{total:<5} {100.0 * hit / max(total, 1):5.1f}%   "
                         f"{br_hit:5}/{br_total:<5} {100.0 * br_hit / max(br_total, 1):5.1f}%   "
                         f"{text}")
        print("\n".join(table))
        report += table + [""]

        line_total = sum(v[0] for v in files.values())
        line_hit = sum(v[1] for v in files.values())
        branch_total = sum(v[2] for v in files.values())
        branch_hit = sum(v[3] for v in files.values())
        if line_total == 0 or branch_total == 0:
            raise CoverageError(f"no {block} line or branch counted")
        line_pct = 100.0 * line_hit / line_total
        branch_pct = 100.0 * branch_hit / branch_total
        print(f"{block} lines: {line_hit} of {line_total} ({line_pct:.2f}%), "
              f"target {args.line_target:g}%")
        print(f"{block} branches: {branch_hit} of {branch_total} ({branch_pct:.2f}%), target "
              f"{args.branch_target:g}%")
        if line_pct < args.line_target:
            print(f"FAIL: {block} line coverage below target")
            failed = True
        if branch_pct < args.branch_target:
            print(f"FAIL: {block} branch coverage below target")
            failed = True

        plan = read_plan(args.plan, section)
        missed = []
        for name in plan:
            if name not in user:
                print(f"cover point {name}: not in the data")
                missed.append(name)
            elif user[name] == 0:
                print(f"cover point {name}: not hit")
                missed.append(name)
            else:
                print(f"cover point {name}: {user[name]}")
        print(f"{block} cover points: {len(plan) - len(missed)} of {len(plan)} hit")
        if missed:
            print(f"FAIL: {block} cover points missed: " + ", ".join(missed))
            failed = True
        print()

    if args.report:
        with open(args.report, "w") as handle:
            handle.write("\n".join(report))
    for entry in exclusions:
        if entry[4] == 0:
            print(f"note: exclusion {entry[0]} {entry[1]}-{entry[2]} matches no counted line")
    print("coverage " + ("FAILED" if failed else "PASSED"))
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, ValueError, subprocess.CalledProcessError) as error:
        print(f"coverage check failed: {error}")
        print("coverage FAILED")
        sys.exit(1)
