"""Lane counts of a build, read from the package, and codes carried over to them."""
import pathlib
import re

from .code import Code

PACKAGE = pathlib.Path(__file__).resolve().parents[3] / "rtl" / "common" / "grl_pkg.sv"
FULL_HALF = 256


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


def reduced(code, half):
    """The code with the same base matrix at circulant sizes half and 2 half.

    Shifts and the parity shift are taken modulo the new size, and the shortened part keeps its
    count of half columns. At the full size the code comes back unchanged.
    """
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
    result = Code(**fields)
    result.validate()
    return result


def load(path, half=None):
    """A code file at the package sizes (or at the given half size)."""
    code = Code.load(path)
    return reduced(code, lanes()[1] if half is None else half)
