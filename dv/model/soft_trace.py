#!/usr/bin/env python3
"""Soft-rung trace of the drifted upper pages of the top-level tracker run: raw error rate at the
best level, the information of the soft read, and the decodes of that read by sum-product and by
the bit-exact tier-2 model, in both builds.

python3 dv/model/soft_trace.py [--sectors 48] [--drifts 180,240] [--builds small,large]

The pages are those of trk_pages.py for bench seed 1: retention level g, upper pages only, in the
order of the pages file. Each sector is swept on the bench's NAND model for its best offset (fewest
raw errors over its frames, the lowest on a tie). Its frames are then taken through the ladder from
a rung-0 base one step below, at and one step above that offset. The soft read is taken at the
hard rung with the lowest syndrome weight, base plus 0 and RETRY_TABLE[0:R], and decoded from:

exact     the exact LLR of each read index on the channel model, sum-product
bench     the LLR_TABLE that the read tests load, as integers, sum-product and tier 2
tracked   the 4-bit table of tlc_channel.llr_table from the die's statistics at its retention,
          pooled over the page types and over the two offsets where the soft rung reads when the
          base is within a step of the best level (base and base + RETRY_TABLE[0]), tier 2
soft      tlc_channel.pooled_table of the die at the soft read's own offset, tier 2
"""
import argparse
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import codec  # noqa: E402
import gen_ladder_cases as ladder_cases  # noqa: E402
import rl_tracker  # noqa: E402
import t2_model  # noqa: E402
import t2_reference  # noqa: E402
import tlc_channel  # noqa: E402
import trk_pages  # noqa: E402

UPPER = 2
BENCH_SEED = 1
BUILDS = {"small": (128, 2), "large": (256, 4)}
SWEEP = range(-40, 25)
RETRIES = 4
RETRY_TABLE = ladder_cases.RETRY_TABLE[:RETRIES]
BASE_SHIFTS = (-1, 0, 1)
SPA_ITERATIONS = 100
T2_CTRL = 0x4114
HISTOGRAM_SIGMAS = 6.0
TABLES = ("bench", "tracked", "soft")


def upper_sectors(group, seed=BENCH_SEED):
    """(die, index) of every upper page of the group, in the order of the pages file."""
    rng = np.random.default_rng(seed)
    found = []
    for g in range(len(rl_tracker.RETENTION_MV)):
        for die in range(trk_pages.DIES):
            for index in range(trk_pages.READS_PER_DIE):
                page_type = int(rng.integers(0, tlc_channel.PAGE_TYPES))
                if g == group and page_type == UPPER:
                    found.append((die, index))
    return found


def mutual_information(probs):
    """I(X; read index) in bits for equiprobable written bits."""
    probs = probs / probs.sum(axis=1, keepdims=True)
    mean = probs.mean(axis=0)
    seen = probs > 0
    terms = np.zeros_like(probs)
    terms[seen] = probs[seen] * np.log2(probs[seen] / np.broadcast_to(mean, probs.shape)[seen])
    return 0.5 * terms.sum()


def drifted_states(die_model, drift):
    states = np.arange(tlc_channel.LEVELS)
    mean = die_model.mean - drift * states / 7.0
    sigma = np.hypot(die_model.sigma, 0.25 * drift * states / 7.0)
    return mean, sigma


def level_probabilities(die_model, drift, level_offsets, soft_count):
    """P(read index | written bit) of the upper page with an offset of its own for every level,
    as index_probabilities gives it for one offset."""
    mean, sigma = drifted_states(die_model, drift)
    planes = tlc_channel.read_offsets(0, soft_count, ladder_cases.SOFT_DELTA)
    edges = [[die_model.level[k] + (level_offsets[k] + p) * die_model.level_step[k]
              for k in range(1, tlc_channel.LEVELS)] for p in planes]
    cuts = sorted({e for plane in edges for e in plane})
    bounds = [-np.inf] + cuts + [np.inf]
    probs = np.zeros((2, 8))
    for low, high in zip(bounds[:-1], bounds[1:]):
        point = cuts[0] - 1.0 if low == -np.inf else (low + 1.0 if high == np.inf
                                                      else 0.5 * (low + high))
        index = 0
        for plane, plane_edges in enumerate(edges):
            seen = sum(point >= e for e in plane_edges)
            index |= int(tlc_channel.gray_bit(seen, UPPER)) << plane
        for s in range(tlc_channel.LEVELS):
            mass = tlc_channel.phi((high - mean[s]) / sigma[s]) - \
                tlc_channel.phi((low - mean[s]) / sigma[s])
            probs[int(tlc_channel.gray_bit(s, UPPER)), index] += mass / 4.0
    return probs


def level_best_offsets(die_model, drift):
    """Offset of each level that splits its two neighbouring drifted states with the fewest
    errors."""
    mean, sigma = drifted_states(die_model, drift)
    best = [0]
    for k in range(1, tlc_channel.LEVELS):
        def errors(o):
            edge = die_model.level[k] + o * die_model.level_step[k]
            return (1 - tlc_channel.phi((edge - mean[k - 1]) / sigma[k - 1])) + \
                tlc_channel.phi((edge - mean[k]) / sigma[k])
        best.append(min(range(-40, 25), key=errors))
    return best


def unquantized_information(die_model, drift, points=200001):
    """I(X; threshold voltage) of the upper page, the bound of any read of it."""
    mean, sigma = drifted_states(die_model, drift)
    v = np.linspace(mean[0] - 8 * sigma[0], mean[-1] + 8 * sigma[-1], points)
    density = np.exp(-0.5 * ((v[:, None] - mean) / sigma) ** 2) / (sigma * np.sqrt(2 * np.pi))
    bits = tlc_channel.gray_bit(np.arange(tlc_channel.LEVELS), UPPER)
    p = np.stack([density[:, bits == b].sum(axis=1) / 4.0 for b in (0, 1)])
    mix = p.mean(axis=0)
    seen = p > 0
    terms = np.zeros_like(p)
    terms[seen] = p[seen] * np.log2(p[seen] / np.broadcast_to(mix, p.shape)[seen])
    return 0.5 * terms.sum() * (v[1] - v[0])


class Read:
    """One frame of a sector, programmed into the bench's NAND model."""

    def __init__(self, code, z, channel, die, frame_page, transmitted, drift):
        self.code, self.z, self.channel, self.die = code, z, channel, die
        self.page = frame_page
        self.transmitted = transmitted
        self.payload_bits = len(transmitted) - code.mb * z
        self.vth = channel.voltages(die, frame_page, transmitted, drift)

    def codeword(self, bits):
        word = np.zeros(self.code.nb * self.z, np.asarray(bits).dtype)
        word[:self.payload_bits] = bits[:self.payload_bits]
        word[self.code.kb * self.z:] = bits[self.payload_bits:]
        return word

    def errors(self, offset):
        return int(np.count_nonzero(self.channel.sense(self.vth, self.page, offset)
                                    != self.transmitted))

    def soft_offset(self, base):
        """Offset of the hard rung with the lowest syndrome weight, the earliest on a tie."""
        offsets = [base] + [ladder_cases.retry_offset(base, r) for r in RETRY_TABLE]
        weights = [int(np.count_nonzero(self.code.syndrome(
            self.z, self.codeword(self.channel.sense(self.vth, self.page, o))))) for o in offsets]
        return offsets[weights.index(min(weights))]

    def index(self, offset):
        folded = np.zeros(len(self.transmitted), np.int64)
        for plane, level in enumerate(tlc_channel.read_offsets(offset, 2,
                                                               ladder_cases.SOFT_DELTA)):
            folded |= self.channel.sense(self.vth, self.page, level).astype(np.int64) << plane
        return folded


def sectors_of(code, z, channels, drift, count):
    group = rl_tracker.RETENTION_MV.index(drift)
    channel = ladder_cases.Channel(group % channels)
    sectors = []
    for die, index in upper_sectors(group)[:count]:
        reads = [Read(code, z, channel, die, page | frame << 31, transmitted, drift)
                 for frame, page, _, transmitted in
                 trk_pages.frames(code, z, group, group % channels, die, index, UPPER)]
        errors = np.array([sum(r.errors(o) for r in reads) for o in SWEEP])
        best = [o for o, e in zip(SWEEP, errors) if e == errors.min()]
        if best[0] == SWEEP[0] or best[-1] == SWEEP[-1]:
            raise RuntimeError(f"die {die} page {index}: best offset {best} at the sweep's edge")
        bits = sum(len(r.transmitted) for r in reads)
        sectors.append(dict(die=die, index=index, reads=reads, best=best[0],
                            ber=errors.min() / bits))
    return channel, sectors


def histogram_check(channel, drift, reads, offsets, indices):
    """The exact index probabilities must match the frames' own read indices."""
    errors = []
    for offset in sorted(set(offsets)):
        pick = [k for k, o in enumerate(offsets) if o == offset]
        written = np.concatenate([reads[k].transmitted for k in pick])
        seen = np.concatenate([indices[k] for k in pick])
        channel.die.retention[:] = drift
        exact = channel.die.index_probabilities(0, UPPER, offset, 2)
        for b in range(2):
            count = np.count_nonzero(written == b)
            hist = np.bincount(seen[written == b], minlength=8) / count
            bound = HISTOGRAM_SIGMAS * np.sqrt(exact[b] * (1 - exact[b]) / count) + 1e-5
            if np.any(np.abs(hist - exact[b]) > bound):
                errors.append(f"{drift:.0f} mV offset {offset} bit {b}: sampled {hist.round(5)}, "
                              f"exact {exact[b].round(5)}")
    return errors


def tracked_table(die_model, base):
    """Table of a die for the soft reads that a base within one step of the best level takes."""
    offsets = (base, ladder_cases.retry_offset(base, RETRY_TABLE[0]))
    probs = sum(die_model.index_probabilities(0, p, o, 2)
                for p in range(tlc_channel.PAGE_TYPES) for o in offsets)
    return tlc_channel.llr_table(probs / probs.sum(axis=1, keepdims=True))


def decoded(results, words):
    return np.array([bool(r.converged) and np.array_equal(r.xhat, w)
                     for r, w in zip(results, words)])


def run_point(code, build, drift, count):
    z, channels = BUILDS[build]
    channel, sectors = sectors_of(code, z, channels, drift, count)
    reads = [r for s in sectors for r in s["reads"]]
    payload = reads[0].payload_bits
    graph = t2_reference.Graph.from_code(code, z, payload)
    schedule = t2_model.Schedule(code, z, payload)
    limit, m, norm = T2_CTRL & 0xFF, T2_CTRL >> 8 & 3, T2_CTRL >> 12 & 0xF
    words = np.array([r.codeword(r.transmitted) for r in reads])
    frame_of = np.array([k for s in sectors for k in range(len(s["reads"]))])
    sector_of = np.array([i for i, s in enumerate(sectors) for _ in s["reads"]])

    channel.die.retention[:] = drift
    median_best = int(np.median([s["best"] for s in sectors]))
    bench = np.asarray(ladder_cases.LLR_TABLE)
    pooled = {o: tlc_channel.pooled_table(channel.die, 0, o, 2) for o in range(-24, 8)}
    tracked = {o: tracked_table(channel.die, o) for o in range(-24, 8)}
    per_level = level_best_offsets(channel.die, drift)
    common = [channel.die.index_probabilities(0, UPPER, median_best, c) for c in (0, 2)]
    own = [level_probabilities(channel.die, drift, per_level, c) for c in (0, 2)]
    info = dict(hard=mutual_information(common[0]), soft=mutual_information(common[1]),
                level_hard=mutual_information(own[0]), level_soft=mutual_information(own[1]),
                unquantized=unquantized_information(channel.die, drift),
                per_level=[per_level[k] for k in range(1, tlc_channel.LEVELS)
                           if tlc_channel.gray_bit(k, UPPER) != tlc_channel.gray_bit(k - 1, UPPER)])
    rows = []
    checks = []
    for shift in BASE_SHIFTS:
        bases = [s["best"] + shift for s in sectors for _ in s["reads"]]
        offsets = [r.soft_offset(b) for r, b in zip(reads, bases)]
        indices = [r.index(o) for r, o in zip(reads, offsets)]
        checks += histogram_check(channel, drift, reads, offsets, indices) if shift == 0 else []
        exact = []
        for r, o, i in zip(reads, offsets, indices):
            channel.die.retention[:] = drift
            exact.append(r.codeword(channel.die.exact_llr(0, UPPER, o, 2)[i]))
        tables = dict(bench=[bench] * len(reads), tracked=[tracked[b] for b in bases],
                      soft=[pooled[o] for o in offsets])
        llrs = {name: np.array([r.codeword(t[i]) for r, t, i in zip(reads, table, indices)])
                for name, table in tables.items()}
        hard = sum(r.errors(o) for r, o in zip(reads, offsets)) / sum(len(r.transmitted)
                                                                      for r in reads)
        ok = {}
        ok["spa exact"] = decoded_spa(graph, np.array(exact), words)
        ok["spa bench"] = decoded_spa(graph, llrs["bench"].astype(np.float64), words)
        for name, llr in llrs.items():
            normal = decoded(t2_model.decode(schedule, llr, limit, False, m, norm), words)
            relaxed = decoded(t2_model.decode(schedule, llr, limit, True, m, norm), words)
            ok[f"t2 {name}"] = normal
            ok[f"t2 relaxed {name}"] = relaxed
            ok[f"ladder {name}"] = normal | relaxed
        sectors_lost = {name: len(set(sector_of[~ok[f"ladder {name}"]].tolist()))
                        for name in TABLES}
        lost_by_frame = [int(np.count_nonzero(~ok["ladder bench"] & (frame_of == f)))
                         for f in range(frame_of.max() + 1)]
        rows.append(dict(shift=shift, offsets=offsets, hard=hard, ok=ok, sectors_lost=sectors_lost,
                         lost_by_frame=lost_by_frame))
    return dict(build=build, z=z, drift=drift, sectors=len(sectors), frames=len(reads),
                payload=payload, n_tx=len(reads[0].transmitted),
                ber=np.mean([s["ber"] for s in sectors]), median_best=median_best,
                best_range=(min(s["best"] for s in sectors), max(s["best"] for s in sectors)),
                info=info, tracked=tracked[median_best].tolist(), rows=rows, checks=checks)


def decoded_spa(graph, llr, words):
    result = t2_reference.decode(graph, llr, SPA_ITERATIONS)
    return result.converged & (result.xhat == words).all(axis=1)


def report(point):
    p = point
    rate = p["payload"] / p["n_tx"]
    print(f"\n{p['build']} build (Z = {p['z']}), {p['drift']:.0f} mV: {p['sectors']} upper-page "
          f"sectors, {p['frames']} frames; best offset {p['median_best']} (median, range "
          f"{p['best_range'][0]} to {p['best_range'][1]}), raw BER at the best offset "
          f"{p['ber']:.2e}")
    print(f"  information at offset {p['median_best']}: hard read {p['info']['hard']:.4f}, "
          f"soft read {p['info']['soft']:.4f} bit per cell, code rate {rate:.4f}; "
          f"tracked table there {p['tracked']}")
    print(f"  with an offset of its own for each upper-page level ({p['info']['per_level']}): "
          f"hard read {p['info']['level_hard']:.4f}, soft read {p['info']['level_soft']:.4f}; "
          f"unquantized voltage {p['info']['unquantized']:.4f}")
    names = ["spa exact", "spa bench"] + [f"{kind} {t}" for t in TABLES
                                          for kind in ("t2", "t2 relaxed", "ladder")]
    print(f"  {'base':>4} {'soft':>7} {'hard BER':>8} " + " ".join(names) + "  sectors lost " +
          "/".join(TABLES))
    for row in p["rows"]:
        spread = sorted(set(row["offsets"]))
        label = f"{spread[0]}..{spread[-1]}" if len(spread) > 1 else f"{spread[0]}"
        counts = " ".join(f"{int(np.count_nonzero(row['ok'][n])):>{len(n)}}" for n in names)
        lost = "/".join(str(row["sectors_lost"][t]) for t in TABLES)
        frames = (f", bench table frames lost by frame {row['lost_by_frame']}"
                  if len(row["lost_by_frame"]) > 1 else "")
        print(f"  {row['shift']:>+4} {label:>7} {row['hard']:8.2e} {counts}  {lost}{frames}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sectors", type=int, default=48, help="upper-page sectors per level")
    parser.add_argument("--drifts", default="180,240")
    parser.add_argument("--builds", default="small,large")
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)
    start = time.time()
    code = codec.Code(codec.CASES / ladder_cases.CODE)
    print(f"soft rung of the tracker run's upper pages, bench seed {BENCH_SEED}, R = {RETRIES} "
          f"with RETRY_TABLE {RETRY_TABLE}, delta {ladder_cases.SOFT_DELTA}, T2_CTRL "
          f"0x{T2_CTRL:04x}, bench LLR_TABLE {list(ladder_cases.LLR_TABLE)}; frames decoded "
          f"out of frames read; sum-product up to {SPA_ITERATIONS} iterations")
    failures = []
    points = 0
    for build in args.builds.split(","):
        for drift in (float(d) for d in args.drifts.split(",")):
            point = run_point(code, build, drift, args.sectors)
            report(point)
            failures += point["checks"]
            points += point["frames"] > 0
    print(f"\nrun time {time.time() - start:.0f} s")
    for failure in failures:
        print("error: exact index probabilities differ from the frames:", failure)
    if failures or not points:
        print(f"FAIL: soft-trace: {len(failures)} errors, {points} points")
        return 1
    print(f"PASS: soft-trace ({points} points; the exact LLRs match the frames' read indices)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
