#!/usr/bin/env python3
"""Bit-exact model of the tier-2 engine: layered normalized min-sum with 6-bit messages, 8-bit
APP values and the relaxed update with three fraction bits, layer by layer as the tier-2 chapter
fixes it.

python3 dv/model/t2_model.py runs the self-test.
"""
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import codec  # noqa: E402

LLR_MAX = 7
APP_MAX = 127
MSG_MAX = 31
MAG_START = 255
FRACTION = 3


def with_sign(magnitude, negative):
    """magnitude negated where negative is set, by a factor of -1 or 1 (far faster than where)."""
    return magnitude * (1 - 2 * negative.astype(magnitude.dtype))


def message(stored):
    """msg(R): nearest integer of R/8, ties away from zero, as floor((R + 4 - [R < 0]) / 8)."""
    stored = np.asarray(stored)
    return (stored + (4 - (stored < 0).astype(stored.dtype))) >> FRACTION


def relaxed_store(stored, new_message, m):
    d = 8 * new_message - np.asarray(stored)
    return stored + with_sign((np.abs(d) + (1 << (m - 1))) >> m, d < 0)


def normalized(magnitude, norm):
    return np.minimum(MSG_MAX, (magnitude * (16 - norm) + 8) >> 4)


class Schedule:
    """Active columns, shortened lanes and the edges of every block row in position order."""

    def __init__(self, code, z, payload_bits, reverse=False):
        self.code, self.z, self.payload_bits = code, z, payload_bits
        self.payload_cols = -(-payload_bits // z)
        self.active_cols = list(range(self.payload_cols)) + list(range(code.kb, code.nb))
        active = np.zeros(code.nb, bool)
        active[self.active_cols] = True
        self.active = active
        self.short_col = self.payload_cols - 1
        self.short_from = payload_bits - self.short_col * z
        self.lane_ok = np.ones((code.nb, z), bool)
        self.lane_ok[self.short_col, self.short_from:] = False
        self.lane_ok[~active] = False
        lanes = np.arange(z)
        self.rows = []
        for r in range(code.mb):
            entries = [e for e in np.flatnonzero(code.rows == r)]
            even = [e for e in entries if code.cols[e] % 2 == 0]
            odd = [e for e in entries if code.cols[e] % 2 == 1]
            position = {e: 2 * j for j, e in enumerate(even)}
            position.update({e: 2 * j + 1 for j, e in enumerate(odd)})
            live = sorted((e for e in entries if active[code.cols[e]]), key=position.get,
                          reverse=reverse)
            eids = np.array(live, np.int64)
            cols = code.cols[eids]
            shifts = code.shifts[eids] % z
            self.rows.append(dict(
                eids=eids, cols=cols, shifts=shifts,
                lanes=(lanes[None, :] + shifts[:, None]) % z,
                short=(cols == self.short_col)[:, None] & (((lanes[None, :] + shifts[:, None]) % z)
                                                           >= self.short_from),
                positions=np.array([position[e] for e in live])))


class Result:
    def __init__(self, code, z):
        self.converged = False
        self.iterations = 0
        self.layers = 0
        self.xhat = np.zeros(code.nb * z, np.uint8)
        self.corrected_0to1 = 0
        self.corrected_1to0 = 0
        self.trace = []
        self.iteration_app = []
        self.iteration_stored = []


def prepare_llr(llr):
    llr = np.asarray(llr, np.int64)
    if llr.min() < -8 or llr.max() > 7:
        raise ValueError("channel LLR outside 4 bits")
    return np.maximum(llr, -LLR_MAX)


def decode(schedule, llrs, limit=20, relaxed=False, m=1, norm=4, trace=False, batch=64):
    """Decodes frames of channel LLRs (one row of nb*Z per frame, positions as in the codeword).
    limit, relaxed, m and norm are scalars or one value per frame."""
    llrs = np.atleast_2d(llrs)
    frames = len(llrs)
    per_frame = [np.broadcast_to(np.asarray(v), (frames,)) for v in (limit, relaxed, m, norm)]
    results = [None] * frames
    groups = {}
    for f in range(frames):
        groups.setdefault((bool(per_frame[1][f]), int(per_frame[2][f]), int(per_frame[3][f])),
                          []).append(f)
    for (mode, shift, factor), members in groups.items():
        for start in range(0, len(members), batch):
            rows = np.array(members[start:start + batch])
            limits = np.maximum(1, per_frame[0][rows].astype(np.int64))
            out = _decode_batch(schedule, prepare_llr(llrs[rows]), limits, mode, shift, factor,
                                trace)
            for row, res in zip(rows, out):
                results[row] = res
    return results


def _decode_batch(schedule, llr, limits, relaxed, m, norm, trace):
    """Every array is held with the frame last, (column or edge, lane, frame), so that a
    circulant is read and written as two runs of whole lanes and a row reduces over its first
    axis. Frames that have stopped are cut out only once a quarter of the batch has, since every
    frame's arithmetic is its own."""
    code, z = schedule.code, schedule.z
    frames = len(llr)
    channel = np.ascontiguousarray(llr.reshape(frames, code.nb, z).transpose(1, 2, 0))
    app = np.where(schedule.lane_ok[:, :, None], channel, 0).astype(np.int16)
    app[schedule.short_col, schedule.short_from:] = APP_MAX
    stored = np.zeros((len(code.rows), z, frames), np.int16)
    results = [Result(code, z) for _ in range(frames)]
    live = np.arange(frames)
    running = np.ones(frames, bool)
    good = np.zeros(frames, np.int64)
    layer = 0
    while True:
        row = schedule.rows[layer % code.mb]
        cols, shifts, eids = row["cols"], row["shifts"], row["eids"]
        count = len(cols)
        position = np.arange(count, dtype=np.int32)[:, None, None]

        # pass 1
        a = np.empty((count, z, len(live)), np.int16)
        for k, (col, shift) in enumerate(zip(cols, shifts)):
            a[k, :z - shift] = app[col, shift:]
            a[k, z - shift:] = app[col, :shift]
        r_old = stored[eids]
        q = a - message(r_old)
        sign = q < 0
        key = (np.abs(q).astype(np.int32) << 8) | position
        least = key.min(axis=0)
        key += (key == least) << 16
        min1, first = least >> 8, least & 0xFF
        min2 = np.minimum(key.min(axis=0) >> 8, MAG_START)
        product = np.bitwise_xor.reduce(sign, axis=0)
        syndrome = np.bitwise_xor.reduce(a < 0, axis=0)
        ok = ~syndrome.any(axis=0)

        # pass 2
        rho1 = normalized(min1, norm).astype(np.int16)
        rho2 = normalized(min2, norm).astype(np.int16)
        rho = rho1 + (position == first) * (rho2 - rho1)
        r_new = with_sign(rho, product ^ sign)
        if relaxed:
            r_store = relaxed_store(r_old, r_new, m)
            r_msg = message(r_store)
        else:
            r_store = r_new << FRACTION
            r_msg = r_new
        a_new = np.clip(q + r_msg, -APP_MAX, APP_MAX).astype(np.int16)
        a_new[row["short"]] = APP_MAX
        flip = ((a_new < 0) != (a < 0)).any(axis=(0, 1))
        for k, (col, shift) in enumerate(zip(cols, shifts)):
            app[col, shift:] = a_new[k, :z - shift]
            app[col, :shift] = a_new[k, z - shift:]
        stored[eids] = r_store

        # stop rule
        good = np.where(ok & ~flip, good + 1, 0)
        iteration = layer // code.mb + 1
        converged = running & (good == code.mb)
        last = running & (layer % code.mb == code.mb - 1) & (iteration >= limits)
        for k in np.flatnonzero(running):
            res = results[live[k]]
            if trace:
                res.trace.append((layer, bool(ok[k]), bool(flip[k]), int(syndrome[:, k].sum())))
                if layer % code.mb == code.mb - 1:
                    res.iteration_app.append(app[..., k].reshape(-1).astype(np.int64))
                    res.iteration_stored.append(stored[..., k].astype(np.int64))
            if converged[k] or last[k]:
                _finish(schedule, res, app[..., k], channel[..., live[k]], bool(converged[k]),
                        layer)
        running &= ~(converged | last)
        if not running.any():
            return results
        if 4 * np.count_nonzero(~running) >= len(live):
            live, app, stored, good, limits, running = (
                live[running], app[..., running], stored[..., running], good[running],
                limits[running], running[running])
        layer += 1


def _finish(schedule, res, app, channel, converged, layer):
    code = schedule.code
    res.converged = converged
    res.layers = layer + 1
    res.iterations = -(-(layer + 1) // code.mb)
    decided = (app < 0) & schedule.lane_ok
    res.xhat = decided.reshape(-1).astype(np.uint8)
    ok = schedule.lane_ok
    res.corrected_0to1 = int(np.count_nonzero(ok & (channel >= 0) & decided))
    res.corrected_1to0 = int(np.count_nonzero(ok & (channel < 0) & ~decided))


def layer_starts(schedule, layers, write_stage=13, lead_next=False, set_aside=False):
    """Issue cycle of the first pass-1 pair of each layer under the chapter's hazard rules, one
    pass-1 decision a cycle. Cycle 0 is the issue of the first pair of the frame.

    A pair waits while one of its columns is pending, that is from its pass-1 issue until the
    cycle after its pass-2 pair reaches write_stage. Pass 2 replays pass 1's issue order right
    after the layer's last pass-1 pair, and that last pair issues only after the previous layer's
    last pass-2 pair. With lead_next, each parity list of a block row puts first the columns that
    the next block row (mod mb) also has, both parts in ascending column order. With set_aside, a
    waiting head that is not the last pair of the layer is set aside for one cycle's decision, the
    pairs behind it go ahead, and the pair set aside issues as soon as it no longer waits.
    """
    code = schedule.code
    rows = []
    for r in range(code.mb):
        entries = np.flatnonzero(code.rows == r)
        even = [int(code.cols[e]) for e in entries if code.cols[e] % 2 == 0]
        odd = [int(code.cols[e]) for e in entries if code.cols[e] % 2 == 1]
        if lead_next:
            shared = set(code.cols[code.rows == (r + 1) % code.mb].tolist())
            even = sorted(even, key=lambda c: (c not in shared, c))
            odd = sorted(odd, key=lambda c: (c not in shared, c))
        pairs = []
        for j in range(max(len(even), len(odd))):
            pairs.append([c for c in (even[j:j + 1] + odd[j:j + 1]) if schedule.active[c]])
        rows.append(pairs)

    pending = {}
    cycle = 0
    previous_last = None
    starts = []
    for layer in range(layers):
        pairs = rows[layer % code.mb]
        queue = list(range(len(pairs)))
        aside = None
        issued = []
        while queue or aside is not None:
            def waits(j):
                return any(pending.get(c, -1) >= cycle for c in pairs[j])

            head = queue[0] if queue else None
            last = len(queue) == 1
            held = last and (aside is not None
                             or (previous_last is not None and cycle <= previous_last))
            if aside is not None and not waits(aside):
                pick, aside = aside, None
            elif head is not None and not waits(head) and not held:
                pick = queue.pop(0)
            else:
                if set_aside and head is not None and aside is None and not last and waits(head):
                    aside = queue.pop(0)
                cycle += 1
                continue
            issued.append((cycle, pick))
            for c in pairs[pick]:
                pending[c] = 1 << 40
            cycle += 1

        # pass 2 in pass 1's order
        final = issued[-1][0]
        starts.append(issued[0][0])
        for k, (_, j) in enumerate(issued):
            for c in pairs[j]:
                pending[c] = final + 1 + k + write_stage
        previous_last = final + len(pairs)
    return starts


def decode_scalar(schedule, llr, limit, relaxed=False, m=1, norm=4):
    """One frame, check by check with plain integers, written apart from the array model."""
    code, z = schedule.code, schedule.z
    llr = [max(int(v), -LLR_MAX) for v in llr]
    app = {}
    for col in schedule.active_cols:
        for lane in range(z):
            ok = schedule.lane_ok[col, lane]
            app[col, lane] = llr[col * z + lane] if ok else APP_MAX
    stored = {}
    good = 0
    layer = 0
    while True:
        r = layer % code.mb
        row = schedule.rows[r]
        ok = True
        flip = False
        for c in range(z):
            edges = []
            for e, col, pos in zip(row["eids"], row["cols"], row["positions"]):
                lane = (c + int(code.shifts[e]) % z) % z
                a = app[col, lane]
                r_old = stored.get((e, c), 0)
                msg_old = (1 if r_old > 0 else -1) * ((abs(r_old) + 4) >> 3) if r_old else 0
                edges.append((pos, e, col, lane, a, r_old, a - msg_old))
            edges.sort()
            min1 = min(abs(x[6]) for x in edges)
            first = next(i for i, x in enumerate(edges) if abs(x[6]) == min1)
            rest = [abs(x[6]) for i, x in enumerate(edges) if i != first]
            min2 = min(rest) if rest else MAG_START
            product = sum(x[6] < 0 for x in edges) % 2
            if sum(x[4] < 0 for x in edges) % 2:
                ok = False
            for i, (pos, e, col, lane, a, r_old, q) in enumerate(edges):
                mag = min2 if i == first else min1
                rho = min(MSG_MAX, (mag * (16 - norm) + 8) >> 4)
                r_new = -rho if product ^ (q < 0) else rho
                if relaxed:
                    d = 8 * r_new - r_old
                    step = (1 if d > 0 else -1) * ((abs(d) + (1 << (m - 1))) >> m) if d else 0
                    r_store = r_old + step
                    r_msg = (1 if r_store > 0 else -1) * ((abs(r_store) + 4) >> 3) if r_store else 0
                else:
                    r_store, r_msg = 8 * r_new, r_new
                a_new = max(-APP_MAX, min(APP_MAX, q + r_msg))
                if not schedule.lane_ok[col, lane]:
                    a_new = APP_MAX
                flip |= (a_new < 0) != (a < 0)
                app[col, lane] = a_new
                stored[e, c] = r_store
        good = good + 1 if ok and not flip else 0
        iteration = layer // code.mb + 1
        if good == code.mb or (r == code.mb - 1 and iteration >= max(1, limit)):
            xhat = np.zeros(code.nb * z, np.uint8)
            for (col, lane), a in app.items():
                xhat[col * z + lane] = a < 0 and schedule.lane_ok[col, lane]
            return good == code.mb, iteration, xhat
        layer += 1


def self_test():
    errors = []
    rng = np.random.default_rng(11)

    # rounding examples of the chapter
    r = relaxed_store(np.array([-13, 13]), np.array([4, -4]), 2)
    if r.tolist() != [-2, 2] or message(r).tolist() != [0, 0]:
        errors.append(f"relaxed example gives {r.tolist()}")
    if message(np.array([-12, -11, 12, 11, 4, -4, 3, -3])).tolist() != [-2, -1, 2, 1, 1, -1, 0, 0]:
        errors.append("msg rounding")
    if normalized(np.array([0, 1, 2, 3, 158, 255]), 4).tolist() != [0, 1, 2, 2, 31, 31]:
        errors.append("normalization rounding")

    # a relaxed step never overshoots, is odd in the distance and moves from half a step on
    old = np.arange(-248, 249)
    for m in (1, 2, 3):
        for target in (-31, -1, 0, 1, 31):
            new = relaxed_store(old, target, m)
            far = np.abs(old - 8 * target) >= 1 << (m - 1)
            if np.any(np.abs(new - 8 * target) > np.abs(old - 8 * target)) or \
                    np.any((new == old) & far) or \
                    np.any(relaxed_store(-old, -target, m) != -new):
                errors.append(f"relaxed step m {m} target {target}")

    code = codec.Code(codec.CASES / "code_mb9.txt")
    z, payload = 128, 8 * (2048 + 32 + 4)
    schedule = Schedule(code, z, payload)
    words = []
    for f in range(6):
        _, word = codec.encode_frame(code, z, f, f, rng.integers(0, 256, 2080, dtype=np.uint8).tobytes())
        words.append(word)
    words = np.array(words)
    noise = rng.normal(0, 1.0, words.shape)
    llr = np.clip(np.rint((1 - 2.0 * words) * 4.0 + noise * 1.5), -8, 7).astype(np.int64)

    # array model against the scalar one, every mode
    cases = [(False, 1, 4, 5), (True, 1, 4, 8), (True, 2, 3, 8), (True, 3, 0, 8), (False, 1, 0, 2)]
    for f, (relaxed, m, norm, limit) in enumerate(cases):
        res = decode(schedule, llr[f], limit, relaxed, m, norm)[0]
        conv, its, xhat = decode_scalar(schedule, llr[f], limit, relaxed, m, norm)
        if (res.converged, res.iterations) != (conv, its) or not np.array_equal(res.xhat, xhat):
            errors.append(f"frame {f}: array model {res.converged} {res.iterations}, "
                          f"scalar {conv} {its}, {np.count_nonzero(res.xhat != xhat)} bits differ")

    # converged frames satisfy H x = 0; the order of a row's edges does not matter
    backwards = Schedule(code, z, payload, reverse=True)
    for relaxed in (False, True):
        forward = decode(schedule, llr, 20, relaxed, 2, 4, trace=True)
        reverse = decode(backwards, llr, 20, relaxed, 2, 4, trace=True)
        for f, (a, b) in enumerate(zip(forward, reverse)):
            if a.converged and code.syndrome(z, a.xhat).any():
                errors.append(f"frame {f}: converged with H*x != 0")
            if a.converged and not np.array_equal(a.xhat, words[f]):
                errors.append(f"frame {f}: converged to another codeword")
            if (a.iterations, a.converged) != (b.iterations, b.converged) or \
                    not np.array_equal(a.xhat, b.xhat) or a.trace != b.trace:
                errors.append(f"frame {f}: result depends on the position order")
        if not all(r.converged for r in forward):
            errors.append("test frames do not all converge")

    # mirrored inputs give mirrored messages and APP values after every iteration
    noisy = np.clip(np.rint((1 - 2.0 * words[:2]) * 2.0 + noise[:2] * 3.0), -8, 7).astype(np.int64)
    for relaxed, m in ((False, 1), (True, 1), (True, 2), (True, 3)):
        plain = np.maximum(noisy, -LLR_MAX)
        flip = np.where(words[:2] == 1, -1, 1)
        ref = decode(schedule, noisy, 6, relaxed, m, 4, trace=True)
        base = decode(schedule, plain, 6, relaxed, m, 4, trace=True)
        got = decode(schedule, plain * flip, 6, relaxed, m, 4, trace=True)
        for f in range(2):
            if ref[f].trace != base[f].trace:
                errors.append("an input of -8 is not taken as -7")
            if base[f].converged or got[f].converged:
                errors.append("mirror frames converge, the check needs failing frames")
            edge_flip = flip[f].reshape(code.nb, z)[code.cols][:, None, :]
            edge_flip = np.take_along_axis(
                np.broadcast_to(edge_flip, (len(code.cols), 1, z))[:, 0],
                (np.arange(z)[None, :] + code.shifts[:, None]) % z, axis=1)
            for a, b, ra, rb in zip(base[f].iteration_app, got[f].iteration_app,
                                    base[f].iteration_stored, got[f].iteration_stored):
                if not np.array_equal(a * flip[f], b) or not np.array_equal(ra * edge_flip, rb):
                    errors.append(f"relaxed {relaxed} m {m} frame {f}: mirrored inputs do not "
                                  "give mirrored messages")
                    break

    for error in errors:
        print("error:", error)
    print(f"FAIL: t2-model: {len(errors)} errors" if errors else "PASS: t2-model")
    return not errors


if __name__ == "__main__":
    sys.exit(0 if self_test() else 1)
