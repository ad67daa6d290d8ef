#!/usr/bin/env python3
"""Write one module of a gate netlist with every module below it."""

import argparse
import re
import sys

MODULE_RE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
INSTANCE_RE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(?:#\s*\(.*?\)\s*)?(\\\S+|[A-Za-z_][\w$]*)\s*\(")


def read_modules(path):
    modules = {}
    order = []
    name = None
    lines = []
    with open(path) as handle:
        for line in handle:
            if name is None:
                match = MODULE_RE.match(line)
                if match:
                    name = match.group(1)
                    lines = [line]
                continue
            lines.append(line)
            if line.strip().startswith("endmodule"):
                if name in modules:
                    raise ValueError(f"module {name} is defined twice")
                modules[name] = lines
                order.append(name)
                name = None
    if name is not None:
        raise ValueError(f"module {name} has no endmodule")
    return modules, order


def children(lines, modules):
    found = []
    for line in lines[1:]:
        match = INSTANCE_RE.match(line)
        if match and match.group(1) in modules and match.group(1) not in found:
            found.append(match.group(1))
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--top", required=True)
    parser.add_argument("--stop", action="append", default=[],
                        help="module left out with what is below it, and its variants (M$1, M__hash)")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    modules, order = read_modules(args.netlist)
    top = args.top
    if top not in modules:
        print(f"error: {args.netlist} has no module {top}", file=sys.stderr)
        return 1

    stops = set()
    for stop in args.stop:
        stops.update(m for m in order if m == stop or m.startswith(stop + "__") or m.startswith(stop + "$"))

    keep = set()
    pending = [top]
    while pending:
        name = pending.pop()
        if name in keep:
            continue
        keep.add(name)
        pending += [c for c in children(modules[name], modules) if c not in stops]

    with open(args.output, "w") as out:
        for name in order:
            if name in keep:
                out.writelines(modules[name])
    print(f"{top}: {len(keep)} modules written to {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
