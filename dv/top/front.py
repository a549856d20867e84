#!/usr/bin/env python3

import argparse
import copy
import math
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from lbf_model import backend, frontend, geometry, packets, phantom  # noqa: E402
from lbf_model import bank as bankmod  # noqa: E402
from lbf_model import line as line_model  # noqa: E402
from lbf_model.geometry import Beam, Scan, ScanEntry  # noqa: E402

TOLERANCE = 1 / 32 + 1 / 512
START_DEPTH = 32  # 16 samples, the least the aperture recursion allows
FIRST_FIRE = 64
WORDS_HEAD = 3
WINDOW_FILL = 32
QUIET = 24  # idle periods on each side of a live register change

# REGISTERS
CTRL = 0x008
STATUS = 0x00C
CRC_EXPECTED = 0x014
DEAD_MASK = 0x080
LANE_OFFSET = 0x100
IRQ_RAW = 0x020
MASKED_TAPS = 0x03C
TRACKING_FAULTS = 0x040
CTRL_COMMIT = 1 << 1
STATUS_BANK_VALID = 1 << 4
IRQ_TRACKING_FAULT = 1 << 8


@dataclass
class Case:
    name: str
    channels: int
    scan: Scan
    fires: list  # (period after the first adc line, line)
    checks: tuple = ("delays",)
    targets: list = field(default_factory=list)
    transmit: list = field(default_factory=list)  # per line
    noise: float = 0.0
    offsets: list = None
    dead_mask: int = 0
    sink: int = 100
    bank: object = None
    expect_masked: str = ""  # active channel-beams muted by the window: none, window, some
    expect_packets: bool = False
    bank_settings: dict = field(default_factory=dict)
    final_commands: list = field(default_factory=list)
    expect_fault: bool = False
    dead_changes: list = field(default_factory=list)  # (period, mask), lanes idle around it
    masked_reads: bool = False  # MASKED_TAPS after each packet, then a clear
    masked_wide: bool = False  # the first line's masked count passes 16 bits
    fault_lines: tuple = None  # lines with a tracking fault, every line when expect_fault
    isolation: bool = False  # beam 1 of line 0 is not a unit direction, line 1 its reference


def work_dir(name):
    return ROOT / "build" / "tests" / name


# SCAN HELPERS
def schedule(scan, first=FIRST_FIRE, pri=None):
    """Fire periods for every entry in order, each as early as admission allows."""
    fires = []
    period = first
    previous = None
    for line, entry in enumerate(scan.entries):
        if previous is not None:
            gap = max(128 * previous.num_blocks, 1280,
                      previous.latency + previous.num_samples + 256 - entry.latency)
            period += max(gap, pri or 0)
        fires.append((period, line))
        previous = entry
    return fires


def fit_latencies(scan, channels, choice="low"):
    """Latency of every entry from the buffer rule, inside [L_MIN, L_MAX]."""
    bank = bankmod.from_scan(scan, channels)
    for line, entry in enumerate(scan.entries):
        low, high = frontend.latency_bounds(bank, line, channels)
        low, high = max(low, geometry.L_MIN), min(high, geometry.L_MAX)
        if low > high:
            raise ValueError(f"line {line}: no legal latency keeps the reads in the buffer")
        entry.latency = low if choice == "low" else high
        bank.scan[line] = entry.words()


def beam_targets(scan, depths, amplitude=0.3):
    targets = []
    for entry in scan.entries:
        for beam in entry.beams[1:3]:
            for r in depths:
                targets.append(phantom.target_on_beam(beam, r, amplitude))
    return targets


# CASES
def packet_settings():
    """One-partition unit spectrum, mixing at the 5 MHz pulse frequency."""
    return dict(spectra=backend.unit_spectra(), nco_step=round(5 / 32 * (1 << 16)),
                output_shift=3)


def linear_delay_case(name, channels=128, num_samples=8192):
    array = geometry.linear_array(channels)
    ex, _ = array.position
    pitch = geometry.product_pitch()
    scan = Scan(array, start_depth=START_DEPTH, aperture_slope=geometry.f_number_slope(1.0))
    # Beams an eighth of a pitch apart stay inside one window, so every delay is applied.
    spacing = pitch / 8
    scan.entries = [
        ScanEntry(geometry.linear_beams(array, 0.0, 0.0, spacing), num_samples),
        ScanEntry(geometry.linear_beams(array, ex[0] + 2 * pitch, math.radians(45), spacing),
                  num_samples),
        ScanEntry(geometry.linear_beams(array, ex[-1] - 2 * pitch, math.radians(-45), spacing),
                  num_samples),
    ]
    fit_latencies(scan, channels)
    return Case(name, channels, scan, schedule(scan), checks=("delays",))


def phased_delay_case(name, channels=128, num_samples=8192):
    array = geometry.phased_array(channels)
    spacing = math.radians(0.25)
    edge = math.radians(45) - 1.5 * spacing
    scan = Scan(array, start_depth=START_DEPTH, aperture_slope=geometry.f_number_slope(1.0))
    scan.entries = [ScanEntry(geometry.sector_beams(theta, spacing), num_samples)
                    for theta in (-edge, 0.0, edge)]
    fit_latencies(scan, channels)
    return Case(name, channels, scan, schedule(scan), checks=("delays",))


def convex_delay_case(name, channels=128, num_samples=8192):
    array = geometry.convex_array(channels)
    spacing = (array.angle[1] - array.angle[0]) / 8
    edge = array.angle[-1] - 1.5 * spacing
    scan = Scan(array, start_depth=START_DEPTH, aperture_slope=geometry.f_number_slope(1.0))
    scan.entries = [ScanEntry(geometry.convex_beams(array, angle, spacing), num_samples)
                    for angle in (-edge, 0.0, edge)]
    fit_latencies(scan, channels)
    return Case(name, channels, scan, schedule(scan), checks=("delays",))


def frame45_case(name):
    """First and last lines of a 45-degree steered frame across the 38 mm aperture."""
    channels = 128
    array = geometry.linear_array(channels)
    ex, _ = array.position
    pitch = geometry.product_pitch()
    theta = math.radians(45)
    scan = Scan(array, start_depth=START_DEPTH, aperture_slope=geometry.f_number_slope(1.0))
    scan.entries = [ScanEntry(geometry.linear_beams(array, ex[0] + 1.5 * pitch / 2, theta), 8192),
                    ScanEntry(geometry.linear_beams(array, ex[-1] - 1.5 * pitch / 2, theta), 8192)]
    fit_latencies(scan, channels)
    case = Case(name, channels, scan, schedule(scan, pri=8704), checks=("delays", "sums"),
                expect_masked="window")
    case.targets = beam_targets(scan, (200.0, 1500.0, 3500.0))
    case.transmit = [phantom.Transmit.along(entry.beams[1]) for entry in scan.entries]
    case.noise = 0.01
    return case


def back_to_back_case(name):
    """Two full lines at the target PRI, the second with the shortest legal gap."""
    channels = 16
    array = geometry.linear_array(channels)
    theta = math.radians(10)
    scan = Scan(array, start_depth=START_DEPTH, aperture_slope=geometry.f_number_slope(1.5))
    entries = []
    for latency in (geometry.L_MAX, geometry.L_MIN):
        entries.append(ScanEntry(geometry.linear_beams(array, 0.0, theta), 8192, partitions=4,
                                 discard=511, latency=latency))
    scan.entries = entries
    fires = [(FIRST_FIRE, 0), (FIRST_FIRE + 8704, 1)]
    case = Case(name, channels, scan, fires, checks=("delays", "sums"), expect_masked="none")
    case.targets = beam_targets(scan, (100.0, 2000.0, 4000.0))
    case.transmit = [phantom.Transmit.along(entry.beams[1]) for entry in scan.entries]
    case.noise = 0.02
    return case


def sums_case(name, geometry_name, packets=False):
    """One short line with point targets on its beams, 16 channels."""
    channels = 16
    if geometry_name == "linear":
        array = geometry.linear_array(channels)
        beams = geometry.linear_beams(array, 0.0, 0.0)
    elif geometry_name == "steered":
        array = geometry.linear_array(channels)
        beams = geometry.linear_beams(array, -20.0, math.radians(30),
                                      geometry.product_pitch() / 4)
    elif geometry_name == "phased":
        array = geometry.phased_array(channels)
        beams = geometry.sector_beams(math.radians(-25), math.radians(1.0))
    else:
        array = geometry.convex_array(channels, radius=geometry.mm(20.0))
        beams = geometry.convex_beams(array, array.angle[4],
                                      (array.angle[1] - array.angle[0]) / 4)
    scan = Scan(array, start_depth=START_DEPTH, aperture_slope=geometry.f_number_slope(1.0))
    t0 = {"phased": -21, "convex": 37}.get(geometry_name, 0)
    scan.entries = [ScanEntry(beams, 1024, t0=t0)]
    fit_latencies(scan, channels)
    case = Case(name, channels, scan, schedule(scan), checks=("delays", "sums"),
                expect_masked="none", expect_packets=packets)
    case.targets = beam_targets(scan, (60.0, 180.0, 400.0))
    case.transmit = [phantom.Transmit.along(beams[1], t0)]
    case.noise = 0.02
    if geometry_name == "steered":
        case.offsets = [(7 * c) % 23 - 11 for c in range(channels)]
        case.dead_mask = 1 << 5
    if geometry_name == "convex":
        case.sink = 60
    if packets:
        case.checks = ("delays", "sums", "packets")
        case.bank_settings = packet_settings()
    return case


def ingest_case(name):
    """Echoes at the ADC rails with large lane offsets, so the offset removal saturates."""
    channels = 16
    array = geometry.linear_array(channels)
    beams = geometry.linear_beams(array, 10.0, math.radians(-15), geometry.product_pitch() / 4)
    scan = Scan(array, start_depth=START_DEPTH, aperture_slope=geometry.f_number_slope(0.75))
    scan.entries = [ScanEntry(beams, 512)]
    fit_latencies(scan, channels)
    case = Case(name, channels, scan, schedule(scan), checks=("delays", "sums"),
                expect_masked="none")
    case.targets = [phantom.target_on_beam(beams[1], r, 1.4) for r in (40.0, 120.0, 200.0)]
    case.transmit = [phantom.Transmit.along(beams[1])]
    case.offsets = [(1500 if c % 2 else -1300) if c % 3 else 0 for c in range(channels)]
    case.dead_mask = (1 << 0) | (1 << 9)
    return case


def tracking_fault_case(name):
    """Beam origins behind the array, so the beams pass close to element 7 and it faults."""
    channels = 16
    array = geometry.linear_array(channels)
    ex, _ = array.position
    # Beams 0 to 2 pass 1 to 1.5 samples from element 7, so their delays bend beyond the
    # candidates at depths of 28 to 30 samples. Beam 3 passes 1.75 samples away and stays
    # within them.
    beams = [Beam.at(ex[7] + miss, -behind, 0.0)
             for miss, behind in ((1.0, 28.0), (1.25, 29.0), (1.5, 30.0), (1.75, 31.0))]
    scan = Scan(array, start_depth=START_DEPTH, aperture_slope=geometry.f_number_slope(1.0))
    scan.entries = [ScanEntry(beams, 256)]
    fit_latencies(scan, channels)
    case = Case(name, channels, scan, schedule(scan), checks=("delays", "sums", "packets"),
                expect_masked="none", expect_packets=True, bank_settings=packet_settings())
    case.targets = [phantom.target_on_beam(beam, r) for beam in beams for r in (40.0, 90.0)]
    case.transmit = [phantom.Transmit.along(beams[1])]
    case.noise = 0.02
    case.expect_fault = True
    case.final_commands = [f"apb_read {TRACKING_FAULTS:x} 1",
                           f"apb_read {IRQ_RAW:x} {IRQ_TRACKING_FAULT:x} {IRQ_TRACKING_FAULT:x}"]
    return case


def dead_change_case(name):
    """A dead-mask change in the middle of a line: the line keeps the mask of its fire."""
    channels = 16
    array = geometry.linear_array(channels)
    beams = geometry.linear_beams(array, 0.0, math.radians(5), geometry.product_pitch() / 4)
    scan = Scan(array, start_depth=START_DEPTH, aperture_slope=geometry.f_number_slope(0.5))
    scan.entries = [ScanEntry(beams, 1024), ScanEntry(beams, 1024)]
    fit_latencies(scan, channels)
    case = Case(name, channels, scan, schedule(scan), checks=("delays", "sums"),
                expect_masked="none")
    # Echoes before and after the change, none within QUIET periods of it
    case.targets = [phantom.target_on_beam(beams[1], r) for r in (60.0, 150.0, 380.0, 460.0)]
    case.transmit = [phantom.Transmit.along(beams[1])]
    case.dead_mask = 1 << 3
    case.dead_changes = [(FIRST_FIRE + 560, 1 << 5)]
    return case


def window_mask_case(name, packets=False):
    """Four beams fanned to +-45 degrees from one origin: outer beams leave the window."""
    channels = 16
    array = geometry.linear_array(channels)
    angles = [math.radians(a) for a in (-45.0, -2.0, 2.0, 45.0)]
    beams = [Beam.at(0.0, 0.0, angle) for angle in angles]
    scan = Scan(array, start_depth=START_DEPTH, aperture_slope=geometry.f_number_slope(0.5))
    scan.entries = [ScanEntry(beams, 1024)]
    fit_latencies(scan, channels)
    case = Case(name, channels, scan, schedule(scan),
                checks=("delays", "sums") + (("packets",) if packets else ()),
                expect_masked="some", expect_packets=packets)
    case.targets = [phantom.target_on_beam(beam, r) for beam in beams for r in (80.0, 300.0)]
    case.transmit = [phantom.Transmit(t0=0.0)]
    case.noise = 0.02
    if packets:
        case.bank_settings = packet_settings()
    return case


def masked_count_case(name):
    """A 45-degree line whose masked count passes 16 bits, then a short -45-degree line."""
    channels = 16
    array = geometry.linear_array(channels)
    scan = Scan(array, start_depth=START_DEPTH, aperture_slope=geometry.f_number_slope(1.0))
    scan.entries = [ScanEntry(geometry.linear_beams(array, 0.0, math.radians(45)), 8192),
                    ScanEntry(geometry.linear_beams(array, 0.0, math.radians(-45)), 1024)]
    fit_latencies(scan, channels)
    # The second line fires late, so that MASKED_TAPS is read after the first packet and
    # well before the front end reports the second line.
    fires = [(FIRST_FIRE, 0), (FIRST_FIRE + 10240, 1)]
    case = Case(name, channels, scan, fires, checks=("delays", "sums", "packets"),
                expect_masked="window", expect_packets=True, bank_settings=packet_settings(),
                masked_reads=True, masked_wide=True)
    case.targets = beam_targets(scan, (200.0, 480.0, 1500.0, 3500.0))
    case.transmit = [phantom.Transmit.along(entry.beams[1]) for entry in scan.entries]
    case.noise = 0.01
    return case


def random_case(name, seed):
    """Random lines in one bank: geometry, steering, t0, latency, window table, lanes."""
    rng = np.random.default_rng(seed)
    channels = 16
    kind = ("linear", "phased", "convex")[seed % 3]
    if kind == "linear":
        array = geometry.linear_array(channels)
    elif kind == "phased":
        array = geometry.phased_array(channels)
    else:
        array = geometry.convex_array(channels, radius=geometry.mm(15.0))
    ex, ez = array.position
    scan = Scan(array, start_depth=int(rng.integers(32, 80)),
                aperture_slope=geometry.f_number_slope(float(rng.uniform(0.6, 3.0))))
    for line in range(4):
        # Beam sets close together, except the last line, whose beams scatter.
        spread = 0.6 if line == 3 else 0.03
        c = int(rng.integers(0, channels))
        center = array.angle[c] if kind == "convex" else float(rng.uniform(-0.7, 0.7))
        beams = []
        for _ in range(geometry.NUM_BEAMS):
            theta = float(np.clip(center + rng.uniform(-spread, spread), -0.78, 0.78))
            beams.append(Beam.at(ex[c] + rng.uniform(-2, 2), ez[c], theta))
        entry = ScanEntry(beams, 128 * int(rng.integers(2, 17)), t0=int(rng.integers(-64, 64)))
        scan.entries.append(entry)
    bank = bankmod.from_scan(scan, channels)
    for line, entry in enumerate(scan.entries):
        low, high = frontend.latency_bounds(bank, line, channels)
        low, high = max(low, geometry.L_MIN), min(high, geometry.L_MAX)
        entry.latency = int(rng.integers(low, high + 1)) if low <= high else geometry.L_MAX
    case = Case(name, channels, scan, schedule(scan), checks=("delays", "sums"))
    case.bank_settings = dict(apodization=[int(v) for v in rng.integers(0, 0x10000, 64)])
    case.targets = [phantom.Target(float(rng.uniform(ex[0], ex[-1])), float(rng.uniform(20, 700)),
                                   float(rng.uniform(0.05, 0.4))) for _ in range(12)]
    case.transmit = [phantom.Transmit(t0=entry.t0 / 16) for entry in scan.entries]
    case.noise = 0.05
    case.offsets = [int(v) for v in rng.integers(-200, 200, channels)]
    case.dead_mask = int(rng.integers(0, 1 << channels)) & int(rng.integers(0, 1 << channels))
    return case


def probe_delay_case(name):
    """Elements and origin at the extreme position codes, steered -43.6 degrees across the
    array from its far end, START_DEPTH 4,095 and a full line.

    The line is far outside the buffer rule, so only the applied delays are checked.
    """
    channels = 16
    top = (1 << (geometry.POS_W - 1)) - 1
    bottom = -(1 << (geometry.POS_W - 1))
    x = np.array([bottom + (c * (top - bottom) + 7) // 15 for c in range(channels)],
                 dtype=np.int64)
    array = geometry.Array("linear", x, np.full(channels, top, dtype=np.int64))
    theta = math.radians(-43.6)
    beams = [Beam(top, top, geometry.to_fixed(math.sin(theta), geometry.DIR_FRAC, geometry.DIR_W),
                  geometry.to_fixed(math.cos(theta), geometry.DIR_FRAC, geometry.DIR_W))
             for _ in range(geometry.NUM_BEAMS)]
    scan = Scan(array, start_depth=(1 << geometry.DEPTH_W) - 1,
                aperture_slope=geometry.f_number_slope(1.0))
    scan.entries = [ScanEntry(beams, 8192, latency=geometry.L_MAX)]
    return Case(name, channels, scan, schedule(scan), checks=("delays",))


def fault_isolation_case(name):
    """Beam 1 of the first line has the largest direction codes, s = k = 2^31 - 1, so it
    is no unit direction. The second line repeats the first with beam 1 a copy of beam 0."""
    channels = 16
    array = geometry.linear_array(channels)
    ex, _ = array.position
    pitch = geometry.product_pitch()
    unit = geometry.linear_beams(array, ex[7], math.radians(12), pitch / 4)
    largest = (1 << (geometry.DIR_W - 1)) - 1
    faulty = Beam(unit[1].origin_x, unit[1].origin_z, largest, largest)
    scan = Scan(array, start_depth=START_DEPTH, aperture_slope=geometry.f_number_slope(1.0))
    scan.entries = [ScanEntry([unit[0], faulty, unit[2], unit[3]], 1024),
                    ScanEntry([unit[0], unit[0], unit[2], unit[3]], 1024)]
    fit_latencies(scan, channels)
    # Far apart, so that MASKED_TAPS is read after the first packet and before the front
    # end reports the second line
    fires = [(FIRST_FIRE, 0), (FIRST_FIRE + 4096, 1)]
    case = Case(name, channels, scan, fires, checks=("delays", "sums", "packets"),
                expect_masked="none", expect_packets=True, bank_settings=packet_settings(),
                masked_reads=True, fault_lines=(0,), isolation=True)
    case.targets = [phantom.target_on_beam(unit[b], r, 0.3)
                    for b in (0, 2, 3) for r in (60.0, 180.0, 400.0)]
    case.transmit = [phantom.Transmit.along(unit[2])]
    case.noise = 0.02
    case.final_commands = [f"apb_read {TRACKING_FAULTS:x} 1",
                           f"apb_read {IRQ_RAW:x} {IRQ_TRACKING_FAULT:x} {IRQ_TRACKING_FAULT:x}"]
    return case


CASES = {
    "fe_delay_linear128": linear_delay_case,
    "fe_delay_phased128": phased_delay_case,
    "fe_delay_convex128": convex_delay_case,
    "fe_frame45_128": frame45_case,
    "fe_back_to_back": back_to_back_case,
    "fe_sums_linear": lambda n: sums_case(n, "linear"),
    "fe_sums_steered": lambda n: sums_case(n, "steered"),
    "fe_sums_phased": lambda n: sums_case(n, "phased"),
    "fe_sums_convex": lambda n: sums_case(n, "convex"),
    "fe_window_mask": window_mask_case,
    "fe_ingest_saturation": ingest_case,
    "fe_tracking_fault": tracking_fault_case,
    "fe_dead_mask_change": dead_change_case,
    "fe_random_1": lambda n: random_case(n, 1),
    "fe_random_2": lambda n: random_case(n, 2),
    "fe_random_3": lambda n: random_case(n, 3),
    "top_e2e_linear": lambda n: sums_case(n, "linear", packets=True),
    "top_e2e_steered": lambda n: sums_case(n, "steered", packets=True),
    "top_e2e_phased": lambda n: sums_case(n, "phased", packets=True),
    "top_e2e_convex": lambda n: sums_case(n, "convex", packets=True),
    "top_e2e_window_mask": lambda n: window_mask_case(n, packets=True),
    "top_masked_45": masked_count_case,
    "top_probe_delay": probe_delay_case,
    "top_fault_isolation": fault_isolation_case,
}


# STIMULUS
def adc_periods(case):
    last = max(period + case.scan.entries[line].latency + case.scan.entries[line].num_samples
               for period, line in case.fires)
    return last + 64


def lane_codes(case):
    periods = adc_periods(case)
    if not case.targets:
        rng = np.random.default_rng(len(case.name))
        return rng.integers(0x700, 0x900, (periods, case.channels))
    signal = np.zeros((periods, case.channels))
    for (period, _), transmit in zip(case.fires, case.transmit * len(case.fires)):
        signal += phantom.echoes(case.scan.array, case.targets, transmit, periods, period)
    noise = case.noise * np.random.default_rng(7).standard_normal(signal.shape)
    return phantom.adc_codes(signal + noise)


def make_case(name):
    case = CASES[name](name)
    case.bank = bankmod.from_scan(case.scan, case.channels, **case.bank_settings)
    return case


def prep(name):
    case = make_case(name)
    bank = case.bank
    work = work_dir(name)
    work.mkdir(parents=True, exist_ok=True)
    bank.write(work / "bank.txt")
    codes = lane_codes(case)
    phantom.write_adc(work / "adc.txt", codes)

    lines = [f"sink {case.sink} 1",
             "load_bank bank.txt",
             f"apb_write {CRC_EXPECTED:x} {bank.crc():08x}",
             f"apb_write {CTRL:x} {CTRL_COMMIT:x}",
             f"poll {STATUS:x} {STATUS_BANK_VALID:x} {STATUS_BANK_VALID:x}"]
    if case.dead_mask:
        for i in range((case.channels + 31) // 32):
            lines.append(f"apb_write {DEAD_MASK + 4 * i:x} "
                         f"{(case.dead_mask >> (32 * i)) & 0xFFFFFFFF:08x}")
    if case.offsets:
        for c, offset in enumerate(case.offsets):
            lines.append(f"apb_write {LANE_OFFSET + 4 * c:x} {offset & 0xFFF:x}")
    lines.append("adc adc.txt")
    for period, line in case.fires:
        lines.append(f"fire {period} {line}")
    for change, value in case.dead_changes:
        quiet = codes[change - QUIET:change + QUIET]
        if np.any(quiet != phantom.IDLE_CODE):
            raise ValueError(f"the lanes are not idle around the mask change at {change}")
        lines.append(f"wait_until {change}")
        for i in range((case.channels + 31) // 32):
            lines.append(f"apb_write {DEAD_MASK + 4 * i:x} {(value >> (32 * i)) & 0xFFFFFFFF:08x}")
    last_period, last_line = case.fires[-1]
    last = case.scan.entries[last_line]
    if case.masked_reads:
        lines += masked_reads(case, codes)
    else:
        lines.append(f"wait_until {last_period + last.latency + last.num_samples + 16}")
        if case.expect_packets:
            lines.append(f"wait_packets {len(case.fires)}")
    lines += case.final_commands
    lines.append("end")
    (work / "script.txt").write_text("\n".join(lines) + "\n")
    print(f"{name}: {len(case.fires)} lines, {case.channels} channels, {len(codes)} periods")
    for line, entry in enumerate(case.scan.entries):
        print(f"  line {line}: N {entry.num_samples}, L {entry.latency}")


def masked_reads(case, codes):
    """MASKED_TAPS after each packet, the sum of the model's counts, then a clear."""
    models = build_models(case, codes)
    counts = []
    commands = []
    for number, key in enumerate(case.fires, 1):
        counts.append(models[key].masked)
        commands += [f"wait_packets {number}",
                     f"apb_read {MASKED_TAPS:x} {packets.masked_taps(counts):08x}"]
    # A write with one byte strobe clears the whole counter.
    commands += [f"apb_write {MASKED_TAPS:x} ffffffff 8",
                 f"apb_read {MASKED_TAPS:x} 00000000"]
    print(f"  masked counts {counts}, MASKED_TAPS {packets.masked_taps(counts)}")
    return commands


# CHECKS
class Report:
    def __init__(self, work):
        self.errors = []
        self.notes = []
        self.work = work

    def error(self, text):
        if len(self.errors) < 40:
            print("ERROR", text)
        self.errors.append(text)

    def note(self, text):
        print(text)
        self.notes.append(text)


def read_delays(path, channels):
    words = np.fromfile(path, dtype="<u4")
    width = WORDS_HEAD + 5 * channels
    if words.size % width:
        raise ValueError(f"{path}: {words.size} words is not a whole number of records")
    return words.reshape(-1, width)


def split_lines(fire_column):
    """Record ranges of each line, in order, from the fire-period column."""
    starts = [0] + [i for i in range(1, len(fire_column)) if fire_column[i] != fire_column[i - 1]]
    ends = starts[1:] + [len(fire_column)]
    return list(zip(starts, ends))


def check_fill(case, report, label, fill, fire, entry, dl):
    """The window fill: the 32 periods before sample 0 carry sample 0's bases and taps."""
    first = (fire + entry.latency - frontend.FE_LEAD) & 0xFFFFFFFF
    expected = (first - WINDOW_FILL + np.arange(WINDOW_FILL)) & 0xFFFFFFFF
    periods = fill[:, 2].astype(np.int64)
    if not np.array_equal(periods, expected):
        report.error(f"{label}: fill in {len(fill)} periods "
                     f"({', '.join(str(int(p) - first) for p in periods[:4])}... from sample 0), "
                     f"expected {WINDOW_FILL} periods up to sample 0")
    if not len(fill):
        return
    base = frontend.signed(fill[:, WORDS_HEAD:WORDS_HEAD + case.channels], 32)
    bad = np.argwhere(base != dl.m[None, :, 0] - 3)
    if bad.size:
        k, c = bad[0]
        report.error(f"{label}: fill period {k} carries base F{base[k, c]:+d} for channel {c}, "
                     f"expected sample 0's F{dl.m[c, 0] - 3:+d}")


def check_delays(case, report, models):
    path = report.work / "delays.bin"
    if not path.exists():
        report.error("no delay monitor file")
        return
    records = read_delays(path, case.channels)
    ranges = split_lines(records[:, 1])
    if len(ranges) != len(case.fires):
        report.error(f"delay generator ran {len(ranges)} lines, {len(case.fires)} fired")
    accuracy = []
    for (start, end), (period, line) in zip(ranges, case.fires):
        entry = case.scan.entries[line]
        model = models[(period, line)]
        dl = model.delays
        rec = records[start:end]
        label = f"line {line} (fire {period})"
        fire = int(rec[0, 1])
        fill = rec[(rec[:, 0] >> 27) & 1 == 1]
        rec = rec[(rec[:, 0] >> 27) & 1 == 0]
        check_fill(case, report, label, fill, fire, entry, dl)
        num = entry.num_samples
        if len(rec) != num:
            report.error(f"{label}: {len(rec)} delay samples, expected {num}")
            num = min(num, len(rec))
            rec = rec[:num]
        tag = rec[:, 0].astype(np.int64)
        index = tag & 0x1FFF
        n = np.arange(num)
        if not np.array_equal(index, n):
            report.error(f"{label}: sample indices out of order, first bad at "
                         f"{int(np.argmax(index != n))}")
        first = (tag >> 29) & 1
        last = (tag >> 28) & 1
        if first.sum() != 1 or first[0] != 1 or last.sum() != 1 or last[-1] != 1:
            report.error(f"{label}: first/last markers wrong")
        expected_period = (fire + entry.latency - frontend.FE_LEAD + n) & 0xFFFFFFFF
        late = np.flatnonzero(rec[:, 2].astype(np.int64) != expected_period)
        if late.size:
            report.error(f"{label}: sample {late[0]} in period {int(rec[late[0], 2])}, "
                         f"expected {int(expected_period[late[0]])}")

        base = frontend.signed(rec[:, WORDS_HEAD:WORDS_HEAD + case.channels].T, 32)
        taps = rec[:, WORDS_HEAD + case.channels:].astype(np.int64)
        taps = taps.reshape(num, case.channels, frontend.NUM_BEAMS).transpose(1, 2, 0)
        mute = (taps >> 7) & 1 == 1
        offset = (taps >> 4) & 7
        phase = taps & 15
        q = 16 * (base[:, None, :] + offset + 1) + phase

        expected_base = dl.m[:, :num] - 3
        bad = np.argwhere(base != expected_base)
        if bad.size:
            c, k = bad[0]
            report.error(f"{label}: base of channel {c} at sample {k} is F{base[c, k]:+d}, "
                         f"expected F{expected_base[c, k]:+d} ({len(bad)} differ)")
        bad = np.argwhere(mute != dl.mute[..., :num])
        if bad.size:
            c, b, k = bad[0]
            report.error(f"{label}: mute of channel {c} beam {b} at sample {k} is "
                         f"{int(mute[c, b, k])} ({len(bad)} differ)")
        both = ~mute & ~dl.mute[..., :num]
        bad = np.argwhere(both & (q != dl.q[..., :num]))
        if bad.size:
            c, b, k = bad[0]
            report.error(f"{label}: delay of channel {c} beam {b} at sample {k} is "
                         f"{q[c, b, k]}/16, expected {dl.q[c, b, k]}/16 ({len(bad)} differ)")

        # Read positions advance by 0 to 1 sample per output sample
        step = np.diff(q, axis=2)
        both_applied = ~mute[..., 1:] & ~mute[..., :-1]
        bad = np.argwhere(both_applied & ((step < 0) | (step > 16)))
        if bad.size:
            c, b, k = bad[0]
            report.error(f"{label}: channel {c} beam {b} moves by {step[c, b, k]}/16 after "
                         f"sample {k}")
        base_step = np.diff(base, axis=1)
        if base_step.size and (base_step.min() < 0 or base_step.max() > 1):
            report.error(f"{label}: a window base moves by {int(base_step.min())} to "
                         f"{int(base_step.max())} samples")

        # Accuracy against the double-precision geometry
        geo = np.stack([geometry.geometric_delay(case.scan.array, beam, entry.t0,
                                                 case.scan.start_depth, num,
                                                 channels=np.arange(case.channels))
                        for beam in entry.beams], axis=1)
        error = np.where(~mute, np.abs(q / 16.0 - geo), 0.0)
        worst = float(error.max())
        muted = int(mute.sum())
        accuracy.append((line, worst, muted))
        report.note(f"{label}: worst delay error {worst:.5f} samples ({worst * 512:.2f}/512), "
                    f"{muted} muted of {mute.size}")
        if worst > TOLERANCE:
            c, b, k = np.unravel_index(np.argmax(error), error.shape)
            report.error(f"{label}: delay of channel {c} beam {b} at sample {k} is off by "
                         f"{worst:.5f} samples (limit {TOLERANCE:.5f})")
    with open(report.work / "accuracy.txt", "w") as out:
        for line, worst, muted in accuracy:
            out.write(f"{case.name} line {line} worst {worst:.6f} samples muted {muted}\n")


def read_sums(path):
    sums, status = [], []
    with open(path) as source:
        for text in source:
            fields = text.split()
            if fields[0] == "sum":
                numbers = [int(v) for v in fields[1:8]]
                values = [int(v, 16) for v in fields[8:12]]
                values = [v - (1 << 24) if v & 0x800000 else v for v in values]
                sums.append(numbers + values)
            elif fields[0] == "status":
                status.append([int(v) for v in fields[1:]])
    return np.array(sums, dtype=np.int64).reshape(-1, 11), status


def check_sums(case, report, models):
    path = report.work / "sums.txt"
    if not path.exists():
        report.error("no sum monitor file")
        return
    sums, status = read_sums(path)
    ranges = split_lines(sums[:, 1]) if len(sums) else []
    if len(ranges) != len(case.fires):
        report.error(f"beam sums of {len(ranges)} lines, {len(case.fires)} fired")
    if len(status) != len(case.fires):
        report.error(f"front-end status of {len(status)} lines, {len(case.fires)} fired")
    for i, ((start, end), (period, line)) in enumerate(zip(ranges, case.fires)):
        entry = case.scan.entries[line]
        model = models[(period, line)]
        rows = sums[start:end]
        label = f"line {line} (fire {period})"
        fire = int(rows[0, 1])
        num = entry.num_samples
        if len(rows) != num:
            report.error(f"{label}: {len(rows)} beam sums, expected {num}")
            num = min(num, len(rows))
            rows = rows[:num]
        n = np.arange(num)
        if not np.array_equal(rows[:, 4], n):
            report.error(f"{label}: sum indices out of order")
        expected_period = (fire + entry.latency + n) & 0xFFFFFFFF
        late = np.flatnonzero(rows[:, 0] != expected_period)
        if late.size:
            report.error(f"{label}: sum {late[0]} in period {rows[late[0], 0]}, expected "
                         f"{expected_period[late[0]]}")
        seen = rows[:, 7:11]
        bad = np.argwhere(seen != model.sums[:num])
        if bad.size:
            k, b = bad[0]
            report.error(f"{label}: sum of beam {b} at sample {k} is {seen[k, b]}, expected "
                         f"{model.sums[k, b]} ({len(bad)} differ)")
        peak = int(np.abs(model.sums).max())
        report.note(f"{label}: {num} sums checked, peak {peak}, masked {model.masked}, "
                    f"misses of active channel-beams "
                    f"{int((model.active & model.miss[:, None, :]).sum())}")
        if i < len(status):
            _, _, _, _, masked, fault, late_flag = status[i]
            if masked != model.masked or bool(fault) != model.trk_fault or late_flag:
                report.error(f"{label}: status masked {masked} fault {fault} cascade {late_flag}, "
                             f"expected masked {model.masked} fault {int(model.trk_fault)}")


def check_model_expectations(case, report, models):
    for (period, line), model in models.items():
        label = f"line {line} (fire {period})"
        fault = model.delays.fault
        window = int((model.active & model.delays.mute & ~fault).sum())
        missed = int((model.active & model.miss[:, None, :]).sum())
        expect_fault = (case.expect_fault if case.fault_lines is None
                        else line in case.fault_lines)
        if model.trk_fault != expect_fault:
            report.error(f"{label}: tracking fault {model.trk_fault} in the model, the case "
                         f"expects {expect_fault}")
        if case.expect_masked == "none" and (window or missed):
            report.error(f"{label}: the case mutes {window} and misses {missed} active "
                         f"channel-beam samples, it should mute none")
        if case.expect_masked == "window" and missed:
            report.error(f"{label}: the case misses {missed} active channel-beam samples in "
                         f"the buffer")
        active = int(model.active.sum())
        report.note(f"{label}: {active} active channel-beam samples, {window} muted by the "
                    f"window rule ({100.0 * window / max(active, 1):.1f} %), {missed} missed")
        if case.expect_masked == "some" and not window:
            report.error(f"{label}: the case never takes a beam out of the window")
        if expect_fault:
            check_fault_visible(report, label, model)


def check_masked_reads(case, report, models):
    """Each read fell between its packet and the next line's count, and in a wide case
    the first line passes 16 bits."""
    first = models[case.fires[0]]
    if case.masked_wide and first.masked <= 0xFFFF:
        report.error(f"the first line masks {first.masked} channel-beam samples, which a "
                     f"16-bit count holds")
    path = report.work / "sums.txt"
    if not path.exists():
        return
    _, status = read_sums(path)
    reads = []
    for text in (report.work / "tb.log").read_text().splitlines():
        head, _, rest = text.partition(": ")
        if rest.startswith(f"apb_read {MASKED_TAPS:x} "):
            reads.append(int(head.split()[1]))
    if len(reads) < len(case.fires) or len(status) != len(case.fires):
        report.error(f"{len(reads)} MASKED_TAPS reads and {len(status)} line counts, "
                     f"{len(case.fires)} lines fired")
        return
    for number in range(1, len(case.fires)):
        # Status periods count from reset and fire periods from the ADC file.
        period, fire_period = status[number][0], status[number][1]
        counted = period - fire_period + case.fires[number][0]
        if reads[number - 1] >= counted:
            report.error(f"MASKED_TAPS read {number} in period {reads[number - 1]}, not before "
                         f"the count of line {number} in period {counted}")
    report.note(f"MASKED_TAPS read in periods {reads[:len(case.fires)]}, "
                f"counts {[models[key].masked for key in case.fires]}")


def check_fault_visible(report, label, model):
    """A faulted channel-beam that is active and applied up to its fault mutes a live sum."""
    fault = model.delays.fault
    applied = np.cumsum(model.delays.mute & ~fault, axis=2) == 0
    onset = fault & ~np.roll(fault, 1, axis=2)
    onset[..., 0] = fault[..., 0]
    visible = np.argwhere(onset & model.active & applied)
    report.note(f"{label}: {len(np.argwhere(onset))} channel-beams fault, "
                f"{int((model.active & fault).sum())} active samples muted by faults, "
                + ", ".join(f"channel {c} beam {b} from sample {n}" for c, b, n in visible))
    if not len(visible):
        report.error(f"{label}: no active channel-beam is applied up to its fault, so the "
                     f"fault mutes no live sum")


def check_isolation(case, report, models, codes):
    """Beam 1 of line 0 faults on every channel from sample 0 and is muted throughout, and
    beams 0, 2 and 3 keep the bases, delays, mutes and sums they have with beam 1 replaced
    by a copy of beam 0."""
    period, line = case.fires[0]
    model = models[(period, line)]
    dl = model.delays
    entry = frontend.decode_entry(case.bank.scan[line])
    unit = frontend.unit_directions(entry)
    if list(unit) != [True, False, True, True]:
        report.error(f"unit directions {list(unit)}, the case needs beam 1 alone off unit")
    others = [0, 2, 3]
    if not dl.fault[:, 1, :].all() or dl.fault[:, others, :].any():
        report.error("the model does not fault exactly beam 1 on every channel from sample 0")

    words = list(case.bank.scan[line])
    words[5:8] = words[2:5]
    reference_bank = copy.deepcopy(case.bank)
    reference_bank.scan[line] = words
    reference = frontend.run_line(reference_bank, line, lane_samples(case, codes), period,
                                  dead_mask=dead_mask_at(case, period))
    rd = reference.delays
    if reference.trk_fault or not np.array_equal(dl.m, rd.m):
        report.error("the window bases of the line differ from those without beam 1")
    for name, value, expected in (("delay", dl.q, rd.q), ("mute", dl.mute, rd.mute),
                                  ("active", model.active, reference.active)):
        if not np.array_equal(value[:, others], expected[:, others]):
            report.error(f"the {name} of beams 0, 2 and 3 differs from the line without "
                         f"beam 1")
    if not np.array_equal(model.sums[:, others], reference.sums[:, others]):
        report.error("the sums of beams 0, 2 and 3 differ from the line without beam 1")
    if np.any(model.sums[:, 1]):
        report.error("beam 1 has nonzero sums in the model")
    beam_active = int(model.active[:, 1, :].sum())
    if model.masked != beam_active or not beam_active:
        report.error(f"masked count {model.masked}, beam 1 has {beam_active} active "
                     f"channel-beam samples")
    peaks = [int(np.abs(model.sums[:, b]).max()) for b in others]
    report.note(f"line {line} (fire {period}): beam 1 masked on all {case.channels} channels, "
                f"{beam_active} active samples counted, peaks of beams 0, 2, 3 {peaks}")

    path = report.work / "delays.bin"
    if not path.exists():
        return
    records = read_delays(path, case.channels)
    start, end = split_lines(records[:, 1])[0]
    rec = records[start:end]
    rec = rec[(rec[:, 0] >> 27) & 1 == 0]
    taps = rec[:, WORDS_HEAD + case.channels:].astype(np.int64)
    taps = taps.reshape(len(rec), case.channels, frontend.NUM_BEAMS)
    if len(rec) != entry.num_samples or not np.all((taps[:, :, 1] >> 7) & 1):
        report.error("beam 1 is not muted on every channel in every sample at the delay "
                     "generator")


def check_packets(case, report, models):
    path = report.work / "packets.txt"
    if not path.exists():
        report.error("no packets.txt")
        return
    found, errors = packets.parse(packets.read_beats(path))
    for text in errors:
        report.error(text)
    if len(found) != len(case.fires):
        report.error(f"{len(found)} packets, {len(case.fires)} lines fired")
    for packet, (period, line) in zip(found, case.fires):
        model = models[(period, line)]
        entry_dict = bankmod.decode_entry(case.bank.scan[line])
        for text in packets.check_header(packet, line, 1, entry_dict) + packet.errors:
            report.error(text)
        if packet.masked != model.masked:
            report.error(f"line {line}: trailer masked count {packet.masked}, expected "
                         f"{model.masked}")
        if bool(packet.status & packets.STATUS_TRK_FAULT) != model.trk_fault:
            report.error(f"line {line}: trailer tracking fault {packet.status & 2}")
        _, expected, saturated = line_model.back_end(case.bank, entry_dict, model.sums)
        if bool(packet.status & packets.STATUS_SATURATION) != saturated:
            report.error(f"line {line}: trailer saturation {packet.status & 8}")
        mismatches = packets.compare_iq(packet, expected, label=f"line {line}: ")
        for text in mismatches:
            report.error(text)
        report.note(f"line {line}: packet of {len(packet.iq)} I/Q samples, trailer masked "
                    f"{packet.masked}, status {packet.status:#x}, "
                    f"{'mismatches' if mismatches else 'all samples match'}")


def dead_mask_at(case, period):
    mask = case.dead_mask
    for change, value in case.dead_changes:
        if period >= change:
            mask = value
    return mask


def lane_samples(case, codes):
    # The ingest applies the live mask, the aperture the one latched at the fire.
    samples = frontend.ingest(codes, case.offsets, case.dead_mask)
    for change, value in case.dead_changes:
        samples[change:] = frontend.ingest(codes[change:], case.offsets, value)
    return samples


def build_models(case, codes):
    samples = lane_samples(case, codes)
    models = {}
    for period, line in case.fires:
        models[(period, line)] = frontend.run_line(case.bank, line, samples, period,
                                                   dead_mask=dead_mask_at(case, period))
    return models


def check(name):
    work = work_dir(name)
    case = make_case(name)
    report = Report(work)
    codes = phantom.read_adc(work / "adc.txt")
    models = build_models(case, codes)
    check_model_expectations(case, report, models)
    if "delays" in case.checks:
        check_delays(case, report, models)
    if "sums" in case.checks:
        check_sums(case, report, models)
    if "packets" in case.checks:
        check_packets(case, report, models)
    if case.masked_reads:
        check_masked_reads(case, report, models)
    if case.isolation:
        check_isolation(case, report, models, codes)
    if report.errors:
        print(f"{name}: {len(report.errors)} errors")
        return 1
    print(f"{name}: front-end checks passed")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=("prep", "check", "list"))
    parser.add_argument("name", nargs="?")
    args = parser.parse_args()
    if args.action == "list":
        print("\n".join(CASES))
        return 0
    if args.name not in CASES:
        sys.exit(f"unknown case {args.name}")
    if args.action == "prep":
        prep(args.name)
        return 0
    return check(args.name)


if __name__ == "__main__":
    sys.exit(main())
