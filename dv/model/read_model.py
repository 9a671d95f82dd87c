#!/usr/bin/env python3
"""Transaction-level model of the read path, checked against a testbench run.

Usage: python3 dv/model/read_model.py --nand <nand log> --read <job log> [--rate]
"""
import argparse
import functools
import itertools
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import check_encoded  # noqa: E402
import codec  # noqa: E402
import t1_model  # noqa: E402
import t2_model  # noqa: E402

(OK, ERASED, UNCORRECTABLE, BAD_DESCRIPTOR, BAD_CODE, BUS_ERROR, TIMEOUT, ABORTED,
 ECC_ERROR) = range(9)
STATUS_NAMES = ("OK", "ERASED", "UNCORRECTABLE", "BAD_DESCRIPTOR", "BAD_CODE", "BUS_ERROR",
                "TIMEOUT", "ABORTED", "ECC_ERROR")
SEVERITY = {OK: 0, ERASED: 1, UNCORRECTABLE: 2, ECC_ERROR: 3, BUS_ERROR: 4}

FLAG_POISON, FLAG_MISCORRECTION, FLAG_GC = 0x02, 0x04, 0x10

REG_ABORT_TAG, REG_ABORT_CHAN, REG_FLUSH, REG_CHAN_RESET = 0x018, 0x01C, 0x020, 0x024
REG_TIMEOUT_PRESCALE, REG_TIMEOUT_HOST, REG_TIMEOUT_GC = 0x028, 0x02C, 0x030
REG_T1_CTRL, REG_T1_ITER_CAP, REG_T1_SEED, REG_T2_CTRL = 0x200, 0x204, 0x208, 0x20C
REG_ERASED_THRESHOLD, REG_SKIP_THRESHOLD, REG_LADDER, REG_TRACKER = 0x210, 0x214, 0x218, 0x21C
REG_LLR_TABLE, REG_RETRY_TABLE, REG_RL_OFFSET = 0x400, 0x500, 0x600
REG_CODE_CTRL = 0x1004

RESET_VALUES = {
    REG_TIMEOUT_PRESCALE: 0x1000, REG_TIMEOUT_HOST: 0, REG_TIMEOUT_GC: 0,
    REG_T1_CTRL: 0x504, REG_T1_ITER_CAP: 16, REG_T1_SEED: 1, REG_T2_CTRL: 0x4114,
    REG_ERASED_THRESHOLD: 0, REG_SKIP_THRESHOLD: 0x20000, REG_TRACKER: 0x100,
}
LADDER_RESET = {1: 0x2424, 2: 0x2224}

# written while a job is in flight, these leave it without a bit-exact prediction
DECODE_REGS = (REG_T1_CTRL, REG_T1_ITER_CAP, REG_T1_SEED, REG_T2_CTRL, REG_ERASED_THRESHOLD,
               REG_SKIP_THRESHOLD, REG_LADDER, REG_TRACKER)

CLOCK_MHZ = 425.0

# sustained read rate: 8.9 GB/s of corrected user data with a 50 us sensing time (21,250 cycles)
# at a raw bit error rate of 1e-3; a run's raw bit error rate may fall short of it by a tenth
RATE_TARGET = 8.9
SENSE_CYCLES = 21_250
WINDOW_SENSES = 2
RAW_BER_FLOOR = 0.9e-3


class LogError(Exception):
    pass


def signed8(value):
    value &= 0xFF
    return value - 256 if value & 0x80 else value


def signed4(value):
    value &= 0xF
    return value - 16 if value & 0x8 else value


def hex_bits(text, count):
    """Bit n of int(text, 16) for n below count, from exactly ceil(count / 4) digits."""
    if len(text) != -(-count // 4):
        raise ValueError(f"{len(text)} hex digits for {count} bits")
    if len(text) % 2:
        text = "0" + text
    raw = np.frombuffer(bytes.fromhex(text)[::-1], np.uint8)
    return np.unpackbits(raw, bitorder="little")[:count]


# logs

class Read:
    def __init__(self, words, number):
        if len(words) != 12 or words[0] != "read":
            raise ValueError("field count")
        self.line = number
        self.channel, self.request_id, self.die = int(words[1]), int(words[2]), int(words[3])
        self.page = int(words[4], 16)
        self.offset, self.plane, self.length = int(words[5]), int(words[6]), int(words[7])
        self.bits = hex_bits(words[8], self.length)
        self.soft, self.error, self.cycle = int(words[9]), int(words[10]), int(words[11])
        self.job = None
        self.frame = self.page >> 31
        self.key = (self.channel, self.die, self.page & 0x7FFFFFFF)
        self.faults = []

    @property
    def uncorrectable(self):
        """A stored word with two flipped bits, which every reader of the plane finds."""
        return any(len(fault.bits) >= 2 for fault in self.faults)


def parse_nand(path):
    reads = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        try:
            reads.append(Read(words, number))
        except (ValueError, IndexError) as error:
            raise LogError(f"nand log line {number}: cannot parse ({error})") from None
    return reads


class Job:
    def __init__(self, fields, number, codefile, epoch):
        self.line = number
        self.tag, self.op, self.ring = fields["tag"], fields["op"], fields["ring"]
        self.code_id, self.channel, self.die = fields["code"], fields["ch"], fields["die"]
        self.page, self.meta, self.cycle = fields["page"], fields["meta"], fields["cycle"]
        self.codefile = codefile
        self.epoch = epoch
        self.completions = []
        self.expect = self.got = self.soft = self.writes = None
        self.reads = []
        self.cut_by_reset = False

    @property
    def key(self):
        return (self.channel, self.die, self.page & 0x7FFFFFFF)

    @property
    def end_cycle(self):
        return self.completions[0]["cycle"] if self.completions else None

    def describe(self):
        return (f"tag {self.tag} (ch {self.channel} die {self.die} page {self.page:08x} "
                f"code {self.code_id} meta {self.meta})")


class Registers:
    """Register values over time, from the reset values and the logged writes."""

    def __init__(self, frames):
        self.frames = frames
        self.writes = {}
        self.resets = [0]

    def write(self, cycle, addr, value):
        self.writes.setdefault(addr, []).append((cycle, value))

    def reset(self, cycle):
        self.resets.append(cycle)

    def last_reset(self, cycle):
        return max(r for r in self.resets if r <= cycle)

    def value(self, addr, cycle):
        since = self.last_reset(cycle)
        latest = None
        for when, value in self.writes.get(addr, ()):
            if since <= when <= cycle:
                latest = value
        if latest is not None:
            return latest
        if addr == REG_LADDER:
            return LADDER_RESET[self.frames]
        if REG_RL_OFFSET <= addr < REG_RL_OFFSET + 0x100:
            return 0
        return RESET_VALUES.get(addr)

    def written(self, addr, first, last):
        """Values written to addr in cycles first to last."""
        return [value for when, value in self.writes.get(addr, ()) if first <= when <= last]


def keyword_fields(words, names):
    if words[1::2] != list(names) or len(words) != 2 * len(names) + 1:
        raise ValueError("keywords")
    return {name: int(value, 16) if name in ("page", "flags", "addr") else int(value)
            for name, value in zip(words[1::2], words[2::2])}


class Fault:
    """A frame-buffer storage fault that the bench put into a stored word of a hard plane."""

    def __init__(self, words, number):
        names = ("tag", "frame", "ch", "die", "page", "col", "word", "bits")
        if words[1:16:2] != list(names) or words[-2] != "cycle" or not 19 <= len(words) <= 20:
            raise ValueError("keywords")
        self.line = number
        self.tag, self.frame, self.channel, self.die = (int(words[i]) for i in (2, 4, 6, 8))
        self.page = int(words[10], 16)
        self.column, self.word = int(words[12]), int(words[14])
        self.bits = [int(bit) for bit in words[16:-2]]
        self.cycle = int(words[-1])
        if len(set(self.bits)) != len(self.bits) or not all(0 <= bit < 64 for bit in self.bits):
            raise ValueError(f"flipped bits {self.bits}")
        self.key = (self.channel, self.die, self.page)


class T2Fault:
    """A tier-2 memory fault that the bench put into a stored word while a frame of a read job
    was held in the engine."""

    MEMORIES = ("app", "message", "fifo", "hard")

    def __init__(self, words, number):
        names = ("tag", "frame", "mem", "part", "word", "bits")
        if words[1:12:2] != list(names) or words[-4:-3] != ["relaxed"] or \
                words[-2] != "cycle" or not 17 <= len(words) <= 18:
            raise ValueError("keywords")
        self.line = number
        self.tag, self.frame = int(words[2]), int(words[4])
        self.memory = words[6]
        self.part, self.word = int(words[8]), int(words[10])
        self.bits = [int(bit) for bit in words[12:-4]]
        self.relaxed, self.cycle = int(words[-3]), int(words[-1])
        if self.memory not in self.MEMORIES:
            raise ValueError(f"memory {self.memory}")
        if len(set(self.bits)) != len(self.bits) or not all(0 <= bit < 576 for bit in self.bits):
            raise ValueError(f"flipped bits {self.bits}")
        self.attempt = None


def parse_job_log(path):
    run = {"build": None, "codefiles": {}, "jobs": {}, "order": [], "registers": None, "stray": [],
           "faults": [], "bus_errors": [], "t2_faults": []}
    epoch = 0
    lines = pathlib.Path(path).read_text().splitlines()
    for number, line in enumerate(lines, 1):
        words = line.split()
        if not words:
            continue
        try:
            kind = words[0]
            if kind in ("seed", "delta") and len(words) == 2:
                int(words[1])
            elif kind == "build":
                run["build"] = keyword_fields(words, ("z", "channels", "frames", "t1"))
                run["registers"] = Registers(run["build"]["frames"])
            elif kind == "codefile" and len(words) == 3:
                run["codefiles"][int(words[1])] = words[2]
            elif kind in ("reg", "reset", "job") and run["registers"] is None:
                raise ValueError("no build line before it")
            elif kind == "reg" and len(words) == 4:
                run["registers"].write(int(words[1]), int(words[2], 16), int(words[3], 16))
            elif kind == "reset" and len(words) == 2:
                cycle = int(words[1])
                run["registers"].reset(cycle)
                epoch += 1
                for job in run["order"]:
                    if not job.completions:
                        job.cut_by_reset = True
            elif kind == "job":
                fields = keyword_fields(words, ("tag", "op", "ring", "code", "ch", "die", "page",
                                                "meta", "cycle", "z"))
                if fields["z"] != run["build"]["z"]:
                    raise ValueError(f"z {fields['z']} in a build of z {run['build']['z']}")
                if fields["tag"] in run["jobs"]:
                    raise ValueError(f"tag {fields['tag']} used twice")
                job = Job(fields, number, run["codefiles"].get(fields["code"]), epoch)
                run["jobs"][job.tag] = job
                run["order"].append(job)
            elif kind == "cpl":
                fields = keyword_fields(words, ("tag", "status", "flags", "rung", "iter",
                                                "corrected", "c01", "c10", "cycle"))
                job = run["jobs"].get(fields["tag"])
                if job is None or job.epoch != epoch:
                    run["stray"].append(f"line {number}: completion of tag {fields['tag']}, "
                                        f"which has no job in flight")
                else:
                    job.completions.append(fields)
            elif kind == "fbfault":
                run["faults"].append(Fault(words, number))
            elif kind == "t2fault":
                run["t2_faults"].append(T2Fault(words, number))
            elif kind == "axierr":
                fields = keyword_fields(words, ("tag", "frame", "addr", "beats", "resp", "cycle"))
                fields["line"] = number
                run["bus_errors"].append(fields)
            elif kind in ("expect", "got", "soft", "writes") and len(words) in (2, 3):
                job = run["jobs"].get(int(words[1]))
                if job is None:
                    raise ValueError(f"tag {words[1]} has no job line")
                text = words[2] if len(words) == 3 else ""
                value = int(text) if kind == "writes" else bytes.fromhex(text)
                setattr(job, kind, value)
            else:
                raise ValueError("unknown record")
        except (ValueError, IndexError) as error:
            raise LogError(f"job log line {number}: cannot parse ({error}): "
                           f"{line[:80]!r}") from None
    if run["build"] is None:
        raise LogError("job log has no build line")
    return run


# one frame

class Frame:
    """Code, payload length and seeding context of one frame of a read job."""

    def __init__(self, code_path, z, meta, die, page, index):
        self.code_path, self.z, self.die = code_path, z, die
        self.index = index
        self.page = page | (index << 31)
        self.meta_bytes = meta * z // 256
        self.data_bytes = codec.FRAME_DATA_BYTES[z]
        self.payload_bits = 8 * (self.data_bytes + self.meta_bytes + 4)
        self.code = codes(code_path)
        self.mb, self.kb = self.code.mb, self.code.kb
        self.length = self.payload_bits + self.mb * z
        self.bus_errors = []
        self.soft_refused = False
        self.t2_faults = []

    def codeword(self, transmitted):
        word = np.zeros(self.code.nb * self.z, np.uint8)
        word[:self.payload_bits] = transmitted[:self.payload_bits]
        word[self.kb * self.z:] = transmitted[self.payload_bits:self.length]
        return word

    def transmitted(self, codeword):
        return np.concatenate([codeword[:self.payload_bits], codeword[self.kb * self.z:]])


CODES = {}
GALOIS_CODES = {}


def codes(path):
    if path not in CODES:
        CODES[path] = codec.Code(path)
        GALOIS_CODES[path] = check_encoded.read_code(path)
    return CODES[path]


def precheck(frame, bits, erased_threshold, skip_threshold):
    """Verdict, ones count and syndrome weight of one hard plane."""
    ones = int(np.count_nonzero(bits[:frame.length]))
    weight = int(np.count_nonzero(frame.code.syndrome(frame.z, frame.codeword(bits))))
    if erased_threshold and ones >= erased_threshold:
        verdict = "erased"
    elif weight == 0:
        verdict = "bypass"
    elif skip_threshold and weight >= skip_threshold:
        verdict = "skip"
    else:
        verdict = "decode"
    return verdict, ones, weight


class Check:
    """An output check that a ladder waits for: H.x over the whole codeword, descrambling, CRC."""

    def __init__(self, frame, codeword):
        self.frame = frame
        self.transmitted = frame.transmitted(codeword)
        self.syndrome_ok = self.crc_ok = None
        self.data = None

    def batch_key(self):
        return (self.frame.code_path, self.frame.z, self.frame.payload_bits)

    def descramble(self):
        frame = self.frame
        payload = self.transmitted[:frame.payload_bits] ^ scrambler(
            codec.scrambler_seed(frame.die, frame.page), frame.payload_bits)
        raw = np.packbits(payload, bitorder="little").tobytes()
        self.data, stored = raw[:-4], int.from_bytes(raw[-4:], "little")
        self.crc_ok = codec.crc32c(self.data) == stored


class Decode:
    """A tier-1 decode that a ladder waits for."""

    def __init__(self, frame, hard, rung, settings):
        self.frame, self.hard, self.rung, self.settings = frame, hard, rung, settings
        self.result = None

    def batch_key(self):
        return (self.frame.code_path, self.frame.z, self.frame.payload_bits, self.settings)


class SoftDecode:
    """A tier-2 decode that a ladder waits for, on the frame's channel LLRs in transmitted order."""

    def __init__(self, frame, llrs, relaxed, settings):
        self.frame, self.llrs, self.relaxed, self.settings = frame, llrs, relaxed, settings
        self.result = None

    def batch_key(self):
        return (self.frame.code_path, self.frame.z, self.frame.payload_bits, self.settings)


def fold(planes, table):
    """LLR of every transmitted bit: the table entry indexed by the read bits, plane p in bit p."""
    index = np.zeros(len(planes[0].bits), np.int64)
    for number, plane in enumerate(planes):
        index |= plane.bits.astype(np.int64) << number
    return np.asarray(table, np.int64)[index]


def soft_bytes(llrs):
    """Soft data of one frame: the LLR of transmitted bit 2j in bits [3:0] of byte j and that of
    bit 2j + 1 in bits [7:4]."""
    nibbles = (np.asarray(llrs, np.int64) & 0xF).astype(np.uint8)
    return (nibbles[0::2] | nibbles[1::2] << 4).tobytes()


@functools.lru_cache(maxsize=4096)
def scrambler(seed, length):
    """codec.scrambler, kept per seed because it steps the LFSR one bit at a time in Python and a
    frame is often checked more than once."""
    sequence = codec.scrambler(seed, length)
    sequence.setflags(write=False)
    return sequence


def run_checks(checks):
    """H.x with galois over every waiting codeword of one code and length at once, block row by
    block row, with H parsed from the code file apart from codec.py."""
    groups = {}
    for item in checks:
        groups.setdefault(item.batch_key(), []).append(item)
    for (path, z, payload_bits), items in groups.items():
        words = np.stack([item.transmitted for item in items])
        unsatisfied = check_encoded.unsatisfied_checks(GALOIS_CODES[path], z, payload_bits, words)
        for item, count in zip(items, unsatisfied):
            item.syndrome_ok = count == 0
            item.descramble()


T2_SCHEDULES = {}


def run_soft_decodes(decodes):
    """Decodes the waiting frames with the tier-2 model, normal and relaxed ones together."""
    groups = {}
    for item in decodes:
        groups.setdefault(item.batch_key(), []).append(item)
    for (path, z, payload_bits, settings), items in groups.items():
        limit, m, norm = settings
        key = (path, z, payload_bits)
        if key not in T2_SCHEDULES:
            T2_SCHEDULES[key] = t2_model.Schedule(codes(path), z, payload_bits)
        schedule = T2_SCHEDULES[key]
        rows = np.zeros((len(items), codes(path).nb * z), np.int64)
        for row, item in zip(rows, items):
            row[:payload_bits] = item.llrs[:payload_bits]
            row[item.frame.kb * z:] = item.llrs[payload_bits:item.frame.length]
        results = t2_model.decode(schedule, rows, limit=limit,
                                  relaxed=[item.relaxed for item in items], m=m, norm=norm)
        for item, result in zip(items, results):
            item.result = result


def run_decodes(decodes):
    """Decodes the waiting frames with the tier-1 model, in batches of one schedule and setting."""
    groups = {}
    for item in decodes:
        groups.setdefault(item.batch_key(), []).append(item)
    for (path, z, payload_bits, settings), items in groups.items():
        t1_ctrl, cap, seed = settings
        schedule = t1_model.Schedule(codes(path), z, payload_bits)
        frames = [t1_model.Frame(item.hard, item.frame.die, item.frame.page, item.rung)
                  for item in items]
        results = t1_model.decode(schedule, frames, k=t1_ctrl & 7, beta=(t1_ctrl >> 4) & 3,
                                  alpha=(t1_ctrl >> 8) & 7, cap=cap, t1_seed=seed)
        for item, result in zip(items, results):
            item.result = result


class Outcome:
    """Predicted end of one frame's ladder."""

    def __init__(self):
        self.status = None
        self.rung = 0
        self.passes = 0
        self.corrected = (0, 0)
        self.miscorrection = False
        self.data = None
        self.soft = None
        self.exact = True
        self.rungs = set()
        self.statuses = set()
        self.problems = []
        self.decoded = self.bypassed = 0


def ladder(frame, requests, settings, outcome):
    """Walks one frame's rungs over its logged requests, yielding every decode and check.

    requests holds the frame's requests, each a list of Read planes, in the order in which the
    channel returned them. The outcome is filled in place.
    """
    pending = list(requests)
    yield from walk(frame, pending, settings, outcome)
    for fault in frame.t2_faults:
        if fault.attempt is None and outcome.exact and not outcome.problems:
            outcome.problems.append(f"frame {frame.index}: tier-2 {fault.memory} fault at cycle "
                                    f"{fault.cycle} (job log line {fault.line}) met no tier-2 "
                                    f"{'relaxed' if fault.relaxed else 'normal'} decode of the "
                                    f"frame")
    if outcome.exact and not outcome.problems and pending:
        outcome.problems.append(f"frame {frame.index}: {len(pending)} more reads after rung "
                                f"{outcome.rung} ended the frame")

    # write errors that no predicted write of the frame can have met
    for error in frame.bus_errors:
        if error.get("attempt"):
            continue
        if outcome.exact and not outcome.problems:
            outcome.problems.append(f"frame {frame.index}: write answered with an error at cycle "
                                    f"{error['cycle']} (job log line {error['line']}), but the "
                                    f"frame reaches the output checker on no rung")
        else:
            outcome.statuses.add(BUS_ERROR)


def hard_read(frame, pending, rung, expected, outcome):
    """The hard read of one rung, read again once after an uncorrectable frame-buffer word.

    Returns the read, or None when the frame has ended (a second uncorrectable word ends it
    ECC_ERROR) or a problem was found.
    """
    for attempt in range(2):
        if not pending:
            outcome.problems.append(f"frame {frame.index}: no read for rung {rung}"
                                    + (" after an uncorrectable frame-buffer word" if attempt
                                       else ""))
            return None
        request = pending.pop(0)
        hard = request[0]
        if expected is not None and hard.offset != expected:
            outcome.problems.append(f"frame {frame.index}: rung {rung} read at offset "
                                    f"{hard.offset}, expected {expected}")
            return None
        if len(request) != 1 or hard.soft != 0:
            outcome.problems.append(f"frame {frame.index}: rung {rung} read has soft count "
                                    f"{hard.soft} and {len(request)} planes, expected a hard read")
            return None
        outcome.passes = 0
        if hard.error or hard.length != frame.length or not hard.uncorrectable:
            return hard
        expected = hard.offset
    outcome.status = ECC_ERROR
    return None


def checked(frame, check, hard, pending, outcome):
    """Ends the frame at an output check: OK, or BUS_ERROR when one of its writes was refused.

    A write error belongs to the attempt whose read came last before it, and a later rung's read
    comes only after this attempt's result. Returns whether the frame has ended.
    """
    until = pending[0][0].cycle if pending else None
    refused = [error for error in frame.bus_errors
               if error["cycle"] >= hard.cycle and (until is None or error["cycle"] < until)]
    for error in refused:
        error["attempt"] = True
    if not (check.syndrome_ok and check.crc_ok):
        outcome.miscorrection = True
    if refused:
        outcome.status = BUS_ERROR
        return True
    if check.syndrome_ok and check.crc_ok:
        outcome.status, outcome.data = OK, check.data
        return True
    return False


def walk(frame, pending, settings, outcome):
    retries = settings["ladder"] & 0xF
    soft_count = (settings["ladder"] >> 4) & 3
    base = settings["base"]
    weights = {}

    # hard rungs
    rung = 0
    reread = False
    while rung <= retries:
        outcome.rung = rung
        if rung and settings["retry"][rung - 1] is None:
            outcome.problems.append(f"frame {frame.index}: RETRY_TABLE[{rung - 1}] used before "
                                    f"it was written")
            return
        expected = base if rung == 0 else retry_offset(base, settings["retry"][rung - 1])
        hard = hard_read(frame, pending, rung, expected, outcome)
        if hard is None:
            return
        if base is None:
            base = hard.offset
        if hard.error or hard.length != frame.length:
            rung += 1
            continue

        verdict, _, weight = precheck(frame, hard.bits, settings["erased"], settings["skip"])
        weights[rung] = (weight, hard.offset)
        if verdict == "erased":
            outcome.status = ERASED
            return
        if verdict == "skip" and rung == 0 and not reread and read_again(pending, hard, retries,
                                                                          base, settings):
            # past the tier-2 wait limit the page is read again in a recovery slot
            reread = True
            continue
        if verdict == "bypass":
            outcome.bypassed += 1
            check = Check(frame, frame.codeword(hard.bits))
            yield check
            if checked(frame, check, hard, pending, outcome):
                return
            rung += 1
            continue

        if verdict == "skip":
            if settings["llr"] is None:
                outcome.problems.append(f"frame {frame.index}: LLR_TABLE used before it was "
                                        f"written")
                return
            decode = SoftDecode(frame, fold([hard], settings["llr"]), False, settings["t2"])
        else:
            decode = Decode(frame, frame.codeword(hard.bits), rung, settings["t1"])
        yield decode
        result = decode.result
        outcome.decoded += 1
        outcome.passes = result.passes if isinstance(decode, Decode) else result.iterations
        rung += 1
        if isinstance(decode, SoftDecode) and t2_failed(frame, False, hard.cycle, pending):
            outcome.passes = None
            continue
        if not result.converged:
            continue
        check = Check(frame, result.xhat)
        yield check
        if checked(frame, check, hard, pending, outcome):
            if outcome.status == OK:
                outcome.corrected = (result.corrected_0to1, result.corrected_1to0)
            return

    # soft rung at the hard rung of the lowest syndrome weight, the earliest on a tie
    rung = retries + 1
    outcome.rung = rung
    outcome.passes = 0
    offset = weights[min(weights, key=lambda r: (weights[r][0], r))][1] if weights else base
    for attempt in range(2):
        if not pending:
            outcome.problems.append(f"frame {frame.index}: no soft read for rung {rung}"
                                    + (" after an uncorrectable frame-buffer word" if attempt
                                       else ""))
            return
        request = pending.pop(0)
        planes = [plane.plane for plane in request]
        if planes != list(range(soft_count + 1)) or any(plane.soft != soft_count
                                                         for plane in request):
            outcome.problems.append(f"frame {frame.index}: rung {rung} read has planes {planes}, "
                                    f"expected soft count {soft_count}")
            return
        if request[0].offset != offset:
            outcome.problems.append(f"frame {frame.index}: soft read at offset "
                                    f"{request[0].offset}, expected {offset}")
            return
        if not any(plane.uncorrectable for plane in request):
            break
    else:
        outcome.status = ECC_ERROR
        return
    if any(plane.error or plane.length != frame.length for plane in request):
        # a failed soft read reaches no relaxed rung and writes no soft data
        outcome.status, outcome.rung = UNCORRECTABLE, rung + 1
        return
    if settings["llr"] is None:
        outcome.problems.append(f"frame {frame.index}: LLR_TABLE used before it was written")
        return

    # tier 2, then tier 2 relaxed on the same planes
    llrs = fold(request, settings["llr"])
    for relaxed in (False, True):
        outcome.rung = rung + relaxed
        decode = SoftDecode(frame, llrs, relaxed, settings["t2"])
        yield decode
        result = decode.result
        outcome.decoded += 1
        outcome.passes = result.iterations
        if t2_failed(frame, relaxed, request[0].cycle, pending):
            outcome.passes = None
            continue
        if not result.converged:
            continue
        check = Check(frame, result.xhat)
        yield check
        if checked(frame, check, request[0], pending, outcome):
            if outcome.status == OK:
                outcome.corrected = (result.corrected_0to1, result.corrected_1to0)
            return
    outcome.status = UNCORRECTABLE
    outcome.soft = soft_bytes(llrs)
    if frame.soft_refused:
        # a refused soft-data write ends the frame BUS_ERROR; the log does not say which frame of
        # a small-build sector it belonged to
        outcome.soft = None
        if frame.index == 0 and frame.z == 256:
            outcome.status = BUS_ERROR
        else:
            outcome.exact = False
            outcome.statuses = {UNCORRECTABLE, BUS_ERROR}
            outcome.rungs = {outcome.rung}


def t2_failed(frame, relaxed, start, pending):
    """Whether a tier-2 memory fault met this attempt with two flipped bits, which fails the
    attempt, so its passes are not known. A single flipped bit is corrected and changes nothing.

    The attempt holds the faults of its frame in its mode from its read until the next read."""
    until = pending[0][0].cycle if pending else None
    failed = False
    for fault in frame.t2_faults:
        if fault.attempt is None and fault.relaxed == relaxed and fault.cycle >= start and \
                (until is None or fault.cycle < until):
            fault.attempt = True
            failed |= len(fault.bits) == 2
    return failed


def read_again(pending, hard, retries, base, settings):
    """Whether the next request reads a skipped rung 0 again: a hard read at the same offset that
    the next rung would not make. A retry at the same offset is taken as rung 1."""
    if not pending or len(pending[0]) != 1 or pending[0][0].soft or \
            pending[0][0].offset != hard.offset:
        return False
    return retries == 0 or settings["retry"][0] is None or \
        retry_offset(base, settings["retry"][0]) != hard.offset


def retry_offset(base, retry):
    return max(-128, min(127, base + retry))


# jobs

def job_settings(job, registers):
    def value(addr):
        return registers.value(addr, job.cycle)

    retry = [value(REG_RETRY_TABLE + 4 * i) for i in range(16)]
    table = value(REG_LLR_TABLE + 4 * (8 * job.channel + job.die))
    t2_ctrl = value(REG_T2_CTRL)
    tracker = value(REG_TRACKER) >> 16 & 1
    offset = value(REG_RL_OFFSET + 4 * (8 * job.channel + job.die))
    return {
        "ladder": value(REG_LADDER),
        "erased": value(REG_ERASED_THRESHOLD) & 0xFFFF,
        "skip": value(REG_SKIP_THRESHOLD) & 0xFFFF,
        "retry": [None if r is None else signed8(r) for r in retry],
        "base": None if tracker else signed8(offset),
        "t1": (value(REG_T1_CTRL), value(REG_T1_ITER_CAP) & 0xFF, value(REG_T1_SEED)),
        "t2": (t2_ctrl & 0xFF, t2_ctrl >> 8 & 3, t2_ctrl >> 12 & 0xF),
        "llr": None if table is None else [signed4(table >> 4 * i) for i in range(8)],
    }


def requests_of(reads):
    """Groups a frame's planes into requests: a new request starts at every plane 0."""
    requests = []
    for read in reads:
        if read.plane == 0 or not requests:
            requests.append([])
        requests[-1].append(read)
    return requests


class Checker:
    def __init__(self, run, reads):
        self.run, self.reads = run, reads
        self.build = run["build"]
        self.z, self.frames = self.build["z"], self.build["frames"]
        self.failures = []
        self.counts = {}
        self.decoded = self.bypassed = self.inexact = 0
        self.faults = [0, 0]
        self.t2_faults = [0, 0]
        self.refused_elsewhere = 0

    def fail(self, job, message):
        self.failures.append(f"{job.describe()}: {message}" if job else message)

    @staticmethod
    def code_path(job):
        if job.codefile is None:
            return None
        for base in (pathlib.Path.cwd(), codec.CASES):
            if (base / job.codefile).is_file():
                return base / job.codefile
        raise LogError(f"code file {job.codefile} not found")

    def assign_reads(self):
        by_key = {}
        for job in self.run["order"]:
            if job.op == 2:
                by_key.setdefault(job.key, []).append(job)
        registers = self.run["registers"]
        for read in self.reads:
            owners = []
            for job in by_key.get(read.key, ()):
                last = job.end_cycle
                if job.cut_by_reset and last is None:
                    later = [r for r in registers.resets if r >= job.cycle]
                    last = min(later) if later else None
                if job.cycle <= read.cycle and (last is None or read.cycle <= last):
                    owners.append(job)
            if len(owners) > 1:
                self.fail(None, f"nand log line {read.line}: read of ch {read.channel} die "
                                f"{read.die} page {read.page:08x} matches {len(owners)} jobs")
            elif owners:
                owners[0].reads.append(read)
                read.job = owners[0]
            elif not self.late_read(by_key.get(read.key, ()), read):
                self.fail(None, f"nand log line {read.line}: read of ch {read.channel} die "
                                f"{read.die} page {read.page:08x} belongs to no read job")

    def assign_faults(self):
        """Ties each frame-buffer fault to the last hard plane of its page read before it."""
        planes = {}
        for read in self.reads:
            if read.plane == 0:
                planes.setdefault((read.channel, read.die, read.page), []).append(read)
        for fault in self.run["faults"]:
            where = f"job log line {fault.line}: frame-buffer fault"
            if not 1 <= len(fault.bits) <= 2 or not 0 <= fault.word < self.z // 64:
                self.fail(None, f"{where} of {len(fault.bits)} bits in word {fault.word}, "
                                f"outside the 1 or 2 bits of one of {self.z // 64} words")
                continue
            earlier = [read for read in planes.get(fault.key, ()) if read.cycle <= fault.cycle]
            if not earlier:
                self.fail(None, f"{where} on ch {fault.channel} die {fault.die} page "
                                f"{fault.page:08x}, which no hard read before it returned")
                continue
            read = max(earlier, key=lambda r: r.cycle)
            if read.job is None or read.job.tag != fault.tag or read.frame != fault.frame:
                owner = "no job" if read.job is None else f"tag {read.job.tag}"
                self.fail(None, f"{where} logged for tag {fault.tag} frame {fault.frame} hit the "
                                f"read of nand log line {read.line}, which is frame {read.frame} "
                                f"of {owner}")
                continue
            read.faults.append(fault)
            self.faults[len(fault.bits) - 1] += 1

    @staticmethod
    def late_read(jobs, read):
        """A plane of an aborted or timed-out job can still be sensed after its completion."""
        return any(job.completions and job.completions[0]["status"] in (ABORTED, TIMEOUT)
                   and read.cycle >= job.cycle for job in jobs)

    def interrupted(self, job, last):
        """Whether an abort, flush, channel reset or timeout can have ended the job."""
        registers = self.run["registers"]
        def written(addr):
            return registers.written(addr, job.cycle, last)

        aborted = any(value & 0xFFFF == job.tag for value in written(REG_ABORT_TAG))
        aborted |= any(value >> job.channel & 1 for value in written(REG_ABORT_CHAN))
        aborted |= any(value & 1 for value in written(REG_FLUSH))
        chan_reset = any(value >> job.channel & 1 for value in written(REG_CHAN_RESET))
        timeout = REG_TIMEOUT_GC if job.ring else REG_TIMEOUT_HOST
        ticks = registers.value(timeout, job.cycle) & 0xFFFF
        prescale = (registers.value(REG_TIMEOUT_PRESCALE, job.cycle) & 0xFFFF) + 1
        timed_out = ticks != 0 and last - job.cycle >= (ticks - 1) * prescale
        return aborted, chan_reset, timed_out

    def check(self):
        self.assign_reads()
        self.assign_faults()
        for error in self.run["bus_errors"]:
            job = self.run["jobs"].get(error["tag"])
            if job is None or job.op != 2:
                self.refused_elsewhere += 1
        for message in self.run["stray"]:
            self.fail(None, message)
        for fault in self.run["t2_faults"]:
            job = self.run["jobs"].get(fault.tag)
            if job is None or job.op != 2 or not 0 <= fault.frame < self.frames:
                self.fail(None, f"job log line {fault.line}: tier-2 fault on tag {fault.tag} "
                                f"frame {fault.frame}, which is no frame of a read job")
            else:
                self.t2_faults[len(fault.bits) - 1] += 1
        predictions = []
        for job in self.run["order"]:
            if len(job.completions) > 1:
                self.fail(job, f"completed {len(job.completions)} times")
            if not job.completions:
                if not job.cut_by_reset:
                    self.fail(job, "never completed")
                continue
            cpl = job.completions[0]
            if cpl["status"] >= len(STATUS_NAMES):
                self.fail(job, f"completion status {cpl['status']}")
                continue
            name = STATUS_NAMES[cpl["status"]]
            self.counts[name] = self.counts.get(name, 0) + 1
            if bool(cpl["flags"] & FLAG_GC) != bool(job.ring):
                self.fail(job, f"completion GC flag {cpl['flags'] >> 4 & 1} on ring {job.ring}")
            soft_refused = any(error["tag"] == job.tag and error["frame"] == -1
                               for error in self.run["bus_errors"])
            poison = cpl["status"] == UNCORRECTABLE or (cpl["status"] == BUS_ERROR and soft_refused)
            if bool(cpl["flags"] & FLAG_POISON) != poison:
                self.fail(job, f"poison flag {cpl['flags'] >> 1 & 1} with status "
                               f"{STATUS_NAMES[cpl['status']]}")
            if job.op == 2 and cpl["status"] == UNCORRECTABLE:
                self.check_soft(job)
            if job.op == 2:
                predictions.append(self.predict(job))

        # decode every waiting frame rung by rung
        waiting = [item for item in predictions if item is not None]
        active = []
        for job, frames in waiting:
            for frame in frames:
                active.append((frame, self.step(frame["ladder"], None)))
        while active:
            run_decodes([item for _, item in active if isinstance(item, Decode)])
            run_soft_decodes([item for _, item in active if isinstance(item, SoftDecode)])
            run_checks([item for _, item in active if isinstance(item, Check)])
            active = [(frame, self.step(frame["ladder"], item)) for frame, item in active
                      if item is not None]
        for job, frames in waiting:
            self.compare(job, [frame["outcome"] for frame in frames])
        return self.failures

    @staticmethod
    def step(generator, decode):
        try:
            return generator.send(None) if decode is None else generator.send(decode)
        except StopIteration:
            return None

    def predict(self, job):
        cpl = job.completions[0]
        status = cpl["status"]

        # refused descriptors
        path = self.code_path(job)
        state = self.code_state(job, path)
        bad_descriptor = (job.meta > 64 or job.meta % 8 or job.channel >= self.build["channels"]
                          or job.die > 7)
        if state != "disabled" and not bad_descriptor:
            frame_meta = job.meta // self.frames
            bad_descriptor = 8 * (codec.FRAME_DATA_BYTES[self.z] + frame_meta + 4) > \
                codes(path).kb * self.z
        if bad_descriptor:
            allowed = {BAD_DESCRIPTOR}
        else:
            allowed = {"enabled": set(), "disabled": {BAD_CODE}, "loading": {BAD_CODE, None}}[state]
        if allowed or status in (BAD_DESCRIPTOR, BAD_CODE):
            if status not in allowed and None not in allowed:
                names = sorted(STATUS_NAMES[s] for s in allowed) or ["a decode"]
                self.fail(job, f"completed {STATUS_NAMES[status]}, expected {' or '.join(names)}")
            if status in (BAD_DESCRIPTOR, BAD_CODE):
                if job.reads or job.writes:
                    self.fail(job, f"refused job made {len(job.reads)} reads and {job.writes} "
                                   f"writes")
                return None

        aborted, chan_reset, timed_out = self.interrupted(job, cpl["cycle"])
        if status == ABORTED or status == TIMEOUT:
            if status == ABORTED and not aborted:
                self.fail(job, "completed ABORTED without an abort")
            if status == TIMEOUT and not timed_out:
                self.fail(job, "completed TIMEOUT before its timeout")
            if job.got is not None and job.writes is None:
                self.fail(job, "no writes line")
            return None
        registers = self.run["registers"]
        changed = any(registers.written(addr, job.cycle + 1, cpl["cycle"]) for addr in DECODE_REGS)
        if chan_reset or changed:
            self.inexact += 1
            self.check_success_data(job, None)
            return None

        settings = job_settings(job, registers)
        errors = [dict(error) for error in self.run["bus_errors"] if error["tag"] == job.tag]
        for error in errors:
            if not -1 <= error["frame"] < self.frames:
                self.fail(job, f"job log line {error['line']}: write error on frame "
                               f"{error['frame']}")
            elif error["frame"] == -1 and status not in (UNCORRECTABLE, BUS_ERROR):
                self.fail(job, f"job log line {error['line']}: write to the soft buffer of a "
                               f"job that completed {STATUS_NAMES[status]}")
        frames = []
        for index in range(self.frames):
            frame = Frame(path, self.z, job.meta, job.die, job.page, index)
            frame.bus_errors = [error for error in errors if error["frame"] == index]
            frame.soft_refused = any(error["frame"] == -1 for error in errors)
            frame.t2_faults = [fault for fault in self.run["t2_faults"]
                               if fault.tag == job.tag and fault.frame == index]
            reads = [read for read in job.reads if read.frame == index]
            outcome = Outcome()
            frames.append({"frame": frame, "outcome": outcome,
                           "ladder": ladder(frame, requests_of(reads), settings, outcome)})
        return job, frames

    def code_state(self, job, path):
        """enabled, disabled, or loading when the job may have met the code's broadcast."""
        registers = self.run["registers"]
        since = registers.last_reset(job.cycle)
        writes = [(when, value) for when, value in
                  registers.writes.get(REG_CODE_CTRL + 0x20 * job.code_id, ())
                  if since <= when <= job.cycle]
        if path is None or not writes or not writes[-1][1] & 1:
            return "disabled"
        try:
            codes(path)
        except ValueError:
            return "disabled"

        # a broadcast sends up to 704 entries, one per cycle, before the code counts as enabled
        return "enabled" if job.cycle - writes[-1][0] > 2000 else "loading"

    def check_soft(self, job):
        """Soft data of an uncorrectable read: one 4-bit LLR per transmitted bit of every frame."""
        path = self.code_path(job)
        if path is None or job.soft is None:
            self.fail(job, "completed UNCORRECTABLE with no soft data logged")
            return
        length = sum(Frame(path, self.z, job.meta, job.die, job.page, index).length
                     for index in range(self.frames))
        if len(job.soft) != length // 2:
            self.fail(job, f"soft data of {len(job.soft)} bytes, expected {length // 2}")

    def check_soft_data(self, job, outcomes):
        """LLRs of each uncorrectable frame at its place in the soft buffer, frame 0 first. The
        frames of a sector have one length."""
        if job.soft is None:
            return
        for index, outcome in enumerate(outcomes):
            if outcome.soft is None:
                continue
            start = index * len(outcome.soft)
            seen = job.soft[start:start + len(outcome.soft)]
            if seen != outcome.soft:
                self.fail(job, f"soft data differs from the model's LLRs at byte "
                               f"{start + first_difference(seen, outcome.soft)}")

    def check_success_data(self, job, predicted):
        cpl = job.completions[0]
        if cpl["status"] != OK:
            return
        sector = 4096 + job.meta
        if job.got is None:
            self.fail(job, "completed OK with no got line")
            return
        if job.expect is not None and job.got != job.expect:
            self.fail(job, f"completed OK but memory differs from the programmed sector at byte "
                           f"{first_difference(job.got, job.expect)}")
        if predicted is not None and job.got != predicted:
            self.fail(job, f"memory differs from the model's data at byte "
                           f"{first_difference(job.got, predicted)}")
        if len(job.got) != sector:
            self.fail(job, f"got line of {len(job.got)} bytes, expected {sector}")

    def compare(self, job, outcomes):
        cpl = job.completions[0]
        for outcome in outcomes:
            for problem in outcome.problems:
                self.fail(job, problem)
            if outcome.problems:
                return
        self.decoded += sum(outcome.decoded for outcome in outcomes)
        self.bypassed += sum(outcome.bypassed for outcome in outcomes)

        # sector data in frame order
        data = meta = b""
        for outcome, frame in zip(outcomes, range(self.frames)):
            if outcome.data is not None:
                frame_data = outcome.data
                data += frame_data[:codec.FRAME_DATA_BYTES[self.z]]
                meta += frame_data[codec.FRAME_DATA_BYTES[self.z]:]
        predicted = data + meta if all(o.status == OK for o in outcomes) else None

        exact = all(outcome.exact for outcome in outcomes)
        if not exact:
            self.inexact += 1
            choices = [{o.status} if o.exact else o.statuses for o in outcomes]
            allowed = {max(pick, key=SEVERITY.get) for pick in itertools.product(*choices)}
            if cpl["status"] not in allowed:
                self.fail(job, f"completed {STATUS_NAMES[cpl['status']]}, expected one of "
                               f"{sorted(STATUS_NAMES[s] for s in allowed)}")
            lowest = max(o.rung if o.exact else min(o.rungs) for o in outcomes)
            highest = max(o.rung if o.exact else max(o.rungs) for o in outcomes)
            if not lowest <= cpl["rung"] <= highest:
                self.fail(job, f"rung {cpl['rung']}, expected {lowest} to {highest}")
            if any(o.miscorrection for o in outcomes) and not cpl["flags"] & FLAG_MISCORRECTION:
                self.fail(job, "miscorrection flag 0 after a converged decode failed its check")
            self.check_success_data(job, None)
            return

        status = max((o.status for o in outcomes), key=SEVERITY.get)
        c01 = sum(o.corrected[0] for o in outcomes if o.status == OK)
        c10 = sum(o.corrected[1] for o in outcomes if o.status == OK)
        expected = {"status": status, "rung": max(o.rung for o in outcomes),
                    "iter": None if any(o.passes is None for o in outcomes) else
                    max(o.passes for o in outcomes), "corrected": min(0xFFFF, c01 + c10),
                    "c01": c01, "c10": c10}
        differences = [f"{name} {cpl[name]}, expected {value}" for name, value in expected.items()
                       if cpl[name] != value and name != "status" and value is not None]
        if cpl["status"] != status:
            differences.insert(0, f"status {STATUS_NAMES[cpl['status']]}, expected "
                                  f"{STATUS_NAMES[status]}")
        miscorrection = any(o.miscorrection for o in outcomes)
        if bool(cpl["flags"] & FLAG_MISCORRECTION) != miscorrection:
            differences.append(f"miscorrection flag {int(not miscorrection)}, expected "
                               f"{int(miscorrection)}")
        if differences:
            self.fail(job, "; ".join(differences))
        self.check_soft_data(job, outcomes)
        if status == ERASED and all(o.status == ERASED for o in outcomes) and job.writes:
            self.fail(job, f"completed ERASED after {job.writes} data writes")
        if job.writes is None:
            self.fail(job, "no writes line")
        self.check_success_data(job, predicted)


def first_difference(a, b):
    for index, (x, y) in enumerate(zip(a, b)):
        if x != y:
            return index
    return min(len(a), len(b))


def sustained_rate(run):
    """User data (4,096 bytes a sector) of OK read completions per second at steady state.

    The first tenth of the OK completions is left out as the pipeline fills, and the window runs
    from the last of those to the last OK completion. The window must span two sensing times at
    least, so that every die is read again inside it and the rate is not that of one burst of
    reads issued together.
    """
    ends = sorted(job.completions[0]["cycle"] for job in run["order"]
                  if job.op == 2 and job.completions and job.completions[0]["status"] == OK)
    if len(ends) < 10:
        raise LogError(f"{len(ends)} OK read completions, too few for a rate")
    first = len(ends) // 10
    cycles = ends[-1] - ends[first]
    sectors = len(ends) - 1 - first
    if cycles < WINDOW_SENSES * SENSE_CYCLES:
        raise LogError(f"rate window of {cycles} cycles ({sectors} sectors), shorter than "
                       f"{WINDOW_SENSES} sensing times of {SENSE_CYCLES} cycles")
    return sectors, cycles, 4096 * sectors * CLOCK_MHZ / cycles / 1000


def rate_conditions(run):
    """Sensing time and raw bit error rate of the run, from the hard planes of its read jobs:
    the shortest time from a job's doorbell to its first plane, and the bit errors of every
    error-free hard plane of a job with a known sector against the model's encoding of it."""
    shortest = None
    errors = bits = 0
    encoded = {}
    for job in run["order"]:
        if job.op != 2 or not job.reads:
            continue
        wait = min(read.cycle for read in job.reads) - job.cycle
        shortest = wait if shortest is None else min(shortest, wait)
        if job.expect is None or job.codefile is None:
            continue
        path = Checker.code_path(job)
        z, frames = run["build"]["z"], run["build"]["frames"]
        for read in job.reads:
            frame = Frame(path, z, job.meta, job.die, job.page, read.frame)
            if read.plane or read.error or read.length != frame.length:
                continue
            key = (job.tag, read.frame)
            if key not in encoded:
                data_meta = codec.sector_frames(job.expect[:4096], job.expect[4096:], z)
                encoded[key], _ = codec.encode_frame(frame.code, z, job.die, frame.page,
                                                     data_meta[read.frame][1])
            errors += int(np.count_nonzero(read.bits != encoded[key]))
            bits += read.length
    return shortest, errors, bits


def rate_failures(rate, raw_ber, shortest):
    """What keeps a measured rate from meeting the requirement, or from being taken under its
    conditions."""
    failures = []
    if rate < RATE_TARGET:
        failures.append(f"rate {rate:.2f} GB/s, below the target of {RATE_TARGET:.1f} GB/s")
    if raw_ber < RAW_BER_FLOOR:
        failures.append(f"raw bit error rate {raw_ber:.2e}, below {RAW_BER_FLOOR:.1e}, so the rate "
                        f"is not taken at a raw bit error rate of 1e-3")
    if shortest < SENSE_CYCLES:
        failures.append(f"a plane returned {shortest} cycles after its job's doorbell, sooner "
                        f"than the sensing time of {SENSE_CYCLES} cycles")
    return failures


def check_run(nand_path, job_path, rate=False):
    reads = parse_nand(nand_path)
    if not reads:
        raise LogError("NAND log holds no plane")
    run = parse_job_log(job_path)
    read_jobs = [job for job in run["order"] if job.op == 2]
    if not read_jobs:
        raise LogError("job log has no read job")
    checker = Checker(run, reads)
    failures = checker.check()
    summary = ", ".join(f"{name} {count}" for name, count in sorted(checker.counts.items()))
    lines = [f"jobs: {len(run['order'])} ({len(read_jobs)} reads); completions: {summary}; "
             f"reads logged {len(reads)}; frames decoded {checker.decoded}, bypassed "
             f"{checker.bypassed}; jobs checked without a bit-exact prediction {checker.inexact}"]
    if run["faults"] or run["bus_errors"]:
        lines.append(f"frame-buffer faults: {checker.faults[0]} single-bit, {checker.faults[1]} "
                     f"double-bit; refused writes: {len(run['bus_errors'])}, "
                     f"{checker.refused_elsewhere} of them outside every read job's buffers")
    if run["t2_faults"]:
        lines.append(f"tier-2 memory faults: {checker.t2_faults[0]} single-bit, "
                     f"{checker.t2_faults[1]} double-bit")
    if rate:
        sectors, cycles, rate = sustained_rate(run)
        shortest, errors, bits = rate_conditions(run)
        if not bits:
            raise LogError("no hard plane of a job with a known sector, so no raw bit error rate")
        lines.append(f"rate: {rate:.2f} GB/s of corrected user data ({sectors} sectors in "
                     f"{cycles} cycles at {CLOCK_MHZ:.0f} MHz), target {RATE_TARGET:.1f} GB/s; "
                     f"raw bit error rate {errors / bits:.2e} over {bits} bits; first plane of a "
                     f"job {shortest} cycles after its doorbell at the soonest")
        failures += rate_failures(rate, errors / bits, shortest)
        missing = [job for job in read_jobs if not job.completions
                   or job.completions[0]["status"] != OK]
        if missing:
            failures.append(f"{len(missing)} read jobs did not end OK, so their sectors are "
                            f"missing from the rate (first {missing[0].describe()})")
    return failures, lines, len(read_jobs)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--nand")
    parser.add_argument("--read")
    parser.add_argument("--rate", action="store_true",
                        help="print the sustained rate of OK read completions")
    args = parser.parse_args()
    if not args.nand or not args.read:
        parser.error("--nand and --read are required")
    try:
        failures, lines, count = check_run(args.nand, args.read, args.rate)
    except (LogError, OSError, ValueError) as error:
        print(f"FAIL: read_model: {error}")
        sys.exit(1)
    for line in lines:
        print(line)
    for failure in failures:
        print("mismatch:", failure)
    if failures:
        print(f"FAIL: read_model: {len(failures)} differences over {count} read jobs")
        sys.exit(1)
    print(f"PASS: read_model ({count} read jobs)")


if __name__ == "__main__":
    main()
