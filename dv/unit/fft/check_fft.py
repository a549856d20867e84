#!/usr/bin/env python3
"""Checks the FFT test's RTL output dumps against numpy.fft and the round-trip bound."""

import pathlib
import sys

import numpy as np

import fft_model as model

HALF = model.HALF
SATURATION = 1 << 23


def read_inputs(path):
    """Natural-order input blocks by block id, from the stimulus file."""
    blocks, counts = {}, {}
    for line in path.read_text().split("\n"):
        fields = [int(v) for v in line.split()]
        if len(fields) != 13 or fields[0] or not fields[1]:
            continue
        block, re0, im0, re1, im1 = fields[5], *fields[9:13]
        x = blocks.setdefault(block, np.zeros(model.N, dtype=complex))
        i = counts.get(block, 0)
        x[i] = re0 + 1j * im0
        x[i + HALF] = re1 + 1j * im1
        counts[block] = i + 1
    return {block: x for block, x in blocks.items() if counts[block] == HALF}


def read_outputs(path):
    """Complete output blocks by id, reordered to natural index."""
    blocks, counts = {}, {}
    for line in path.read_text().split("\n"):
        fields = [int(v) for v in line.split()]
        if len(fields) != 6:
            continue
        block, cycle, re0, im0, re1, im1 = fields
        if cycle == 0:
            blocks[block] = np.zeros(model.N, dtype=complex)
            counts[block] = 0
        y = blocks[block]
        y[model.BITREV7[cycle]] = re0 + 1j * im0
        y[model.BITREV7[cycle] + HALF] = re1 + 1j * im1
        counts[block] += 1
    return {block: y for block, y in blocks.items() if counts[block] == HALF}


def largest(values):
    return max(np.abs(values.real).max(), np.abs(values.imag).max())


def worst(error):
    return max(np.abs(error.real).max(), np.abs(error.imag).max())


def main():
    work = pathlib.Path(sys.argv[1])
    failures = 0

    fwd_in = read_inputs(work / "fwd_in.txt")
    spectra = read_outputs(work / "fwd_out.txt")
    chain = read_outputs(work / "chain_out.txt")
    for block, spectrum in spectra.items():
        x = fwd_in[block]
        error = worst(spectrum - np.fft.fft(x) / model.N)
        bound = 4 + largest(x) / 2**15
        if error > bound:
            print(f"forward block {block}: error {error:.1f} above {bound:.1f}")
            failures += 1
    for block, y in chain.items():
        x = fwd_in[block]
        error = worst(y - x)
        bound = 256 + largest(x) / 2**12
        if error > bound:
            print(f"round trip block {block}: error {error:.1f} above {bound:.1f}")
            failures += 1

    inv_in = read_inputs(work / "inv_in.txt")
    checked = 0
    for block, y in read_outputs(work / "inv_out.txt").items():
        reference = 256 * np.fft.ifft(inv_in[block])
        if largest(reference) >= SATURATION - 1:
            continue
        checked += 1
        error = worst(y - reference)
        bound = 16 + largest(reference) / 2**13
        if error > bound:
            print(f"inverse block {block}: error {error:.1f} above {bound:.1f}")
            failures += 1

    print(f"{len(spectra)} forward, {len(chain)} round-trip and {checked} inverse blocks "
          f"against numpy.fft, {failures} failures")
    return 1 if failures or not spectra or not chain or not checked else 0


if __name__ == "__main__":
    sys.exit(main())
