#!/usr/bin/env python3
# ============================================================================
# sweep.py : seed sweep of the Format 2 random task over drawn builds
# ============================================================================

import argparse
import collections
import os
import random
import re
import subprocess
import sys

WIDTHS = (64, 128, 256)
MODULES = (1, 2, 4)


def build_of(seed, partner_percent):
    draw = random.Random(seed)
    width = draw.choice(WIDTHS)
    modules = draw.choice(MODULES)
    depth = draw.choice((32, 192, draw.randint(32, 192)))
    stacks = draw.choice((1, 2))
    partner = 1 if draw.randrange(100) < partner_percent else 0
    return width, modules, depth, stacks, partner


def test_line(seed, build, cycles, flits_max):
    width, modules, depth, stacks, partner = build
    name = f"sw_{seed}_w{width}_m{modules}_d{depth}_s{stacks}" + ("_p" if partner else "")
    params = f"STACKS={stacks},RDI_BYTES={width},MODULES={modules},RETRY_DEPTH={depth}"
    if partner:
        params += ",PARTNER=1"
    plusargs = f"+TEST=random_f2,+CYCLES={cycles},+FLITS_MAX={flits_max},+NAME={name}"
    return name, f"{name} dv/tb/bkd_tb.f bkd_tb_top top,random {params} {plusargs} {seed}"


# First failure message with the numbers taken out, so that runs group by kind
def message_kind(detail):
    text = re.sub(r"^BKD_TEST FAIL \S+ ", "", detail)
    return re.sub(r"\d+", "#", text)


def main():
    parser = argparse.ArgumentParser(description="Run N seeds of +TEST=random_f2 over drawn builds.")
    parser.add_argument("--n", type=int, required=True, help="number of seeds")
    parser.add_argument("--first", type=int, default=100000, help="first seed")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--cycles", type=int, default=400000, help="watchdog in lclk")
    parser.add_argument("--limit", type=int, default=300, help="wall-clock limit of a run in s")
    parser.add_argument("--flits-max", type=int, default=500, help="flits per stack and side, at most")
    parser.add_argument("--partner", type=int, default=25, help="share of runs with PARTNER=1, percent")
    parser.add_argument("--sim", required=True, help="simulator wrapper")
    parser.add_argument("--out", default="build/sweep")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    lines = {}
    for seed in range(args.first, args.first + args.n):
        name, line = test_line(seed, build_of(seed, args.partner), args.cycles, args.flits_max)
        lines[name] = line
    list_path = os.path.join(args.out, "sweep.list")
    with open(list_path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines.values()) + "\n")

    # The runner prints one verdict line per run as it ends, so the summary
    # is rewritten as the sweep goes and holds whatever has run when stopped
    command = [sys.executable, "scripts/run_tests.py", "--list", os.path.abspath(list_path),
               "--out", os.path.join(args.out, "test"), "--sim", args.sim,
               "--jobs", str(args.jobs), "--limit", str(args.limit)]
    summary_path = os.path.join(args.out, "summary.txt")
    passed = 0
    groups = collections.OrderedDict()
    seen = set()
    verdict_line = re.compile(r"(PASS|FAIL|NOBUILD|TIMEOUT|ERROR)\s+(\S+)\s+([\d.]+) s(?:  (.*))?$")
    with subprocess.Popen(command, stdout=subprocess.PIPE, text=True) as runner:
        for text in runner.stdout:
            print(text, end="", flush=True)
            match = verdict_line.match(text.rstrip("\n"))
            if not match or match.group(2) not in lines:
                continue
            verdict, name, seconds, detail = match.groups()
            seen.add(name)
            if verdict == "PASS":
                passed += 1
            else:
                kind = message_kind(detail or "") if verdict == "FAIL" else verdict.lower()
                groups.setdefault(kind, []).append((name, detail or "", seconds))
            write_summary(summary_path, args, lines, passed, groups, len(seen))

    missing = sorted(set(lines) - seen)
    if missing:
        groups.setdefault("not run", []).extend((name, "", "0") for name in missing)
    failed = sum(len(runs) for runs in groups.values())
    write_summary(summary_path, args, lines, passed, groups, len(seen))
    print(f"summary in {summary_path}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def write_summary(path, args, lines, passed, groups, ran):
    failed = sum(len(runs) for runs in groups.values())
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(f"seeds {args.first} to {args.first + args.n - 1}, watchdog {args.cycles} lclk, "
                     f"at most {args.flits_max} flits\n")
        handle.write(f"{ran} of {len(lines)} ended\n")
        handle.write(f"{passed} passed, {failed} failed\n")
        for kind, runs in sorted(groups.items(), key=lambda item: -len(item[1])):
            handle.write(f"\n{len(runs)} x {kind}\n")
            for name, detail, seconds in runs:
                handle.write(f"  {lines[name]}\n")
                handle.write(f"    {seconds} s: {detail}\n")


if __name__ == "__main__":
    sys.exit(main())
