# Number formats

import numpy as np

F32_MIN_NORMAL = 2.0 ** -126


def f32(value):
    return np.float32(value)


def f32_bits(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def bits_f32(bits):
    return np.array(bits & 0xFFFFFFFF, dtype=np.uint32).view(np.float32)[()]


def parse_f32(text):
    # Accept numbers, names of special values and raw bit patterns
    if isinstance(text, (int, float)) and not isinstance(text, bool):
        return f32_bits(np.float32(text))
    name = str(text).strip().lower()
    if name.startswith("bits:"):
        return int(name[5:], 0) & 0xFFFFFFFF
    if name in ("nan", "+nan"):
        return 0x7FC00000
    if name in ("inf", "+inf"):
        return 0x7F800000
    if name == "-inf":
        return 0xFF800000
    if name.startswith("2^"):
        return f32_bits(np.float32(2.0 ** float(name[2:])))
    if name.startswith("-2^"):
        return f32_bits(np.float32(-(2.0 ** float(name[3:]))))
    return f32_bits(np.float32(float(name)))


def bf16_round(values):
    """Round float64 values once to BF16, nearest even, with subnormals."""
    x = np.asarray(values, dtype=np.float64)
    magnitude = np.abs(x)
    _, exponent = np.frexp(magnitude)
    quantum_exp = np.maximum(exponent - 1, -126) - 7
    rounded = np.ldexp(np.rint(np.ldexp(magnitude, -quantum_exp)), quantum_exp)
    rounded = np.where(rounded >= 2.0 ** 128, np.inf, rounded)
    return np.copysign(rounded, x)


def bf16_bits(values):
    rounded = bf16_round(values).astype(np.float32)
    return (rounded.view(np.uint32) >> 16).astype(np.uint16)


def bf16_value(bits):
    wide = np.asarray(bits, dtype=np.uint32) << 16
    return wide.view(np.float32).astype(np.float64)


def bf16_ulp(reference):
    """Spacing of BF16 at the magnitude of each reference value."""
    magnitude = np.abs(np.asarray(reference, dtype=np.float64))
    _, exponent = np.frexp(magnitude)
    exponent = np.where(magnitude == 0, -126, exponent - 1)
    return np.ldexp(1.0, np.maximum(exponent, -126) - 7)


def round_half_even(values):
    return np.rint(np.asarray(values, dtype=np.float64))
