import numpy as np
from scipy import signal

import front
import toplib as t

TARGET_DB = 66.0  # error power below the compressed peak, numerical accuracy requirement
SAMPLES = 2048
DISCARD = 511
ECHO_START = 1000  # beam-sum sample of the echo's first sample
GAIN = [3000 + 37 * k for k in range(64)]
NCO_STEP = 10247
FULL_SCALE = 2047 / 2048  # largest amplitude the ADC codes hold without clipping
CHIRP = t.phantom.Chirp()
PARTITION_TAPS = 128
FIRST_FIRE = 100
TAIL = 9000  # ADC periods after the last fire

# Alias rejection over the passband stated for decimation codes 1 to 3
STATED_REJECTION = {1: 85.4, 2: 83.7, 3: 82.5}
TONE_GAIN = 0x4000  # 4.0
TONE_AMPLITUDE = 0.9
TONE_RAMP = 256  # periods of each half-Hann edge
TONE_SAMPLES = 8192  # long, to fit the alias well above the ADC quantization
TONE_FLAT = (500, 7600)  # line samples where the tone is flat, with margin for the filters
TONE_MHZ = {1: 13.017, 3: 3.263}  # first alias band, off the sample-rate harmonics

# Lines of each test: decimation code, partitions, stimulus
TESTS = {
    "top_accuracy_dec2": dict(channels=16, lines=[(1, 4, "chirp")]),
    "top_accuracy_dec4": dict(channels=16, lines=[(2, 4, "chirp")]),
    "top_accuracy_dec8": dict(channels=16, lines=[(3, 4, "chirp")]),
    "top_accuracy_128": dict(channels=128, lines=[(1, 4, "chirp")]),
    "top_unit_spectrum_dec2": dict(channels=16, lines=[(1, 1, "random")]),
    "top_unit_spectrum_dec4": dict(channels=16, lines=[(2, 1, "random")]),
    "top_unit_spectrum_dec8": dict(channels=16, lines=[(3, 1, "random")]),
    "top_alias_tone": dict(channels=16, lines=[(code, 1, "tone") for code in (1, 3)]),
    "top_partition_drop": dict(channels=16, lines=[(1, 4, "chirp"), (1, 1, "tail")]),
}
# The same lines on a build with the SRAM macro models
TESTS["top_accuracy_dec8_macros"] = TESTS["top_accuracy_dec8"]
TESTS["top_alias_tone_macros"] = TESTS["top_alias_tone"]


# STIMULUS
def matched_taps():
    pulse = CHIRP.samples()
    return 0.9 * pulse[::-1] / np.sum(pulse ** 2)


def spectra(taps):
    """H_p[k] = round(2^14 DFT256(h_p)), halves rounded up, as complex codes."""
    codes = np.zeros((t.banks.MAX_PARTITIONS, t.backend.FFT_LEN), dtype=np.complex128)
    for p in range(len(taps) // PARTITION_TAPS):
        piece = np.zeros(t.backend.FFT_LEN)
        piece[:PARTITION_TAPS] = taps[PARTITION_TAPS * p:PARTITION_TAPS * (p + 1)]
        spectrum = np.fft.fft(piece) * t.backend.COEF_ONE
        codes[p] = np.floor(spectrum.real + 0.5) + 1j * np.floor(spectrum.imag + 0.5)
    assert np.abs(codes.real).max() < 1 << 15 and np.abs(codes.imag).max() < 1 << 15
    return codes


class Tail:
    """The part of the chirp that the first partition matches, scaled to a peak of 1."""

    def __init__(self):
        self.first = CHIRP.length - PARTITION_TAPS
        self.scale = 1.0 / np.abs(CHIRP.samples()[self.first:]).max()

    def __call__(self, time):
        time = np.asarray(time, dtype=np.float64)
        return np.where(time > -1.0, self.scale * CHIRP(time + self.first), 0.0)

    @property
    def support(self):
        return -1.0, float(PARTITION_TAPS)


def line_taps(kind):
    taps = matched_taps()
    if kind == "tail":
        return taps[:PARTITION_TAPS]
    if kind == "chirp":
        return taps
    return np.ones(1)


def tone_channel(channels):
    return channels // 2 - 1


def line_discard(kind):
    """Compressed peak of the echo on RF sample ECHO_START."""
    return {"chirp": DISCARD, "tail": PARTITION_TAPS - 1}.get(kind, 0)


def line_axis(bank, line):
    """Origin and direction of the line centre, between beams 1 and 2."""
    entry = t.frontend.decode_entry(bank.scan[line])
    origin = ((entry.origin_x[1] + entry.origin_x[2]) / 32,
              (entry.origin_z[1] + entry.origin_z[2]) / 32)
    scale = 1 << t.geometry.DIR_FRAC
    direction = (entry.sin_theta[1] / scale, entry.cos_theta[1] / scale)
    return entry, origin, direction


def echo_codes(bank, line, kind, num_periods):
    """ADC codes of one fire: a point target on the line axis, echo at ECHO_START."""
    array = t.geometry.Array("linear", *[np.array(v) for v in t.frontend.decode_elements(
        bank.elements)])
    entry, origin, direction = line_axis(bank, line)
    depth = bank.start_depth / 2 + ECHO_START / 2
    target = t.phantom.Target(origin[0] + depth * direction[0],
                              origin[1] + depth * direction[1], FULL_SCALE)
    transmit = t.phantom.Transmit(origin[0], origin[1], direction[0], direction[1],
                                  entry.t0 / 16)
    waveform = CHIRP if kind == "chirp" else Tail()
    lane = t.phantom.echoes(array, [target], transmit, num_periods, waveform=waveform)
    return t.phantom.adc_codes(lane)


def tone_codes(bank, line, decimation, num_periods, num_channels):
    """A tone in the first alias band, flat over the middle of the line.

    Only the channel under the beam origins carries it. Its delay is the whole sample 2 r,
    so the beam sums hold the codes unchanged, without the spread that the growing aperture,
    the dynamic focus and the interpolation phase steps give a tone on every channel.
    """
    entry = t.frontend.decode_entry(bank.scan[line])
    frequency = TONE_MHZ[decimation] / 32.0
    period = np.arange(num_periods, dtype=np.float64)
    sample = period - entry.t0 / 16 - bank.start_depth  # line sample read on the axis
    first, last = TONE_FLAT[0] - 150 - TONE_RAMP, TONE_FLAT[1] + 150
    rise = np.clip((sample - first) / TONE_RAMP, 0.0, 1.0)
    fall = np.clip((last + TONE_RAMP - sample) / TONE_RAMP, 0.0, 1.0)
    envelope = np.sin(0.5 * np.pi * rise) ** 2 * np.sin(0.5 * np.pi * fall) ** 2
    lane = np.zeros((num_periods, num_channels))
    lane[:, tone_channel(num_channels)] = TONE_AMPLITUDE * envelope * np.cos(
        2 * np.pi * frequency * period)
    return t.phantom.adc_codes(lane)


def schedule(bank, count):
    """Fires at the earliest legal period after the previous line, so lines are adjacent."""
    fires = []
    period = FIRST_FIRE
    previous = None
    for line in range(count):
        entry = bank.entry(line)
        if previous is not None:
            blocks = t.backend.num_blocks(previous["num_samples"], previous["discard"])
            period += max(t.PRI_MIN, 128 * blocks,
                          previous["num_samples"] + 256 + previous["latency"] - entry["latency"])
        fires.append((period, line))
        previous = entry
    return fires


def make_bank(spec):
    """Every line at the array centre, broadside, its beams on the tone channel for a tone."""
    channels = spec["channels"]
    kinds = {kind for _, _, kind in spec["lines"]}
    array = t.geometry.linear_array(channels)
    scan = t.geometry.Scan(array, label="accuracy")
    centre = float(np.mean(array.position[0]))
    for decimation, partitions, kind in spec["lines"]:
        if kind == "tone":
            element = float(array.position[0][tone_channel(channels)])
            beams = [t.geometry.Beam.at(element, 0.0, 0.0)] * 4
        else:
            beams = t.geometry.linear_beams(array, centre, 0.0)
        num_samples = TONE_SAMPLES if kind == "tone" else SAMPLES
        entry = t.geometry.ScanEntry(beams, num_samples, decimation=decimation,
                                     partitions=partitions, discard=line_discard(kind))
        scan.entries.append(entry)
    bank = t.banks.from_scan(t.geometry.with_latencies(scan), channels)
    if kinds & {"chirp", "tail"}:
        bank.spectra = spectra(matched_taps())
        bank.gain = list(GAIN)
        bank.nco_step = NCO_STEP
    elif "tone" in kinds:
        bank.spectra = t.backend.unit_spectra()
        bank.gain = [TONE_GAIN] * 64
        bank.nco_step = 0
    else:
        bank.spectra = t.backend.unit_spectra()
        bank.nco_step = NCO_STEP
    return bank


def smallest_shift(bank, codes, fires):
    """Smallest OUTPUT_SHIFT at which the model saturates no I/Q value of the given lines."""
    samples = t.frontend.ingest(codes)
    rf = []
    for period, line in fires:
        expect = t.lines.run_line(bank, line, samples, period)
        rf.append((bank.entry(line), expect.rf))
    for shift in range(16):
        if not any(t.backend.ddc(r, entry["decimation"], bank.gain, bank.nco_step, shift)[1]
                   for entry, r in rf):
            return shift
    raise SystemExit("no OUTPUT_SHIFT keeps the I/Q unsaturated")


def prepare(work):
    spec = TESTS[work.name]
    channels = spec["channels"]
    bank = make_bank(spec)
    fires = schedule(bank, len(spec["lines"]))
    total = fires[-1][0] + TAIL
    codes = np.full((total, channels), t.phantom.IDLE_CODE)
    for index, ((period, line), (decimation, _, kind)) in enumerate(zip(fires, spec["lines"])):
        end = fires[index + 1][0] if index + 1 < len(fires) else total
        span = end - period
        if kind in ("chirp", "tail"):
            codes[period:end] = echo_codes(bank, line, kind, span)
        elif kind == "tone":
            codes[period:end] = tone_codes(bank, line, decimation, span, channels)
        else:
            codes[period:end] = t.random_adc(span, channels, seed=29 + decimation, spread=1900)
    if any(kind == "tone" for _, _, kind in spec["lines"]):
        bank.output_shift = 0
    else:
        bank.output_shift = smallest_shift(bank, codes, fires)
    run = t.SingleBank(work, channels, bank, codes)
    run.start(fires, "70 11")
    run.finish(packets=len(fires))


# DOUBLE-PRECISION REFERENCE
def gain_curve(num_samples, table):
    table = np.asarray(table, dtype=np.float64)
    n = np.arange(num_samples)
    k, f = n >> 7, n % 128
    upper = table[np.minimum(k + 1, 63)]
    return np.where(k < 63, table[k] + (upper - table[k]) * f / 128, table[63]) / 4096


def decimate(x, decimation_code):
    taps = t.backend.halfband_taps()
    reach = len(taps) // 2
    for _ in range(decimation_code):
        x = np.stack([np.convolve(x[:, b], taps)[reach:reach + len(x)][::2]
                      for b in range(x.shape[1])], axis=1)
    return x


def mixed(rf, bank):
    n = np.arange(len(rf))
    carrier = np.exp(-2j * np.pi * n * bank.nco_step / 65536)
    return rf * gain_curve(len(rf), bank.gain)[:, None] * carrier[:, None]


def reference(sums, taps, entry, bank):
    """I/Q of the chain in double precision, no rounding or saturation anywhere."""
    num, discard = entry["num_samples"], entry["discard"]
    rf = np.zeros((num, 4))
    for b in range(4):
        full = signal.oaconvolve(sums[:, b].astype(np.float64), taps)[discard:discard + num]
        rf[:len(full), b] = full
    return decimate(mixed(rf, bank), entry["decimation"]) / 2 ** bank.output_shift


def accuracy(seen, expected):
    """Worst beam of peak power over mean error power, in dB, and the per-beam figures."""
    peak = np.max(np.abs(expected) ** 2, axis=0)
    error = np.mean(np.abs(seen - expected) ** 2, axis=0)
    figures = 10 * np.log10(peak / np.maximum(error, 1e-30))
    return figures.min(), figures


def tone_fit(x, frequencies):
    """Least-squares complex amplitudes of tones at the given frequencies (cycles per sample)."""
    n = np.arange(len(x))
    basis = np.stack([np.exp(2j * np.pi * f * n) for f in frequencies], axis=1)
    return np.linalg.lstsq(basis, x, rcond=None)[0]


def wrap(frequency):
    return (frequency + 0.5) % 1.0 - 0.5


def rejection(sums, seen, entry, bank):
    """Tone rejection in dB: input tone at the mixer against its alias in the I/Q, per beam."""
    decimation = 1 << entry["decimation"]
    tone = TONE_MHZ[entry["decimation"]] / 32.0
    baseband = [wrap(tone - bank.nco_step / 65536), wrap(-tone - bank.nco_step / 65536)]
    folded = [wrap(f * decimation) for f in baseband]
    x = mixed(sums.astype(np.float64), bank)
    first, last = TONE_FLAT
    low, high = first // decimation, last // decimation
    worst = np.inf
    for b in range(4):
        inputs = np.abs(tone_fit(x[first:last, b], baseband))
        outputs = np.abs(tone_fit(seen[low:high, b] * 2 ** bank.output_shift, folded))
        worst = min(worst, float(np.min(20 * np.log10(inputs / np.maximum(outputs, 1e-30)))))
    return worst


def predicted_rejection(entry):
    """Rejection of the tone by the specified stages in double precision."""
    taps = t.backend.halfband_taps()
    reach = len(taps) // 2
    tone = TONE_MHZ[entry["decimation"]] / 32.0
    response = 1.0
    for stage in range(entry["decimation"]):
        f = tone * 2 ** stage
        response *= abs(np.sum(taps * np.exp(-2j * np.pi * f * (np.arange(len(taps)) - reach))))
    return -20 * np.log10(response)


def unit_bound(sums, entry, bank):
    """Largest I/Q error of a unit spectrum against the back end fed with the input directly.

    The round trip of the FFTs is within 256 + A / 2^12 of the input. Gain, mixer and
    output rounding add at most 1 LSB each, and each halfband stage multiplies an error by
    its tap magnitude sum and adds 1 LSB.
    """
    taps = t.backend.halfband_taps()
    spread = np.sum(np.abs(taps))
    round_trip = 256 + np.abs(sums).max() / 4096
    gain = max(bank.gain) / 4096
    error = round_trip * gain + 2
    for _ in range(entry["decimation"]):
        error = error * spread + 1
    return error / 2 ** bank.output_shift + 1


# CHECK
def captured_sums(checker, period):
    """Beam sums of the line fired in period, as the sum monitor saw them."""
    path = checker.work / "sums.txt"
    if not path.exists():
        checker.error("no sum monitor file")
        return None
    sums, _ = front.read_sums(path)
    rows = sums[sums[:, 1] == (checker.origin + period) & 0xFFFFFFFF]
    return rows[:, 7:11]


def check(work):
    spec = TESTS[work.name]
    checker = t.Checker(work)
    checker.check_lines()
    bank = checker.banks[1]
    figures = []
    for item, (_, _, kind) in zip(checker.expect["lines"], spec["lines"]):
        period, line = item["period"], item["line"]
        label = f"line {line} fired at {period}"
        found = checker.packet_of(period)
        if len(found) != 1:
            checker.error(f"{label}: no packet to measure")
            continue
        entry = bank.entry(line)
        model = checker.model(1, line, period)
        sums = captured_sums(checker, period)
        if sums is None:
            continue
        if sums.shape != model.sums.shape or not np.array_equal(sums, model.sums):
            checker.error(f"{label}: captured beam sums differ from the front-end model")
            continue
        seen = found[0].iq
        decimation = 1 << entry["decimation"]
        if len(seen) != entry["num_samples"] // decimation:
            checker.error(f"{label}: {len(seen)} outputs, expected "
                          f"{entry['num_samples'] // decimation}")
            continue
        if kind in ("chirp", "tail"):
            expected = reference(sums, line_taps(kind), entry, bank)
            worst, per_beam = accuracy(seen, expected)
            beams = ", ".join(f"{v:.1f}" for v in per_beam)
            figures.append(f"{label}: {kind}, {entry['partitions']} partitions, decimation "
                           f"{decimation}, OUTPUT_SHIFT {bank.output_shift}: error power "
                           f"{worst:.1f} dB below the peak (beams {beams}), target "
                           f"{TARGET_DB:.0f} dB")
            if worst < TARGET_DB:
                checker.error(f"{label}: error power only {worst:.1f} dB below the peak, "
                              f"target {TARGET_DB:.0f} dB")
        elif kind == "random":
            expected, _ = t.backend.ddc(sums, entry["decimation"], bank.gain, bank.nco_step,
                                        bank.output_shift)
            largest = max(np.abs((seen - expected).real).max(),
                          np.abs((seen - expected).imag).max())
            bound = unit_bound(sums, entry, bank)
            figures.append(f"{label}: unit spectrum, decimation {decimation}, largest I/Q "
                           f"error {largest:.0f} LSB against the input, bound {bound:.1f}")
            if largest > bound:
                checker.error(f"{label}: unit spectrum error {largest:.0f} above {bound:.1f}")
        else:
            measured = rejection(sums, seen, entry, bank)
            predicted = predicted_rejection(entry)
            stated = STATED_REJECTION[entry["decimation"]]
            figures.append(f"{label}: tone at {TONE_MHZ[entry['decimation']]} MHz, decimation "
                           f"{decimation}: rejected by {measured:.1f} dB (stages "
                           f"{predicted:.1f} dB, stated {stated} dB)")
            if measured < stated:
                checker.error(f"{label}: tone rejected by only {measured:.1f} dB, "
                              f"{stated} dB stated")
    return checker.finish(figures)


if __name__ == "__main__":
    raise SystemExit(t.main(prepare, check))
