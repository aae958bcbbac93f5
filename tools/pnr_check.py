#!/usr/bin/env python3
# ============================================================================
# pnr_check.py : routing, DRC and corner timing of a routed unit
# ============================================================================
"""Check the layout reports of one unit."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class Unreadable(Exception):
    pass


def load_json(path):
    if not path.is_file():
        raise Unreadable(f"{path} not found")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise Unreadable(f"{path}: {error}") from error


def metric(metrics, key, path):
    if key not in metrics:
        raise Unreadable(f"{path}: no {key}")
    return metrics[key]


def read_corners(path):
    if not path.is_file():
        raise Unreadable(f"{path} not found")
    slacks = {}
    pattern = re.compile(r"^slack (\S+) (setup|hold) worst (\S+) total (\S+)$")
    for line in path.read_text().splitlines():
        found = pattern.match(line.strip())
        if found:
            corner, check, worst, total = found.groups()
            try:
                slacks[(corner, check)] = (float(worst), float(total))
            except ValueError as error:
                raise Unreadable(f"{path}: {line}") from error
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise Unreadable(f"{path}: no {check} slack at {corner}")
    return slacks


def read_def_nets(path):
    """Count the signal nets of a DEF and those with wires."""
    if not path.is_file():
        raise Unreadable(f"{path} not found")
    nets = 0
    routed = 0
    unrouted = []
    declared = None
    in_nets = False
    name = None
    pins = 0
    wired = False
    with path.open() as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if not in_nets:
                if words[0] == "NETS" and len(words) >= 2:
                    declared = int(words[1])
                    in_nets = True
                continue
            if words[0] == "END" and len(words) > 1 and words[1] == "NETS":
                break
            if words[0] == "-":
                name = words[1]
                pins = 0
                wired = False
            pins += line.count("(") - line.count("( *")
            if "ROUTED" in words:
                wired = True
            if name is not None and line.rstrip().endswith(";"):
                nets += 1
                if wired:
                    routed += 1
                elif pins >= 2:
                    unrouted.append(name)
                name = None
    if declared is None:
        raise Unreadable(f"{path}: no NETS section")
    if nets != declared:
        raise Unreadable(f"{path}: {nets} nets read, {declared} declared")
    return nets, routed, unrouted


def read_def_ports(path):
    """Signal ports of a DEF and their directions."""
    ports = {}
    in_pins = False
    pattern = re.compile(r"^\s*- (\S+) \+ NET \S+ (\+ SPECIAL )?\+ DIRECTION (\w+)")
    with path.open() as handle:
        for line in handle:
            if not in_pins:
                in_pins = line.startswith("PINS ")
                continue
            if line.startswith("END PINS"):
                break
            found = pattern.match(line)
            if found and not found.group(2):
                ports[found.group(1).replace("\\", "")] = found.group(3)
    if not ports:
        raise Unreadable(f"{path}: no PINS section")
    return ports


def read_port_delays(path):
    """Ports that carry each kind of port delay in a written SDC."""
    if not path.is_file():
        raise Unreadable(f"{path} not found")
    delays = {}
    pattern = re.compile(r"^(set_input_delay|set_output_delay) .*-(min|max) .*"
                         r"\[get_ports (?:\{([^}]*)\}|(\S+))\]\s*$")
    for line in path.read_text().splitlines():
        found = pattern.match(line)
        if found:
            kind = (found.group(1), found.group(2))
            for port in (found.group(3) or found.group(4)).split():
                delays.setdefault(port.replace("\\", ""), set()).add(kind)
    return delays


def unconstrained_ports(ports, delays, clocks):
    missing = []
    for port, direction in sorted(ports.items()):
        if port in clocks:
            continue
        command = "set_input_delay" if direction == "INPUT" else "set_output_delay"
        if {(command, "min"), (command, "max")} - delays.get(port, set()):
            missing.append(port)
    return missing


def read_synth(path):
    if path is None:
        return {}
    if not path.is_file():
        raise Unreadable(f"{path} not found")
    text = path.read_text()
    found = re.search(r"FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+)", text)
    if not found:
        raise Unreadable(f"{path}: no cell count")
    return {
        "cells": int(found.group(1)),
        "registers": int(found.group(2)),
        "area": float(found.group(3)),
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flow", required=True, type=Path, help="the flow's work folder")
    parser.add_argument("--design", required=True)
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--synth-log", type=Path)
    parser.add_argument("--out", type=Path)
    args = parser.parse_args()

    where = Path(args.platform) / args.design / args.variant
    logs = args.flow / "logs" / where
    reports = args.flow / "reports" / where
    results = args.flow / "results" / where

    failures = []
    try:
        synth = read_synth(args.synth_log)

        # Router
        route_path = logs / "5_2_route.json"
        route = load_json(route_path)
        drc = int(metric(route, "detailedroute__route__drc_errors", route_path))
        drc_report = reports / "5_route_drc.rpt"
        if not drc_report.is_file():
            raise Unreadable(f"{drc_report} not found")
        drc_listed = sum(1 for line in drc_report.read_text().splitlines()
                         if line.startswith("violation type"))
        if drc:
            failures.append(f"{drc} DRC violations after detailed routing")
        if drc_listed:
            failures.append(f"{drc_listed} violations listed in {drc_report.name}")
        route_log = logs / "5_2_route.log"
        if not route_log.is_file():
            raise Unreadable(f"{route_log} not found")
        if "unrouted nets" in route_log.read_text():
            failures.append("the router reports unrouted nets")

        nets, routed, unrouted = read_def_nets(results / "6_final.def")
        if unrouted:
            failures.append(f"{len(unrouted)} nets without wires, first {unrouted[0]}")

        # Minimum and maximum delays on every port but the clock
        ports = read_def_ports(results / "6_final.def")
        delays = read_port_delays(results / "6_final.sdc")
        missing = unconstrained_ports(ports, delays, {"lclk"})
        if missing:
            failures.append(f"{len(missing)} ports without a minimum and maximum delay, "
                            f"first {missing[0]}")

        # Timing at each corner
        slacks = read_corners(reports / "6_corners.rpt")
        for (corner, check), (worst, total) in sorted(slacks.items()):
            if worst < 0:
                failures.append(f"{check} slack {worst:.1f} ps at {corner}")

        # Size
        final_path = logs / "6_report.json"
        final = load_json(final_path)
        summary = {
            "design": args.design,
            "synthesis": synth,
            "stdcells": metric(final, "finish__design__instance__count__stdcell", final_path),
            "macros": metric(final, "finish__design__instance__count__macros", final_path),
            "area": metric(final, "finish__design__instance__area", final_path),
            "utilization": metric(final, "finish__design__instance__utilization", final_path),
            "core_area": metric(final, "finish__design__core__area", final_path),
            "drc": drc,
            "nets": nets,
            "routed_nets": routed,
            "unrouted_nets": len(unrouted),
            "ports": len(ports),
            "ports_without_delays": len(missing),
            "slack": {f"{corner} {check}": {"worst": worst, "total": total}
                      for (corner, check), (worst, total) in sorted(slacks.items())},
            "failures": failures,
        }
    except (Unreadable, ValueError, OSError) as error:
        print(f"pnr_check: {args.design}: cannot be checked: {error}")
        return 2

    if args.out:
        args.out.write_text(json.dumps(summary, indent=2) + "\n")
    print(f"pnr_check: {args.design}: {summary['stdcells']} cells, {summary['macros']} macros, "
          f"area {summary['area']:.1f} um2, utilization {summary['utilization']:.3f}")
    print(f"pnr_check: {args.design}: {routed} of {nets} nets routed, {drc} DRC violations")
    print(f"pnr_check: {args.design}: {len(ports) - len(missing)} of {len(ports)} ports "
          f"with minimum and maximum delays (lclk is the clock)")
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = slacks[(corner, check)]
            print(f"pnr_check: {args.design}: {corner} {check:5s} worst {worst:9.1f} ps"
                  f"  total {total:9.1f} ps")
    for failure in failures:
        print(f"pnr_check: {args.design}: FAIL {failure}")
    if failures:
        return 1
    print(f"pnr_check: {args.design}: routed, no DRC violation, timing met at WC and BC")
    return 0


if __name__ == "__main__":
    sys.exit(main())
