#!/usr/bin/env python3
"""Splits a netlist that keeps its units into the jobs of a unit-by-unit equivalence check.

usage: equiv_units.py NETLIST TOP GLUE_REF OUT_DIR UNIT..

GLUE_REF is the reference of the top written by gatesyn ref with the units as black boxes and
--boxes-by-parameters, whose .boxes file names the parameters of each box. Writes
OUT_DIR/glue/in/net.v (the netlist's top with each unit instance renamed to its box), one folder
OUT_DIR/JOB/in/net.v for each unit module of the netlist, and OUT_DIR/jobs.tsv with the job, the
netlist module, the unit, its parameters and its instances.
"""
import re
import sys
from pathlib import Path

INSTANCE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+\s|[A-Za-z_][\w$\[\].]*)\s*\($")
BOX = re.compile(r"^// (\S+): (\w+) #\((.*)\)\s*$")
PARAM = re.compile(r"\.(\w+)\((\d+)'s?([bdh])([0-9a-fA-F_xz]+)\)")


def modules(path):
    """module name -> list of lines, for a structural netlist"""
    found = {}
    name = None
    for line in path.read_text().splitlines(keepends=True):
        if name is None:
            m = re.match(r"^module\s+(\\\S+|[\w$]+)\s*[(;]", line)
            if m:
                name = m.group(1)
                found[name] = [line]
        else:
            found[name].append(line)
            if line.strip() == "endmodule":
                name = None
    if name is not None:
        sys.exit(f"equiv_units: module {name} of {path} has no endmodule")
    return found


def instances(lines, known):
    """instance name -> module, for instances of the given modules"""
    found = {}
    for line in lines:
        m = INSTANCE.match(line.rstrip("\n"))
        if m and m.group(1) in known:
            found[m.group(2).strip()] = m.group(1)
    return found


def unit_of(module, units):
    base = re.sub(r"(__[0-9a-f]+)?(\$\w+)?$", "", module)
    return base if base in units else None


def boxes(path):
    """box name -> (module, {parameter: value})"""
    found = {}
    for line in path.read_text().splitlines():
        m = BOX.match(line)
        if not m:
            continue
        params = {}
        for name, _, radix, digits in PARAM.findall(m.group(3)):
            params[name] = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[radix])
        found[m.group(1)] = (m.group(2), params)
    return found


def closure(name, netlist):
    """the module and every netlist module below it"""
    order = [name]
    for mod in order:
        for child in instances(netlist[mod], netlist).values():
            if child not in order:
                order.append(child)
    return order


def main():
    if len(sys.argv) < 6:
        sys.exit(__doc__)
    netlist_path, top, ref_path, out = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3]), Path(sys.argv[4])
    units = set(sys.argv[5:])
    netlist = modules(netlist_path)
    if top not in netlist:
        sys.exit(f"equiv_units: no module {top} in {netlist_path}")
    ref = modules(ref_path)
    box_params = boxes(Path(str(ref_path) + ".boxes"))

    # unit instances in the netlist and in the reference, matched by instance name
    net_insts = {i: m for i, m in instances(netlist[top], netlist).items() if unit_of(m, units)}
    ref_insts = instances(ref[top], box_params)
    missing = sorted(set(ref_insts) ^ set(net_insts))
    if missing:
        sys.exit("equiv_units: unit instances in only one of netlist and reference: " + ", ".join(missing))
    for inst, box in ref_insts.items():
        if box_params[box][0] != unit_of(net_insts[inst], units):
            sys.exit(f"equiv_units: {inst} is {net_insts[inst]} in the netlist, {box} in the reference")
    seen = {unit_of(m, units) for m in net_insts.values()}
    if seen != units:
        sys.exit("equiv_units: units without an instance in the top: " + ", ".join(sorted(units - seen)))

    # glue: the top alone, each unit instance renamed to its box
    glue = []
    for line in netlist[top]:
        m = INSTANCE.match(line.rstrip("\n"))
        if m and m.group(2).strip() in ref_insts:
            line = line.replace(m.group(1), ref_insts[m.group(2).strip()], 1)
        glue.append(line)
    (out / "glue" / "in").mkdir(parents=True, exist_ok=True)
    (out / "glue" / "in" / "net.v").write_text("".join(glue))

    # one job for each netlist module and parameter set, its own module renamed to the unit
    jobs = {}
    for inst in sorted(net_insts):
        module = net_insts[inst]
        params = box_params[ref_insts[inst]][1]
        key = (module, tuple(sorted(params.items())))
        jobs.setdefault(key, []).append(inst)
    rows = []
    for (module, params), insts in sorted(jobs.items()):
        unit = unit_of(module, units)
        name = re.sub(r"[^\w]", "_", module)
        if any(r[0] == name for r in rows):
            name += f"_{len(rows)}"
        folder = out / name / "in"
        folder.mkdir(parents=True, exist_ok=True)
        text = []
        for mod in closure(module, netlist):
            lines = list(netlist[mod])
            if mod == module:
                lines[0] = lines[0].replace(module, unit, 1)
            text.extend(lines)
        (folder / "net.v").write_text("".join(text))
        plist = " ".join(f"{k}={v}" for k, v in params)
        rows.append((name, module, unit, plist, ",".join(insts)))
    with open(out / "jobs.tsv", "w") as tsv:
        for row in rows:
            tsv.write("\t".join(row) + "\n")


if __name__ == "__main__":
    main()
