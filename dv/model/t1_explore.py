#!/usr/bin/env python3
"""Choose the tier-1 parameters on the bit-exact model.

The packing table gives the cycles per pass of every test code for the unbound schedule, for the
bound network with every column in one cycle and window sizes 1 to 4, and for columns allowed
over two cycles. A grid of k, beta and alpha then runs on a few frames of the 9-row code at raw
BER 1e-3, and the best settings and the recommended one run on 200 frames, which gives the cycle
figure of the target.
"""
import argparse
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import codec  # noqa: E402
import t1_model as model  # noqa: E402

CASES = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
RECOMMENDED = (4, 0, 5)
BUDGET = 600
FRAME_GAP = 6


def make_frames(code, z, meta, ber, count, seed):
    """Random sectors, encoded as the codec chapter states, read with independent bit errors."""
    rng = np.random.default_rng(seed)
    data_bytes = codec.FRAME_DATA_BYTES[z] + meta * z // 256
    bits = model.payload_bits(z, meta)
    frames, words = [], []
    for _ in range(count):
        die, page = int(rng.integers(8)), int(rng.integers(1 << 32))
        data = rng.integers(0, 256, data_bytes, dtype=np.uint8).tobytes()
        transmitted, word = codec.encode_frame(code, z, die, page, data)
        read = transmitted ^ (rng.random(transmitted.size) < ber).astype(np.uint8)
        hard = np.zeros(code.nb * z, np.uint8)
        hard[:bits] = read[:bits]
        hard[code.kb * z:] = read[bits:]
        frames.append(model.Frame(hard, die=die, page=page, rung=0))
        words.append(word)
    return frames, words


class Job:
    def __init__(self, code_path, z, meta, ber, count, seed, cap, t1_seed):
        self.code = codec.Code(code_path)
        self.z, self.cap, self.t1_seed = z, cap, t1_seed
        self.schedule = model.Schedule(self.code, z, model.payload_bits(z, meta))
        self.frames, self.words = make_frames(self.code, z, meta, ber, count, seed)

    def __call__(self, setting):
        k, beta, alpha = setting
        results = model.decode(self.schedule, self.frames, k=k, beta=beta, alpha=alpha,
                               cap=self.cap, t1_seed=self.t1_seed)
        right = [r.converged and np.array_equal(r.xhat, w) for r, w in zip(results, self.words)]
        wrong = sum(r.converged for r in results) - sum(right)
        return {
            "setting": setting,
            "frames": len(results),
            "failed": len(results) - sum(right) - wrong,
            "wrong": wrong,
            "passes": float(np.mean([r.passes for r in results])),
            "max_passes": max(r.passes for r in results),
            "cycles": float(np.mean([r.cycles for r in results])),
        }


JOB = None


def init(*args):
    global JOB
    JOB = Job(*args)


def work(setting):
    return JOB(setting)


def run(args, count, seed, settings):
    init_args = (args.code, args.z, args.meta, args.ber, count, seed, args.cap, args.t1_seed)
    with multiprocessing.Pool(args.jobs, initializer=init, initargs=init_args) as pool:
        return pool.map(work, settings)


def pack_spread(code, window):
    """Cycles of each segment when a column may spread over two adjacent cycles."""
    def segment(cols):
        cycles = []
        for col in cols:
            rows = sorted(code.rows[code.cols == col], key=lambda r: (r % model.SLOTS, r))
            first = max(0, len(cycles) - window)
            for start in range(first, len(cycles) + 1):
                while len(cycles) < start + 2:
                    cycles.append(0)
                used = [cycles[start], cycles[start + 1]]
                ok = True
                for row in rows:
                    for k in range(2):
                        free = [s for s in model.row_slots(row) if not (used[k] >> s) & 1]
                        if free:
                            used[k] |= 1 << free[0]
                            break
                    else:
                        ok = False
                if ok:
                    cycles[start], cycles[start + 1] = used
                    break
            while cycles and cycles[-1] == 0:
                cycles.pop()
        return len(cycles)
    return segment(range(code.kb)), segment(range(code.kb, code.nb))


def packing_table(z, meta):
    bits = model.payload_bits(z, meta)
    print(f"cycles per pass at Z = {z}, M = {meta}: unbound, one cycle per column with window "
          f"1 to 4, two cycles per column with window {model.WINDOW}")
    for path in sorted(CASES.glob("code_*.txt")):
        code = codec.Code(path)
        payload_cols = -(-bits // z)
        active = int(np.count_nonzero((code.cols < payload_cols) | (code.cols >= code.kb)))
        bound = [model.Schedule(code, z, bits, model.Packing(code, w)).length for w in range(1, 5)]
        info, parity = pack_spread(code, model.WINDOW)
        print(f"{path.stem:>10} E {active:>3} unbound {-(-active // model.SLOTS):>3} "
              f"bound {' '.join(f'{n:>3}' for n in bound)} spread {info + parity:>3}")


def show(rows, gap):
    print(f"{'k':>2} {'beta':>4} {'alpha':>5} {'frames':>6} {'failed':>6} {'wrong':>5} "
          f"{'passes':>6} {'max':>4} {'cycles':>7} {'with G':>7}")
    for r in rows:
        k, beta, alpha = r["setting"]
        print(f"{k:>2} {beta:>4} {alpha:>5} {r['frames']:>6} {r['failed']:>6} {r['wrong']:>5} "
              f"{r['passes']:>6.2f} {r['max_passes']:>4} {r['cycles']:>7.1f} "
              f"{r['cycles'] + gap:>7.1f}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--code", default=str(CASES / "code_mb9.txt"))
    parser.add_argument("--z", type=int, default=256)
    parser.add_argument("--meta", type=int, default=64)
    parser.add_argument("--ber", type=float, default=1e-3)
    parser.add_argument("--cap", type=int, default=16)
    parser.add_argument("--t1-seed", type=int, default=1)
    parser.add_argument("--grid-frames", type=int, default=24)
    parser.add_argument("--frames", type=int, default=200)
    parser.add_argument("--finalists", type=int, default=3)
    parser.add_argument("--gap", type=int, default=FRAME_GAP,
                        help="cycles G between the end of one frame and the next pass 0")
    parser.add_argument("--jobs", type=int, default=min(8, multiprocessing.cpu_count()))
    args = parser.parse_args()
    start = time.time()

    packing_table(args.z, args.meta)
    print()

    grid = [(k, beta, alpha) for k in range(1, model.KMAX + 1) for beta in range(4)
            for alpha in range(8)]
    rows = run(args, args.grid_frames, 2, grid)
    rows.sort(key=lambda r: (r["failed"] + r["wrong"], r["cycles"]))
    print(f"grid: {args.grid_frames} frames per setting, cap {args.cap}, best ten")
    show(rows[:10], args.gap)

    finalists = [r["setting"] for r in rows[:args.finalists]]
    if RECOMMENDED not in finalists:
        finalists.append(RECOMMENDED)
    final = run(args, args.frames, 1, finalists)
    print(f"\nfinal: {args.frames} frames per setting, cap {args.cap}, G = {args.gap}")
    show(final, args.gap)

    chosen = next(r for r in final if r["setting"] == RECOMMENDED)
    total = chosen["cycles"] + args.gap
    print(f"\nrecommended k {RECOMMENDED[0]} beta {RECOMMENDED[1]} alpha {RECOMMENDED[2]}: "
          f"{total:.1f} cycles per codeword against {BUDGET} ({time.time() - start:.0f} s)")
    ok = total <= BUDGET and chosen["wrong"] == 0
    print("PASS: t1-explore" if ok else "FAIL: t1-explore: recommended setting misses the budget")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
