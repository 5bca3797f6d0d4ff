# Fixed-point primitives
import os
import zlib

import numpy as np

PROTOTYPE_PATH = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "prototype.txt")

CORDIC_ANGLES = (8192, 4836, 2555)
TWIDDLES = ((16384, 0), (15137, 6270), (11585, 11585), (6270, 15137), (0, 16384),
            (-6270, 15137), (-11585, 11585), (-15137, 6270), (-16384, 0), (-15137, -6270))


def rnd(a, k):
    if k == 0:
        return a
    return (a + (1 << (k - 1))) >> k


def sat(a, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    if isinstance(a, np.ndarray):
        return np.clip(a, low, high)
    return min(max(a, low), high)


def saturates(a, bits):
    return (a < -(1 << (bits - 1))) | (a > (1 << (bits - 1)) - 1)


def load_prototype(path=PROTOTYPE_PATH):
    values = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                values.append(int(line))
    if len(values) != 128:
        raise ValueError(f"{path}: expected 128 coefficients, found {len(values)}")
    return np.array(values, dtype=np.int64)


def twiddle_table():
    # Check the rounded table against its definition
    for k, (real, imag) in enumerate(TWIDDLES):
        angle = 2 * np.pi * k / 16
        assert real == int(np.round(16384 * np.cos(angle))) and imag == int(np.round(16384 * np.sin(angle)))
    return TWIDDLES


# Rotate by CORDIC
def cordic(theta):
    theta = np.asarray(theta, dtype=np.int64)
    u = (theta + 8192) & 0xFFFF
    quadrant = u >> 14
    z = (u & 0x3FFF) - 8192
    x = np.full_like(z, 76)
    y = np.zeros_like(z)
    for i, angle in enumerate(CORDIC_ANGLES):
        positive = z >= 0
        x_next = np.where(positive, x - (y >> i), x + (y >> i))
        y_next = np.where(positive, y + (x >> i), y - (x >> i))
        z = np.where(positive, z - angle, z + angle)
        x, y = x_next, y_next
        assert np.all(np.abs(x) < 256) and np.all(np.abs(y) < 256)
        assert np.all((z >= -16384) & (z < 16384))
    xr = rnd(x, 2)
    yr = rnd(y, 2)
    i_out = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [xr, -yr, -xr], yr)
    q_out = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [yr, xr, -yr], -xr)
    return i_out, q_out


_LUT = None


def cordic_lut():
    global _LUT
    if _LUT is None:
        i_out, q_out = cordic(np.arange(65536))
        _LUT = (i_out.astype(np.int64), q_out.astype(np.int64))
    return _LUT


# Multiply by j^n
def rotate_quarter(real, imag, n):
    n %= 4
    if n == 0:
        return real, imag
    if n == 1:
        return -imag, real
    if n == 2:
        return -real, -imag
    return imag, -real


def transform16(zr, zi):
    """Bit-exact 16-point transform with positive kernel over the last axis."""
    shape = zr.shape
    a_re = {}
    a_im = {}
    for b in range(4):
        for s in range(4):
            acc_re = np.zeros(shape[:-1], dtype=np.int64)
            acc_im = np.zeros(shape[:-1], dtype=np.int64)
            for a in range(4):
                r, i = rotate_quarter(zr[..., 4 * a + b], zi[..., 4 * a + b], a * s)
                acc_re = acc_re + r
                acc_im = acc_im + i
            tr, ti = TWIDDLES[b * s]
            a_re[b, s] = rnd(acc_re * tr - acc_im * ti, 14)
            a_im[b, s] = rnd(acc_re * ti + acc_im * tr, 14)
    fr = np.zeros(shape, dtype=np.int64)
    fi = np.zeros(shape, dtype=np.int64)
    for s in range(4):
        for t in range(4):
            for b in range(4):
                r, i = rotate_quarter(a_re[b, s], a_im[b, s], b * t)
                fr[..., s + 4 * t] += r
                fi[..., s + 4 * t] += i
    return fr, fi


# Compute CRC-32 bit by bit
def crc32_bitwise(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def crc32(data):
    return zlib.crc32(bytes(data)) & 0xFFFFFFFF
