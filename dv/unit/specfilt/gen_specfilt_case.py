#!/usr/bin/env python3
"""Writes the stimulus, descriptors, coefficient banks and expected output of the filter test."""

import argparse
import pathlib

import numpy as np

import specfilt_model as model

FULL = (1 << 23) - 1

# Lines in order: slot, partitions, bank, blocks per stream, gap before the line in cycles.
# Slot 0 comes back at the end, so a line follows one with more partitions on the same slot.
LINES = [
    (0, 4, 0, 9, 3),
    (1, 1, 1, 5, 0),
    (2, 3, 1, 4, 17),
    (3, 2, model.BANK_SELFTEST, 3, 0),
    (0, 4, 0, 3, 2),
    (0, 4, 0, 6, 0),
    (2, 3, 1, 5, 0),
]

# A reset cuts line 5 in block 3 of stream B at cycle 50, and line 6 starts right after it.
RESET_AT = (5, 3, 1, 50)
RESET_CYCLES = 3
IDLE = "0 0 0 0 0 0 0 0 0 0 0 0 0"


def spectrum(rng):
    amp = int(rng.choice([1 << 10, 1 << 21, FULL]))
    return rng.integers(-amp, amp + 1, model.N), rng.integers(-amp, amp + 1, model.N)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    banks = rng.integers(-(1 << 15), 1 << 15, (2, model.PARTITIONS, model.N, 2))
    banks[0, 0, 5] = (-(1 << 15), -(1 << 15))
    banks[1, 0, :, 1] = 0
    coef_lines = [f"{bank} {p} {k} {banks[bank, p, k, 0]} {banks[bank, p, k, 1]}"
                  for bank in range(2) for p in range(model.PARTITIONS) for k in range(model.N)]
    (work / "coef.txt").write_text("\n".join(coef_lines) + "\n")

    descs = {}
    for slot, partitions, bank, _, _ in LINES:
        descs[slot] = (partitions - 1, bank)
    (work / "desc.txt").write_text(
        "\n".join(f"{slot} {descs[slot][0]} {descs[slot][1]}" for slot in range(4)) + "\n")

    stim, expected = [], []
    streams = [model.Stream(), model.Stream()]
    for number, (slot, partitions, bank, blocks, gap) in enumerate(LINES):
        coef = model.unit_spectrum() if bank == model.BANK_SELFTEST else banks[bank]
        stim.extend([IDLE] * gap)
        for block in range(blocks):
            for stream in range(2):
                x_re, x_im = spectrum(rng)
                history = streams[stream].push(block, (x_re, x_im))
                y_re, y_im = model.filter_block(history, coef, partitions, block)
                first, last = int(block == 0), int(block == blocks - 1)
                cut = RESET_AT[:3] == (number, block, stream)
                for t in range(model.HALF):
                    if cut and t == RESET_AT[3]:
                        stim.extend(["1 0 0 0 0 0 0 0 0 0 0 0 0"] * RESET_CYCLES)
                        break
                    k = model.BITREV7[t]
                    tag = f"{slot} {block} {stream} {first} {last}"
                    marks = f"{int(t == 0)} {int(t == model.HALF - 1)}"
                    stim.append(f"0 1 {marks} {tag} {x_re[k]} {x_im[k]} "
                                f"{x_re[k + model.HALF]} {x_im[k + model.HALF]}")
                    expected.append(f"{tag} {marks} {y_re[k]} {y_im[k]} "
                                    f"{y_re[k + model.HALF]} {y_im[k + model.HALF]}")
                if cut:
                    # Keep the block 128 lines long, its tail never leaves the filter.
                    expected.extend([" ".join(["0"] * 11)] * (model.HALF - RESET_AT[3]))
                    break
            if RESET_AT[:2] == (number, block):
                break
    stim.extend([IDLE] * 20)
    (work / "filt_in.txt").write_text("\n".join(stim) + "\n")
    (work / "filt_exp.txt").write_text("\n".join(expected) + "\n")


if __name__ == "__main__":
    main()
