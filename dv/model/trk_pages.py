#!/usr/bin/env python3
"""Codewords of the pages that the top-level tracker run programs into the testbench's NAND model.

python3 dv/model/trk_pages.py --z 256 --channels 4 --out pages.txt

Group g is read at retention level g of rl_tracker.RETENTION_MV, on channel g mod channels, in
pass g // channels. Each output line gives one frame:

page <group> <channel> <die> <index> <page> <data seed> <frame> <n_tx> <transmitted bits in hex>

Sector byte b of a page is mix64(data seed ^ b) & 0xFF, and its metadata is empty.
"""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import codec  # noqa: E402
import rl_tracker  # noqa: E402
import tlc_channel  # noqa: E402

DIES = 8
READS_PER_DIE = rl_tracker.WARMUP_READS + 32
WORDLINE_BASE = 0x200000
SCRAMBLER_TAPS = codec.SCRAMBLER_TAPS


def scrambler(seed, length):
    """Output bits of the codec chapter's scrambler: o(n + 32) = o(n) ^ o(n + 10) ^ o(n + 30) ^
    o(n + 31), with o(0) to o(31) the seed from bit 31 down."""
    out = [(seed >> (31 - k)) & 1 for k in range(32)]
    for n in range(length - 32):
        out.append(out[n] ^ out[n + 10] ^ out[n + 30] ^ out[n + 31])
    return np.array(out[:length], np.uint8)


def sector_bytes(data_seed, size):
    index = np.arange(size, dtype=np.uint64)
    return (tlc_channel.mix64(np.uint64(data_seed) ^ index) & np.uint64(0xFF)).astype(np.uint8)


def page_of(group, die, index, page_type):
    wordline = WORDLINE_BASE | group << 12 | die << 8 | index
    return page_type << 26 | wordline


def hex_of(bits):
    padded = np.zeros(-(-len(bits) // 8) * 8, np.uint8)
    padded[:len(bits)] = bits
    text = np.packbits(padded, bitorder="little")[::-1].tobytes().hex()
    return text[-(-len(bits) // 4):] if len(text) > -(-len(bits) // 4) else text


def frames(code, z, group, channel, die, index, page_type):
    page = page_of(group, die, index, page_type)
    data_seed = (group << 16 | die << 8 | index) + 1
    data = sector_bytes(data_seed, 4096)
    rows = []
    for frame, data_meta in codec.sector_frames(data, b"", z):
        frame_page = page | frame << 31
        payload = codec.to_bits(codec.frame_payload(data_meta))
        payload ^= scrambler(codec.scrambler_seed(die, frame_page), len(payload))
        codeword = code.encode(z, payload)
        transmitted = np.concatenate([payload, codeword[code.kb * z:]])
        rows.append((frame, page, data_seed, transmitted))
    return rows


def self_test(code):
    errors = []
    for seed in (1, 0x9E3779B9, 0xFFFFFFFF):
        if not np.array_equal(scrambler(seed, 300), codec.scrambler(seed, 300)):
            errors.append(f"scrambler differs from the codec model for seed {seed:08x}")
    for z in (256, 128):
        for frame, page, _, transmitted in frames(code, z, 1, 0, 3, 5, 2):
            data = sector_bytes((1 << 16 | 3 << 8 | 5) + 1, 4096)
            _, data_meta = codec.sector_frames(data, b"", z)[frame]
            reference, _ = codec.encode_frame(code, z, 3, page | frame << 31, data_meta)
            if not np.array_equal(reference, transmitted):
                errors.append(f"frame {frame} at z {z} differs from codec.encode_frame")
    bits = np.array([1, 0, 0, 0, 0, 1], np.uint8)
    if hex_of(bits) != "21":
        errors.append(f"hex of {bits} is {hex_of(bits)}")
    for error in errors:
        print("error:", error)
    return not errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--z", type=int, required=True)
    parser.add_argument("--channels", type=int, required=True)
    parser.add_argument("--code", default=str(codec.CASES / "code_mb9.txt"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reads", type=int, default=READS_PER_DIE, help="pages per die and level")
    parser.add_argument("--dies", type=int, default=DIES, help="dies per level, from die 0")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if not 1 <= args.dies <= DIES:
        parser.error(f"--dies must be 1 to {DIES}")
    code = codec.Code(args.code)
    if not self_test(code):
        print("FAIL: trk-pages: generator self-test")
        return 1
    rng = np.random.default_rng(args.seed)
    lines = []
    for group in range(len(rl_tracker.RETENTION_MV)):
        channel = group % args.channels
        for die in range(DIES):
            for index in range(args.reads):
                # the page type is drawn for every die, so a die's pages do not depend on --dies
                page_type = int(rng.integers(0, tlc_channel.PAGE_TYPES))
                if die >= args.dies:
                    continue
                for frame, page, data_seed, transmitted in frames(code, args.z, group, channel, die,
                                                                  index, page_type):
                    lines.append(f"page {group} {channel} {die} {index} {page:08x} {data_seed} "
                                 f"{frame} {len(transmitted)} {hex_of(transmitted)}\n")
    pathlib.Path(args.out).write_text("".join(lines))
    print(f"trk-pages: {len(lines)} frames written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
