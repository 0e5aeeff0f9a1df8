import json
from dataclasses import dataclass, field

import numpy as np

M_MIN, M_MAX = 4, 8
NB_MAX = 80
EDGE_MAX = 256
ROW_WEIGHT_MAX = 79
COL_WEIGHT_MIN, COL_WEIGHT_MAX = 2, 8
OFFSET_NUM = 16


def rot(v, s):
    """rot(v, s)[j] = v[(j + s) mod Z] along the last axis."""
    v = np.asarray(v)
    z = v.shape[-1]
    return np.take(v, (np.arange(z) + s) % z, axis=-1)


@dataclass
class Code:
    name: str
    z: int
    m: int
    nb: int
    shorten: int
    mid: int
    a: int
    edges_layer: list
    edges_col: list
    soft_iter: int = 5
    hard_iter: int = 8
    offsets: list = field(default_factory=lambda: [1] * OFFSET_NUM)
    bounds: list = field(default_factory=lambda: [0, 0, 0])
    # flip threshold per band, then per column weight class (2, 3, 4 and more)
    thresholds: list = field(default_factory=lambda: [[0, 0, 0] for _ in range(4)])
    chan_weight: int = 0
    valid: bool = True
    comment: str = ""
    # lanes of the smaller circulant size; the larger one is twice this, and S counts in it
    half: int = 256

    @property
    def n(self):
        return self.nb * self.z

    @property
    def k(self):
        return (self.nb - self.m) * self.z

    @property
    def info_cols(self):
        return self.nb - self.m

    @property
    def edges(self):
        return len(self.edges_col)

    def base(self):
        """Base matrix, -1 where there is no circulant."""
        base = np.full((self.m, self.nb), -1, dtype=np.int64)
        for row, col, shift in self.edges_col:
            base[row, col] = shift
        return base

    def col_last(self):
        """Last flag of each column-major edge."""
        cols = [col for _, col, _ in self.edges_col]
        return [i == len(cols) - 1 or cols[i + 1] != cols[i] for i in range(len(cols))]

    def layer_last(self):
        rows = [row for row, _, _ in self.edges_layer]
        return [i == len(rows) - 1 or rows[i + 1] != rows[i] for i in range(len(rows))]

    @classmethod
    def from_base(cls, name, z, base, shorten=0, **params):
        base = np.asarray(base, dtype=np.int64)
        m, nb = base.shape
        first_parity = nb - m
        a = int(base[0, first_parity])
        mids = [r for r in range(1, m - 1) if base[r, first_parity] >= 0]
        if len(mids) != 1:
            raise ValueError("first parity column needs exactly one middle row")
        mid = mids[0]

        edges_col = [(int(r), int(c), int(base[r, c]) % z)
                     for c in range(nb) for r in range(m) if base[r, c] >= 0]

        rows_of = [set(np.nonzero(base[:, c] >= 0)[0].tolist()) for c in range(nb)]
        edges_layer = []
        for r in range(m):
            following = (r + 1) % m
            preceding = (r - 1) % m

            def rank(c):
                with_next = following in rows_of[c] and following != r
                with_prev = preceding in rows_of[c] and preceding != r
                if with_next and not with_prev:
                    return 0
                if with_prev and not with_next:
                    return 2
                return 1

            cols = [c for c in range(nb) if base[r, c] >= 0]
            cols.sort(key=lambda c: (rank(c), c))
            edges_layer += [(r, c, int(base[r, c]) % z) for c in cols]

        code = cls(name=name, z=z, m=m, nb=nb, shorten=shorten, mid=mid, a=a % z,
                   edges_layer=edges_layer, edges_col=edges_col, **params)
        code.validate()
        return code

    def validate(self):
        problems = []
        if self.z not in (self.half, 2 * self.half):
            problems.append(f"Z {self.z}")
        if not M_MIN <= self.m <= M_MAX:
            problems.append(f"M {self.m}")
        if not self.m < self.nb <= NB_MAX:
            problems.append(f"N_b {self.nb}")
        if not 1 <= len(self.edges_col) <= EDGE_MAX:
            problems.append(f"{len(self.edges_col)} edges")
        if sorted(self.edges_col) != sorted(self.edges_layer):
            problems.append("edge lists differ")
        if self.edges_col != sorted(self.edges_col, key=lambda e: (e[1], e[0])):
            problems.append("column-major list out of order")
        if [e[0] for e in self.edges_layer] != sorted(e[0] for e in self.edges_layer):
            problems.append("layer list out of order")
        if self.shorten % self.half or not 0 <= self.shorten < self.k - 32:
            problems.append(f"S {self.shorten}")
        if self.shorten // self.half > 255:
            problems.append("S / 256 does not fit")
        base = self.base()
        row_weight = (base >= 0).sum(axis=1)
        col_weight = (base >= 0).sum(axis=0)
        if row_weight.max() > ROW_WEIGHT_MAX:
            problems.append(f"row weight {row_weight.max()}")
        if col_weight.min() < COL_WEIGHT_MIN or col_weight.max() > COL_WEIGHT_MAX:
            problems.append(f"column weights {col_weight.min()}..{col_weight.max()}")
        p = self.nb - self.m
        expected = np.full((self.m, self.m), -1, dtype=np.int64)
        expected[0, 0] = expected[self.m - 1, 0] = self.a
        expected[self.mid, 0] = 0
        for j in range(1, self.m):
            expected[j - 1, j] = expected[j, j] = 0
        if not 0 < self.mid < self.m - 1 or not np.array_equal(base[:, p:], expected):
            problems.append("parity part is not the dual-diagonal form")
        for shift in (e[2] for e in self.edges_col):
            if not 0 <= shift < self.z:
                problems.append(f"shift {shift}")
                break
        if (len(self.offsets) != OFFSET_NUM or len(self.bounds) != 3 or len(self.thresholds) != 4
                or any(len(row) != 3 for row in self.thresholds)):
            problems.append("parameter list lengths")
        if not 1 <= self.hard_iter <= 255 or not 0 <= self.soft_iter <= 255:
            problems.append("iteration limits")
        if not 0 <= self.chan_weight <= 3:
            problems.append("channel weight")
        if any(not 0 <= t <= 15 for row in self.thresholds for t in row):
            problems.append("thresholds")
        if any(not 0 <= b < 8192 for b in self.bounds):
            problems.append("band bounds")
        if any(not 0 <= o <= 7 for o in self.offsets):
            problems.append("offsets")
        if problems:
            raise ValueError(f"code {self.name}: " + ", ".join(problems))

    def to_dict(self):
        return {
            "name": self.name,
            "comment": self.comment,
            "z": self.z,
            "m": self.m,
            "nb": self.nb,
            "shorten": self.shorten,
            "mid": self.mid,
            "a": self.a,
            "soft_iter": self.soft_iter,
            "hard_iter": self.hard_iter,
            "offsets": list(self.offsets),
            "bounds": list(self.bounds),
            "thresholds": [list(row) for row in self.thresholds],
            "chan_weight": self.chan_weight,
            "valid": bool(self.valid),
            "edges_layer": [list(e) for e in self.edges_layer],
            "edges_col": [list(e) for e in self.edges_col],
        }

    @classmethod
    def from_dict(cls, data):
        fields = dict(data)
        fields["edges_layer"] = [tuple(e) for e in fields["edges_layer"]]
        fields["edges_col"] = [tuple(e) for e in fields["edges_col"]]
        code = cls(**fields)
        code.validate()
        return code

    def save(self, path):
        data = self.to_dict()
        edges_layer = data.pop("edges_layer")
        edges_col = data.pop("edges_col")
        lines = ["{"]
        for key, value in data.items():
            lines.append(f"  {json.dumps(key)}: {json.dumps(value)},")
        for key, edges in (("edges_layer", edges_layer), ("edges_col", edges_col)):
            lines.append(f'  "{key}": [')
            lines.append(",\n".join(f"    {json.dumps(e)}" for e in edges))
            lines.append("  ]," if key == "edges_layer" else "  ]")
        lines.append("}")
        with open(path, "w") as handle:
            handle.write("\n".join(lines) + "\n")

    @classmethod
    def load(cls, path):
        with open(path) as handle:
            return cls.from_dict(json.load(handle))


def to_columns(code, bits):
    """N codeword bits (or N - S stored bits) as an N_b x Z array."""
    bits = np.asarray(bits, dtype=np.uint8).reshape(-1)
    if bits.size == code.n - code.shorten:
        bits = np.concatenate([np.zeros(code.shorten, dtype=np.uint8), bits])
    if bits.size != code.n:
        raise ValueError(f"expected {code.n} bits, got {bits.size}")
    return bits.reshape(code.nb, code.z)


def syndrome(code, x):
    """M x Z syndrome of N codeword bits."""
    cols = to_columns(code, x)
    s = np.zeros((code.m, code.z), dtype=np.uint8)
    for row, col, shift in code.edges_col:
        s[row] ^= rot(cols[col], shift)
    return s


def four_cycles(code):
    """Pairs of rows and columns that close a cycle of length four."""
    base = code.base()
    found = []
    for r1 in range(code.m):
        for r2 in range(r1 + 1, code.m):
            both = np.nonzero((base[r1] >= 0) & (base[r2] >= 0))[0]
            diff = (base[r1, both] - base[r2, both]) % code.z
            seen = {}
            for c, d in zip(both.tolist(), diff.tolist()):
                if d in seen:
                    found.append((r1, r2, seen[d], c))
                seen[d] = c
    return found


def three_consecutive(code):
    """Columns present in three cyclically consecutive layers."""
    base = code.base() >= 0
    return [c for c in range(code.nb) for r in range(code.m)
            if base[r, c] and base[(r + 1) % code.m, c] and base[(r + 2) % code.m, c]]
