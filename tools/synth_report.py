#!/usr/bin/env python3
"""Summary of a synth_top.sh log: cells, area, slack and the worst paths by unit."""
import re
import sys
from collections import OrderedDict

SECTIONS = ["results", "area", "cells", "worst slack", "endpoints", "paths", "estimate"]
WORST = 20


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


def main():
    log, top = sys.argv[1], sys.argv[2]
    sources = sys.argv[3:]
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
    return 0


if __name__ == "__main__":
    sys.exit(main())
