"""galois reference for the sakaraha bch codeword, its decoder outcomes and the poison search"""

import itertools

import galois
import numpy as np

PRIM_POLY = {5: "x^5 + x^2 + 1", 6: "x^6 + x + 1", 9: "x^9 + x^4 + 1"}

CLEAN, CORRECTED, UNCORRECTABLE, ADDRESS_ERROR, POISON = 0, 1, 2, 3, 4
OUTCOME_NAMES = ["clean", "corrected", "uncorrectable", "address error", "poison"]

# configurations of the generated table: (gf_m, ecc_t, data_w)
TABLE_CONFIGS = [(9, 2, 256), (9, 2, 128), (9, 3, 256), (5, 2, 16), (6, 3, 16)]
SEARCH_FOLD_W = 18


class Code:
    def __init__(self, gf_m, ecc_t, data_w, fold_w):
        self.gf_m, self.ecc_t, self.data_w, self.fold_w = gf_m, ecc_t, data_w, fold_w
        self.field = galois.GF(2**gf_m, irreducible_poly=PRIM_POLY[gf_m])
        self.alpha = self.field("x")
        self.order = 2**gf_m - 1
        self.bch = galois.BCH(self.order, d=2 * ecc_t + 1, extension_field=self.field, alpha=self.alpha)
        self.check_w = gf_m * ecc_t
        if self.bch.generator_poly.degree != self.check_w:
            raise ValueError("generator degree %d is not CHECK_W %d" % (self.bch.generator_poly.degree, self.check_w))
        self.n = self.check_w + data_w + fold_w
        if self.n > self.order:
            raise ValueError("code length %d exceeds %d" % (self.n, self.order))
        self.stored_w = data_w + self.check_w + 1
        self.syn_w = self.check_w + 1
        self.parity_bit = data_w + self.check_w
        # binary parity-check matrix, bit b of S_(2s+1) in column s*gf_m+b
        exponents = np.arange(self.n)
        h = np.zeros((self.n, self.check_w), dtype=np.uint8)
        for s in range(ecc_t):
            values = np.asarray(self.alpha ** (((2 * s + 1) * exponents) % self.order), dtype=np.int64)
            for b in range(gf_m):
                h[:, s * gf_m + b] = (values >> b) & 1
        self.h = h
        self.column = (h.astype(np.int64) << np.arange(self.check_w)).sum(axis=1)
        self._build_leaders()

    def _build_leaders(self):
        """syndromes of every error of weight 1 to t over the n positions, sorted for lookup"""
        n, t = self.n, self.ecc_t
        syndromes, locations = [], []
        idx = np.arange(n)
        syndromes.append(self.column.copy())
        locations.append(np.stack([idx] + [np.full(n, -1)] * (t - 1), axis=1))
        i, j = np.triu_indices(n, 1)
        syndromes.append(self.column[i] ^ self.column[j])
        locations.append(np.stack([i, j] + [np.full(i.size, -1)] * (t - 2), axis=1))
        if t == 3:
            for a in range(n - 2):
                bi, bj = np.triu_indices(n - a - 1, 1)
                bi, bj = bi + a + 1, bj + a + 1
                syndromes.append(self.column[a] ^ self.column[bi] ^ self.column[bj])
                locations.append(np.stack([np.full(bi.size, a), bi, bj], axis=1))
        syndromes = np.concatenate(syndromes)
        locations = np.concatenate(locations)
        order = np.argsort(syndromes, kind="stable")
        self.leader_syn = syndromes[order]
        self.leader_loc = locations[order]
        if np.any(self.leader_syn[1:] == self.leader_syn[:-1]):
            raise ValueError("two errors of weight up to t share a syndrome")

    # position vectors: index j is the coefficient of x^j
    def positions(self, stored, fold):
        stored = np.atleast_2d(stored)
        fold = np.atleast_2d(fold)
        pos = np.zeros((stored.shape[0], self.n), dtype=np.uint8)
        pos[:, : self.check_w] = stored[:, self.data_w : self.data_w + self.check_w]
        pos[:, self.check_w : self.check_w + self.data_w] = stored[:, : self.data_w]
        pos[:, self.check_w + self.data_w :] = fold
        return pos

    def encode(self, data, fold, poison=None, flag=None):
        data = np.atleast_2d(data).astype(np.uint8)
        fold = np.atleast_2d(fold).astype(np.uint8)
        message = np.concatenate([data, fold], axis=1)
        # galois vectors run from the highest power down
        cw = self.bch.encode(galois.GF2(message[:, ::-1].copy()))
        cw = np.asarray(cw, dtype=np.uint8)[:, ::-1]
        check = cw[:, : self.check_w]
        parity = (data.sum(axis=1) + fold.sum(axis=1) + check.sum(axis=1)) & 1
        stored = np.concatenate([data, check, parity[:, None]], axis=1).astype(np.uint8)
        if poison is not None and flag is not None:
            stored ^= poison[None, :] * np.asarray(flag, dtype=np.uint8)[:, None]
        return stored

    def syndrome(self, stored, fold):
        stored = np.atleast_2d(stored)
        fold = np.atleast_2d(fold)
        pos = self.positions(stored, fold)
        syn = (pos.astype(np.int64) @ self.h.astype(np.int64)) & 1
        psyn = (stored.sum(axis=1) + fold.sum(axis=1)) & 1
        return np.concatenate([syn, psyn[:, None]], axis=1).astype(np.uint8)

    def _bch_errors(self, syn_int):
        """error locations of weight up to t for each bch syndrome, weight -1 when there is none"""
        where = np.searchsorted(self.leader_syn, syn_int)
        where = np.minimum(where, self.leader_syn.size - 1)
        found = self.leader_syn[where] == syn_int
        loc = np.where(found[:, None], self.leader_loc[where], -1)
        weight = np.where(found, (loc >= 0).sum(axis=1), -1)
        weight[syn_int == 0] = 0
        return weight, loc

    def decode(self, stored, fold, poison=None):
        """outcome, count, data and syndrome bits of the bounded-distance decode with parity"""
        stored = np.atleast_2d(stored).astype(np.uint8)
        fold = np.atleast_2d(fold).astype(np.uint8)
        count = stored.shape[0]
        syn = self.syndrome(stored, fold)
        syn_int = (syn[:, : self.check_w].astype(np.int64) << np.arange(self.check_w)).sum(axis=1)
        weight, loc = self._bch_errors(syn_int)
        psyn = syn[:, -1].astype(np.int64)
        parity_err = psyn ^ (np.maximum(weight, 0) & 1)
        fold_hit = (loc >= self.check_w + self.data_w).any(axis=1)
        good = (weight >= 0) & (weight + parity_err <= self.ecc_t)
        corr = good & ~fold_hit
        outcome = np.full(count, UNCORRECTABLE, dtype=np.int64)
        outcome[good & fold_hit] = ADDRESS_ERROR
        outcome[corr] = CORRECTED
        ncorr = np.zeros(count, dtype=np.int64)
        ncorr[corr] = (weight + parity_err)[corr]
        data = stored[:, : self.data_w].copy()
        rows, slots = np.nonzero(corr[:, None] & (loc >= self.check_w) & (loc < self.check_w + self.data_w))
        data[rows, loc[rows, slots] - self.check_w] ^= 1
        if poison is not None:
            poison_syn = self.syndrome(poison, np.zeros(self.fold_w, dtype=np.uint8))[0]
            is_poison = (syn == poison_syn).all(axis=1)
            outcome[is_poison] = POISON
            ncorr[is_poison] = 0
            data[is_poison] = stored[is_poison, : self.data_w]
        zero = ~syn.any(axis=1)
        outcome[zero] = CLEAN
        ncorr[zero] = 0
        data[zero] = stored[zero, : self.data_w]
        return outcome, ncorr, data, syn

    def galois_decode(self, stored, fold, poison=None):
        """the same outcomes from galois' own bch decoder, slow, used as a cross-check"""
        stored = np.atleast_2d(stored).astype(np.uint8)
        fold = np.atleast_2d(fold).astype(np.uint8)
        count = stored.shape[0]
        syn = self.syndrome(stored, fold)
        pos = self.positions(stored, fold)
        decoded, nerr = self.bch.decode(galois.GF2(pos[:, ::-1].copy()), output="codeword", errors=True)
        decoded = np.asarray(decoded, dtype=np.uint8)[:, ::-1]
        nerr = np.asarray(nerr)
        flips = decoded ^ pos
        # a decode into the shortened-away positions is no decode
        valid = (nerr >= 0) & (flips.sum(axis=1) == np.maximum(nerr, 0))
        valid &= ((decoded.astype(np.int64) @ self.h.astype(np.int64)) & 1).sum(axis=1) == 0
        weight = np.maximum(nerr, 0)
        parity_err = syn[:, -1].astype(np.int64) ^ (weight & 1)
        fold_hit = flips[:, self.check_w + self.data_w :].any(axis=1)
        good = valid & (weight + parity_err <= self.ecc_t)
        corr = good & ~fold_hit
        outcome = np.full(count, UNCORRECTABLE, dtype=np.int64)
        outcome[good & fold_hit] = ADDRESS_ERROR
        outcome[corr] = CORRECTED
        ncorr = np.zeros(count, dtype=np.int64)
        ncorr[corr] = (weight + parity_err)[corr]
        data = stored[:, : self.data_w].copy()
        data[corr] = decoded[corr, self.check_w : self.check_w + self.data_w]
        if poison is not None:
            poison_syn = self.syndrome(poison, np.zeros(self.fold_w, dtype=np.uint8))[0]
            is_poison = (syn == poison_syn).all(axis=1)
            outcome[is_poison] = POISON
            ncorr[is_poison] = 0
            data[is_poison] = stored[is_poison, : self.data_w]
        zero = ~syn.any(axis=1)
        outcome[zero] = CLEAN
        ncorr[zero] = 0
        data[zero] = stored[zero, : self.data_w]
        return outcome, ncorr, data, syn


def bits_to_int(bits):
    value = 0
    for b in reversed([int(x) for x in bits]):
        value = (value << 1) | b
    return value


def int_to_bits(value, width):
    return np.array([(value >> i) & 1 for i in range(width)], dtype=np.uint8)


def flip_patterns(code, pairs):
    """rows of (stored error, fold error) for lists of flipped indices; index >= stored_w is a fold bit"""
    stored = np.zeros((len(pairs), code.stored_w), dtype=np.uint8)
    fold = np.zeros((len(pairs), code.fold_w), dtype=np.uint8)
    for row, idx in enumerate(pairs):
        for i in idx:
            if i < code.stored_w:
                stored[row, i] ^= 1
            else:
                fold[row, i - code.stored_w] ^= 1
    return stored, fold


def search_fold_w(gf_m, ecc_t, data_w):
    return min(SEARCH_FOLD_W, 2**gf_m - 1 - gf_m * ecc_t - data_w)


def poison_failures(code, pattern, col_of):
    """list of (kind, flipped indices, outcome) that break the poison rules"""
    failures = []
    zero_fold = np.zeros((1, code.fold_w), dtype=np.uint8)
    # (a) no error of weight up to t has the poison syndrome
    outcome, _, _, _ = code.decode(pattern[None, :], zero_fold)
    if outcome[0] != UNCORRECTABLE:
        failures.append(("alias", (), int(outcome[0])))
    # (b) poison plus one upset on a stored or fold bit
    singles = [(i,) for i in range(code.stored_w + code.fold_w)]
    # (c) poison plus two physically adjacent stored bits
    bit_at = [0] * code.stored_w
    for i in range(code.stored_w):
        bit_at[col_of[i]] = i
    adjacent = [(bit_at[q], bit_at[q + 1]) for q in range(code.stored_w - 1)]
    for kind, pairs in (("single", singles), ("adjacent", adjacent)):
        err_stored, err_fold = flip_patterns(code, pairs)
        outcome, _, _, _ = code.decode(err_stored ^ pattern[None, :], err_fold, poison=pattern)
        for row in np.nonzero(outcome != UNCORRECTABLE)[0]:
            failures.append((kind, pairs[row], int(outcome[row])))
    return failures


def pair_graph(code, pattern):
    """good[u, v] when poison plus a flip of stored bits u and v decodes as uncorrectable"""
    u, v = np.triu_indices(code.stored_w, 1)
    err = np.zeros((u.size, code.stored_w), dtype=np.uint8)
    err[np.arange(u.size), u] = 1
    err[np.arange(u.size), v] = 1
    fold = np.zeros((u.size, code.fold_w), dtype=np.uint8)
    outcome, _, _, _ = code.decode(err ^ pattern[None, :], fold, poison=pattern)
    good = np.zeros((code.stored_w, code.stored_w), dtype=bool)
    good[u, v] = outcome == UNCORRECTABLE
    good[v, u] = good[u, v]
    return good


def column_path(good):
    """depth-first path through every stored bit over good pairs, lowest logical index first"""
    count = good.shape[0]
    path = [0]
    visited = np.zeros(count, dtype=bool)
    visited[0] = True
    tried = [0]
    steps = 0
    while len(path) < count:
        steps += 1
        if steps > 100000:
            raise RuntimeError("no column path found")
        u = path[-1]
        nxt = None
        for v in range(tried[-1], count):
            if not visited[v] and good[u, v]:
                nxt = v
                break
        if nxt is None:
            visited[path.pop()] = False
            tried.pop()
            if not path:
                raise RuntimeError("no column path found")
            tried[-1] += 1
            continue
        tried[-1] = nxt
        path.append(nxt)
        visited[nxt] = True
        tried.append(0)
    col_of = [0] * count
    for column, bit in enumerate(path):
        col_of[bit] = column
    return col_of


def search_poison(gf_m, ecc_t, data_w):
    """first pattern in lexicographic order of check bits that passes the alias and single-upset rules,
    with the identity column order when it also passes the adjacent rule, else a searched order"""
    fold_w = search_fold_w(gf_m, ecc_t, data_w)
    code = Code(gf_m, ecc_t, data_w, fold_w)
    identity = list(range(code.stored_w))
    for checks in itertools.combinations(range(code.check_w), ecc_t + 1):
        pattern = np.zeros(code.stored_w, dtype=np.uint8)
        for c in checks:
            pattern[data_w + c] = 1
        pattern[code.parity_bit] = 1
        failures = poison_failures(code, pattern, identity)
        if any(kind != "adjacent" for kind, _, _ in failures):
            continue
        if not failures:
            return code, pattern, identity
        col_of = column_path(pair_graph(code, pattern))
        if poison_failures(code, pattern, col_of):
            raise RuntimeError("column order does not hold")
        return code, pattern, col_of
    raise RuntimeError("no poison pattern for %s" % ((gf_m, ecc_t, data_w),))
