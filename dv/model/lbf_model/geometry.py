import math
from dataclasses import dataclass, field

import numpy as np

# UNITS AND FORMATS
SAMPLE_RATE = 32e6
SOUND_SPEED = 1540.0
SAMPLE_MM = SOUND_SPEED / SAMPLE_RATE * 1e3  # path of one sample, 0.048 mm

NUM_BEAMS = 4
POS_FRAC = 4  # s11.4
POS_W = 16
DIR_FRAC = 30  # s1.30
DIR_W = 32
DEPTH_FRAC = 1  # u11.1
DEPTH_W = 12
SLOPE_FRAC = 14  # u2.14

L_MIN = 464
L_MAX = 719

PRODUCT_APERTURE_MM = 38.0
PRODUCT_ELEMENTS = 128


def mm(value):
    return value / SAMPLE_MM


def to_fixed(value, frac, width, signed=True):
    code = int(round(value * (1 << frac)))
    low, high = (-(1 << (width - 1)), (1 << (width - 1)) - 1) if signed else (0, (1 << width) - 1)
    if not low <= code <= high:
        raise ValueError(f"{value} does not fit {width} bits with {frac} fraction bits")
    return code


def field_bits(code, width):
    return code & ((1 << width) - 1)


# ARRAYS
@dataclass
class Array:
    name: str
    x: np.ndarray  # s11.4 codes
    z: np.ndarray
    radius: float = 0.0  # convex arrays, samples
    angle: np.ndarray = None  # convex arrays, element angles

    @property
    def num_elements(self):
        return len(self.x)

    @property
    def position(self):
        return self.x / (1 << POS_FRAC), self.z / (1 << POS_FRAC)

    def element_words(self):
        return [(field_bits(int(z), POS_W) << 16) | field_bits(int(x), POS_W)
                for x, z in zip(self.x, self.z)]


def _array(name, x, z):
    xs = np.array([to_fixed(v, POS_FRAC, POS_W) for v in x], dtype=np.int64)
    zs = np.array([to_fixed(v, POS_FRAC, POS_W) for v in z], dtype=np.int64)
    return Array(name, xs, zs)


def product_pitch():
    return mm(PRODUCT_APERTURE_MM) / PRODUCT_ELEMENTS


def linear_array(num_elements=PRODUCT_ELEMENTS, pitch=None):
    pitch = product_pitch() if pitch is None else pitch
    x = (np.arange(num_elements) - (num_elements - 1) / 2) * pitch
    return _array("linear", x, np.zeros(num_elements))


def phased_array(num_elements=PRODUCT_ELEMENTS, pitch=None):
    # Half-wavelength pitch at 5 MHz, so the aperture is about half the linear one.
    pitch = mm(0.154) if pitch is None else pitch
    x = (np.arange(num_elements) - (num_elements - 1) / 2) * pitch
    return _array("phased", x, np.zeros(num_elements))


def convex_array(num_elements=PRODUCT_ELEMENTS, radius=None, pitch=None):
    radius = mm(50.0) if radius is None else radius
    pitch = product_pitch() if pitch is None else pitch
    angle = (np.arange(num_elements) - (num_elements - 1) / 2) * pitch / radius
    array = _array("convex", radius * np.sin(angle), radius * (np.cos(angle) - 1.0))
    array.radius, array.angle = radius, angle
    return array


# BEAMS AND SCAN ENTRIES
@dataclass
class Beam:
    origin_x: int  # s11.4 codes
    origin_z: int
    sin_theta: int  # s1.30 codes
    cos_theta: int

    @classmethod
    def at(cls, x, z, theta):
        return cls(to_fixed(x, POS_FRAC, POS_W), to_fixed(z, POS_FRAC, POS_W),
                   to_fixed(math.sin(theta), DIR_FRAC, DIR_W),
                   to_fixed(math.cos(theta), DIR_FRAC, DIR_W))

    @property
    def origin(self):
        return self.origin_x / (1 << POS_FRAC), self.origin_z / (1 << POS_FRAC)

    @property
    def direction(self):
        return self.sin_theta / (1 << DIR_FRAC), self.cos_theta / (1 << DIR_FRAC)

    def words(self):
        return [(field_bits(self.origin_z, POS_W) << 16) | field_bits(self.origin_x, POS_W),
                field_bits(self.sin_theta, DIR_W),
                field_bits(self.cos_theta, DIR_W)]


@dataclass
class ScanEntry:
    beams: list
    num_samples: int = 1024
    decimation: int = 1  # code: 1 by 2, 2 by 4, 3 by 8
    partitions: int = 1
    discard: int = 0
    t0: int = 0  # s11.4 code
    latency: int = L_MIN
    reserved: tuple = (0, 0)

    def words(self):
        words = [self.num_samples | (self.decimation << 14) | ((self.partitions - 1) << 16)
                 | (self.discard << 18),
                 field_bits(self.t0, POS_W) | (self.latency << 16)]
        for beam in self.beams:
            words += beam.words()
        return words + list(self.reserved)

    @property
    def num_blocks(self):
        return (self.num_samples + self.discard - 1) // 128 + 1


@dataclass
class Scan:
    array: Array
    entries: list = field(default_factory=list)
    start_depth: int = 32  # u11.1 code
    aperture_slope: int = 1 << (SLOPE_FRAC - 2)  # F# 2
    label: str = ""

    @property
    def r0(self):
        return self.start_depth / (1 << DEPTH_FRAC)


def f_number_slope(f_number):
    return to_fixed(1.0 / (2.0 * f_number), SLOPE_FRAC, 16, signed=False)


def linear_beams(array, center_x, theta, spacing=None):
    """Four parallel receive beams around center_x, all steered by theta."""
    spacing = product_pitch() / 2 if spacing is None else spacing
    offsets = (np.arange(NUM_BEAMS) - 1.5) * spacing
    return [Beam.at(center_x + d, 0.0, theta) for d in offsets]


def sector_beams(theta, spacing):
    """Four receive beams from the array center around theta (phased array)."""
    return [Beam.at(0.0, 0.0, theta + (b - 1.5) * spacing) for b in range(NUM_BEAMS)]


def convex_beams(array, center_angle, spacing=None):
    """Four radial beams around center_angle, origins on the arc."""
    spacing = (array.angle[1] - array.angle[0]) / 2 if spacing is None else spacing
    beams = []
    for b in range(NUM_BEAMS):
        angle = center_angle + (b - 1.5) * spacing
        beams.append(Beam.at(array.radius * math.sin(angle),
                             array.radius * (math.cos(angle) - 1.0), angle))
    return beams


# GEOMETRIC DELAY
def depth(start_depth_code, num_samples):
    return start_depth_code / (1 << DEPTH_FRAC) + np.arange(num_samples) / 2.0


def geometric_delay(array, beam, t0_code, start_depth_code, num_samples, channels=None):
    """Two-way delay t0 + r + |O + r u - E| in samples after the fire, [channel, n].

    Doubles from the programmed codes, along the codes' angle atan2(s, k), so nothing of
    the fixed-point rules enters.
    """
    ex, ez = array.position
    if channels is not None:
        ex, ez = ex[channels], ez[channels]
    ox, oz = beam.origin
    ux, uz = beam.direction
    norm = math.hypot(ux, uz)
    r = depth(start_depth_code, num_samples)[None, :]
    focus_x = ox + r * ux / norm
    focus_z = oz + r * uz / norm
    return t0_code / (1 << POS_FRAC) + r + np.hypot(focus_x - ex[:, None], focus_z - ez[:, None])


def focus_distance(array, beam, start_depth_code, num_samples):
    """Perpendicular distance h of each element from the beam axis, and the depth r."""
    ex, ez = array.position
    ox, oz = beam.origin
    ux, uz = beam.direction
    h = np.abs((ex - ox) * uz - (ez - oz) * ux) / math.hypot(ux, uz)
    return h, depth(start_depth_code, num_samples)


def nominal_active(array, beam, start_depth_code, num_samples, aperture_slope):
    """Aperture test h <= r / (2 F#) in doubles, [channel, n]."""
    h, r = focus_distance(array, beam, start_depth_code, num_samples)
    return h[:, None] <= r[None, :] * aperture_slope / (1 << SLOPE_FRAC)


def latency_range(array, entry, start_depth_code, aperture_slope, margin=2):
    """Latencies L that keep every active read inside the buffer, as (low, high).

    A read position i (whole samples after the fire) of output sample n fits when
    21 + (i - n) <= L <= 1029 + (i - n). The double-precision delay stands in for i,
    with a margin for the window base and the rounding.
    """
    low, high = -math.inf, math.inf
    for beam in entry.beams:
        delay = geometric_delay(array, beam, entry.t0, start_depth_code, entry.num_samples)
        active = nominal_active(array, beam, start_depth_code, entry.num_samples,
                                aperture_slope)
        if not active.any():
            continue
        lead = np.floor(delay) - np.arange(entry.num_samples)[None, :]
        low = max(low, lead[active].max() + 21 + margin)
        high = min(high, lead[active].min() + 1029 - margin)
    return math.ceil(low), math.floor(high)


def pick_latency(array, entry, start_depth_code, aperture_slope):
    low, high = latency_range(array, entry, start_depth_code, aperture_slope)
    latency = min(max(low, L_MIN), L_MAX)
    if latency > high:
        raise ValueError(f"no latency keeps the line inside the buffer ({low} to {high})")
    return latency


# STANDARD SCANS
def steered_linear_scan(num_elements, theta, num_lines=2, num_samples=1024, pitch=None):
    """Lines with origins spread evenly over the array, all steered by theta."""
    array = linear_array(num_elements, pitch)
    ex, _ = array.position
    centers = np.linspace(ex[0], ex[-1], num_lines)
    scan = Scan(array, label=f"steered {math.degrees(theta):+.0f}")
    for center in centers:
        scan.entries.append(ScanEntry(linear_beams(array, center, theta), num_samples))
    return scan


def with_latencies(scan):
    for entry in scan.entries:
        entry.latency = pick_latency(scan.array, entry, scan.start_depth, scan.aperture_slope)
    return scan
