# Arithmetic primitives
import zlib

import numpy as np

from tbx_model.fixed import cordic, cordic_lut, crc32, crc32_bitwise, load_prototype, transform16, twiddle_table


def test_crc_matches_zlib():
    rng = np.random.default_rng(1)
    print("CRC-32: bitwise against zlib")
    for length in (0, 1, 4, 48, 624, 9264):
        data = rng.integers(0, 256, length, dtype=np.uint8).tobytes()
        assert crc32_bitwise(data) == zlib.crc32(data) == crc32(data)
    assert crc32_bitwise(b"123456789") == 0xCBF43926


def test_cordic_bound_over_every_angle():
    print("CORDIC: 65,536 angles")
    i_out, q_out = cordic(np.arange(65536))
    assert i_out.min() >= -31 and i_out.max() <= 31
    assert q_out.min() >= -31 and q_out.max() <= 31
    # three iterations leave up to 14 degrees of residual angle
    error = np.angle(np.exp(1j * (np.arctan2(q_out, i_out) - 2 * np.pi * np.arange(65536) / 65536)))
    assert np.max(np.abs(error)) < np.radians(15)
    magnitude = np.hypot(i_out, q_out)
    assert magnitude.min() > 30 and magnitude.max() < 32
    lut_i, lut_q = cordic_lut()
    assert np.array_equal(lut_i, i_out) and np.array_equal(lut_q, q_out)


def test_cordic_hand_values():
    # theta = 0 gives z0 = 0, then (x, y) = (76, 76), (114, 38), (123, 10), rounded to (31, 3)
    i_out, q_out = cordic(np.array([0, 16384, 32768, 49152]))
    assert list(i_out) == [31, -3, -31, 3]
    assert list(q_out) == [3, 31, -3, -31]


def mixed_radix(word, length, steps):
    wq = (word * 65536) // length
    wr = (word * 65536) % length
    q = r = 0
    out = []
    for _ in range(steps):
        out.append(q)
        total = r + wr
        carry = total >= length
        r = total - length if carry else total
        q = (q + wq + carry) & 0xFFFF
    return np.array(out)


def test_mixed_radix_accumulator():
    rng = np.random.default_rng(2)
    cases = [(1024, 1), (1024, 1023), (1040, 517), (65520, 65519), (65520, 12345), (2046, 0)]
    cases += [(length, int(rng.integers(0, length))) for length in (1026, 4000, 65534)]
    for length, word in cases:
        steps = min(2 * length, 20000)
        print(f"accumulator: N = {length}, w' = {word}, {steps} steps")
        k = np.arange(steps)
        exact = ((k * word) % length * 65536) // length
        assert np.array_equal(mixed_radix(word, length, steps), exact)


def test_transform_against_fft():
    rng = np.random.default_rng(3)
    twiddle_table()
    for scale in (100, 8000, 32767):
        zr = rng.integers(-scale, scale + 1, (2000, 16))
        zi = rng.integers(-scale, scale + 1, (2000, 16))
        fr, fi = transform16(zr, zi)
        exact = 16 * np.fft.ifft(zr + 1j * zi, axis=1)
        error = np.abs(fr + 1j * fi - exact)
        # four rounded products per output, each within 0.71 plus the twiddle error
        bound = 4 * (0.71 + 4 * np.sqrt(2) * scale * 2.0 ** -15)
        print(f"transform: inputs to {scale}, worst error {error.max():.2f}, bound {bound:.2f}")
        assert error.max() <= bound


def test_prototype_flatness():
    prototype = load_prototype().astype(np.float64)
    response = np.abs(np.fft.fft(prototype, 2048))
    print(f"prototype: sum {prototype.sum():.0f}")
    assert abs(prototype.sum() / 2 ** 17 - 1) < 0.01
    passband = response[np.r_[0:65, 1984:2048]]
    ripple = 20 * np.log10(passband.max() / passband.min())
    stopband = 20 * np.log10(response[192:1857].max() / response[0])
    print(f"prototype: ripple {ripple:.3f} dB within a quarter channel, stopband {stopband:.1f} dB")
    assert ripple < 0.1
    assert stopband < -60
