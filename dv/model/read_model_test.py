#!/usr/bin/env python3
"""Self-test of read_model.py on hand-built runs, each written as a NAND log and a job log.

Usage: python3 dv/model/read_model_test.py
"""
import pathlib
import sys
import tempfile
import types

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import codec  # noqa: E402
import read_model  # noqa: E402
import t1_model  # noqa: E402

T1_CTRL = 0x504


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

    def job(self, code_id, channel, die, page, meta, ring=0, expect=None):
        self.tag += 1
        self.cycle += 10
        self.jobs.append(f"job tag {self.tag} op 2 ring {ring} code {code_id} ch {channel} "
                         f"die {die} page {page:08x} meta {meta} cycle {self.cycle} z {self.z}")
        if expect is not None:
            self.jobs.append(f"expect {self.tag} {expect.hex()}")
        return self.tag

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

    def check(self, folder, name, rung0_only=False):
        nand = pathlib.Path(folder) / f"{name}.nand.log"
        jobs = pathlib.Path(folder) / f"{name}.job.log"
        nand.write_text("\n".join(self.nand) + "\n")
        jobs.write_text("\n".join(self.jobs) + "\n")
        try:
            failures, _, _ = read_model.check_run(nand, jobs, rung0_only=rung0_only)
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
    """The ladder as built today: a failed rung 0 ends the frame, with the passes of its decode."""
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
    """A planted weight-2 codeword of twin: zero syndrome, failing CRC, then the soft rung."""
    run = Run()
    run.code(5, "code_twin.txt")
    run.reg(read_model.REG_LADDER, 0x2420)
    sector = run.sector(0)
    page = 0x00050001
    bits = run.frame_bits(5, 1, page, sector, 0, 0)
    bits[[5 * 256 + 9, 69 * 256 + 9]] ^= 1
    tag = run.job(5, 3, 1, page, 0)
    run.read(3, 1, page, 0, bits)
    for plane, offset in enumerate((0, -4, 4)):
        run.read(3, 1, page, offset, bits, plane=plane, soft=2)
    run.complete(tag, read_model.UNCORRECTABLE, b"\xa5" * 4096, 0, rung=2, flags=1 | 4,
                 soft=bytes(len(bits) // 2))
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


def run_self_test():
    errors = []
    with tempfile.TemporaryDirectory() as folder:
        good = {"bypass, erased and decode": scenario_bypass_erased_decode,
                "retry": scenario_retry, "miscorrection": scenario_miscorrection,
                "small build": scenario_small}
        for name, scenario in good.items():
            failures = scenario().check(folder, "good")
            if failures:
                errors.append(f"{name}: {failures[:3]}")
        rung0 = scenario_rung0_only()
        failures = rung0.check(folder, "good", rung0_only=True)
        if failures:
            errors.append(f"rung 0 only: {failures[:3]}")
        if not rung0.check(folder, "broken"):
            errors.append("full ladder: a missing retry read was not found")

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
        }
        for name, (scenario, old, new) in broken.items():
            run = mutate(scenario(), old, new)
            run.jobs = "\n".join(run.jobs).split("\n")
            run.nand = "\n".join(run.nand).split("\n")
            if not run.check(folder, "broken"):
                errors.append(f"{name}: not found")
        empty = scenario_small()
        empty.nand = []
        if not empty.check(folder, "broken"):
            errors.append("empty NAND log: not found")

    # rate after the first tenth, one sector per 1,000 cycles
    jobs = [types.SimpleNamespace(op=2, completions=[{"cycle": 1000 * (n + 1), "status": 0}])
            for n in range(20)]
    sectors, cycles, rate = read_model.sustained_rate({"order": jobs})
    if (sectors, cycles) != (17, 17000) or abs(rate - 4096 * 0.425 / 1000) > 1e-9:
        errors.append(f"rate: {sectors} sectors, {cycles} cycles, {rate} GB/s")

    for error in errors:
        print("error:", error)
    total = len(good) + len(broken) + 4
    print(f"FAIL: read_model self-test: {len(errors)} of {total} cases wrong" if errors
          else f"PASS: read_model self-test ({total} cases)")
    return not errors


if __name__ == "__main__":
    sys.exit(0 if run_self_test() else 1)
