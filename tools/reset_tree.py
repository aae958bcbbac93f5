#!/usr/bin/env python3
# ============================================================================
# reset_tree.py : reset release net of a netlist as a block
# ============================================================================
"""Writes the release net of the synchronized reset as a netlist of its own.

The set and clear pins that the net reaches in the synthesized adapter are
kept with their cell and pin, each on a flop that toggles, and the two
synchronizer stages drive the net as in the adapter. A placement file puts
the sinks on an even grid over a die of the given area.
"""

import argparse
import math
import re
import sys

SINK_CELL = "DFFASRHQNx1_ASAP7_75t_R"
TIE_CELL = "TIEHIx1_ASAP7_75t_R"
INVERTER = "INVx1_ASAP7_75t_R"


def sink_pins(netlist, net):
    """Pin names of the asynchronous pins that the net reaches, one a sink."""
    pattern = re.compile(r"\.(RESETN|SETN)\(" + re.escape(net) + r"\)")
    pins = []
    with open(netlist, encoding="utf-8") as handle:
        for line in handle:
            match = pattern.search(line)
            if match:
                pins.append(match.group(1))
    return pins


def write_netlist(path, pins):
    lines = [
        "module bkd_reset_tree (",
        "    lclk,",
        "    lrst_n,",
        "    apb_pready",
        ");",
        "  input lclk;",
        "  input lrst_n;",
        "  output apb_pready;",
        "  wire one;",
        "  wire sync_0_n;",
        "  wire sync_0;",
        "  wire sync_1_n;",
        f"  {TIE_CELL} tie_sync (.H(one));",
        f"  {SINK_CELL} sync_0_q (.QN(sync_0_n), .CLK(lclk), .D(one), .RESETN(lrst_n), .SETN(one));",
        f"  {INVERTER} sync_0_inv (.A(sync_0_n), .Y(sync_0));",
        f"  {SINK_CELL} sync_1_q (.QN(sync_1_n), .CLK(lclk), .D(sync_0), .RESETN(lrst_n), .SETN(one));",
        f"  {INVERTER} sync_1_inv (.A(sync_1_n), .Y(apb_pready));",
    ]
    for index, pin in enumerate(pins):
        other = "SETN" if pin == "RESETN" else "RESETN"
        lines.append(f"  wire sink_{index}_q;")
        lines.append(f"  wire sink_{index}_one;")
        lines.append(f"  {TIE_CELL} sink_{index}_tie (.H(sink_{index}_one));")
        lines.append(
            f"  {SINK_CELL} sink_{index}_ff (.QN(sink_{index}_q), .CLK(lclk), "
            f".D(sink_{index}_q), .{pin}(apb_pready), .{other}(sink_{index}_one));"
        )
    lines.append("endmodule")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")


def write_places(path, count, side, margin):
    """Instance, x and y in um: sinks on a grid, the synchronizer at the middle."""
    columns = math.ceil(math.sqrt(count))
    rows = math.ceil(count / columns)
    pitch_x = (side - 2 * margin) / columns
    pitch_y = (side - 2 * margin) / rows
    middle = side / 2
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(f"tie_sync {middle - 2:.3f} {middle:.3f}\n")
        handle.write(f"sync_0_q {middle - 1:.3f} {middle:.3f}\n")
        handle.write(f"sync_0_inv {middle:.3f} {middle:.3f}\n")
        handle.write(f"sync_1_q {middle + 1:.3f} {middle:.3f}\n")
        handle.write(f"sync_1_inv {middle + 2:.3f} {middle:.3f}\n")
        for index in range(count):
            x = margin + (index % columns + 0.5) * pitch_x
            y = margin + (index // columns + 0.5) * pitch_y
            handle.write(f"sink_{index}_ff {x:.3f} {y:.3f}\n")
            handle.write(f"sink_{index}_tie {x + 1.0:.3f} {y:.3f}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--net", default="apb_pready")
    parser.add_argument("--area", type=float, required=True, help="cell area in um2")
    parser.add_argument("--utilization", type=float, default=45)
    parser.add_argument("--margin", type=float, default=2)
    parser.add_argument("--out", required=True)
    parser.add_argument("--places", required=True)
    args = parser.parse_args()

    pins = sink_pins(args.netlist, args.net)
    if not pins:
        print(f"reset_tree.py: no set or clear pin on {args.net}", file=sys.stderr)
        return 1

    side = math.sqrt(args.area * 100 / args.utilization) + 2 * args.margin
    write_netlist(args.out, pins)
    write_places(args.places, len(pins), side, args.margin)
    print(f"sinks {len(pins)} resets {pins.count('RESETN')} sets {pins.count('SETN')}")
    print(f"die {side:.1f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
