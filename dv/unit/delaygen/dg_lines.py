#!/usr/bin/env python3

import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

FE_LEAD = 8
WINDOW_FILL = 32
NUM_BEAMS = 4
RES_BITS = 28
BASE_BITS = 15  # the base is the period modulo 2^15
SAMPLE_MM = 1540.0 / 32e6 * 1e3  # path of one sample period
TOLERANCE = 1 / 32 + 1 / 512
POS_MIN = -2**15  # extreme s11.4 position codes
POS_MAX = 2**15 - 1
DEPTH_MAX = 2**12 - 1  # largest START_DEPTH code
DIR_FRAC = 30  # s1.30 direction codes
DIR_MAX = 2**31 - 1
DIR_MIN = -2**31
UNIT_NORM = 2**60  # s^2 + k^2 of a unit direction
NORM_TOLERANCE = 2**33
FRONT_GAP = 256
PRI_MIN = 1280
L_MIN = 464
L_MAX = 719
CORNER_LINES = 24
LEGAL_Z = 2**38  # Z(n) of a path of 8,192 samples
TOP_ROOT = 2**17  # Q of a path in [8191.97, 8192.03) samples, the largest not faulted


# CASES
def quantize(value, frac_bits):
    return int(math.floor(value * 2**frac_bits + 0.5))


def coded_beam(origin, s, k):
    return dict(ox=int(origin[0]), oz=int(origin[1]), theta=math.atan2(s, k), sin=int(s),
                cos=int(k))


def beam(ox, oz, theta):
    return coded_beam((quantize(ox, 4), quantize(oz, 4)), quantize(math.sin(theta), DIR_FRAC),
                      quantize(math.cos(theta), DIR_FRAC))


def norm_error(s, k):
    return int(s) ** 2 + int(k) ** 2 - UNIT_NORM


def unit_direction(b):
    return abs(norm_error(b["sin"], b["cos"])) <= NORM_TOLERANCE


def linear_array(channels, aperture_mm=38.0):
    span = aperture_mm / SAMPLE_MM
    pitch = span / (channels - 1)
    return [(quantize((c - (channels - 1) / 2) * pitch, 4), 0) for c in range(channels)]


def convex_array(channels, radius_mm=60.0, arc_deg=60.0):
    radius = radius_mm / SAMPLE_MM
    angles = np.radians(np.linspace(-arc_deg / 2, arc_deg / 2, channels))
    return [(quantize(radius * math.sin(a), 4), quantize(radius * (math.cos(a) - 1), 4))
            for a in angles], radius


def clamp_code(code):
    return min(max(code, POS_MIN), POS_MAX)


def edge_linear(channels):
    return [(round(POS_MIN + c * (POS_MAX - POS_MIN) / (channels - 1)), 0)
            for c in range(channels)]


def edge_arc(channels, half_angle_deg):
    """Convex array whose end elements sit at the lowest and highest x codes."""
    half = math.radians(half_angle_deg)
    radius = -POS_MIN / 16 / math.sin(half)
    return [(clamp_code(quantize(radius * math.sin(a), 4)),
             clamp_code(quantize(radius * (math.cos(a) - 1), 4)))
            for a in np.linspace(-half, half, channels)]


def nearest_root(x):
    """sqrt(x) rounded to the nearest integer, for int64 arrays below 2^61."""
    return (isqrt(4 * x) + 1) >> 1


def integer_path(dx, dz, s, k, last):
    """Root of Z at sample index last, in samples."""
    z = 16 * (dx * dx + dz * dz) + ((s * dx + k * dz + 2**21) >> 22) * last + 1024 * last**2
    return np.sqrt(z.astype(np.float64)) / 64


def aim(origin, element, low, high, depth=DEPTH_MAX, samples=8192):
    """Direction codes that end the element's path in [low, high) samples.

    The codes are a sine code and the nearest cosine code of unit length. The beam takes
    the angle of its codes, so the codes add only their norm error to the delay. The path
    must end in the window both in the geometry and in the integer form with its rounded
    projection. A grid of every 1,024th sine code finds the region, and every code near
    it is then tried. Returns the sine and cosine codes and s^2 + k^2 - 2^60.
    """
    dx = origin[0] - element[0]
    dz = origin[1] - element[1]
    last = depth + samples - 1

    def paths(s):
        k = nearest_root(UNIT_NORM - s * s)
        theta = np.arctan2(s, k)
        path = np.hypot(dx / 16 + last / 2 * np.sin(theta), dz / 16 + last / 2 * np.cos(theta))
        return k, path, integer_path(dx, dz, s, k, last)

    coarse = np.arange(-2**20, 2**20 + 1, dtype=np.int64) * 1024
    path = paths(coarse)[1]
    near = coarse[(path >= low - 0.02) & (path < high + 0.02)]
    s = np.unique((near[:, None] + np.arange(-1024, 1025, dtype=np.int64)).ravel())
    s = s[np.abs(s) <= 2**30]
    k, path, root = paths(s)
    fit = (path >= low) & (path < high) & (root >= low) & (root < high)
    return s[fit], k[fit], (s * s + k * k - UNIT_NORM)[fit]


def top_beams(origin, element):
    """Four beams whose path to the element ends in [8191.97, 8192) samples, so Q = 2^17.

    Beams 0 and 3 take the lowest and highest codes of that window, beams 1 and 2 the
    two codes between them with the smallest norm error.
    """
    s, k, norm = aim(origin, element, 8191.9702, 8191.9998)
    if len(s) < 4:
        sys.exit("no four direction codes end at the top of the range")
    middle = 1 + np.argsort(np.abs(norm[1:-1]), kind="stable")[:2]
    picks = [0, *sorted(middle), len(s) - 1]
    return [coded_beam(origin, s[i], k[i]) for i in picks]


def window_beams(origin, element, windows, depth=DEPTH_MAX, samples=8192):
    """One beam per path window [low, high) at the last sample, smallest norm error."""
    out = []
    for low, high in windows:
        s, k, norm = aim(origin, element, low, high, depth, samples)
        if not len(s):
            sys.exit(f"no direction code ends in [{low}, {high})")
        best = np.argmin(np.abs(norm))
        out.append(coded_beam(origin, s[best], k[best]))
    return out


def edge_beams(origin, element):
    """Beams whose path to the element ends beyond, at and below 8,192 samples.

    Beam 0 crosses 8,192 samples a few samples before the end. Beam 1 ends just beyond it
    with Q still 2^17, which is read at its delay and not faulted. Beam 2 ends just below
    it and beam 3 half a sample below.
    """
    return window_beams(origin, element, [(8193.8, 8194.2), (8192.004, 8192.026),
                                          (8191.975, 8191.995), (8191.3, 8191.7)])


def norm_edge(origin, theta, side):
    """Codes near the angle theta whose norm error lies just inside and just outside the
    unit-direction tolerance, on the side of side (+1 or -1).

    Every sine code within 2^16 of the angle's is tried with the two cosine codes around
    the tolerance, and the pair closest to it on each side is taken.
    """
    s = quantize(math.sin(theta), DIR_FRAC) + np.arange(-2**16, 2**16 + 1, dtype=np.int64)
    if side > 0:
        k_in = isqrt(UNIT_NORM + NORM_TOLERANCE - s * s)  # s^2 + k^2 - 2^60 <= 2^33
        k_out = k_in + 1
    else:
        k_out = isqrt(UNIT_NORM - NORM_TOLERANCE - 1 - s * s)  # below -2^33
        k_in = k_out + 1
    if math.cos(theta) < 0:
        k_in, k_out = -k_in, -k_out
    m_in = s * s + k_in * k_in - UNIT_NORM
    m_out = s * s + k_out * k_out - UNIT_NORM
    best_in = np.argmin(np.abs(m_in - side * NORM_TOLERANCE))
    best_out = np.argmin(np.abs(m_out - side * NORM_TOLERANCE))
    inside = coded_beam(origin, s[best_in], k_in[best_in])
    outside = coded_beam(origin, s[best_out], k_out[best_out])
    if not unit_direction(inside) or unit_direction(outside):
        sys.exit("norm edge codes on the wrong side of the tolerance")
    return inside, outside


def corner_line(rng, channels):
    """A random line at the corners of the fields, within 45 degrees of steering.

    Elements and origins span the extreme position codes on both sides, START_DEPTH is
    the largest code and t0 an extreme code or a random one. The line is redrawn until
    every element lies at least 45 degrees off the beam as seen from the origin, the
    domain of the error budget.
    """
    while True:
        convex = rng.random() < 0.5
        t0 = int(rng.choice([POS_MIN, POS_MAX, rng.integers(POS_MIN, POS_MAX + 1)]))
        steer = [-45.0, 45.0, rng.uniform(-45.0, 45.0)][int(rng.integers(3))]
        turn = rng.choice([0.0, 0.01, 0.5])
        if convex:
            half = float(rng.choice([14.5, 30.0, 60.0, 90.0]))
            elem = edge_arc(channels, half)
            radius = -POS_MIN / 16 / math.sin(math.radians(half))
            phi = math.radians(rng.choice([-half, half, rng.uniform(-half, half)]))
            origins = [(clamp_code(quantize(radius * math.sin(phi), 4)),
                        clamp_code(quantize(radius * (math.cos(phi) - 1), 4)))] * NUM_BEAMS
            base = phi + math.radians(steer)
            name = f"convex {half:g} {steer:+.1f}"
        else:
            elem = edge_linear(channels)
            x = int(rng.choice([POS_MIN, POS_MAX, rng.integers(POS_MIN, POS_MAX + 1)]))
            step = int(rng.choice([0, 8, 48]))
            origins = [(clamp_code(x + step * (b - 2)), 0) for b in range(NUM_BEAMS)]
            base = math.radians(steer)
            name = f"linear {steer:+.1f}"
        thetas = [base + math.radians(turn) * (b - 1.5) for b in range(NUM_BEAMS)]
        beams = [coded_beam(o, quantize(math.sin(t), DIR_FRAC), quantize(math.cos(t), DIR_FRAC))
                 for o, t in zip(origins, thetas)]
        line = dict(name=name, elem=elem, beams=beams, latency=int(rng.integers(L_MIN, L_MAX + 1)),
                    t0=t0, depth=DEPTH_MAX, samples=8192)
        if in_budget_domain(line):
            return line


def in_budget_domain(line):
    """Every element at least 45 degrees off the beam direction as seen from its origin."""
    for b in line["beams"]:
        u = np.array([math.sin(b["theta"]), math.cos(b["theta"])])
        for x, z in line["elem"]:
            d = np.array([x - b["ox"], z - b["oz"]], dtype=np.float64) / 16
            length = np.hypot(*d)
            if length > 0 and u @ d > length * math.cos(math.radians(45.0)) + 1e-9:
                return False
    return True


def build_cases(channels, kind, seed=1):
    deg = math.radians
    lin = linear_array(channels)
    half = (lin[-1][0] - lin[0][0]) / 32
    left = lin[0][0] / 16
    right = lin[-1][0] / 16
    phased = [(quantize((c - (channels - 1) / 2) * 4.1, 4), 0) for c in range(channels)]
    convex, radius = convex_array(channels)
    fine = [(quantize((c - (channels - 1) / 2) * 2.0, 4), 0) for c in range(channels)]
    wide = linear_array(channels, aperture_mm=120.0)

    def spread(x0, theta, step=0.5, turn=0.0):
        return [beam(x0 + step * (b - 1.5), 0.0, theta + deg(turn) * (b - 1.5))
                for b in range(NUM_BEAMS)]

    def arc_beams(phi0, dphi):
        out = []
        for b in range(NUM_BEAMS):
            phi = deg(phi0 + dphi * (b - 1.5))
            out.append(beam(radius * math.sin(phi), radius * (math.cos(phi) - 1), phi))
        return out

    start_depths = t0s = None
    if kind == "fault":
        # Beams that are not unit directions beside unit beams, channel-beams that fault in
        # mid-line and channels whose beams have all faulted
        edge = edge_linear(channels)
        plus_in, plus_out = norm_edge((0, 0), deg(20), 1)
        minus_in, minus_out = norm_edge((80, 0), deg(-30), -1)
        # At sample 3,999 the path of beam 0 to the far element is just beyond 8,192 samples
        # and those of beams 1 to 3 are 2.6 to 3.6 samples shorter, so they cross 8,192
        # samples a few samples later and each fault leaves live beams within 4 samples
        crossing = [(8192.25, 8192.30), (8189.60, 8189.65), (8189.10, 8189.15),
                    (8188.60, 8188.65)]
        lines = [
            dict(name="non-unit +", elem=lin, latency=600, depth=32, samples=2048,
                 beams=[coded_beam((0, 0), DIR_MAX, DIR_MAX), plus_out, plus_in,
                        beam(0.0, 0.0, deg(20))]),
            dict(name="non-unit -", elem=lin, latency=560, depth=32, samples=2048,
                 t0=quantize(-2.5, 4),
                 beams=[coded_beam((80, 0), DIR_MIN, DIR_MIN), minus_out, minus_in,
                        beam(5.0, 0.0, deg(-30))]),
            dict(name="fault mid-line", elem=edge, latency=600, depth=DEPTH_MAX, samples=8192,
                 beams=window_beams((POS_MAX, POS_MAX), edge[0], crossing, samples=4000)),
            # A low beam faults near the surface while the live beams are 2 samples ahead
            dict(name="shallow start", elem=fine, latency=500, depth=1, samples=1024,
                 beams=spread(0.0, deg(30), 1.5)),
            dict(name="no direction", elem=lin, latency=719, depth=32, samples=512,
                 t0=POS_MIN, geometric=False,
                 beams=[coded_beam((0, 0), 0, 0), coded_beam((0, 0), DIR_MIN, 0),
                        coded_beam((0, 0), 0, DIR_MIN), coded_beam((0, 0), DIR_MAX, DIR_MIN)]),
        ]
    elif kind == "corner":
        rng = np.random.default_rng(seed)
        lines = [corner_line(rng, channels) for _ in range(CORNER_LINES)]
    elif kind == "reset":
        # The second line is cut by a reset, the third is admitted right after it
        lines = [
            dict(name="linear", elem=lin, beams=spread(0.0, 0.0, 0.5), latency=560),
            dict(name="steer +45 cut", elem=lin, beams=spread(left, deg(45), 0.3), latency=488),
            dict(name="convex", elem=convex, beams=arc_beams(-8.0, 0.02), latency=600),
        ]
        start_depths = [16] * len(lines)
        t0s = [0] * len(lines)
    elif kind == "limit":
        # Largest start depth and sample count, elements and origins at the extreme codes,
        # and paths that end at the top of the legal range or beyond it
        edge = edge_linear(channels)
        circle = edge_arc(channels, 90.0)
        flat = edge_arc(channels, 14.5)
        lines = [
            dict(name="linear top +", elem=edge, beams=top_beams((POS_MAX, 0), edge[0]),
                 latency=600),
            dict(name="linear top -", elem=edge, beams=top_beams((POS_MIN, 0), edge[-1]),
                 latency=600),
            dict(name="convex top +", elem=circle,
                 beams=top_beams(circle[-1], circle[0]), latency=600),
            dict(name="convex top -", elem=flat, beams=top_beams(flat[0], flat[-1]),
                 latency=600),
            dict(name="beyond 8,192", elem=edge, beams=edge_beams((POS_MAX, 0), edge[3]),
                 latency=600),
            # Direction codes at their largest, which are not unit directions, so every
            # channel-beam faults at sample 0 and no beam is live in any channel
            dict(name="largest codes", elem=edge, geometric=False, latency=600,
                 beams=[coded_beam((POS_MAX, POS_MAX), DIR_MAX - 40 * (b & 1),
                                   DIR_MAX - 40 * (b >> 1)) for b in range(NUM_BEAMS)]),
        ]
        start_depths = [DEPTH_MAX] * len(lines)
        t0s = [POS_MAX, POS_MIN, 0, 0, 0, POS_MAX]  # t0 has the s11.4 codes as well
    elif kind == "frame":
        # 45-degree steered frame across the 38 mm aperture, first and last lines
        lines = [
            dict(name="steer +45 first", elem=lin, beams=spread(left, deg(45), 0.3), latency=488),
            dict(name="steer +45 last", elem=lin, beams=spread(right, deg(45), 0.3), latency=700),
            dict(name="steer -45 first", elem=lin, beams=spread(right, deg(-45), 0.3), latency=488),
            dict(name="steer -45 last", elem=lin, beams=spread(left, deg(-45), 0.3), latency=700),
        ]
        start_depths = [16] * len(lines)
        t0s = [0] * len(lines)
    else:
        lines = [
            dict(name="linear", elem=lin, beams=spread(0.0, 0.0, 0.5), latency=560),
            dict(name="steer +45", elem=lin, beams=spread(left, deg(45), 0.3, 0.002), latency=488),
            dict(name="steer -45", elem=lin, beams=spread(left, deg(-45), 0.3, 0.002),
                 latency=719),
            dict(name="phased", elem=phased, beams=spread(0.0, deg(40), 0.0, 0.5), latency=464),
            dict(name="convex", elem=convex, beams=arc_beams(12.0, 0.02), latency=600),
            dict(name="wide spread", elem=lin, beams=spread(half / 2, deg(20), 3.0), latency=640),
            dict(name="shallow start", elem=fine, beams=spread(0.0, deg(30), 0.25), latency=500),
            # Start paths of the far elements above 2,048 samples, so Q(1) >= 2^15
            dict(name="far elements", elem=wide, beams=spread(wide[0][0] / 16, deg(-45), 0.3),
                 latency=600),
            # Origins 300 samples behind the array, so that the point starts moving straight
            # at the middle elements and their start step is exactly -8
            dict(name="virtual source", elem=lin,
                 beams=[beam(0.5 * (b - 1.5), -300.0, 0.0) for b in range(NUM_BEAMS)],
                 latency=600),
        ]
        start_depths = [16, 12, 16, 12, 16, 16, 1, 32, 16]
        t0s = [0, 0, quantize(-1.5, 4), quantize(3.25, 4), 0, 0, 0, 0, 0]

    fire = 100
    out = []
    for index, line in enumerate(lines):
        depth = line.get("depth", start_depths[index] if start_depths else None)
        samples = line.get("samples", 8192)
        if index:
            prev = out[-1]
            if kind in ("fault", "corner"):
                # As early as the PRI and the front-end gap allow
                fire = max(prev["fire"] + (8704 if kind == "corner" else PRI_MIN),
                           prev["fire"] + prev["latency"] + prev["samples"] + FRONT_GAP -
                           line["latency"])
            else:
                # Back-to-back lines, and one pair that meets the front-end gap exactly
                fire = prev["fire"] + 8704
            gap = fire + line["latency"] - (prev["fire"] + prev["latency"] + prev["samples"])
            if gap < FRONT_GAP:
                sys.exit(f"line {index} violates the front-end gap")
            if kind == "mixed" and index == 2:
                fire -= gap - FRONT_GAP
            if kind == "reset" and index == 2:
                fire = out[-1]["cut"]
        out.append(dict(name=line["name"], fire=fire, slot=index % 4, bank=index % 2,
                        latency=line["latency"], samples=samples,
                        t0=line.get("t0", t0s[index] if t0s else 0), depth=depth,
                        beams=line["beams"], elem=line["elem"], cut=None,
                        geometric=line.get("geometric", True)))
        if kind == "reset" and index == 1:
            out[-1]["cut"] = fire + line["latency"] - FE_LEAD + 3000
    if kind == "limit":
        check_limits(out[:4], out[4], out[5])
    if kind == "fault":
        check_faults(out)
    if kind == "corner":
        for line in out:
            if not in_budget_domain(line) or \
                    np.any(path_length(line) < depths(line) * math.cos(math.radians(45.0))):
                sys.exit(f"{line['name']}: outside the domain of the error budget")
    return out


def check_limits(top_lines, beyond_line, codes_line):
    """Stops unless the lines reach the range they were built for."""
    if unit_beams(codes_line).any():
        sys.exit(f"{codes_line['name']}: a unit direction among the largest codes")
    for line in top_lines + [beyond_line]:
        z = exact_z(line)
        delays, faults, _ = model(line)
        tap = outputs(line, delays, faults)[1]
        roots = exact_roots(line)
        path = path_length(line)
        if z.min() < 2**16 or np.any((tap == 0x80) != faults) or not unit_beams(line).all():
            sys.exit(f"{line['name']}: path below 4 samples or beams beyond the window")
        if line is beyond_line:
            if not faults.any() or faults[0].any():
                sys.exit(f"{line['name']}: no path beyond 8,192 samples")
        elif faults.any() or z.max() >= LEGAL_Z or path.max() >= 8192 or \
                path.max() < 8191.97 or not np.any(roots == TOP_ROOT):
            sys.exit(f"{line['name']}: longest path not in [8191.97, 8192) samples")


def check_faults(lines):
    """Stops unless the fault lines exercise what they were built for."""
    for line in lines:
        delays, faults, _ = model(line)
        cover = fault_cover(line, delays, faults)
        unit = unit_beams(line).tolist()
        name = line["name"]
        if name.startswith("non-unit") and (unit != [False, False, True, True] or
                                            faults[:, :, 2:].any()):
            sys.exit(f"{name}: not two unit and two other beams, or a unit beam faults")
        if name == "fault mid-line" and (cover["mid"] < 3 or cover["dead_live0"] == 0 or
                                         cover["ahead"] == 0 or cover["crowded"]):
            sys.exit(f"{name}: faults do not cover the base rule ({cover})")
        if name == "shallow start" and (cover["mid"] == 0 or cover["behind"] == 0):
            sys.exit(f"{name}: no low beam faults beside live beams ({cover})")
        if name == "no direction" and (any(unit) or cover["dead"] != len(line["elem"])):
            sys.exit(f"{name}: a beam is a unit direction")


def write_case(lines, path):
    with open(path, "w") as out:
        cuts = [line["cut"] for line in lines if line["cut"] is not None]
        out.write(f"{len(lines)} {cuts[0] if cuts else -1}\n")
        for line in lines:
            out.write("{fire} {slot} {bank} {latency} {samples} {t0} {depth}\n".format(**line))
            for b in line["beams"]:
                out.write("{ox} {oz} {sin} {cos}\n".format(**b))
            for x, z in line["elem"]:
                out.write(f"{x} {z}\n")
    Path(path).with_suffix(".json").write_text(json.dumps(lines))


# INTEGER MODEL
def wrap(x, bits=RES_BITS):
    half = 1 << (bits - 1)
    return ((x + half) & ((1 << bits) - 1)) - half


def isqrt(z):
    y = np.floor(np.sqrt(z.astype(np.float64))).astype(np.int64)
    y -= (y * y > z)
    y += ((y + 1) * (y + 1) <= z)
    return y


def constants(line):
    ex = np.array([e[0] for e in line["elem"]], dtype=np.int64)[:, None]
    ez = np.array([e[1] for e in line["elem"]], dtype=np.int64)[:, None]
    ox = np.array([b["ox"] for b in line["beams"]], dtype=np.int64)[None, :]
    oz = np.array([b["oz"] for b in line["beams"]], dtype=np.int64)[None, :]
    s = np.array([b["sin"] for b in line["beams"]], dtype=np.int64)[None, :]
    k = np.array([b["cos"] for b in line["beams"]], dtype=np.int64)[None, :]
    dx = ox - ex
    dz = oz - ez
    w = s * dx + k * dz
    proj = (w + 2**21) >> 22
    return dx, dz, proj


def unit_beams(line):
    return np.array([unit_direction(b) for b in line["beams"]], dtype=bool)


def model(line):
    """Initializer and tracker of the specification, vectorized over channel-beams.

    Returns the delay q, the fault bits of every sample and whether a channel-beam
    faulted at each sample. A faulted channel-beam holds its state.
    """
    dx, dz, proj = constants(line)
    unit = unit_beams(line)[None, :]
    t0 = line["t0"]
    r0 = line["depth"]
    n_samples = line["samples"]

    # initializer
    z0 = np.where(unit, 16 * (dx * dx + dz * dz) + proj * r0 + 1024 * r0 * r0, 0)
    z1 = np.where(unit, z0 + proj + 1024 * (2 * r0 + 1), 0)
    root0 = (isqrt(z0) + 2) >> 2
    root1 = (isqrt(z1) + 2) >> 2
    v = np.where(unit, root1 - root0, 0)
    fault = ~unit | (np.abs(v) > 8) | (root0 > TOP_ROOT)
    v = np.where(unit, np.clip(v, -8, 8), 0)
    root0 = np.where(unit, root0, 0)
    e = np.where(unit, wrap(z0 - 16 * root0 * root0), 0)
    p28 = wrap(proj)
    q = t0 + 8 * r0 + root0

    delays = np.empty((n_samples,) + q.shape, dtype=np.int64)
    faults = np.empty((n_samples,) + q.shape, dtype=bool)
    new_fault = np.zeros(n_samples, dtype=bool)
    delays[0] = q
    faults[0] = fault
    new_fault[0] = fault.any()

    # tracker steps
    odd = np.array([-5, -3, -1, 1, 3, 5], dtype=np.int64)
    for n in range(n_samples - 1):
        kterm = wrap(2048 * (r0 + n) + 1024)
        root = q - t0 - 8 * (r0 + n)
        qp = root + v
        d = wrap(e + p28 + kterm - 16 * v * (2 * root + v))
        thresholds = 16 * qp[..., None] * odd + 4 * odd * odd
        above = d[..., None] >= thresholds
        low = np.maximum(-2, -8 - v)
        high = np.minimum(2, 8 - v)
        pick = above[..., 1:5].sum(axis=-1) - 2
        j = np.clip(pick, low, high)
        miss = ~np.take_along_axis(above, (low + 2)[..., None], -1)[..., 0]
        miss |= np.take_along_axis(above, (high + 3)[..., None], -1)[..., 0]
        miss |= qp + j > TOP_ROOT
        found = miss & ~fault
        fault = fault | miss
        q = np.where(fault, q, t0 + 8 * (r0 + n + 1) + qp + j)
        e = np.where(fault, e, wrap(d - 16 * j * (2 * qp + j)))
        v = np.where(fault, v, v + j)
        delays[n + 1] = q
        faults[n + 1] = fault
        new_fault[n + 1] = found.any()
    return delays, faults, new_fault


def exact_z(line):
    dx, dz, proj = constants(line)
    r = line["depth"] + np.arange(line["samples"], dtype=np.int64)[:, None, None]
    return 16 * (dx * dx + dz * dz) + proj * r + 1024 * r * r


def exact_roots(line):
    """Rounded roots of the unit beams, zero for the others."""
    unit = unit_beams(line)
    z = np.where(unit, exact_z(line), 0)
    return np.where(unit, (isqrt(z) + 2) >> 2, 0)


def range_faults(line):
    """Channel-beams beyond the range, from the first sample whose root Q exceeds 2^17."""
    return np.logical_or.accumulate(exact_roots(line) > TOP_ROOT, axis=0)


def window_middle(delays, faults):
    """Middle m(n) of every channel by the base rule over the live beams."""
    i = delays >> 4
    live = ~faults
    wide = 2**40
    lowest = np.where(live, i, wide).min(axis=2)
    highest = np.where(live, i, -wide).max(axis=2)
    any_live = live.any(axis=2)
    target = (lowest + highest) >> 1
    middle = np.empty_like(target)
    middle[0] = np.where(any_live[0], target[0], (i[0].min(axis=1) + i[0].max(axis=1)) >> 1)
    for n in range(1, len(middle)):
        middle[n] = middle[n - 1] + (~any_live[n] | (target[n] > middle[n - 1]))
    return middle, target, any_live


def outputs(line, delays, faults):
    i = delays >> 4
    phase = delays & 15
    middle = window_middle(delays, faults)[0]
    base = (line["fire"] - 3 + middle) % 2**BASE_BITS
    offset = i + 2 - middle[..., None]
    mute = faults | (offset < 0) | (offset > 4)
    tap = np.where(mute, 0x80, (offset.clip(0, 7) << 4) | phase)
    return base, tap


def fault_cover(line, delays, faults):
    """What the faults of a line exercise in the base rule.

    * mid: faults at samples 1 to N - 2 on a channel that keeps a live beam,
    * dead: channels whose beams have all faulted by the last sample, and how many of them
      had a live beam at sample 0,
    * behind: samples at which m is below the live middle m* (a low beam left),
    * ahead: samples at which m is above m* (a high beam left),
    * crowded: live channel-beam samples muted on a channel with a faulted beam while the
      live beams span 4 samples or less.
    """
    middle, target, any_live = window_middle(delays, faults)
    i = delays >> 4
    live = ~faults
    first = np.concatenate([faults[:1], faults[1:] & ~faults[:-1]])
    mid = first[1:-1] & live[1:-1].any(axis=2)[..., None]
    wide = 2**40
    span = np.where(live, i, -wide).max(axis=2) - np.where(live, i, wide).min(axis=2)
    offset = i + 2 - middle[..., None]
    outside = (offset < 0) | (offset > 4)
    crowded = live & outside & (faults.any(axis=2) & (span <= 4))[..., None]
    dead = ~any_live[-1]
    return dict(mid=int(mid.sum()), dead=int(dead.sum()),
                dead_live0=int((dead & any_live[0]).sum()),
                behind=int((any_live & (middle < target)).sum()),
                ahead=int((any_live & (middle > target)).sum()),
                crowded=int(crowded.sum()))


def depths(line):
    return line["depth"] / 2 + np.arange(line["samples"])[:, None, None] / 2


def path_length(line):
    """Double-precision receive path of the programmed geometry with the exact beam angles."""
    r = depths(line)
    ex = np.array([e[0] for e in line["elem"]])[None, :, None] / 16
    ez = np.array([e[1] for e in line["elem"]])[None, :, None] / 16
    ox = np.array([b["ox"] for b in line["beams"]])[None, None, :] / 16
    oz = np.array([b["oz"] for b in line["beams"]])[None, None, :] / 16
    theta = np.array([b["theta"] for b in line["beams"]])[None, None, :]
    px = ox + r * np.sin(theta)
    pz = oz + r * np.cos(theta)
    return np.hypot(px - ex, pz - ez)


def geometric(line):
    return line["t0"] / 16 + depths(line) + path_length(line)


# CHECK
def read_dump(path, channels):
    width = 15 + 8 * channels + 2 * NUM_BEAMS * channels
    text = Path(path).read_bytes().split(b"\n")
    rows = [r for r in text if r]
    if any(len(r) != width for r in rows):
        sys.exit("dump rows of the wrong width")
    head = [(int(r[0:1], 16), int(r[1:2], 16), int(r[2:6], 16), int(r[6:7], 16),
             int(r[7:15], 16)) for r in rows]
    raw = np.frombuffer(bytes.fromhex(b"".join(r[15:] for r in rows).decode()), dtype=np.uint8)
    raw = raw.reshape(len(rows), 4 * channels + NUM_BEAMS * channels)
    base = raw[:, :4 * channels].reshape(len(rows), channels, 4)
    base = (base[..., 0].astype(np.int64) << 24) | (base[..., 1].astype(np.int64) << 16) | \
        (base[..., 2].astype(np.int64) << 8) | base[..., 3]
    tap = raw[:, 4 * channels:].reshape(len(rows), channels, NUM_BEAMS).astype(np.int64)
    return head, base, tap


def check(case, dump):
    lines = json.loads(Path(case).with_suffix(".json").read_text())
    channels = len(lines[0]["elem"])
    head, base, tap = read_dump(dump, channels)
    kind = np.array([h[0] for h in head])
    period = np.array([h[4] for h in head])
    failures = 0
    worst = 0.0
    print(f"{'line':<20} {'muted':>8} {'faults':>7} {'non-unit':>8} {'Q = 2^17':>9}"
          f" {'longest path':>13} {'max error':>10} {'beyond 1/32':>12}")
    expected_rows = 0
    for line in lines:
        p0 = line["fire"] + line["latency"] - FE_LEAD
        n_samples = line["samples"]
        if line["cut"] is not None:
            n_samples = line["cut"] - p0 + 1  # the sample of the reset period is still out
            line = dict(line, samples=n_samples)
        expected_rows += WINDOW_FILL + n_samples

        # timing of fill and samples
        fill_rows = np.nonzero((kind == 1) & (period >= p0 - WINDOW_FILL) & (period < p0))[0]
        rows = np.nonzero((kind == 2) & (period >= p0) & (period < p0 + n_samples))[0]
        if len(fill_rows) != WINDOW_FILL or np.any(period[fill_rows] != np.arange(p0 - 32, p0)):
            print(f"{line['name']}: fill periods wrong")
            failures += 1
            continue
        if len(rows) != n_samples or np.any(period[rows] != p0 + np.arange(n_samples)):
            print(f"{line['name']}: sample periods wrong ({len(rows)} rows)")
            failures += 1
            continue
        for n, row in enumerate(rows):
            slot, index, flags = head[row][1], head[row][2], head[row][3]
            last = n == n_samples - 1 and line["cut"] is None
            if slot != line["slot"] or index != n or (flags & 1) != (n == 0) or \
                    ((flags >> 1) & 1) != last:
                print(f"{line['name']}: tag of sample {n} wrong")
                failures += 1
                break

        # the model against the exact rounded root and the range limit
        delays, faults, new_fault = model(line)
        exact = exact_roots(line)
        r = line["depth"] + np.arange(n_samples, dtype=np.int64)[:, None, None]
        clean = ~faults
        if np.any((delays - line["t0"] - 8 * r)[clean] != exact[clean]):
            print(f"{line['name']}: model tracker differs from the exact rounded root")
            failures += 1
        if np.any(range_faults(line) & ~faults):
            print(f"{line['name']}: model keeps a root beyond 2^17")
            failures += 1
        unit = unit_beams(line)
        if np.any(faults[0][:, ~unit] == 0):
            print(f"{line['name']}: model keeps a beam that is not a unit direction")
            failures += 1

        # bit-exact against the model
        ref_base, ref_tap = outputs(line, delays, faults)
        if np.any(base[fill_rows] != ref_base[0][None, :]):
            print(f"{line['name']}: fill bases differ from sample 0")
            failures += 1
        bad = np.nonzero(np.any(base[rows] != ref_base, axis=1))[0]
        if len(bad):
            n = bad[0]
            print(f"{line['name']}: {len(bad)} samples with a wrong base, first {n}:"
                  f" got {base[rows][n].tolist()} expected {ref_base[n].tolist()}")
            failures += 1
        step = np.diff(base[rows], axis=0) % 2**BASE_BITS
        if np.any(step > 1):
            n, c = np.argwhere(step > 1)[0]
            print(f"{line['name']}: {int((step > 1).sum())} bases step by more than one sample,"
                  f" first channel {c} from sample {n} to {n + 1}")
            failures += 1
        bad = np.nonzero(np.any(tap[rows] != ref_tap, axis=(1, 2)))[0]
        if len(bad):
            n = bad[0]
            print(f"{line['name']}: {len(bad)} samples with a wrong tap, first {n}:"
                  f" got {tap[rows][n].tolist()} expected {ref_tap[n].tolist()}")
            failures += 1
        got_fault = np.array([(head[r][3] >> 2) & 1 for r in rows], dtype=bool)
        if np.any(got_fault != new_fault):
            print(f"{line['name']}: fault pulses differ, at samples"
                  f" {np.nonzero(got_fault != new_fault)[0][:8].tolist()}"
                  f" (seen at {np.nonzero(got_fault)[0][:8].tolist()},"
                  f" expected at {np.nonzero(new_fault)[0][:8].tolist()})")
            failures += 1
        if faults.any():
            cover = fault_cover(line, delays, faults)
            print(f"{line['name']}: " + ", ".join(f"{key} {value}" for key, value in cover.items()))

        # applied delays, read back from base, offset and phase
        t = tap[rows]
        live = (t & 0x80) == 0
        relative = (base[rows] - line["fire"] + 2**13) % 2**BASE_BITS - 2**13
        applied = 16 * (relative[..., None] + ((t >> 4) & 7) + 1) + (t & 15)
        longest = accuracy = "-"
        if line.get("geometric", True):
            error = np.abs(applied / 16 - geometric(line))[live]
            line_worst = error.max() if error.size else 0.0
            longest = f"{path_length(line)[:, :, unit].max():.6f}" if unit.any() else "-"
            accuracy = f"{line_worst:>10.6f} {max(0.0, line_worst - 1 / 32):>12.6f}"
            if line["depth"] >= 12:
                worst = max(worst, line_worst)
                if line_worst > TOLERANCE:
                    print(f"{line['name']}: delay error {line_worst:.6f} beyond the bound")
                    failures += 1
        print(f"{line['name']:<20} {int((~live).sum()):>8} {int(faults[-1].sum()):>7}"
              f" {int((~unit).sum()):>8} {int((exact == TOP_ROOT).sum()):>9} {longest:>13}"
              f" {accuracy:>23}")
    if len(head) != expected_rows:
        print(f"{len(head)} output periods, expected {expected_rows}")
        failures += 1
    print(f"worst delay error {worst:.6f} samples, bound {TOLERANCE:.6f}")
    if failures:
        sys.exit(f"{failures} check(s) failed")
    print("delay generator check passed")


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("generate")
    gen.add_argument("--channels", type=int, default=16)
    gen.add_argument("--kind", choices=["mixed", "frame", "reset", "limit", "fault", "corner"],
                     default="mixed")
    gen.add_argument("--seed", type=int, default=1)
    gen.add_argument("--out", required=True)
    chk = sub.add_parser("check")
    chk.add_argument("--case", required=True)
    chk.add_argument("--dump", required=True)
    args = parser.parse_args()
    if args.command == "generate":
        Path(args.out).parent.mkdir(parents=True, exist_ok=True)
        write_case(build_cases(args.channels, args.kind, args.seed), args.out)
    else:
        check(args.case, args.dump)


if __name__ == "__main__":
    main()
