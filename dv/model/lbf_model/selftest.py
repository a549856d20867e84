import math
import zlib

import numpy as np

from . import backend, frontend, line, packets
from .bank import Bank, entry_words
from .geometry import DIR_FRAC

# TEST LINE
NUM_SAMPLES = 256
DECIMATION_CODE = 3  # by 8, M = 32
LATENCY = 512
SIN_THETA = (-28107284, -9370046, 9370046, 28107284)
COS_THETA = (1073373879, 1073700939, 1073700939, 1073373879)
STEER_DEGREES = (-1.5, -0.5, 0.5, 1.5)
GROUP = 16  # channels that share the 16 element positions
PITCH = 48  # 1/16 sample
START_DEPTH = 32
APERTURE_SLOPE = 0x4000  # u2.14, F# 0.5
WINDOW = tuple(0x8000 - 0x0200 * (k * k // 256) for k in range(64))  # 1.0 to 0x6200 at the edge
GAIN = tuple(0x0B00 + 0x0200 * k for k in range(64))  # u4.12, 0.6875 + 0.125 k
NCO_STEP = 0x0763
OUTPUT_SHIFT = 0
IQ_BITS = 16
LARGE = 1 << 14  # least peak magnitude of I and of Q on every beam
CEILING = 28000  # every I and Q magnitude stays below

# SYNTHETIC ECHO
LEAD_IN = 16  # injected periods before F
LAST = 767  # last injected period after F
TARGET_X = 1
TARGET_Z = 40
PULSE = (-400, 900, 1800, 900, -400)
LEVEL_FACTOR = (0, 1, 1, -2, 1, -1, 1, -1)  # lanes 16 j to 16 j + 15 carry factor j
ARRIVAL = (101, 97, 92, 89, 86, 83, 81, 80, 80, 81, 82, 85, 88, 91, 95, 99)  # A_c as listed


def direction_codes():
    """sin and cos of the steering angles as s1.30 codes, rounded to nearest."""
    scale = 1 << DIR_FRAC
    sin = tuple(math.floor(math.sin(math.radians(a)) * scale + 0.5) for a in STEER_DEGREES)
    cos = tuple(math.floor(math.cos(math.radians(a)) * scale + 0.5) for a in STEER_DEGREES)
    return sin, cos


def bank(num_channels):
    """The built-in bank as the model sees it: one scan entry, the element pitch, the
    aperture slope and window, the unit spectrum and the back-end constants."""
    beams = [(0, SIN_THETA[b], COS_THETA[b]) for b in range(4)]
    words = entry_words(NUM_SAMPLES, decimation=DECIMATION_CODE, partitions=1, discard=0,
                        t0=0, latency=LATENCY, beams=beams)
    elements = [(PITCH * (2 * (c % GROUP) - 15)) & 0xFFFF for c in range(num_channels)]
    return Bank(num_channels, scan=[words], elements=elements, apodization=list(WINDOW),
                start_depth=START_DEPTH, aperture_slope=APERTURE_SLOPE, gain=list(GAIN),
                nco_step=NCO_STEP, output_shift=OUTPUT_SHIFT, spectra=backend.unit_spectra())


def arrivals():
    """A_c = round(40 + sqrt((3 (2 c - 15) - 1)^2 + 40^2)) for lanes 0 to 15."""
    return [math.floor(TARGET_Z + math.hypot(3 * (2 * c - 15) - TARGET_X, TARGET_Z) + 0.5)
            for c in range(GROUP)]


def echo(num_channels):
    """Injected samples [k, channel] for periods F - 16 to F + 767 (row k is F - 16 + k)."""
    rows = LEAD_IN + LAST + 1
    samples = np.zeros((rows, num_channels), dtype=np.int64)
    for c in range(min(GROUP, num_channels)):
        for i, value in enumerate(PULSE):
            samples[LEAD_IN + arrivals()[c] - 2 + i, c] = value
    for c in range(GROUP, num_channels):
        level = 341 if (c >> 1) & 1 else 682
        samples[:, c] = LEVEL_FACTOR[c // GROUP] * (level if c % 2 == 0 else -level)
    return samples


def stuck_echo(num_channels, lane, bit, value):
    """The echo with one bit of one lane held at value in every injected period."""
    samples = echo(num_channels) & 0xFFF
    samples[:, lane] = (samples[:, lane] & ~(1 << bit)) | (value << bit)
    return np.where(samples >= 0x800, samples - 0x1000, samples)


def test_line(num_channels, samples=None):
    """Model result of the test line: the line expectation and the beats the packer forms.

    samples replaces the injected echo, for a faulty lane."""
    selftest_bank = bank(num_channels)
    samples = echo(num_channels) if samples is None else samples
    expect = line.run_line(selftest_bank, 0, samples, LEAD_IN)
    entry = selftest_bank.entry(0)
    status = packets.STATUS_TRK_FAULT * expect.trk_fault \
        | packets.STATUS_SATURATION * expect.saturation
    beats = packets.encode(0, 0, entry, expect.iq, status=status, masked=expect.masked,
                           dropped_before=0, fire_period=0)
    return expect, beats


def range_faults(iq):
    """Where the payload misses the output range of the test line: in every beam I and Q
    each toggle all 16 bits and peak at 2^14 or more, nothing reaches the ceiling, and
    the largest sample of a beam has I and Q both negative."""
    faults = []
    mask = (1 << IQ_BITS) - 1
    for beam in range(iq.shape[1]):
        largest = int(np.argmax(np.abs(iq[:, beam])))
        for name, part in (("I", iq[:, beam].real), ("Q", iq[:, beam].imag)):
            codes = part.astype(np.int64)
            ones = np.bitwise_or.reduce(codes & mask)
            zeros = np.bitwise_or.reduce(~codes & mask)
            if ones & zeros != mask:
                faults.append(f"beam {beam} {name}: bits {mask & ~(ones & zeros):04x} never toggle")
            if np.abs(codes).max() < LARGE:
                faults.append(f"beam {beam} {name}: peak {np.abs(codes).max()} below {LARGE}")
            if np.abs(codes).max() >= CEILING:
                faults.append(f"beam {beam} {name}: {np.abs(codes).max()} reaches {CEILING}")
            if codes[largest] >= 0:
                faults.append(f"beam {beam} {name}: {codes[largest]} in the largest sample")
    return faults


def signature(beats):
    """CRC-32 of the beats, each as eight bytes with the least significant byte first."""
    data = b"".join((beat & (1 << 64) - 1).to_bytes(8, "little") for beat in beats)
    return zlib.crc32(data) & 0xFFFFFFFF
