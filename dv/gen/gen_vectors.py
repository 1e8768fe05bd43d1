# vector line, hex fields: data fold poison code err_stored err_fold status count data_out syndrome
"""codec vectors from galois: encode, flip, and the expected decode of every vector"""

import argparse
import itertools
import os
import sys

import numpy as np

from sk_bch_model import OUTCOME_NAMES, UNCORRECTABLE, ADDRESS_ERROR, Code, bits_to_int, search_poison

CROSS_CHECK = 150


def classes(code):
    """stored and fold indices by class; fold bits follow the stored bits"""
    return {
        "data": list(range(code.data_w)),
        "check": list(range(code.data_w, code.data_w + code.check_w)),
        "parity": [code.parity_bit],
        "fold": list(range(code.stored_w, code.stored_w + code.fold_w)),
    }


def error_sets(code, rng, col_of):
    groups = classes(code)
    everything = list(range(code.stored_w + code.fold_w))
    sets = []
    # random clean codewords
    sets += [("clean", ())] * 300
    # every single upset
    sets += [("single", (i,)) for i in everything]
    # doubles over every pair of classes
    names = list(groups)
    for a, b in itertools.combinations_with_replacement(names, 2):
        pairs = [(x, y) for x in groups[a] for y in groups[b] if x < y]
        if len(pairs) > 200:
            pairs = [pairs[k] for k in rng.choice(len(pairs), 200, replace=False)]
        sets += [("double", p) for p in pairs]
    # every parity-plus-one pattern
    sets += [("parity_plus_one", (i, code.parity_bit)) for i in everything if i != code.parity_bit]
    # random weights 1 to t+1, and t+1 with a fold or check bit among them
    for weight in range(1, code.ecc_t + 2):
        for _ in range(600):
            sets.append(("weight%d" % weight, tuple(sorted(rng.choice(everything, weight, replace=False)))))
    for cls in ("fold", "check", "parity"):
        for _ in range(200):
            first = int(rng.choice(groups[cls]))
            rest = [i for i in everything if i != first]
            others = rng.choice(rest, code.ecc_t, replace=False)
            sets.append(("t_plus_one_" + cls, tuple(sorted([first] + [int(i) for i in others]))))
    # poison, poison plus every single upset, poison plus every adjacent pair
    sets += [("poison", ())] * 20
    sets += [("poison_single", (i,)) for i in everything]
    bit_at = [0] * code.stored_w
    for i in range(code.stored_w):
        bit_at[col_of[i]] = i
    sets += [("poison_adjacent", tuple(sorted((bit_at[q], bit_at[q + 1])))) for q in range(code.stored_w - 1)]
    return sets


def sweep_sets(code, rng, count):
    everything = list(range(code.stored_w + code.fold_w))
    sets = []
    for _ in range(count):
        weight = int(rng.integers(0, code.ecc_t + 2))
        poison = rng.random() < 0.1
        kind = ("poison_" if poison else "") + "sweep"
        sets.append((kind, tuple(sorted(int(i) for i in rng.choice(everything, weight, replace=False)))))
    return sets


def full_sets(code, rng, count):
    """every single and every double upset over the stored and fold positions, then a random sample
    of every weight from 3 to t+1"""
    everything = list(range(code.stored_w + code.fold_w))
    sets = [("single", (i,)) for i in everything]
    sets += [("double", p) for p in itertools.combinations(everything, 2)]
    for weight in range(3, code.ecc_t + 2):
        for _ in range(count):
            sets.append(("weight%d" % weight, tuple(sorted(int(i) for i in rng.choice(everything, weight, replace=False)))))
    return sets


def build(code, pattern, sets, rng):
    count = len(sets)
    data = rng.integers(0, 2, (count, code.data_w)).astype(np.uint8)
    fold = rng.integers(0, 2, (count, code.fold_w)).astype(np.uint8)
    poison = np.array([kind.startswith("poison") for kind, _ in sets], dtype=np.uint8)
    stored = code.encode(data, fold, pattern, poison)
    err_stored = np.zeros((count, code.stored_w), dtype=np.uint8)
    err_fold = np.zeros((count, code.fold_w), dtype=np.uint8)
    for row, (_, idx) in enumerate(sets):
        for i in idx:
            if i < code.stored_w:
                err_stored[row, i] = 1
            else:
                err_fold[row, i - code.stored_w] = 1
    received = stored ^ err_stored
    read_fold = fold ^ err_fold
    outcome, ncorr, data_out, syn = code.decode(received, read_fold, poison=pattern)
    return dict(data=data, fold=fold, poison=poison, stored=stored, err_stored=err_stored, err_fold=err_fold,
                received=received, read_fold=read_fold, outcome=outcome, ncorr=ncorr, data_out=data_out, syn=syn)


def check_rules(code, sets, vec):
    """the stated guarantees hold on every vector, else the generator fails"""
    bad = []
    for row, (kind, idx) in enumerate(sets):
        weight = len(idx)
        outcome = vec["outcome"][row]
        has_fold = any(i >= code.stored_w for i in idx)
        if kind.startswith("poison"):
            want = [4] if weight == 0 else [UNCORRECTABLE] if kind != "poison_sweep" else None
        elif weight == 0:
            want = [0]
        elif weight <= code.ecc_t:
            want = [ADDRESS_ERROR] if has_fold else [1]
        elif weight == code.ecc_t + 1:
            want = [UNCORRECTABLE]
        else:
            want = None
        if want is not None and outcome not in want:
            bad.append((kind, idx, OUTCOME_NAMES[outcome]))
        if kind.startswith("poison") or weight > code.ecc_t:
            continue
        if outcome == 1 and not np.array_equal(vec["data_out"][row], vec["data"][row]):
            bad.append((kind, idx, "miscorrected"))
        if outcome == 1 and vec["ncorr"][row] != weight:
            bad.append((kind, idx, "count"))
    return bad


def cross_check(code, pattern, vec, rng, count):
    size = vec["outcome"].size
    rows = np.arange(size) if count == 0 else rng.choice(size, min(count, size), replace=False)
    outcome, ncorr, data_out, syn = code.galois_decode(vec["received"][rows], vec["read_fold"][rows], poison=pattern)
    same = (np.array_equal(outcome, vec["outcome"][rows]) and np.array_equal(ncorr, vec["ncorr"][rows])
            and np.array_equal(data_out, vec["data_out"][rows]) and np.array_equal(syn, vec["syn"][rows]))
    return same, rows.size


def write(path, code, vec):
    widths = [code.data_w, code.fold_w, 1, code.stored_w, code.stored_w, code.fold_w, 3, 2, code.data_w, code.syn_w]
    keys = ["data", "fold", "poison", "stored", "err_stored", "err_fold", "outcome", "ncorr", "data_out", "syn"]
    with open(path, "w") as handle:
        for row in range(vec["outcome"].size):
            fields = []
            for key, width in zip(keys, widths):
                value = vec[key][row]
                value = int(value) if np.ndim(value) == 0 else bits_to_int(value)
                fields.append("%0*x" % (-(-width // 4), value))
            handle.write(" ".join(fields) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--gf-m", type=int, required=True)
    parser.add_argument("--ecc-t", type=int, required=True)
    parser.add_argument("--data-w", type=int, required=True)
    parser.add_argument("--fold-w", type=int, required=True)
    parser.add_argument("--sweep", type=int, default=4000)
    parser.add_argument("--full", action="store_true", help="write full.hex alone: every single and double")
    parser.add_argument("--sample", type=int, default=4000, help="full.hex: patterns of each weight 3 to t+1")
    parser.add_argument("--cross-check", type=int, default=CROSS_CHECK, help="rows decoded again by galois, 0 for every row")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    _, pattern, col_of = search_poison(args.gf_m, args.ecc_t, args.data_w)
    code = Code(args.gf_m, args.ecc_t, args.data_w, args.fold_w)
    os.makedirs(args.out, exist_ok=True)
    failed = False
    if args.full:
        files = (("full", full_sets(code, rng, args.sample)),)
    else:
        files = (("directed", error_sets(code, rng, col_of)), ("sweep", sweep_sets(code, rng, args.sweep)))
    for name, sets in files:
        vec = build(code, pattern, sets, rng)
        bad = check_rules(code, sets, vec)
        same, checked = cross_check(code, pattern, vec, rng, args.cross_check)
        counts = np.bincount(vec["outcome"], minlength=5)
        print("%s %s: %d vectors, outcomes %s, galois decoder agrees on %d sampled: %s" % (
            args.out, name, len(sets), dict(zip(OUTCOME_NAMES, counts.tolist())), checked, same))
        for item in bad[:10]:
            print("rule broken:", item)
        failed |= bool(bad) or not same
        write(os.path.join(args.out, name + ".hex"), code, vec)
    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
