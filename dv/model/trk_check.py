#!/usr/bin/env python3
"""Checks every read-level offset that the RTL tracker applied in the top-level tracker run
against the tracker model, replayed over the logged reads and completions.

python3 dv/model/trk_check.py --pages P --nand N --job J --trk T

Reads of one die run one job at a time, so the die's offset at each rung-0 request follows from
the events of the jobs before it. A small-build sector has two frames whose decode and success
events may fall in either order, so every order that the interface allows is tried and the set
of tracker states is narrowed by the offset that the next job was seen to read at. A retry
offset is checked through the rung-0 read after it, so a run in which no adoption came before a
later read fails.
"""
import argparse
import copy
import itertools
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import codec  # noqa: E402
import read_model  # noqa: E402
import rl_tracker  # noqa: E402
import tlc_channel  # noqa: E402
import trk_pages  # noqa: E402

ST_OK = 0


class CheckError(Exception):
    pass


def parse_pages(path):
    """Transmitted bits of every programmed frame, by (channel, die, frame page)."""
    frames = {}
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 10 or words[0] != "page":
            raise CheckError(f"pages line {number}: cannot parse")
        channel, die, frame, count = int(words[2]), int(words[3]), int(words[7]), int(words[8])
        page = int(words[5], 16) | frame << 31
        frames[(channel, die, page)] = read_model.hex_bits(words[9], count)
    return frames


def parse_trk(path):
    rows = {}
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        words = line.split()
        if len(words) < 17 or words[0] != "trk" or words[15] != "best":
            raise CheckError(f"tracker log line {number}: cannot parse")
        fields = dict(zip(words[1:15:2], (int(w) for w in words[2:15:2])))
        fields["best"] = [int(w) for w in words[16:]]
        rows[fields["tag"]] = fields
    return rows


def raw_errors(read_bits, written):
    zero_to_one = int(np.count_nonzero((read_bits == 0) & (written == 1)))
    one_to_zero = int(np.count_nonzero((read_bits == 1) & (written == 0)))
    return zero_to_one, one_to_zero


REG_TRACKER_STEP = (0x220, 0x224, 0x228)


def register_at(registers, addr, cycle, reset):
    """Last write of a register at or before cycle since the last reset, else its reset value."""
    since = registers.last_reset(cycle)
    value = reset
    for when, written in registers.writes.get(addr, ()):
        if since <= when <= cycle:
            value = written
    return value


def config_at(registers, cycle):
    word = register_at(registers, read_model.REG_TRACKER, cycle, rl_tracker.TRACKER_RESET)
    steps = [register_at(registers, addr, cycle, reset)
             for addr, reset in zip(REG_TRACKER_STEP, rl_tracker.STEP_RESET)]
    return rl_tracker.Config(word, steps)


def retries_at(registers, cycle):
    return registers.value(read_model.REG_LADDER, cycle) & 0xF


def job_events(job, reads, frames, retries):
    """Per frame, its tracker events in order: a read event for every hard read, and a success
    event when the frame succeeded on a hard rung (rung 0 or a retry), which is then its last
    read. A success on the soft or relaxed rung reaches the tracker with no effect."""
    status = job.completions[0]["status"]
    per_frame = {}
    for read in reads:
        per_frame.setdefault(read.frame, []).append(read)
    lists = []
    for frame, frame_reads in sorted(per_frame.items()):
        events = []
        hard = [r for r in frame_reads if r.soft == 0 and r.plane == 0]
        planes0 = [r for r in frame_reads if r.plane == 0]
        for read in hard:
            events.append(("read", dict(channel=read.channel, die=read.die,
                                        page_type=(read.page >> 26) & 3, offset=read.offset,
                                        ones=int(np.count_nonzero(read.bits)), bits=read.length,
                                        erased=0, failed=read.error, _line=read.line)))
        if status == ST_OK and planes0 and planes0[-1].soft == 0:
            last = planes0[-1]
            written = frames.get((last.channel, last.die, last.page))
            if written is None or len(written) != last.length:
                raise CheckError(f"tag {job.tag}: frame {frame} has no programmed bits")
            c0to1, c1to0 = raw_errors(last.bits, written)
            rung = len(hard) - 1
            if rung > retries:
                raise CheckError(f"tag {job.tag}: frame {frame} made {len(hard)} hard reads with "
                                 f"R = {retries}")
            events.append(("success", dict(channel=last.channel, die=last.die,
                                           page_type=(last.page >> 26) & 3, offset=last.offset,
                                           c0to1=c0to1, c1to0=c1to0, retry=int(rung > 0),
                                           _line=max(r.line for r in frame_reads))))
        lists.append(events)
    return lists


def orders(lists):
    """Every order of the frames' events: reads in the order the channel returned them, and each
    success after the last read of its own frame."""
    if len(lists) == 1:
        yield lists[0]
        return
    base = sorted((e for events in lists for e in events if e[0] == "read"),
                  key=lambda e: e[1]["_line"])
    successes = [e for events in lists for e in events if e[0] == "success"]
    earliest = [sum(1 for r in base if r[1]["_line"] < s[1]["_line"]) for s in successes]
    for ranked in itertools.permutations(range(len(successes))):
        ranges = [range(earliest[i], len(base) + 1) for i in ranked]
        for positions in itertools.product(*ranges):
            if any(a > b for a, b in zip(positions, positions[1:])):
                continue
            sequence = list(base)
            for shift, (i, position) in enumerate(zip(ranked, positions)):
                sequence.insert(position + shift, successes[i])
            yield sequence


def state_key(tracker):
    """The tracker's state without its event tallies."""
    return repr((tracker.offset, tracker.disparity, tracker.epoch, tracker.enabled))


def replay(channel, die, items, frames, registers, channels):
    """items: ("write", cycle, value) or ("job", job, reads, tracker-log row), in time order.
    Returns the number of rung-0 offsets checked, the retry offsets adopted before a checked
    rung-0 read, and the mismatches."""
    states = [rl_tracker.Tracker(channels)]
    checked = 0
    adopted = 0
    mismatches = []
    for item in items:
        if item[0] == "write":
            _, cycle, value = item
            cfg = config_at(registers, cycle)
            for tracker in states:
                tracker.step(cfg, write=(channel, die, read_model.signed8(value)))
            continue
        _, job, reads, row = item
        cfg = config_at(registers, job.cycle)
        hard = [r for r in reads if r.soft == 0 and r.plane == 0]
        if not hard:
            raise CheckError(f"tag {job.tag}: no hard read logged")
        base = hard[0].offset
        if row["base"] != base:
            raise CheckError(f"tag {job.tag}: the bench saw base {row['base']}, the NAND log "
                             f"{base}")
        predicted = sorted({t.offset[channel][die] for t in states})
        kept = [t for t in states if t.offset[channel][die] == base]
        checked += 1
        if not kept:
            mismatches.append(f"ch {channel} die {die} tag {job.tag}: rung 0 read at offset "
                              f"{base}, the model predicts {predicted}")
            kept = [copy.deepcopy(states[0])]
            kept[0].offset[channel][die] = base
        adopted = min(t.adopted for t in kept)

        lists = job_events(job, reads, frames, retries_at(registers, job.cycle))
        successes = [e for events in lists for kind, e in events if kind == "success"]
        completion = job.completions[0]
        if len(lists) == 1 and successes and (successes[0]["c0to1"], successes[0]["c1to0"]) != (
                completion["c01"], completion["c10"]):
            mismatches.append(f"ch {channel} die {die} tag {job.tag}: completion corrected "
                              f"{completion['c01']} and {completion['c10']}, the read it succeeded "
                              f"on has {successes[0]['c0to1']} and {successes[0]['c1to0']} raw "
                              f"errors")
        following = {}
        for tracker in kept:
            epoch = tracker.epoch[channel][die]
            for sequence in orders(lists):
                candidate = copy.deepcopy(tracker)
                for kind, event in sequence:
                    clean = {k: v for k, v in event.items() if not k.startswith("_")}
                    if kind == "read":
                        candidate.step(cfg, read=clean)
                    else:
                        candidate.step(cfg, success=dict(clean, epoch=epoch))
                following.setdefault(state_key(candidate), candidate)
        states = list(following.values())
    return checked, adopted, mismatches


def check(pages_path, nand_path, job_path, trk_path):
    frames = parse_pages(pages_path)
    reads = read_model.parse_nand(nand_path)
    run = read_model.parse_job_log(job_path)
    rows = parse_trk(trk_path)
    if not reads or not rows:
        raise CheckError("empty NAND or tracker log")
    channels = run["build"]["channels"]
    registers = run["registers"]
    jobs = [job for job in run["order"] if job.op == 2 and job.tag in rows]
    if len(jobs) != len(rows):
        raise CheckError(f"{len(rows)} tracker rows, {len(jobs)} of their read jobs logged")
    for job in jobs:
        if len(job.completions) != 1:
            raise CheckError(f"tag {job.tag}: {len(job.completions)} completions")

    # reads of a die between a job's doorbell and its completion are that job's
    by_die = {}
    for read in reads:
        by_die.setdefault((read.channel, read.die), []).append(read)
    items = {}
    for job in jobs:
        key = (job.channel, job.die)
        start, end = job.cycle, job.completions[0]["cycle"]
        own = [r for r in by_die.get(key, []) if start <= r.cycle <= end
               and r.page & 0x7FFFFFFF == job.page & 0x7FFFFFFF]
        items.setdefault(key, []).append((start, "job", job, own, rows[job.tag]))
    for addr, writes in registers.writes.items():
        if read_model.REG_RL_OFFSET <= addr < read_model.REG_RL_OFFSET + 4 * 8 * channels:
            index = (addr - read_model.REG_RL_OFFSET) // 4
            key = (index // 8, index % 8)
            for cycle, value in writes:
                items.setdefault(key, []).append((cycle, "write", cycle, value))

    checked = 0
    adopted = 0
    mismatches = []
    for (channel, die), entries in sorted(items.items()):
        entries.sort(key=lambda entry: entry[0])
        die_checked, die_adopted, die_mismatches = replay(
            channel, die, [entry[1:] for entry in entries], frames, registers, channels)
        checked += die_checked
        adopted += die_adopted
        mismatches += die_mismatches
    return checked, adopted, mismatches, len(items)


def self_test(folder):
    """A small run written as the bench writes it, with offsets that follow the model, must pass,
    and the same run with one rung-0 offset moved must fail."""
    code = codec.Code(codec.CASES / "code_mb9.txt")
    z, channel, die, reads_count = 128, 0, 3, 24
    cfg_word = rl_tracker.TRACKER_RESET | rl_tracker.TRACKER_ENABLE
    cfg = rl_tracker.Config(cfg_word)
    die_model = tlc_channel.TlcDie(channel=channel, base_seed=5)
    die_model.retention[die] = 240.0
    rng = np.random.default_rng(3)
    tracker = rl_tracker.Tracker(1)
    pages, nand, job_log, trk = [], [], [], []
    job_log.append("seed 1")
    job_log.append("build z 128 channels 2 frames 2 t1 1")
    job_log.append(f"reg 10 021c {cfg_word:08x}")
    cycle, line = 100, 0
    for index in range(reads_count):
        page_type = int(rng.integers(0, 3))
        tag = index + 1
        sector = trk_pages.frames(code, z, 0, channel, die, index, page_type)
        page = sector[0][1]
        job_log.append(f"job tag {tag} op 2 ring 0 code 0 ch {channel} die {die} page {page:08x} "
                       f"meta 0 cycle {cycle} z 128")
        offset = tracker.offset[0][die]
        trk.append(f"trk tag {tag} group 0 ch {channel} die {die} index {index} type {page_type} "
                   f"base {offset} best 0")
        events = []
        for frame, _, data_seed, transmitted in sector:
            pages.append(f"page 0 {channel} {die} {index} {page:08x} {data_seed} {frame} "
                         f"{len(transmitted)} {trk_pages.hex_of(transmitted)}")
            bits = np.zeros((3, len(transmitted)), np.int64)
            bits[:] = rng.integers(0, 2, bits.shape)
            bits[page_type] = transmitted
            value = bits[0] | bits[1] << 1 | bits[2] << 2
            states = np.argsort(np.asarray(tlc_channel.GRAY))[value]
            vth = die_model.voltages(die, page | frame << 31, states)
            seen = die_model.sense(vth, page_type, offset)
            cycle += 50
            nand.append(f"read {channel} {line} {die} {page | frame << 31:08x} {offset} 0 "
                        f"{len(seen)} {trk_pages.hex_of(seen)} 0 0 {cycle}")
            line += 1
            c0to1, c1to0 = raw_errors(seen, transmitted)
            common = dict(channel=0, die=die, page_type=page_type, offset=offset)
            events.append((dict(common, ones=int(seen.sum()), bits=len(seen), erased=0, failed=0),
                           dict(common, c0to1=c0to1, c1to0=c1to0, retry=0,
                                epoch=tracker.epoch[0][die])))
        for read, _ in events:
            tracker.step(cfg, read=read)
        for _, success in events:
            tracker.step(cfg, success=success)
        cycle += 200
        job_log.append(f"cpl tag {tag} status 0 flags 00 rung 0 iter 1 corrected 0 c01 0 c10 0 "
                       f"cycle {cycle}")
        cycle += 50
    folder = pathlib.Path(folder)
    paths = {name: folder / f"self.{name}" for name in ("pages", "nand", "job", "trk")}
    for name, lines in (("pages", pages), ("nand", nand), ("job", job_log), ("trk", trk)):
        paths[name].write_text("\n".join(lines) + "\n")
    checked, _, mismatches, _ = check(*(str(paths[n]) for n in ("pages", "nand", "job", "trk")))
    moved = sorted({int(t.split()[14]) for t in trk})
    errors = []
    if mismatches or checked != reads_count:
        errors.append(f"a run that follows the model: {mismatches[:2]}, {checked} checked")
    if len(moved) < 2:
        errors.append(f"the model never moved the offset in the self-test run ({moved})")
    victim = reads_count - 1
    words = nand[2 * victim].split()
    words[5] = str(int(words[5]) + 3)
    nand[2 * victim] = " ".join(words)
    trk_words = trk[victim].split()
    trk_words[14] = words[5]
    trk[victim] = " ".join(trk_words)
    paths["nand"].write_text("\n".join(nand) + "\n")
    paths["trk"].write_text("\n".join(trk) + "\n")
    checked, _, mismatches, _ = check(*(str(paths[n]) for n in ("pages", "nand", "job", "trk")))
    if len(mismatches) != 1:
        errors.append(f"a moved rung-0 offset gave {len(mismatches)} mismatches")
    for error in errors:
        print("error:", error)
    print(f"FAIL: trk-check self-test: {len(errors)} errors" if errors else
          f"PASS: trk-check self-test (offsets {moved})")
    return not errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--self-test", metavar="FOLDER")
    parser.add_argument("--pages")
    parser.add_argument("--nand")
    parser.add_argument("--job")
    parser.add_argument("--trk")
    args = parser.parse_args()
    if args.self_test:
        return 0 if self_test(args.self_test) else 1
    if not all((args.pages, args.nand, args.job, args.trk)):
        parser.error("--pages, --nand, --job and --trk are required")
    try:
        checked, adopted, mismatches, dies = check(args.pages, args.nand, args.job, args.trk)
    except (CheckError, read_model.LogError, OSError) as error:
        print(f"FAIL: trk-check: {error}")
        return 1
    for message in mismatches[:20]:
        print("error:", message)
    if mismatches or checked == 0:
        print(f"FAIL: trk-check: {len(mismatches)} of {checked} rung-0 offsets differ from the "
              f"tracker model over {dies} dies")
        return 1
    # a run in which no adopted offset reached a later rung-0 read has not checked adoption
    if adopted == 0:
        print(f"FAIL: trk-check: {checked} rung-0 offsets as the model predicts, but no retry "
              f"offset was adopted before a later read")
        return 1
    print(f"PASS: trk-check: {checked} rung-0 offsets of {dies} dies as the tracker model predicts, "
          f"with {adopted} adopted retry offsets before a later read")
    return 0


if __name__ == "__main__":
    sys.exit(main())
