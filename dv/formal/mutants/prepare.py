#!/usr/bin/env python3
"""Stages one proof of dv/formal/mutants: its .sby file, the sources it names, the mutant copies
and the register list of the design under proof."""

import argparse
import json
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(ROOT, "dv", "mutants"))
import draw  # noqa: E402

CONTROLS = os.path.join(HERE, "controls.tsv")


def read_rows():
    _, rows = draw.read_table(os.path.join(ROOT, draw.TABLE))
    table = {r["id"]: r for r in rows}
    with open(CONTROLS) as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            ident, path, old, new = line.rstrip("\n").split("\t")[:4]
            table[ident] = {"id": ident, "file": path, "line": "0", "old": old, "new": new}
    return table


def module_name(text):
    return re.search(r"^module\s+(\w+)", text, re.M).group(1)


def mutate(row):
    """The row's file with its one line changed and its module renamed to NAME_mutant."""
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.read().split("\n")
    hint = int(row["line"]) - 1
    hits = [k for k, text in enumerate(lines) if text.strip() == row["old"]]
    if not hits:
        raise SystemExit(f"{row['id']}: the old text is not in {row['file']}")
    k = min(hits, key=lambda i: abs(i - hint))
    indent = lines[k][:len(lines[k]) - len(lines[k].lstrip())]
    lines[k] = indent + row["new"]
    text = "\n".join(lines)
    name = module_name(text)
    return name, re.sub(r"^module\s+" + name + r"\b", f"module {name}_mutant", text, count=1,
                        flags=re.M)


def mutant_source(row, dut):
    """The mutant module, and a renamed copy of DUT that instantiates it when the line lies in
    a submodule of DUT."""
    name, text = mutate(row)
    if name == dut:
        return text
    with open(os.path.join(ROOT, "rtl", dut + ".v")) as handle:
        parent = handle.read()
    if not re.search(r"^\s*" + name + r"\b", parent, re.M):
        raise SystemExit(f"{name} is not instantiated directly in {dut}")
    parent = re.sub(r"^module\s+" + dut + r"\b", f"module {dut}_mutant", parent, count=1,
                    flags=re.M)
    parent = re.sub(r"^(\s*)" + name + r"\b", r"\1" + name + "_mutant", parent, flags=re.M)
    return text + "\n" + parent


def state_list(dut, sources, work, params):
    """Every register and memory word of DUT, by hierarchical name, at the parameters that the
    proof sets on its miter."""
    settings = "".join(f"-G {p} " for p in params)
    script = (f"read_slang {settings}{' '.join(sources)} --top {dut}; hierarchy -top {dut}; proc; "
              f"flatten; opt_clean; write_json {dut}.json")
    subprocess.run(["yosys", "-q", "-p", script], cwd=work, check=True)
    with open(os.path.join(work, f"{dut}.json")) as handle:
        module = json.load(handle)["modules"][dut]
    names = {}
    for name, net in module["netnames"].items():
        for bit in net["bits"]:
            names.setdefault(bit, []).append(name)
    regs = set()
    for cell in module["cells"].values():
        if "dff" in cell["type"] or cell["type"] == "$ff":
            for bit in cell["connections"]["Q"]:
                regs.update(n for n in names.get(bit, []) if n.split(".")[-1].endswith("_reg"))
    words = []
    for name, memory in module.get("memories", {}).items():
        words += [f"{name}[{k}]" for k in range(int(memory["size"]))]
    return sorted(regs) + words


def write_state(path, items):
    with open(path, "w") as handle:
        for item in items:
            key = re.sub(r"\W", "_", item).strip("_")
            handle.write(f"`ifndef FREE_{key}\n")
            handle.write(f"h_{key}: assert (u_gold.{item} == u_gate.{item});\n")
            handle.write("`endif\n")


def module_ports(text):
    """The header of the module in TEXT up to its port list's end, and its ports as
    (direction, range, name)."""
    start = re.search(r"^module\s+\w+", text, re.M).start()
    end = text.index("\n);", start) + len("\n);")
    header = text[start:end]
    ports = re.findall(r"^\s*(input|output)\s+(?:wire\s+|reg\s+)?(\[[^\]]*\])?\s*(\w+)", header,
                       re.M)
    return header, ports


def cut_source(module):
    """A copy of MODULE with its ports kept and every output free in every cycle. Its inputs are
    kept, so that the registers which only feed them stay in the register list."""
    with open(os.path.join(ROOT, "rtl", module + ".v")) as handle:
        text = handle.read()
    header, ports = module_ports(text)
    header = re.sub(r"\b(output\s+)reg\s+", r"\1", header)
    lines = re.findall(r"^`include.*$", text, re.M) + ["", header, ""]
    for direction, width, name in ports:
        if direction == "output":
            lines.append(f"  (* anyseq *) wire {width + ' ' if width else ''}free_{name};")
            lines.append(f"  assign {name} = free_{name};")
        else:
            lines.append(f"  (* keep *) wire {width + ' ' if width else ''}kept_{name};")
            lines.append(f"  assign kept_{name} = {name};")
    lines += ["", "endmodule", ""]
    return "\n".join(lines)


def cut_relations(dut, cut):
    """Assumptions that every cut instance of DUT answers alike in both copies, and assertions
    that it is driven alike, which makes the assumptions sound."""
    with open(os.path.join(ROOT, "rtl", dut + ".v")) as handle:
        text = handle.read()
    lines = []
    for module in cut:
        with open(os.path.join(ROOT, "rtl", module + ".v")) as handle:
            _, ports = module_ports(handle.read())
        for match in re.finditer(r"^\s*" + module + r"\b[^;]*?\)\s*(u_\w+)\s*\(", text, re.M):
            inst = match.group(1)
            for direction, _, name in ports:
                if direction == "output":
                    lines.append(f"x_{inst}_{name}: assume (u_gold.{inst}.{name} == "
                                 f"u_gate.{inst}.{name});")
            lines.append("`ifndef OUTPUTS_ONLY")
            for direction, _, name in ports:
                if direction == "input":
                    lines.append(f"k_{inst}_{name}: assert (u_gold.{inst}.{name} == "
                                 f"u_gate.{inst}.{name});")
            lines.append("`endif")
    return "\n".join(lines) + "\n"


def sby_files(path):
    entries = []
    params = set()
    section = None
    with open(path) as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            if text.startswith("["):
                section = text
                continue
            if section == "[files]" and text:
                entries.append(text.split()[-1])
            if section == "[script]" and "read_slang" in text:
                params.update(re.findall(r"-G\s*(\w+=\S+)", text))
    return entries, sorted(params)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("sby", help="the .sby file of the proof")
    parser.add_argument("--build", required=True, help="folder to stage the proof in")
    args = parser.parse_args()

    work = os.path.abspath(args.build)
    os.makedirs(work, exist_ok=True)
    shutil.copy(args.sby, work)
    rows = read_rows()
    entries, params = sby_files(args.sby)
    dut = next(e[len("state_"):-len(".svh")] for e in entries if e.startswith("state_"))
    plain = [e for e in entries if not e.startswith(("state_", "mutant_", "cut_"))]
    cut = [e[len("cut_"):-len(".v")] for e in entries if re.fullmatch(r"cut_\w+\.v", e)]
    for module in cut:
        with open(os.path.join(work, f"cut_{module}.v"), "w") as handle:
            handle.write(cut_source(module))
    if cut:
        with open(os.path.join(work, f"cut_{dut}.svh"), "w") as handle:
            handle.write(cut_relations(dut, cut))
    for entry in plain:
        for folder in (os.path.dirname(os.path.abspath(args.sby)), os.path.join(ROOT, "rtl")):
            if os.path.exists(os.path.join(folder, entry)):
                shutil.copy(os.path.join(folder, entry), work)
                break
        else:
            raise SystemExit(f"{entry} is neither beside {args.sby} nor in rtl/")
    for entry in entries:
        match = re.fullmatch(r"mutant_(\w+)\.v", entry)
        if match:
            with open(os.path.join(work, entry), "w") as handle:
                handle.write(mutant_source(rows[match.group(1)], dut))
    sources = [e for e in plain if e.endswith(".v")] + [f"cut_{m}.v" for m in cut]
    write_state(os.path.join(work, f"state_{dut}.svh"), state_list(dut, sources, work, params))


if __name__ == "__main__":
    main()
