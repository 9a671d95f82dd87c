#!/usr/bin/env python3
"""Floating-point sum-product decoding, plain and with successive relaxation, as the reference
for tier 2. The algorithm is that of "Stochastic Decoders for LDPC Codes", section 6.2.2
(Algorithm 1, flooding schedule), and the relaxed form follows section 6.4.2.1, equation (6.10).

python3 dv/model/t2_reference.py runs the self-test.
"""
import itertools
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import codec  # noqa: E402

MAG_MIN = 1e-12
MAG_MAX = 40.0


class Graph:
    """Tanner graph with its edges in check order; variables without edges are left out.
    Messages are held as (edge, frame) arrays so that every sum runs over whole rows."""

    def __init__(self, checks, variables, n):
        order = np.lexsort((variables, checks))
        self.check = np.asarray(checks)[order]
        self.var = np.asarray(variables)[order]
        self.n = n
        self.edges = len(self.var)
        self.check_starts = np.flatnonzero(np.r_[True, np.diff(self.check) != 0])
        self.check_slot = np.cumsum(np.r_[False, np.diff(self.check) != 0])
        self.var_ids, self.var_slot, degree = np.unique(self.var, return_inverse=True,
                                                        return_counts=True)

        # edges of each variable, padded with a zero row at index edges
        by_var = np.argsort(self.var_slot, kind="stable")
        first = np.r_[0, np.cumsum(degree)[:-1]]
        self.var_edges = np.full((len(self.var_ids), degree.max()), self.edges)
        for k in range(degree.max()):
            has = degree > k
            self.var_edges[has, k] = by_var[first[has] + k]

    @staticmethod
    def from_code(code, z, payload_bits):
        """QC code shortened to the payload: the known-zero bits send +inf, so their edges drop."""
        return QcGraph(code, z, payload_bits)

    def var_sum(self, edge_values):
        padded = np.concatenate([edge_values, np.zeros_like(edge_values[:1])])
        total = padded[self.var_edges[:, 0]]
        for k in range(1, self.var_edges.shape[1]):
            total += padded[self.var_edges[:, k]]
        return total

    def syndrome_weight(self, xhat_vars):
        ones = np.bitwise_xor.reduceat(xhat_vars[self.var_slot], self.check_starts, axis=0)
        return np.count_nonzero(ones, axis=0)


class QcGraph(Graph):
    """A QC code shortened to the payload, held both as an edge list and as circulant blocks.

    The blocks hold one Z x frames array per circulant of an active column, circulants in
    (block row, block column) order. Check sums then run over whole blocks of a row and variable
    sums over the rolled blocks of a column, adding in the edge list's order (column order for a
    check, row order for a variable), so every float result equals that of the edge list.
    """

    def __init__(self, code, z, payload_bits):
        checks, variables = code.edges(z)
        known = np.zeros(code.nb * z, bool)
        known[payload_bits:code.kb * z] = True
        keep = ~known[variables]
        super().__init__(checks[keep], variables[keep], code.nb * z)
        self.z = z
        lane_ok = ~known.reshape(code.nb, z)
        self.columns = np.flatnonzero(lane_ok.any(axis=1))
        order = np.lexsort((code.cols, code.rows))
        order = order[lane_ok[code.cols[order]].any(axis=1)]
        self.block_col = np.searchsorted(self.columns, code.cols[order])
        self.block_shift = code.shifts[order] % z
        rows = code.rows[order]
        self.row_bounds = [(int(np.searchsorted(rows, r)), int(np.searchsorted(rows, r, "right")))
                           for r in range(code.mb)]
        self.column_blocks = [np.flatnonzero(self.block_col == c) for c in range(len(self.columns))]
        lanes = np.arange(z)
        edge_lanes = (lanes[None, :] + self.block_shift[:, None]) % z
        edge_ok = lane_ok[code.cols[order][:, None], edge_lanes]
        self.partial = [(k, ~edge_ok[k]) for k in np.flatnonzero(~edge_ok.all(axis=1))]
        self.lane_ok = lane_ok[self.columns]
        self.positions = (self.columns[:, None] * z + lanes[None, :])[self.lane_ok]

    def gather(self, total, out, first=0, last=None):
        """Variable values at the edges of blocks first to last - 1, into out from its first
        block: block k, lane j holds variable lane (j + shift) mod Z."""
        z = self.z
        last = len(self.block_col) if last is None else last
        for k in range(first, last):
            col, shift = self.block_col[k], self.block_shift[k]
            out[k - first, :z - shift] = total[col, shift:]
            out[k - first, z - shift:] = total[col, :shift]
        return out

    def scatter_add(self, edge_values, sums, first, last):
        """Adds the values of blocks first to last - 1 into their variables' sums."""
        z = self.z
        for k in range(first, last):
            col, shift = self.block_col[k], self.block_shift[k]
            sums[col, shift:] += edge_values[k - first, :z - shift]
            sums[col, :shift] += edge_values[k - first, z - shift:]

    def block_syndrome_weight(self, xhat):
        edges = self.gather(xhat, np.empty((len(self.block_col),) + xhat.shape[1:], bool))
        for k, off in self.partial:
            edges[k, off] = False
        weight = np.zeros(xhat.shape[-1], np.int64)
        for first, last in self.row_bounds:
            weight += np.count_nonzero(np.bitwise_xor.reduce(edges[first:last], axis=0), axis=0)
        return weight


class Result:
    def __init__(self, frames, n):
        self.xhat = np.zeros((frames, n), np.uint8)
        self.iterations = np.zeros(frames, np.int64)
        self.converged = np.zeros(frames, bool)


def phi(x):
    return -np.log(np.tanh(x.dtype.type(0.5) * x))


def check_update(graph, eta):
    """CHK of the chapter in its exact form, 2 atanh(prod tanh(x/2)), taken through phi."""
    low, high = eta.dtype.type(MAG_MIN), eta.dtype.type(MAG_MAX)
    mag = phi(np.clip(np.abs(eta), low, high))
    total = np.add.reduceat(mag, graph.check_starts, axis=0)[graph.check_slot] - mag
    negative = eta < 0
    parity = np.bitwise_xor.reduceat(negative, graph.check_starts, axis=0)[graph.check_slot]
    magnitude = phi(np.clip(total, low, high))
    return np.where(parity ^ negative, -magnitude, magnitude)


def decode(graph, llr, iterations, beta=1.0, batch=64, dtype=np.float32, edge_list=False):
    """Decodes frames of channel LLRs (rows of n, positive for bit 0). A frame stops at the
    first iteration whose decisions satisfy every check. With beta < 1 the variable-to-check
    messages are relaxed, eta = (1 - beta) eta_old + beta VAR(...). A QC graph is decoded on its
    circulant blocks unless edge_list is set."""
    llr = np.asarray(llr)
    result = Result(len(llr), graph.n)
    blocks = isinstance(graph, QcGraph) and not edge_list
    for start in range(0, len(llr), batch):
        rows = np.arange(start, min(start + batch, len(llr)))
        if blocks:
            frames = llr[rows].reshape(len(rows), -1, graph.z)[:, graph.columns]
            prior = np.ascontiguousarray(frames.transpose(1, 2, 0), dtype)
            _decode_blocks(graph, prior, iterations, dtype(beta), result, rows)
        else:
            prior = np.ascontiguousarray(llr[rows][:, graph.var_ids].T, dtype)
            _decode_batch(graph, prior, iterations, dtype(beta), result, rows)
    return result


def _decode_batch(graph, prior, iterations, beta, result, rows):
    theta = np.zeros((graph.edges, len(rows)), prior.dtype)
    total = prior
    eta = prior[graph.var_slot]
    for iteration in range(1, iterations + 1):
        # variable to check
        update = total[graph.var_slot] - theta
        eta = update if beta == 1 else (1 - beta) * eta + beta * update

        # check to variable
        theta = check_update(graph, eta)

        # decisions
        total = prior + graph.var_sum(theta)
        xhat = total < 0
        weight = graph.syndrome_weight(xhat)
        done = (weight == 0) | (iteration == iterations)
        for local in np.flatnonzero(done):
            row = rows[local]
            result.xhat[row, graph.var_ids] = xhat[:, local]
            result.iterations[row] = iteration
            result.converged[row] = weight[local] == 0
        keep = ~done
        if not keep.any():
            return
        rows, prior, theta, eta, total = (rows[keep], prior[:, keep], theta[:, keep],
                                          eta[:, keep], total[:, keep])


def _decode_blocks(graph, prior, iterations, beta, result, rows):
    """_decode_batch on circulant blocks, one block row at a time.

    Every array is held as (circulant, lane, frame). The new variable sums are accumulated row by
    row, which is the order of the edge list's variable sums, and frames that have stopped are
    cut out only once a quarter of the batch has, since every frame's arithmetic is its own.
    """
    z = graph.z
    low, high = prior.dtype.type(MAG_MIN), prior.dtype.type(MAG_MAX)
    half = prior.dtype.type(0.5)
    theta = np.zeros((len(graph.block_col), z, len(rows)), prior.dtype)
    eta = graph.gather(prior, np.empty_like(theta)) if beta != 1 else None
    total = prior
    live = np.ones(len(rows), bool)
    widest = max(last - first for first, last in graph.row_bounds)
    for iteration in range(1, iterations + 1):
        frames = len(rows)
        work = np.empty((widest, z, frames), prior.dtype)
        negative = np.empty((widest, z, frames), bool)
        signs = np.empty_like(work)
        row_sum = np.empty((z, frames), prior.dtype)
        parity = np.empty((z, frames), bool)
        sums = np.zeros_like(prior)
        for first, last in graph.row_bounds:
            count = last - first
            mag, neg = work[:count], negative[:count]

            # variable to check
            graph.gather(total, mag, first, last)
            mag -= theta[first:last]
            if beta != 1:
                eta[first:last] = (1 - beta) * eta[first:last] + beta * mag
                mag[...] = eta[first:last]

            # check to variable, phi(x) = -log(tanh(x / 2))
            np.less(mag, 0, out=neg)
            np.abs(mag, out=mag)
            np.clip(mag, low, high, out=mag)
            phi_inplace(mag, half)
            for k, off in graph.partial:
                if first <= k < last:
                    mag[k - first, off] = 0
                    neg[k - first, off] = False
            row_sum[...] = mag[0]
            for k in range(1, count):
                row_sum += mag[k]
            np.subtract(row_sum, mag, out=mag)
            np.clip(mag, low, high, out=mag)
            phi_inplace(mag, half)
            np.bitwise_xor.reduce(neg, axis=0, out=parity)
            np.bitwise_xor(neg, parity, out=neg)

            # negated by a factor of -1, which is exact and far faster than a masked negate
            np.copyto(signs[:count], neg)
            signs[:count] *= -2
            signs[:count] += 1
            np.multiply(mag, signs[:count], out=theta[first:last])
            graph.scatter_add(theta[first:last], sums, first, last)

        # decisions
        total = prior + sums
        xhat = total < 0
        weight = graph.block_syndrome_weight(xhat)
        done = live & ((weight == 0) | (iteration == iterations))
        for local in np.flatnonzero(done):
            row = rows[local]
            result.xhat[row, graph.positions] = xhat[..., local][graph.lane_ok]
            result.iterations[row] = iteration
            result.converged[row] = weight[local] == 0
        live &= ~done
        if not live.any():
            return
        if 4 * np.count_nonzero(~live) >= frames:
            keep = live
            rows, prior, theta, total, live = (rows[keep], prior[..., keep], theta[..., keep],
                                               total[..., keep], live[keep])
            if eta is not None:
                eta = eta[..., keep]


def phi_inplace(x, half):
    x *= half
    np.tanh(x, out=x)
    np.log(x, out=x)
    np.negative(x, out=x)


def brute_force_marginals(h, llr):
    """Exact bitwise posteriors LLRs of a small code by listing its codewords."""
    n = h.shape[1]
    words = np.array([w for w in itertools.product((0, 1), repeat=n)
                      if not (h @ np.array(w) % 2).any()])
    weight = np.exp(-(words * llr).sum(axis=1))
    p0 = np.array([weight[words[:, i] == 0].sum() for i in range(n)])
    p1 = np.array([weight[words[:, i] == 1].sum() for i in range(n)])
    return np.log(p0 / p1)


def posteriors(graph, llr, passes):
    prior = llr[graph.var_ids][:, None]
    theta = np.zeros((graph.edges, 1))
    for _ in range(passes):
        theta = check_update(graph, (prior + graph.var_sum(theta))[graph.var_slot] - theta)
    return (prior + graph.var_sum(theta))[:, 0]


def self_test():
    errors = []
    rng = np.random.default_rng(5)

    # on a tree, passes as many as its depth give the exact posteriors
    trees = (np.array([[1, 1, 1, 0, 0, 0, 0],
                       [0, 0, 1, 1, 1, 0, 0],
                       [0, 0, 0, 0, 1, 1, 1]]),
             np.array([[1, 1, 0, 0, 0, 1],
                       [0, 1, 1, 1, 0, 0],
                       [0, 0, 0, 1, 1, 0]]))
    for h in trees:
        checks, variables = np.nonzero(h)
        graph = Graph(checks, variables, h.shape[1])
        for _ in range(4):
            llr = rng.normal(0.5, 2.0, h.shape[1])
            exact = brute_force_marginals(h, llr)
            got = posteriors(graph, llr, 6)
            if np.abs(got - exact).max() > 1e-9:
                errors.append(f"tree posteriors {got.round(4)} differ from {exact.round(4)}")
        if np.abs(posteriors(graph, llr, 1) - exact).max() < 1e-3:
            errors.append("one pass already exact on a tree of depth 2, the check is too weak")

    # frames of the 9-row code on a Gaussian channel
    code = codec.Code(codec.CASES / "code_mb9.txt")
    z, payload = 256, 8 * (4096 + 64 + 4)
    graph = Graph.from_code(code, z, payload)
    frames = 8
    words = np.zeros((frames, code.nb * z), np.uint8)
    for f in range(frames):
        _, words[f] = codec.encode_frame(code, z, f, f, rng.integers(0, 256, 4160, dtype=np.uint8).tobytes())
    sigma = 0.41
    received = (1 - 2.0 * words) + rng.normal(0, sigma, words.shape)
    llr = 2 * received / sigma ** 2
    llr[:, payload:code.kb * z] = MAG_MAX
    plain = decode(graph, llr, 30)
    double = decode(graph, llr, 30, dtype=np.float64)
    if not np.array_equal(plain.xhat, double.xhat) or not np.array_equal(plain.iterations,
                                                                         double.iterations):
        errors.append("single and double precision decode differently")
    relaxed_one = decode(graph, llr, 30, beta=1.0)
    relaxed = decode(graph, llr, 60, beta=0.5)
    hard_errors = np.count_nonzero((llr < 0) != words)
    if hard_errors < frames * 50:
        errors.append(f"channel too clean to test ({hard_errors} hard errors)")
    for name, res in (("sum-product", plain), ("relaxed", relaxed)):
        wrong = np.count_nonzero((res.xhat != words).any(axis=1))
        if wrong or not res.converged.all():
            errors.append(f"{name}: {wrong} frames wrong, {np.count_nonzero(~res.converged)} failed")
        for f in range(frames):
            if res.converged[f] and code.syndrome(z, res.xhat[f]).any():
                errors.append(f"{name}: frame {f} reports convergence with H*x != 0")
    if not (relaxed.iterations > plain.iterations).any():
        errors.append("relaxation at beta 1/2 never slows convergence")
    if not np.array_equal(plain.xhat, relaxed_one.xhat) or \
            not np.array_equal(plain.iterations, relaxed_one.iterations):
        errors.append("beta 1 differs from plain sum-product")

    # circulant blocks against the edge list, with frames stopping on both sides of the limit
    for beta, limit, dtype in ((1.0, 5, np.float32), (0.5, 7, np.float32), (0.5, 7, np.float64)):
        blocks = decode(graph, llr, limit, beta=beta, dtype=dtype)
        edges = decode(graph, llr, limit, beta=beta, dtype=dtype, edge_list=True)
        if not (np.array_equal(blocks.xhat, edges.xhat)
                and np.array_equal(blocks.iterations, edges.iterations)
                and np.array_equal(blocks.converged, edges.converged)):
            errors.append(f"beta {beta}: circulant blocks and edge list decode differently")
        if blocks.converged.all() or not blocks.converged.any():
            errors.append(f"beta {beta}: limit {limit} does not split the frames")

    # mirrored inputs: flipping the LLRs on a codeword's support flips the decisions there
    mirror = np.where(words[1] == 1, -1.0, 1.0)
    flipped = decode(graph, llr[:1] * mirror, 30, beta=0.5)
    ref = decode(graph, llr[:1], 30, beta=0.5)
    if not np.array_equal(flipped.xhat[0], ref.xhat[0] ^ words[1]) or \
            flipped.iterations[0] != ref.iterations[0]:
        errors.append("mirrored inputs do not give mirrored decisions")

    print(f"sum-product iterations {plain.iterations.tolist()}, relaxed {relaxed.iterations.tolist()}")
    for error in errors:
        print("error:", error)
    print(f"FAIL: t2-reference: {len(errors)} errors" if errors else "PASS: t2-reference")
    return not errors


if __name__ == "__main__":
    sys.exit(0 if self_test() else 1)
