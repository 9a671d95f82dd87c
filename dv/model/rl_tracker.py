#!/usr/bin/env python3
"""Read-level tracker model, bit-exact with cel_rl_tracker, and its drift measurement on the NAND
channel model.

python3 dv/model/rl_tracker.py               self-test
python3 dv/model/rl_tracker.py --measure     fraction of drifted reads within one step of the best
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
DISPARITY_W = 17
THRESHOLD_MAX = (1 << 16) - 1

# page types read at an odd number of levels and the sign of their disparity: the lower page is
# read at one level and its cells below it read 1
PAGE_POLARITY = {0: 1}

TRACKER_RESET = 0x0126_0040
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
    """Fields of the TRACKER register."""

    def __init__(self, word=TRACKER_RESET):
        self.word = word
        self.threshold = word & 0xFFFF
        self.enable = (word >> 16) & 1
        self.corrected_shift = (word >> 17) & 7
        self.ones_shift = (word >> 20) & 0xF
        self.ones_enable = (word >> 24) & 1


def trunc_shift(value, shift):
    """Right shift of the magnitude, so the result rounds toward zero for either sign."""
    magnitude = abs(value) >> shift
    return -magnitude if value < 0 else magnitude


def sat_offset(value):
    return max(OFFSET_MIN, min(OFFSET_MAX, value))


class Tracker:
    """One offset and one disparity per die. step() takes the inputs of one cycle."""

    def __init__(self, channels):
        self.channels = channels
        self.offset = [[0] * DIES for _ in range(channels)]
        self.disparity = [[0] * DIES for _ in range(channels)]

    def read_term(self, cfg, event):
        if event is None or event["erased"] or event["failed"] or not cfg.ones_enable:
            return None
        if event["page_type"] not in PAGE_POLARITY:
            return None
        imbalance = 2 * event["ones"] - event["bits"]
        return PAGE_POLARITY[event["page_type"]] * trunc_shift(imbalance, cfg.ones_shift)

    def success_term(self, cfg, event):
        if event is None or event["page_type"] not in PAGE_POLARITY:
            return None
        difference = event["c1to0"] - event["c0to1"]
        return PAGE_POLARITY[event["page_type"]] * (difference << cfg.corrected_shift)

    def step(self, cfg, write=None, read=None, success=None):
        """Apply one cycle. write = (channel, die, offset); read and success are event dicts."""
        terms = [(read, self.read_term(cfg, read)), (success, self.success_term(cfg, success))]
        for c in range(self.channels):
            for d in range(DIES):
                if write is not None and write[0] == c and write[1] == d:
                    self.offset[c][d] = write[2]
                    self.disparity[c][d] = 0
                    continue
                if not cfg.enable:
                    continue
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
                if abs(value) > cfg.threshold:
                    self.offset[c][d] = sat_offset(self.offset[c][d] - (1 if value > 0 else -1))
                    value = 0
                self.disparity[c][d] = value


# drift measurement
RETENTION_MV = (60.0, 120.0, 180.0, 240.0)
SWEEP = range(-24, 8)
WARMUP_READS = 16
DECODE_BER = 2e-3
FRAME_BITS = 35616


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

    def best_offsets(self, vth, written, page_type):
        errors = np.array([np.count_nonzero(self.read(vth, page_type, o) != written)
                           for o in SWEEP])
        best = [o for o, e in zip(SWEEP, errors) if e == errors.min()]
        if SWEEP[0] in best or SWEEP[-1] in best:
            raise RuntimeError(f"best offset {best} at the edge of the sweep")
        return best


def measure(pages_per_die, seed, tracker_word):
    """Every die of one channel starts at offset 0 at one retention level; each read after the
    first WARMUP_READS of its die counts, and is within one step when the offset used is within
    one step of an offset with the fewest raw bit errors of that page."""
    cfg = Config(tracker_word)
    rng = np.random.default_rng(seed)
    limit = int(DECODE_BER * FRAME_BITS)
    rows = []
    for retention in RETENTION_MV:
        die_model = tlc_channel.TlcDie(channel=0, base_seed=seed)
        die_model.retention[:] = retention
        reader = DriftReader(die_model, rng)
        tracker = Tracker(1)
        counted = within = decoded = 0
        for read_index in range(pages_per_die):
            for die in range(DIES):
                page_type = int(rng.integers(0, tlc_channel.PAGE_TYPES))
                wordline = int(rng.integers(0, 1 << 26)) & 0x3FFFFFF
                vth, written = reader.page(die, page_type, wordline)
                offset = tracker.offset[0][die]
                read_bits = reader.read(vth, page_type, offset)
                ones = int(np.count_nonzero(read_bits))
                c0to1 = int(np.count_nonzero((read_bits == 0) & (written == 1)))
                c1to0 = int(np.count_nonzero((read_bits == 1) & (written == 0)))
                ok = c0to1 + c1to0 <= limit
                if read_index >= WARMUP_READS:
                    best = reader.best_offsets(vth, written, page_type)
                    counted += 1
                    within += min(abs(offset - b) for b in best) <= 1
                    decoded += ok
                event = dict(channel=0, die=die, page_type=page_type, offset=offset,
                             ones=ones, bits=FRAME_BITS, erased=0, failed=0)
                tracker.step(cfg, read=event)
                if ok:
                    event = dict(channel=0, die=die, page_type=page_type, offset=offset,
                                 c0to1=c0to1, c1to0=c1to0)
                    tracker.step(cfg, success=event)
        rows.append((retention, counted, within, decoded,
                     [tracker.offset[0][d] for d in range(DIES)]))
    return rows


def self_test():
    errors = []
    if odd_pages_of() != PAGE_POLARITY:
        errors.append(f"odd page types of the NAND model are {odd_pages_of()}")

    cfg = Config(0x0001_0004)
    tracker = Tracker(2)
    read = dict(channel=1, die=3, page_type=0, offset=0, ones=10, bits=16, erased=0, failed=0)
    tracker.step(cfg, read=read)
    if tracker.disparity[1][3] != 0:
        errors.append("ones term counted with the ones term disabled")
    success = dict(channel=1, die=3, page_type=0, offset=0, c0to1=1, c1to0=6)
    tracker.step(cfg, success=success)
    if tracker.offset[1][3] != -1 or tracker.disparity[1][3] != 0:
        errors.append("a disparity of 5 over a threshold of 4 did not move the offset down")
    tracker.step(cfg, success=dict(success, page_type=1))
    tracker.step(cfg, success=dict(success, offset=-1, c0to1=4, c1to0=0))
    if tracker.disparity[1][3] != -4 or tracker.offset[1][3] != -1:
        errors.append("even page type moved the tracker, or a disparity of -4 moved it")
    tracker.step(cfg, write=(1, 3, 5))
    if tracker.disparity[1][3] != 0 or tracker.offset[1][3] != 5:
        errors.append("firmware write did not set the offset and clear the disparity")
    if trunc_shift(-5, 1) != -2 or trunc_shift(5, 1) != 2:
        errors.append("shift does not round toward zero")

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
    parser.add_argument("--target", type=float, default=0.95)
    args = parser.parse_args()
    if not args.measure:
        return 0 if self_test() else 1
    rows = measure(args.pages, args.seed, args.tracker)
    counted = within = 0
    for retention, n, w, decoded, offsets in rows:
        print(f"retention {retention:5.0f} mV: {w}/{n} within one step, {decoded} decoded, "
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
