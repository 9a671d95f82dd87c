#!/usr/bin/env python3
"""Generate the test codes in dv/tests/cases/code_<name>.txt.

Usage: python3 dv/model/gen_codes.py [--check]

--check regenerates every code and fails if a committed file differs.
"""
import argparse
import itertools
import pathlib
import sys

import numpy as np

ZS = (256, 128)
CANDIDATES = 256
CASES = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"

# name: mb, information column weights (weight: columns), r_mid, a, seed, note; the codes with
# nb 160 fill the code table's 704 entries exactly
CODES = {
    "mb9": (9, {3: 103, 4: 28}, 4, 1, 9, "9-row code"),
    "mb8": (8, {3: 101, 4: 30}, 6, 37, 8, "8-row code"),
    "mb16": (16, {3: 91, 4: 40}, 7, 200, 16, "16-row code"),
    "w5": (16, {5: 131}, 8, 129, 5, "16-row code, weight 5 on every information column"),
    "twin": (8, {3: 111, 4: 20}, 1, 3, 2, "8-row code with planted weight-2 codewords"),
    "full16": (16, {4: 49, 5: 95}, 7, 200, 704, "16-row code of 704 circulants, nb 160"),
    "full9": (9, {4: 70, 5: 81}, 4, 1, 709, "9-row code of 704 circulants, nb 160"),
}
TWIN = (5, 69)


def parity_entries(mb, kb, r_mid, a):
    entries = [(0, kb, a), (r_mid, kb, 0), (mb - 1, kb, a)]
    for t in range(1, mb):
        entries += [(t - 1, kb + t, 0), (t, kb + t, 0)]
    return entries


class Graph:
    """Shift differences per row pair, as histograms over each Z."""

    def __init__(self, mb):
        self.mb = mb
        self.count = {z: np.zeros((mb, mb, z), np.int64) for z in ZS}
        self.triple = {z: np.zeros((mb, mb, z), np.int64) for z in ZS}

    def add(self, rows, shifts):
        for z in ZS:
            for a, b in itertools.permutations(range(len(rows)), 2):
                d = (shifts[a] - shifts[b]) % z
                self.count[z][rows[a], rows[b], d] += 1
                self.triple[z][rows[a], rows[b], d] += len(rows) - 2

    def paths(self, z):
        # two-step paths b -> c -> a by shift sum, less those that reuse one column
        spectrum = np.fft.rfft(self.count[z], axis=2)
        conv = np.fft.irfft(np.einsum("bcz,caz->baz", spectrum, spectrum), n=z, axis=2)
        return np.rint(conv).astype(np.int64) - self.triple[z]

    def cost(self, rows, shifts, paths):
        four = six = 0
        for a, b in itertools.combinations(range(len(rows)), 2):
            for z in ZS:
                d = (shifts[a] - shifts[b]) % z
                four += self.count[z][rows[a], rows[b], d]
                six += paths[z][rows[b], rows[a], -d % z]
        return four, six


def generate(mb, weights, r_mid, a, seed, twin=None):
    kb = sum(weights.values())
    rng = np.random.default_rng(seed)
    column_weights = rng.permutation(np.repeat(list(weights), list(weights.values())))
    graph = Graph(mb)
    parity = parity_entries(mb, kb, r_mid, a)
    for col in range(kb, kb + mb):
        rows = [r for r, c, _ in parity if c == col]
        graph.add(rows, [s for r, c, s in parity if c == col])
    row_weight = np.bincount([r for r, _, _ in parity], minlength=mb).astype(float)
    columns = []
    for col in range(kb):
        if twin and col == twin[1]:
            rows, shifts = columns[twin[0]]
        else:
            order = np.lexsort((rng.random(mb), row_weight))
            rows = sorted(order[: column_weights[col]].tolist())
            paths = {z: graph.paths(z) for z in ZS}
            best = None
            for _ in range(CANDIDATES):
                shifts = rng.integers(0, 256, len(rows)).tolist()
                four, six = graph.cost(rows, shifts, paths)
                if four == 0 and (best is None or six < best[0]):
                    best = (six, shifts)
            if best is None:
                sys.exit(f"no 4-cycle-free shifts for column {col}")
            shifts = best[1]
        columns.append((rows, shifts))
        graph.add(rows, shifts)
        row_weight[rows] += 1
    entries = [(r, c, s) for c, (rows, shifts) in enumerate(columns) for r, s in zip(rows, shifts)]
    return entries + parity


def cycles(entries, mb, z):
    """Four-cycles as column pairs, and the number of zero-sum six-cycles of the base graph."""
    diff = {}
    entries = sorted(entries, key=lambda e: (e[1], e[0]))
    for (r1, c1, s1), (r2, c2, s2) in itertools.combinations(entries, 2):
        if c1 == c2:
            diff.setdefault((r1, r2), []).append((c1, (s1 - s2) % z))
    four = set()
    for pairs in diff.values():
        seen = {}
        for col, d in pairs:
            if d in seen:
                four.add((seen[d], col))
            seen[d] = col
    six = 0
    for a, b, c in itertools.combinations(range(mb), 3):
        legs = []
        for x, y, sign in ((a, b, 1), (b, c, 1), (a, c, -1)):
            pairs = diff.get((x, y), [])
            legs.append((np.array([p[0] for p in pairs]), sign * np.array([p[1] for p in pairs])))
        if any(len(leg[0]) == 0 for leg in legs):
            continue
        (c1, d1), (c2, d2), (c3, d3) = legs
        total = d1[:, None, None] + d2[None, :, None] + d3[None, None, :]
        distinct = (c1[:, None, None] != c2[None, :, None]) & (c2[None, :, None] != c3[None, None, :])
        distinct &= c1[:, None, None] != c3[None, None, :]
        six += int(np.count_nonzero((total % z == 0) & distinct))
    return sorted(four), six


def describe(name, entries, mb):
    kb = sum(CODES[name][1].values())
    nb = kb + mb
    payload = 8 * (4096 + 64 + 4)
    lines = [
        "# generated by dv/model/gen_codes.py, do not edit",
        "# command: python3 dv/model/gen_codes.py",
        f"# {CODES[name][-1]}",
        f"# mb {mb}, nb {nb}, kb {kb}, {len(entries)} circulants, r_mid {CODES[name][2]}, "
        f"a {CODES[name][3]}, rate {payload / (payload + mb * 256):.4f} at M = 64",
    ]
    girth = {}
    for z in ZS:
        four, six = cycles(entries, mb, z)
        allowed = [TWIN] if name == "twin" else []
        if [p for p in four if p not in allowed]:
            sys.exit(f"{name}: unplanned 4-cycles at Z = {z}: {four}")
        girth[z] = "4" if four else ("6" if six else ">= 8")
        lines.append(f"# Z = {z}: girth {girth[z]}, {six} zero-sum six-cycles in the base graph")
    if name == "twin":
        lines.append(
            f"# columns {TWIN[0]} and {TWIN[1]} have the same rows and shifts, so lane l of both is "
            "a weight-2 codeword; the 4-cycles are between these two columns only"
        )
    lines.append(f"{mb} {nb} {len(entries)}")
    lines += [f"{r} {c} {s}" for r, c, s in sorted(entries, key=lambda e: (e[1], e[0]))]
    weights = np.bincount(np.bincount([c for _, c, _ in entries if c < kb]))
    mix = " ".join(f"{w}x{n}" for w, n in enumerate(weights) if n)
    summary = (
        f"{name:5} mb {mb:2} nb {nb} count {len(entries)} weights {mix} "
        f"rate {payload / (payload + mb * 256):.4f} girth {girth[256]}/{girth[128]}"
    )
    return "\n".join(lines) + "\n", summary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true", help="compare with the committed files")
    args = parser.parse_args()
    failed = False
    for name, (mb, weights, r_mid, a, seed, _) in CODES.items():
        entries = generate(mb, weights, r_mid, a, seed, TWIN if name == "twin" else None)
        text, summary = describe(name, entries, mb)
        path = CASES / f"code_{name}.txt"
        if args.check:
            same = path.exists() and path.read_text() == text
            failed |= not same
            summary += "" if same else "  DIFFERS"
        else:
            path.write_text(text)
        print(summary)
    if args.check:
        print("FAIL: gen_codes: committed codes differ" if failed else "PASS: gen_codes")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
