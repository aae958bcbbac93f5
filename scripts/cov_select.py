#!/usr/bin/env python3
# ============================================================================
# cov_select.py : choose the coverage builds and tests by measurement
# ============================================================================

import argparse
import collections
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import coverage  # noqa: E402
import run_tests  # noqa: E402

RANDOM_TAG = "random"

# Each point is kept in this many chosen tests where the chosen builds reach
# it in as many, so that a changed draw of one test's random sources does not
# lose it. The margin adds tests but never a build.
MARGIN = 2

# The CI choice stops taking tests once every plan cover point is hit and
# lines and branches each reach FLOOR percent, a margin over the 90% goal of
# make coverage. A build that only adds points beyond that stays in
# make coverage-all.
FLOOR = 94.0


# ----------------------------------------------------------------------------
# Points of one run
# ----------------------------------------------------------------------------
# A point is what the report counts: an RTL line, an RTL branch or a cover
# property of the checkers, with the exclusions applied.
def points_hit(path, rules):
    counts = collections.Counter()
    coverage.read_points(path, counts)
    hit = set()
    for key, count in counts.items():
        kind, name, _, _, _, span, label = key
        if count == 0:
            continue
        if kind == "v_user":
            if name.startswith("dv/checkers/"):
                hit.add(("cover", label))
            continue
        if not name.startswith("rtl/") or coverage.excluded(rules, name, span):
            continue
        if kind == "v_line":
            hit.update(("line", name, line) for line in coverage.lines_of(span))
        else:
            hit.add(("branch", name, span) + key)
    return hit


def points_all(path, rules):
    counts = collections.Counter()
    coverage.read_points(path, counts)
    every = set()
    for key in counts:
        kind, name, _, _, _, span, _ = key
        if kind == "v_user" or not name.startswith("rtl/") or coverage.excluded(rules, name, span):
            continue
        if kind == "v_line":
            every.update(("line", name, line) for line in coverage.lines_of(span))
        else:
            every.add(("branch", name, span) + key)
    return every


def read_times(path):
    times = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if len(words) == 2:
                times[words[0]] = float(words[1])
    return times


# ----------------------------------------------------------------------------
# Greedy cover
# ----------------------------------------------------------------------------
# Each step takes the test with the most new points per CPU second, where a
# test of a build not yet taken also pays for that build.
def greedy(candidates, wanted, hits, cost, build_of, build_cost, taken, taken_builds, need,
           done=None):
    remaining = {point: need.get(point, 1) for point in wanted}
    for test in taken:
        for point in hits[test] & remaining.keys():
            remaining[point] -= 1
    remaining = {point: left for point, left in remaining.items() if left > 0}
    while remaining and not (done and done(taken)):
        best = None
        best_score = 0.0
        for test in candidates:
            if test in taken:
                continue
            gain = len(hits[test] & remaining.keys())
            if gain == 0:
                continue
            price = cost[test]
            if build_of[test] not in taken_builds:
                price += build_cost[build_of[test]]
            score = gain / max(price, 0.1)
            if score > best_score:
                best, best_score = test, score
        if best is None:
            break
        taken.append(best)
        taken_builds.add(build_of[best])
        for point in hits[best] & remaining.keys():
            remaining[point] -= 1
            if remaining[point] == 0:
                del remaining[point]
    return remaining


def describe(point):
    if point[0] == "cover":
        return f"cover {point[1]}"
    if point[0] == "line":
        return f"line {point[1]}:{point[2]}"
    return f"branch {point[1]}:{point[2]}"


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Choose coverage builds and tests.")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--run", required=True, help="folder of a make coverage-all run")
    parser.add_argument("--output", default="dv/cov/selection.txt")
    parser.add_argument("--every-point", action="store_true",
                        help="keep every point of the full run, not only the goals")
    args = parser.parse_args()

    tests, errors = run_tests.parse_list(args.list, 300)
    if errors:
        print("\n".join(errors))
        return 1
    chosen, _ = coverage.choose(tests)
    rules, _ = coverage.read_exclusions(coverage.EXCLUDE)
    times = read_times(os.path.join(args.run, "times.txt"))

    totals = set()
    hits = {}
    build_of = {}
    cost = {}
    random_tests = set()
    problems = []
    for build, group in chosen.items():
        for test in group:
            data = os.path.join(args.run, "run", test.name, "coverage.dat")
            if not os.path.exists(data) or test.name not in times:
                problems.append(f"{test.name} has no coverage data or time in {args.run}")
                continue
            hits[test.name] = points_hit(data, rules)
            if not totals:
                totals.update(points_all(data, rules))
            build_of[test.name] = build
            cost[test.name] = times[test.name]
            if RANDOM_TAG in test.tags:
                random_tests.add(test.name)
    build_cost = {}
    for build in (name for name, group in chosen.items() if group):
        if f"build:{build}" not in times:
            problems.append(f"build {build} has no time in {args.run}")
        build_cost[build] = times.get(f"build:{build}", 0.0)
    if problems:
        print("\n".join(f"cov_select: {problem}" for problem in problems))
        print("cov_select: FAIL, run make coverage-all first")
        return 1

    reached = set().union(*hits.values())
    directed = sorted(name for name in hits if name not in random_tests)
    by_directed = collections.Counter(point for name in directed for point in hits[name])
    by_random = collections.Counter(point for name in random_tests for point in hits[name])
    random_only = reached - set(by_directed)

    # Directed lines first, then random lines for the points that only they
    # reach
    plan = set()
    with open(coverage.PLAN_POINTS, encoding="utf-8") as handle:
        plan = {("cover", line.split()[0]) for line in handle
                if line.strip() and not line.startswith("#")}
    plan &= reached
    count = collections.Counter(point[0] for point in totals)

    def goals_met(chosen_tests):
        covered = set().union(*(hits[name] for name in chosen_tests)) if chosen_tests else set()
        kinds = collections.Counter(point[0] for point in covered)
        return (plan <= covered
                and 100.0 * kinds["line"] >= FLOOR * count["line"]
                and 100.0 * kinds["branch"] >= FLOOR * count["branch"])

    done = None if args.every_point else goals_met
    taken = []
    taken_builds = set()
    left = greedy(directed, set(by_directed), hits, cost, build_of, build_cost, taken,
                  taken_builds, {}, done)
    left |= greedy(sorted(random_tests), random_only, hits, cost, build_of, build_cost, taken,
                   taken_builds, {}, done)
    if done and done(taken):
        left = set()

    # Margin within the chosen builds
    inside = [name for name in hits if build_of[name] in taken_builds]
    in_reach = collections.Counter(point for name in inside for point in hits[name])
    need = {point: min(MARGIN, count) for point, count in in_reach.items()}
    greedy([name for name in directed if name in inside], set(need), hits, cost, build_of,
           build_cost, taken, taken_builds, need)
    greedy(sorted(name for name in random_tests if name in inside), set(need), hits, cost,
           build_of, build_cost, taken, taken_builds, need)
    if left:
        print(f"cov_select: FAIL, {len(left)} points left uncovered")
        return 1
    covered = set().union(*(hits[name] for name in taken))
    if args.every_point and covered != reached:
        print("cov_select: FAIL, the choice misses points of the full run")
        return 1

    full_cpu = sum(cost.values()) + sum(build_cost.values())
    chosen_cpu = sum(cost[name] for name in taken) + sum(build_cost[b] for b in taken_builds)
    kinds = collections.Counter(point[0] for point in reached)
    text = [
        f"# {os.path.basename(args.output)} : generated by scripts/cov_select.py, do not edit",
        f"# from the per-test data of a full coverage run of {len(hits)} tests in "
        f"{len(build_cost)} builds",
        f"# points reached: {kinds['line']} lines, {kinds['branch']} branches, "
        f"{kinds['cover']} cover properties",
        ("# every point of the full run" if args.every_point else
         f"# every plan cover point, lines and branches to {FLOOR:.0f}% or more"),
        f"# each point in {MARGIN} chosen tests where the chosen builds reach it in as many",
        f"# chosen tests reach {sum(1 for p in covered if p[0] == 'line')} of {count['line']} "
        f"lines and {sum(1 for p in covered if p[0] == 'branch')} of {count['branch']} branches",
        f"# CPU seconds: {chosen_cpu:.0f} of {full_cpu:.0f} in builds and runs",
        "# points that only random lines reach:",
    ]
    text += [f"#   {describe(point)} ({by_random[point]} of them)" for point in sorted(random_only)]
    text.append("#")
    text.append(f"# kind {'build':<16} {'test':<40} {'cpu s':>7}")
    for build in sorted(taken_builds, key=lambda b: -build_cost[b]):
        text.append(f"build  {build:<16} {'':<40} {build_cost[build]:>7.1f}")
    order = sorted(taken, key=lambda name: (build_of[name], -cost[name]))
    for name in order:
        text.append(f"test   {build_of[name]:<16} {name:<40} {cost[name]:>7.1f}")
    with open(args.output, "w", encoding="utf-8") as handle:
        handle.write("\n".join(text) + "\n")
    print("\n".join(text[:6]))
    print(f"cov_select: {len(taken)} tests in {len(taken_builds)} builds written to {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
