#!/usr/bin/env python3
"""Check the codewords of a testbench encoder log against codec.py and, with galois, against H.

Usage: python3 dv/model/check_encoded.py <encoder log>
"""
import pathlib
import sys

import galois
import numpy as np

import codec

GF2 = galois.GF(2)


class LogError(Exception):
    pass


def parse_log(path):
    codefiles, jobs = {}, []
    lines = iter(enumerate(pathlib.Path(path).read_text().splitlines(), 1))

    def fields(expected):
        number, line = next(lines, (None, None))
        words = (line or "").split()
        if line is None or not words or words[0] != expected:
            raise LogError(f"line {number}: expected '{expected}', got {line!r}")
        return number, words

    for number, line in lines:
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        try:
            if words[0] == "codefile" and len(words) == 3:
                codefiles[words[1]] = words[2]
            elif words[0] == "job" and words[2::2] == ["code", "die", "page", "meta", "z"]:
                job = dict(line=number, tag=words[1], code=words[3], die=int(words[5]),
                           page=int(words[7], 16), meta=int(words[9]), z=int(words[11]))
                _, payload = fields("payload")
                job["payload"] = bytes.fromhex(payload[1]) if len(payload) == 2 else None
                _, count = fields("beats")
                job["beats"] = []
                for _ in range(int(count[1])):
                    number, line = next(lines, (None, ""))
                    data, keep = line.split()
                    if len(data) != 16 or len(keep) != 2:
                        raise ValueError(line)
                    job["beats"].append((int(data, 16), int(keep, 16)))
                fields("end")
                if job["payload"] is None:
                    raise ValueError("payload")
                jobs.append(job)
            else:
                raise ValueError(line)
        except (ValueError, IndexError) as error:
            raise LogError(f"line {number}: cannot parse ({error})") from None
    return codefiles, jobs


def read_code(path):
    """Base matrix as (mb, nb, entries), parsed here so the H below does not depend on codec.py."""
    numbers = [list(map(int, line.split())) for line in pathlib.Path(path).read_text().splitlines()
               if line.strip() and not line.startswith("#")]
    mb, nb, count = numbers[0]
    if len(numbers) != count + 1:
        raise LogError(f"{path}: {len(numbers) - 1} entries, header says {count}")
    return mb, nb, numbers[1:]


def block_rows(code, z, payload_bits):
    """H over GF(2) one block row at a time, each as (matrix, transmitted index per column).

    Only the block columns that a row touches are kept, and a shortened bit has index -1, so that
    memory stays at one Z x (row weight * Z) matrix whatever the code and the number of jobs.
    """
    mb, nb, entries = code
    kb = nb - mb
    position = np.full(nb * z, -1)
    position[np.r_[0:payload_bits, kb * z:nb * z]] = np.arange(payload_bits + mb * z)
    lanes = np.arange(z)
    for block_row in range(mb):
        row_entries = [(col, shift) for row, col, shift in entries if row == block_row]
        h = np.zeros((z, len(row_entries) * z), np.uint8)
        index = np.empty(len(row_entries) * z, np.int64)
        for k, (col, shift) in enumerate(row_entries):
            h[lanes, k * z + (lanes + shift) % z] = 1
            index[k * z:(k + 1) * z] = position[col * z + lanes]
        yield GF2(h), index


def unsatisfied_checks(code, z, payload_bits, words, batch=64):
    """Unsatisfied checks of H.c for every transmitted word (a row of words), with the shortened
    bits taken as zero. Words go through galois a batch at a time to bound its float copies."""
    counts = np.zeros(len(words), np.int64)
    for h, index in block_rows(code, z, payload_bits):
        for first in range(0, len(words), batch):
            chunk = words[first:first + batch]
            padded = np.hstack([chunk, np.zeros((len(chunk), 1), np.uint8)])
            product = h @ GF2(np.ascontiguousarray(padded[:, index].T))
            counts[first:first + batch] += np.count_nonzero(product.view(np.ndarray), axis=0)
    return counts


def find_code(name, log_path):
    for base in (pathlib.Path.cwd(), pathlib.Path(log_path).parent, codec.CASES):
        if (base / name).is_file():
            return base / name
    raise LogError(f"code file {name} not found")


def check(log_path):
    codefiles, jobs = parse_log(log_path)
    if not jobs:
        raise LogError("no jobs in the log")
    models, batches, failures = {}, {}, []
    frames = {}
    for job in jobs:
        where = f"job {job['tag']} (line {job['line']})"
        z, meta = job["z"], job["meta"]
        if job["code"] not in codefiles:
            raise LogError(f"{where}: no codefile line for code {job['code']}")
        if z not in codec.FRAME_DATA_BYTES or meta % 8 or not 0 <= meta <= 64:
            raise LogError(f"{where}: z {z} or meta {meta} out of range")
        frame_meta = meta * z // 256
        if len(job["payload"]) != codec.FRAME_DATA_BYTES[z] + frame_meta:
            failures.append(f"{where}: payload of {len(job['payload'])} bytes, expected "
                            f"{codec.FRAME_DATA_BYTES[z] + frame_meta}")
            continue
        # a sector leaves as its frames in order, frame 0 first (one frame in the large build);
        # a block reset can cut a sector short, so a tag may stop after its first frames. The
        # unit bench tags each frame <job>.<frame>.
        sector, _, suffix = job["tag"].partition(".")
        seen = frames.setdefault(sector, [])
        seen.append(job["page"] >> 31)
        if seen != list(range(len(seen))) or len(seen) > 4096 // codec.FRAME_DATA_BYTES[z] \
                or suffix not in ("", str(seen[-1])):
            failures.append(f"{where}: frame {seen[-1]} after frames {seen[:-1]} of its sector")
            continue

        path = find_code(codefiles[job["code"]], log_path)
        if path not in models:
            models[path] = (codec.Code(path), read_code(path))
        model, code = models[path]

        # bit-exact comparison with the model
        transmitted, _ = codec.encode_frame(model, z, job["die"], job["page"], job["payload"])
        expected = codec.beats(transmitted)
        if len(job["beats"]) != len(expected):
            failures.append(f"{where}: {len(job['beats'])} beats, expected {len(expected)}")
            continue
        for index, ((data, keep), (want, want_keep)) in enumerate(zip(job["beats"], expected)):
            mask = int.from_bytes(bytes(0xFF if keep >> b & 1 else 0 for b in range(8)), "little")
            if keep != want_keep or data & mask != want:
                failures.append(f"{where}: beat {index} is {data:016x} keep {keep:02x}, "
                                f"expected {want:016x} keep {want_keep:02x}")
                break

        # independent parity check of the logged codeword, batched per code and length
        payload_bits = 8 * (len(job["payload"]) + 4)
        words = np.array([data for data, _ in job["beats"]], "<u8")
        bits = np.unpackbits(words.view(np.uint8), bitorder="little")
        batches.setdefault((path, z, payload_bits), []).append(
            (where, bits[:payload_bits + code[0] * z]))

    for (path, z, payload_bits), batch in batches.items():
        words = np.stack([bits for _, bits in batch])
        counts = unsatisfied_checks(models[path][1], z, payload_bits, words)
        failures += [f"{where}: logged codeword fails H*c = 0"
                     for (where, _), count in zip(batch, counts) if count]
    return len(jobs), failures


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    try:
        count, failures = check(sys.argv[1])
    except (LogError, OSError, ValueError) as error:
        print(f"FAIL: check_encoded: {error}")
        sys.exit(1)
    for failure in failures:
        print("mismatch:", failure)
    if failures:
        wrong = len({failure.split(":")[0] for failure in failures})
        print(f"FAIL: check_encoded: {wrong} of {count} codewords wrong")
        sys.exit(1)
    print(f"PASS: check_encoded ({count} codewords)")


if __name__ == "__main__":
    main()
