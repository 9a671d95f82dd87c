#!/usr/bin/env python3
"""Self-test of the tier-1 model: table invariants, schedule invariants and a comparison with
floating-point sum-product decoding on the same frames."""
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import codec  # noqa: E402
import t1_explore  # noqa: E402
import t1_model as model  # noqa: E402

CASES = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
errors = []


def check(condition, message):
    if not condition:
        errors.append(message)


def lfsr_step(state):
    return ((state << 1) & 0x7FFFFFFF) | (((state >> 30) ^ (state >> 27)) & 1)


def check_tables():
    for beta in range(4):
        for k in range(1, model.KMAX + 1):
            params = model.transfer_params(beta, k)
            for j in range(k + 1):
                for x in range(-model.S_MAX, model.S_MAX + 1):
                    y = model.transfer(x, j, beta, k, params)
                    check(abs(y) <= model.S_MAX, f"transfer {beta} {k} {j} {x} out of range")
                    check(y == -model.transfer(-x, k - j, beta, k, params),
                          f"transfer {beta} {k} {j} {x} breaks the symmetry rule")
            if k % 2 == 0:
                a, b, c, d = params[k // 2]
                check(b == 0 and d == -c, f"middle message of {beta} {k} is not odd")
            zero = [model.transfer(x, 0, beta, k, params) for x in range(-model.S_MAX, 0)]
            check(all(y >= x for x, y in zip(range(-model.S_MAX, 0), zero)),
                  f"message 0 of {beta} {k} lowers a negative state")

    lut = model.threshold_lut()
    u = np.arange(1 << model.W)
    check(np.all(lut + lut[u ^ 0xFFFF] == -1), "threshold of U and of ~U do not sum to -1")
    check(np.all(np.diff(lut) <= 0), "threshold does not fall as U rises")
    check(lut.min() >= model.THETA_MIN and lut.max() <= -model.THETA_MIN - 1, "threshold range")
    for t in range(-40, 41):
        ideal = 1 / (1 + np.exp(t / model.SCALE))
        got = np.mean(lut >= t)
        check(abs(got - ideal) < 1 / 32, f"P(theta >= {t}) = {got:.4f}, ideal {ideal:.4f}")

    rng = np.random.default_rng(3)
    states = rng.integers(1, 1 << 31, 64)
    leapt, fresh = model.leap(states.copy())
    for s, s_leap, f in zip(states, leapt, fresh):
        x = int(s)
        for _ in range(model.W):
            x = lfsr_step(x)
        check(x == int(s_leap) and (x & 0xFFFF) == int(f), "leap differs from 16 single steps")
    for die, page, rung in ((0, 0, 0), (7, 0xFFFFFFFF, 255), (3, 0x12345678, 2)):
        seeds = model.generator_seeds(1, die, page, rung)
        check(all(0 < s < (1 << 31) for s in seeds), "zero or wide seed")
        check(len(set(seeds)) == len(seeds), "repeated seed within a frame")


class RandomCode:
    """A legal code with random information columns, as the code table accepts it."""

    def __init__(self, rng, mb, nb, weights, rows=None):
        self.mb, self.nb, self.kb = mb, nb, nb - mb
        entries = []
        for col in range(self.kb):
            weight = int(rng.choice(weights))
            pool = rows if rows is not None else range(mb)
            picks = sorted(int(r) for r in rng.choice(list(pool), weight, replace=False))
            entries += [(r, col, int(rng.integers(256))) for r in picks]
        r_mid = mb // 2
        entries += [(0, self.kb, 1), (r_mid, self.kb, 0), (mb - 1, self.kb, 1)]
        for t in range(1, mb):
            entries += [(t - 1, self.kb + t, 0), (t, self.kb + t, 0)]
        self.rows, self.cols, self.shifts = (np.array(x, np.int64) for x in zip(*entries))


def check_packing():
    # every set of up to five rows fits an empty cycle in one of the two preference orders
    import itertools
    for size in range(1, model.COLUMN_WEIGHT_MAX + 1):
        for rows in itertools.combinations(range(16), size):
            check(model.place_column(rows, 0) is not None, f"rows {rows} do not fit a cycle")
    for slot in range(model.SLOTS):
        check(len(model.slot_rows(slot)) <= 6, f"slot {slot} reads more than six rows")
    for row in range(16):
        check(len(set(model.row_slots(row))) == 3, f"row {row} is not served by three slots")

    # random and skewed legal codes: one cycle per column at most, slots in the row's set,
    # one entry per slot and one column per bank in every cycle
    rng = np.random.default_rng(11)
    codes = [RandomCode(rng, int(rng.integers(8, 17)), 160, (3, 4, 5)) for _ in range(20)]
    codes += [RandomCode(rng, 16, 140, (5,), rows=(1, 2, 3, 4, 5, 9, 10, 11, 12, 13)),
              RandomCode(rng, 8, 160, (3,), rows=(0, 1, 2))]
    for code in codes:
        pk = model.Packing(code)
        check(pk.words <= code.nb, f"a code of {code.nb} columns packs into {pk.words} cycles")
        for cycle in range(pk.words):
            members = np.flatnonzero(pk.cycle == cycle)
            check(len(set(pk.slot[members])) == len(members), f"cycle {cycle} reuses a slot")
            cols = sorted(set(code.cols[members]))
            check(len(set(c % model.SLOTS for c in cols)) == len(cols), f"cycle {cycle} bank")
        for e in range(len(code.rows)):
            check(pk.slot[e] in model.row_slots(int(code.rows[e])), "slot outside the row's set")
        for col in range(code.nb):
            check(len(set(pk.cycle[code.cols == col])) == 1, f"column {col} spans two cycles")


def check_decoder(code):
    z, meta = 256, 64
    sch = model.Schedule(code, z, model.payload_bits(z, meta))
    frames, words = t1_explore.make_frames(code, z, meta, 3e-3, 6, 11)
    runs = model.decode(sch, frames, k=4, beta=0, alpha=5, cap=12, keep_decisions=True)
    for i, (res, word) in enumerate(zip(runs, words)):
        for p, (weight, dec) in enumerate(zip(res.syndrome_weight, res.decisions)):
            check(weight == int(codec.Code.syndrome(code, z, dec).sum()),
                  f"frame {i} pass {p}: running syndrome differs from H*x")
            check(not np.any(dec.reshape(code.nb, z)[~sch.lane_ok]), "shortened lane set")
        if res.converged:
            check(not codec.Code.syndrome(code, z, res.xhat).any(), f"frame {i}: H*x != 0")
        else:
            check(res.passes == 12, f"frame {i}: failed before the cap")
        hard = frames[i].hard
        check(res.corrected_0to1 == int(np.sum((res.xhat == 1) & (hard == 0))), "count 0 to 1")
        check(res.corrected_1to0 == int(np.sum((res.xhat == 0) & (hard == 1))), "count 1 to 0")

        # one frame alone decodes as in the batch, and a lower cap ends at that pass
        alone = model.decode(sch, [frames[i]], k=4, beta=0, alpha=5, cap=12)[0]
        check(np.array_equal(alone.xhat, res.xhat) and alone.stop_cycle == res.stop_cycle,
              f"frame {i}: batch and single decode differ")
        for cap in (1, 3):
            short = model.decode(sch, [frames[i]], k=4, beta=0, alpha=5, cap=cap)[0]
            if short.converged:
                check(short.stop_cycle == res.stop_cycle, f"frame {i} cap {cap}: other stop")
            else:
                check(np.array_equal(short.xhat, res.decisions[cap]),
                      f"frame {i} cap {cap}: decisions differ from the pass snapshot")
    return runs, words


def sum_product(code, z, bits, hard, ber, iterations=50):
    """Flooding sum-product on the unshortened part; shortened bits are known zeros."""
    checks, variables = code.edges(z)
    ok = np.zeros(code.nb * z, bool)
    ok[:bits] = True
    ok[code.kb * z:] = True
    keep = ok[variables]
    checks, variables = checks[keep], variables[keep]
    order = np.argsort(checks, kind="stable")
    checks, variables = checks[order], variables[order]
    prior = np.where(hard == 1, -1.0, 1.0) * np.log((1 - ber) / ber)
    prior[~ok] = 50.0
    r = np.zeros(len(checks))
    x = (prior < 0).astype(np.uint8)
    for it in range(1, iterations + 1):
        total = prior + np.bincount(variables, r, minlength=prior.size)
        q = total[variables] - r
        t = np.tanh(np.clip(q, -30, 30) / 2)
        mag = np.log(np.maximum(np.abs(t), 1e-300))
        neg = (t < 0).astype(np.int64)
        mag_sum = np.bincount(checks, mag)[checks] - mag
        neg_sum = np.bincount(checks, neg)[checks] - neg
        prod = np.exp(mag_sum) * np.where(neg_sum % 2, -1.0, 1.0)
        r = 2 * np.arctanh(np.clip(prod, -1 + 1e-12, 1 - 1e-12))
        total = prior + np.bincount(variables, r, minlength=prior.size)
        x = (total < 0).astype(np.uint8)
        if not code.syndrome(z, x).any():
            return x, it
    return x, None


def compare_spa(code):
    z, meta = 256, 64
    bits = model.payload_bits(z, meta)
    sch = model.Schedule(code, z, bits)
    print("raw BER  frames  SPA fails  SPA iter  model fails  model passes")
    for ber, count in ((1e-3, 10), (3e-3, 10), (5e-3, 10)):
        frames, words = t1_explore.make_frames(code, z, meta, ber, count, 5)
        runs = model.decode(sch, frames, k=4, beta=0, alpha=5, cap=16)
        spa_fail = model_fail = 0
        spa_iters = []
        for frame, res, word in zip(frames, runs, words):
            x, it = sum_product(code, z, bits, frame.hard, ber)
            spa_ok = it is not None and np.array_equal(x, word)
            spa_fail += not spa_ok
            spa_iters += [it] if spa_ok else []
            model_ok = res.converged and np.array_equal(res.xhat, word)
            model_fail += not model_ok
            check(not res.converged or model_ok, f"BER {ber}: model converged to another word")
            if ber <= 1e-3:
                check(spa_ok and model_ok, f"BER {ber}: a frame failed")
        print(f"{ber:8.0e} {count:7} {spa_fail:10} {np.mean(spa_iters or [0]):9.1f} "
              f"{model_fail:12} {np.mean([r.passes for r in runs]):13.2f}")


def main():
    check_tables()
    check_packing()
    code = codec.Code(CASES / "code_mb9.txt")
    check_decoder(code)
    compare_spa(code)
    for message in errors[:20]:
        print("error:", message)
    print(f"FAIL: t1-model: {len(errors)} errors" if errors else "PASS: t1-model")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
