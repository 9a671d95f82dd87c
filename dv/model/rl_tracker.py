#!/usr/bin/env python3
"""Read-level tracker model, bit-exact with cel_rl_tracker, and its drift measurement on the NAND
channel model.

python3 dv/model/rl_tracker.py               self-test
python3 dv/model/rl_tracker.py --measure     fraction of drifted reads within one step of the best,
                                             with the retry rungs of the ladder tests
"""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import tlc_channel  # noqa: E402

DIES = 8
OFFSET_MIN = -128
OFFSET_MAX = 127
EPOCH_MASK = 0xF
STEPS_MAX = 7
TERM_MAX = (1 << 17) - 1
DISPARITY_MAX = (1 << 16) - 1

# page types read at an odd number of levels and the sign of their disparity: the lower page is
# read at one level and its cells below it read 1
PAGE_POLARITY = {0: 1}

# TRACKER and TRACKER_STEP0 to TRACKER_STEP2
TRACKER_RESET = 0x0F44_0040
STEP_RESET = (0x0100_0080, 0x0400_0200, 0x1000_0800)
TRACKER_ENABLE = 1 << 16


def odd_pages_of(gray=tlc_channel.GRAY, levels=tlc_channel.LEVELS):
    """Page types with an odd level count, each with +1 when its lowest state reads 1."""
    polarity = {}
    for page_type in range(tlc_channel.PAGE_TYPES):
        bits = [(gray[s] >> page_type) & 1 for s in range(levels)]
        changes = sum(bits[s] != bits[s - 1] for s in range(1, levels))
        if changes % 2:
            polarity[page_type] = 1 if bits[0] else -1
    return polarity


class Config:
    """Fields of TRACKER, and the thresholds of steps 2 to 7 from TRACKER_STEP0 to 2."""

    def __init__(self, word=TRACKER_RESET, steps=STEP_RESET):
        self.word = word
        self.steps = tuple(steps)
        self.enable = (word >> 16) & 1
        self.corrected_shift = (word >> 17) & 7
        self.ones_shift = (word >> 20) & 0xF
        self.ones_enable = (word >> 24) & 1
        self.max_step = (word >> 25) & 7
        self.thresholds = [word & 0xFFFF] + [(steps[k // 2] >> (16 * (k % 2))) & 0xFFFF
                                             for k in range(STEPS_MAX - 1)]

    def step_of(self, value):
        """Thresholds among the first max_step that |value| exceeds."""
        return sum(abs(value) > t for t in self.thresholds[:self.max_step])


def trunc_shift(value, shift):
    """Right shift of the magnitude, so the result rounds toward zero for either sign."""
    magnitude = abs(value) >> shift
    return -magnitude if value < 0 else magnitude


def sat_offset(value):
    return max(OFFSET_MIN, min(OFFSET_MAX, value))


class Tracker:
    """One offset, disparity and epoch per die. step() takes the inputs of one cycle."""

    def __init__(self, channels):
        self.channels = channels
        self.offset = [[0] * DIES for _ in range(channels)]
        self.disparity = [[0] * DIES for _ in range(channels)]
        self.epoch = [[0] * DIES for _ in range(channels)]
        self.enabled = 0
        self.moves = 0
        self.adopted = 0
        self.refused = 0

    def read_term(self, cfg, event):
        if event is None or event["erased"] or event["failed"] or not cfg.ones_enable:
            return None
        if event["page_type"] not in PAGE_POLARITY:
            return None
        imbalance = 2 * event["ones"] - event["bits"]
        return PAGE_POLARITY[event["page_type"]] * trunc_shift(imbalance, cfg.ones_shift)

    def success_term(self, cfg, event):
        if event is None or event["retry"] or event["page_type"] not in PAGE_POLARITY:
            return None
        difference = event["c1to0"] - event["c0to1"]
        term = PAGE_POLARITY[event["page_type"]] * (difference << cfg.corrected_shift)
        return max(-TERM_MAX, min(TERM_MAX, term))

    def step(self, cfg, write=None, read=None, success=None):
        """Apply one cycle. write = (channel, die, offset); read and success are event dicts."""
        terms = [(read, self.read_term(cfg, read)), (success, self.success_term(cfg, success))]
        frozen = self.enabled and not cfg.enable
        self.enabled = cfg.enable
        for c in range(self.channels):
            for d in range(DIES):
                epoch = self.epoch[c][d]
                if frozen:
                    self.epoch[c][d] = (self.epoch[c][d] + 1) & EPOCH_MASK
                if write is not None and write[0] == c and write[1] == d:
                    self.offset[c][d] = write[2]
                    self.disparity[c][d] = 0
                    self.epoch[c][d] = (self.epoch[c][d] + 1) & EPOCH_MASK
                    continue
                if not cfg.enable:
                    continue
                if success is not None and success["retry"] and success["channel"] == c \
                        and success["die"] == d:
                    if success["epoch"] == epoch:
                        self.offset[c][d] = success["offset"]
                        self.disparity[c][d] = 0
                        self.adopted += 1
                        continue
                    self.refused += 1
                total = 0
                hit = False
                for event, term in terms:
                    if term is None or event["channel"] != c or event["die"] != d:
                        continue
                    if event["offset"] != self.offset[c][d]:
                        continue
                    total += term
                    hit = True
                if not hit:
                    continue
                value = self.disparity[c][d] + total
                step = cfg.step_of(value)
                if step:
                    self.offset[c][d] = sat_offset(self.offset[c][d]
                                                   + (-step if value > 0 else step))
                    self.moves += 1
                    value = 0
                self.disparity[c][d] = max(-DISPARITY_MAX, min(DISPARITY_MAX, value))


# drift measurement
RETENTION_MV = (60.0, 120.0, 180.0, 240.0)
SWEEP = range(-24, 8)
WARMUP_READS = 16
DECODE_BER = 2e-3
FRAME_BITS = 35616
# retry rungs of LADDER at reset, with the retry table of the ladder tests
RETRY_TABLE = (-2, -4, -6, -8)


class DriftReader:
    """Pages of one channel read through the NAND model at a given offset."""

    def __init__(self, die_model, rng):
        self.die_model = die_model
        self.rng = rng

    def page(self, die, page_type, wordline):
        bits = self.rng.integers(0, 2, (tlc_channel.PAGE_TYPES, FRAME_BITS)).astype(np.int64)
        value = bits[0] | bits[1] << 1 | bits[2] << 2
        states = np.argsort(np.asarray(tlc_channel.GRAY))[value]
        page = page_type << 26 | wordline
        vth = self.die_model.voltages(die, page, states)
        return vth, bits[page_type]

    def read(self, vth, page_type, offset):
        edges = self.die_model.level[1:] + offset * self.die_model.level_step[1:]
        seen = np.searchsorted(edges, vth, side="right")
        return tlc_channel.gray_bit(seen, page_type)

    def sweep(self, vth, written, page_type):
        """Ones, 0-to-1 and 1-to-0 errors of the page at every offset of the sweep."""
        table = {}
        for o in SWEEP:
            bits = self.read(vth, page_type, o)
            table[o] = (int(np.count_nonzero(bits)),
                        int(np.count_nonzero((bits == 0) & (written == 1))),
                        int(np.count_nonzero((bits == 1) & (written == 0))))
        errors = {o: t[1] + t[2] for o, t in table.items()}
        fewest = min(errors.values())
        best = [o for o in SWEEP if errors[o] == fewest]
        if SWEEP[0] in best or SWEEP[-1] in best:
            raise RuntimeError(f"best offset {best} at the edge of the sweep")
        return table, best


def drifted_pages(pages_per_die, seed):
    """Every page of the run at each retention level, read at every offset of the sweep."""
    rng = np.random.default_rng(seed)
    levels = []
    for retention in RETENTION_MV:
        die_model = tlc_channel.TlcDie(channel=0, base_seed=seed)
        die_model.retention[:] = retention
        reader = DriftReader(die_model, rng)
        pages = []
        for _ in range(pages_per_die):
            for die in range(DIES):
                page_type = int(rng.integers(0, tlc_channel.PAGE_TYPES))
                wordline = int(rng.integers(0, 1 << 26)) & 0x3FFFFFF
                vth, written = reader.page(die, page_type, wordline)
                table, best = reader.sweep(vth, written, page_type)
                pages.append((die, page_type, table, best))
        levels.append((retention, pages))
    return levels


def run_level(pages, cfg, retries):
    """Each page is read at its die's offset at rung 0 and climbs the retry rungs until a read
    decodes. Every read after the first WARMUP_READS of its die counts, and is within one step
    when its rung-0 offset is within one step of an offset with the fewest raw bit errors."""
    limit = int(DECODE_BER * FRAME_BITS)
    tracker = Tracker(1)
    reads = [0] * DIES
    counted = within = decoded = 0
    for die, page_type, table, best in pages:
        base = tracker.offset[0][die]
        epoch = tracker.epoch[0][die]
        for rung in range(len(retries) + 1):
            offset = base if rung == 0 else sat_offset(base + retries[rung - 1])
            if offset not in table:
                raise RuntimeError(f"offset {offset} outside the sweep")
            ones, c0to1, c1to0 = table[offset]
            ok = c0to1 + c1to0 <= limit
            if rung == 0 and reads[die] >= WARMUP_READS:
                counted += 1
                within += min(abs(offset - b) for b in best) <= 1
                decoded += ok
            tracker.step(cfg, read=dict(channel=0, die=die, page_type=page_type, offset=offset,
                                        ones=ones, bits=FRAME_BITS, erased=0, failed=0))
            if ok:
                tracker.step(cfg, success=dict(channel=0, die=die, page_type=page_type,
                                               offset=offset, retry=int(rung > 0), epoch=epoch,
                                               c0to1=c0to1, c1to0=c1to0))
                break
        reads[die] += 1
    return counted, within, decoded, tracker


def measure(pages_per_die, seed, cfg, retries=RETRY_TABLE):
    rows = []
    for retention, pages in drifted_pages(pages_per_die, seed):
        counted, within, decoded, tracker = run_level(pages, cfg, retries)
        rows.append((retention, counted, within, decoded, list(tracker.offset[0]),
                     tracker.adopted))
    return rows


def self_test():
    errors = []
    if odd_pages_of() != PAGE_POLARITY:
        errors.append(f"odd page types of the NAND model are {odd_pages_of()}")

    cfg = Config(0x0201_0004)
    tracker = Tracker(2)
    read = dict(channel=1, die=3, page_type=0, offset=0, ones=10, bits=16, erased=0, failed=0)
    tracker.step(cfg, read=read)
    if tracker.disparity[1][3] != 0:
        errors.append("ones term counted with the ones term disabled")
    success = dict(channel=1, die=3, page_type=0, offset=0, c0to1=1, c1to0=6, retry=0, epoch=0)
    tracker.step(cfg, success=success)
    if tracker.offset[1][3] != -1 or tracker.disparity[1][3] != 0:
        errors.append("a disparity of 5 over a threshold of 4 did not move the offset down")
    tracker.step(cfg, success=dict(success, page_type=1))
    tracker.step(cfg, success=dict(success, offset=-1, c0to1=4, c1to0=0))
    if tracker.disparity[1][3] != -4 or tracker.offset[1][3] != -1:
        errors.append("even page type moved the tracker, or a disparity of -4 moved it")
    tracker.step(cfg, write=(1, 3, 5))
    if tracker.disparity[1][3] != 0 or tracker.offset[1][3] != 5 or tracker.epoch[1][3] != 1:
        errors.append("firmware write did not set the offset, clear the disparity and count")
    if trunc_shift(-5, 1) != -2 or trunc_shift(5, 1) != 2:
        errors.append("shift does not round toward zero")

    # steps: thresholds 4, 10 and 20 with three steps at most
    cfg = Config(0x0601_0004, (0x0014_000A, 0xFFFF_FFFF, 0xFFFF_FFFF))
    for c1to0, offset in ((10, 4), (11, 2), (21, -1), (500, -4)):
        tracker.step(cfg, success=dict(success, offset=tracker.offset[1][3], c0to1=0,
                                       c1to0=c1to0))
        if tracker.offset[1][3] != offset:
            errors.append(f"a disparity of {c1to0} left the offset at {tracker.offset[1][3]}, "
                          f"not {offset}")
    tracker.step(cfg, write=(1, 3, -126))
    tracker.step(cfg, success=dict(success, offset=-126, c0to1=0, c1to0=500))
    if tracker.offset[1][3] != -128:
        errors.append("three steps down from -126 did not saturate at -128")

    # adoption of a retry rung's offset, and its refusals
    retry = dict(success, offset=-9, retry=1, epoch=tracker.epoch[1][3])
    tracker.step(cfg, success=retry)
    if tracker.offset[1][3] != -9:
        errors.append("a retry success at the latched epoch was not adopted")
    tracker.step(cfg, write=(1, 3, 0))
    tracker.step(cfg, success=dict(retry, offset=-7))
    if tracker.offset[1][3] != 0:
        errors.append("a retry success latched before a write was adopted")
    retry = dict(retry, epoch=tracker.epoch[1][3])
    tracker.step(Config(0x0600_0004), success=retry)
    tracker.step(cfg, success=retry)
    if tracker.offset[1][3] != 0:
        errors.append("a retry success latched before a freeze was adopted")

    for error in errors:
        print("error:", error)
    print(f"FAIL: rl-tracker: {len(errors)} errors" if errors else "PASS: rl-tracker")
    return not errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--measure", action="store_true")
    parser.add_argument("--pages", type=int, default=64, help="reads per die and retention level")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--tracker", type=lambda s: int(s, 0), default=TRACKER_RESET | TRACKER_ENABLE)
    parser.add_argument("--steps", type=lambda s: int(s, 0), nargs=3, default=STEP_RESET)
    parser.add_argument("--target", type=float, default=0.95)
    args = parser.parse_args()
    if not args.measure:
        return 0 if self_test() else 1
    rows = measure(args.pages, args.seed, Config(args.tracker, args.steps))
    counted = within = 0
    for retention, n, w, decoded, offsets, adopted in rows:
        print(f"retention {retention:5.0f} mV: {w}/{n} = {100 * w / n:.1f}% within one step, "
              f"{decoded} decoded at rung 0, {adopted} retry offsets adopted, "
              f"final offsets {offsets}")
        counted += n
        within += w
    fraction = within / counted
    verdict = "PASS" if fraction >= args.target else "FAIL"
    print(f"{verdict}: rl-tracker-drift: {within}/{counted} = {100 * fraction:.1f}% of counted "
          f"reads within one step (target {100 * args.target:.0f}%)")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
