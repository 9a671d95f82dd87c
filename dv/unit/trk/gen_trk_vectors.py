#!/usr/bin/env python3
"""Read-level tracker vectors: one line per cycle with the inputs and the offsets and disparities
that the tracker model holds after them.

python3 dv/unit/trk/gen_trk_vectors.py --channels 4 --out <file>
"""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import rl_tracker  # noqa: E402

ENABLE = 1 << 16
ONES_ENABLE = 1 << 24


def cfg_word(threshold, enable=1, corrected_shift=0, ones_shift=0, ones_enable=1, max_step=1):
    return (threshold | enable << 16 | corrected_shift << 17 | ones_shift << 20
            | ones_enable << 24 | max_step << 25)


def step_words(thresholds):
    """TRACKER_STEP0 to 2 from the thresholds of steps 2 to 7."""
    t = list(thresholds) + [0xFFFF] * (6 - len(thresholds))
    return (t[0] | t[1] << 16, t[2] | t[3] << 16, t[4] | t[5] << 16)


class Vectors:
    def __init__(self, channels):
        self.channels = channels
        self.model = rl_tracker.Tracker(channels)
        self.lines = []
        self.cfg = cfg_word(8)
        self.steps = step_words(())

    def cycle(self, write=None, read=None, success=None):
        cfg = rl_tracker.Config(self.cfg, self.steps)
        self.model.step(cfg, write, read, success)
        fields = [self.cfg, *self.steps]
        fields += [1, *write] if write else [0, 0, 0, 0]
        if read:
            fields += [1, read["channel"], read["die"], read["page_type"], read["offset"],
                       read["ones"], read["bits"], read["erased"], read["failed"]]
        else:
            fields += [0] * 9
        if success:
            fields += [1, success["channel"], success["die"], success["page_type"],
                       success["offset"], success["retry"], success["epoch"], success["c0to1"],
                       success["c1to0"]]
        else:
            fields += [0] * 9
        for c in range(self.channels):
            fields += self.model.offset[c]
        for c in range(self.channels):
            fields += self.model.disparity[c]
        for c in range(self.channels):
            fields += self.model.epoch[c]
        self.lines.append(" ".join(str(v) for v in fields))

    def idle(self, count=1):
        for _ in range(count):
            self.cycle()

    def offset(self, channel, die):
        return self.model.offset[channel][die]

    def epoch(self, channel, die):
        return self.model.epoch[channel][die]


def read_event(channel, die, page_type, offset, ones, bits, erased=0, failed=0):
    return dict(channel=channel, die=die, page_type=page_type, offset=offset, ones=ones,
                bits=bits, erased=erased, failed=failed)


def success_event(channel, die, page_type, offset, c0to1, c1to0, retry=0, epoch=0):
    return dict(channel=channel, die=die, page_type=page_type, offset=offset, c0to1=c0to1,
                c1to0=c1to0, retry=retry, epoch=epoch)


def adoption(v, channel, die, offset, epoch=None):
    return success_event(channel, die, 0, offset, 3, 1, retry=1,
                         epoch=v.epoch(channel, die) if epoch is None else epoch)


def directed(v):
    last = v.channels - 1

    # odd and even page types, polarity of both terms
    v.cfg = cfg_word(4)
    for page_type in (1, 2, 3, 0):
        v.cycle(success=success_event(0, 1, page_type, v.offset(0, 1), 0, 5))
        v.cycle(read=read_event(0, 1, page_type, v.offset(0, 1), 9, 8))
    v.cycle(success=success_event(0, 1, 0, v.offset(0, 1), 5, 0))
    v.cycle(read=read_event(0, 1, 0, v.offset(0, 1), 2, 8))
    v.idle(2)

    # erased and failed reads, stale offsets
    v.cycle(read=read_event(0, 2, 0, 0, 100, 8, erased=1))
    v.cycle(read=read_event(0, 2, 0, 0, 100, 8, failed=1))
    v.cycle(read=read_event(0, 2, 0, 3, 100, 8))
    v.cycle(success=success_event(0, 2, 0, -1, 0, 100))
    v.idle(2)

    # threshold: a disparity equal to it holds, one above moves
    v.cfg = cfg_word(6, ones_enable=0)
    v.cycle(success=success_event(last, 7, 0, 0, 0, 6))
    v.cycle(success=success_event(last, 7, 0, 0, 1, 1))
    v.cycle(success=success_event(last, 7, 0, 0, 0, 1))
    v.cycle(success=success_event(last, 7, 0, v.offset(last, 7), 6, 0))
    v.cycle(success=success_event(last, 7, 0, v.offset(last, 7), 7, 0))
    v.idle(2)

    # shifts round toward zero, and the corrected-bit weight
    for shift in range(4):
        v.cfg = cfg_word(1000, ones_shift=shift, corrected_shift=shift)
        for ones, bits in ((0, 5), (5, 0), (3, 11), (13, 11), (0, 37408), (37408, 37408)):
            v.cycle(read=read_event(1, 4, 0, v.offset(1, 4), ones, bits))
        v.cycle(success=success_event(1, 4, 0, v.offset(1, 4), 3, 0))
        v.cycle(success=success_event(1, 4, 0, v.offset(1, 4), 0, 5))
    v.cfg = cfg_word(0xFFFF, ones_shift=0, corrected_shift=7)
    v.cycle(success=success_event(1, 5, 0, 0, 0, 0xFFFF))
    v.cycle(success=success_event(1, 5, 0, v.offset(1, 5), 0xFFFF, 0))
    v.cycle(read=read_event(1, 5, 0, v.offset(1, 5), 0xFFFF, 0))
    v.idle(2)

    # freeze, and firmware writes
    v.cfg = cfg_word(3)
    v.cycle(success=success_event(0, 3, 0, 0, 0, 2))
    v.cfg = cfg_word(3, enable=0)
    v.cycle(success=success_event(0, 3, 0, 0, 0, 9))
    v.cycle(read=read_event(0, 3, 0, 0, 90, 10))
    v.cycle(write=(0, 0, 17))
    v.cfg = cfg_word(3)
    v.cycle(write=(0, 3, -5), success=success_event(0, 3, 0, 0, 0, 9))
    v.cycle(success=success_event(0, 3, 0, -5, 0, 2))
    v.cycle(write=(0, 3, 9))
    v.cycle(success=success_event(0, 3, 0, -5, 0, 9))

    # saturation at both ends
    v.cfg = cfg_word(0, ones_enable=0)
    v.cycle(write=(last, 0, -127))
    v.cycle(write=(last, 1, 126))
    for _ in range(3):
        v.cycle(success=success_event(last, 0, 0, v.offset(last, 0), 0, 1),
                read=read_event(last, 1, 0, v.offset(last, 1), 0, 2))
        v.cycle()
    v.cfg = cfg_word(0)
    v.cycle(read=read_event(last, 1, 0, v.offset(last, 1), 0, 2))
    v.cycle(read=read_event(last, 1, 0, v.offset(last, 1), 0, 2))

    # both events in one cycle, on one die and on two, and back to back on one die
    v.cfg = cfg_word(20)
    v.cycle(read=read_event(1, 6, 0, 0, 12, 8), success=success_event(1, 6, 0, 0, 0, 9))
    v.cycle(read=read_event(1, 6, 0, 0, 12, 8), success=success_event(1, 6, 0, 0, 0, 9))
    v.cycle(read=read_event(1, 6, 0, -1, 0, 8), success=success_event(0, 6, 0, 0, 30, 9))
    v.cycle(read=read_event(1, 6, 0, -1, 0, 8))
    v.idle(2)

    # every die moves down, then up
    v.cfg = cfg_word(2, ones_enable=0)
    for c in range(v.channels):
        for d in range(rl_tracker.DIES):
            v.cycle(write=(c, d, 0))
    for sign in (1, -1):
        for c in range(v.channels):
            for d in range(rl_tracker.DIES):
                counts = (0, 3) if sign > 0 else (3, 0)
                v.cycle(success=success_event(c, d, 0, v.offset(c, d), *counts))


def directed_steps(v):
    last = v.channels - 1

    # several steps at once, selected by the thresholds of steps 2 to 7, in both directions
    v.steps = step_words((20, 40, 80, 160, 320, 640))
    for max_step in (7, 4, 1):
        v.cfg = cfg_word(10, ones_enable=0, max_step=max_step)
        for c1to0 in (11, 20, 21, 41, 81, 161, 321, 641, 5000):
            v.cycle(success=success_event(1, 2, 0, v.offset(1, 2), 0, c1to0))
            v.cycle(success=success_event(1, 2, 0, v.offset(1, 2), c1to0, 0))
    v.cfg = cfg_word(10, ones_enable=0, max_step=0)
    v.cycle(success=success_event(1, 2, 0, v.offset(1, 2), 0, 5000))

    # thresholds out of order count one by one, and a negative sum equal to a threshold holds
    v.steps = step_words((5, 300, 7, 0xFFFF, 2))
    v.cfg = cfg_word(100, ones_enable=0, max_step=7)
    for c0to1 in (5, 6, 8, 101, 301):
        v.cycle(success=success_event(0, 5, 0, v.offset(0, 5), c0to1, 0))
        v.cycle(success=success_event(0, 5, 0, v.offset(0, 5), 0, c0to1))

    # several steps into both rails
    v.steps = step_words((1, 2, 3, 4, 5, 6))
    v.cfg = cfg_word(0, ones_enable=0, max_step=7)
    v.cycle(write=(last, 3, -124))
    v.cycle(write=(last, 4, 123))
    for _ in range(3):
        v.cycle(success=success_event(last, 3, 0, v.offset(last, 3), 0, 100),
                read=read_event(last, 4, 0, v.offset(last, 4), 0, 200))
    v.cfg = cfg_word(0, max_step=7)
    for _ in range(2):
        v.cycle(success=success_event(last, 3, 0, v.offset(last, 3), 0, 100),
                read=read_event(last, 4, 0, v.offset(last, 4), 0, 200))
    v.idle(2)

    # adoption of a retry offset: accepted, then refused after a write, while frozen and after a
    # freeze that has ended
    v.cfg = cfg_word(50, max_step=3)
    v.cycle(success=adoption(v, 0, 4, -9))
    v.cycle(success=adoption(v, 0, 4, 12, epoch=(v.epoch(0, 4) + 1) % 16))
    stale = v.epoch(0, 4)
    v.cycle(write=(0, 4, 2))
    v.cycle(success=adoption(v, 0, 4, -20, epoch=stale))
    v.cycle(success=adoption(v, 0, 4, -21))
    stale = v.epoch(0, 4)
    v.cfg = cfg_word(50, enable=0, max_step=3)
    v.cycle(success=adoption(v, 0, 4, 30))
    v.cycle(success=adoption(v, 0, 4, 31))
    v.cfg = cfg_word(50, max_step=3)
    v.cycle(success=adoption(v, 0, 4, 32, epoch=stale))
    v.cycle(success=adoption(v, 0, 4, 33))
    v.idle(2)

    # adoption in the cycle of a write, of a read of the same die, and back to back
    v.cycle(write=(1, 7, 5), success=adoption(v, 1, 7, -6))
    v.cycle(success=adoption(v, 1, 7, -6))
    v.cycle(success=adoption(v, 1, 7, -7), read=read_event(1, 7, 0, -6, 900, 1000))
    v.cycle(read=read_event(1, 7, 0, -7, 900, 1000))
    v.cycle(success=adoption(v, 1, 7, 40), read=read_event(1, 6, 0, v.offset(1, 6), 900, 1000))
    v.cycle(success=success_event(1, 7, 0, 40, 0, 900))
    v.idle(2)
    v.steps = step_words(())


def random_run(v, rng, cycles):
    """Reads and successes near each die's offset, so that most are taken, with the settings and
    a few offsets rewritten now and then."""
    for n in range(cycles):
        if n % 400 == 0:
            v.cfg = cfg_word(int(rng.choice([0, 3, 40, 300, 0xFFFF])),
                             enable=int(rng.random() < 0.85),
                             corrected_shift=int(rng.integers(0, 8)),
                             ones_shift=int(rng.integers(0, 16)),
                             ones_enable=int(rng.random() < 0.7),
                             max_step=int(rng.integers(0, 8)))
            v.steps = step_words(sorted(int(t) for t in rng.choice(
                [0, 5, 50, 200, 1000, 5000, 0xFFFF], 6)))
        elif rng.random() < 0.002:
            v.cfg ^= 1 << 16
        write = read = success = None
        if rng.random() < 0.02:
            write = (int(rng.integers(0, v.channels)), int(rng.integers(0, 8)),
                     int(rng.integers(-128, 128)))
        if rng.random() < 0.6:
            c, d = int(rng.integers(0, v.channels)), int(rng.integers(0, 8))
            bits = int(rng.integers(0, 1 << 16))
            ones = int(np.clip(bits // 2 + rng.normal(0, 40), 0, 0xFFFF))
            offset = v.offset(c, d) if rng.random() < 0.8 else int(rng.integers(-128, 128))
            read = read_event(c, d, int(rng.integers(0, 4)), offset, ones, bits,
                              erased=int(rng.random() < 0.1), failed=int(rng.random() < 0.1))
        if rng.random() < 0.6:
            c, d = int(rng.integers(0, v.channels)), int(rng.integers(0, 8))
            if read is not None and rng.random() < 0.3:
                c, d = read["channel"], read["die"]
            offset = v.offset(c, d) if rng.random() < 0.8 else int(rng.integers(-128, 128))
            big = rng.random() < 0.05
            high = 0x10000 if big else 60
            retry = int(rng.random() < 0.15)
            epoch = v.epoch(c, d) if rng.random() < 0.7 else int(rng.integers(0, 16))
            success = success_event(c, d, int(rng.integers(0, 4)), offset,
                                    int(rng.integers(0, high)), int(rng.integers(0, high)),
                                    retry=retry, epoch=epoch)
        v.cycle(write, read, success)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--channels", type=int, required=True)
    parser.add_argument("--cycles", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    v = Vectors(args.channels)
    directed(v)
    directed_steps(v)
    random_run(v, np.random.default_rng(args.seed), args.cycles)
    v.idle(2)
    pathlib.Path(args.out).write_text("\n".join(v.lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
