"""Soft decoder core: layered offset min-sum in the core's fixed-point arithmetic.

Stalls change no result: the model follows the layer order alone.
"""
from dataclasses import dataclass

import numpy as np

from .code import OFFSET_NUM

LLR_MAX = 15
POSTERIOR_MAX = 127
MAGNITUDE_MAX = 31
PINNED_POSTERIOR = 127
BATCH_CHUNK = 256


@dataclass
class SdecResult:
    x: np.ndarray
    converged: bool
    iterations: int
    final_weight: int
    summaries: list
    corrected: int
    p: np.ndarray


def channel_llr(code, llr):
    """N channel LLRs from N values or from the N - S stored ones."""
    llr = np.asarray(llr).reshape(-1).astype(np.int16)
    if llr.size == code.n - code.shorten:
        llr = np.concatenate([np.full(code.shorten, LLR_MAX, dtype=np.int16), llr])
    if llr.size != code.n:
        raise ValueError(f"expected {code.n} or {code.n - code.shorten} LLRs, got {llr.size}")
    if np.abs(llr).max(initial=0) > LLR_MAX:
        raise ValueError("channel LLR outside -15..15")
    return llr


def iteration_count(limit):
    return max(int(limit), 1)


def offset_of(offsets, iteration):
    return int(offsets[min(iteration, OFFSET_NUM) - 1])


class _Layers:
    """Gather indices of every layer-order edge into the flat codeword."""

    def __init__(self, code):
        z = code.z
        lanes = np.arange(z)
        edges = code.edges_layer
        self.gather = np.empty((len(edges), z), dtype=np.intp)
        for e, (_, col, shift) in enumerate(edges):
            self.gather[e] = col * z + (lanes + shift) % z

        self.spans = []
        start = 0
        for row in range(code.m):
            stop = start
            while stop < len(edges) and edges[stop][0] == row:
                stop += 1
            if stop - start < 2:
                raise ValueError(f"row {row} has fewer than two edges")
            self.spans.append((start, stop))
            start = stop

        pinned = np.zeros(code.n, dtype=bool)
        pinned[:code.shorten] = True
        self.pinned = pinned
        self.pinned_edges = pinned[self.gather]
        self.any_pinned = [bool(self.pinned_edges[a:b].any()) for a, b in self.spans]


def _layer(layers, span_index, beta, posterior, messages, checks, changes):
    """One layer with the batch on the last axis: posterior (N, B), messages (E, Z, B)."""
    start, stop = layers.spans[span_index]
    gather = layers.gather[start:stop]

    p_old = posterior[gather]
    q = p_old - messages[start:stop]
    np.clip(q, -POSTERIOR_MAX, POSTERIOR_MAX, out=q)
    hard = p_old < 0

    # minimum, second minimum, sign product
    sign = (q < 0).view(np.int8)
    magnitude = np.minimum(np.abs(q), MAGNITUDE_MAX)
    min1 = magnitude.min(axis=0)
    at_min = (magnitude == min1).view(np.int8)
    # a tied minimum makes min2 equal min1, so the first edge at the minimum need not be found
    unique = at_min.sum(axis=0, dtype=np.int16) == 1
    others = (magnitude + at_min * np.int16(MAGNITUDE_MAX + 1)).min(axis=0)
    min2 = np.where(unique, others, min1)
    sigma = sign.sum(axis=0, dtype=np.int8) & 1

    # new messages and posteriors, arithmetic selects because np.where is slow here
    chosen = min1 + (min2 - min1) * (at_min * unique.view(np.int8))
    r_new = np.maximum(chosen - np.int16(beta), 0).astype(np.int16)
    flip = -(sign ^ sigma).astype(np.int16)
    r_new ^= flip
    r_new -= flip
    p_new = q + r_new
    np.clip(p_new, -POSTERIOR_MAX, POSTERIOR_MAX, out=p_new)
    if layers.any_pinned[span_index]:
        p_new[layers.pinned_edges[start:stop]] = PINNED_POSTERIOR

    posterior[gather] = p_new
    messages[start:stop] = r_new
    checks += (hard.sum(axis=0, dtype=np.int8) & 1).sum(axis=0)
    changes += ((p_new < 0) != hard).sum(axis=(0, 1))


def _decode_chunk(code, layers, llr, limit, offsets):
    batch = llr.shape[0]
    channel_hard = llr < 0
    posterior = np.ascontiguousarray(llr.T, dtype=np.int16)
    posterior[layers.pinned] = PINNED_POSTERIOR
    messages = np.zeros((len(code.edges_layer), code.z, batch), dtype=np.int16)

    summaries = [[] for _ in range(batch)]
    final_p = [None] * batch
    converged = [False] * batch
    active = np.arange(batch)
    for iteration in range(1, iteration_count(limit) + 1):
        beta = offset_of(offsets, iteration)
        checks = np.zeros(active.size, dtype=np.int64)
        changes = np.zeros(active.size, dtype=np.int64)
        for span_index in range(code.m):
            _layer(layers, span_index, beta, posterior, messages, checks, changes)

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

    results = []
    for b in range(batch):
        x = (final_p[b] < 0).astype(np.uint8)
        differs = x.astype(bool) != channel_hard[b]
        results.append(SdecResult(
            x=x,
            converged=converged[b],
            iterations=len(summaries[b]),
            final_weight=summaries[b][-1][0],
            summaries=summaries[b],
            corrected=int(differs[code.shorten:].sum()),
            p=final_p[b],
        ))
    return results


def decode_batch(code, llr_batch, limit=None, offsets=None, chunk=BATCH_CHUNK) -> list:
    """Decode B codewords of channel LLRs (B x N, or B x (N - S))."""
    limit = code.soft_iter if limit is None else limit
    offsets = list(code.offsets if offsets is None else offsets)
    if len(offsets) != OFFSET_NUM:
        raise ValueError(f"expected {OFFSET_NUM} offsets")
    layers = _Layers(code)
    llr = np.stack([channel_llr(code, v) for v in llr_batch])
    results = []
    for start in range(0, llr.shape[0], chunk):
        results += _decode_chunk(code, layers, llr[start:start + chunk], limit, offsets)
    return results


def decode(code, llr, limit=None, offsets=None) -> SdecResult:
    return decode_batch(code, [llr], limit, offsets)[0]
