#!/usr/bin/env python3
"""Planted fault of the Garner issue distance, applied to a copy of the tree.

The copy's frs_garner issues a step that reads the result of the step before
it one cycle earlier than the design does (G_SPARE 2 to 1), so one cycle is
spare instead of two. The Garner unit tests at L = 3 and L = 24 must fail on
the spare-cycle assertion of frs_garner_chk, and pass on an unchanged copy.
This is a test of the checker, never a switch of the design.
"""

import argparse
import importlib.util
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.dont_write_bytecode = True

spec = importlib.util.spec_from_file_location("mutant_run", os.path.join(ROOT, "dv/mutants/run.py"))
mutant_run = importlib.util.module_from_spec(spec)
spec.loader.exec_module(mutant_run)

FAULT = {
    "file": "rtl/frs_garner.v",
    "line": "0",
    "old": "localparam integer G_SPARE = 2;",
    "new": "localparam integer G_SPARE = 1;",
}
TEST_LIST = "dv/unit/recon/tests.list"
TESTS = ["recon_l2l3", "recon_l24"]
MESSAGE = re.compile(r"reads its running value \d+ cycles after its write, 2 spare needed")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "garner_fault"))
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    failures = 0
    for name, faulty in (("unchanged", False), ("fault", True)):
        tree = os.path.join(args.build, name, "tree")
        mutant_run.copy_tree(tree)
        if faulty:
            row = dict(FAULT)
            with open(os.path.join(tree, row["file"])) as handle:
                hits = [k for k, text in enumerate(handle.read().split("\n"))
                        if text.strip() == row["old"]]
            if len(hits) != 1:
                print(f"fault: the line '{row['old']}' is not in {row['file']} once")
                return 1
            row["line"] = str(hits[0] + 1)
            mutant_run.apply(tree, row)
            print(f"fault: {row['file']}:{row['line']}: {row['old']} -> {row['new']}")
        results = mutant_run.run_tests(tree, TEST_LIST, TESTS, os.path.join(args.build, name, "sim"),
                                       len(TESTS), args.timeout)
        for test in TESTS:
            status, note, log = results[test]
            text = ""
            if log and os.path.exists(log):
                with open(log, errors="replace") as handle:
                    text = handle.read()
            if not faulty:
                good = status == "PASS"
                verdict = "passes" if good else f"fails ({note})"
            else:
                caught = MESSAGE.search(text) is not None
                good = status == "FAIL" and caught
                verdict = "caught by the spare-cycle assertion" if good else \
                    f"not caught ({status} {note})"
            print(f"{name:9s} {test:12s} {verdict}")
            failures += 0 if good else 1
    print("garner distance fault: " + ("caught" if failures == 0 else f"{failures} checks failed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
