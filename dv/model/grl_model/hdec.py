from dataclasses import dataclass

import numpy as np

from .code import to_columns

WRITE_DELAY = 12
EDGES_PER_SLOT = 2


@dataclass
class HdecResult:
    x: np.ndarray
    converged: bool
    iterations: int
    weights: list
    corrected: int

    @property
    def initial_weight(self):
        return self.weights[0]

    @property
    def final_weight(self):
        return self.weights[-1]


class _Schedule:
    """Per-edge gather indices and slot lists of one code."""

    def __init__(self, code):
        z = code.z
        lanes = np.arange(z)
        self.edges = code.edges_col
        self.last = code.col_last()
        self.slots = [list(range(t, min(t + EDGES_PER_SLOT, len(self.edges))))
                      for t in range(0, len(self.edges), EDGES_PER_SLOT)]
        # reads at rot(s_r, Z - a), writes at rot(f_c, a)
        self.read_index = [(lanes - shift) % z for _, _, shift in self.edges]
        self.write_index = [(lanes + shift) % z for _, _, shift in self.edges]
        weights = np.bincount([col for _, col, _ in self.edges], minlength=code.nb)
        # threshold class of each column: weight 2, 3, 4 and more
        self.weight_class = np.minimum(weights, 4) - 2
        pinned = np.zeros(code.n, dtype=bool)
        pinned[:code.shorten] = True
        self.free = ~pinned.reshape(code.nb, z)


def _weight_band(code, weight):
    return sum(1 for bound in code.bounds if weight >= bound)


def _iterate(code, schedule, s, x, y):
    """One iteration on a batch: s (B, M, Z), x and y (B, N_b, Z)."""
    batch = s.shape[0]
    table = np.array(code.thresholds, dtype=np.int16)
    bands = [_weight_band(code, int(w)) for w in s.reshape(batch, -1).sum(axis=1)]
    threshold = table[bands][:, schedule.weight_class]
    u = np.zeros((batch, code.z), dtype=np.int16)
    flips = np.zeros_like(x)
    slot_count = len(schedule.slots)
    for step in range(slot_count + WRITE_DELAY):
        if step < slot_count:
            for e in schedule.slots[step]:
                row, col, _ = schedule.edges[e]
                u += s[:, row, schedule.read_index[e]]
                if schedule.last[e]:
                    energy = u + code.chan_weight * (x[:, col] ^ y[:, col])
                    flip = (energy >= threshold[:, col, None]) & schedule.free[col]
                    flip = flip.astype(np.uint8)
                    x[:, col] ^= flip
                    flips[:, col] = flip
                    u[:] = 0
        if step >= WRITE_DELAY:
            for e in schedule.slots[step - WRITE_DELAY]:
                row, col, _ = schedule.edges[e]
                s[:, row] ^= flips[:, col][:, schedule.write_index[e]]


def decode_batch(code, received) -> list:
    """Decode a batch of received words (each N or N - S bits)."""
    schedule = _Schedule(code)
    y = np.stack([to_columns(code, r) for r in received]).astype(np.uint8)
    y &= schedule.free
    batch = y.shape[0]

    s = np.zeros((batch, code.m, code.z), dtype=np.uint8)
    for e, (row, col, _) in enumerate(schedule.edges):
        s[:, row] ^= y[:, col][:, schedule.write_index[e]]
    x = y.copy()

    weights = [[int(w)] for w in s.reshape(batch, -1).sum(axis=1)]
    active = [b for b in range(batch) if weights[b][0] != 0]
    iterations = [0] * batch
    for iteration in range(1, code.hard_iter + 1):
        if not active:
            break
        sub_s, sub_x = s[active], x[active]
        _iterate(code, schedule, sub_s, sub_x, y[active])
        s[active], x[active] = sub_s, sub_x
        still = []
        for b, w in zip(active, sub_s.reshape(len(active), -1).sum(axis=1)):
            weights[b].append(int(w))
            iterations[b] = iteration
            if w != 0:
                still.append(b)
        active = still

    results = []
    for b in range(batch):
        results.append(HdecResult(
            x=x[b].reshape(-1).copy(),
            converged=weights[b][-1] == 0,
            iterations=iterations[b],
            weights=weights[b],
            corrected=int((x[b] ^ y[b]).sum()),
        ))
    return results


def decode(code, y) -> HdecResult:
    return decode_batch(code, [y])[0]
