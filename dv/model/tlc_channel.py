#!/usr/bin/env python3
"""TLC read channel of the testbench's NAND die model, with the exact LLRs of its quantized reads
and the 4-bit LLR table written for tier 2.

python3 dv/model/tlc_channel.py runs the self-test.
"""
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import codec  # noqa: E402

MASK64 = (1 << 64) - 1
GRAY = (7, 3, 1, 5, 4, 0, 2, 6)
LEVELS = 8
SOFT_DELTA = 4
LLR_MAX = 7
PAGE_TYPES = 3


def mix64(value):
    """splitmix64 finalizer on uint64 arrays, as mix64 of the testbench package."""
    with np.errstate(over="ignore"):
        z = np.asarray(value, np.uint64) + np.uint64(0x9E3779B97F4A7C15)
        z = (z ^ (z >> np.uint64(30))) * np.uint64(0xBF58476D1CE4E5B9)
        z = (z ^ (z >> np.uint64(27))) * np.uint64(0x94D049BB133111EB)
        return z ^ (z >> np.uint64(31))


def gray_bit(state, page_type):
    return (np.asarray(GRAY)[state] >> page_type) & 1


def wordline_key(die, page):
    return (die & 7) << 30 | ((page >> 28) & 0xF) << 26 | (page & 0x3FFFFFF)


def page_type_of(page):
    return (page >> 26) & 3


def read_offsets(offset, soft_count, delta=SOFT_DELTA):
    """Read-level offset of each plane: hard, then -delta and +delta (+delta alone for one)."""
    if soft_count == 2:
        return [offset, offset - delta, offset + delta]
    if soft_count == 1:
        return [offset, offset + delta]
    return [offset]


class TlcDie:
    """One channel's dies. Voltages in millivolts; sigma_scale widens every state alike."""

    def __init__(self, channel=0, base_seed=1, sigma_scale=1.0):
        self.seed = int(mix64(np.uint64((base_seed ^ (channel << 40)) & MASK64)))
        self.mean = np.array([400.0 * s for s in range(LEVELS)])
        self.sigma = np.array([70.0] + [58.0] * 7) * sigma_scale
        self.level = np.array([0.0] + [400.0 * k - 200.0 for k in range(1, LEVELS)])
        self.level_step = np.array([0.0] + [10.0 + 2.0 * k for k in range(1, LEVELS)])
        self.retention = np.zeros(8)

    def gauss(self, key, index, salt):
        base = np.uint64(self.seed) ^ mix64(np.uint64(key))
        h1 = mix64(base ^ (np.asarray(index, np.uint64) << np.uint64(8)) ^ np.uint64(salt))
        h2 = mix64(h1 ^ np.uint64(0x5851F42D4C957F2D))
        u1 = ((h1 >> np.uint64(11)).astype(np.float64) + 1.0) / 9007199254740993.0
        u2 = (h2 >> np.uint64(11)).astype(np.float64) / 9007199254740992.0
        return np.sqrt(-2.0 * np.log(u1)) * np.cos(6.283185307179586 * u2)

    def voltages(self, die, page, states):
        key = wordline_key(die, page)
        index = np.arange(len(states))
        vth = self.mean[states] + self.sigma[states] * self.gauss(key, index, 0)
        vth -= self.retention[die] * states / 7.0 * (1.0 + 0.25 * self.gauss(key, index, 1))
        return vth

    def sense(self, vth, page_type, offset):
        edges = self.level[1:] + offset * self.level_step[1:]
        seen = np.zeros(len(vth), np.int64)
        for k in range(1, LEVELS):
            seen[vth >= edges[k - 1]] = k
        return gray_bit(seen, page_type).astype(np.uint8)

    def read_index(self, vth, page_type, offset, soft_count, delta=SOFT_DELTA):
        """Read bits of the planes folded as the soft combiner indexes its table."""
        index = np.zeros(len(vth), np.int64)
        for plane, level_offset in enumerate(read_offsets(offset, soft_count, delta)):
            index |= self.sense(vth, page_type, level_offset).astype(np.int64) << plane
        return index

    def index_probabilities(self, die, page_type, offset, soft_count, delta=SOFT_DELTA):
        """P(read index | written bit), rows bit 0 and bit 1, other pages of the wordline random."""
        mean = self.mean - self.retention[die] * np.arange(LEVELS) / 7.0
        sigma = np.hypot(self.sigma, 0.25 * self.retention[die] * np.arange(LEVELS) / 7.0)
        cuts = sorted({self.level[k] + o * self.level_step[k]
                       for k in range(1, LEVELS) for o in read_offsets(offset, soft_count, delta)})
        bounds = [-math.inf] + cuts + [math.inf]
        probs = np.zeros((2, 8))
        for low, high in zip(bounds[:-1], bounds[1:]):
            point = cuts[0] - 1.0 if low == -math.inf else (low + 1.0 if high == math.inf
                                                             else 0.5 * (low + high))
            i = int(self.read_index(np.array([point]), page_type, offset, soft_count, delta)[0])
            for s in range(LEVELS):
                mass = phi((high - mean[s]) / sigma[s]) - phi((low - mean[s]) / sigma[s])
                probs[int(gray_bit(s, page_type)), i] += mass / 4.0
        return probs

    def exact_llr(self, die, page_type, offset, soft_count, delta=SOFT_DELTA):
        probs = self.index_probabilities(die, page_type, offset, soft_count, delta)
        return llr_of(probs)


def phi(x):
    if x == math.inf:
        return 1.0
    if x == -math.inf:
        return 0.0
    return 0.5 * math.erfc(-x / math.sqrt(2.0))


def llr_of(probs):
    seen = (probs[0] > 0) & (probs[1] > 0)
    llr = np.zeros(8)
    llr[seen] = np.log(probs[0, seen] / probs[1, seen])
    return llr


def round_away(x):
    return np.sign(x) * np.floor(np.abs(x) + 0.5)


def llr_table(probs):
    """4-bit table for one die: the exact LLRs scaled so that the largest reachable magnitude is
    7, rounded to nearest with ties away from zero, and never rounded to zero from a non-zero
    LLR. Indices that no read can produce get 0."""
    llr = llr_of(probs)
    peak = np.abs(llr).max()
    if peak == 0:
        return np.zeros(8, np.int64)
    table = np.clip(round_away(llr * LLR_MAX / peak), -LLR_MAX, LLR_MAX).astype(np.int64)
    table[(table == 0) & (llr != 0)] = np.sign(llr[(table == 0) & (llr != 0)]).astype(np.int64)
    return table


def pooled_table(die_model, die, offset, soft_count, delta=SOFT_DELTA):
    """One table per die serves every page type, so it is built from their pooled statistics."""
    probs = sum(die_model.index_probabilities(die, p, offset, soft_count, delta)
                for p in range(PAGE_TYPES))
    return llr_table(probs / PAGE_TYPES)


def table_word(table):
    return sum((int(v) & 0xF) << (4 * i) for i, v in enumerate(table))


class ReadFrame:
    """One frame through the channel: codeword, read indices and the decoders' inputs."""

    def __init__(self, codeword, transmitted_bits, index, page_type, exact):
        self.codeword = codeword
        self.transmitted_bits = transmitted_bits
        self.index = index
        self.page_type = page_type
        self.exact = exact


def make_frames(code, z, die_model, count, seed, die=0, page_types=(0, 1, 2), meta_len=64,
                offset=0, soft_count=2, delta=SOFT_DELTA, first_wordline=0):
    """Random codewords on the given page types in turn, every page of each wordline programmed
    with random data. Scrambled payloads are uniform, so the payload bits are drawn directly."""
    rng = np.random.default_rng(seed)
    exact = {p: die_model.exact_llr(die, p, offset, soft_count, delta) for p in page_types}
    payload = 8 * (codec.FRAME_DATA_BYTES[z] + meta_len + 4)
    frames = []
    for f in range(count):
        page_type = page_types[f % len(page_types)]
        page = page_type << 26 | (first_wordline + f)
        codeword = code.encode(z, rng.integers(0, 2, payload).astype(np.uint8))
        transmitted = np.concatenate([codeword[:payload], codeword[code.kb * z:]])
        n = len(transmitted)
        states_bits = rng.integers(0, 2, (PAGE_TYPES, n)).astype(np.int64)
        states_bits[page_type] = transmitted
        value = states_bits[0] | states_bits[1] << 1 | states_bits[2] << 2
        states = np.argsort(np.asarray(GRAY))[value]
        vth = die_model.voltages(die, page, states)
        index = die_model.read_index(vth, page_type, offset, soft_count, delta)
        frames.append(ReadFrame(codeword, n, index, page_type, exact[page_type]))
    return frames


def spread(code, z, frames, values):
    """Per-frame values of the transmitted bits placed at their codeword positions; shortened
    positions are returned in a mask."""
    payload = frames[0].transmitted_bits - code.mb * z
    out = np.zeros((len(frames), code.nb * z), values[0].dtype)
    for row, value in enumerate(values):
        out[row, :payload] = value[:payload]
        out[row, code.kb * z:] = value[payload:]
    known = np.zeros(code.nb * z, bool)
    known[payload:code.kb * z] = True
    return out, known


def self_test():
    errors = []

    # splitmix64 reference values
    if int(mix64(np.uint64(0))) != 0xE220A8397B1DCDAF:
        errors.append("mix64(0)")

    # sensing follows the gray code at nominal levels: each state reads its own bits
    die_model = TlcDie()
    for p in range(PAGE_TYPES):
        bits = die_model.sense(die_model.mean.copy(), p, 0)
        if bits.tolist() != [(g >> p) & 1 for g in GRAY]:
            errors.append(f"page type {p}: nominal state means read wrong bits")

    # levels per page type: 1, 2 and 4
    for p, count in zip(range(PAGE_TYPES), (1, 2, 4)):
        changes = sum(gray_bit(s, p) != gray_bit(s - 1, p) for s in range(1, LEVELS))
        if changes != count:
            errors.append(f"page type {p} is read at {changes} levels")

    # index probabilities sum to one and match a sampled histogram
    die_model = TlcDie(sigma_scale=1.6)
    die_model.retention[2] = 60.0
    for p in range(PAGE_TYPES):
        probs = die_model.index_probabilities(2, p, -1, 2)
        if not np.allclose(probs.sum(axis=1), 1.0):
            errors.append(f"page type {p}: index probabilities do not sum to one")
        rng = np.random.default_rng(p)
        states = rng.integers(0, LEVELS, 400000)
        vth = die_model.voltages(2, p << 26 | 5, states)
        index = die_model.read_index(vth, p, -1, 2)
        bit = gray_bit(states, p)
        for b in range(2):
            hist = np.bincount(index[bit == b], minlength=8) / np.count_nonzero(bit == b)
            if np.abs(hist - probs[b]).max() > 0.004:
                errors.append(f"page type {p} bit {b}: sampled {hist.round(4)}, exact {probs[b].round(4)}")
        reach = set(np.unique(index).tolist())
        if not reach <= {0, 2, 3, 4, 5, 7}:
            errors.append(f"page type {p}: unexpected read indices {sorted(reach)}")

    # table rule: sign of the hard read, weak entries below strong ones, peak 7
    table = pooled_table(TlcDie(sigma_scale=1.5), 0, 0, 2)
    signs = np.sign(table[[0, 2, 4, 7, 5, 3]]).tolist()
    if np.abs(table).max() != LLR_MAX or signs != [1, 1, 1, -1, -1, -1] or table[1] or table[6] \
            or not table[0] > table[2] > 0 or not table[7] < table[5] < 0:
        errors.append(f"table {table.tolist()} breaks the rule")

    # frames: the strong indices carry the written bit at nominal noise
    code = codec.Code(codec.CASES / "code_mb9.txt")
    frames = make_frames(code, 256, TlcDie(), 3, 7)
    for f in frames:
        llr, _ = spread(code, 256, [f], [f.exact[f.index]])
        wrong = np.count_nonzero((llr[0] < 0) != (f.codeword == 1))
        if wrong > 40:
            errors.append(f"frame on page type {f.page_type}: {wrong} wrong signs at nominal noise")

    for error in errors:
        print("error:", error)
    print(f"FAIL: tlc-channel: {len(errors)} errors" if errors else "PASS: tlc-channel")
    return not errors


if __name__ == "__main__":
    sys.exit(0 if self_test() else 1)
