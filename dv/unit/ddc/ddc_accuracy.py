#!/usr/bin/env python3
"""Stimulus and checks of the back-end response and accuracy tests.

response: tones in the passband and in every alias band at decimation 2, 4 and 8, for the
passband ripple and the alias rejection of the specification.
nco: DC lines mixed at several NCO steps, against the ideal mix.
accuracy: the specified 512-tap chirp measurement, compressed by the bit-exact models of the
FFT and the spectral filter, through the RTL back end, against double precision, and the
error budget stage by stage.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "fft"))
sys.path.insert(0, str(HERE.parent / "specfilt"))

import check_ddc as ddc  # noqa: E402
import fft_model  # noqa: E402
import specfilt_model  # noqa: E402

FLAT = [0x1000] * 64
HALF = 128

# RESPONSE
WINDOW = 256  # analysis window, output samples
OUTPUTS = 512  # output samples per response line
BINS = (8, 32, 60)  # tone frequencies, in cycles per window
RIPPLE_DB = 0.001
REJECTION_DB = 75.0
PASS_AMPLITUDE = 1 << 22
ALIAS_AMPLITUDE = (1 << 23) - (1 << 20)
PASS_SHIFT = 7

# ACCURACY
TAPS = 512
SAMPLES = 2048
DISCARD = 511
ECHO_START = 1000
FULL_SCALE = (1 << 23) - 1
FRONT_END_16 = 16 * 327675 // 8  # largest beam sum of a full-scale echo at 16 channels
NCO_STEP = 10247
OUTPUT_SHIFT = 7
FRONT_END_16_SHIFT = 3
# (echo amplitude at the beam sums, bank, OUTPUT_SHIFT, with the error budget)
LEVELS = ((FULL_SCALE, 0, OUTPUT_SHIFT, True), (FRONT_END_16, 1, FRONT_END_16_SHIFT, False))
TARGET_DB = 66.0
BEAM_SIGNS = (1, -1, 1, -1)


def accuracy_gains():
    return [3000 + 37 * k for k in range(64)]


def write_stimulus(path, records):
    """Records are ("B", bank, step, shift, gains) and ("L", decimation code, bank, samples)."""
    with open(path, "w") as out:
        for record in records:
            if record[0] == "B":
                _, number, step, shift, gains = record
                out.write(f"B {number} {step} {shift} " + " ".join(str(g) for g in gains)
                          + "\n")
            else:
                _, dec_code, bank, samples = record
                out.write(f"L {len(samples)} {dec_code} {bank} 100\n")
                for row in samples:
                    out.write(" ".join(str(int(v)) for v in row) + "\n")


# RESPONSE TESTS
def tone_plan():
    """(decimation code, kind, input frequency in cycles per input sample, output bin)."""
    plan = []
    for dec_code in (1, 2, 3):
        dec = 1 << dec_code
        unit = 1.0 / (WINDOW * dec)
        for k in BINS:
            plan.append((dec_code, "pass", k * unit, k))
        for j in range(1, dec // 2 + 1):
            for k in BINS:
                # j fs_out - delta folds onto -delta, j fs_out + delta onto +delta
                plan.append((dec_code, "alias", j / dec - k * unit, -k))
                if 2 * j < dec:
                    plan.append((dec_code, "alias", j / dec + k * unit, k))
    return plan


def response_lines():
    """Lines of four tones, passband tones on bank 0 and alias tones on bank 1."""
    lines = []
    plan = tone_plan()
    for dec_code in (1, 2, 3):
        for kind, bank in (("pass", 0), ("alias", 1)):
            tones = [t for t in plan if t[0] == dec_code and t[1] == kind]
            for first in range(0, len(tones), 4):
                group = tones[first:first + 4]
                count = OUTPUTS << dec_code
                n = np.arange(count)
                amplitude = PASS_AMPLITUDE if kind == "pass" else ALIAS_AMPLITUDE
                samples = np.zeros((count, 4), dtype=np.int64)
                for b, tone in enumerate(group):
                    samples[:, b] = np.floor(amplitude * np.cos(2 * np.pi * tone[2] * n) + 0.5)
                lines.append(dict(dec=dec_code, bank=bank, tones=group, samples=samples))
    return lines


def tone_level(iq, b, k):
    """Complex amplitude of bin k of beam b over the centred analysis window."""
    start = (OUTPUTS - WINDOW) // 2
    z = iq[start:start + WINDOW, 2 * b] + 1j * iq[start:start + WINDOW, 2 * b + 1]
    m = np.arange(start, start + WINDOW)
    return np.sum(z * np.exp(-2j * np.pi * k * m / WINDOW)) / WINDOW


def designed_response():
    """Passband ripple and folded alias rejection of the cascade, from the coefficients."""
    offsets = np.array([j for j in ddc.HALFBAND if j])
    values = np.array([ddc.HALFBAND[j] for j in offsets]) / 2 ** ddc.HALFBAND_SHIFT
    centre = ddc.HALFBAND[0] / 2 ** ddc.HALFBAND_SHIFT

    def stage(f):
        return centre + np.cos(2 * np.pi * np.outer(f, offsets)) @ values

    errors = 0
    for dec_code in (1, 2, 3):
        dec = 1 << dec_code
        f = np.linspace(-0.25, 0.25, 2001) / dec

        def cascade(x):
            result = np.ones_like(x)
            for s in range(dec_code):
                result = result * stage(x * 2 ** s)
            return result

        signal = np.abs(cascade(f))
        folded = sum(np.abs(cascade(f + k / dec)) ** 2 for k in range(1, dec))
        rejection = -10 * np.log10(np.max(folded / signal ** 2))
        ripple = 20 * np.log10(signal)
        print(f"decimation {dec}: designed passband {ripple.min():+.5f} to {ripple.max():+.5f} "
              f"dB, folded alias energy {rejection:.1f} dB down")
        errors += rejection < REJECTION_DB or np.max(np.abs(ripple)) > RIPPLE_DB
    return errors


def check_response(lines, outputs_by_line):
    errors = designed_response()
    rows = {}
    for stimulus, iq in zip(response_lines(), outputs_by_line):
        dec = 1 << stimulus["dec"]
        for b, (dec_code, kind, frequency, k) in enumerate(stimulus["tones"]):
            level = abs(tone_level(iq, b, k))
            if kind == "pass":
                value = 20 * math.log10(level / (PASS_AMPLITUDE / 2 / 2 ** PASS_SHIFT))
                low, high = rows.setdefault((dec, "pass"), [value, value])
                rows[(dec, "pass")] = [min(low, value), max(high, value)]
                if abs(value) > RIPPLE_DB:
                    print(f"decimation {dec}: passband gain {value:.5f} dB at "
                          f"{frequency:.5f} of the input rate")
                    errors += 1
            else:
                value = 20 * math.log10(ALIAS_AMPLITUDE / 2 / max(level, 1e-9))
                rows[(dec, "alias")] = min(rows.get((dec, "alias"), 1e9), value)
                if value < REJECTION_DB:
                    print(f"decimation {dec}: alias rejection {value:.1f} dB for the tone at "
                          f"{frequency:.5f} of the input rate")
                    errors += 1
    for dec in (2, 4, 8):
        low, high = rows[(dec, "pass")]
        print(f"decimation {dec}: passband gain {low:+.5f} to {high:+.5f} dB (limit "
              f"±{RIPPLE_DB} dB), worst alias rejection {rows[(dec, 'alias')]:.1f} dB "
              f"(required {REJECTION_DB} dB)")
    return errors


# NCO TEST
NCO_STEPS = (1237, 3001, 5555, 8191, 65536 - 1237, 65536 - 5555)
NCO_AMPLITUDE = (1 << 22) - (1 << 19)
NCO_SHIFT = 7
NCO_LEVELS = (1.0, -1.0, 0.875, -0.75)
NCO_MIN_DB = 85.0


def nco_lines():
    """DC on every beam at decimation 2, so the output is the NCO tone itself."""
    count = OUTPUTS << 1
    lines = []
    for step in NCO_STEPS:
        samples = np.zeros((count, 4), dtype=np.int64)
        for b, level in enumerate(NCO_LEVELS):
            samples[:, b] = int(NCO_AMPLITUDE * level)
        lines.append(dict(dec=1, bank=0, step=step, samples=samples))
    return lines


def check_nco(outputs_by_line):
    """Output against the ideal mix through the exact halfband, over the centred window."""
    errors = 0
    start = (OUTPUTS - WINDOW) // 2
    for stimulus, iq in zip(nco_lines(), outputs_by_line):
        n = np.arange(len(stimulus["samples"]))
        angle = 2 * np.pi * ((n * stimulus["step"]) % 65536) / 65536
        worst = None
        for b in range(4):
            z = stimulus["samples"][:, b] * np.exp(-1j * angle)
            reference = (halfband_double(z.real) + 1j * halfband_double(z.imag)) / 2 ** NCO_SHIFT
            seen = iq[:, 2 * b] + 1j * iq[:, 2 * b + 1]
            window = slice(start, start + WINDOW)
            power = np.mean(np.abs(reference[window]) ** 2)
            error = np.mean(np.abs(seen[window] - reference[window]) ** 2)
            value = 10 * np.log10(power / error)
            worst = value if worst is None else min(worst, value)
        print(f"NCO_STEP {stimulus['step']}: error power {worst:.1f} dB below the tone "
              f"(limit {NCO_MIN_DB} dB)")
        errors += worst < NCO_MIN_DB
    return errors


# ACCURACY TESTS
def chirp():
    n = np.arange(TAPS)
    frequency = 0.0625 + (0.25 - 0.0625) * n / TAPS
    return np.cos(2 * np.pi * np.cumsum(frequency)) * np.hanning(TAPS + 2)[1:-1]


def matched_filter():
    pulse = chirp()
    return 0.9 * pulse[::-1] / np.sum(pulse ** 2)


def coefficient_codes(h):
    coef = np.zeros((specfilt_model.PARTITIONS, fft_model.N, 2), dtype=np.int64)
    for p in range(specfilt_model.PARTITIONS):
        part = np.zeros(fft_model.N)
        part[:HALF] = h[HALF * p:HALF * (p + 1)]
        spectrum = np.fft.fft(part) * (1 << 14)
        coef[p, :, 0] = np.floor(spectrum.real + 0.5)
        coef[p, :, 1] = np.floor(spectrum.imag + 0.5)
    return coef


def beam_sums(amplitude=FULL_SCALE):
    sums = np.zeros((SAMPLES, 4), dtype=np.int64)
    echo = np.floor(amplitude * chirp() + 0.5).astype(np.int64)
    for b, sign in enumerate(BEAM_SIGNS):
        sums[ECHO_START:ECHO_START + TAPS, b] = sign * echo
    return sums


def stream_blocks(x):
    count = (SAMPLES + DISCARD - 1) // HALF + 1
    padded = np.concatenate([np.zeros(HALF), x, np.zeros(count * HALF - len(x))])
    return [padded[HALF * j:HALF * j + 2 * HALF] for j in range(count)]


def to_grid(value):
    return np.floor(value + 0.5)


def to_grid_complex(value):
    return to_grid(np.real(value)) + 1j * to_grid(np.imag(value))


def compress(sums, fixed, rounded=frozenset()):
    """RF beams [N, 4] through the compression chain, with the stages named in fixed in
    fixed point (bit-exact models) and the others in double precision. The input of a
    stage named in rounded is rounded to integers first."""
    h = matched_filter()
    codes = coefficient_codes(h)
    exact = np.zeros((specfilt_model.PARTITIONS, fft_model.N), dtype=complex)
    for p in range(specfilt_model.PARTITIONS):
        part = np.zeros(fft_model.N)
        part[:HALF] = h[HALF * p:HALF * (p + 1)]
        exact[p] = np.fft.fft(part)
    rf = np.zeros((SAMPLES, 4))
    for stream in range(2):
        x = sums[:, 2 * stream] + 1j * sums[:, 2 * stream + 1]
        history = []
        kept = []
        for j, block in enumerate(stream_blocks(x)):
            if "fft" in fixed:
                re, im = fft_model.fft_spectrum(block.real.astype(np.int64),
                                                block.imag.astype(np.int64), False)
                spectrum = re + 1j * im
            else:
                spectrum = np.fft.fft(block) / fft_model.N
            if "filter" in rounded:
                spectrum = to_grid_complex(spectrum)
            history.insert(0, spectrum)
            del history[specfilt_model.PARTITIONS:]
            if "filter" in fixed:
                parts = [(np.real(s).astype(np.int64), np.imag(s).astype(np.int64))
                         for s in history]
                y_re, y_im = specfilt_model.filter_block(parts, codes, 4, j)
                y = y_re + 1j * y_im
            else:
                y = sum(exact[p] * history[p] for p in range(min(4, j + 1)))
            if "ifft" in rounded:
                y = to_grid_complex(y)
            if "ifft" in fixed:
                t_re, t_im = fft_model.fft_spectrum(np.real(y).astype(np.int64),
                                                    np.imag(y).astype(np.int64), True)
                t = t_re + 1j * t_im
            else:
                t = np.fft.ifft(y) * fft_model.N
            kept.append(t[HALF:])
        out = np.concatenate(kept)[DISCARD:DISCARD + SAMPLES]
        rf[:, 2 * stream] = out.real
        rf[:, 2 * stream + 1] = out.imag
    return rf


def halfband_double(v):
    taps = np.zeros(2 * ddc.HALFBAND_REACH + 1)
    for j, value in ddc.HALFBAND.items():
        taps[j + ddc.HALFBAND_REACH] = value / 2 ** ddc.HALFBAND_SHIFT
    full = np.convolve(v, taps)[ddc.HALFBAND_REACH:ddc.HALFBAND_REACH + len(v)]
    return full[0::2]


def back_end(rf, dec_code, fixed, rounded=frozenset(), shift=OUTPUT_SHIFT):
    """I/Q [M, 4] from RF beams, stages named in fixed in fixed point, the rest exact.
    Values are at the output scale and not rounded unless "output" is fixed. The input of
    a stage named in rounded is rounded to integers first."""
    n = np.arange(SAMPLES, dtype=np.int64)
    table = np.array(accuracy_gains(), dtype=np.int64)
    k, f = n >> 7, n & 127
    upper = table[np.minimum(k + 1, 63)]
    exact_gain = np.where(k < 63, table[k] + (upper - table[k]) * f / 128, table[63]) / 4096
    cos, sin = ddc.nco(n, NCO_STEP)
    angle = 2 * np.pi * ((n * NCO_STEP) % 65536) / 65536
    result = np.zeros((SAMPLES >> dec_code, 4), dtype=complex)
    for b in range(4):
        x = to_grid(rf[:, b]) if "gain" in rounded else rf[:, b]
        if "gain" in fixed:
            g = ddc.gain_curve(table, n)
            a = (x.astype(np.int64) * g + (1 << 11)) >> 12
        else:
            a = x * exact_gain
        if "nco" in rounded:
            a = to_grid(a)
        if "nco" in fixed:
            a = a.astype(np.int64)
            parts = [(a * cos + (1 << 14)) >> 15, (a * -sin + (1 << 14)) >> 15]
        else:
            z = a * np.exp(-1j * angle)
            parts = [z.real, z.imag]
        for stage in range(1, dec_code + 1):
            if f"halfband{stage}" in rounded:
                parts = [to_grid(v) for v in parts]
            if f"halfband{stage}" in fixed:
                parts = [ddc.halfband(v.astype(np.int64)) for v in parts]
            else:
                parts = [halfband_double(v) for v in parts]
        if "output" in rounded:
            parts = [to_grid(v) for v in parts]
        if "output" in fixed:
            parts = [np.clip((v.astype(np.int64) + (1 << (shift - 1))) >> shift, -32768, 32767)
                     for v in parts]
        else:
            parts = [v / 2 ** shift for v in parts]
        result[:, b] = parts[0] + 1j * parts[1]
    return result


def figure(seen, reference):
    """Worst beam of peak power over mean error power, in dB, and the peak power."""
    worst = None
    for b in range(4):
        peak = np.max(np.abs(reference[:, b]) ** 2)
        error = np.mean(np.abs(seen[:, b] - reference[:, b]) ** 2)
        value = 10 * np.log10(peak / max(error, 1e-30))
        worst = value if worst is None else min(worst, value)
    return worst


def accuracy_lines():
    lines = []
    for amplitude, bank, shift, show_budget in LEVELS:
        rf = compress(beam_sums(amplitude), {"fft", "filter", "ifft"})
        assert np.all(rf == np.round(rf))
        for dec_code in (1, 2, 3):
            lines.append(dict(dec=dec_code, bank=bank, samples=rf.astype(np.int64),
                              amplitude=amplitude, shift=shift, budget=show_budget))
    return lines


STAGES = ("fft", "filter", "ifft", "gain", "nco", "halfband1", "halfband2", "halfband3",
          "output")
STAGE_NAMES = dict(fft="forward FFT", filter="spectral filter", ifft="inverse FFT",
                   gain="depth gain", nco="NCO and mixing", halfband1="halfband stage 1",
                   halfband2="halfband stage 2", halfband3="halfband stage 3",
                   output="output rounding")


def budget(dec_code):
    """Error power of each stage alone: the stage in fixed point against the stage in double
    precision, both fed the same input rounded to integers, every other stage exact."""
    sums = beam_sums()
    exact_rf = compress(sums, set())
    reference = back_end(exact_rf, dec_code, set())
    peak = min(np.max(np.abs(reference[:, b]) ** 2) for b in range(4))
    rows = []
    for stage in STAGES:
        if stage.startswith("halfband") and int(stage[-1]) > dec_code:
            continue
        if stage in ("fft", "filter", "ifft"):
            fixed = back_end(compress(sums, {stage}, {stage}), dec_code, set())
            exact = back_end(compress(sums, set(), {stage}), dec_code, set())
        else:
            fixed = back_end(exact_rf, dec_code, {stage}, {stage})
            exact = back_end(exact_rf, dec_code, set(), {stage})
        power = max(np.mean(np.abs(fixed[:, b] - exact[:, b]) ** 2) for b in range(4))
        rows.append((stage, power))
    return peak, rows


def check_accuracy(outputs_by_line, show_budget):
    errors = 0
    exact_rf = {}
    for stimulus, iq in zip(accuracy_lines(), outputs_by_line):
        dec_code = stimulus["dec"]
        amplitude = stimulus["amplitude"]
        if amplitude not in exact_rf:
            exact_rf[amplitude] = compress(beam_sums(amplitude), set())
        seen = iq[:, 0::2] + 1j * iq[:, 1::2]
        reference = back_end(exact_rf[amplitude], dec_code, set(), shift=stimulus["shift"])
        value = figure(seen, reference)
        print(f"decimation {1 << dec_code}: 512-tap chirp, echo of {amplitude} at the beam "
              f"sums, OUTPUT_SHIFT {stimulus['shift']}, error power {value:.1f} dB below the "
              f"peak (target {TARGET_DB} dB)")
        errors += value < TARGET_DB
        if show_budget and stimulus["budget"]:
            peak, rows = budget(dec_code)
            total = 0.0
            for stage, power in rows:
                total += power
                level = 10 * np.log10(peak / power) if power > 0 else math.inf
                print(f"  {STAGE_NAMES[stage]:20} {level:6.1f} dB below the peak")
            print(f"  {'sum of the stages':20} {10 * np.log10(peak / total):6.1f} dB below "
                  "the peak")
    return errors


# COMMANDS
def prepare(kind, work):
    work.mkdir(parents=True, exist_ok=True)
    records = []
    if kind == "response":
        records += [("B", 0, 0, PASS_SHIFT, FLAT), ("B", 1, 0, 0, FLAT)]
        lines = response_lines()
    elif kind == "nco":
        lines = nco_lines()
    else:
        records += [("B", bank, NCO_STEP, shift, accuracy_gains())
                    for _, bank, shift, _ in LEVELS]
        lines = accuracy_lines()
    for line in lines:
        if kind == "nco":
            records.append(("B", 0, line["step"], NCO_SHIFT, FLAT))
        records.append(("L", line["dec"], line["bank"], line["samples"]))
    write_stimulus(work / "stimulus.txt", records)
    return 0


def check(kind, work, show_budget):
    lines, outputs = ddc.read_trace(work / "ddc_trace.txt")
    errors = ddc.check_trace(lines, outputs)
    by_line = {}
    for _, period, slot, index, first, last, sat, values in outputs:
        by_line.setdefault(len(by_line) if first else len(by_line) - 1, []).append(values)
    outputs_by_line = [np.array(by_line[k], dtype=np.int64) for k in sorted(by_line)]
    if kind == "response":
        errors += check_response(lines, outputs_by_line)
    elif kind == "nco":
        errors += check_nco(outputs_by_line)
    else:
        errors += check_accuracy(outputs_by_line, show_budget)
    if errors:
        print(f"FAILED with {errors} errors")
        return 1
    print(f"{kind} checks pass")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["prepare", "check"])
    parser.add_argument("kind", choices=["response", "nco", "accuracy"])
    parser.add_argument("work")
    parser.add_argument("--budget", action="store_true")
    args = parser.parse_args()
    work = Path(args.work)
    if args.action == "prepare":
        return prepare(args.kind, work)
    return check(args.kind, work, args.budget)


if __name__ == "__main__":
    sys.exit(main())
