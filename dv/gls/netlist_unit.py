#!/usr/bin/env python3
"""Write one module of a gate netlist with every module below it."""

import argparse
import re
import sys

MODULE_RE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
INSTANCE_RE = re.compile(r"^(\s*)(\\\S+|[A-Za-z_][\w$]*)(\s+(?:#\s*\(.*?\)\s*)?(?:\\\S+|[A-Za-z_][\w$]*)\s*\()")
PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\]\s*)?(.*?);")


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
        if match and match.group(2) in modules and match.group(2) not in found:
            found.append(match.group(2))
    return found


def instance_types(lines):
    found = set()
    for line in lines[1:]:
        match = INSTANCE_RE.match(line)
        if match and match.group(2) not in ("module", "input", "output", "inout", "wire", "assign"):
            found.add(match.group(2))
    return found


def ports(lines):
    """Direction and width of each port, as a comparable signature."""
    found = {}
    for line in lines:
        match = PORT_RE.match(line)
        if not match:
            continue
        direction, high, low, names = match.groups()
        width = abs(int(high) - int(low)) + 1 if high is not None else 1
        for port in names.split(","):
            port = port.strip()
            if port:
                found[port] = (direction, width)
    return tuple(sorted(found.items()))


def family(name, base):
    return name == base or name.startswith(base + "__") or name.startswith(base + "$")


def reachable(top, modules, stops=()):
    keep = []
    pending = [top]
    while pending:
        name = pending.pop()
        if name in keep:
            continue
        keep.append(name)
        pending += [c for c in children(modules[name], modules) if c not in stops]
    return keep


def pick(base, signature, candidates, modules, what):
    """The one module of the family of base whose ports are those of the text."""
    fits = [m for m in candidates if family(m, base) and ports(modules[m]) == signature]
    if len(fits) != 1:
        seen = [m for m in candidates if family(m, base)]
        raise ValueError(f"{what}: {len(fits)} modules of {seen} have the ports of {base}")
    return fits[0]


TOKEN_RE = re.compile(r"\\\S+|[A-Za-z_][\w$]*(?:\[\d+\])?|'[bhd]\w+|\d+'[bhd]\w+|[{}(),.;:\[\]]")


def body(lines):
    """The statements of a module, without its header and declarations."""
    start = 0
    while start < len(lines) and ";" not in lines[start]:
        start += 1
    return [line for line in lines[start + 1:]
            if not PORT_RE.match(line) and not re.match(r"^\s*wire\b", line)]


def token_counts(lines):
    counts = {}
    for line in lines:
        for token in TOKEN_RE.findall(line):
            counts[token] = counts.get(token, 0) + 1
    return counts


def port_bits(lines):
    """Output ports as lists of bit names, most significant first."""
    found = []
    for line in lines:
        match = PORT_RE.match(line)
        if not match or match.group(1) != "output":
            continue
        _, high, low, names = match.groups()
        for port in (p.strip() for p in names.split(",")):
            if not port:
                continue
            if high is None:
                found.append((port, [port]))
            else:
                step = -1 if int(high) >= int(low) else 1
                found.append((port, [f"{port}[{i}]" for i in range(int(high), int(low) + step, step)]))
    return found


def connections(text, port):
    """Bit nets connected to .port(...) of one instance, most significant first."""
    start = text.find("." + port + "(")
    if start < 0:
        return None
    depth = 0
    i = start + len(port) + 1
    begin = i + 1
    while i < len(text):
        if text[i] == "(":
            depth += 1
        elif text[i] == ")":
            depth -= 1
            if depth == 0:
                break
        i += 1
    inner = text[begin:i].strip().strip("{}")
    return [item.strip() for item in inner.split(",")] if inner else []


def unread_outputs(top, modules):
    """Output bits of top that have no driver in it and that no instance reads.

    A bit is unread at an instance when its net is left unconnected there or is
    named nowhere else in the parent. An undriven bit that some instance reads
    is an error."""
    counts = token_counts(body(modules[top]))
    undriven = []
    for port, bits in port_bits(modules[top]):
        for bit in bits:
            if counts.get(bit, 0) == 0 and counts.get(port, 0) == 0:
                undriven.append((port, bits.index(bit), bit))
    if not undriven:
        return []
    instance_re = re.compile(r"^\s*" + re.escape(top) + r"\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
    found = 0
    for name, lines in modules.items():
        parent_counts = None
        for index, line in enumerate(lines):
            match = instance_re.match(line)
            if not match:
                continue
            found += 1
            text = ""
            for rest in lines[index:]:
                text += rest
                if rest.rstrip().endswith(");"):
                    break
            if parent_counts is None:
                parent_counts = token_counts(body(lines))
                parent_ports = {port for port, _ in port_bits(lines)} | {
                    m.group(4).strip() for m in map(PORT_RE.match, lines) if m}
            for port, position, bit in undriven:
                nets = connections(text, port)
                if nets is None or not nets:
                    continue
                width = len(dict(port_bits(modules[top]))[port])
                if len(nets) == 1 and width > 1:
                    raise ValueError(f"{name}/{match.group(1)}: {port} is connected as a whole bus")
                net = nets[position]
                if net.startswith("_NC"):
                    continue
                base = net.split("[")[0]
                if parent_counts.get(net, 0) > 1 or base in parent_ports or \
                        (base != net and parent_counts.get(base, 0) > 0):
                    raise ValueError(f"{bit} of {top} has no driver but {name}/{match.group(1)} reads it")
    if found == 0:
        return []
    return [bit for _, _, bit in undriven]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--top", required=True)
    parser.add_argument("--within",
                        help="the top is the variant below this module whose ports are those of --ports")
    parser.add_argument("--ports", help="reference whose top module gives the ports of --top")
    parser.add_argument("--stop", action="append", default=[],
                        help="module left out with what is below it, and its variants (M$1, M__hash)")
    parser.add_argument("--boxes", help="box file of the reference: stopped variants take the name of "
                                        "the box with their ports")
    parser.add_argument("--unread", help="file for the output bits of the top that have no driver "
                                         "and that no instance reads")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    modules, order = read_modules(args.netlist)

    # the top, or the variant of it with the ports of the reference
    top = args.top
    if args.ports:
        ref_modules, ref_order = read_modules(args.ports)
        signature = ports(ref_modules[ref_order[-1]])
        scope = reachable(args.within, modules) if args.within else order
        if args.within and args.within not in modules:
            print(f"error: {args.netlist} has no module {args.within}", file=sys.stderr)
            return 1
        try:
            top = pick(args.top, signature, scope, modules, "top")
        except ValueError as error:
            print(f"error: {error}", file=sys.stderr)
            return 1
    if top not in modules:
        print(f"error: {args.netlist} has no module {top}", file=sys.stderr)
        return 1

    if args.unread:
        try:
            unread = unread_outputs(top, modules)
        except ValueError as error:
            print(f"error: {error}", file=sys.stderr)
            return 1
        with open(args.unread, "w") as out:
            out.writelines(bit + "\n" for bit in unread)
        print(f"{top}: {len(unread)} output bits without a driver that no instance reads")

    stops = {m for m in order if any(family(m, stop) for stop in args.stop)}
    keep = reachable(top, modules, stops)

    # every stopped module that is instantiated has to be one box of the reference
    rename = {}
    if args.boxes:
        box_modules, box_order = read_modules(args.boxes)
        used = set()
        for name in keep:
            used |= instance_types(modules[name]) & stops
        for name in sorted(used):
            fits = [b for b in box_order if any(family(b, stop) and family(name, stop) for stop in args.stop)
                    and ports(box_modules[b]) == ports(modules[name])]
            if len(fits) != 1:
                print(f"error: {len(fits)} boxes of the reference have the ports of {name}", file=sys.stderr)
                return 1
            if fits[0] in rename.values():
                print(f"error: two modules of the netlist stand for the box {fits[0]}", file=sys.stderr)
                return 1
            rename[name] = fits[0]
    if top != args.top:
        rename[top] = args.top

    with open(args.output, "w") as out:
        for name in order:
            if name not in keep:
                continue
            lines = modules[name]
            if name in rename:
                lines = [lines[0].replace(name, rename[name], 1)] + lines[1:]
            for line in lines:
                match = INSTANCE_RE.match(line)
                if match and match.group(2) in rename:
                    line = match.group(1) + rename[match.group(2)] + match.group(3) + line[match.end():]
                out.write(line)
    for name, new in sorted(rename.items()):
        print(f"{name} written as {new}")
    print(f"{top}: {len(keep)} modules written to {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
