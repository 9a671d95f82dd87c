#!/usr/bin/env python3
"""Write the stimulus and the expected results of the tier-1 engine testbench.

python3 dv/unit/t1/t1_vectors.py OUT --suite func|perf [--z 256]

Every expected value comes from dv/model/t1_model.py. The file is read by tb_t1_engine.sv.
"""
import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import codec  # noqa: E402
import t1_model as model  # noqa: E402

CODES = ("mb9", "mb8", "mb16", "w5", "twin")
RECOMMENDED = dict(k=4, beta=0, alpha=5)


class Spec:
    """One frame of the test: code, settings, read, flow-control knobs."""

    def __init__(self, code, ber, meta=64, cap=16, seed=1, stop_at=-1, isolated=False,
                 load_stall=0, unload_stall=0, errors=None, write_at=-1, **settings):
        self.code, self.ber, self.meta, self.cap, self.seed = code, ber, meta, cap, seed
        self.stop_at, self.isolated, self.write_at = stop_at, isolated, write_at
        self.load_stall, self.unload_stall = load_stall, unload_stall
        self.errors = errors
        self.settings = dict(RECOMMENDED, **settings)
        self.tag = None


def hex_word(bits):
    value = int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")
    return f"{value:0{len(bits) // 4}x}"


class Builder:
    def __init__(self, z, rng):
        self.z, self.rng = z, rng
        self.codes = {name: codec.Code(ROOT / "dv" / "tests" / "cases" / f"code_{name}.txt")
                      for name in CODES}
        self.frames = []
        self.pairs = []

    def read(self, spec):
        """A sector encoded as the codec chapter states, then read with bit errors."""
        code, z, rng = self.codes[spec.code], self.z, self.rng
        data_bytes = codec.FRAME_DATA_BYTES[z] + spec.meta * z // 256
        die, page = int(rng.integers(8)), int(rng.integers(1 << 32))
        data = rng.integers(0, 256, data_bytes, dtype=np.uint8).tobytes()
        transmitted, word = codec.encode_frame(code, z, die, page, data)
        if spec.errors is None:
            flips = (rng.random(transmitted.size) < spec.ber).astype(np.uint8)
        else:
            flips = np.zeros(transmitted.size, np.uint8)
            flips[rng.choice(transmitted.size, spec.errors, replace=False)] = 1
        read = transmitted ^ flips
        bits = model.payload_bits(z, spec.meta)
        hard = np.zeros(code.nb * z, np.uint8)
        hard[:bits] = read[:bits]
        hard[code.kb * z:] = read[bits:]
        return model.Frame(hard, die=die, page=page, rung=int(rng.integers(16))), bits

    def add(self, spec, frame=None, bits=None):
        if frame is None:
            frame, bits = self.read(spec)
        spec.tag = len(self.frames)
        self.frames.append((spec, frame, bits))
        return frame, bits

    def expect(self):
        """Run the model on every frame, batched by code, length and settings."""
        groups = {}
        for index, (spec, frame, bits) in enumerate(self.frames):
            key = (spec.code, bits, spec.cap, spec.seed, tuple(sorted(spec.settings.items())))
            groups.setdefault(key, []).append(index)
        results = [None] * len(self.frames)
        for (name, bits, cap, seed, settings), members in groups.items():
            sch = model.Schedule(self.codes[name], self.z, bits)
            runs = model.decode(sch, [self.frames[i][1] for i in members], cap=cap,
                                t1_seed=seed, **dict(settings))
            for i, res in zip(members, runs):
                results[i] = (res, sch)
        return results

    def write(self, path):
        results = self.expect()
        z = self.z
        out = [f"z {z}"]
        for index, name in enumerate(CODES):
            code = self.codes[name]
            out.append(f"code {index} {code.mb} {code.nb} {len(code.rows)}")
            out += [f"e {r} {c} {s}" for r, c, s in zip(code.rows, code.cols, code.shifts)]
        for index, ((spec, frame, bits), (res, sch)) in enumerate(zip(self.frames, results)):
            code = self.codes[spec.code]
            # a register write must land well inside the decode of the frame before
            if spec.write_at >= 0 and results[index - 1][0].cycles < spec.write_at + 200:
                raise SystemExit(f"frame {spec.tag}: the frame before ends too early for the "
                                 f"register write at {spec.write_at}")
            active = [int(c) for c in sch.col_list]
            st = spec.settings
            hard = frame.hard.reshape(code.nb, z).copy()
            # shortened lanes of the last payload column carry junk: the engine must ignore it
            junk = ~sch.lane_ok[sch.payload_cols - 1]
            hard[sch.payload_cols - 1, junk] = self.rng.integers(0, 2, int(junk.sum()))
            out.append(
                f"frame {spec.tag} {CODES.index(spec.code)} {st['k']} {st['beta']} {st['alpha']} "
                f"{spec.cap} {spec.seed} {spec.tag % 256} {frame.die} {frame.page} {frame.rung} "
                f"{bits} {len(active)} {spec.stop_at} {int(spec.isolated)} {spec.load_stall} "
                f"{spec.unload_stall} {spec.write_at}")
            out += [f"w {c} {hex_word(hard[c])}" for c in active]
            x = res.xhat.reshape(code.nb, z)
            weight = int(code.syndrome(z, res.xhat).sum())
            stopped = int(spec.stop_at >= 0)
            out.append(f"x {int(res.converged)} {stopped} {res.passes} {res.corrected_0to1} "
                       f"{res.corrected_1to0} {res.cycles} {weight} {sch.length}")
            out += [f"d {c} {hex_word(x[c])}" for c in active]
        for first, second in self.pairs:
            res_a, sch = results[first]
            res_b, _ = results[second]
            if not res_a.converged and not res_b.converged:
                delta = (res_b.passes - res_a.passes) * sch.length
                out.append(f"pair {first} {second} {delta}")
        out.append("end")
        pathlib.Path(path).write_text("\n".join(out) + "\n")
        return results


def func_suite(b):
    rng = b.rng

    # pass by pass: one read decoded with every pass limit, alone, for decisions and timing
    for name, passes in (("mb9", 7), ("mb16", 4), ("w5", 3)):
        spec = Spec(name, 4e-3, isolated=True)
        frame, bits = b.read(spec)
        tags = []
        for cap in range(passes + 1):
            s = Spec(name, 4e-3, cap=cap, isolated=True)
            b.add(s, frame, bits)
            tags.append(s.tag)
        b.pairs += list(zip(tags[1:], tags[2:]))

    # every k and beta
    for k in range(1, 5):
        for beta in range(4):
            name = CODES[(4 * k + beta) % 4]
            b.add(Spec(name, float(rng.choice([1e-3, 2e-3, 3e-3])), cap=6, k=k, beta=beta,
                       alpha=int(rng.integers(3, 8)), seed=int(rng.integers(1 << 32))))

    # every alpha; the top one with long runs saturates priors and edge states
    for alpha in range(8):
        b.add(Spec("mb9", 5e-3 if alpha == 7 else 2e-3, cap=30 if alpha == 7 else 8,
                   alpha=alpha))

    # shortened lanes: payload lengths that end inside a column and whole shortened columns
    for meta in (0, 8, 24, 40, 56):
        b.add(Spec(CODES[meta % 3], 1.5e-3, meta=meta))

    # early stop on a clean read, one error, and the planted weight-2 codeword code
    b.add(Spec("mb9", 0, errors=0, isolated=True))
    b.add(Spec("mb9", 0, errors=1, isolated=True))
    b.add(Spec("twin", 2e-3))

    # stop requests in the middle of a decode, each followed by a normal frame
    for stop_at in (30, 97, 160, 251):
        b.add(Spec("mb9", 5e-3, cap=20, stop_at=stop_at, isolated=True))
        b.add(Spec("mb16", 1e-3))

    # back to back, alternating codes, with stalls on both sides
    for i in range(16):
        b.add(Spec(CODES[i % 4], float(rng.choice([5e-4, 1e-3, 2e-3])), cap=12,
                   load_stall=30, unload_stall=30))
    for i in range(6):
        b.add(Spec(CODES[i % 2], 1e-3, cap=12))

    # T1_CTRL, T1_ITER_CAP and T1_SEED written while a long frame decodes: once after the next
    # frame is loaded and set up, once while it still loads; both settings differ in every field
    b.add(Spec("mb9", 5e-3, cap=20, isolated=True))
    b.add(Spec("mb16", 1.5e-3, cap=9, k=3, beta=1, alpha=4, seed=int(rng.integers(1 << 32)),
               write_at=300))
    b.add(Spec("w5", 5e-3, cap=12, k=2, beta=0, alpha=3, seed=int(rng.integers(1 << 32)),
               isolated=True))
    b.add(Spec("mb9", 2e-3, cap=6, k=4, beta=1, alpha=6, seed=int(rng.integers(1 << 32)),
               write_at=150, load_stall=85))


def perf_suite(b):
    for _ in range(200):
        b.add(Spec("mb9", 1e-3, cap=16))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out")
    parser.add_argument("--suite", choices=("func", "perf"), default="func")
    parser.add_argument("--z", type=int, default=256)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    b = Builder(args.z, np.random.default_rng(args.seed))
    (func_suite if args.suite == "func" else perf_suite)(b)
    results = b.write(args.out)
    converged = sum(r.converged for r, _ in results)
    print(f"{len(results)} frames, {converged} converge in the model, written to {args.out}")


if __name__ == "__main__":
    main()
