#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs) against the tests of each unit."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]

# fixed operator list: (name, kind, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", "control", r"==", "!="),
    ("ne-to-eq", "control", r"!=", "=="),
    ("and-to-or", "control", r"&&", "||"),
    ("or-to-and", "control", r"\|\|", "&&"),
    ("negate-if", "control", r"\bif \((.*)\)", r"if (!(\1))"),
    ("lt-to-le", "control", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", "control", r">=", ">"),
    ("true-to-false", "control", r"1'b1", "1'b0"),
    ("false-to-true", "control", r"1'b0", "1'b1"),
    ("xor-to-or", "data", r"(?<!\^)\^(?!\^)", "|"),
    ("bitand-to-bitor", "data", r"(?<![&])&(?![&])", "|"),
    ("plus-to-minus", "data", r"(?<!\+)\+(?![+:])", "-"),
    ("drop-invert", "data", r"~(?=[A-Za-z_(])", ""),
    ("index-shift", "data", r"\[(\w+) \+: ", r"[\1 + 1 +: "),
]

SKIP = re.compile(r"^\s*(//|/\*|\*|`|module|endmodule|input|output|inout|parameter|localparam|"
                  r"wire|reg|integer|genvar|function|endfunction|task|endtask|begin|end\b|else\b|"
                  r"generate|endgenerate|case|endcase|default|for\b|\))")

# a generate condition is decided from parameters at elaboration, so it is not drawn
GENERATE_IF = re.compile(r"\bbegin\s*:\s*g_")


def load():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as f:
        return [r for r in csv.DictReader((l for l in f if not l.startswith("#")), delimiter="\t")]


def save(rows):
    with open(TABLE, "w") as f:
        f.write("# deliberate test bugs: each row is one planted fault, applied only to a copy of rtl/\n")
        w = csv.DictWriter(f, FIELDS, delimiter="\t", lineterminator="\n")
        w.writeheader()
        for r in rows:
            w.writerow({k: r[k] for k in FIELDS})


def candidates(path):
    out = []
    with open(os.path.join(ROOT, path)) as f:
        source = f.readlines()
    # a row follows its line by text, so a line whose text repeats in the file is not drawn
    seen = {}
    for text in source:
        seen[text.strip()] = seen.get(text.strip(), 0) + 1
    for n, text in enumerate(source, 1):
        if SKIP.match(text) or not text.strip() or seen[text.strip()] > 1:
            continue
        code = text.split("//")[0]
        if GENERATE_IF.search(code):
            continue
        ops = [op for op in OPERATORS if re.search(op[2], code)]
        if ops:
            out.append((n, text.rstrip("\n"), ops))
    return out


def draw(args):
    rows = load()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = []
    for path in args.files:
        pool += [(path, n, t, ops) for n, t, ops in candidates(path) if (path, str(n)) not in taken
                 and re.search(args.match, t.split("//")[0])]
    lines = "\n".join(f"{i}" for i in range(len(pool)))
    seed = subprocess.run(["bash", "-c", f"yes {args.seed} | head -c 65536"], capture_output=True).stdout
    with open(os.path.join(ROOT, "build", "shuf.seed"), "wb") as f:
        f.write(seed)
    order = subprocess.run(["shuf", "--random-source", os.path.join(ROOT, "build", "shuf.seed")],
                           input=lines, capture_output=True, text=True, check=True).stdout.split()
    want = {"control": args.control, "data": args.count - args.control}
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for i in order:
        if want["control"] + want["data"] == 0:
            break
        path, n, text, ops = pool[int(i)]
        for kind in ("control", "data"):
            fit = [op for op in ops if op[1] == kind]
            if want[kind] and fit:
                op = fit[n % len(fit)]
                new = re.sub(op[2], op[3], text.split("//")[0].rstrip(), count=1)
                rows.append(dict(id=str(next_id), unit=args.unit, file=path, line=str(n), kind=kind,
                                 operator=op[0], old=text.strip(), new=new.strip(), test=args.test))
                next_id += 1
                want[kind] -= 1
                break
    save(rows)
    print(f"table now has {len(rows)} rows")


def run_one(row):
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    rtl = os.path.join(work, "rtl")
    shutil.copytree(os.path.join(ROOT, "rtl"), rtl)
    target = os.path.join(work, row["file"])
    with open(target) as f:
        lines = f.readlines()
    # the row names its line by text; a line that moved is followed, a line that changed is gone
    n = int(row["line"]) - 1
    if n >= len(lines) or lines[n].strip() != row["old"]:
        same = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(same) != 1:
            return row, "GONE"
        n = same[0]
    indent = lines[n][: len(lines[n]) - len(lines[n].lstrip())]
    lines[n] = indent + row["new"] + "\n"
    with open(target, "w") as f:
        f.writelines(lines)
    env = dict(os.environ, LOG_DIR=os.path.join(work, "logs"))
    p = subprocess.run(["make", "-s", f"RTL={rtl}", f"BUILD={os.path.join(work, 'build')}", row["test"]],
                       cwd=ROOT, env=env, capture_output=True, text=True)
    logs = p.stdout + p.stderr
    for base, _, names in os.walk(work):
        for name in names:
            if name.endswith(".log"):
                with open(os.path.join(base, name), errors="replace") as f:
                    logs += f.read()
    # an equivalence target passes only on a proof that the copy equals rtl/; a failed or
    # undecided proof leaves the row surviving
    if row["test"].startswith("mut-equiv-"):
        return row, "EQUIVALENT" if p.returncode == 0 else "SURVIVED"
    if p.returncode == 0:
        return row, "SURVIVED"
    # a kill is a test that ran and failed: a simulator error at a time, a failed assertion,
    # the bench's own FAIL line or a proof's counterexample; anything else is a build failure,
    # and a proof that timed out or could not decide is not a kill
    if re.search(r"DONE \((UNKNOWN|TIMEOUT)", logs):
        return row, "UNDECIDED"
    if not re.search(r"Time: \d+|Assertion failed|^FAIL|DONE \(FAIL, rc=2\)", logs, re.M):
        return row, "NOBUILD"
    return row, "KILLED"


def run(args):
    rows = load()
    if args.only:
        rows = [r for r in rows if r["id"] in args.only.split(",")]
    if not rows:
        print("no mutants drawn")
        return 0
    # the proof rows are the longest, so they start first, then the rows of the targets named
    # long in their order, and the short rows fill the end
    rank = {target: n + 1 for n, target in enumerate(args.long.split())}
    order = sorted(rows, key=lambda r: 0 if "formal" in r["test"] else rank.get(r["test"], len(rank) + 1))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        done = dict((r["id"], res) for r, res in pool.map(run_one, order))
    results = [(r, done[r["id"]]) for r in rows]
    waived = set()
    waiver = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
    if os.path.exists(waiver):
        waived = {l.split("\t")[0] for l in open(waiver) if l.strip() and not l.startswith("#")}
    known = set()
    listed = os.path.join(ROOT, "dv", "known_issues.list")
    if os.path.exists(listed):
        known = {l.split()[0] for l in open(listed) if l.strip() and not l.startswith("#")}
    bad = 0
    for row, result in results:
        state = result
        if result == "SURVIVED" and row["id"] in waived:
            state = "WAIVED"
        verdict = "PASS" if state in ("KILLED", "WAIVED", "EQUIVALENT") else "FAIL"
        if verdict == "FAIL" and f"mutant-{row['id']}" in known:
            verdict = "XFAIL"
        print(f"TEST mutant-{row['id']} {verdict} "
              f"{state} {row['unit']} {row['file']}:{row['line']} {row['operator']}")
        bad += verdict == "FAIL"
    if len(waived) > 2:
        print("more than two waived mutants")
        bad += 1
    return 1 if bad else 0


def main():
    ap = argparse.ArgumentParser()
    sub = ap.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("unit")
    d.add_argument("test")
    d.add_argument("count", type=int)
    d.add_argument("--control", type=int, required=True)
    d.add_argument("--seed", default="sakaraha")
    d.add_argument("--match", default="", help="draw only lines whose code matches this pattern")
    d.add_argument("files", nargs="+")
    r = sub.add_parser("run")
    r.add_argument("--jobs", type=int, default=4)
    r.add_argument("--only", default="")
    r.add_argument("--long", default="", help="targets whose rows start right after the proof rows, in this order")
    args = ap.parse_args()
    if args.cmd == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
