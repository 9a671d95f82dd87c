#!/usr/bin/env python3
"""Precheck test vectors from the codec model: hard planes, thresholds and expected verdicts.

python3 dv/unit/pc/gen_pc_vectors.py --z 256 --out <file>
"""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import codec  # noqa: E402

VERDICT = {"decode": 0, "bypass": 1, "skip": 2, "erased": 3}


def verdict(ones, weight, erased_threshold, skip_threshold):
    if erased_threshold and ones >= erased_threshold:
        return VERDICT["erased"]
    if weight == 0:
        return VERDICT["bypass"]
    if skip_threshold and weight >= skip_threshold:
        return VERDICT["skip"]
    return VERDICT["decode"]


def make_frame(code, z, rng, kind, errors):
    frames_per_sector = 256 // z
    meta = int(rng.integers(0, 9)) * 8
    data_meta = rng.integers(0, 256, codec.FRAME_DATA_BYTES[z] + meta // frames_per_sector,
                             dtype=np.uint8).tobytes()
    die, page = int(rng.integers(8)), int(rng.integers(1 << 31))
    transmitted, codeword = codec.encode_frame(code, z, die, page, data_meta)
    n_tx = len(transmitted)
    payload_bits = n_tx - code.mb * z
    if kind == "ones":
        transmitted[:] = 1
    elif kind == "zeros":
        transmitted[:] = 0
    flips = rng.choice(n_tx, errors, replace=False) if errors else []
    for n in flips:
        transmitted[n] ^= 1
    received = np.zeros(code.nb * z, np.uint8)
    received[:payload_bits] = transmitted[:payload_bits]
    received[code.kb * z:] = transmitted[payload_bits:]
    ones = int(transmitted.sum())
    weight = int(code.syndrome(z, received).sum())
    payload_cols = -(-payload_bits // z)
    words = []
    for col in range(payload_cols):
        block = received[col * z:(col + 1) * z].copy()
        words.append((col, block))
    for t in range(code.mb):
        col = code.kb + t
        words.append((col, received[col * z:(col + 1) * z].copy()))
    return payload_bits, ones, weight, words


def to_hex(bits):
    return "%0*x" % (len(bits) // 4, int("".join(str(b) for b in bits[::-1]), 2))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--z", type=int, default=256)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--frames", type=int, default=10, help="frames per code")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    z = args.z
    rng = np.random.default_rng(args.seed)
    codes = [codec.Code(p) for p in sorted(codec.CASES.glob("code_*.txt"))]
    lines = ["codes %d" % len(codes)]
    for code_id, code in enumerate(codes):
        lines.append("code %d %d %d %d" % (code_id, code.mb, code.nb, len(code.rows)))
        lines += ["%d %d %d" % e for e in zip(code.rows, code.cols, code.shifts)]

    # Frames alternate between codes. Error counts and threshold cases cycle so that every
    # verdict and both edges of each threshold come up on every code.
    plan = []
    error_cycle = [0, 1, 0, 2, 1, 40, 0, 400, 1, 3000]
    for index in range(args.frames):
        for code_id in range(len(codes)):
            plan.append((code_id, index))
    frames = []
    for number, (code_id, index) in enumerate(plan):
        code = codes[code_id]
        kind = "ones" if index == 3 else "zeros" if index == 5 else "random"
        errors = error_cycle[(index + code_id) % len(error_cycle)]
        payload_bits, ones, weight, words = make_frame(code, z, rng, kind, errors)
        case = (number + index) % 6
        if case == 0:
            erased_th, skip_th = 0, 0
        elif case == 1:
            erased_th, skip_th = ones, 0
        elif case == 2:
            erased_th, skip_th = ones + 1, weight
        elif case == 3:
            erased_th, skip_th = ones + 1, weight + 1
        elif case == 4:
            erased_th, skip_th = max(ones, 1), max(weight - 1, 1)
        else:
            erased_th, skip_th = int(rng.integers(1, 1 << 16)), int(rng.integers(1, 1 << 12))
        erased_th, skip_th = min(erased_th, 0xFFFF), min(skip_th, 0xFFFF)
        ecc_word = int(rng.integers(len(words))) if number % 7 == 4 else -1
        # garbage in the shortened lanes of the last payload column must not count
        rest = payload_bits % z
        if rest and number % 3 == 1:
            last = payload_bits // z
            col, block = words[last]
            block[rest:] = rng.integers(0, 2, z - rest)
            words[last] = (col, block)
        expect = verdict(ones, weight, erased_th, skip_th)
        frames.append((code_id, payload_bits, erased_th, skip_th, ecc_word, ones, weight, expect,
                       words))
    lines.append("frames %d" % len(frames))
    for (code_id, payload_bits, erased_th, skip_th, ecc_word, ones, weight, expect,
         words) in frames:
        lines.append("frame %d %d %d %d %d %d %d %d %d" % (code_id, payload_bits, erased_th,
                                                           skip_th, ecc_word, ones, weight,
                                                           expect, len(words)))
        lines += ["%d %s" % (col, to_hex(block)) for col, block in words]
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")
    counts = np.bincount([f[7] for f in frames], minlength=4)
    print("vectors: %d frames, verdicts decode %d bypass %d skip %d erased %d" %
          (len(frames), *counts))
    return 0 if counts.min() > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
