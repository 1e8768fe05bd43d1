#!/usr/bin/env python3
"""Summary of a synth_top.sh log: cells, area, slack and the worst paths by unit."""
import re
import sys
from collections import OrderedDict

SECTIONS = ["results", "area", "cells", "worst slack", "endpoints", "paths", "estimate"]
WORST = 20

# The checker copy feeds the comparator alone, so synthesis drops the registers of outputs that
# only the primary's consumers read (the raw word at the slow exit) and may share others, and the
# checker keeps fewer flops than its primary. A copy merged into the primary keeps almost none.
CHECKER_FLOOR = 0.5
LANE_REGS = ["valid", "code", "fold"]
CELL_LINE = re.compile(r"^  ([A-Za-z_][\w$]*) (\\\S+|[A-Za-z_][\w$]*)\s+\($")
COPY_NAME = re.compile(r"g_lane\[(\d+)\]\.u_(dec|chk|cmp)\.")
LANE_REG_NAME = re.compile(r"u_xbar\.ln_(chk_)?(%s)_q\[" % "|".join(LANE_REGS))


def skip_parens(text, pos):
    depth = 0
    while pos < len(text):
        if text[pos] == "(":
            depth += 1
        elif text[pos] == ")":
            depth -= 1
            if depth == 0:
                return pos + 1
        pos += 1
    return pos


def instances(text):
    """instance name -> module for every sk_ module instantiated in a module text"""
    found = {}
    for m in re.finditer(r"\b(sk_\w+)\s*(#\s*\()?", text):
        pos = m.end()
        if m.group(2):
            pos = skip_parens(text, m.end() - 1)
        inst = re.match(r"\s*(u_\w+)\s*\(", text[pos:])
        if inst:
            found[inst.group(1)] = m.group(1)
    return found


def module_texts(sources):
    texts = {}
    for src in sources:
        try:
            body = open(src, encoding="utf-8").read()
        except OSError:
            continue
        body = re.sub(r"//[^\n]*", "", body)
        for m in re.finditer(r"\bmodule\s+(\w+)(.*?)\bendmodule\b", body, re.S):
            texts[m.group(1)] = m.group(2)
    return texts


def unit_of(name, top, insts):
    """module chain of a flattened cell name, generate scopes left out"""
    path = name.split("/")[0]
    path = re.sub(r"\$.*$", "", path)
    if "." not in path:
        return "ports" if "$" not in name else top
    chain = [top]
    for part in path.split(".")[:-1]:
        part = re.sub(r"\[.*$", "", part)
        if not part.startswith("u_"):
            continue
        sub = insts.get(chain[-1], {}).get(part)
        if sub is None:
            chain.append(part)
            break
        chain.append(sub)
    return "/".join(chain[1:]) if len(chain) > 1 else top


def netlist_cells(path, top):
    """(cell type, hierarchical name) of every leaf cell, and the paths of the kept modules"""
    modules = {}
    cells = None
    with open(path, encoding="utf-8", errors="replace") as netlist:
        for line in netlist:
            if line.startswith("module "):
                cells = modules.setdefault(re.match(r"module ([^\s(]+)", line).group(1), [])
            elif cells is not None and line.startswith("  ") and line.endswith("(\n"):
                m = CELL_LINE.match(line.rstrip("\n"))
                if m:
                    cells.append((m.group(1), m.group(2).lstrip("\\")))

    def walk(module, prefix):
        for kind, name in modules[module]:
            if kind in modules:
                kept.add(prefix + name)
                yield from walk(kind, prefix + name + ".")
            else:
                yield kind, prefix + name

    kept = set()
    if top not in modules:
        return None, kept
    return list(walk(top, "")), kept


def decoder_copies(netlist, top, results):
    """flops of the decoder copies and of their lane input registers; returns the failures"""
    leaves, kept = netlist_cells(netlist, top)
    if leaves is None:
        return ["module %s not found in %s" % (top, netlist)]
    copies = {}
    lane_regs = {}
    flops = 0
    for kind, name in leaves:
        flop = kind.startswith("DFF")
        flops += flop
        m = COPY_NAME.match(name)
        if m:
            entry = copies.setdefault((int(m.group(1)), m.group(2)), [0, 0])
            entry[0] += 1
            entry[1] += flop
        m = LANE_REG_NAME.match(name)
        if m and flop:
            key = (m.group(2), bool(m.group(1)))
            lane_regs[key] = lane_regs.get(key, 0) + 1

    failures = []
    if str(len(leaves)) != results.get("cells") or str(flops) != results.get("registers"):
        failures.append("netlist holds %d cells and %d flops, the log %s and %s" % (
            len(leaves), flops, results.get("cells", "?"), results.get("registers", "?")))
    lanes = sorted({lane for lane, _ in copies})
    if not lanes:
        failures.append("no decoder lane found (g_lane[*].u_dec, u_chk, u_cmp)")
    # logic cells carry names only inside kept modules, so a flat copy is given by its flops
    print("decoder copies by lane: flops, and cells of a copy kept as a module")
    for lane in lanes:
        found = {copy: copies.get((lane, copy), [0, 0]) for copy in ("dec", "chk", "cmp")}
        sizes = []
        for copy, label in (("dec", "primary"), ("chk", "checker"), ("cmp", "comparator")):
            if "g_lane[%d].u_%s" % (lane, copy) in kept:
                sizes.append("%s %d flops in %d cells" % (label, found[copy][1], found[copy][0]))
            else:
                sizes.append("%s %d flops" % (label, found[copy][1]))
        print("  lane %d: %s" % (lane, ", ".join(sizes)))
        primary, checker = found["dec"][1], found["chk"][1]
        if primary == 0 or checker == 0 or found["cmp"][1] == 0:
            failures.append("lane %d lacks a copy or the comparator" % lane)
        elif checker < CHECKER_FLOOR * primary:
            failures.append("lane %d checker copy has %d flops, under %.0f %% of the primary's %d" % (
                lane, checker, 100 * CHECKER_FLOOR, primary))
    counts = ", ".join("%s %d and %d" % (reg, lane_regs.get((reg, False), 0),
                                         lane_regs.get((reg, True), 0)) for reg in LANE_REGS)
    print("  lane input registers of the primary and the checker: " + counts)
    for reg in LANE_REGS:
        primary, checker = lane_regs.get((reg, False), 0), lane_regs.get((reg, True), 0)
        if primary == 0 or checker < primary:
            failures.append("checker input register ln_chk_%s_q has %d flops, the primary's %d" % (
                reg, checker, primary))
    return failures


def main():
    args = sys.argv[1:]
    netlist = None
    if args[:1] == ["--netlist"]:
        netlist, args = args[1], args[2:]
    log, top = args[0], args[1]
    sources = args[2:]
    lines = open(log, encoding="utf-8", errors="replace").read().splitlines()

    sections = OrderedDict()
    current = None
    for line in lines:
        head = re.match(r"^== (.*)$", line)
        if head:
            current = head.group(1)
            sections[current] = []
        elif current is not None:
            sections[current].append(line)
    missing = [s for s in SECTIONS if not sections.get(s)]
    estimate = [l for l in lines if "[FLOW-040]" in l]
    latest = [l for l in lines if "[FLOW-046]" in l]
    if not estimate:
        missing.append("layout estimate (FLOW-040)")
    if missing:
        print("report sections missing: " + ", ".join(missing))
        return 1

    results = dict()
    for line in sections["results"]:
        parts = line.rsplit(" ", 1)
        if len(parts) == 2:
            results[parts[0]] = parts[1]
    macros = {}
    for line in sections["cells"]:
        m = re.match(r"\s*(\d+)\s+([\d.]+)\s+(fake\w+)", line)
        if m:
            macros[m.group(3)] = (int(m.group(1)), float(m.group(2)))

    texts = module_texts(sources)
    insts = {mod: instances(text) for mod, text in texts.items()}
    ends = []
    for line in sections["endpoints"]:
        m = re.match(r"Endpoint (\S+), slack (\S+), from (\S+)", line)
        if m:
            ends.append((m.group(1), float(m.group(2)), m.group(3)))
    if not ends:
        print("report sections missing: endpoints are empty")
        return 1

    print("cells %s, registers %s, area %s um2" % (
        results.get("cells", "?"), results.get("registers", "?"), results.get("area", "?")))
    for name, (count, area) in sorted(macros.items()):
        print("  macros %s: %d, area %.1f um2" % (name, count, area))
    print("worst setup slack %s ps, total negative slack %s ps" % (
        results.get("worst slack", "?"), results.get("total negative slack", "?")))
    print("  (ideal clock, wires by fan-out, before repair)")
    print("layout estimate: " + estimate[-1].split("] ", 1)[-1])
    if latest:
        print("  " + latest[-1].split("] ", 1)[-1].split(";")[0])
    failing = sum(1 for e in ends if e[1] < 0)
    more = "+" if failing == len(ends) else ""
    print("failing endpoints %d%s" % (failing, more))

    groups = OrderedDict()
    for end, slack, start in ends[:WORST]:
        key = (unit_of(start, top, insts), unit_of(end, top, insts))
        groups.setdefault(key, []).append((slack, start, end))
    print("the %d worst endpoints by unit (start unit -> end unit)" % min(WORST, len(ends)))
    for (su, eu), paths in groups.items():
        worst = min(p[0] for p in paths)
        print("  %s -> %s: %d endpoints, worst %.1f ps" % (su, eu, len(paths), worst))
        for slack, start, end in paths:
            print("    %8.1f  %s -> %s" % (slack, start.split("/")[0], end.split("/")[0]))

    paths = []
    for line in sections["estimate"]:
        m = re.match(r"Path from (\S+) to (\S+): .*slack (\S+)", line)
        if m:
            paths.append((float(m.group(3)), m.group(1), m.group(2)))
    print("worst paths of the layout estimate")
    for slack, start, end in sorted(paths)[:5]:
        print("  %8.1f  %s -> %s: %s -> %s" % (
            slack, unit_of(start, top, insts), unit_of(end, top, insts),
            start.split("/")[0], end.split("/")[0]))

    if netlist is None:
        print("decoder copies not checked: no netlist given")
        return 1
    failures = decoder_copies(netlist, top, results)
    for failure in failures:
        print("decoder copies: " + failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
