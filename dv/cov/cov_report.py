#!/usr/bin/env python3
"""Summarize merged Verilator coverage of rtl/ and the testbench's covergroups.

Line coverage: every source line of an rtl/ file that lies in a Verilator line block or branch
arm counts once, and is hit when at least one point that holds it has a non-zero count.
Branch coverage: every arm that Verilator instruments is one branch, hit when its count is
non-zero. The arms are its branch points (if and else arms, both sides of ?:) and the line points
that it names after an if, else, else-if or case item. Points of several builds and instances are added up by
file, line, column and kind. Covergroup bins are added up by name over builds and instances. A
bin, line or branch that no test hits needs an answer, which says why it cannot be reached, and
an answer that matches a bin, line or branch that a test hits is wrong. Exit status 1 when a
figure is below its target, an input is missing, a line cannot be parsed, an exclusion or an
answer matches no point or bin, or a bin or point and its answers disagree.
"""

import argparse
import os
import re
import sys
from collections import defaultdict

LINE_MIN = 90.0
BRANCH_MIN = 90.0
UNIT_MIN = 80.0
ARM_KINDS = ("if", "else", "elsif", "case")


def parse_dat(path, problems):
    """Return the points of one coverage file as dicts of its keys, with 'count'."""
    points = []
    if not os.path.isfile(path):
        problems.append(f"missing coverage file {path}")
        return points
    with open(path, encoding="utf-8", errors="replace") as fh:
        for number, raw in enumerate(fh, 1):
            line = raw.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            m = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not m:
                problems.append(f"{path}:{number}: cannot parse: {line[:80]!r}")
                continue
            keys = {}
            for field in m.group(1).split("\x01"):
                if not field:
                    continue
                if "\x02" not in field:
                    problems.append(f"{path}:{number}: field without value: {field[:40]!r}")
                    continue
                k, v = field.split("\x02", 1)
                keys[k] = v
            keys["count"] = int(m.group(2))
            points.append(keys)
    return points


def line_set(text):
    out = set()
    for part in text.split(","):
        if not part:
            continue
        if "-" in part:
            a, b = part.split("-", 1)
            out.update(range(int(a), int(b) + 1))
        else:
            out.add(int(part))
    return out


def rel_rtl(path, root):
    full = os.path.normpath(os.path.join(root, path)) if not os.path.isabs(path) else path
    rel = os.path.relpath(full, root)
    return rel if rel.startswith("rtl" + os.sep) else None


def read_exclusions(path, problems):
    """Rows: file, line, kind (line, branch, branch:ARM for one arm, or both), reason."""
    rows = []
    if not os.path.isfile(path):
        problems.append(f"missing exclusion file {path}")
        return rows
    with open(path, encoding="utf-8") as fh:
        for number, raw in enumerate(fh, 1):
            text = raw.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            cols = text.split("\t")
            kind_ok = cols[2] in ("line", "branch", "both") or cols[2].startswith("branch:") if len(cols) == 4 else False
            if len(cols) != 4 or not kind_ok or not cols[3].strip():
                problems.append(f"{path}:{number}: expected file, line, kind, reason: {text!r}")
                continue
            try:
                lines = line_set(cols[1])
            except ValueError:
                problems.append(f"{path}:{number}: bad line field {cols[1]!r}")
                continue
            rows.append((os.path.normpath(cols[0]), lines, cols[2], cols[3].strip()))
    return rows


def bin_pattern(text):
    """Regular expression of a bin pattern: * stands for any text, {a,b} for a or b."""
    out = []
    i = 0
    while i < len(text):
        c = text[i]
        if c == "*":
            out.append(".*")
        elif c == "{":
            j = text.find("}", i)
            if j < 0:
                raise ValueError("unclosed {")
            out.append("(?:" + "|".join(re.escape(a) for a in text[i + 1:j].split(",")) + ")")
            i = j
        else:
            out.append(re.escape(c))
        i += 1
    return re.compile("".join(out) + "$")


def read_answers(path, problems):
    """Rows: bin pattern (covergroup.point.bin, see bin_pattern), answer, and the row's place."""
    rows = []
    if not os.path.isfile(path):
        problems.append(f"missing answer file {path}")
        return rows
    with open(path, encoding="utf-8") as fh:
        for number, raw in enumerate(fh, 1):
            text = raw.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            cols = text.split("\t")
            if len(cols) != 2 or not cols[1].strip():
                problems.append(f"{path}:{number}: expected pattern, answer: {text!r}")
                continue
            try:
                pattern = bin_pattern(cols[0])
            except ValueError as err:
                problems.append(f"{path}:{number}: bad pattern {cols[0]!r}: {err}")
                continue
            rows.append((pattern, cols[1].strip(), f"{path}:{number}"))
    return rows


def read_corners(path, problems):
    """Rows: bin name, test whose own run must hit it."""
    rows = []
    if not os.path.isfile(path):
        problems.append(f"missing corner-case file {path}")
        return rows
    with open(path, encoding="utf-8") as fh:
        for number, raw in enumerate(fh, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            cols = text.split()
            if len(cols) != 2:
                problems.append(f"{path}:{number}: expected bin, test: {text!r}")
                continue
            rows.append((cols[0], cols[1]))
    return rows


def bins_of(points):
    counts = defaultdict(int)
    for p in points:
        if p.get("page", "").startswith("v_covergroup/"):
            counts[p["h"]] += p["count"]
    return counts


def pct(hit, total):
    """Percentage cut to one decimal, so that 100.0 means every point."""
    return int(1000 * hit / total) / 10 if total else 100.0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--merged", required=True, help="merged coverage file")
    ap.add_argument("--root", default=".", help="repository root")
    ap.add_argument("--filelist", required=True, help="rtl file list whose units must appear")
    ap.add_argument("--exclusions", required=True)
    ap.add_argument("--answers", required=True, help="answers for bins that no test hits")
    ap.add_argument("--corners", help="corner-case bins and their tests")
    ap.add_argument("--unreached", help="answers for lines and branches that no test reaches, "
                    "in the columns of the exclusions")
    ap.add_argument("--test-dir", help="folder of per-test coverage files, NAME.dat")
    ap.add_argument("--report", required=True)
    ap.add_argument("--no-bins", action="store_true", help="line and branch figures only")
    ap.add_argument("--not-run", default="", help="tests that this subset leaves out, by name")
    ap.add_argument("--not-built", default="",
                    help="rtl files whose procedural blocks this subset's builds do not elaborate")
    ap.add_argument("--bins-listed-only", action="store_true",
                    help="a subset run: list unhit bins and unreached points, do not fail "
                    "on unanswered ones")
    args = ap.parse_args()

    root = os.path.abspath(args.root)
    problems = []
    points = parse_dat(args.merged, problems)
    excl = read_exclusions(args.exclusions, problems)

    # units named by the file list
    units = []
    flist = os.path.join(root, args.filelist)
    if not os.path.isfile(flist):
        problems.append(f"missing file list {args.filelist}")
    else:
        base = os.path.dirname(args.filelist)
        with open(flist, encoding="utf-8") as fh:
            for raw in fh:
                name = raw.strip()
                if name and not name.startswith(("+", "-", "#", "//")):
                    units.append(os.path.normpath(os.path.join(base, name)))

    # points of rtl/ summed over builds and instances
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(int)
    for p in points:
        page = p.get("page", "")
        if not (page.startswith("v_line/") or page.startswith("v_branch/")):
            continue
        rel = rel_rtl(p.get("f", ""), root)
        if rel is None:
            continue
        try:
            held = line_set(p.get("S", "")) or {int(p["l"])}
        except (KeyError, ValueError):
            problems.append(f"point without usable lines: {p}")
            continue
        for ln in held:
            lines[rel][ln] += p["count"]
        # Verilator files some arms as line points named after their statement
        if page.startswith("v_branch/") or p.get("o", "") in ARM_KINDS:
            branches[(rel, int(p["l"]), p.get("n", ""), p.get("o", ""))] += p["count"]

    # a row that matches no point names a line that has moved, and fails the check
    excl_used = [False] * len(excl)

    # a row of the exclusions or of the unreached answers: file, lines, and line, branch, both or
    # one branch arm
    def row_matches(row, rel, ln, kind, arm):
        f, ls, k, _ = row
        return f == rel and ln in ls and (k == kind or k == "both" or
                                           (arm is not None and k == f"branch:{arm}"))

    def excluded(rel, ln, kind, arm=None):
        for i, row in enumerate(excl):
            if row_matches(row, rel, ln, kind, arm):
                excl_used[i] = True
                return True
        return False

    for f, ls, k, _ in excl:
        if f not in lines:
            problems.append(f"exclusion names {f}, which has no coverage points")

    not_built = {os.path.normpath(f) for f in args.not_built.split()}
    unbuilt = []
    table = []
    tot = [0, 0, 0, 0, 0, 0]
    missed = []
    structural = []
    for unit in sorted(set(units) | set(lines)):
        if unit not in lines:
            # a file of continuous assignments and instances has no line or branch points
            try:
                with open(os.path.join(root, unit), encoding="utf-8") as fh:
                    text = fh.read()
            except OSError:
                problems.append(f"{unit}: cannot be read")
                continue
            if unit in not_built:
                unbuilt.append(unit)
            elif re.search(r"^\s*(always|initial|function|task)\b", text, re.M):
                problems.append(f"{unit}: no coverage points in the merged data")
            else:
                structural.append(unit)
            continue
        l_tot = l_hit = l_ex = 0
        for ln, c in sorted(lines[unit].items()):
            if excluded(unit, ln, "line"):
                l_ex += 1
                continue
            l_tot += 1
            if c:
                l_hit += 1
            else:
                missed.append((unit, ln, "line", None, f"{unit}:{ln}: line"))
        b_tot = b_hit = b_ex = 0
        for (f, ln, col, kind), c in sorted(branches.items()):
            if f != unit:
                continue
            if excluded(unit, ln, "branch", kind):
                b_ex += 1
                continue
            b_tot += 1
            if c:
                b_hit += 1
            else:
                missed.append((unit, ln, "branch", kind, f"{unit}:{ln}: branch {kind} (column {col})"))
        table.append((unit, l_hit, l_tot, l_ex, b_hit, b_tot, b_ex))
        for i, v in enumerate((l_hit, l_tot, l_ex, b_hit, b_tot, b_ex)):
            tot[i] += v

    for used, (f, ls, k, _) in zip(excl_used, excl):
        if not used and f in lines:
            problems.append(f"exclusion {f} lines {min(ls)}-{max(ls)} ({k}) matches no coverage point")

    out = []
    fails = []
    out.append("rtl line and branch coverage")
    out.append(f"{'unit':32} {'lines':>13} {'%':>6} {'excl':>5} {'branches':>13} {'%':>6} {'excl':>5}")
    for unit, lh, lt, lx, bh, bt, bx in table:
        lp, bp = pct(lh, lt), pct(bh, bt)
        flag = ""
        if lp < UNIT_MIN or bp < UNIT_MIN:
            flag = "  below unit target"
            fails.append(f"{unit}: lines {lp:.1f} %, branches {bp:.1f} %, unit target {UNIT_MIN} %")
        out.append(f"{unit:32} {lh:6}/{lt:<6} {lp:6.1f} {lx:5} {bh:6}/{bt:<6} {bp:6.1f} {bx:5}{flag}")
    lp, bp = pct(tot[0], tot[1]), pct(tot[3], tot[4])
    out.append(f"{'rtl/ total':32} {tot[0]:6}/{tot[1]:<6} {lp:6.1f} {tot[2]:5} "
               f"{tot[3]:6}/{tot[4]:<6} {bp:6.1f} {tot[5]:5}")
    if lp < LINE_MIN:
        fails.append(f"rtl/ lines {lp:.1f} % below {LINE_MIN} %")
    if bp < BRANCH_MIN:
        fails.append(f"rtl/ branches {bp:.1f} % below {BRANCH_MIN} %")
    for unit in structural:
        out.append(f"{unit:32} continuous assignments and instances only, no line or branch points")
    for unit in unbuilt:
        out.append(f"{unit:32} procedural blocks not elaborated in this subset's builds, not counted")
    out.append("")
    out.append(f"lines and branches no test reached, not excluded: {len(missed)}")
    reasons = read_exclusions(args.unreached, problems) if args.unreached else []
    no_reason = 0
    for unit, ln, kind, arm, text in missed:
        reason = next((row[3] for row in reasons if row_matches(row, unit, ln, kind, arm)), None)
        if reason is None:
            no_reason += 1
            reason = "NO ANSWER"
        out.append(f"  {text}: {reason}")
    if no_reason and args.bins_listed_only:
        out.append(f"{no_reason} unreached points have no answer; this subset lists them and does not check them")
    elif no_reason and args.unreached:
        fails.append(f"{no_reason} unreached points have no answer in {args.unreached}")

    # An answer says that its points cannot be reached, so a point that a test reaches proves it
    # wrong, and an answer that matches no point names a line that has moved. Excluded points are
    # left to their exclusions.
    answered_reached = []
    for f, ls, k, _ in reasons:
        if f not in lines:
            if f not in not_built:
                problems.append(f"unreached answer names {f}, which has no coverage points")
            continue
        matched = []
        for ln in sorted(ls):
            if ln in lines[f] and row_matches((f, ls, k, ""), f, ln, "line", None) and \
                    not excluded(f, ln, "line"):
                matched.append((f"{f}:{ln}: line", lines[f][ln]))
        for (bf, ln, col, arm), c in sorted(branches.items()):
            if bf == f and row_matches((f, ls, k, ""), f, ln, "branch", arm) and \
                    not excluded(f, ln, "branch", arm):
                matched.append((f"{f}:{ln}: branch {arm} (column {col})", c))
        if not matched:
            problems.append(f"unreached answer {f} lines {min(ls)}-{max(ls)} ({k}) matches no coverage point")
        answered_reached += [(text, c) for text, c in matched if c]
    out.append("")
    out.append(f"unreached answers that match a point a test reaches: {len(answered_reached)}")
    for text, c in answered_reached:
        out.append(f"  {text} reached {c} times")
    if answered_reached:
        fails.append(f"{len(answered_reached)} reached points match an answer in {args.unreached}")

    if not args.no_bins:
        answers = read_answers(args.answers, problems)
        counts = bins_of(points)
        if not counts:
            problems.append("no covergroup bins in the merged data")
        unhit = sorted(b for b, c in counts.items() if c == 0)
        hit = len(counts) - len(unhit)
        out.append("")
        out.append(f"covergroup bins: {hit} of {len(counts)} hit")
        groups = defaultdict(lambda: [0, 0])
        for b, c in counts.items():
            g = b.rsplit(".", 1)[0]
            groups[g][1] += 1
            if c:
                groups[g][0] += 1
        for g in sorted(groups):
            out.append(f"  {g:40} {groups[g][0]:5}/{groups[g][1]:<5}")
        out.append("")
        out.append(f"bins no test hits: {len(unhit)}")
        unanswered = 0
        for b in unhit:
            answer = next((a for pat, a, _ in answers if pat.match(b)), None)
            if answer is None:
                unanswered += 1
                answer = "NO ANSWER"
            out.append(f"  {b}: {answer}")
        if unanswered and args.bins_listed_only:
            out.append(f"{unanswered} unhit bins have no answer; this subset lists them and does not check them")
        elif unanswered:
            fails.append(f"{unanswered} unhit bins have no answer in {args.answers}")

        # an answer that matches no bin names a bin that has gone or been renamed; a subset's
        # builds may lack bins of the others, so there it is listed only
        stale = [where for pat, _, where in answers if not any(pat.match(b) for b in counts)]
        out.append("")
        out.append(f"answers that match no bin: {len(stale)}")
        for where in stale:
            out.append(f"  {where}")
        if stale and args.bins_listed_only:
            out.append("this subset lists them and does not check them")
        elif stale:
            fails.append(f"{len(stale)} answers in {args.answers} match no bin")

        # an answer says why its bins cannot be reached, so a hit bin proves it wrong
        answered_hit = []
        for b in sorted(b for b, c in counts.items() if c):
            for pat, _, where in answers:
                if pat.match(b):
                    answered_hit.append((where, b, counts[b]))
        out.append("")
        out.append(f"answers that match a bin a test hits: {len(answered_hit)}")
        for where, b, c in answered_hit:
            out.append(f"  {where}: {b} hit {c} times")
        if answered_hit:
            fails.append(f"{len(answered_hit)} hit bins match an answer in {args.answers}")

        if args.corners:
            out.append("")
            out.append("corner cases, each in the run of its own test")
            left_out = set(args.not_run.split())
            for name, test in read_corners(args.corners, problems):
                path = os.path.join(args.test_dir or ".", f"{test}.dat")
                if test in left_out:
                    out.append(f"  {name:48} {test:20} not run in this subset, not checked")
                    continue
                own = bins_of(parse_dat(path, problems)) if os.path.isfile(path) else None
                if own is None:
                    status = "no run"
                    fails.append(f"corner {name}: no coverage file of test {test}")
                elif name not in own:
                    status = "bin missing"
                    fails.append(f"corner {name}: bin not in the coverage of test {test}")
                elif own[name] == 0:
                    status = "not hit"
                    fails.append(f"corner {name}: not hit in test {test}")
                else:
                    status = f"hit {own[name]} times"
                out.append(f"  {name:48} {test:20} {status}")

    out.append("")
    for p in problems:
        out.append(f"ERROR {p}")
    for f in fails:
        out.append(f"FAIL {f}")
    verdict = "FAIL" if problems or fails else "PASS"
    out.append(f"coverage check: {verdict}")
    os.makedirs(os.path.dirname(os.path.abspath(args.report)), exist_ok=True)
    with open(args.report, "w", encoding="utf-8") as fh:
        fh.write("\n".join(out) + "\n")
    print("\n".join(out))
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
