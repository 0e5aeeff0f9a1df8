from dataclasses import dataclass

from .code import syndrome, to_columns
from .crc import bits_to_int
from .encoder import CRC_BITS, crc_field


@dataclass
class CheckResult:
    weight: int
    syn_zero: bool
    crc_ok: bool

    @property
    def passed(self):
        return self.syn_zero and self.crc_ok


def check(code, x) -> CheckResult:
    bits = to_columns(code, x).reshape(-1)
    weight = int(syndrome(code, bits).sum())
    crc_ok = crc_field(code, bits[:code.k]) == bits_to_int(bits[code.k - CRC_BITS:code.k])
    return CheckResult(weight=weight, syn_zero=weight == 0, crc_ok=bool(crc_ok))
