#!/usr/bin/env python3
"""Checks the back-end chain trace: packets, output timing and I/Q within the FFT rounding."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "ddc"))
from check_ddc import line_outputs  # noqa: E402

L_MAX = 719
OUTPUT_OFFSET = 537  # fire to I/Q output 0, plus L_MAX and D
TOLERANCE = 4  # LSB of the 16-bit output, from the FFT round-trip bound after the shift


def main():
    path = sys.argv[1] if len(sys.argv) > 1 else "backend_trace.txt"
    lines = {}
    outputs = []
    beats = []
    with open(path) as trace:
        for text in trace:
            f = text.split()
            if f[0] == "L":
                k, slot, n, dec, discard, latency, fire = (int(x) for x in f[1:])
                lines[k] = dict(slot=slot, n=n, dec=dec, discard=discard, fire=fire, samples=[])
            elif f[0] == "S":
                lines[int(f[1])]["samples"].append([int(x) for x in f[2:]])
            elif f[0] == "I":
                outputs.append(tuple(int(x) for x in f[1:]))
            elif f[0] == "A":
                beats.append((int(f[1]), int(f[2]), int(f[3], 16)))

    errors = 0
    worst = 0

    # expected timing of every output sample, lines in fire order
    expected_times = []
    for k in sorted(lines):
        line = lines[k]
        count = line["n"] >> line["dec"]
        for m in range(count):
            expected_times.append((line["fire"] + L_MAX + OUTPUT_OFFSET + line["discard"]
                                   + (m << line["dec"]), line["slot"], m))
    if expected_times != outputs:
        errors += 1
        for want, got in zip(expected_times, outputs):
            if want != got:
                print(f"first timing difference: expected {want}, got {got}")
                break
        print(f"{len(outputs)} outputs, {len(expected_times)} expected")

    # packets
    packets = []
    current = []
    for beat in beats:
        current.append(beat)
        if beat[1]:
            packets.append(current)
            current = []
    if len(packets) != len(lines):
        print(f"{len(packets)} packets for {len(lines)} lines")
        errors += 1
    for k, packet in zip(sorted(lines), packets):
        line = lines[k]
        count = line["n"] >> line["dec"]
        head, head1, trailer = packet[0][2], packet[1][2], packet[-1][2]
        if not packet[0][0] or any(b[0] for b in packet[1:]):
            print(f"line {k}: TUSER misplaced")
            errors += 1
        fields = (head & 0xFF, (head >> 8) & 0xFFFF, (head >> 24) & 0x3FFF, (head >> 38) & 3,
                  (head >> 40) & 7, head1 & 0xFFFFFFFF, (head1 >> 32) & 0x3FFF,
                  (head1 >> 46) & 0x1FF, (head1 >> 55) & 7)
        want = (k, 1000 + k, count, line["dec"], 3, line["fire"], line["n"], line["discard"], 1)
        if fields != want:
            print(f"line {k}: header {fields}, expected {want}")
            errors += 1
        if trailer != 0 or len(packet) != 2 * count + 3:
            print(f"line {k}: trailer {trailer:x}, {len(packet)} beats")
            errors += 1
            continue

        # the unit spectrum returns the input, so output n is input n + D
        samples = np.array(line["samples"], dtype=np.int64)
        rf = np.zeros_like(samples)
        kept = max(0, line["n"] - line["discard"])
        rf[:kept] = samples[line["discard"]:line["discard"] + kept]
        values, _ = line_outputs(rf, line["dec"], [0x1000] * 64, 0, 8)
        got = []
        for m in range(count):
            word = packet[2 + 2 * m][2] | packet[3 + 2 * m][2] << 64
            row = []
            for c in range(8):
                v = (word >> (16 * c)) & 0xFFFF
                row.append(v - 0x10000 if v & 0x8000 else v)
            got.append(row)
        diff = np.abs(np.array(got) - values)
        worst = max(worst, int(diff.max()))
        if diff.max() > TOLERANCE:
            print(f"line {k}: I/Q differs by up to {diff.max()} LSB")
            errors += 1

    print(f"{len(lines)} lines, {len(outputs)} outputs, worst I/Q difference {worst} LSB")
    if errors:
        print(f"FAILED with {errors} errors")
        return 1
    print("back-end chain matches")
    return 0


if __name__ == "__main__":
    sys.exit(main())
