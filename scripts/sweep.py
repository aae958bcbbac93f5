#!/usr/bin/env python3
# ============================================================================
# sweep.py : seed sweep of a random task over drawn builds
# ============================================================================

import argparse
import collections
import os
import random
import re
import subprocess
import sys

WIDTHS = (64, 128, 256, 512)

# lclk of the 512-byte build in kHz
WIDE_KHZ = 500000
MODULES = (1, 2, 4)

# ----------------------------------------------------------------------------
# Format groups
# ----------------------------------------------------------------------------
# Each group names its task, the line prefix and the draw line it prints. Only
# the Format 2 task takes +FLITS_MAX and +PIN_ plusargs.
GROUPS = {
    "f2":  {"test": "random_f2", "prefix": "sw", "draws": "random_f2:", "flits_max": True},
    "f36": {"test": "random",    "prefix": "s36", "draws": "random:",   "flits_max": False},
}

# Event names as +PIN_EVENTS digits. L2 and Disabled cannot be pinned.
EVENT_DIGITS = {
    "EV_PHY_RETRAIN": "0",
    "EV_SW_RETRAIN":  "1",
    "EV_L1":          "2",
    "EV_LINKRESET":   "3",
    "EV_STALL":       "4",
}

# Printed draw of the Format 2 task and the +PIN_ plusarg it feeds
F2_PINS = (
    ("retry",   "RETRY"),
    ("lanes",   "LANES"),
    ("half",    "HALF_A"),
    ("flits",   "FLITS"),
    ("valid",   "VALID"),
    ("ready",   "READY"),
    ("trdy",    "TRDY"),
    ("error",   "ERR"),
    ("latency", "LAT"),
    ("parity",  "PARITY"),
    ("gap",     "GAP"),
)


# ----------------------------------------------------------------------------
# Lines
# ----------------------------------------------------------------------------
def build_of(seed, partner_percent, widths):
    draw = random.Random(seed)
    width = draw.choice(widths)
    modules = draw.choice(MODULES)
    depth = draw.choice((32, 192, draw.randint(32, 192)))
    stacks = draw.choice((1, 2))
    partner = 1 if draw.randrange(100) < partner_percent else 0
    return width, modules, depth, stacks, partner


def line_fields(group, seed, build, cycles, flits_max):
    width, modules, depth, stacks, partner = build
    name = (f"{GROUPS[group]['prefix']}_{seed}_w{width}_m{modules}_d{depth}_s{stacks}" +
            ("_p" if partner else ""))
    params = f"STACKS={stacks},RDI_BYTES={width},MODULES={modules},RETRY_DEPTH={depth}"
    if width == 512:
        params += f",LCLK_KHZ={WIDE_KHZ}"
    if partner:
        params += ",PARTNER=1"
    plusargs = [f"+TEST={GROUPS[group]['test']}", f"+CYCLES={cycles}"]
    if GROUPS[group]["flits_max"]:
        plusargs.append(f"+FLITS_MAX={flits_max}")
    plusargs.append(f"+NAME={name}")
    return name, params, plusargs


def test_line(name, params, plusargs, seed):
    return f"{name} dv/tb/bkd_tb.f bkd_tb_top top,random {params} {','.join(plusargs)} {seed}"


# ----------------------------------------------------------------------------
# Log reading
# ----------------------------------------------------------------------------
def draw_line(log_path, marker):
    try:
        with open(log_path, encoding="utf-8", errors="replace") as handle:
            for text in handle:
                if text.strip().startswith(marker):
                    return text.strip()
    except OSError:
        pass
    return None


def draw_values(text):
    values = {}
    for key, value in re.findall(r"(retry|lanes|flits|valid|ready|trdy|latency|parity|gap|"
                                 r"partner|format) (\d+)", text):
        values[key] = int(value)
    half = re.search(r"half (\d+) (\d+)", text)
    if half:
        values["half"] = int(half.group(1))
        values["half_b"] = int(half.group(2))
    error = re.search(r"error 1 in (\d+)", text)
    if error:
        values["error"] = int(error.group(1))
    events = re.search(r"events '\{(.*)\}", text)
    values["events"] = [word.strip() for word in events.group(1).split(",") if word.strip()] \
        if events else []
    return values


# The Format 2 line of a failing seed with every printed draw pinned. The
# hold-back is not printed, so it is left to the seed.
def pinned_plusargs(values):
    pins = []
    for key, pin in F2_PINS:
        if key in values:
            pins.append(f"+PIN_{pin}={values[key]}")
            if key == "half":
                pins.append(f"+PIN_HALF_B={values['half_b']}")
    if all(event in EVENT_DIGITS for event in values["events"]):
        digits = "".join(EVENT_DIGITS[event] for event in values["events"])
        pins.append(f"+PIN_EVENTS={digits or 'none'}")
    return pins


# First failure message with the numbers taken out, so that runs group by kind
def message_kind(detail):
    text = re.sub(r"^BKD_TEST FAIL \S+ ", "", detail)
    return re.sub(r"\d+", "#", text)


# ----------------------------------------------------------------------------
# Sweep
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Run N seeds of a random task over drawn builds.")
    parser.add_argument("--group", choices=sorted(GROUPS), default="f2",
                        help="f2: +TEST=random_f2, f36: +TEST=random (Formats 3 to 6)")
    parser.add_argument("--n", type=int, required=True, help="number of seeds")
    parser.add_argument("--first", type=int, default=100000, help="first seed")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--cycles", type=int, default=None,
                        help="watchdog in lclk (400000 for f2, 4000000 for f36)")
    parser.add_argument("--limit", type=int, default=300, help="wall-clock limit of a run in s")
    parser.add_argument("--flits-max", type=int, default=500,
                        help="flits per stack and side, at most (f2 only)")
    parser.add_argument("--partner", type=int, default=25, help="share of runs with PARTNER=1, percent")
    parser.add_argument("--width", type=int, choices=(64, 128, 256, 512), default=None,
                        help="RDI_BYTES of every run, drawn from 64, 128, 256 and 512 when not given")
    parser.add_argument("--sim", required=True, help="simulator wrapper")
    parser.add_argument("--out", default="build/sweep")
    args = parser.parse_args()
    group = GROUPS[args.group]
    if args.cycles is None:
        args.cycles = 400000 if args.group == "f2" else 4000000

    os.makedirs(args.out, exist_ok=True)
    lines = {}
    seeds = {}
    widths = (args.width,) if args.width else WIDTHS
    for seed in range(args.first, args.first + args.n):
        name, params, plusargs = line_fields(args.group, seed, build_of(seed, args.partner, widths),
                                             args.cycles, args.flits_max)
        lines[name] = test_line(name, params, plusargs, seed)
        seeds[name] = (seed, params, plusargs)
    list_path = os.path.join(args.out, "sweep.list")
    with open(list_path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines.values()) + "\n")

    # The runner prints one verdict line per run as it ends, so the summary
    # is rewritten as the sweep goes and holds whatever has run when stopped
    test_out = os.path.join(args.out, "test")
    command = [sys.executable, "scripts/run_tests.py", "--list", os.path.abspath(list_path),
               "--out", test_out, "--sim", args.sim,
               "--jobs", str(args.jobs), "--limit", str(args.limit)]
    summary_path = os.path.join(args.out, "summary.txt")
    state = {"passed": 0, "groups": collections.OrderedDict(), "seen": set(), "seconds": [],
             "draws": {}}
    verdict_line = re.compile(r"(PASS|FAIL|NOBUILD|TIMEOUT|ERROR)\s+(\S+)\s+([\d.]+) s(?:  (.*))?$")
    with subprocess.Popen(command, stdout=subprocess.PIPE, text=True) as runner:
        for text in runner.stdout:
            print(text, end="", flush=True)
            match = verdict_line.match(text.rstrip("\n"))
            if not match or match.group(2) not in lines:
                continue
            verdict, name, seconds, detail = match.groups()
            state["seen"].add(name)
            state["seconds"].append(float(seconds))
            drawn = draw_line(os.path.join(test_out, name, "sim.log"), group["draws"])
            if drawn:
                state["draws"][name] = draw_values(drawn)
            if verdict == "PASS":
                state["passed"] += 1
            else:
                kind = message_kind(detail or "") if verdict == "FAIL" else verdict.lower()
                state["groups"].setdefault(kind, []).append((name, detail or "", seconds))
            write_summary(summary_path, args, lines, seeds, state)

    missing = sorted(set(lines) - state["seen"])
    if missing:
        state["groups"].setdefault("not run", []).extend((name, "", "0") for name in missing)
    failed = sum(len(runs) for runs in state["groups"].values())
    write_summary(summary_path, args, lines, seeds, state)
    print(f"summary in {summary_path}")
    print(f"{state['passed']} passed, {failed} failed")
    return 1 if failed else 0


# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
def reach(lines, seeds, draws):
    counts = collections.Counter()
    for name in lines:
        params = seeds[name][1]
        counts["width " + re.search(r"RDI_BYTES=(\d+)", params).group(1)] += 1
        counts["stacks " + re.search(r"STACKS=(\d+)", params).group(1)] += 1
        counts["partner " + ("on" if "PARTNER=1" in params else "off")] += 1
    for values in draws.values():
        if "retry" in values:
            counts["retry " + ("on" if values["retry"] else "off")] += 1
        if "format" in values:
            counts[f"format {values['format']}"] += 1
        counts["parity " + ("on" if values.get("parity", 0) else "off")] += 1
        for event in values["events"]:
            counts[event] += 1
    return counts


def write_summary(path, args, lines, seeds, state):
    groups = state["groups"]
    failed = sum(len(runs) for runs in groups.values())
    seconds = state["seconds"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(f"group {args.group}, seeds {args.first} to {args.first + args.n - 1}, "
                     f"watchdog {args.cycles} lclk")
        if GROUPS[args.group]["flits_max"]:
            handle.write(f", at most {args.flits_max} flits")
        handle.write("\n")
        handle.write(f"{len(state['seen'])} of {len(lines)} ended\n")
        handle.write(f"{state['passed']} passed, {failed} failed\n")
        if seconds:
            handle.write(f"mean wall time {sum(seconds) / len(seconds):.1f} s a run, "
                         f"longest {max(seconds):.1f} s\n")
        counts = reach(lines, seeds, state["draws"])
        handle.write("\nbuilds of all lines, draws of the runs that ended\n")
        for key in sorted(counts):
            handle.write(f"  {key:<16} {counts[key]}\n")
        for kind, runs in sorted(groups.items(), key=lambda item: -len(item[1])):
            handle.write(f"\n{len(runs)} x {kind}\n")
            for name, detail, run_seconds in runs:
                handle.write(f"  {lines[name]}\n")
                handle.write(f"    {run_seconds} s: {detail}\n")
                values = state["draws"].get(name)
                if values is not None and GROUPS[args.group]["flits_max"]:
                    seed, params, plusargs = seeds[name]
                    pinned = plusargs[:-1] + pinned_plusargs(values) + plusargs[-1:]
                    handle.write(f"    pinned: {test_line(name, params, pinned, seed)}\n")


if __name__ == "__main__":
    sys.exit(main())
