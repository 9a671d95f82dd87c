#!/usr/bin/env python3
"""Bit-exact model of the tier-1 RHS engine, as specified in doc/tier1.rst.

The model runs a batch of frames of one code in lockstep, cycle by cycle, with every frame
vectorized over its Z lanes. Each frame has its own hard read, die, page and attempt number.
"""
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from codec import Code  # noqa: E402

SLOTS = 8
KMAX = 4
W = 16
DEPTH = 8
S_MAX = 31
SCALE = 4
THETA_MIN = -48
LFSR_BITS = 31
GOLDEN = 0x9E3779B9
MASK32 = 0xFFFFFFFF

# scaled prior magnitude A = alpha * L, alpha = (field + 1) / 8, L = 32 (8.0 in LLR units)
PRIOR_L = 32
PRIOR = tuple(PRIOR_L * (field + 1) // 8 for field in range(8))


# threshold table

def threshold_bin_u(index):
    """Mean of U over the bin of table entry index (group g = index // 4, mantissa m)."""
    group, mant = divmod(index, 4)
    if group == 0:
        v = 0.0
    elif group == 1:
        v = 1.0
    elif group == 2:
        v = 2.0 + (mant >> 1)
    else:
        p = group - 1
        v = (1 << p) * (1 + (mant + 0.5) / 4) - 0.5
    return (v + 0.5) / (1 << W)


def threshold_table():
    """Magnitude per (leading-one group, two mantissa bits), in LSBs of 1/4 LLR."""
    table = []
    for index in range(4 * W):
        u = threshold_bin_u(index)
        table.append(int(math.floor(SCALE * math.log((1 - u) / u))))
    return table


def threshold_index(v):
    """Table index of the W-1 low bits v (U < 1/2 after the mirror)."""
    if v == 0:
        return 0
    p = v.bit_length() - 1
    if p >= 2:
        mant = (v >> (p - 2)) & 3
    elif p == 1:
        mant = (v & 1) << 1
    else:
        mant = 0
    return 4 * (p + 1) + mant


def threshold_lut():
    """Signed threshold for every W-bit uniform value u."""
    table = threshold_table()
    half = 1 << (W - 1)
    lut = np.empty(1 << W, np.int16)
    for u in range(1 << W):
        if u & half:
            lut[u] = -1 - table[threshold_index(~u & (half - 1))]
        else:
            lut[u] = table[threshold_index(u)]
    return lut


# transfer functions

def round_away(x):
    """Nearest integer, ties away from zero."""
    return int(math.copysign(math.floor(abs(x) + 0.5), x))


def transfer_params(beta, k):
    """(a, b, c, d) for messages j = 0 .. k // 2; beta is the field value 0..3."""
    rate = 2.0 ** -(beta + 1)
    rows = []
    for j in range(k // 2 + 1):
        m = j / k
        if j == 0:
            b = max(1, round_away(-SCALE * math.log(1 - rate)))
            d = round_away(SCALE * math.log(rate / (1 - rate)))
            rows.append((0, b, S_MAX, d))
        elif 2 * j == k:
            c = round_away(SCALE * math.log((1 - rate / 2) / (rate / 2)))
            rows.append((1, 0, c, -c))
        else:
            b = round_away(SCALE * rate * math.log((1 - m) / m))
            c = round_away(SCALE * math.log((1 - rate * m) / (rate * m)))
            d = round_away(SCALE * math.log(rate * (1 - m) / (1 - rate * (1 - m))))
            rows.append((1, b, c, d))
    return rows


def relax(x, shift):
    """x - round(x / 2^shift), rounded to nearest with ties away from zero."""
    mag = abs(x)
    step = (mag + (1 << (shift - 1))) >> shift
    return x - step if x >= 0 else x + step


def transfer(x, j, beta, k, params=None):
    params = params or transfer_params(beta, k)
    if 2 * j > k:
        return -transfer(-x, k - j, beta, k, params)
    a, b, c, d = params[j]
    g = relax(x, beta + 1) if a else x
    return max(-S_MAX, min(S_MAX, min(c, max(d, g + b))))


def transfer_lut(beta, k, params=None):
    """New s_e for every old s_e (row s + 31) and message value j (column)."""
    params = params or transfer_params(beta, k)
    lut = np.zeros((2 * S_MAX + 1, KMAX + 1), np.int16)
    for s in range(-S_MAX, S_MAX + 1):
        for j in range(k + 1):
            lut[s + S_MAX, j] = transfer(s, j, beta, k, params)
    return lut


# threshold generators

def fmix32(h):
    h ^= h >> 16
    h = (h * 0x85EBCA6B) & MASK32
    h ^= h >> 13
    h = (h * 0xC2B2AE35) & MASK32
    h ^= h >> 16
    return h


def generator_seeds(t1_seed, die, page, rung):
    """Seeds of the 8 x KMAX generators, generator g = 4 * slot + bit."""
    base = (t1_seed ^ page ^ (die * GOLDEN)) & MASK32
    seeds = []
    for g in range(SLOTS * KMAX):
        state = fmix32(base ^ (rung << 24) ^ g) & ((1 << LFSR_BITS) - 1)
        seeds.append(state or 1)
    return seeds


def leap(states):
    """W steps of s <= {s[29:0], s[30] ^ s[27]}; returns the new states and their W low bits."""
    fresh = ((states >> 15) ^ (states >> 12)) & 0xFFFF
    return ((states & 0x7FFF) << 16) | fresh, fresh


# check-network binding and code packing

SLOT_SPAN = 3
WINDOW = 3
COLUMN_WEIGHT_MAX = 5
PREFERENCES = ((0, 2, 1), (2, 0, 1))


def row_slots(row):
    """Slots that may carry an entry of block row row: row mod 8 and the two slots after it."""
    base = row % SLOTS
    return tuple((base + i) % SLOTS for i in range(SLOT_SPAN))


def slot_rows(slot, mb=16):
    """Block rows that slot reads and updates."""
    return [row for row in range(mb) if slot in row_slots(row)]


def fit_column(rows, used, preference):
    """Slots of one column's rows in a cycle with occupied slots used, or None.

    The rows are taken in order of row mod 8, then row, and each takes the first free slot of its
    set in the given preference order.
    """
    picks = {}
    for row in sorted(rows, key=lambda r: (r % SLOTS, r)):
        options = row_slots(row)
        for i in preference:
            if not (used >> options[i]) & 1:
                used |= 1 << options[i]
                picks[row] = options[i]
                break
        else:
            return None
    return used, picks


def place_column(rows, used):
    for preference in PREFERENCES:
        fit = fit_column(rows, used, preference)
        if fit is not None:
            return fit
    return None


class Packing:
    """Cycles and slots of every entry of a code, as the code copy packs them at broadcast.

    Columns are taken in order. A column goes into the oldest of the WINDOW open cycles that has
    its bank (column mod 8) free and room for its rows, else into a new cycle, which drops the
    oldest open cycle. The parity columns start a new segment with no open cycle.
    """

    def __init__(self, code, window=WINDOW):
        self.code = code
        count = len(code.rows)
        self.cycle = np.zeros(count, np.int64)
        self.slot = np.zeros(count, np.int64)
        self.column_end = np.zeros(code.nb, np.int64)
        self.info_words = self._segment(range(code.kb), 0, window)
        self.words = self._segment(range(code.kb, code.nb), self.info_words, window)
        self.parity_words = self.words - self.info_words

    def _segment(self, cols, start, window):
        code = self.code
        open_cycles = []
        top = start - 1
        reach = start
        for col in cols:
            members = np.flatnonzero(code.cols == col)
            rows = [int(code.rows[e]) for e in members]
            bank = 1 << (col % SLOTS)
            chosen = None
            for cycle in open_cycles:
                if cycle[2] & bank:
                    continue
                fit = place_column(rows, cycle[1])
                if fit is not None:
                    chosen = cycle
                    break
            if chosen is None:
                top += 1
                chosen = [top, 0, 0]
                open_cycles = (open_cycles + [chosen])[-window:]
                fit = place_column(rows, 0)
            chosen[1] = fit[0]
            chosen[2] |= bank
            for e, row in zip(members, rows):
                self.cycle[e] = chosen[0]
                self.slot[e] = fit[1][row]
            reach = max(reach, chosen[0] + 1)
            self.column_end[col] = reach
        return top + 1


# schedule

class Schedule:
    def __init__(self, code, z, payload_bits, packing=None):
        self.code, self.z = code, z
        self.mb, self.nb, self.kb = code.mb, code.nb, code.kb
        self.payload_bits = payload_bits
        self.payload_cols = -(-payload_bits // z)
        self.packing = packing or Packing(code)
        pk = self.packing
        self.info_length = int(pk.column_end[self.payload_cols - 1])
        self.length = self.info_length + pk.parity_words
        active = (code.cols < self.payload_cols) | (code.cols >= code.kb)
        step = np.where(code.cols < code.kb, pk.cycle, pk.cycle - pk.info_words + self.info_length)
        order = np.lexsort((code.rows[active], code.cols[active]))
        self.rows = code.rows[active][order]
        self.cols = code.cols[active][order]
        self.shifts = code.shifts[active][order] % z
        self.slots = pk.slot[active][order]
        self.steps = step[active][order]
        self.words = pk.cycle[active][order]
        self.edges = len(self.rows)
        lanes = np.arange(z)
        self.gather = (lanes[None, :] - self.shifts[:, None]) % z
        self.scatter = (lanes[None, :] + self.shifts[:, None]) % z
        self.lane_ok = np.ones((self.nb, z), bool)
        self.lane_ok[self.payload_cols:self.kb] = False
        tail = payload_bits - (self.payload_cols - 1) * z
        self.lane_ok[self.payload_cols - 1, tail:] = False
        self.col_list = np.unique(self.cols)

        edge_ids = np.arange(self.edges)
        self.issue = [edge_ids[self.steps == c] for c in range(self.length)]
        self.complete = []
        for cycle in range(self.length):
            members = self.issue[cycle]
            cols = sorted(set(int(c) for c in self.cols[members]))
            groups = [members[self.cols[members] == col] for col in cols]
            edges = np.concatenate(groups) if groups else np.zeros(0, np.int64)
            starts = np.cumsum([0] + [len(g) for g in groups[:-1]]).astype(np.int64)
            owner = np.repeat(np.arange(len(cols)), [len(g) for g in groups])
            self.complete.append((np.array(cols, np.int64), edges, starts, owner))


class Frame:
    """One frame's inputs: hard read over the nb*Z codeword positions and seeding values."""

    def __init__(self, hard, die=0, page=0, rung=0):
        self.hard = np.asarray(hard, np.uint8)
        self.die, self.page, self.rung = die, page, rung


class Result:
    def __init__(self):
        self.converged = False
        self.passes = 0
        self.stop_cycle = 0
        self.xhat = None
        self.corrected_0to1 = 0
        self.corrected_1to0 = 0
        self.syndrome_weight = []
        self.decisions = []

    @property
    def cycles(self):
        return self.stop_cycle + 1


def decode(schedule, frames, k=4, beta=0, alpha=4, cap=16, t1_seed=0, depth=DEPTH,
           keep_decisions=False, params=None, prior=None):
    """Decode a batch of frames; returns one Result per frame."""
    sch = schedule
    z, mb, nb = sch.z, sch.mb, sch.nb
    k = min(max(k, 1), KMAX)
    if sch.length <= depth:
        raise ValueError("a pass must be longer than the pipeline depth")
    nframes = len(frames)
    length = sch.length
    tlut = threshold_lut()
    flut = transfer_lut(beta, k, params)
    popcount = np.array([bin(i & ((1 << k) - 1)).count("1") for i in range(16)], np.int16)
    kmask = (1 << k) - 1
    prior = PRIOR[alpha] if prior is None else prior

    hard = np.stack([f.hard.reshape(nb, z) for f in frames]) & sch.lane_ok
    sign = np.where(hard == 1, -prior, prior).astype(np.int16)
    states = np.array([generator_seeds(t1_seed, f.die, f.page, f.rung) for f in frames], np.int64)
    totals = np.zeros((nframes, mb, z), np.uint8)
    decided = np.zeros((nframes, nb, z), np.uint8)
    s_mem = np.zeros((nframes, sch.edges, z), np.int16)
    x_mem = np.zeros((nframes, sch.edges, z), np.uint8)
    y_buf = np.zeros((nframes, sch.edges, z), np.uint8)
    thr = np.zeros((nframes, sch.edges, KMAX), np.int16)
    live = np.arange(nframes)
    results = [Result() for _ in frames]
    pending = {}
    first_check = length - 1 + depth
    last_issue = (cap + 1) * length - 1
    bit_weights = (1 << np.arange(KMAX)).astype(np.uint8)

    def finish(index_local, cycle, converged):
        frame = live[index_local]
        res = results[frame]
        res.converged = converged
        res.stop_cycle = cycle
        res.passes = max(0, (cycle - depth) // length)
        x = decided[index_local].copy()
        res.xhat = x.reshape(-1)
        y = hard[index_local]
        res.corrected_0to1 = int(np.count_nonzero((x == 1) & (y == 0)))
        res.corrected_1to0 = int(np.count_nonzero((x == 0) & (y == 1)))

    cycle = 0
    while len(live):
        # commits visible from this cycle on
        for rows, scatter, delta_t, delta_s, cols, xnew in pending.pop(cycle, ()):
            for i, row in enumerate(rows):
                totals[:, row, :] ^= (delta_t[:, i] | (delta_s[:, i] << KMAX))[:, scatter[i]]
            decided[:, cols, :] = xnew

        # pass snapshots and stop check
        if cycle >= first_check and (cycle - first_check) % length == 0:
            weight = np.count_nonzero(totals >> KMAX, axis=(1, 2))
            for i, frame in enumerate(live):
                results[frame].syndrome_weight.append(int(weight[i]))
                if keep_decisions:
                    results[frame].decisions.append(decided[i].reshape(-1).copy())
        if cycle >= first_check:
            zero = ~np.any(totals >> KMAX, axis=(1, 2))
            final = cycle >= last_issue + depth
            stop = zero | final
            if np.any(stop):
                for i in np.flatnonzero(stop):
                    finish(i, cycle, bool(zero[i]))
                keep = ~stop
                live = live[keep]
                hard, sign, states = hard[keep], sign[keep], states[keep]
                totals, decided = totals[keep], decided[keep]
                s_mem, x_mem, y_buf, thr = s_mem[keep], x_mem[keep], y_buf[keep], thr[keep]
                pending = {t: [(r, sc, dt[keep], ds[keep], c, xn[keep])
                               for r, sc, dt, ds, c, xn in group]
                           for t, group in pending.items()}
                if not len(live):
                    break

        if cycle > last_issue:
            cycle += 1
            continue

        # issue
        pass_index, step = divmod(cycle, length)
        states, fresh = leap(states)
        theta = tlut[fresh].reshape(len(live), SLOTS, KMAX)
        issued = sch.issue[step]
        slots = sch.slots[issued]
        thr[:, issued, :] = theta[:, slots, :]
        if pass_index > 0:
            read = totals[:, sch.rows[issued][:, None], sch.gather[issued]]
            y_buf[:, issued, :] = (read & kmask) ^ x_mem[:, issued, :]

        cols, edges, starts, owner = sch.complete[step]
        if len(cols):
            x_old = x_mem[:, edges, :]
            if pass_index == 0:
                s_new = np.zeros((len(live), len(edges), z), np.int16)
                x_old = np.zeros_like(x_old)
                dec_old = np.zeros((len(live), len(cols), z), np.uint8)
            else:
                j = popcount[y_buf[:, edges, :]]
                s_new = flut[s_mem[:, edges, :] + S_MAX, j]
                dec_old = decided[:, cols, :]
            lam = sign[:, cols, :] + np.add.reduceat(s_new, starts, axis=1)
            y_cols = hard[:, cols, :]
            ok = sch.lane_ok[cols][None, :, :]
            dec_new = (((lam < 0) | ((lam == 0) & (y_cols == 1))) & ok).astype(np.uint8)
            eta = lam[:, owner, :] - s_new
            t = thr[:, edges, :]
            bits = (eta[:, :, :, None] <= t[:, :, None, :]).astype(np.uint8)
            x_new = (bits[..., :k] * bit_weights[:k]).sum(axis=3, dtype=np.uint8)
            x_new *= ok[:, owner, :]
            s_mem[:, edges, :] = s_new
            x_mem[:, edges, :] = x_new
            delta_s = (dec_old ^ dec_new)[:, owner, :]
            pending.setdefault(cycle + depth, []).append(
                (sch.rows[edges], sch.scatter[edges], x_old ^ x_new, delta_s, cols, dec_new))
        cycle += 1

    return results


def payload_bits(z, meta_len):
    data = {256: 4096, 128: 2048}[z]
    return 8 * (data + meta_len * z // 256 + 4)


def main():
    import argparse
    parser = argparse.ArgumentParser(description="decode random hard reads with the tier-1 model")
    parser.add_argument("code")
    parser.add_argument("--z", type=int, default=256)
    parser.add_argument("--meta", type=int, default=64)
    parser.add_argument("--ber", type=float, default=1e-3)
    parser.add_argument("--frames", type=int, default=20)
    parser.add_argument("--k", type=int, default=4)
    parser.add_argument("--beta", type=int, default=0)
    parser.add_argument("--alpha", type=int, default=4)
    parser.add_argument("--cap", type=int, default=20)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    code = Code(args.code)
    bits = payload_bits(args.z, args.meta)
    sch = Schedule(code, args.z, bits)
    rng = np.random.default_rng(args.seed)
    frames, words = [], []
    for i in range(args.frames):
        payload = rng.integers(0, 2, bits, dtype=np.uint8)
        word = code.encode(args.z, payload)
        flips = (rng.random(word.size) < args.ber) & sch.lane_ok.reshape(-1)
        frames.append(Frame(word ^ flips, die=i % 8, page=int(rng.integers(1 << 32)), rung=0))
        words.append(word)
    res = decode(sch, frames, k=args.k, beta=args.beta, alpha=args.alpha, cap=args.cap)
    good = sum(r.converged and np.array_equal(r.xhat, w) for r, w in zip(res, words))
    passes = np.mean([r.passes for r in res])
    cycles = np.mean([r.cycles for r in res])
    print(f"frames {len(res)} ok {good} converged {sum(r.converged for r in res)} "
          f"passes {passes:.2f} cycles {cycles:.1f} pass length {sch.length}")


if __name__ == "__main__":
    main()
