#!/usr/bin/env python3
"""Reference model of the codec chapter: CRC-32C, scrambler, code files, encoder and syndrome.

python3 dv/model/codec.py runs the self-test.
"""
import pathlib
import sys

import numpy as np

FRAME_DATA_BYTES = {256: 4096, 128: 2048}
SCRAMBLER_TAPS = 0x80200003
SEED_MULTIPLIER = 0x9E3779B9
CRC_POLY_REFLECTED = 0x82F63B78
CASES = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"


def _crc_table():
    table = []
    for byte in range(256):
        crc = byte
        for _ in range(8):
            crc = (crc >> 1) ^ (CRC_POLY_REFLECTED if crc & 1 else 0)
        table.append(crc)
    return table


CRC_TABLE = _crc_table()


def crc32c(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc = (crc >> 8) ^ CRC_TABLE[(crc ^ byte) & 0xFF]
    return crc ^ 0xFFFFFFFF


def scrambler_seed(die, page):
    seed = (page ^ (die * SEED_MULTIPLIER)) & 0xFFFFFFFF
    return seed or 1


def scrambler(seed, length):
    out = np.empty(length, np.uint8)
    state = seed
    for n in range(length):
        out[n] = state >> 31
        feedback = bin(state & SCRAMBLER_TAPS).count("1") & 1
        state = ((state << 1) & 0xFFFFFFFF) | feedback
    return out


def to_bits(data):
    return np.unpackbits(np.frombuffer(bytes(data), np.uint8), bitorder="little")


def frame_payload(data_meta):
    """Data and metadata bytes of one frame, followed by their CRC-32C."""
    return bytes(data_meta) + crc32c(data_meta).to_bytes(4, "little")


def sector_frames(data, meta, z):
    """Split a sector into (frame index, data and metadata bytes) as the build does."""
    frames = len(data) // FRAME_DATA_BYTES[z]
    size, meta_size = FRAME_DATA_BYTES[z], len(meta) // frames
    return [(f, bytes(data[f * size:(f + 1) * size]) + bytes(meta[f * meta_size:(f + 1) * meta_size]))
            for f in range(frames)]


class Code:
    def __init__(self, path):
        lines = [line.split() for line in pathlib.Path(path).read_text().splitlines()
                 if line.strip() and not line.startswith("#")]
        self.mb, self.nb, count = map(int, lines[0])
        self.kb = self.nb - self.mb
        entries = np.array([[int(x) for x in line] for line in lines[1:]], np.int64)
        if entries.shape != (count, 3):
            raise ValueError(f"{path}: expected {count} entries")
        self.rows, self.cols, self.shifts = entries.T
        self.check()

    def column(self, col):
        pick = self.cols == col
        return self.rows[pick].tolist(), self.shifts[pick].tolist()

    def check(self):
        mb, nb, kb = self.mb, self.nb, self.kb
        if not (8 <= mb <= 16 and nb <= 160 and kb >= 1 and len(self.rows) <= 704):
            raise ValueError("code outside the limits")
        order = self.cols * 16 + self.rows
        if np.any(np.diff(order) <= 0) or self.rows.max() >= mb or self.cols.max() >= nb:
            raise ValueError("entries out of order or out of range")
        if np.any(self.shifts < 0) or np.any(self.shifts > 255):
            raise ValueError("shift out of range")
        weights = np.bincount(self.cols, minlength=nb)
        if weights[:kb].min() < 3 or weights[:kb].max() > 5:
            raise ValueError("information column weight outside 3 to 5")
        rows, shifts = self.column(kb)
        if len(rows) != 3 or rows[0] != 0 or rows[2] != mb - 1 or shifts != [shifts[0], 0, shifts[0]]:
            raise ValueError("first parity column is not rows 0, r_mid, mb-1 with shifts a, 0, a")
        self.r_mid, self.a = rows[1], shifts[0]
        for t in range(1, mb):
            if self.column(kb + t) != ([t - 1, t], [0, 0]):
                raise ValueError(f"parity column {kb + t} is not a staircase identity pair")

    def edges(self, z):
        """H as (check, variable) index pairs."""
        lanes = np.arange(z)
        checks = (self.rows[:, None] * z + lanes).ravel()
        variables = (self.cols[:, None] * z + (lanes + self.shifts[:, None]) % z).ravel()
        return checks, variables

    def syndrome(self, z, codeword):
        checks, variables = self.edges(z)
        ones = np.zeros(self.mb * z, np.int64)
        np.add.at(ones, checks, codeword[variables])
        return (ones & 1).astype(np.uint8)

    def encode(self, z, payload):
        """Codeword of nb*z bits for scrambled payload bits (shortened bits zero)."""
        if len(payload) > self.kb * z:
            raise ValueError("payload does not fit the code")
        info = np.zeros(self.kb * z, np.uint8)
        info[:len(payload)] = payload
        info = info.reshape(self.kb, z)
        lam = np.zeros((self.mb, z), np.uint8)
        for row, col, shift in zip(self.rows, self.cols, self.shifts):
            if col < self.kb:
                lam[row] ^= np.roll(info[col], -(shift % z))
        parity = np.zeros((self.mb, z), np.uint8)
        parity[0] = np.bitwise_xor.reduce(lam, axis=0)
        parity[1] = lam[0] ^ np.roll(parity[0], -(self.a % z))
        for t in range(1, self.mb - 1):
            parity[t + 1] = parity[t] ^ lam[t] ^ (parity[0] if t == self.r_mid else 0)
        return np.concatenate([info.ravel(), parity.ravel()])


def encode_frame(code, z, die, page, data_meta):
    """Returns the transmitted bits and the full codeword of one frame."""
    payload = to_bits(frame_payload(data_meta))
    payload ^= scrambler(scrambler_seed(die, page), len(payload))
    codeword = code.encode(z, payload)
    transmitted = np.concatenate([payload, codeword[code.kb * z:]])
    return transmitted, codeword


def beats(transmitted):
    """64-bit stream beats as (tdata, tkeep), transmitted bit 64k+i in bit i of beat k."""
    valid_bytes = len(transmitted) // 8
    padded = np.zeros(-(-len(transmitted) // 64) * 64, np.uint8)
    padded[:len(transmitted)] = transmitted
    words = np.packbits(padded, bitorder="little").view("<u8")
    keeps = [0xFF] * (len(words) - 1) + [(1 << (valid_bytes - 8 * (len(words) - 1))) - 1]
    return [(int(w), k) for w, k in zip(words, keeps)]


def self_test():
    rng = np.random.default_rng(1)
    errors = []
    if crc32c(b"123456789") != 0xE3069283:
        errors.append("crc32c check value")

    # documented scrambler examples
    for die, page, expected in ((3, 0x18450123, 0x85E62E261036C743), (0, 0, 0xC516DB6D80000000)):
        bits = scrambler(scrambler_seed(die, page), 64)
        if int(np.packbits(bits, bitorder="little").view("<u8")[0]) != expected:
            errors.append(f"scrambler example die {die} page {page:#x}")

    # outputs obey b[n+32] = b[n] ^ b[n+10] ^ b[n+30] ^ b[n+31]
    bits = scrambler(0x12345678, 4096).astype(int)
    if np.any(bits[32:] != bits[:-32] ^ bits[10:-22] ^ bits[30:-2] ^ bits[31:-1]):
        errors.append("scrambler recurrence")

    runs = 0
    for path in sorted(CASES.glob("code_*.txt")):
        code = Code(path)
        for z in (256, 128):
            for meta in (0, 64):
                data_meta = rng.integers(0, 256, FRAME_DATA_BYTES[z] + meta // (256 // z), dtype=np.uint8)
                die, page = int(rng.integers(8)), int(rng.integers(1 << 32))
                transmitted, codeword = encode_frame(code, z, die, page, data_meta.tobytes())
                if code.syndrome(z, codeword).any():
                    errors.append(f"{path.name} z {z} meta {meta}: H*c != 0")
                if len(transmitted) != 8 * (len(data_meta) + 4) + code.mb * z:
                    errors.append(f"{path.name}: transmitted length")
                runs += 1
        flipped = codeword.copy()
        flipped[int(rng.integers(len(transmitted) - code.mb * z))] ^= 1
        if not code.syndrome(z, flipped).any():
            errors.append(f"{path.name}: single error not seen by the syndrome")

        # identical information columns give weight-2 codewords
        seen = {}
        for col in range(code.kb):
            twin = seen.setdefault(str(code.column(col)), col)
            if twin != col:
                pair = np.zeros(code.nb * z, np.uint8)
                pair[[twin * z + 7, col * z + 7]] = 1
                if code.syndrome(z, pair).any():
                    errors.append(f"{path.name}: columns {twin} and {col} are not a weight-2 codeword")
                print(f"{path.name}: columns {twin} and {col} form weight-2 codewords")
    if runs == 0:
        errors.append("no code files")

    # bit order and crc placement
    if to_bits(b"\x01\x80").tolist() != [1] + [0] * 14 + [1]:
        errors.append("payload bit order")
    if frame_payload(b"123456789")[-4:] != bytes([0x83, 0x92, 0x06, 0xE3]):
        errors.append("crc byte order")

    stream = beats(np.ones(35616, np.uint8))
    if len(stream) != 557 or stream[-1][1] != 0x0F or stream[-1][0] != 0xFFFFFFFF:
        errors.append("beat packing")

    for error in errors:
        print("error:", error)
    print(f"FAIL: codec: {len(errors)} errors" if errors else f"PASS: codec ({runs} frames)")
    return not errors


if __name__ == "__main__":
    sys.exit(0 if self_test() else 1)
