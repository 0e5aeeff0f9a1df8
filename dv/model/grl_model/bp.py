"""Layered sum-product decoding in floating point, the yardstick of the soft decoder.

It follows the soft core's layer order and stopping rule (no unsatisfied check
and no sign change in an iteration), with the tanh rule in place of the offset
minimum and no quantization. The check update is the tanh rule written as
phi(sum of phi(|q|) over the other edges), phi(v) = -ln tanh(v / 2), in single
precision by default to keep sweeps short. A message is capped at phi(1e-12),
about 28, which single precision reaches whenever the check's other edges are
far more reliable than this one.
"""
from dataclasses import dataclass

import numpy as np

from .sdec import iteration_count

PINNED_LLR = 1.0e3
MAGNITUDE_FLOOR = 1.0e-12
MAGNITUDE_CEILING = 40.0
BATCH_CHUNK = 128


@dataclass
class BpResult:
    x: np.ndarray
    converged: bool
    iterations: int
    final_weight: int
    summaries: list
    p: np.ndarray


def _phi(v):
    """-ln tanh(v / 2), its own inverse."""
    v = np.clip(v, MAGNITUDE_FLOOR, MAGNITUDE_CEILING)
    np.expm1(v, out=v)
    np.divide(2.0, v, out=v)
    return np.log1p(v, out=v)


class _Layers:
    def __init__(self, code):
        z = code.z
        lanes = np.arange(z)
        self.gather = np.empty((len(code.edges_layer), z), dtype=np.intp)
        for e, (_, col, shift) in enumerate(code.edges_layer):
            self.gather[e] = col * z + (lanes + shift) % z
        rows = [row for row, _, _ in code.edges_layer]
        self.spans = [(rows.index(r), len(rows) - rows[::-1].index(r)) for r in range(code.m)]
        self.pinned = np.zeros(code.n, dtype=bool)
        self.pinned[:code.shorten] = True


def _decode_chunk(code, layers, llr, limit, dtype):
    batch = llr.shape[0]
    posterior = np.ascontiguousarray(llr.T, dtype=dtype)
    posterior[layers.pinned] = PINNED_LLR
    messages = np.zeros((len(code.edges_layer), code.z, batch), dtype=dtype)

    summaries = [[] for _ in range(batch)]
    final_p = [None] * batch
    converged = [False] * batch
    active = np.arange(batch)
    for _ in range(iteration_count(limit)):
        checks = np.zeros(active.size, dtype=np.int64)
        changes = np.zeros(active.size, dtype=np.int64)
        for start, stop in layers.spans:
            gather = layers.gather[start:stop]
            p_old = posterior[gather]
            hard = p_old < 0
            q = p_old - messages[start:stop]

            # tanh rule as sums of phi, sign apart
            phi = _phi(np.abs(q))
            negative = (q < 0).view(np.int8)
            parity = negative.sum(axis=0, dtype=np.int8) & 1
            r_new = _phi(phi.sum(axis=0) - phi)
            r_new *= (1 - 2 * (negative ^ parity)).astype(dtype)

            p_new = q + r_new
            p_new[layers.pinned[gather]] = PINNED_LLR
            posterior[gather] = p_new
            messages[start:stop] = r_new
            checks += (hard.sum(axis=0, dtype=np.int8) & 1).sum(axis=0)
            changes += ((p_new < 0) != hard).sum(axis=(0, 1))

        keep = np.ones(active.size, dtype=bool)
        for slot, b in enumerate(active):
            summaries[b].append((int(checks[slot]), int(changes[slot])))
            if checks[slot] == 0 and changes[slot] == 0:
                converged[b] = True
                final_p[b] = posterior[:, slot].copy()
                keep[slot] = False
        if not keep.all():
            active = active[keep]
            posterior = np.ascontiguousarray(posterior[:, keep])
            messages = np.ascontiguousarray(messages[:, :, keep])
        if active.size == 0:
            break
    for slot, b in enumerate(active):
        final_p[b] = posterior[:, slot].copy()

    return [BpResult(x=(final_p[b] < 0).astype(np.uint8), converged=converged[b],
                     iterations=len(summaries[b]), final_weight=summaries[b][-1][0],
                     summaries=summaries[b], p=final_p[b]) for b in range(batch)]


def decode_batch(code, llr_float_batch, limit, chunk=BATCH_CHUNK, dtype=np.float32) -> list:
    """Decode B codewords of real channel LLRs (B x N, positive for bit 0)."""
    llr = np.asarray(llr_float_batch, dtype=np.float64)
    if llr.ndim != 2 or llr.shape[1] != code.n:
        raise ValueError(f"expected B x {code.n} LLRs")
    layers = _Layers(code)
    results = []
    for start in range(0, llr.shape[0], chunk):
        results += _decode_chunk(code, layers, llr[start:start + chunk], limit, dtype)
    return results
