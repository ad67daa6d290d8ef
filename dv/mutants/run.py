#!/usr/bin/env python3
"""Applies each mutant of dv/mutants/mutants.tsv to a copy of the tree and runs its test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.dont_write_bytecode = True
sys.path.insert(0, HERE)
import draw  # noqa: E402

TREE = ["rtl", "dv", "tools", "sw", "syn"]
FAILED = ("survived", "timeout", "error", "baseline-fail")


def read_waivers(path):
    waivers = {}
    if not os.path.exists(path):
        return waivers
    with open(path) as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            ident, _, reason = line.rstrip("\n").partition("\t")
            if not reason.strip():
                raise ValueError(f"waiver {ident} has no reason")
            waivers[ident.strip()] = reason.strip()
    # each draw of 30 rows may waive two of them
    per_draw = {}
    for ident in waivers:
        draw = (int(ident[1:]) - 1) // 30
        per_draw[draw] = per_draw.get(draw, 0) + 1
    for draw, count in sorted(per_draw.items()):
        if count > 2:
            raise ValueError(f"{count} waivers in draw {draw + 1}, at most two are allowed")
    return waivers


def read_proved(path):
    proved = {}
    if not os.path.exists(path):
        return proved
    with open(path) as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            ident, _, note = line.rstrip("\n").partition("\t")
            if not note.strip():
                raise ValueError(f"proved row {ident} names no proof")
            proved[ident.strip()] = note.strip()
    return proved


def read_enabled(path):
    with open(path) as handle:
        return [w for w in (line.split("#", 1)[0].strip() for line in handle) if w]


def copy_tree(dest):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    os.makedirs(dest)
    ignore = shutil.ignore_patterns("build", "__pycache__", "*.pyc")
    for name in TREE:
        shutil.copytree(os.path.join(ROOT, name), os.path.join(dest, name), ignore=ignore)


def apply(tree, row):
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        lines = handle.read().split("\n")
    hint = int(row["line"]) - 1
    hits = [k for k, text in enumerate(lines) if text.strip() == row["old"]]
    if not hits:
        return False
    k = min(hits, key=lambda i: abs(i - hint))
    indent = lines[k][:len(lines[k]) - len(lines[k].lstrip())]
    lines[k] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return k + 1


def run_tests(tree, test_list, names, build, jobs, limit):
    """Runs tests through the copy's own runner; returns {name: (status, note, log)}."""
    pattern = "^(" + "|".join(re.escape(n) for n in names) + ")$"
    cmd = [sys.executable, os.path.join(tree, "dv/run_tests.py"), "--list", test_list,
           "--filter", pattern, "-j", str(jobs), "--build", build]
    proc = subprocess.Popen(cmd, cwd=tree, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return {n: ("timeout", f"stopped after {limit} s", None) for n in names}
    results = {}
    for line in output.splitlines():
        match = re.match(r"(PASS|FAIL|KNOWN)\s+(\S+)\s*(.*)", line)
        if match and match.group(2) in names:
            log = os.path.join(build, match.group(2), "sim.log")
            results[match.group(2)] = (match.group(1), match.group(3), log)
    for name in names:
        results.setdefault(name, ("FAIL", "no result from the runner", None))
    return results


def lint_fails(tree, row):
    """True when the mutated module does not read cleanly where the original does."""
    module = os.path.splitext(os.path.basename(row["file"]))[0]

    def lint(root):
        cmd = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Irtl",
               "-y", "rtl", "-y", "syn/models", row["file"], "--top-module", module]
        return subprocess.run(cmd, cwd=root, capture_output=True).returncode != 0

    return lint(tree) and not lint(ROOT)


def outcome(tree, row, status, note, log):
    if status == "PASS":
        return "survived", ""
    if status == "timeout" or "timed out" in note:
        return "timeout", note
    text = ""
    if log and os.path.exists(log):
        with open(log, errors="replace") as handle:
            text = handle.read()
    # a verdict given by $error follows the simulator's own prefix on its line
    if re.search(r"\bTEST (PASSED|FAILED)\b", text):
        return "killed", os.path.relpath(log, os.path.dirname(os.path.dirname(tree)))
    if lint_fails(tree, row):
        return "no-build", "the mutated module does not compile"
    return "error", f"{note}, no test verdict in the log"


def run_row(row, build, limit):
    start = time.time()
    work = os.path.join(build, row["id"])
    tree = os.path.join(work, "tree")
    copy_tree(tree)
    line = apply(tree, row)
    if not line:
        return row, "line-gone", "old text not found", time.time() - start
    test_list = draw.TEST_LISTS[row["unit"]]
    result = run_tests(tree, test_list, [row["test"]], os.path.join(work, "sim"), 1, limit)
    status, note, log = result[row["test"]]
    verdict, detail = outcome(tree, row, status, note, log)
    if line != int(row["line"]):
        detail = f"now line {line}, {detail}".rstrip(", ")
    return row, verdict, detail, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--unit", action="append", help="run this unit's rows, enabled or not")
    parser.add_argument("--id", action="append", help="run this row, enabled or not")
    parser.add_argument("--timeout", type=int, default=150, help="wall-clock seconds a row")
    args = parser.parse_args()

    started = time.time()
    build = os.path.abspath(args.build)
    _, rows = draw.read_table(os.path.join(ROOT, draw.TABLE))
    waivers = read_waivers(os.path.join(HERE, "waivers.tsv"))
    proved = read_proved(os.path.join(HERE, "proved.tsv"))
    enabled = read_enabled(os.path.join(HERE, "enabled.txt"))
    unknown = [w for w in waivers if w not in {r["id"] for r in rows}]
    if unknown:
        raise ValueError("waivers name rows not in the table: " + ", ".join(unknown))

    for unit in enabled:
        test_list = draw.TEST_LISTS.get(unit)
        if not test_list or not os.path.exists(os.path.join(ROOT, test_list)):
            raise ValueError(f"enabled unit {unit} has no test list")

    if args.id or args.unit:
        chosen = [r for r in rows if r["id"] in (args.id or []) or r["unit"] in (args.unit or [])]
    else:
        chosen = [r for r in rows if r["unit"] in enabled]
        for row in rows:
            if row["unit"] not in enabled:
                print(f"skip  {row['id']}  {row['unit']} is not enabled yet")
    if not chosen:
        print("no mutant selected")
        print("0 passed, 0 failed")
        return 1

    # the unmutated tests must pass first, or a failure proves nothing
    base = os.path.join(build, "baseline")
    copy_tree(os.path.join(base, "tree"))
    tests = {}
    for row in chosen:
        tests.setdefault(draw.TEST_LISTS[row["unit"]], set()).add(row["test"])
    baseline = {}
    for test_list, names in sorted(tests.items()):
        # each test of a list gets the time of a row, as the rows do
        limit = args.timeout * -(-len(names) // args.jobs)
        baseline.update(run_tests(os.path.join(base, "tree"), test_list, sorted(names),
                                  os.path.join(base, "sim"), args.jobs, limit))
    broken = sorted(n for n, r in baseline.items() if r[0] != "PASS")
    for name in broken:
        print(f"baseline {name} fails without a mutant: {baseline[name][1]}")

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        for row in chosen:
            if row["test"] in broken:
                results.append((row, "baseline-fail", "test fails unmutated", 0.0))
            else:
                futures.append(pool.submit(run_row, row, build, args.timeout))
        for future in concurrent.futures.as_completed(futures):
            results.append(future.result())
    results.sort(key=lambda r: r[0]["id"])

    passed = failed = 0
    dropped = []
    print(f"{'id':<5} {'unit':<9} {'class':<9} {'line':<28} {'test':<18} {'outcome':<9} {'time':>6}")
    for row, verdict, detail, seconds in results:
        if verdict == "survived" and row["id"] in waivers:
            verdict, detail = "waived", waivers[row["id"]]
        elif verdict == "survived" and row["id"] in proved:
            verdict, detail = "proved", proved[row["id"]]
        if verdict == "killed":
            passed += 1
        elif verdict in FAILED:
            failed += 1
        elif verdict in ("no-build", "line-gone"):
            dropped.append((row, verdict, detail))
        where = f"{row['file'][4:]}:{row['line']}"
        print(f"{row['id']:<5} {row['unit']:<9} {row['class']:<9} {where:<28} {row['test']:<18} "
              f"{verdict:<9} {seconds:5.1f}s  {detail}".rstrip())
    for row, verdict, detail in dropped:
        print(f"{verdict}: {row['id']} leaves the table ({detail})")
    print(f"run time {time.time() - started:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
