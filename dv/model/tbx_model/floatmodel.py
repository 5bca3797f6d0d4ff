# Float64 reference chain
import numpy as np

from . import datapath
from .fixed import cordic_lut

SQUARE = 1
SQUARE_LEVEL = 24


def cordic_magnitude():
    lut_i, lut_q = cordic_lut()
    return float(np.mean(np.hypot(lut_i, lut_q)))


def ideal_turns(params, k):
    cycles = (k[:, None].astype(np.float64) * params.word[None, :]) / params.modulus
    return cycles + params.offset[None, :] / 65536.0


def ideal_phase(params, k):
    return 2 * np.pi * ideal_turns(params, k)


def square_signs(params, k):
    """Signs of I and Q of an ideal square tone, split at the quarter turns as theta[15:14] splits them."""
    turns = np.mod(ideal_turns(params, k), 1.0)
    sign_c = np.where((turns >= 0.25) & (turns < 0.75), -1.0, 1.0)
    sign_s = np.where(turns >= 0.5, -1.0, 1.0)
    return sign_c, sign_s


def transform(z):
    # Apply the positive kernel on the last axis
    return 16 * np.fft.ifft(z, axis=-1)


class FloatChain:
    """The datapath of a finished BlockModel without quantization or saturation."""

    def __init__(self, model):
        self.model = model
        self.control = model.control
        scale = 2.0 ** 17 / model.prototype.sum()
        self.prototype = model.prototype.astype(np.float64) * scale
        self.magnitude = cordic_magnitude()

    def run(self):
        control = self.control
        model = self.model
        indices = control.indices

        # Sum ideal tones per channel
        sums = np.zeros((indices, datapath.CHANNELS), dtype=np.complex128)
        for window in control.windows:
            params = control.params[window.params]
            first, last = datapath.window_range(window, indices)
            scale = 2.0 ** (7 - params.shift) * params.enable
            for begin in range(first, last, datapath.CHUNK):
                end = min(begin + datapath.CHUNK, last)
                k = np.arange(begin - window.start, end - window.start)
                if window.excite == SQUARE:
                    sign_c, sign_s = square_signs(params, k)
                    lanes = SQUARE_LEVEL * scale[None, :] * (sign_c + 1j * sign_s)
                else:
                    lanes = self.magnitude * scale[None, :] * np.exp(1j * ideal_phase(params, k))
                sums[begin:end] = lanes.reshape(end - begin, datapath.CHANNELS, -1).sum(axis=2)
        x = sums / 2.0 ** control.headroom_by_index()[:, None]

        # Run the synthesis bank
        sign = datapath.channel_signs(indices)
        v = transform(x * sign) / 4
        padded = np.vstack([np.zeros((16, 16), dtype=np.complex128), v])
        y = np.zeros((indices, 8), dtype=np.complex128)
        for r in range(8):
            for i in range(16):
                tap = r + 8 * i
                y[:, r] += self.prototype[tap] * padded[16 - i:16 - i + indices, tap % 16]
        y = y.reshape(-1) / 2.0 ** 14

        # Add converter output and select
        samples = len(y)
        settings = model.converter
        noise = np.zeros(samples, dtype=np.complex128)
        count = min(samples, len(model.noise[0]))
        noise[:count] = model.noise[0][:count] + 1j * model.noise[1][:count]
        dac = datapath.delayed(y, datapath.DAC_LATENCY + settings["delay"])
        adc = dac.real * settings["gain_re"] / 2.0 ** 14 + 1j * dac.imag * settings["gain_im"] / 2.0 ** 14 + noise
        loop = datapath.delayed(y, datapath.LOOPBACK_LATENCY)
        select = np.repeat(model.fe_control & 3, 8)[:samples]
        front = np.select([select == 0, select == 1], [adc, loop], adc + loop)

        # Run the analysis bank
        pad = np.concatenate([np.zeros(128, dtype=np.complex128), front])
        base = 128 + 8 * np.arange(indices)
        u = np.zeros((indices, 16), dtype=np.complex128)
        for p in range(16):
            for i in range(8):
                u[:, p] += pad[base - p - 16 * i] * self.prototype[p + 16 * i]
        u /= 2.0 ** 15
        self.analysis = sign * transform(u) / 4
        return self

    def demodulate(self, window):
        params = self.control.params[window.params]
        tones = self.control.tones
        channel = np.arange(tones) // (tones // datapath.CHANNELS)
        base = window.start + window.delay - datapath.ANALYSIS_LATENCY
        total = np.zeros(tones, dtype=np.complex128)
        for begin in range(0, window.length, datapath.CHUNK):
            end = min(begin + datapath.CHUNK, window.length)
            k = np.arange(begin, end)
            phase = ideal_phase(params, k)
            s_c = np.where(np.cos(phase) < 0, -1.0, 1.0)
            s_s = np.where(np.sin(phase) < 0, -1.0, 1.0)

            # Take the square tone's own signs in a square window
            if window.excite == SQUARE:
                s_c, s_s = square_signs(params, k)
            y = self.analysis[base + begin:base + end][:, channel]
            total += (s_c * y.real + s_s * y.imag).sum(axis=0) + 1j * (s_c * y.imag - s_s * y.real).sum(axis=0)
        return total
