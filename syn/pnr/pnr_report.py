#!/usr/bin/env python3
"""Summary of a layout run: slack at each corner, DRC and antenna counts, area, power."""
import json
import re
import sys
from pathlib import Path

ROW = re.compile(r"^(\S+) .*\s(-?\d+(?:\.\d+)?) \((MET|VIOLATED)\)\s*$")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"no report {path}")
    return path.read_text(errors="replace")


def sections(text):
    found = {}
    name = None
    for line in text.splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            found[name] = []
        elif name is not None:
            found[name].append(line)
    if "end" not in found:
        raise Missing("6_corners.rpt is cut short (no end section)")
    return found


def section(found, name):
    if name not in found:
        raise Missing(f"6_corners.rpt has no section '{name}'")
    return found[name]


def endpoint_slacks(lines, title):
    rows = [ROW.match(line) for line in lines]
    rows = [(m.group(1), float(m.group(2)), m.group(3)) for m in rows if m]
    if not rows:
        raise Missing(f"no endpoint rows in section '{title}'")
    return rows


def last_count(text, pattern, what):
    counts = re.findall(pattern, text)
    if not counts:
        raise Missing(f"no {what} line")
    return int(counts[-1])


def unrouted_nets(path):
    """Nets of the final DEF with two or more connections and no wiring."""
    if not path.is_file():
        raise Missing(f"no layout {path}")
    total = open_nets = 0
    in_nets = seen_end = False
    pins = 0
    wired = False
    with path.open(errors="replace") as f:
        for line in f:
            if not in_nets:
                if line.startswith("NETS "):
                    in_nets = True
                continue
            if line.startswith("END NETS"):
                seen_end = True
                break
            text = line.strip()
            if text.startswith("- "):
                pins, wired = 0, False
                total += 1
            if "+ ROUTED" in text or "+ FIXED" in text or "+ COVER" in text or "NEW " in text:
                wired = True
            if not wired:
                pins += text.count("( ")
            if text.endswith(";") and pins >= 2 and not wired:
                open_nets += 1
    if not seen_end:
        raise Missing(f"{path.name} has no complete NETS section")
    return total, open_nets


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py WORK_HOME DESIGN_NICKNAME")
    work, nick = Path(sys.argv[1]), sys.argv[2]
    reports = work / "reports" / "asap7" / nick / "base"
    logs = work / "logs" / "asap7" / nick / "base"
    failed = []
    try:
        found = sections(read(reports / "6_corners.rpt"))
        corners = [n.split()[1] for n in found if n.startswith("setup ") and "path" not in n]
        if sorted(corners) != ["BC", "WC"]:
            raise Missing(f"corners {corners}, expected WC and BC")
        for corner in ("WC", "BC"):
            for check in ("setup", "hold"):
                title = f"{check} {corner}"
                rows = endpoint_slacks(section(found, title), title)
                worst = min(rows, key=lambda r: r[1])
                shown = sum(1 for r in rows if r[2] == "VIOLATED")
                verdict = "met" if worst[1] >= 0 else "VIOLATED"
                print(f"{check:5} {corner}: worst slack {worst[1]:9.2f} ps at {worst[0]} ({verdict})")
                if worst[1] < 0:
                    failed.append(f"{check} at {corner}")
                    print(f"      {shown} violating endpoints among the {len(rows)} listed")
                    for name, slack, _ in sorted(rows, key=lambda r: r[1])[:5]:
                        print(f"      {slack:9.2f}  {name}")
            power = [l for l in section(found, f"power {corner}") if l.startswith("Total")]
            if not power:
                raise Missing(f"no total in section 'power {corner}'")
            print(f"power {corner}: {float(power[0].split()[4]) * 1e3:.1f} mW")
        area = " ".join(section(found, "area"))
        match = re.search(r"Design area (\S+) um\^2 (\S+)% utilization", area)
        if not match:
            raise Missing("no design area line")
        metrics = json.loads(read(logs / "6_report.json"))
        if "finish__design__die__area" not in metrics:
            raise Missing("6_report.json has no die area")
        print(f"area: {float(match.group(1)):.0f} um2 of cells and macros, utilisation {match.group(2)} %,"
              f" die {metrics['finish__design__die__area']:.0f} um2")

        route_log = read(logs / "5_2_route.log")
        read(reports / "5_route_drc.rpt")
        drc = last_count(route_log, r"Number of violations = (\d+)", "router violation count")
        print(f"drc: {drc} violations after detailed routing")
        if drc:
            failed.append("drc")
        nets, open_nets = unrouted_nets(work / "results" / "asap7" / nick / "base" / "6_final.def")
        print(f"routing: {open_nets} of {nets} nets with two or more connections unwired")
        if open_nets:
            failed.append("unrouted nets")
        antenna = last_count(route_log, r"Found (\d+) net violations", "antenna check")
        print(f"antenna: {antenna} nets violating")
        if antenna:
            failed.append("antenna")
    except Missing as err:
        print(f"pnr-report: {err}")
        sys.exit(1)
    if failed:
        print("pnr-report: missed: " + ", ".join(failed))
        sys.exit(1)
    print("pnr-report: every target met")


if __name__ == "__main__":
    main()
