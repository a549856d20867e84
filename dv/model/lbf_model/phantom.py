import math
from dataclasses import dataclass

import numpy as np

from .geometry import POS_FRAC

ADC_W = 12
ADC_MID = 1 << (ADC_W - 1)
ADC_MAX = (1 << ADC_W) - 1
IDLE_CODE = ADC_MID


@dataclass
class Target:
    x: float  # samples
    z: float
    amplitude: float = 0.5  # fraction of full scale at the element


@dataclass
class Transmit:
    """Plane wave leaving origin along (sin, cos) at t0 samples after the fire."""
    origin_x: float = 0.0
    origin_z: float = 0.0
    sin_theta: float = 0.0
    cos_theta: float = 1.0
    t0: float = 0.0

    @classmethod
    def along(cls, beam, t0_code=0):
        ox, oz = beam.origin
        ux, uz = beam.direction
        return cls(ox, oz, ux, uz, t0_code / (1 << POS_FRAC))

    def arrival(self, x, z):
        return self.t0 + (x - self.origin_x) * self.sin_theta + (z - self.origin_z) * self.cos_theta


def pulse(t, frequency=5e6 / 32e6, cycles=2.0):
    """Gaussian-windowed cosine burst, band-limited to about frequency / cycles."""
    sigma = cycles / (frequency * 2.0 * math.pi) * math.sqrt(2.0)
    return np.exp(-0.5 * (t / sigma) ** 2) * np.cos(2.0 * math.pi * frequency * t)


def pulse_support(frequency=5e6 / 32e6, cycles=2.0):
    return 6.0 * cycles / (frequency * 2.0 * math.pi) * math.sqrt(2.0)


@dataclass
class Chirp:
    """Hann-windowed linear chirp from the arrival on, frequencies in cycles per sample.

    At integer t this is w[t] cos(2 pi phi[t]) with phi the cumulative sum of the
    frequency up to and including t and w = numpy.hanning(length + 2)[1:-1].
    """
    length: int = 512
    start: float = 2e6 / 32e6
    stop: float = 8e6 / 32e6

    def __call__(self, t):
        t = np.asarray(t, dtype=np.float64)
        rate = (self.stop - self.start) / self.length
        phase = 2.0 * math.pi * (self.start * (t + 1.0) + 0.5 * rate * t * (t + 1.0))
        window = 0.5 - 0.5 * np.cos(2.0 * math.pi * (t + 1.0) / (self.length + 1))
        inside = (t > -1.0) & (t < self.length)
        return np.where(inside, window * np.cos(phase), 0.0)

    @property
    def support(self):
        return -1.0, float(self.length)

    def samples(self):
        return self(np.arange(self.length))


def target_on_beam(beam, r, amplitude=0.5):
    ox, oz = beam.origin
    ux, uz = beam.direction
    return Target(ox + r * ux, oz + r * uz, amplitude)


def echoes(array, targets, transmit, num_periods, fire_period=0, noise=0.0, seed=1,
           frequency=5e6 / 32e6, cycles=2.0, waveform=None):
    """Lane values in full-scale units, [period, channel], before the ADC.

    waveform replaces the burst by any callable of the time after the arrival with a
    support (first, last) in samples, such as a Chirp.
    """
    ex, ez = array.position
    signal = np.zeros((num_periods, array.num_elements))
    t = np.arange(num_periods, dtype=np.float64)
    support = pulse_support(frequency, cycles)
    if waveform is None:
        span = (-support, support)
        shape = lambda x: pulse(x, frequency, cycles)  # noqa: E731
    else:
        span = waveform.support
        shape = waveform
    for target in targets:
        receive = np.hypot(target.x - ex, target.z - ez)
        arrival = fire_period + transmit.arrival(target.x, target.z) + receive
        for c in range(array.num_elements):
            lo = max(0, int(arrival[c] + span[0]))
            hi = min(num_periods, int(arrival[c] + span[1]) + 2)
            if lo < hi:
                signal[lo:hi, c] += target.amplitude * shape(t[lo:hi] - arrival[c])
    if noise:
        signal += noise * np.random.default_rng(seed).standard_normal(signal.shape)
    return signal


def adc_codes(signal):
    """Offset-binary 12-bit codes, clipped at the rails."""
    codes = np.round(signal * ADC_MID) + ADC_MID
    return np.clip(codes, 0, ADC_MAX).astype(np.int64)


def random_codes(num_periods, num_channels, seed=1, spread=ADC_MID):
    rng = np.random.default_rng(seed)
    return rng.integers(ADC_MID - spread, ADC_MID + spread, (num_periods, num_channels))


def write_adc(path, codes):
    with open(path, "w") as out:
        for row in codes:
            out.write("".join(f"{int(v):03x}" for v in row))
            out.write("\n")


def read_adc(path):
    rows = []
    with open(path) as source:
        for line in source:
            line = line.strip()
            if line:
                rows.append([int(line[i:i + 3], 16) for i in range(0, len(line), 3)])
    return np.array(rows, dtype=np.int64)
