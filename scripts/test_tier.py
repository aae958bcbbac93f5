#!/usr/bin/env python3
# ============================================================================
# test_tier.py : tag the CI tier of dv/tests.list
# ============================================================================

import argparse
import collections
import fnmatch
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

TIER_TAG = "ci"
RANDOM_TAG = "random"
SWEEP_FIRST = 100000

# ----------------------------------------------------------------------------
# Rule
# ----------------------------------------------------------------------------
# Lines that measure a stated target or replay a pinned sweep seed
TARGET_NAMES = ("tb_latency_*", "*_eff_*", "*goodput*", "f2_efficiency*")
BOUND_PLUSARGS = ("+EFF_MIN=", "+GOODPUT_MIN=", "+STALL_LIMIT=")
PINNED_PLUSARGS = ("+PIN_", "+FLITS_MAX=")

# Build words at the end of a repair line's name
BUILD_WORDS = re.compile(r"(_(dual|single|wide|self|w64|w128|w256|w512|d32|d128|d192|m2|m4))+$")


def task(test):
    for plusarg in test.plusargs:
        if plusarg.startswith("+TEST="):
            return plusarg[len("+TEST="):]
    return "-"


def width(test):
    for param in test.params:
        if param.startswith("RDI_BYTES="):
            return param.split("=", 1)[1]
    return "-"


def always(test):
    if any(fnmatch.fnmatchcase(test.name, pattern) for pattern in TARGET_NAMES):
        return "target"
    if any(plusarg.startswith(BOUND_PLUSARGS) for plusarg in test.plusargs):
        return "bound"
    if any(plusarg.startswith(PINNED_PLUSARGS) for plusarg in test.plusargs):
        return "pinned"
    if int(test.seed) >= SWEEP_FIRST:
        return "pinned"
    return None


def needs(test):
    """What a line stands for, each of which the tier must hold once."""
    bench = (test.flist, test.top)
    keys = {("task",) + bench + (task(test),)}
    if RANDOM_TAG in test.tags:
        keys.add(("random", task(test), width(test)))
    else:
        keys.add(("build",) + bench + (",".join(test.params),))
    if re.match(r"r[lp]_", test.name):
        keys.add(("repair", BUILD_WORDS.sub("", test.name)))
    return keys


def choose(tests, times):
    """Every always line, then the cheapest lines by CPU time for what is left."""
    cost = {test.name: times.get(test.name, test.limit / 10.0) for test in tests}
    taken = [test for test in tests if always(test)]
    wanted = set().union(*(needs(test) for test in tests))
    for test in taken:
        wanted -= needs(test)
    while wanted:
        best = max((test for test in tests if test not in taken and needs(test) & wanted),
                   key=lambda test: (len(needs(test) & wanted) / max(cost[test.name], 0.5),
                                     test.name))
        taken.append(best)
        wanted -= needs(best)
    return taken


def unmet(tests):
    """Needs of the list that no tagged line holds, and always lines left untagged."""
    tier = [test for test in tests if TIER_TAG in test.tags]
    held = set().union(*(needs(test) for test in tier)) if tier else set()
    wanted = set().union(*(needs(test) for test in tests))
    problems = [f"no {TIER_TAG} line for {' '.join(key)}" for key in sorted(wanted - held)]
    problems += [f"{test.name} measures a target or pins a seed but is not tagged {TIER_TAG}"
                 for test in tests if always(test) and TIER_TAG not in test.tags]
    return problems


# ----------------------------------------------------------------------------
# Tags in the list
# ----------------------------------------------------------------------------
# Only the tags field changes. The blanks after it absorb the added text, so
# that the columns after it stay where they were.
def retag(path, chosen):
    with open(path, encoding="utf-8") as handle:
        lines = handle.readlines()
    out = []
    for raw in lines:
        stripped = raw.strip()
        if not stripped or stripped.startswith("#"):
            out.append(raw)
            continue
        match = re.match(r"^(\S+\s+\S+\s+\S+\s+)(\S+)(\s+)(.*)$", raw.rstrip("\n"))
        name = stripped.split()[0]
        head, tags, gap, tail = match.groups()
        words = [word for word in tags.split(",") if word and word not in ("-", TIER_TAG)]
        if name in chosen:
            words.append(TIER_TAG)
        new = ",".join(words) or "-"
        gap = " " * max(1, len(gap) - (len(new) - len(tags)))
        out.append(head + new + gap + tail + "\n")
    with open(path, "w", encoding="utf-8") as handle:
        handle.writelines(out)


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Tag the CI tier of the test list.")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--times", default="dv/times.tsv")
    parser.add_argument("--check", action="store_true", help="only check the tags")
    parser.add_argument("--jobs", type=int, default=8, help="cores of the estimate")
    args = parser.parse_args()

    tests, errors = run_tests.parse_list(args.list, 300)
    if errors:
        print("\n".join(errors))
        return 1
    times = run_tests.measured_seconds(args.times)

    if not args.check:
        chosen = choose(tests, times)
        retag(args.list, {test.name for test in chosen})
        tests, _ = run_tests.parse_list(args.list, 300)

    tier = [test for test in tests if TIER_TAG in test.tags]
    cpu = sum(times.get(test.name, test.limit / 10.0) for test in tier)
    full = sum(times.get(test.name, test.limit / 10.0) for test in tests)
    reasons = collections.Counter(always(test) or "cover" for test in tier)
    print(f"test_tier: {len(tier)} of {len(tests)} lines tagged {TIER_TAG}, "
          f"{cpu:.0f} of {full:.0f} CPU s, about {cpu / args.jobs:.0f} s on {args.jobs} cores")
    print("test_tier: " + ", ".join(f"{number} {reason}" for reason, number in
                                    sorted(reasons.items())))
    problems = unmet(tests)
    for problem in problems:
        print(f"test_tier: {problem}")
    if problems:
        print("test_tier: FAIL, run make tier")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
