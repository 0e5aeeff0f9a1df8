import numpy as np

from .code import rot
from .crc import bits_to_bytes, crc32c, int_to_bits

CRC_BITS = 32


def crc_field(code, info_bits) -> int:
    """CRC-32C of information bits S to K - 33."""
    info_bits = np.asarray(info_bits, dtype=np.uint8).reshape(-1)
    return crc32c(bits_to_bytes(info_bits[code.shorten:code.k - CRC_BITS]))


def payload_bits_count(code) -> int:
    return code.k - code.shorten - CRC_BITS


def parity(code, info_bits) -> np.ndarray:
    """Parity columns (M x Z) by dual-diagonal back-substitution."""
    z, m = code.z, code.m
    info = np.asarray(info_bits, dtype=np.uint8).reshape(code.info_cols, z)
    acc = np.zeros((m, z), dtype=np.uint8)
    for row, col, shift in code.edges_col:
        if col < code.info_cols:
            acc[row] ^= rot(info[col], shift)

    p = np.zeros((m, z), dtype=np.uint8)
    p[0] = np.bitwise_xor.reduce(acc, axis=0)
    p0_rot = rot(p[0], code.a)
    if m > 1:
        p[1] = acc[0] ^ p0_rot
    for j in range(1, m - 1):
        p[j + 1] = acc[j] ^ p[j] ^ (p[0] if j == code.mid else 0)
    return p


def encode(code, payload_bits) -> np.ndarray:
    payload = np.asarray(payload_bits, dtype=np.uint8).reshape(-1)
    if payload.size != payload_bits_count(code):
        raise ValueError(f"expected {payload_bits_count(code)} payload bits, got {payload.size}")
    info = np.zeros(code.k, dtype=np.uint8)
    info[code.shorten:code.k - CRC_BITS] = payload
    info[code.k - CRC_BITS:] = int_to_bits(crc_field(code, info), CRC_BITS)
    return np.concatenate([info, parity(code, info).reshape(-1)])


def random_codeword(code, rng) -> np.ndarray:
    return encode(code, rng.integers(0, 2, payload_bits_count(code), dtype=np.uint8))
