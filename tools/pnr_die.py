#!/usr/bin/env python3
# ============================================================================
# pnr_die.py : square die of a unit from its area and pins
# ============================================================================
"""Print DIE_AREA and CORE_AREA of a unit, in micrometres."""

import argparse
import math
import re
import sys
from pathlib import Path

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([^;]+);", re.M)
AREA = re.compile(r"FLOW-040\] \d+ cells, \d+ of them registers, area ([\d.]+)")


def port_bits(netlist):
    text = netlist.read_text()
    bits = 0
    for found in PORT.finditer(text):
        width = 1
        if found.group(2) is not None:
            width = abs(int(found.group(2)) - int(found.group(3))) + 1
        bits += width * len([name for name in found.group(4).split(",") if name.strip()])
    return bits


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--synth-log", required=True, type=Path)
    parser.add_argument("--utilization", required=True, type=float, help="percent")
    parser.add_argument("--pin-pitch", required=True, type=float,
                        help="edge length taken by one pin, micrometres")
    parser.add_argument("--margin", required=True, type=float, help="core to die, micrometres")
    parser.add_argument("--grid", type=float, default=0.27, help="side rounded up to this")
    args = parser.parse_args()

    try:
        area = float(AREA.search(args.synth_log.read_text()).group(1))
        bits = port_bits(args.netlist)
    except (OSError, AttributeError) as error:
        print(f"pnr_die: {error or 'no area in ' + str(args.synth_log)}", file=sys.stderr)
        return 2
    if bits == 0 or area <= 0:
        print(f"pnr_die: {bits} port bits, area {area}", file=sys.stderr)
        return 2

    core_for_cells = math.sqrt(area * 100.0 / args.utilization)
    core_for_pins = bits * args.pin_pitch / 4.0
    core = max(core_for_cells, core_for_pins - 2 * args.margin)
    die = math.ceil((core + 2 * args.margin) / args.grid) * args.grid
    top = die - args.margin
    print(f"0 0 {die:.2f} {die:.2f} {args.margin:.2f} {args.margin:.2f} {top:.2f} {top:.2f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
