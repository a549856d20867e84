import math
from dataclasses import dataclass

import numpy as np

NUM_BEAMS = 4
WINDOW_LEN = 8
TAPS = 4
PHASES = 16
FE_LEAD = 8
BUF_DEPTH = 1024
SUM_W = 24
WRAP_W = 28  # tracker word width
DIR_W = 32  # s1.30 direction codes
PROJECTION_SHIFT = 22
UNIT_NORM = 1 << 60  # s^2 + k^2 of a unit direction
UNIT_TOLERANCE = 1 << 33
ROOT_LIMIT = 1 << 17  # largest Q of a legal path
APERTURE_DIR_SHIFT = 10  # the aperture unit reads the codes as 2^-20


def signed(value, width):
    value = np.asarray(value, dtype=np.int64) & ((1 << width) - 1)
    return np.where(value >= (1 << (width - 1)), value - (1 << width), value)


def wrap(value):
    return signed(value, WRAP_W)


def isqrt(value):
    """Integer square root of a non-negative int64 array (largest y with y * y <= value)."""
    value = np.maximum(np.asarray(value, dtype=np.int64), 0)
    root = np.floor(np.sqrt(value.astype(np.float64))).astype(np.int64)
    for _ in range(2):
        root = np.where(root * root > value, root - 1, root)
        root = np.where((root + 1) * (root + 1) <= value, root + 1, root)
    return root


# PROGRAMMED CONFIGURATION
@dataclass
class Entry:
    num_samples: int
    decimation: int
    partitions: int
    discard: int
    t0: int  # s11.4 code
    latency: int
    origin_x: np.ndarray  # [beam] s11.4 codes
    origin_z: np.ndarray
    sin_theta: np.ndarray  # [beam] s1.30 codes
    cos_theta: np.ndarray


def decode_entry(words):
    word0, word1 = int(words[0]), int(words[1])
    beams = [[int(words[2 + 3 * b + k]) for k in range(3)] for b in range(NUM_BEAMS)]
    return Entry(num_samples=word0 & 0x3FFF,
                 decimation=(word0 >> 14) & 3,
                 partitions=((word0 >> 16) & 3) + 1,
                 discard=(word0 >> 18) & 0x1FF,
                 t0=int(signed(word1, 16)),
                 latency=(word1 >> 16) & 0x3FF,
                 origin_x=signed([b[0] for b in beams], 16),
                 origin_z=signed([b[0] >> 16 for b in beams], 16),
                 sin_theta=signed([b[1] for b in beams], DIR_W),
                 cos_theta=signed([b[2] for b in beams], DIR_W))


def decode_elements(words):
    words = np.asarray([int(w) for w in words], dtype=np.int64)
    return signed(words, 16), signed(words >> 16, 16)


# DELAY GENERATOR
@dataclass
class Delays:
    q: np.ndarray  # [channel, beam, n] applied delay, 1/16 sample after the fire
    fault: np.ndarray  # [channel, beam, n] tracking fault, sticky
    first_fault: np.ndarray  # [n] some channel-beam faults for the first time
    m: np.ndarray  # [channel, n] base midpoint, base = F - 3 + m
    offset: np.ndarray  # [channel, beam, n] first tap relative to the base
    phase: np.ndarray
    mute: np.ndarray  # [channel, beam, n] window or fault mute


def unit_directions(entry):
    """Beams whose codes pass the unit-direction check abs(s^2 + k^2 - 2^60) <= 2^33."""
    norm = [int(s) * int(s) + int(k) * int(k) - UNIT_NORM
            for s, k in zip(entry.sin_theta, entry.cos_theta)]
    return np.array([abs(m) <= UNIT_TOLERANCE for m in norm], dtype=bool)


def line_constants(elem_x, elem_z, entry):
    dx = entry.origin_x[None, :] - elem_x[:, None]
    dz = entry.origin_z[None, :] - elem_z[:, None]
    w = entry.sin_theta[None, :] * dx + entry.cos_theta[None, :] * dz
    projection = (w + (1 << (PROJECTION_SHIFT - 1))) >> PROJECTION_SHIFT
    return dx, dz, projection


def z_of(dx, dz, projection, twice_depth):
    return 16 * (dx * dx + dz * dz) + projection * twice_depth + 1024 * twice_depth * twice_depth


def exact_q(elem_x, elem_z, entry, start_depth):
    """Closed-form q(n) = T + 8 R + floor((isqrt(Z) + 2) / 4), [channel, beam, n]."""
    dx, dz, projection = line_constants(elem_x, elem_z, entry)
    twice_depth = start_depth + np.arange(entry.num_samples, dtype=np.int64)
    z = z_of(dx[..., None], dz[..., None], projection[..., None], twice_depth[None, None, :])
    return entry.t0 + 8 * twice_depth[None, None, :] + ((isqrt(z) + 2) >> 2)


def track(elem_x, elem_z, entry, start_depth):
    """Tracker of the delay generator, step by step, with its candidate limits.

    A faulted channel-beam holds the state of its last good sample, so its q stays put.
    """
    dx, dz, projection = line_constants(elem_x, elem_z, entry)
    num = entry.num_samples
    shape = dx.shape

    # START STATE
    z0 = z_of(dx, dz, projection, start_depth)
    z1 = z_of(dx, dz, projection, start_depth + 1)
    q_root = (isqrt(z0) + 2) >> 2
    step = ((isqrt(z1) + 2) >> 2) - q_root
    fault = (step < -8) | (step > 8) | (q_root > ROOT_LIMIT)
    step = np.clip(step, -8, 8)
    residual = wrap(z0 - 16 * q_root * q_root)

    # Beams that are not unit directions start from zero, faulted
    unit = np.broadcast_to(unit_directions(entry)[None, :], shape)
    q_root = np.where(unit, q_root, 0)
    step = np.where(unit, step, 0)
    residual = np.where(unit, residual, 0)
    fault = fault | ~unit

    q_state = entry.t0 + 8 * start_depth + q_root
    q = np.zeros(shape + (num,), dtype=np.int64)
    faults = np.zeros(shape + (num,), dtype=bool)
    q[..., 0] = q_state
    faults[..., 0] = fault
    first_fault = np.zeros(num, dtype=bool)
    first_fault[0] = fault.any()

    # STEPS
    j_values = np.arange(-2, 3)
    for n in range(num - 1):
        twice_depth = start_depth + n
        k_term = 2048 * twice_depth + 1024
        predicted = q_root + step
        d = wrap(residual + projection + k_term - 16 * step * (2 * q_root + step))
        j_low = np.maximum(-2, -8 - step)
        j_high = np.minimum(2, 8 - step)
        threshold = (16 * predicted[..., None] * (2 * j_values - 1)
                     + 4 * (2 * j_values - 1) ** 2)
        bracket = np.sum(d[..., None] >= threshold, axis=-1) - 3  # T_j <= d, j = -2 to 2
        upper_low = 16 * predicted * (2 * j_low - 1) + 4 * (2 * j_low - 1) ** 2
        upper_high = 16 * predicted * (2 * j_high + 1) + 4 * (2 * j_high + 1) ** 2
        below = d < upper_low
        above = d >= upper_high
        j = np.clip(bracket, j_low, j_high)
        j = np.where(below, j_low, np.where(above, j_high, j))
        beyond = predicted + j > ROOT_LIMIT
        new_fault = (below | above | beyond) & ~fault
        fault = fault | new_fault
        first_fault[n + 1] = new_fault.any()

        # Only good steps write the state
        good = ~fault
        q_state = np.where(good, entry.t0 + 8 * (twice_depth + 1) + predicted + j, q_state)
        residual = np.where(good, wrap(d - 32 * j * predicted - 16 * j * j), residual)
        q_root = np.where(good, predicted + j, q_root)
        step = np.where(good, step + j, step)
        q[..., n + 1] = q_state
        faults[..., n + 1] = fault

    return q, faults, first_fault


def window_rule(q, fault):
    """Window base midpoint m [channel, n] over the live beams, with its slew limit, and
    the offset, phase and mute of every channel-beam."""
    tap = q >> 4
    phase = q & 15
    live = ~fault
    none_live = ~live.any(axis=1)
    large = np.iinfo(np.int64).max
    low = np.where(live, tap, large).min(axis=1)
    high = np.where(live, tap, -large).max(axis=1)
    m_live = (low + high) >> 1
    m_all = (tap.min(axis=1) + tap.max(axis=1)) >> 1
    m = np.empty_like(m_live)
    m[:, 0] = np.where(none_live[:, 0], m_all[:, 0], m_live[:, 0])
    for n in range(1, q.shape[2]):
        advance = none_live[:, n] | (m_live[:, n] > m[:, n - 1])
        m[:, n] = m[:, n - 1] + advance
    offset = tap + 2 - m[:, None, :]
    mute = (offset < 0) | (offset > 4) | fault
    return m, offset, phase, mute


def delays(elem_x, elem_z, entry, start_depth):
    q, fault, first_fault = track(elem_x, elem_z, entry, start_depth)
    m, offset, phase, mute = window_rule(q, fault)
    return Delays(q, fault, first_fault, m, offset, phase, mute)


# CHANNEL BUFFER
def window_miss(m, latency, fire_period):
    """Miss of each channel window, [channel, n], from the readable-position rule."""
    n = np.arange(m.shape[1], dtype=np.int64)
    period = fire_period + latency - FE_LEAD + n  # base presented in this period
    distance = latency - FE_LEAD + n[None, :] - (m - 3)
    readable = np.minimum(period, BUF_DEPTH)[None, :]
    return (distance < 16) | (distance > readable)


# INGEST
def ingest(codes, offsets=None, dead_mask=0):
    """Signed lane samples from offset-binary codes, [period, channel]."""
    codes = np.asarray(codes, dtype=np.int64)
    value = codes - 2048
    if offsets is not None:
        value = value - np.asarray(offsets, dtype=np.int64)[None, :]
    value = np.clip(value, -2048, 2047)
    dead = np.array([(dead_mask >> c) & 1 for c in range(codes.shape[1])], dtype=bool)
    value[:, dead] = 0
    return value


# APERTURE AND APODIZATION
def aperture(elem_x, elem_z, entry, start_depth, aperture_slope):
    """Inside flag and window index, [channel, beam, n]."""
    dx = elem_x[:, None] - entry.origin_x[None, :]
    dz = elem_z[:, None] - entry.origin_z[None, :]
    sin_theta = entry.sin_theta >> APERTURE_DIR_SHIFT
    cos_theta = entry.cos_theta >> APERTURE_DIR_SHIFT
    distance = cos_theta[None, :] * dx - sin_theta[None, :] * dz
    h = (np.abs(distance) + (1 << 8)) >> 9
    half_width = (start_depth + np.arange(entry.num_samples, dtype=np.int64)) * aperture_slope
    h = h[..., None]
    half_width = half_width[None, None, :]
    inside = h <= half_width
    index = np.where(half_width > 0, np.minimum(63, (64 * h) // np.maximum(half_width, 1)), 63)
    return inside, index


def refreshed_weight(table, active, index):
    """Weights [channel, beam, n] under the staggered refresh of the aperture unit.

    A channel-beam re-reads the table in sample 0 and in every sample n with
    n mod 4 = 2 (c mod 2) + floor(b / 2), and holds the weight in between. After it enters
    the aperture it uses the edge entry T[63] until its first refresh inside.
    """
    channels, beams, num = active.shape
    phase = 2 * (np.arange(channels)[:, None] % 2) + np.arange(beams)[None, :] // 2
    n = np.arange(num)[None, None, :]
    phase = phase[..., None]
    last = np.where(n >= phase, n - (n - phase) % 4, 0)
    held_active = np.take_along_axis(active, last, axis=2)
    held_index = np.take_along_axis(index, last, axis=2)
    inside_weight = np.where(held_active, table[held_index], table[63])
    return np.where(active, inside_weight, 0)


# INTERPOLATE AND SUM
def _lagrange_row(phase):
    from fractions import Fraction
    taps = (-1, 0, 1, 2)
    mu = Fraction(phase, PHASES)
    row = []
    for k in range(TAPS):
        value = Fraction(1)
        for j in range(TAPS):
            if j != k:
                value *= (mu - taps[j]) / (taps[k] - taps[j])
        row.append(math.floor(value * (1 << 14) + Fraction(1, 2)))
    largest = max(range(TAPS), key=lambda k: abs(row[k]))
    row[largest] += (1 << 14) - sum(row)
    return row


INTERP_COEF = np.array([_lagrange_row(p) for p in range(PHASES)], dtype=np.int64)


def interpolate(windows, offset, phase):
    """Y, y of every channel-beam from taps x[o + k], k = 0 to 3."""
    total = np.zeros(offset.shape, dtype=np.int64)
    for k in range(TAPS):
        position = np.clip(offset + k, 0, WINDOW_LEN - 1)
        taps = np.take_along_axis(windows, position, axis=1)
        total += taps * INTERP_COEF[phase, k]
    return (total + (1 << 10)) >> 11


def beam_sums(contributions):
    total = contributions.sum(axis=0)
    return np.clip((total + 4) >> 3, -(1 << (SUM_W - 1)), (1 << (SUM_W - 1)) - 1)


# LINE
@dataclass
class LineResult:
    sums: np.ndarray  # [n, beam] signed 24-bit values
    masked: int
    trk_fault: bool
    delays: Delays
    miss: np.ndarray  # [channel, n]
    active: np.ndarray  # [channel, beam, n]
    weight: np.ndarray  # [channel, beam, n]


def run_line(bank, line, samples, fire_row, fire_period=1 << 20, dead_mask=0):
    """Front end of one line from a bank image and the ingest samples [period, channel].

    samples[fire_row] is the sample strobed in the fire period F. Positions outside the
    array read as 0. fire_period (absolute) only matters for the buffer start after reset.
    """
    num_channels = samples.shape[1]
    entry = decode_entry(bank.scan[line])
    elem_x, elem_z = decode_elements(list(bank.elements)[:num_channels])
    table = np.array([int(w) & 0xFFFF for w in bank.apodization], dtype=np.int64)

    dl = delays(elem_x, elem_z, entry, bank.start_depth)
    miss = window_miss(dl.m, entry.latency, fire_period)

    inside, index = aperture(elem_x, elem_z, entry, bank.start_depth, bank.aperture_slope)
    dead = np.array([(dead_mask >> c) & 1 for c in range(num_channels)], dtype=bool)
    active = inside & ~dead[:, None, None]
    weight = refreshed_weight(table, active, index)

    # Windows [channel, 8, n] of positions m - 3 + j after the fire
    num = entry.num_samples
    rows = fire_row + dl.m[:, None, :] - 3 + np.arange(WINDOW_LEN)[None, :, None]
    valid_row = (rows >= 0) & (rows < samples.shape[0])
    channel = np.arange(num_channels)[:, None, None]
    windows = np.where(valid_row, samples[np.clip(rows, 0, samples.shape[0] - 1), channel], 0)
    windows = np.where(miss[:, None, :], 0, windows)

    sums = np.zeros((num, NUM_BEAMS), dtype=np.int64)
    for b in range(NUM_BEAMS):
        offset = np.where(dl.mute[:, b, :], 0, dl.offset[:, b, :])
        y = interpolate(windows, offset[:, None, :], dl.phase[:, b, :][:, None, :])[:, 0, :]
        z = (y * weight[:, b, :] + (1 << 11)) >> 12
        z = np.where(dl.mute[:, b, :] | miss, 0, z)
        sums[:, b] = beam_sums(z)

    masked = int(np.sum(active & (dl.mute | miss[:, None, :])))
    return LineResult(sums, masked, bool(dl.first_fault.any()), dl, miss,
                      active, weight)


def latency_bounds(bank, line, num_channels):
    """Latencies L for which no active channel-beam of the line misses the buffer."""
    entry = decode_entry(bank.scan[line])
    elem_x, elem_z = decode_elements(list(bank.elements)[:num_channels])
    dl = delays(elem_x, elem_z, entry, bank.start_depth)
    inside, _ = aperture(elem_x, elem_z, entry, bank.start_depth, bank.aperture_slope)
    used = inside.any(axis=1)
    lead = dl.m - np.arange(entry.num_samples)[None, :]
    if not used.any():
        return FE_LEAD, BUF_DEPTH
    return int(21 + lead[used].max()), int(1029 + lead[used].min())
