#!/usr/bin/env python3
"""Self-test of read_model.py on hand-built runs, each written as a NAND log and a job log.

Usage: python3 dv/model/read_model_test.py
"""
import copy
import pathlib
import sys
import tempfile
import types

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import check_encoded  # noqa: E402
import codec  # noqa: E402
import read_model  # noqa: E402
import t1_model  # noqa: E402
import t2_model  # noqa: E402

T1_CTRL = 0x504

# the bench's ordinary table: unanimous planes firm, split planes follow plane 0 weakly
LLR_TABLE = (6, -6, 2, -2, 2, -2, 2, -6)
LLR_WORD = sum((v & 0xF) << (4 * i) for i, v in enumerate(LLR_TABLE))


class Run:
    """A hand-built run: the bench's side of the logs, with the completions the test expects."""

    def __init__(self, z=256, frames=1):
        self.z, self.frames = z, frames
        self.nand, self.jobs = [], [f"build z {z} channels 4 frames {frames} t1 4", "delta 4"]
        self.cycle = 100
        self.tag = 0
        self.request_id = {}
        self.codefiles = {}
        self.rng = np.random.default_rng(7)

    def code(self, code_id, name):
        self.codefiles[code_id] = codec.Code(codec.CASES / name)
        self.jobs.append(f"codefile {code_id} {name}")
        self.reg(read_model.REG_CODE_CTRL + 0x20 * code_id, 1)
        self.cycle += 3000

    def reg(self, addr, value):
        self.cycle += 10
        self.jobs.append(f"reg {self.cycle} {addr:04x} {value:08x}")

    def sector(self, meta):
        return self.rng.integers(0, 256, 4096 + meta, dtype=np.uint8).tobytes()

    def frame_bits(self, code_id, die, page, sector, meta, frame):
        size = codec.FRAME_DATA_BYTES[self.z]
        meta_size = meta // self.frames
        data_meta = (sector[frame * size:(frame + 1) * size]
                     + sector[4096 + frame * meta_size:4096 + (frame + 1) * meta_size])
        transmitted, _ = codec.encode_frame(self.codefiles[code_id], self.z, die,
                                            page | frame << 31, data_meta)
        return transmitted

    def read(self, channel, die, page, offset, bits, plane=0, soft=0, error=0):
        self.cycle += 50
        request = self.request_id.get(channel, 0)
        if plane == soft:
            self.request_id[channel] = request + 1
        padded = np.concatenate([bits, np.zeros(-len(bits) % 8, np.uint8)])
        text = np.packbits(padded, bitorder="little").tobytes()[::-1].hex()
        self.nand.append(f"read {channel} {request % 256} {die} {page:08x} {offset} {plane} "
                         f"{len(bits)} {text} {soft} {error} {self.cycle}")

    def soft_read(self, channel, die, page, offset, planes):
        """One soft request: planes read at offset, offset - 4 and offset + 4."""
        for plane, (bits, delta) in enumerate(zip(planes, (0, -4, 4))):
            self.read(channel, die, page, offset + delta, bits, plane=plane, soft=len(planes) - 1)

    def job(self, code_id, channel, die, page, meta, ring=0, expect=None):
        self.tag += 1
        self.cycle += 10
        self.jobs.append(f"job tag {self.tag} op 2 ring {ring} code {code_id} ch {channel} "
                         f"die {die} page {page:08x} meta {meta} cycle {self.cycle} z {self.z}")
        if expect is not None:
            self.jobs.append(f"expect {self.tag} {expect.hex()}")
        return self.tag

    def fault(self, tag, frame, channel, die, page, bits):
        """A frame-buffer fault in the hard plane read last, logged as the bench logs it."""
        self.cycle += 5
        self.jobs.append(f"fbfault tag {tag} frame {frame} ch {channel} die {die} page "
                         f"{page | frame << 31:08x} col 3 word 1 bits "
                         f"{' '.join(str(b) for b in bits)} cycle {self.cycle}")

    def t2_fault(self, tag, frame, bits, relaxed):
        """A tier-2 memory fault while the frame is held, logged as the bench logs it."""
        self.cycle += 5
        self.jobs.append(f"t2fault tag {tag} frame {frame} mem hard part 0 word 3 bits "
                         f"{' '.join(str(b) for b in bits)} relaxed {relaxed} cycle {self.cycle}")

    def refuse(self, tag, frame, addr=0x10000):
        """A write burst of the job answered SLVERR, logged as the memory model logs it."""
        self.cycle += 20
        self.jobs.append(f"axierr tag {tag} frame {frame} addr {addr:x} beats 4 resp 2 "
                         f"cycle {self.cycle}")

    def complete(self, tag, status, got, writes, rung=0, iterations=0, c01=0, c10=0, flags=1,
                 ring=0, soft=None):
        self.cycle += 100
        flags |= (ring << 4) | (2 if status == read_model.UNCORRECTABLE else 0)
        self.jobs.append(f"cpl tag {tag} status {status} flags {flags:02x} rung {rung} "
                         f"iter {iterations} corrected {c01 + c10} c01 {c01} c10 {c10} "
                         f"cycle {self.cycle}")
        self.jobs.append(f"got {tag} {got.hex()}")
        self.jobs.append(f"writes {tag} {writes}")
        if soft is not None:
            self.jobs.append(f"soft {tag} {soft.hex()}")

    def check(self, folder, name, rate=False):
        nand = pathlib.Path(folder) / f"{name}.nand.log"
        jobs = pathlib.Path(folder) / f"{name}.job.log"
        nand.write_text("\n".join(self.nand) + "\n")
        jobs.write_text("\n".join(self.jobs) + "\n")
        try:
            failures, _, _ = read_model.check_run(nand, jobs, rate=rate)
        except read_model.LogError as error:
            failures = [str(error)]
        return failures


def noisy(bits, ber, rng):
    flips = (rng.random(len(bits)) < ber).astype(np.uint8)
    return bits ^ flips, flips


def direct_decode(code, z, meta, die, page, hard_transmitted, rung=0, cap=16):
    """The tier-1 model called on its own, as the reference for the model's plumbing."""
    payload_bits = 8 * (codec.FRAME_DATA_BYTES[z] + meta * z // 256 + 4)
    word = np.zeros(code.nb * z, np.uint8)
    word[:payload_bits] = hard_transmitted[:payload_bits]
    word[code.kb * z:] = hard_transmitted[payload_bits:]
    schedule = t1_model.Schedule(code, z, payload_bits)
    result, = t1_model.decode(schedule, [t1_model.Frame(word, die, page, rung)], k=4, beta=0,
                              alpha=5, cap=cap, t1_seed=1)
    return result


def payload_of(z, meta):
    return 8 * (codec.FRAME_DATA_BYTES[z] + meta * z // 256 + 4)


def direct_soft(code, z, meta, llrs, relaxed=False, limit=20, m=1, norm=4):
    """The tier-2 model called on its own, on LLRs in transmitted order."""
    payload_bits = payload_of(z, meta)
    row = np.zeros(code.nb * z, np.int64)
    row[:payload_bits] = llrs[:payload_bits]
    row[code.kb * z:] = llrs[payload_bits:]
    result, = t2_model.decode(t2_model.Schedule(code, z, payload_bits), row[None, :],
                              limit=limit, relaxed=relaxed, m=m, norm=norm)
    return result


def planes_of(bits, flips, weak):
    """Three planes with the errors of flips, split across the planes where weak is set."""
    wrong = bits ^ flips
    return [wrong, np.where(weak, bits, wrong).astype(np.uint8), wrong]


def folded(planes):
    index = planes[0].astype(np.int64) | planes[1].astype(np.int64) << 1
    index |= planes[2].astype(np.int64) << 2
    return np.asarray(LLR_TABLE)[index]


def soft_data(llrs):
    nibbles = (np.asarray(llrs) & 0xF).astype(np.uint8)
    return (nibbles[0::2] | nibbles[1::2] << 4).tobytes()


def scenario_bypass_erased_decode():
    """Clean, erased and noisy reads on the large build, with the completions they must give."""
    run = Run()
    run.code(0, "code_mb9.txt")
    run.reg(read_model.REG_ERASED_THRESHOLD, 20000)
    run.reg(read_model.REG_LADDER, 0x2420)

    # clean read: bypass
    sector = run.sector(16)
    bits = run.frame_bits(0, 2, 0x00120005, sector, 16, 0)
    tag = run.job(0, 1, 2, 0x00120005, 16, expect=sector)
    run.read(1, 2, 0x00120005, 0, bits)
    run.complete(tag, read_model.OK, sector, 9)

    # erased page
    tag = run.job(0, 0, 3, 0x00130000, 0)
    run.read(0, 3, 0x00130000, 0, np.ones(8 * 4100 + 9 * 256, np.uint8))
    run.complete(tag, read_model.ERASED, b"\xa5" * 4096, 0)

    # noisy reads, with counts from the injected errors
    for index in range(3):
        meta = 8 * index
        page = 0x00200000 + index
        sector = run.sector(meta)
        bits = run.frame_bits(0, index, page, sector, meta, 0)
        hard, flips = noisy(bits, 1e-3, run.rng)
        result = direct_decode(run.codefiles[0], 256, meta, index, page, hard)
        assert result.converged
        c01 = int(np.count_nonzero(flips & (bits == 1)))
        c10 = int(np.count_nonzero(flips & (bits == 0)))
        tag = run.job(0, 2, index, page, meta, ring=index & 1, expect=sector)
        run.read(2, index, page, 0, hard)
        run.complete(tag, read_model.OK, sector, 9, iterations=result.passes, c01=c01, c10=c10,
                     ring=index & 1)
    return run


def scenario_retry():
    """A decode that fails at rung 0 and a clean read at base + RETRY_TABLE[0] on rung 1."""
    run = Run()
    run.code(0, "code_mb9.txt")
    run.reg(read_model.REG_LADDER, 0x2421)
    run.reg(read_model.REG_RETRY_TABLE, 0xFB)
    run.reg(read_model.REG_T1_ITER_CAP, 2)
    run.reg(read_model.REG_RL_OFFSET + 4 * (8 * 1 + 4), 3)
    sector = run.sector(64)
    page = 0x04000777
    bits = run.frame_bits(0, 4, page, sector, 64, 0)
    hard, _ = noisy(bits, 2e-2, run.rng)
    result = direct_decode(run.codefiles[0], 256, 64, 4, page, hard, cap=2)
    assert not result.converged
    tag = run.job(0, 1, 4, page, 64, expect=sector)
    run.read(1, 4, page, 3, hard)
    run.read(1, 4, page, -2, bits)
    run.complete(tag, read_model.OK, sector, 18, rung=1, iterations=0)
    return run


def scenario_rung0_only():
    """A failed rung 0 that ends the frame, with the passes of its decode and no later rung."""
    run = Run()
    run.code(0, "code_mb9.txt")
    run.reg(read_model.REG_T1_ITER_CAP, 3)
    sector = run.sector(8)
    page = 0x08000100
    bits = run.frame_bits(0, 7, page, sector, 8, 0)
    hard, _ = noisy(bits, 2e-2, run.rng)
    result = direct_decode(run.codefiles[0], 256, 8, 7, page, hard, cap=3)
    assert not result.converged
    tag = run.job(0, 3, 7, page, 8, expect=sector)
    run.read(3, 7, page, 0, hard)
    run.complete(tag, read_model.UNCORRECTABLE, b"\xa5" * 4104, 0, iterations=result.passes)
    return run


def scenario_miscorrection():
    """A planted weight-2 codeword of twin: zero syndrome, failing CRC, then the soft rung, whose
    tier-2 decodes converge to the same word in both modes."""
    run = Run()
    run.code(5, "code_twin.txt")
    run.reg(read_model.REG_LADDER, 0x2420)
    run.reg(read_model.REG_LLR_TABLE + 4 * (8 * 3 + 1), LLR_WORD)
    sector = run.sector(0)
    page = 0x00050001
    bits = run.frame_bits(5, 1, page, sector, 0, 0)
    bits[[5 * 256 + 9, 69 * 256 + 9]] ^= 1
    tag = run.job(5, 3, 1, page, 0)
    run.read(3, 1, page, 0, bits)
    run.soft_read(3, 1, page, 0, [bits] * 3)
    llrs = folded([bits] * 3)
    relaxed = direct_soft(run.codefiles[5], 256, 0, llrs, relaxed=True)
    assert relaxed.converged
    run.complete(tag, read_model.UNCORRECTABLE, b"\xa5" * 4096, 0, rung=2,
                 iterations=relaxed.iterations, flags=1 | 4, soft=soft_data(llrs))
    return run


def soft_setup(run, retries, channel, die, base):
    run.code(0, "code_mb9.txt")
    run.reg(read_model.REG_LADDER, 0x2420 | retries)
    run.reg(read_model.REG_T1_ITER_CAP, 2)
    for index, offset in enumerate((-4, 3, 6)):
        run.reg(read_model.REG_RETRY_TABLE + 4 * index, offset & 0xFF)
    run.reg(read_model.REG_RL_OFFSET + 4 * (8 * channel + die), base & 0xFF)
    run.reg(read_model.REG_LLR_TABLE + 4 * (8 * channel + die), LLR_WORD)


def scenario_soft():
    """Two hard rungs that tier 1 cannot decode, then a soft read at the rung of lower syndrome
    weight that tier 2 corrects; a second page whose hard rungs tie reads soft at rung 0."""
    run = Run()
    soft_setup(run, 1, 2, 3, 2)
    code = run.codefiles[0]
    sector = run.sector(0)
    page = 0x00610000
    bits = run.frame_bits(0, 3, page, sector, 0, 0)
    worse, _ = noisy(bits, 2.5e-2, run.rng)
    better, _ = noisy(bits, 1.5e-2, run.rng)
    for hard, rung in ((worse, 0), (better, 1)):
        assert not direct_decode(code, 256, 0, 3, page, hard, rung=rung, cap=2).converged
    flips = (run.rng.random(len(bits)) < 5e-3).astype(np.uint8)
    planes = planes_of(bits, flips, run.rng.random(len(bits)) < 0.5)
    result = direct_soft(code, 256, 0, folded(planes))
    assert result.converged
    tag = run.job(0, 2, 3, page, 0, expect=sector)
    run.read(2, 3, page, 2, worse)
    run.read(2, 3, page, -2, better)
    run.soft_read(2, 3, page, -2, planes)
    run.complete(tag, read_model.OK, sector, 9, rung=2, iterations=result.iterations,
                 c01=result.corrected_0to1, c10=result.corrected_1to0)

    # equal weights: the earlier rung's offset
    page = 0x00610001
    sector = run.sector(0)
    bits = run.frame_bits(0, 3, page, sector, 0, 0)
    hard, _ = noisy(bits, 2.5e-2, run.rng)
    assert not direct_decode(code, 256, 0, 3, page, hard, rung=1, cap=2).converged
    planes = planes_of(bits, flips, run.rng.random(len(bits)) < 0.5)
    result = direct_soft(code, 256, 0, folded(planes))
    assert result.converged
    tag = run.job(0, 2, 3, page, 0, expect=sector)
    run.read(2, 3, page, 2, hard)
    run.read(2, 3, page, -2, hard)
    run.soft_read(2, 3, page, 2, planes)
    run.complete(tag, read_model.OK, sector, 9, rung=2, iterations=result.iterations,
                 c01=result.corrected_0to1, c10=result.corrected_1to0)
    return run


def scenario_t2_fault():
    """Tier-2 memory faults on the soft rung: two flipped bits fail the attempt and the relaxed
    rung decodes the same LLRs, one flipped bit changes nothing."""
    run = Run()
    soft_setup(run, 1, 2, 3, 2)
    code = run.codefiles[0]
    for number, bits in enumerate(((5, 6), (9,))):
        sector = run.sector(0)
        page = 0x00670000 + number
        transmitted = run.frame_bits(0, 3, page, sector, 0, 0)
        hard, _ = noisy(transmitted, 2.5e-2, run.rng)
        assert not direct_decode(code, 256, 0, 3, page, hard, rung=0, cap=2).converged
        assert not direct_decode(code, 256, 0, 3, page, hard, rung=1, cap=2).converged
        flips = (run.rng.random(len(transmitted)) < 5e-3).astype(np.uint8)
        planes = planes_of(transmitted, flips, run.rng.random(len(transmitted)) < 0.5)
        result = direct_soft(code, 256, 0, folded(planes), relaxed=len(bits) == 2)
        assert result.converged
        tag = run.job(0, 2, 3, page, 0, expect=sector)
        run.read(2, 3, page, 2, hard)
        run.read(2, 3, page, -2, hard)
        run.soft_read(2, 3, page, 2, planes)
        run.t2_fault(tag, 0, bits, 0)
        run.complete(tag, read_model.OK, sector, 9, rung=2 + (len(bits) == 2),
                     iterations=result.iterations, c01=result.corrected_0to1,
                     c10=result.corrected_1to0)
    return run


def scenario_exhausted():
    """R = 0 on a page past every rung: UNCORRECTABLE at rung 2 with the folded LLRs as soft data,
    and the small build with frame 1 exhausted after frame 0 decoded."""
    run = Run()
    soft_setup(run, 0, 1, 5, -3)
    sector = run.sector(8)
    page = 0x00620000
    bits = run.frame_bits(0, 5, page, sector, 8, 0)
    hard, flips = noisy(bits, 8e-2, run.rng)
    planes = planes_of(bits, flips, run.rng.random(len(bits)) < 0.3)
    llrs = folded(planes)
    relaxed = direct_soft(run.codefiles[0], 256, 8, llrs, relaxed=True)
    assert not relaxed.converged
    tag = run.job(0, 1, 5, page, 8, expect=sector)
    run.read(1, 5, page, -3, hard)
    run.soft_read(1, 5, page, -3, planes)
    run.complete(tag, read_model.UNCORRECTABLE, b"\xa5" * 4104, 0, rung=2,
                 iterations=relaxed.iterations, soft=soft_data(llrs))
    return run


def scenario_soft_error():
    """A soft read with a read error on plane 1: no relaxed rung and no soft data, UNCORRECTABLE
    at rung 2 with no passes."""
    run = Run()
    soft_setup(run, 0, 1, 6, 0)
    sector = run.sector(0)
    page = 0x00680000
    bits = run.frame_bits(0, 6, page, sector, 0, 0)
    hard, flips = noisy(bits, 8e-2, run.rng)
    planes = planes_of(bits, flips, run.rng.random(len(bits)) < 0.3)
    tag = run.job(0, 1, 6, page, 0)
    run.read(1, 6, page, 0, hard)
    for plane, (bits_read, delta) in enumerate(zip(planes, (0, -4, 4))):
        run.read(1, 6, page, delta, bits_read, plane=plane, soft=2, error=int(plane == 1))
    run.complete(tag, read_model.UNCORRECTABLE, b"\xa5" * 4096, 0, rung=2,
                 soft=b"\x00" * (len(bits) // 2))
    return run


def scenario_soft_refused():
    """An exhausted ladder whose soft-data write is refused: BUS_ERROR at rung 2 with poison."""
    run = Run()
    soft_setup(run, 0, 1, 4, 0)
    sector = run.sector(0)
    page = 0x00660000
    bits = run.frame_bits(0, 4, page, sector, 0, 0)
    hard, flips = noisy(bits, 8e-2, run.rng)
    planes = planes_of(bits, flips, run.rng.random(len(bits)) < 0.3)
    relaxed = direct_soft(run.codefiles[0], 256, 0, folded(planes), relaxed=True)
    assert not relaxed.converged
    tag = run.job(0, 1, 4, page, 0)
    run.read(1, 4, page, 0, hard)
    run.soft_read(1, 4, page, 0, planes)
    run.refuse(tag, -1)
    run.complete(tag, read_model.BUS_ERROR, b"\xa5" * 4096, 0, rung=2,
                 iterations=relaxed.iterations, flags=1 | 2)
    return run


def scenario_exhausted_small():
    run = Run(z=128, frames=2)
    run.code(1, "code_mb16.txt")
    run.reg(read_model.REG_LADDER, 0x2210)
    run.reg(read_model.REG_LLR_TABLE + 4 * (8 * 1 + 2), LLR_WORD)
    sector = run.sector(16)
    page = 0x00630004
    tag = run.job(1, 1, 2, page, 16, expect=sector)
    run.read(1, 2, page, 0, run.frame_bits(1, 2, page, sector, 16, 0))
    bits = run.frame_bits(1, 2, page, sector, 16, 1)
    hard, flips = noisy(bits, 8e-2, run.rng)
    planes = planes_of(bits, flips, run.rng.random(len(bits)) < 0.3)[:2]
    llrs = np.asarray(LLR_TABLE)[planes[0].astype(np.int64) | planes[1].astype(np.int64) << 1]
    relaxed = direct_soft(run.codefiles[1], 128, 16, llrs, relaxed=True)
    assert not relaxed.converged
    run.read(1, 2, page | 1 << 31, 0, hard)
    for plane, (bits_read, offset) in enumerate(zip(planes, (0, 4))):
        run.read(1, 2, page | 1 << 31, offset, bits_read, plane=plane, soft=1)
    soft = b"\x00" * (len(bits) // 2) + soft_data(llrs)
    run.complete(tag, read_model.UNCORRECTABLE, b"\xa5" * 4112, 6, rung=2,
                 iterations=relaxed.iterations, soft=soft)
    return run


def scenario_skip():
    """A syndrome weight past SKIP_THRESHOLD: tier 2 on the hard LLRs of the table, once on the
    first read and once on the page read again after the tier-2 wait limit."""
    run = Run()
    soft_setup(run, 1, 0, 6, 0)
    run.reg(read_model.REG_SKIP_THRESHOLD, 0x20001)
    code = run.codefiles[0]
    for number in range(2):
        sector = run.sector(16)
        page = 0x00640000 + number
        bits = run.frame_bits(0, 6, page, sector, 16, 0)
        hard, _ = noisy(bits, 2e-3, run.rng)
        llrs = np.asarray(LLR_TABLE)[hard.astype(np.int64)]
        result = direct_soft(code, 256, 16, llrs)
        assert result.converged
        tag = run.job(0, 0, 6, page, 16, expect=sector)
        for _ in range(number + 1):
            run.read(0, 6, page, 0, hard)
        run.complete(tag, read_model.OK, sector, 9, iterations=result.iterations,
                     c01=result.corrected_0to1, c10=result.corrected_1to0)
    return run


def scenario_relaxed():
    """Tier 2 without normalization fails on the soft rung and converges on the relaxed one, on an
    error pattern found by a search with the tier-2 model."""
    run = Run()
    soft_setup(run, 0, 3, 2, 1)
    run.reg(read_model.REG_T2_CTRL, RELAXED_T2_CTRL)
    code = run.codefiles[0]
    sector = run.sector(0)
    page = 0x00650000
    bits = run.frame_bits(0, 2, page, sector, 0, 0)
    flips = (np.random.default_rng(RELAXED_SEED).random(len(bits)) < RELAXED_BER).astype(np.uint8)
    planes = [bits ^ flips] * 3
    llrs = folded(planes)
    normal = direct_soft(code, 256, 0, llrs, norm=0)
    relaxed = direct_soft(code, 256, 0, llrs, relaxed=True, norm=0)
    assert relaxed.converged and not normal.converged, "no relaxed-only case at this seed"
    hard, _ = noisy(bits, 3e-2, run.rng)
    tag = run.job(0, 3, 2, page, 0, expect=sector)
    run.read(3, 2, page, 1, hard)
    run.soft_read(3, 2, page, 1, planes)
    run.complete(tag, read_model.OK, sector, 9, rung=2, iterations=relaxed.iterations,
                 c01=relaxed.corrected_0to1, c10=relaxed.corrected_1to0)
    return run


def scenario_small():
    """The small build: a sector in two frames, each read and checked on its own."""
    run = Run(z=128, frames=2)
    run.code(1, "code_mb16.txt")
    sector = run.sector(32)
    page = 0x00010002
    tag = run.job(1, 1, 6, page, 32, expect=sector)
    c01 = c10 = passes = 0
    for frame in range(2):
        bits = run.frame_bits(1, 6, page, sector, 32, frame)
        hard, flips = noisy(bits, 1e-3, run.rng) if frame else (bits, bits * 0)
        if frame:
            result = direct_decode(run.codefiles[1], 128, 32, 6, page | 1 << 31, hard)
            assert result.converged
            passes = result.passes
            c01 = int(np.count_nonzero(flips & (bits == 1)))
            c10 = int(np.count_nonzero(flips & (bits == 0)))
        run.read(1, 6, page | frame << 31, 0, hard)
    run.complete(tag, read_model.OK, sector, 12, iterations=passes, c01=c01, c10=c10)
    return run


def scenario_ecc():
    """Frame-buffer faults: one bit is corrected, one double error reads rung 0 again at the same
    base, and a second one ends the frame ECC_ERROR."""
    run = Run()
    run.code(0, "code_mb9.txt")
    run.reg(read_model.REG_RL_OFFSET + 4 * (8 * 2 + 1), 0xFE)

    # single bit on a noisy read: the decode and its counts are unchanged
    sector = run.sector(24)
    page = 0x00300001
    bits = run.frame_bits(0, 1, page, sector, 24, 0)
    hard, flips = noisy(bits, 1e-3, run.rng)
    result = direct_decode(run.codefiles[0], 256, 24, 1, page, hard)
    assert result.converged
    c01 = int(np.count_nonzero(flips & (bits == 1)))
    c10 = int(np.count_nonzero(flips & (bits == 0)))
    tag = run.job(0, 2, 1, page, 24, expect=sector)
    run.read(2, 1, page, -2, hard)
    run.fault(tag, 0, 2, 1, page, [17])
    run.complete(tag, read_model.OK, sector, 9, iterations=result.passes, c01=c01, c10=c10)

    # one double error, then a clean read of rung 0 at the same base
    sector = run.sector(0)
    page = 0x00300002
    bits = run.frame_bits(0, 1, page, sector, 0, 0)
    tag = run.job(0, 2, 1, page, 0, expect=sector)
    run.read(2, 1, page, -2, bits)
    run.fault(tag, 0, 2, 1, page, [3, 40])
    run.read(2, 1, page, -2, bits)
    run.complete(tag, read_model.OK, sector, 9)

    # two double errors on rung 0
    page = 0x00300003
    bits = run.frame_bits(0, 1, page, sector, 0, 0)
    tag = run.job(0, 2, 1, page, 0)
    for _ in range(2):
        run.read(2, 1, page, -2, bits)
        run.fault(tag, 0, 2, 1, page, [0, 63])
    run.complete(tag, read_model.ECC_ERROR, b"\xa5" * 4096, 0)
    return run


def scenario_bus_error():
    """Refused writes: a bypassed frame and a miscorrected one end BUS_ERROR, and on the small
    build the other frame's counts are still summed when it ends OK."""
    run = Run()
    run.code(0, "code_mb9.txt")
    run.code(5, "code_twin.txt")
    sector = run.sector(8)
    page = 0x00400001
    bits = run.frame_bits(0, 0, page, sector, 8, 0)
    tag = run.job(0, 0, 0, page, 8)
    run.read(0, 0, page, 0, bits)
    run.refuse(tag, 0)
    run.complete(tag, read_model.BUS_ERROR, b"\xa5" * 4104, 9)

    # a weight-2 codeword of twin: zero syndrome, failing CRC and a refused write
    sector = run.sector(0)
    page = 0x00400002
    bits = run.frame_bits(5, 1, page, sector, 0, 0)
    bits[[5 * 256 + 9, 69 * 256 + 9]] ^= 1
    tag = run.job(5, 3, 1, page, 0)
    run.read(3, 1, page, 0, bits)
    run.refuse(tag, 0)
    run.complete(tag, read_model.BUS_ERROR, b"\xa5" * 4096, 9, flags=1 | 4)
    return run


def scenario_bus_error_small():
    """Small build: frame 0 decodes and ends OK, frame 1's writes are refused."""
    run = Run(z=128, frames=2)
    run.code(1, "code_mb16.txt")
    sector = run.sector(16)
    page = 0x00020003
    tag = run.job(1, 0, 5, page, 16)
    bits = run.frame_bits(1, 5, page, sector, 16, 0)
    hard, flips = noisy(bits, 1e-3, run.rng)
    result = direct_decode(run.codefiles[1], 128, 16, 5, page, hard)
    assert result.converged
    c01 = int(np.count_nonzero(flips & (bits == 1)))
    c10 = int(np.count_nonzero(flips & (bits == 0)))
    run.read(0, 5, page, 0, hard)
    run.read(0, 5, page | 1 << 31, 0, run.frame_bits(1, 5, page, sector, 16, 1))
    run.refuse(tag, 1)
    run.complete(tag, read_model.BUS_ERROR, b"\xa5" * 4112, 12, iterations=result.passes,
                 c01=c01, c10=c10)
    return run


RATE_SENSE = 21_300

# error pattern of scenario_relaxed, found with the tier-2 model: with T2_CTRL normalization 0,
# normal mode fails within 20 iterations and relaxed mode (m = 1) converges
RELAXED_T2_CTRL = 0x0114
RELAXED_SEED = 0
RELAXED_BER = 3.5e-3


def scenario_rate():
    """Reads in flight together: six clean pages and two noisy ones that tier 1 corrects, read a
    sensing time after their doorbells. Returns the run and the number of bits flipped."""
    run = Run()
    run.code(0, "code_mb9.txt")
    pages = []
    flipped = 0
    first = run.cycle + 10
    for index in range(8):
        sector = run.sector(0)
        die, page, channel = index % 8, 0x01000000 + index, index % 4
        bits = run.frame_bits(0, die, page, sector, 0, 0)
        result = None
        if index >= 6:
            clean = bits
            bits, flips = noisy(bits, 1e-3, run.rng)
            flipped += int(flips.sum())
            result = direct_decode(run.codefiles[0], 256, 0, die, page, bits)
            assert result.converged
            result.c01 = int(np.count_nonzero(flips & (clean == 1)))
            result.c10 = int(np.count_nonzero(flips & (clean == 0)))
        pages.append((run.job(0, channel, die, page, 0, expect=sector), channel, die, page, bits,
                      sector, result))
    run.cycle = first + RATE_SENSE
    for tag, channel, die, page, bits, sector, _ in pages:
        run.read(channel, die, page, 0, bits)
    for tag, channel, die, page, bits, sector, result in pages:
        if result is None:
            run.complete(tag, read_model.OK, sector, 9)
        else:
            run.complete(tag, read_model.OK, sector, 9, iterations=result.passes, c01=result.c01,
                         c10=result.c10)
    return run, flipped


def encoder_log(z, count, rng, dotted=False):
    """Encoder log lines as the bench writes them: one entry per frame, frame 0 first, tagged
    <job>.<frame> as the encoder's unit bench does when dotted is set."""
    frames = 4096 // codec.FRAME_DATA_BYTES[z]
    code = codec.Code(codec.CASES / "code_mb9.txt")
    lines = ["codefile 0 code_mb9.txt"]
    for tag in range(1, count + 1):
        meta = 8 * tag
        data = rng.integers(0, 256, 4096, dtype=np.uint8).tobytes()
        sector_meta = rng.integers(0, 256, meta, dtype=np.uint8).tobytes()
        for frame, data_meta in codec.sector_frames(data, sector_meta, z):
            page = 0x00500000 + tag | frame << 31
            transmitted, _ = codec.encode_frame(code, z, tag % 8, page, data_meta)
            beats = codec.beats(transmitted)
            name = f"{tag}.{frame}" if dotted else tag
            lines += [f"job {name} code 0 die {tag % 8} page {page:08x} meta {meta} z {z}",
                      f"payload {data_meta.hex()}", f"beats {len(beats)}"]
            lines += [f"{data:016x} {keep:02x}" for data, keep in beats]
            lines.append("end")
    return lines


def check_encoder_logs(folder):
    """check_encoded.py on logs of both builds, and on broken copies of the small build's."""
    errors = []
    rng = np.random.default_rng(3)
    log = pathlib.Path(folder) / "enc.log"
    for z, dotted in ((256, False), (128, True), (128, False)):
        lines = encoder_log(z, 3, rng, dotted)
        log.write_text("\n".join(lines) + "\n")
        count, failures = check_encoded.check(log)
        if failures or count != 3 * 4096 // codec.FRAME_DATA_BYTES[z]:
            errors.append(f"encoder log of Z = {z}: {count} codewords, {failures[:2]}")
    starts = [n for n, line in enumerate(lines) if line.startswith("job ")]
    second = lines[starts[1]:starts[2]]
    broken = {
        "frame 1 before frame 0": lines[:starts[0]] + second + lines[starts[0]:starts[1]]
        + lines[starts[2]:],
        "frame 1 twice": lines[:starts[2]] + second + lines[starts[2]:],
        "a wrong beat": [line if n != starts[1] + 60 else "0" * 16 + " ff"
                              for n, line in enumerate(lines)],
    }
    for name, lines in broken.items():
        log.write_text("\n".join(lines) + "\n")
        _, failures = check_encoded.check(log)
        if not failures:
            errors.append(f"encoder log: {name} not found")
    return errors


BUILT = {}


def built(scenario):
    """A copy of the scenario's run, each scenario encoded once."""
    if scenario not in BUILT:
        BUILT[scenario] = scenario()
    run = copy.copy(BUILT[scenario])
    run.jobs, run.nand = list(run.jobs), list(run.nand)
    return run


def mutate(run, old, new):
    """Same run with the first log line that starts with old rewritten by new(line)."""
    for lines in (run.jobs, run.nand):
        for index, line in enumerate(lines):
            if line.startswith(old):
                lines[index] = new(line)
                return run
    raise AssertionError(f"no line starts with {old!r}")


def replace_field(line, keyword, value):
    words = line.split()
    words[words.index(keyword) + 1] = str(value)
    return " ".join(words)


def hard_again(line):
    """A hard read of the page of a NAND log line, on the next request id, 10 cycles later."""
    words = line.split()
    words[2], words[5], words[6], words[9] = str(int(words[2]) + 1), "0", "0", "0"
    words[11] = str(int(words[11]) + 10)
    return " ".join(words)


def run_self_test():
    errors = []
    with tempfile.TemporaryDirectory() as folder:
        good = {"bypass, erased and decode": scenario_bypass_erased_decode,
                "retry": scenario_retry, "miscorrection": scenario_miscorrection,
                "small build": scenario_small, "frame-buffer faults": scenario_ecc,
                "bus errors": scenario_bus_error, "small-build bus error": scenario_bus_error_small,
                "soft rung": scenario_soft, "exhausted ladder": scenario_exhausted,
                "small-build exhausted frame": scenario_exhausted_small,
                "tier-2 skip": scenario_skip, "relaxed rung": scenario_relaxed,
                "refused soft data": scenario_soft_refused,
                "tier-2 memory faults": scenario_t2_fault,
                "failed soft read": scenario_soft_error}
        for name, scenario in good.items():
            failures = built(scenario).check(folder, "good")
            if failures:
                errors.append(f"{name}: {failures[:3]}")
        if not scenario_rung0_only().check(folder, "broken"):
            errors.append("a ladder ended at rung 0: not found")

        # every one of these must be found
        broken = {
            "wrong status": (scenario_bypass_erased_decode, "cpl tag 1",
                             lambda line: replace_field(line, "status", 2)),
            "wrong iterations": (scenario_bypass_erased_decode, "cpl tag 3",
                                 lambda line: replace_field(line, "iter", 99)),
            "wrong corrected count": (scenario_bypass_erased_decode, "cpl tag 4",
                                      lambda line: replace_field(line, "c01", 1)),
            "bad data": (scenario_bypass_erased_decode, "got 3",
                         lambda line: line[:-2] + ("00" if line[-2:] != "00" else "01")),
            "write on an erased read": (scenario_bypass_erased_decode, "writes 2",
                                        lambda line: "writes 2 1"),
            "double completion": (scenario_small, "cpl tag 1", lambda line: line + "\n" + line),
            "missing completion": (scenario_retry, "cpl tag 1", lambda line: "writes 1 0"),
            "read of no job": (scenario_retry, "read 1 1",
                               lambda line: line + "\n" + line.replace(" 04000777 ", " 04000778 ")),
            "wrong retry offset": (scenario_retry, "read 1 1",
                                   lambda line: line.replace(" -2 ", " -1 ")),
            "missing miscorrection flag": (scenario_miscorrection, "cpl tag 1",
                                           lambda line: replace_field(line, "flags", "03")),
            "unparsed line": (scenario_small, "delta", lambda line: "delta four"),
            "job on a disabled code": (scenario_small, "reg", lambda line: line[:-1] + "0"),
            "short soft data": (scenario_miscorrection, "soft 1", lambda line: line[:-2]),
            "single-bit fault not corrected": (scenario_ecc, "cpl tag 1",
                                               lambda line: replace_field(line, "status", 8)),
            "double fault taken as success": (scenario_ecc, "cpl tag 3",
                                              lambda line: replace_field(line, "status", 0)),
            "double fault with no re-read": (scenario_ecc, "read 2 2", lambda line: ""),
            "double fault re-read at another offset": (scenario_ecc, "read 2 2",
                                                       lambda line: line.replace(" -2 ", " -1 ")),
            "fault logged for another job": (scenario_ecc, "fbfault tag 2",
                                             lambda line: line.replace("tag 2", "tag 1")),
            "three-bit fault": (scenario_ecc, "fbfault tag 1",
                                lambda line: line.replace("bits 17", "bits 17 18 19")),
            "refused write taken as success": (scenario_bus_error, "cpl tag 1",
                                               lambda line: replace_field(line, "status", 0)),
            "refused write and no miscorrection": (scenario_bus_error, "cpl tag 2",
                                                   lambda line: replace_field(line, "flags", "01")),
            "refused write on an erased page": (
                scenario_bypass_erased_decode, "cpl tag 2",
                lambda line: "axierr tag 2 frame 0 addr 2000 beats 1 resp 3 cycle 999999\n" + line),
            "refused frame counted": (scenario_bus_error_small, "cpl tag 1",
                                      lambda line: replace_field(line, "c01", 1000)),
            "refused soft write of an OK frame": (scenario_bus_error, "axierr tag 1",
                                             lambda line: line.replace("frame 0", "frame -1")),
            "soft read off the lowest weight": (scenario_soft, "read 2 2 3 00610000 -2 0",
                                                lambda line: line.replace(" -2 0 ", " 2 0 ", 1)),
            "soft read at the later tied rung": (scenario_soft, "read 2 5 3 00610001 2 0",
                                                 lambda line: line.replace(" 2 0 ", " -2 0 ", 1)),
            "soft success at the wrong rung": (scenario_soft, "cpl tag 1",
                                               lambda line: replace_field(line, "rung", 3)),
            "tier-2 passes": (scenario_soft, "cpl tag 2",
                              lambda line: replace_field(line, "iter", 20)),
            "tier-2 corrected count": (scenario_soft, "cpl tag 1",
                                       lambda line: replace_field(line, "c10", 0)),
            "missing soft read": (scenario_soft, "read 2 2 3 00610000 -2 0", lambda line: ""),
            "soft read with one soft plane": (scenario_soft, "read 2 2 3 00610000 2 2",
                                              lambda line: ""),
            "soft data nibble": (scenario_exhausted, "soft 1",
                                 lambda line: line[:40] + ("0" if line[40] != "0" else "1")
                                 + line[41:]),
            "exhausted at rung 1": (scenario_exhausted, "cpl tag 1",
                                    lambda line: replace_field(line, "rung", 1)),
            "read after the ladder ended": (scenario_exhausted, "read 1 1 5 00620000 1 2",
                                            lambda line: line + "\n" + hard_again(line)),
            "small-build soft data of frame 1": (
                scenario_exhausted_small, "soft 1",
                lambda line: line[:-1] + ("0" if line[-1] != "0" else "1")),
            "skip decoded by tier 1": (scenario_skip, "cpl tag 1",
                                       lambda line: replace_field(line, "iter", 16)),
            "relaxed success at the soft rung": (scenario_relaxed, "cpl tag 1",
                                                 lambda line: replace_field(line, "rung", 1)),
            "refused soft data taken as uncorrectable": (
                scenario_soft_refused, "cpl tag 1", lambda line: replace_field(line, "status", 2)),
            "refused soft data without poison": (
                scenario_soft_refused, "cpl tag 1", lambda line: replace_field(line, "flags", "01")),
            "relaxed passes": (scenario_relaxed, "cpl tag 1",
                               lambda line: replace_field(line, "iter", 20)),
            "tier-2 double fault taken as a soft success": (
                scenario_t2_fault, "cpl tag 1", lambda line: replace_field(line, "rung", 2)),
            "tier-2 single fault failing the soft rung": (
                scenario_t2_fault, "cpl tag 2", lambda line: replace_field(line, "rung", 3)),
            "tier-2 fault in a relaxed decode that never ran": (
                scenario_t2_fault, "t2fault tag 2", lambda line: replace_field(line, "relaxed", 1)),
            "tier-2 fault on a job without tier 2": (
                scenario_retry, "cpl tag 1",
                lambda line: "t2fault tag 1 frame 0 mem app part 1 word 0 bits 3 4 relaxed 0 "
                             "cycle 999999\n" + line),
            "failed soft read reported at the soft rung": (
                scenario_soft_error, "cpl tag 1", lambda line: replace_field(line, "rung", 1)),
            "skip read again at another offset": (scenario_skip, "read 0 2 6 00640001",
                                                  lambda line: line.replace(" 0 0 ", " 1 0 ", 1)),
        }
        for name, (scenario, old, new) in broken.items():
            run = mutate(built(scenario), old, new)
            run.jobs = "\n".join(run.jobs).split("\n")
            run.nand = "\n".join(run.nand).split("\n")
            if not run.check(folder, "broken"):
                errors.append(f"{name}: not found")
        errors += check_encoder_logs(folder)
        empty = built(scenario_small)
        empty.nand = []
        if not empty.check(folder, "broken"):
            errors.append("empty NAND log: not found")

    # rate after the first tenth, one sector per 2,500 cycles, over exactly two sensing times
    def completions(spacing):
        return {"order": [types.SimpleNamespace(op=2, completions=[{"cycle": spacing * (n + 1),
                                                                    "status": 0}])
                          for n in range(20)]}
    sectors, cycles, rate = read_model.sustained_rate(completions(2500))
    if (sectors, cycles) != (17, 42500) or abs(rate - 17 * 4096 * 0.425 / 42500) > 1e-9:
        errors.append(f"rate: {sectors} sectors, {cycles} cycles, {rate} GB/s")
    try:
        read_model.sustained_rate(completions(2400))
        errors.append("rate: a window shorter than two sensing times was accepted")
    except read_model.LogError:
        pass

    # the rate's target and conditions
    if read_model.rate_failures(8.9, 1e-3, 21250):
        errors.append("rate: 8.9 GB/s at 1e-3 and tR failed")
    for args in ((8.89, 1e-3, 21250), (9.5, 0.89e-3, 21250), (9.5, 1e-3, 21249)):
        if len(read_model.rate_failures(*args)) != 1:
            errors.append(f"rate: {args} not failed exactly once")

    # raw bit error rate and sensing time of a run, and a run too short for a rate
    run, flips = scenario_rate()
    with tempfile.TemporaryDirectory() as folder:
        run.check(folder, "rate")
        parsed = read_model.parse_job_log(pathlib.Path(folder) / "rate.job.log")
        checker = read_model.Checker(parsed, read_model.parse_nand(
            pathlib.Path(folder) / "rate.nand.log"))
        if checker.check():
            errors.append(f"rate run: {checker.failures[:2]}")
        shortest, wrong, bits = read_model.rate_conditions(parsed)
        frame_bits = 8 * (4096 + 4) + 9 * 256
        if (shortest, wrong, bits) != (RATE_SENSE + 50, flips, 8 * frame_bits):
            errors.append(f"rate run: shortest {shortest}, {wrong} of {bits} bits wrong, "
                          f"expected {RATE_SENSE + 50}, {flips} of {8 * frame_bits}")
        if not run.check(folder, "rate", rate=True):
            errors.append("rate run: eight jobs were enough for a rate")

    for error in errors:
        print("error:", error)
    total = len(good) + len(broken) + 17
    print(f"FAIL: read_model self-test: {len(errors)} of {total} cases wrong" if errors
          else f"PASS: read_model self-test ({total} cases)")
    return not errors


if __name__ == "__main__":
    sys.exit(0 if run_self_test() else 1)
