#!/usr/bin/env python3
"""Checks an aperture unit trace against a model written from the aperture section."""

import sys

import numpy as np

BEAMS = 4
SELFTEST = 2

# Built-in bank of the self-test
SELFTEST_PITCH = 96  # 1/16 sample
SELFTEST_DEPTH = 32
SELFTEST_SLOPE = 0x4000
SELFTEST_WINDOW = [0x8000 - 0x0200 * (k * k // 256) for k in range(64)]


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def parse(path):
    elem, table, lines, samples = {}, {}, [], []
    current = None
    for line in open(path):
        f = line.split()
        if f[0] == "E":
            bank, c, x, z = map(int, f[1:])
            elem[(bank, c)] = (signed(x, 16), signed(z, 16))
        elif f[0] == "K":
            bank, i, value = map(int, f[1:])
            table[(bank, i)] = value
        elif f[0] == "RESET":
            lines.append(dict(reset=int(f[1])))
        elif f[0] == "LINE":
            slot, bank, depth, slope, p0, n, dead = map(int, f[1:])
            lines.append(dict(slot=slot, bank=bank, depth=depth, slope=slope, p0=p0, n=n,
                              dead=dead, beams=[]))
        elif f[0] == "B":
            ox, oz, s, k = map(int, f[2:])
            # the aperture reads the s1.30 codes shifted right by 10 bits
            lines[-1]["beams"].append((signed(ox, 16), signed(oz, 16), signed(s, 32) >> 10,
                                       signed(k, 32) >> 10))
        elif f[0] == "AP":
            period, slot, index, first, last = map(int, f[1:])
            current = dict(period=period, slot=slot, index=index, first=first, last=last,
                           out={})
            samples.append(current)
        elif f[0] == "A":
            c = int(f[1])
            values = list(map(int, f[2:]))
            current["out"][c] = [(values[2 * b], values[2 * b + 1]) for b in range(BEAMS)]
    return elem, table, lines, samples


def distances(line, elem, channels):
    h = np.zeros((channels, BEAMS), dtype=np.int64)
    for c in range(channels):
        if line["bank"] == SELFTEST:
            ex, ez = SELFTEST_PITCH // 2 * (2 * (c % 16) - 15), 0
        else:
            ex, ez = elem[(line["bank"] % 2, c)]
        for b, (ox, oz, s, k) in enumerate(line["beams"]):
            d = k * (ex - ox) - s * (ez - oz)
            h[c, b] = (abs(d) + 2**8) >> 9
    return h


def refresh_phase(c, b):
    return 2 * (c % 2) + b // 2


def line_weights(line, table, channels, h):
    """Flags and weights of every sample of a line, by the refresh rule."""
    dead = np.array([(line["dead"] >> c) & 1 for c in range(channels)], dtype=bool)[:, None]
    phase = np.array([[refresh_phase(c, b) for b in range(BEAMS)] for c in range(channels)])
    if line["bank"] == SELFTEST:
        lookup = np.array(SELFTEST_WINDOW, dtype=np.int64)
    else:
        lookup = np.array([table[(line["bank"], i)] for i in range(64)], dtype=np.int64)
    held = np.zeros((channels, BEAMS), dtype=np.int64)
    before = np.zeros((channels, BEAMS), dtype=bool)
    out = []
    stats = dict(edge_entries=0, refresh_entries=0, stale=0)
    for n in range(line["n"]):
        width = (line["depth"] + n) * line["slope"]
        active = (h <= width) & ~dead
        index = (np.full((channels, BEAMS), 63) if width == 0
                 else np.minimum(63, (64 * h) // width))
        exact = lookup[index]
        refresh = (phase == n % 4) | (n == 0)
        entering = active & ~before & (n > 0) & ~refresh
        stats["refresh_entries"] += int((active & ~before & (n > 0) & refresh).sum())
        held = np.where(refresh, np.where(active, exact, 0), held)
        held = np.where(entering, lookup[63], held)
        stats["edge_entries"] += int(entering.sum())
        stats["stale"] += int((active & (held != exact)).sum())
        weight = np.where(active, held, 0)
        out.append((weight, active.astype(np.int64)))
        before = active
    return out, stats


def main():
    elem, table, lines, samples = parse(sys.argv[1])
    channels = len(samples[0]["out"]) if samples else 0
    errors = 0
    position = 0
    active_seen = 0
    entries = double_drops = exact_steps = 0
    edge_entries = refresh_entries = stale = 0
    for number, line in enumerate(lines):
        if "reset" in line:
            continue
        # A line cut by a reset keeps only the samples shown before it.
        cut = next((later["reset"] for later in lines[number + 1:] if "reset" in later), None)
        if cut is not None and line["p0"] + line["n"] > cut + 1:
            line["n"] = max(0, min(line["n"], cut + 1 - line["p0"]))
            line["cut"] = True
        if line["bank"] == SELFTEST:
            line["depth"], line["slope"] = SELFTEST_DEPTH, SELFTEST_SLOPE
        h = distances(line, elem, channels)
        for n in range(1, line["n"]):
            before = (line["depth"] + n - 1) * line["slope"]
            after = (line["depth"] + n) * line["slope"]
            for value in h.flat:
                entries += int(before < value <= after)
                if value <= before:
                    drop = min(63, 64 * int(value) // before) - min(63, 64 * int(value) // after)
                    double_drops += int(drop == 2)
                # index state k of the recursion, 64 outside or at the edge
                if after > 0:
                    k = 64 if value >= before else 64 * int(value) // before
                    exact_steps += int(k >= 1 and 64 * int(value) == (k - 1) * after)
        model, stats = line_weights(line, table, channels, h)
        edge_entries += stats["edge_entries"]
        refresh_entries += stats["refresh_entries"]
        stale += stats["stale"]
        for n in range(line["n"]):
            if position >= len(samples):
                print(f"missing sample {n} of the line in slot {line['slot']}")
                return 1
            got = samples[position]
            position += 1
            head = (got["period"], got["slot"], got["index"], got["first"], got["last"])
            last = int(n == line["n"] - 1 and "cut" not in line)
            want_head = (line["p0"] + n, line["slot"], n, int(n == 0), last)
            if head != want_head:
                errors += 1
                print(f"tag mismatch: got {head}, expected {want_head}")
            weight, active = model[n]
            want = {c: [(int(weight[c, b]), int(active[c, b])) for b in range(BEAMS)]
                    for c in range(channels)}
            for c in range(channels):
                active_seen += sum(a for _, a in want[c])
                if got["out"][c] != want[c]:
                    errors += 1
                    if errors < 20:
                        print(f"slot {line['slot']} sample {n} channel {c}: got {got['out'][c]},"
                              f" expected {want[c]} (H {list(h[c])}, depth {line['depth']},"
                              f" slope {line['slope']})")
    if position != len(samples):
        print(f"{len(samples) - position} extra samples")
        errors += 1
    print(f"{len(lines)} lines, {position} samples, {active_seen} active channel-beam samples,"
          f" {entries} aperture entries, {double_drops} double index steps,"
          f" {exact_steps} single index steps onto their bound,"
          f" {edge_entries} entries between refreshes, {refresh_entries} entries on a refresh,"
          f" {stale} held weights off the exact entry, {errors} errors")
    # A trace that never takes the entry or holding paths cannot check the refresh rule.
    if not (edge_entries and refresh_entries and stale):
        print("the trace does not exercise every case of the refresh rule")
        return 1
    if not exact_steps:
        print("the trace has no index step that lands exactly on its bound")
        return 1
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
