import numpy as np

CRC32C_POLY_REFLECTED = 0x82F63B78


def _make_table():
    table = []
    for byte in range(256):
        value = byte
        for _ in range(8):
            value = (value >> 1) ^ (CRC32C_POLY_REFLECTED if value & 1 else 0)
        table.append(value)
    return table


_TABLE = _make_table()


def crc32c(data: bytes) -> int:
    value = 0xFFFFFFFF
    for byte in data:
        value = _TABLE[(value ^ byte) & 0xFF] ^ (value >> 8)
    return value ^ 0xFFFFFFFF


def bits_to_bytes(bits) -> bytes:
    """Pack bits into bytes, bit 0 of each byte first."""
    bits = np.asarray(bits, dtype=np.uint8)
    if bits.size % 8:
        raise ValueError("bit count is not a multiple of 8")
    return np.packbits(bits, bitorder="little").tobytes()


def int_to_bits(value: int, width: int) -> np.ndarray:
    return np.array([(value >> i) & 1 for i in range(width)], dtype=np.uint8)


def bits_to_int(bits) -> int:
    value = 0
    for i, bit in enumerate(np.asarray(bits, dtype=np.uint8)):
        value |= int(bit) << i
    return value
