#!/usr/bin/env python3
"""Write the stimulus and the expected results of the tier-2 engine testbench.

python3 dv/unit/t2/t2_vectors.py OUT [--z 256] [--seed 1]

Every expected value comes from dv/model/t2_model.py. The file is read by tb_t2_engine.sv.
"""
import argparse
import copy
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import codec  # noqa: E402
import t2_model as model  # noqa: E402
import tlc_channel  # noqa: E402

CODES = ("mb9", "mb8", "mb16", "w5", "twin")
# codes of 704 circulants, on the last slot and on the slot of the short-row code, whose frames
# are done by then
LIMIT_CODES = ("full16", "full9")
LIMIT_SLOTS = (7, 6)
TWIN_COLUMNS = (5, 69)
# block rows of code_mb9 left with their two parity entries, one pair each, in the derived code
SHORT_ROWS = (2, 3)
SHORT_SLOT = 6
# Pass 1 may issue a pair on a column from the cycle after pass 2's pair that writes it reaches
# this stage. The model starts pass 2 in the cycle after the last pass-1 issue, one cycle ahead of
# the engine, whose release at stage 8 is stage 9 here.
RELEASE_STAGE = 9

# stop requests: none, own slot in decode, other slot in decode, own slot while loading,
# own slot after the result
STOP_NONE, STOP_DECODE, STOP_OTHER, STOP_LOAD, STOP_LATE = range(5)
FAULT_NONE, FAULT_SINGLE, FAULT_DOUBLE, FAULT_HARD_SINGLE, FAULT_HARD_DOUBLE = range(5)
FAULT_FIFO_SINGLE, FAULT_FIFO_DOUBLE = 5, 6
FAULT_LIST_SINGLE, FAULT_LIST_DOUBLE, FAULT_REPLAY_SINGLE, FAULT_REPLAY_DOUBLE = 7, 8, 9, 10
DOUBLE_FAULTS = (FAULT_DOUBLE, FAULT_HARD_DOUBLE, FAULT_FIFO_DOUBLE, FAULT_LIST_DOUBLE,
                 FAULT_REPLAY_DOUBLE)


class Spec:
    def __init__(self, code_slot, kind="awgn", noise=1.5, meta=None, limit=20, relaxed=False, m=1,
                 norm=4, stop=STOP_NONE, stop_at=0, fault=FAULT_NONE, fault_at=0, rewrite=None,
                 reset_at=-1, isolated=False, load_stall=0, unload_stall=0, load_ecc_col=-1,
                 llr=None, word=None, bad_code=False):
        self.code_slot, self.kind, self.noise, self.meta = code_slot, kind, noise, meta
        self.limit, self.relaxed, self.m, self.norm = limit, relaxed, m, norm
        self.stop, self.stop_at, self.fault, self.fault_at = stop, stop_at, fault, fault_at
        self.rewrite, self.reset_at, self.isolated = rewrite, reset_at, isolated
        self.load_stall, self.unload_stall, self.load_ecc_col = load_stall, unload_stall, load_ecc_col
        self.llr, self.word = llr, word
        # the frame's code copy is bad, so the frame fails without a fault of its own
        self.bad_code = bad_code
        self.tag = None


def short_row_code(base, short):
    """code_mb9 with every information entry of the given block rows moved to the nearest free row
    of its column, so those rows are one pair each. Both passes of the second of two such layers
    read a column that the first has just written."""
    code = copy.copy(base)
    entries = []
    for col in range(base.nb):
        rows, shifts = base.column(col)
        if col < base.kb:
            for row in short:
                if row in rows:
                    free = sorted((r for r in range(base.mb) if r not in rows and r not in short),
                                  key=lambda r: (abs(r - row), r))
                    rows = [free[0] if r == row else r for r in rows]
        entries += sorted(zip(rows, [col] * len(rows), shifts), key=lambda e: e[0])
    code.rows, code.cols, code.shifts = (np.array(x, np.int64) for x in zip(*entries))
    code.check()
    assert all(np.count_nonzero(code.rows == row) == 2 for row in short)
    return code


def llr_hex(values):
    return "".join(f"{int(v) & 0xF:x}" for v in values[::-1])


def bits_hex(bits):
    value = int.from_bytes(np.packbits(np.asarray(bits, np.uint8), bitorder="little").tobytes(),
                           "little")
    return f"{value:0{len(bits) // 4}x}"


class Builder:
    def __init__(self, z, rng):
        self.z, self.rng = z, rng
        self.tables = [codec.Code(ROOT / "dv" / "tests" / "cases" / f"code_{n}.txt") for n in CODES]
        self.tables.append(short_row_code(self.tables[0], SHORT_ROWS))
        self.limit_tables = []
        for name in LIMIT_CODES:
            self.limit_tables.append(len(self.tables))
            self.tables.append(codec.Code(ROOT / "dv" / "tests" / "cases" / f"code_{name}.txt"))
        self.slot_table = {}
        self.ops = []
        self.frames = []
        self.mirrors = []
        self.pairs = []

    def bcast(self, slot, table):
        self.slot_table[slot] = table
        self.ops.append(("bcast", slot, table))

    def check_bad(self, mask, corrected, failed):
        """Once the engine is idle, the bad codes of the copy and whether corrected and
        uncorrectable row-list reads were reported since the last check (-1: either)."""
        self.ops.append(("bad", mask, corrected, failed))

    def code_of(self, spec):
        return self.tables[self.slot_table[spec.code_slot]]

    def payload_bits(self, spec):
        meta = spec.meta if spec.meta is not None else 64 * self.z // 256
        return 8 * (codec.FRAME_DATA_BYTES[self.z] + meta + 4)

    def make_read(self, spec):
        """Written codeword and 4-bit LLRs at every codeword position."""
        code, z, rng = self.code_of(spec), self.z, self.rng
        bits = self.payload_bits(spec)
        word = spec.word if spec.word is not None else \
            code.encode(z, rng.integers(0, 2, bits).astype(np.uint8))
        sign = 1 - 2 * word.astype(np.int64)
        if spec.llr is not None:
            llr = spec.llr.copy()
        elif spec.kind == "awgn":
            llr = np.clip(np.rint(4.0 * sign + rng.normal(0, spec.noise, word.size)), -8, 7)
        elif spec.kind == "saturated":
            # every lane at +7 or -7 (some -8), strong errors on a few percent
            flips = rng.random(word.size) < spec.noise
            llr = np.where(flips, -7 * sign, 7 * sign)
            llr[(llr == -7) & (rng.random(word.size) < 0.3)] = -8
        elif spec.kind == "soft":
            # two soft reads of an upper page through the die's table: reads disagree on the
            # weak indices, and a table with zeros leaves some bits erased
            die = tlc_channel.TlcDie(sigma_scale=spec.noise)
            frame = tlc_channel.make_frames(code, z, die, 1, int(rng.integers(1 << 30)),
                                            page_types=(2,), meta_len=bits // 8 - 4 -
                                            codec.FRAME_DATA_BYTES[z])[0]
            word = frame.codeword
            table = tlc_channel.llr_table(die.index_probabilities(0, 2, 0, 2))
            table[[4, 5]] = 0
            llr, _ = tlc_channel.spread(code, z, [frame], [table[frame.index]])
            llr = llr[0]
        else:
            raise ValueError(spec.kind)
        llr = llr.astype(np.int64)
        sched = model.Schedule(code, z, bits)
        junk = ~sched.lane_ok & sched.active[:, None]
        llr = llr.reshape(code.nb, z)
        llr[junk] = rng.integers(-8, 8, int(junk.sum()))
        llr[~sched.active] = 0
        return word, llr.reshape(-1), sched

    def add(self, spec):
        spec.tag = len(self.frames)
        word, llr, sched = self.make_read(spec)
        spec.word, spec.llr = word, llr
        spec.table = self.slot_table[spec.code_slot]
        self.frames.append((spec, sched))
        self.ops.append(("frame", spec.tag))
        return spec

    def write(self, path):
        z = self.z
        out = [f"z {z}"]
        for index, code in enumerate(self.tables):
            out.append(f"code {index} {code.mb} {code.nb} {len(code.rows)}")
            out += [f"e {r} {c} {s}" for r, c, s in zip(code.rows, code.cols, code.shifts)]
        expected = {}
        for spec, sched in self.frames:
            res = model.decode(sched, spec.llr, spec.limit, spec.relaxed, spec.m, spec.norm,
                               trace=True)[0]
            expected[spec.tag] = res
        for op in self.ops:
            if op[0] == "bcast":
                out.append(f"bcast {op[1]} {op[2]}")
                continue
            if op[0] == "bad":
                out.append(f"bad {op[1]} {op[2]} {op[3]}")
                continue
            spec, sched = self.frames[op[1]]
            res = expected[spec.tag]
            code = self.tables[spec.table]
            cols = sched.active_cols
            out.append(
                f"frame {spec.tag} {spec.tag % 251} {spec.code_slot} {sched.payload_bits} "
                f"{int(spec.relaxed)} {spec.limit} {spec.m} {spec.norm} {len(cols)} {spec.stop} "
                f"{spec.stop_at} {spec.fault} {spec.fault_at} "
                f"{-1 if spec.rewrite is None else spec.rewrite[0]} "
                f"{-1 if spec.rewrite is None else spec.rewrite[1]} {spec.reset_at} "
                f"{int(spec.isolated)} {spec.load_stall} {spec.unload_stall} {spec.load_ecc_col}")
            llr = spec.llr.reshape(code.nb, z)
            out += [f"w {c} {llr_hex(llr[c])}" for c in cols]
            word = spec.word.reshape(code.nb, z)
            out += [f"c {c} {bits_hex(word[c])}" for c in cols]
            stopped = spec.stop in (STOP_DECODE, STOP_LOAD)
            ecc = spec.fault in DOUBLE_FAULTS or spec.bad_code
            load_ecc = spec.load_ecc_col >= 0
            defined = not (stopped or ecc or load_ecc or spec.reset_at >= 0)
            x = res.xhat.reshape(code.nb, z)
            weight = int(code.syndrome(z, res.xhat).sum())
            out.append(
                f"x {int(res.converged and defined)} {int(stopped and not load_ecc)} {int(ecc)} "
                f"{int(load_ecc)} {res.iterations if defined else 0} "
                f"{res.corrected_0to1 if defined else 0} {res.corrected_1to0 if defined else 0} "
                f"{weight} {int(defined)}")
            out += [f"d {c} {bits_hex(x[c])}" for c in cols]
        for a, b, word in self.mirrors:
            res_a, res_b = expected[a], expected[b]
            spec, sched = self.frames[a]
            code = self.tables[spec.table]
            app = res_a.iteration_app[-1].reshape(code.nb, z)
            if res_a.converged or res_b.converged:
                sys.exit("mirror frames must run to their limit")
            out.append(f"mirror {a} {b} {len(sched.active_cols)}")
            w = word.reshape(code.nb, z)
            out += [f"m {c} {bits_hex(w[c])} {bits_hex(app[c] == 0)}" for c in sched.active_cols]
        for a, b in self.pairs:
            res_a, res_b = expected[a], expected[b]
            spec, sched = self.frames[a]
            code = self.tables[spec.table]
            if res_a.converged or res_b.converged:
                sys.exit("timing pairs must run to their limit")
            starts = model.layer_starts(sched, res_b.layers, write_stage=RELEASE_STAGE,
                                        lead_next=True, set_aside=True)
            cycles = starts[res_b.layers - 1] - starts[res_a.layers - 1]
            out.append(f"ipair {a} {b} {res_b.iterations - res_a.iterations} {len(code.rows)} "
                       f"{cycles}")
        out.append("end")
        pathlib.Path(path).write_text("\n".join(out) + "\n")
        return expected


def build(b):
    rng = b.rng
    for slot, table in enumerate(range(len(CODES))):
        b.bcast(slot, table)

    # one read decoded with limits 1 to 6: decisions and stop flags after every iteration
    first = b.add(Spec(0, noise=1.55, limit=1, isolated=True))
    for limit in range(2, 7):
        b.add(Spec(0, limit=limit, isolated=True, llr=first.llr, word=first.word))
    relaxed = b.add(Spec(2, noise=1.45, limit=1, relaxed=True, m=2, isolated=True))
    for limit in range(2, 6):
        b.add(Spec(2, limit=limit, relaxed=True, m=2, isolated=True, llr=relaxed.llr,
                   word=relaxed.word))

    # cycles per iteration: one failing read at two limits, alone
    slow = b.add(Spec(0, noise=2.6, limit=3, isolated=True))
    more = b.add(Spec(0, limit=7, isolated=True, llr=slow.llr, word=slow.word))
    b.pairs.append((slow.tag, more.tag))

    # every normalization and relaxed m on every code
    for i, norm in enumerate((0, 2, 4, 6, 15)):
        b.add(Spec(i % 4, noise=1.3, norm=norm, limit=12))
    for m in (1, 2, 3):
        for slot in (0, 1, 3):
            b.add(Spec(slot, noise=1.4, relaxed=True, m=m, limit=16, norm=int(rng.integers(0, 6))))

    # saturated inputs, disagreeing soft reads, clean reads
    b.add(Spec(0, kind="saturated", noise=0.004))
    b.add(Spec(2, kind="saturated", noise=0.01, relaxed=True, m=3))
    b.add(Spec(0, kind="soft", noise=1.3))
    b.add(Spec(1, kind="soft", noise=1.35, relaxed=True, m=1))
    b.add(Spec(0, noise=0.3, isolated=True))

    # shortened lanes: payloads ending inside a column and whole shortened columns
    for meta in (0, 8, 24, 40, 56):
        b.add(Spec(meta % 3, noise=1.3, meta=meta * b.z // 256))

    # a weight-2 codeword of the twin code, read strongly: the engine converges to it
    spec = Spec(4, noise=1.0, limit=10)
    code = b.tables[4]
    bits = b.payload_bits(spec)
    word = code.encode(b.z, rng.integers(0, 2, bits).astype(np.uint8))
    lane = int(rng.integers(b.z))
    wrong = word.copy()
    wrong[[TWIN_COLUMNS[0] * b.z + lane, TWIN_COLUMNS[1] * b.z + lane]] ^= 1
    spec.llr = np.where(wrong == 1, -6, 6).astype(np.int64)
    spec.word = word
    b.add(spec)

    # mirrored inputs in relaxed mode: mirrored messages give mirrored decisions
    for m in (1, 2, 3):
        base = b.add(Spec(0, noise=2.4, relaxed=True, m=m, limit=4))
        flip = b.code_of(base)
        other = flip.encode(b.z, rng.integers(0, 2, b.payload_bits(base)).astype(np.uint8))
        mirrored = np.where(other == 1, -np.maximum(base.llr, -7), base.llr)
        mirrored = np.where(other == 1, mirrored, np.where(base.llr == -8, -7, base.llr))
        twin = b.add(Spec(0, relaxed=True, m=m, limit=4, llr=mirrored, word=base.word ^ other))
        b.mirrors.append((base.tag, twin.tag, other))

    # stops: in decode, for another slot, while loading, after the result
    b.add(Spec(0, noise=2.6, limit=30, stop=STOP_DECODE, stop_at=180, isolated=True))
    b.add(Spec(1, noise=1.3))
    b.add(Spec(2, noise=2.6, limit=8, stop=STOP_OTHER, stop_at=90))
    b.add(Spec(0, noise=1.3, stop=STOP_LOAD, stop_at=10, load_stall=40))
    b.add(Spec(3, noise=1.3, stop=STOP_LATE))
    b.add(Spec(0, noise=2.6, limit=30, stop=STOP_DECODE, stop_at=1200, relaxed=True, m=2))

    # a code rewritten while a frame on another code decodes, then used
    b.add(Spec(0, noise=1.7, limit=30, rewrite=(5, 2), isolated=True))
    b.slot_table[5] = 2
    b.add(Spec(5, noise=1.3))
    b.add(Spec(0, noise=1.8, limit=30, rewrite=(5, 3), relaxed=True, m=1))
    b.slot_table[5] = 3
    b.add(Spec(5, noise=1.3))

    # memory faults: single errors are corrected, a double error fails the frame
    b.add(Spec(0, noise=1.6, limit=30, fault=FAULT_SINGLE, fault_at=300, isolated=True))
    b.add(Spec(2, noise=2.6, limit=30, fault=FAULT_DOUBLE, fault_at=1500, isolated=True))
    b.add(Spec(1, noise=1.3))
    b.add(Spec(0, noise=1.3, load_ecc_col=7))
    b.add(Spec(3, noise=1.3))

    # reset in the middle of a decode, then codes broadcast again
    b.add(Spec(0, noise=2.6, limit=30, reset_at=400, isolated=True))
    for slot in sorted(b.slot_table):
        b.bcast(slot, b.slot_table[slot])
    b.add(Spec(0, noise=1.3))

    # back to back on alternating codes with stalls on both sides
    for i in range(14):
        b.add(Spec(i % 5, noise=float(rng.choice([1.0, 1.3, 1.5])), limit=15,
                   relaxed=bool(i % 3 == 2), m=1 + i % 3, norm=int(rng.integers(0, 8)),
                   load_stall=30 if i % 2 else 0, unload_stall=30 if i % 4 < 2 else 0))

    # a block row of one pair, whose passes read columns that the layer before has just written
    b.bcast(SHORT_SLOT, len(CODES))
    short = b.add(Spec(SHORT_SLOT, noise=2.2, limit=1, isolated=True))
    for limit in range(2, 5):
        b.add(Spec(SHORT_SLOT, limit=limit, isolated=True, llr=short.llr, word=short.word))
    b.add(Spec(SHORT_SLOT, noise=1.3))
    b.add(Spec(SHORT_SLOT, noise=1.5, relaxed=True, m=2, limit=12))

    # hard-decision memory faults during the decode, met by the count scan
    b.add(Spec(0, noise=1.6, limit=30, fault=FAULT_HARD_SINGLE, fault_at=100, isolated=True))
    b.add(Spec(1, noise=1.6, limit=30, fault=FAULT_HARD_DOUBLE, fault_at=100, isolated=True))
    b.add(Spec(2, noise=1.3))

    # edge fifo faults, met by pass 2 in the words written before them
    b.add(Spec(0, noise=1.6, limit=30, fault=FAULT_FIFO_SINGLE, fault_at=300, isolated=True))
    b.add(Spec(2, noise=2.6, limit=30, fault=FAULT_FIFO_DOUBLE, fault_at=900, isolated=True))
    b.add(Spec(1, noise=1.3))

    # Row-list faults in every word of every list RAM, until the word is written again. A single
    # error is corrected. A double error fails the frame that reads it and marks the code bad, and
    # a frame on another code then reads its own damaged words. Only the read that marks a code
    # bad is reported. A broadcast repairs both codes.
    b.check_bad(0, 0, 0)
    b.add(Spec(0, noise=1.6, limit=30, fault=FAULT_LIST_SINGLE, fault_at=100, isolated=True))
    b.add(Spec(3, noise=1.3, isolated=True))
    b.check_bad(0, 1, 0)
    b.add(Spec(2, noise=2.6, limit=30, fault=FAULT_LIST_DOUBLE, fault_at=600, isolated=True))
    b.check_bad(1 << 2, -1, 1)
    b.add(Spec(1, noise=1.3, isolated=True, bad_code=True))
    b.check_bad((1 << 2) | (1 << 1), 0, 1)
    # a later frame on a bad code reads its damaged words again, and nothing is reported
    b.add(Spec(2, noise=1.3, isolated=True, bad_code=True))
    b.check_bad((1 << 2) | (1 << 1), 0, 0)
    for slot in sorted(b.slot_table):
        b.bcast(slot, b.slot_table[slot])
    b.check_bad(0, 0, 0)
    b.add(Spec(2, noise=1.3, isolated=True))
    b.add(Spec(1, noise=1.5, relaxed=True, m=2, isolated=True))
    b.check_bad(0, 0, 0)

    # replay queue faults, met by pass 2 in the pairs held in the queue's RAM
    b.add(Spec(0, noise=1.6, limit=30, fault=FAULT_REPLAY_SINGLE, fault_at=300, isolated=True))
    b.add(Spec(2, noise=2.6, limit=30, fault=FAULT_REPLAY_DOUBLE, fault_at=900, isolated=True))
    b.add(Spec(1, noise=1.3))

    # Codes of exactly 704 circulants. Slot s of a pair holds the columns of parity s, so a last
    # row with unequal halves ends every iteration on a one-slot pair, which takes the last word
    # of one message bank while the other bank's count already stands at its depth.
    for slot, table in zip(LIMIT_SLOTS, b.limit_tables):
        code = b.tables[table]
        last = code.cols[code.rows == code.mb - 1]
        if len(code.rows) != 704 or 2 * int(np.count_nonzero(last % 2)) == len(last):
            sys.exit("limit codes must have 704 circulants and end on a one-slot pair")
        b.bcast(slot, table)
    for slot in LIMIT_SLOTS:
        b.add(Spec(slot, noise=1.3, isolated=True))
        b.add(Spec(slot, noise=2.6, limit=4, isolated=True))
        b.add(Spec(slot, noise=1.5, relaxed=True, m=2, limit=12))
        b.add(Spec(slot, noise=1.4, limit=16, norm=2))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out")
    parser.add_argument("--z", type=int, default=256)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    b = Builder(args.z, np.random.default_rng(args.seed))
    build(b)
    expected = b.write(args.out)
    converged = sum(r.converged for r in expected.values())
    print(f"{len(b.frames)} frames, {converged} converge in the model")


if __name__ == "__main__":
    main()
