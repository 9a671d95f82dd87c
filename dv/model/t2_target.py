#!/usr/bin/env python3
"""Tier-2 target run: on the bit-exact model, tier 2 with two soft reads is within 0.25 dB of
floating-point sum-product at frame error rate 1e-2, over 2,000 frames per point on the 9-row code.

python3 dv/model/t2_target.py [--frames 2000] [--points 14.25,...] [--workers 3]

The channel is the testbench's TLC die with every state widened alike. The signal-to-noise ratio
is 20 log10(400 mV / sigma), with sigma that of the programmed states (58 mV in the testbench
die, 16.8 dB). Every frame is an upper page (four read levels, the weakest page type), read at
the nominal levels and at -4 and +4 steps. Both decoders see the same reads of the same frames:
sum-product the exact LLRs of each read index, tier 2 the 4-bit table of tlc_channel.llr_table.
A frame is in error when its decisions differ from the written codeword in any bit.
"""
import argparse
import concurrent.futures
import math
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import codec  # noqa: E402
import t2_model  # noqa: E402
import t2_reference  # noqa: E402
import tlc_channel  # noqa: E402

Z = 256
META = 64
TARGET_FER = 1e-2
TARGET_GAP_DB = 0.25
SPA_ITERATIONS = 100
PAGE_TYPE = 2
STATE_SPACING_MV = 400.0
SIGMA_MV = 58.0


def sigma_scale(snr_db):
    return STATE_SPACING_MV / 10 ** (snr_db / 20) / SIGMA_MV


def run_point(args):
    snr_db, frames, seed, limit, norm = args
    start = time.time()
    code = codec.Code(codec.CASES / "code_mb9.txt")
    payload = 8 * (codec.FRAME_DATA_BYTES[Z] + META + 4)
    die = tlc_channel.TlcDie(sigma_scale=sigma_scale(snr_db))
    table = tlc_channel.llr_table(die.index_probabilities(0, PAGE_TYPE, 0, 2))
    graph = t2_reference.Graph.from_code(code, Z, payload)
    schedule = t2_model.Schedule(code, Z, payload)
    spa_errors = t2_errors = raw = 0
    spa_iterations = t2_iterations = 0
    for first in range(0, frames, 250):
        count = min(250, frames - first)
        batch = tlc_channel.make_frames(code, Z, die, count, seed + first, page_types=(PAGE_TYPE,),
                                        first_wordline=first)
        words = np.array([f.codeword for f in batch])
        exact, _ = tlc_channel.spread(code, Z, batch, [f.exact[f.index] for f in batch])
        quantized, _ = tlc_channel.spread(code, Z, batch, [table[f.index] for f in batch])
        raw += np.count_nonzero((exact < 0) != words)

        spa = t2_reference.decode(graph, exact, SPA_ITERATIONS)
        spa_errors += np.count_nonzero((spa.xhat != words).any(axis=1))
        spa_iterations += int(spa.iterations.sum())

        tier2 = t2_model.decode(schedule, quantized, limit, False, 1, norm)
        t2_errors += sum(bool(np.any(r.xhat != w)) for r, w in zip(tier2, words))
        t2_iterations += sum(r.iterations for r in tier2)
    bits = frames * (payload + code.mb * Z)
    return dict(snr=snr_db, sigma=SIGMA_MV * sigma_scale(snr_db), table=table.tolist(),
                ber=raw / bits, spa=spa_errors, t2=t2_errors, frames=frames,
                spa_iterations=spa_iterations / frames, t2_iterations=t2_iterations / frames,
                seconds=time.time() - start)


def crossing(points, key):
    """SNR at which the frame error rate falls through 1e-2, interpolated in log10(FER) between
    the two neighbouring points that bracket it. A point without errors counts half a frame."""
    ordered = sorted(points, key=lambda p: p["snr"])
    rates = [max(p[key], 0.5) / p["frames"] for p in ordered]
    for low, high, fer_low, fer_high in zip(ordered, ordered[1:], rates, rates[1:]):
        if fer_low >= TARGET_FER > fer_high:
            t = (math.log10(fer_low) - math.log10(TARGET_FER)) / \
                (math.log10(fer_low) - math.log10(fer_high))
            return low["snr"] + t * (high["snr"] - low["snr"])
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--points", default="14.25,14.15,14.05,13.95,13.85,13.75")
    parser.add_argument("--workers", type=int, default=3)
    parser.add_argument("--limit", type=int, default=20, help="T2_CTRL iteration limit")
    parser.add_argument("--norm", type=int, default=4, help="T2_CTRL normalization n")
    parser.add_argument("--seed", type=int, default=2000)
    parser.add_argument("--name", default="t2-target")
    args = parser.parse_args()
    start = time.time()
    snrs = [float(x) for x in args.points.split(",")]
    jobs = [(snr, args.frames, args.seed + 100000 * i, args.limit, args.norm)
            for i, snr in enumerate(snrs)]
    print(f"9-row code, Z = {Z}, {args.frames} upper-page frames per point, two soft reads; "
          f"sum-product up to {SPA_ITERATIONS} iterations, tier 2 limit {args.limit}, "
          f"n = {args.norm}, normal mode")
    print(f"{'SNR dB':>7} {'sigma mV':>8} {'raw BER':>9} {'FER SPA':>8} {'FER T2':>8} "
          f"{'it SPA':>6} {'it T2':>6}  LLR table", flush=True)
    points = []
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.workers) as pool:
        for p in pool.map(run_point, jobs):
            points.append(p)
            print(f"{p['snr']:7.2f} {p['sigma']:8.2f} {p['ber']:9.2e} {p['spa'] / p['frames']:8.4f} "
                  f"{p['t2'] / p['frames']:8.4f} {p['spa_iterations']:6.2f} "
                  f"{p['t2_iterations']:6.2f}  {p['table']}", flush=True)
    spa_db = crossing(points, "spa")
    t2_db = crossing(points, "t2")
    print(f"run time {time.time() - start:.0f} s")
    if spa_db is None or t2_db is None:
        print(f"FAIL: {args.name}: FER 1e-2 is not bracketed by the points "
              f"(sum-product {spa_db}, tier 2 {t2_db})")
        return 1
    gap = t2_db - spa_db
    print(f"FER 1e-2 at {spa_db:.3f} dB (sum-product) and {t2_db:.3f} dB (tier 2): "
          f"gap {gap:.3f} dB, target {TARGET_GAP_DB} dB")
    if gap > TARGET_GAP_DB:
        print(f"FAIL: {args.name}: tier 2 is {gap:.3f} dB from sum-product at FER 1e-2")
        return 1
    print(f"PASS: {args.name}: gap {gap:.3f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
