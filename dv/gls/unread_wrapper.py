#!/usr/bin/env python3
"""Write a wrapper that holds the unread output bits of a unit at 0.

The same wrapper is put around the reference and around the netlist, so the
proof compares every other output bit as before and these bits not at all."""

import argparse
import sys

from netlist_unit import PORT_RE, read_modules


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ref", required=True, help="reference whose module gives the ports")
    parser.add_argument("--top", required=True)
    parser.add_argument("--unread", required=True, help="file of bits such as name[3], one a line")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    modules, _ = read_modules(args.ref)
    if args.top not in modules:
        print(f"error: {args.ref} has no module {args.top}", file=sys.stderr)
        return 1
    unread = {line.strip() for line in open(args.unread) if line.strip()}

    ports = []
    for line in modules[args.top]:
        match = PORT_RE.match(line)
        if match:
            direction, high, low, names = match.groups()
            for name in (n.strip() for n in names.split(",") if n.strip()):
                ports.append((direction, high, low, name))

    lines = [f"module {args.top}__ctx (", ",\n".join(f"  {p[3]}" for p in ports), ");"]
    for direction, high, low, name in ports:
        width = f" [{high}:{low}]" if high is not None else ""
        lines.append(f"  {direction}{width} {name};")
        if direction == "output":
            lines.append(f"  wire{width} {name}__unit;")
    lines.append(f"  {args.top} unit (")
    lines.append(",\n".join(f"    .{p[3]}({p[3]}__unit)" if p[0] == "output" else f"    .{p[3]}({p[3]})"
                            for p in ports))
    lines.append("  );")
    masked = set()
    for direction, high, low, name in ports:
        if direction != "output":
            continue
        if high is None:
            bits = [(name, name)]
        else:
            step = 1 if int(high) >= int(low) else -1
            bits = [(f"{name}[{i}]", f"{name}__unit[{i}]") for i in range(int(low), int(high) + step, step)]
        for bit, inner in bits:
            if bit in unread:
                lines.append(f"  assign {bit} = 1'b0;")
                masked.add(bit)
            else:
                lines.append(f"  assign {bit} = {inner if high is not None else name + '__unit'};")
    lines.append("endmodule")
    missing = unread - masked
    if missing:
        print(f"error: {args.top} has no output bits {sorted(missing)}", file=sys.stderr)
        return 1
    with open(args.output, "w") as out:
        out.write("\n".join(lines) + "\n")
    print(f"{args.top}__ctx: {len(masked)} output bits held at 0 on both sides")
    return 0


if __name__ == "__main__":
    sys.exit(main())
