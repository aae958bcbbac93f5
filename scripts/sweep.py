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


def test_line(seed, build, cycles):
    width, modules, depth, stacks, partner = build
    name = f"sw_{seed}_w{width}_m{modules}_d{depth}_s{stacks}" + ("_p" if partner else "")
    params = f"STACKS={stacks},RDI_BYTES={width},MODULES={modules},RETRY_DEPTH={depth}"
    if partner:
        params += ",PARTNER=1"
    plusargs = f"+TEST=random_f2,+CYCLES={cycles},+NAME={name}"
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
    parser.add_argument("--partner", type=int, default=25, help="share of runs with PARTNER=1, percent")
    parser.add_argument("--sim", required=True, help="simulator wrapper")
    parser.add_argument("--out", default="build/sweep")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    lines = {}
    for seed in range(args.first, args.first + args.n):
        name, line = test_line(seed, build_of(seed, args.partner), args.cycles)
        lines[name] = line
    list_path = os.path.join(args.out, "sweep.list")
    with open(list_path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines.values()) + "\n")

    # The runner's own exit code only says whether something failed
    command = [sys.executable, "scripts/run_tests.py", "--list", os.path.abspath(list_path),
               "--out", os.path.join(args.out, "test"), "--sim", args.sim,
               "--jobs", str(args.jobs), "--limit", str(args.limit)]
    subprocess.run(command, check=False)

    results_path = os.path.join(args.out, "test", "results.tsv")
    if not os.path.exists(results_path):
        print(f"{results_path} not written")
        print("0 passed, 1 failed")
        return 1
    passed = 0
    groups = collections.OrderedDict()
    seen = set()
    with open(results_path, encoding="utf-8") as handle:
        next(handle)
        for row in handle:
            name, verdict, _, seconds, detail = row.rstrip("\n").split("\t", 4)
            seen.add(name)
            if verdict == "pass":
                passed += 1
                continue
            kind = message_kind(detail) if verdict == "fail" else verdict
            groups.setdefault(kind, []).append((name, detail, seconds))
    missing = sorted(set(lines) - seen)
    if missing:
        groups.setdefault("not run", []).extend((name, "", "0") for name in missing)
    failed = sum(len(runs) for runs in groups.values())

    summary_path = os.path.join(args.out, "summary.txt")
    with open(summary_path, "w", encoding="utf-8") as handle:
        handle.write(f"seeds {args.first} to {args.first + args.n - 1}, watchdog {args.cycles} lclk\n")
        handle.write(f"{passed} passed, {failed} failed\n")
        for kind, runs in sorted(groups.items(), key=lambda item: -len(item[1])):
            handle.write(f"\n{len(runs)} x {kind}\n")
            for name, detail, seconds in runs:
                handle.write(f"  {lines[name]}\n")
                handle.write(f"    {seconds} s: {detail}\n")
    print(f"summary in {summary_path}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
