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

    @classmethod
    def from_code(cls, code, z, payload_bits):
        """QC code shortened to the payload: the known-zero bits send +inf, so their edges drop."""
        checks, variables = code.edges(z)
        known = np.zeros(code.nb * z, bool)
        known[payload_bits:code.kb * z] = True
        keep = ~known[variables]
        return cls(checks[keep], variables[keep], code.nb * z)

    def var_sum(self, edge_values):
        padded = np.concatenate([edge_values, np.zeros_like(edge_values[:1])])
        total = padded[self.var_edges[:, 0]]
        for k in range(1, self.var_edges.shape[1]):
            total += padded[self.var_edges[:, k]]
        return total

    def syndrome_weight(self, xhat_vars):
        ones = np.bitwise_xor.reduceat(xhat_vars[self.var_slot], self.check_starts, axis=0)
        return np.count_nonzero(ones, axis=0)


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


def decode(graph, llr, iterations, beta=1.0, batch=64, dtype=np.float32):
    """Decodes frames of channel LLRs (rows of n, positive for bit 0). A frame stops at the
    first iteration whose decisions satisfy every check. With beta < 1 the variable-to-check
    messages are relaxed, eta = (1 - beta) eta_old + beta VAR(...)."""
    llr = np.asarray(llr)
    result = Result(len(llr), graph.n)
    for start in range(0, len(llr), batch):
        rows = np.arange(start, min(start + batch, len(llr)))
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
