#!/usr/bin/env python3
import argparse
import math
import os
import re
import sys

CORE_UTILIZATION = 0.45
HALO_UM = 20.0
MARGIN_UM = 25.0
MIN_CORE_UM = 120.0
MIN_BAND_UM = 100.0
MARGIN_FACTOR = 1.1
PIN_PITCH_UM = 0.48  # one Metal3 track, as PIN_ARGS asks of the pin placer
PIN_SLACK = 1.25
PIN_ARGS = "-min_distance 1 -min_distance_in_tracks"
CLOCK_CLEARANCE_UM = 2.0

# Pins of a framed floorplan, on both routing layers of each direction and two tracks
# apart on each, so that half of the edge tracks of every layer stay free
FRAME_PIN_ARGS = "-min_distance 2 -min_distance_in_tracks"
FRAME_LAYERS_H = "Metal3 Metal5"  # left and right edges
FRAME_LAYERS_V = "Metal2 Metal4"  # top and bottom edges


def macro_sizes(lef_dir):
    sizes = {}
    for name in os.listdir(lef_dir):
        if not name.endswith(".lef"):
            continue
        with open(os.path.join(lef_dir, name)) as lef:
            text = lef.read()
        for macro, width, height in re.findall(
                r"^MACRO\s+(\S+).*?^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)", text, re.M | re.S):
            sizes[macro] = (float(width), float(height))
    return sizes


def read_stat(path):
    """Total cell area and macro counts of the top module in Yosys stat output."""
    with open(path) as stat:
        text = stat.read()
    # The last "design hierarchy" block, or the only module block, holds the totals.
    area = re.findall(r"Chip area for (?:top )?module.*?:\s*([\d.]+)", text)
    if not area:
        sys.exit(f"floorplan.py: no chip area in {path}")
    tail = text[text.rfind("design hierarchy"):] if "design hierarchy" in text else text
    macros = {}
    for count, name in re.findall(r"^\s+(\d+)\s+(?:[\d.E+-]+\s+)?(RM_IHPSG13_\S+)", tail, re.M):
        macros[name] = max(macros.get(name, 0), int(count))
    return float(area[-1]), macros


def port_bits(netlist, top):
    """Number of port bits of the top module in the synthesized netlist."""
    with open(netlist) as text:
        source = text.read()
    module = re.search(rf"^module\s+{re.escape(top)}\b(.*?)^endmodule", source, re.M | re.S)
    if not module:
        sys.exit(f"floorplan.py: no module {top} in {netlist}")
    bits = 0
    for msb, lsb in re.findall(r"^\s*(?:input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?\S+\s*;",
                               module.group(1), re.M):
        bits += abs(int(msb) - int(lsb)) + 1 if msb else 1
    if bits == 0:
        sys.exit(f"floorplan.py: no ports of {top} in {netlist}")
    return bits


def plan(footprints, cell_need, pins, bands):
    """Rows of macros with their pin edges towards bands of standard cells.

    Row 2i lies below band i, flipped (MX) so that its pins face up. Row 2i + 1 lies above
    band i, unflipped, with its pins facing down. Rows of neighbouring bands meet back to
    back. Returns the core size, the band height and the rows.
    """
    rows = [[] for _ in range(2 * bands)]
    for width, height, name in sorted(footprints, key=lambda macro: (-macro[0], -macro[1])):
        row = min(rows, key=lambda entries: sum(entry[0] for entry in entries))
        row.append((width, height, name))
    row_width = [sum(entry[0] for entry in row) for row in rows]
    row_height = [max((entry[1] for entry in row), default=0.0) for row in rows]
    width = max(max(row_width, default=0.0), MIN_CORE_UM) * MARGIN_FACTOR
    band = max(MIN_BAND_UM, cell_need / (bands * width) * MARGIN_FACTOR)
    height = sum(row_height) + bands * band
    # Pins may use the left and right edges and the parts of the top and bottom edges
    # that no macro row covers. Taller bands make room for the rest.
    free = 2 * height + (width - row_width[0]) + (width - row_width[-1])
    need = pins * PIN_PITCH_UM * PIN_SLACK
    if free < need:
        band += (need - free) / (2 * bands)
        height = sum(row_height) + bands * band
    height = max(height, MIN_CORE_UM)
    return width, height, band, rows, row_height, row_width


def row_spans(band, row_height):
    """Core heights of the macro rows as [bottom, top, rows], back-to-back rows merged."""
    spans = []
    y = 0.0
    for index, height in enumerate(row_height):
        if spans and index % 2 == 0:
            spans[-1][1] = y + height
            spans[-1][2] += 1
        else:
            spans.append([y, y + height, 1])
        y += height + (band if index % 2 == 0 else 0.0)
    return spans


def side_edge(band, rows, row_height):
    """Left and right die edge from which a pin reaches a band of cells directly: the ends
    of the bands and of the single macro rows."""
    single = sum(top - bottom for bottom, top, count in row_spans(band, row_height)
                 if count == 1)
    return len(rows) * band + 2 * single


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("stat")
    parser.add_argument("lef_dir")
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("slots", help="macro slot file written for macro_place.tcl")
    args = parser.parse_args()

    sizes = macro_sizes(args.lef_dir)
    total_area, macros = read_stat(args.stat)
    pins = port_bits(args.netlist, args.top)
    macro_area = sum(sizes[name][0] * sizes[name][1] * count for name, count in macros.items())
    cell_need = (total_area - macro_area) / CORE_UTILIZATION
    footprints = [(sizes[name][0] + 2 * HALO_UM, sizes[name][1] + 2 * HALO_UM, name)
                  for name, count in macros.items() for _ in range(count)]

    if footprints:
        # The smallest core within 3:1, else the squarest.
        candidates = [plan(footprints, cell_need, pins, bands)
                      for bands in range(1, (len(footprints) + 1) // 2 + 1)]
        ratio = [max(c[0] / c[1], c[1] / c[0]) for c in candidates]
        fitting = [i for i, r in enumerate(ratio) if r <= 3.0]
        if fitting:
            best = min(fitting, key=lambda i: candidates[i][0] * candidates[i][1])
        else:
            best = ratio.index(min(ratio))
        width, height, band, rows, row_height, row_width = candidates[best]
    else:
        side = max(math.sqrt(cell_need), MIN_CORE_UM) * MARGIN_FACTOR
        side = max(side, pins * PIN_PITCH_UM * PIN_SLACK / 4)
        width, height, band, rows, row_height, row_width = side, side, side, [], [], []

    # Frame of cells round the macro rows. A pin beside back-to-back rows is a full row
    # height from any cell, and only the strip between the rows and the die edge leads
    # there. When the rest of the edge cannot hold the pins, the rows get a frame and the
    # pins go on all four edges. The frame is deep enough for the pins at PIN_PITCH_UM
    # with PIN_SLACK. A plan with one band has no back-to-back rows and its bands were
    # grown to hold the pins already, so the 1 um only keeps rounding from framing it.
    need = pins * PIN_PITCH_UM * PIN_SLACK
    frame = 0
    if rows:
        sides = side_edge(band, rows, row_height)
        ends = (width - row_width[0]) + (width - row_width[-1])
        if sides + ends + 1.0 < need:
            frame = math.ceil(max(MIN_BAND_UM, (need - sides - 2 * width) / 8))
    width = math.ceil(width + 2 * frame)
    height = math.ceil(height + 2 * frame)

    # Macro slots, from the bottom row up, left to right, as core offsets of the macro
    # outline without its halo.
    exclude = []
    with open(args.slots, "w") as slots:
        y = float(frame)
        for index, row in enumerate(rows):
            x = float(frame)
            for footprint_w, footprint_h, name in row:
                macro_h = footprint_h - 2 * HALO_UM
                if index % 2 == 0:
                    slot_y = y + HALO_UM
                    orientation = "MX"
                else:
                    slot_y = y + row_height[index] - HALO_UM - macro_h
                    orientation = "R0"
                slots.write(f"{name} {x + HALO_UM:.2f} {slot_y:.2f} {orientation}\n")
                x += footprint_w
            if row and index in (0, len(rows) - 1) and not frame:
                edge = "bottom" if index == 0 else "top"
                exclude.append(f"-exclude {edge}:0-{math.ceil(x + MARGIN_UM)}")
            y += row_height[index] + (band if index % 2 == 0 else 0.0)
    if frame:
        for bottom, top, count in row_spans(band, row_height):
            if count > 1:
                low = math.floor(MARGIN_UM + frame + bottom)
                high = math.ceil(MARGIN_UM + frame + top)
                exclude += [f"-exclude left:{low}-{high}", f"-exclude right:{low}-{high}"]

    # The clock pin goes on the left edge beside the middle of the lowest band of cells, with
    # no other pin within CLOCK_CLEARANCE_UM. With signal pins one track away, the router
    # left Metal3 spacing faults between them and the clock wire.
    clock_y = MARGIN_UM + (frame + row_height[0] + band / 2 if rows else height / 2)
    clock_y = round(clock_y / PIN_PITCH_UM) * PIN_PITCH_UM
    exclude.append(f"-exclude left:{math.floor(clock_y - CLOCK_CLEARANCE_UM)}-"
                   f"{math.ceil(clock_y + CLOCK_CLEARANCE_UM)}")

    die_w = width + 2 * MARGIN_UM
    die_h = height + 2 * MARGIN_UM
    print(f"# cells {total_area - macro_area:.0f} um^2, macros {sum(macros.values())} "
          f"({macro_area:.0f} um^2), {pins} port bits, {len(rows) // 2} bands of {band:.0f} um"
          + (f", frame of {frame} um" if frame else ""), file=sys.stderr)
    print(f"DIE_AREA=0 0 {die_w} {die_h}")
    print(f"CORE_AREA={MARGIN_UM} {MARGIN_UM} {MARGIN_UM + width} {MARGIN_UM + height}")
    print(f"LBF_MACRO_SLOTS={os.path.abspath(args.slots)}")
    print(f"LBF_CLOCK_PIN_Y={clock_y:.2f}")
    if frame:
        print(f"IO_PLACER_H={FRAME_LAYERS_H}")
        print(f"IO_PLACER_V={FRAME_LAYERS_V}")
        print("PLACE_PINS_ARGS=" + " ".join([FRAME_PIN_ARGS] + exclude))
    else:
        print("PLACE_PINS_ARGS=" + " ".join([PIN_ARGS] + exclude))


if __name__ == "__main__":
    main()
