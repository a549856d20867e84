#!/usr/bin/env python3
"""Stimulus, expected values and result check of the pulse compression chain test."""

import argparse
import pathlib
import sys

import numpy as np
from scipy import signal

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "fft"))

import fft_model  # noqa: E402
import specfilt_model  # noqa: E402

TAPS = 512
HALF = 128
FULL = (1 << 23) - 1
TARGET_DB = 66.0
SAMPLES = 2048

# slot, partitions, bank, gap before the line in cycles
LINES = [
    (0, 4, 0, 5),
    (1, 1, specfilt_model.BANK_SELFTEST, 0),
    (2, 1, 1, 33),
]


def chirp():
    n = np.arange(TAPS)
    frequency = 0.0625 + (0.25 - 0.0625) * n / TAPS  # 2 to 8 MHz at 32 MSa/s
    return np.cos(2 * np.pi * np.cumsum(frequency)) * np.hanning(TAPS + 2)[1:-1]


def matched_filter():
    """Scaled so that a full-scale echo compresses to 90% of full scale."""
    pulse = chirp()
    return pulse[::-1] / np.sum(pulse**2) * 0.9


def coefficients(h):
    """Bank image H_p[k] = round(2^14 DFT256(h_p)) as (re, im) integers."""
    coef = np.zeros((specfilt_model.PARTITIONS, fft_model.N, 2), dtype=np.int64)
    for p in range(specfilt_model.PARTITIONS):
        part = np.zeros(fft_model.N)
        part[:HALF] = h[HALF * p:HALF * (p + 1)]
        spectrum = np.fft.fft(part) * (1 << 14)
        coef[p, :, 0] = np.floor(spectrum.real + 0.5)
        coef[p, :, 1] = np.floor(spectrum.imag + 0.5)
    assert np.abs(coef).max() < 1 << 15
    return coef


def line_inputs(line, rng):
    """Complex input of streams A and B of a line, SAMPLES long."""
    pulse = chirp() * FULL
    streams = []
    for stream in range(2):
        if line == 0:
            beam0 = np.zeros(SAMPLES)
            beam1 = np.zeros(SAMPLES)
            beam0[300 + 500 * stream:300 + 500 * stream + TAPS] = pulse
            beam1[777 - 300 * stream:777 - 300 * stream + TAPS] = -0.7 * pulse
            x = np.floor(beam0 + 0.5) + 1j * np.floor(beam1 + 0.5)
        else:
            amp = FULL if stream == 0 else 1 << 12
            x = rng.integers(-amp, amp + 1, SAMPLES) + 1j * rng.integers(-amp, amp + 1, SAMPLES)
        streams.append(x)
    return streams


def blocks_of(x):
    """Overlap-save blocks [half j - 1 | half j] with zero start and tail flush."""
    count = SAMPLES // HALF + TAPS // HALF
    padded = np.concatenate([np.zeros(HALF), x, np.zeros(count * HALF - SAMPLES)])
    return [padded[HALF * j:HALF * j + 2 * HALF] for j in range(count)]


def generate(work):
    rng = np.random.default_rng(7)
    banks = np.zeros((2, specfilt_model.PARTITIONS, fft_model.N, 2), dtype=np.int64)
    banks[0] = coefficients(matched_filter())
    banks[1, 0, :, 0] = 1 << 14
    banks[1, 1:] = rng.integers(-(1 << 15), 1 << 15, banks[1, 1:].shape)
    (work / "coef.txt").write_text("\n".join(
        f"{bank} {p} {k} {banks[bank, p, k, 0]} {banks[bank, p, k, 1]}"
        for bank in range(2) for p in range(specfilt_model.PARTITIONS)
        for k in range(fft_model.N)) + "\n")
    (work / "desc.txt").write_text("\n".join(
        f"{slot} {partitions - 1} {bank}" for slot, partitions, bank, _ in LINES) + "\n")

    stim, expected, inputs = [], [], []
    for number, (slot, partitions, bank, gap) in enumerate(LINES):
        coef = specfilt_model.unit_spectrum() if bank == specfilt_model.BANK_SELFTEST else banks[bank]
        x_streams = line_inputs(number, rng)
        for stream, x in enumerate(x_streams):
            inputs.append(" ".join(f"{int(v.real)} {int(v.imag)}" for v in x))
        stim.extend(["0 0 0 0 0 0 0 0 0 0 0 0"] * gap)
        histories = [specfilt_model.Stream(), specfilt_model.Stream()]
        stream_blocks = [blocks_of(x) for x in x_streams]
        count = len(stream_blocks[0])
        for j in range(count):
            for stream in range(2):
                block = stream_blocks[stream][j]
                x_re = block.real.astype(np.int64)
                x_im = block.imag.astype(np.int64)
                spectrum = fft_model.fft_spectrum(x_re, x_im, False)
                history = histories[stream].push(j, spectrum)
                y_re, y_im = specfilt_model.filter_block(history, coef, partitions, j)
                cycles = fft_model.block_cycles(y_re, y_im, True)
                tag = f"{slot} {j} {stream} {int(j == 0)} {int(j == count - 1)}"
                for t in range(HALF):
                    stim.append(f"1 {int(t == 0)} {int(t == HALF - 1)} {tag} "
                                f"{x_re[t]} {x_im[t]} {x_re[t + HALF]} {x_im[t + HALF]}")
                    expected.append(" ".join(str(v) for v in cycles[t]))
    stim.extend(["0 0 0 0 0 0 0 0 0 0 0 0"] * 500)
    (work / "chain_in.txt").write_text("\n".join(stim) + "\n")
    (work / "chain_exp.txt").write_text("\n".join(expected) + "\n")
    (work / "chain_lines.txt").write_text("\n".join(inputs) + "\n")


def read_outputs(path):
    """Kept convolution outputs per (slot, stream): lane 1 of every block, in time order."""
    outputs = {}
    for line in path.read_text().split("\n"):
        fields = [int(v) for v in line.split()]
        if len(fields) != 7:
            continue
        slot, block, stream, t, _, re1, im1 = fields
        kept = outputs.setdefault((slot, stream), {})
        kept[HALF * block + fft_model.BITREV7[t]] = re1 + 1j * im1
    return {key: np.array([kept[n] for n in sorted(kept)]) for key, kept in outputs.items()}


def check(work):
    inputs = []
    for line in (work / "chain_lines.txt").read_text().split("\n"):
        if line.strip():
            values = np.array([int(v) for v in line.split()])
            inputs.append(values[0::2] + 1j * values[1::2])
    outputs = read_outputs(work / "chain_out.txt")
    failures = 0
    h = matched_filter()
    for number, (slot, _, _, _) in enumerate(LINES):
        for stream in range(2):
            x = inputs[2 * number + stream]
            out = outputs[(slot, stream)]
            if number == 0:
                reference = signal.oaconvolve(x, h)
                error = out[:len(reference)] - reference
                peak = np.abs(reference.real).max()
                power = np.mean(np.concatenate([error.real, error.imag]) ** 2)
                margin = 10 * np.log10(peak**2 / power)
                print(f"512-tap chirp, stream {stream}: peak {peak:.0f}, error power "
                      f"{margin:.1f} dB below the peak (target {TARGET_DB} dB)")
                failures += margin < TARGET_DB
            else:
                error = out[:SAMPLES] - x
                worst = max(np.abs(error.real).max(), np.abs(error.imag).max())
                bound = 256 + max(np.abs(x.real).max(), np.abs(x.imag).max()) / 2**12
                print(f"unit spectrum, slot {slot}, stream {stream}: largest error {worst:.0f}, "
                      f"bound {bound:.0f}")
                failures += worst > bound
                tail = out[SAMPLES:]
                failures += max(np.abs(tail.real).max(), np.abs(tail.imag).max()) > bound
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["generate", "check"])
    parser.add_argument("work")
    args = parser.parse_args()
    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    if args.action == "generate":
        generate(work)
        return 0
    return check(work)


if __name__ == "__main__":
    sys.exit(main())
