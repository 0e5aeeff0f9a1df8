"""Sizes of a build, read from the package, and codes carried over to them.

A test code is carried over to a smaller package in two steps.

Lanes: the base matrix is kept, shifts and the parity shift are taken modulo the smaller
circulant size, and the shortened part keeps its count of half columns.

Base matrix: when the code has more rows than M_MAX, row r is folded onto row r mod M_MAX
(a circulant that lands where the column already has one is dropped) and the parity part is
built again in the dual-diagonal form with M_MAX rows, the same parity shift and the middle
row moved into range if it fell outside. The parity part of that form is invertible for any
shift, so the result is a valid code, though a different one. When the code then has more
columns than NB_MAX, more edges than EDGE_MAX, a row heavier than ROW_WEIGHT_MAX or an
information column lighter than two, information columns are removed from the end of the
information part, the last first. Removing information columns is shortening by whole
columns, so the parity part, the shortened leading columns and the order of every other
edge stay as they were. A code within the limits comes back unchanged.
"""
import dataclasses
import pathlib
import re

import numpy as np

from . import code as code_limits
from .code import Code

PACKAGE = pathlib.Path(__file__).resolve().parents[3] / "rtl" / "common" / "grl_pkg.sv"
FULL_HALF = 256
LIMIT_NAMES = ("NB_MAX", "M_MAX", "EDGE_MAX", "ROW_WEIGHT_MAX")
CRC_BITS = 32


def package_constant(name, path=PACKAGE):
    text = pathlib.Path(path).read_text()
    found = re.findall(rf"localparam\s+int\s+unsigned\s+{name}\s*=\s*(\d+)\s*;", text)
    if len(found) != 1:
        raise ValueError(f"{name} is defined {len(found)} times in {path}")
    return int(found[0])


def lanes(path=PACKAGE):
    """Z_MAX and Z_HALF of the package, checked against each other and SHIFT_W."""
    z_max = package_constant("Z_MAX", path)
    z_half = package_constant("Z_HALF", path)
    shift_w = package_constant("SHIFT_W", path)
    if z_max != 2 * z_half or 1 << shift_w != z_max:
        raise ValueError(f"package sizes disagree: Z_MAX {z_max}, Z_HALF {z_half}, "
                         f"SHIFT_W {shift_w}")
    return z_max, z_half


def limits(path=PACKAGE):
    """Base-matrix limits of the package, checked against their index widths."""
    found = {name: package_constant(name, path) for name in LIMIT_NAMES}
    # the record holds the column count in COL_W bits, so COL_W holds NB_MAX itself
    widths = {
        "COL_W": found["NB_MAX"],
        "ROW_W": found["M_MAX"] - 1,
        "M_ROWS_W": found["M_MAX"],
        "EDGE_IDX_W": found["EDGE_MAX"] - 1,
        "EDGE_CNT_W": found["EDGE_MAX"],
    }
    for name, largest in widths.items():
        if largest >> package_constant(name, path):
            raise ValueError(f"{name} {package_constant(name, path)} does not hold {largest}")
    if found["M_MAX"] < code_limits.M_MIN:
        raise ValueError(f"M_MAX {found['M_MAX']} is below the smallest code, {code_limits.M_MIN} rows")
    return found


def _lanes_reduced(code, half):
    if half == code.half:
        return code
    units = code.shorten // code.half
    z = 2 * half if code.z == 2 * code.half else half
    fields = code.to_dict()
    fields.update(
        z=z,
        a=code.a % z,
        shorten=units * half,
        half=half,
        edges_layer=[(r, c, s % z) for r, c, s in code.edges_layer],
        edges_col=[(r, c, s % z) for r, c, s in code.edges_col],
    )
    return Code(**fields)


def _folded_base(code, m_max):
    """The base matrix with its rows folded onto M_MAX rows and a new dual-diagonal parity part."""
    info = code.info_cols
    base = np.full((m_max, info + m_max), -1, dtype=np.int64)
    for row, col, shift in code.edges_col:
        if col < info and base[row % m_max, col] < 0:
            base[row % m_max, col] = shift
    mid = code.mid if code.mid < m_max - 1 else m_max // 2
    base[0, info] = base[m_max - 1, info] = code.a
    base[mid, info] = 0
    for j in range(1, m_max):
        base[j - 1, info + j] = base[j, info + j] = 0
    return base


def _fits(base, found):
    """Whether a base matrix (True where a circulant is) is within the limits."""
    m, nb = base.shape
    info_weight = base[:, :nb - m].sum(axis=0)
    return (nb <= found["NB_MAX"] and base.sum() <= found["EDGE_MAX"]
            and base.sum(axis=1).max() <= found["ROW_WEIGHT_MAX"]
            and info_weight.min() >= code_limits.COL_WEIGHT_MIN)


def _removed_columns(base, found):
    """Information columns to remove, too light ones first, then the last ones."""
    m, nb = base.shape
    removed = {c for c in range(nb - m) if base[:, c].sum() < code_limits.COL_WEIGHT_MIN}
    for col in reversed(range(nb - m)):
        if _fits(np.delete(base, sorted(removed), axis=1), found):
            break
        removed.add(col)
    return removed


def fitted(code, found):
    """The code cut to the base-matrix limits in found (see the module's description)."""
    if code.m > found["M_MAX"]:
        base = _folded_base(code, found["M_MAX"])
        base = np.delete(base, sorted(_removed_columns(base >= 0, found)), axis=1)
        fields = code.to_dict()
        for name in ("name", "z", "m", "nb", "shorten", "mid", "a", "edges_layer", "edges_col"):
            fields.pop(name)
        result = Code.from_base(code.name, code.z, base, shorten=code.shorten, half=code.half,
                                **fields)
    elif _fits(code.base() >= 0, found):
        return code
    else:
        removed = _removed_columns(code.base() >= 0, found)
        kept = [c for c in range(code.nb) if c not in removed]
        number = {c: i for i, c in enumerate(kept)}

        def edges(found_edges):
            return [(r, number[c], s) for r, c, s in found_edges if c not in removed]

        result = dataclasses.replace(code, nb=len(kept), edges_layer=edges(code.edges_layer),
                                     edges_col=edges(code.edges_col))
    if not _fits(result.base() >= 0, found) or not 0 <= result.shorten < result.k - CRC_BITS:
        raise ValueError(f"code {code.name} does not fit {found}")
    return result


def reduced(code, half, found=None):
    """The code at circulant sizes half and 2 half and within the base-matrix limits.

    The limits are those of the package unless given. At the full size and limits the code
    comes back unchanged.
    """
    found = limits() if found is None else found
    result = fitted(_lanes_reduced(code, half), found)
    if result is code:
        return code
    result.validate()
    return result


def load(path, half=None):
    """A code file at the package sizes (or at the given half size)."""
    code = Code.load(path)
    return reduced(code, lanes()[1] if half is None else half)
