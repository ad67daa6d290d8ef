#!/usr/bin/env python3
"""Print the layout figures of the whole NTT top and fail on any miss."""

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import report  # noqa: E402


def main():
    parser = argparse.ArgumentParser(
        description=__doc__,
        epilog="Arguments after -- are those of report.py.")
    parser.add_argument("--units", nargs="+", required=True,
                        help="units that the routed top must instance once each")
    args, rest = parser.parse_known_args()
    if rest[:1] == ["--"]:
        rest = rest[1:]
    report.TOP_UNITS = tuple(args.units)
    sys.argv = [sys.argv[0]] + rest
    report.main()


if __name__ == "__main__":
    main()
