#!/usr/bin/env python3
# ============================================================================
# coverage.py : line, branch and cover-point coverage in Verilator
# ============================================================================

import argparse
import collections
import concurrent.futures
import hashlib
import os
import re
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

TB_FLIST = "dv/tb/bkd_tb.f"
TB_TOP = "bkd_tb_top"
VLT = "dv/cov/bkd_cov.vlt"
EXCLUDE = "dv/cov/exclusions.txt"
PLAN_POINTS = "dv/cov/plan_points.txt"
TARGET = 90.0

# Optimization is off, because the testbench top with its tests becomes one
# C++ file of over 20 MB, which gcc took over 20 minutes to compile at -Os
VERILATOR = [
    "verilator", "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", TB_TOP,
    "--output-split", "20000", "--output-split-cfuncs", "20000",
    "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
]


# ----------------------------------------------------------------------------
# Builds and runs
# ----------------------------------------------------------------------------
def build(params, out, extra):
    tag = hashlib.sha1(",".join(params).encode()).hexdigest()[:10]
    mdir = os.path.join(out, "build", tag)
    os.makedirs(mdir, exist_ok=True)
    command = VERILATOR + ["-Mdir", mdir, "-j", "4", VLT] + extra + ["-f", TB_FLIST]
    command += [f"-G{param}" for param in params]
    with open(os.path.join(mdir, "build.log"), "w", encoding="utf-8") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, check=False)
    binary = os.path.join(mdir, f"V{TB_TOP}")
    return tag, binary if result.returncode == 0 and os.path.exists(binary) else None


def run(test, binary, out):
    directory = os.path.join(out, "run", test.name)
    os.makedirs(directory, exist_ok=True)
    data = os.path.join(directory, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)
    command = [binary] + test.plusargs + [
        f"+verilator+seed+{test.seed}", f"+verilator+coverage+file+{data}"
    ]
    start = time.time()
    with open(os.path.join(directory, "sim.log"), "w", encoding="utf-8") as log:
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=test.limit, check=False)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
    text = open(os.path.join(directory, "sim.log"), encoding="utf-8", errors="replace").read()
    if code is None:
        outcome = "timeout"
    elif f"{run_tests.FAIL_PREFIX} {test.name}" in text:
        outcome = "fail"
    elif code == 0 and f"{run_tests.PASS_LINE} {test.name}" in text:
        outcome = "pass"
    else:
        outcome = f"error {code}"
    return test, outcome, data if os.path.exists(data) else None, time.time() - start


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------
FIELD = re.compile(r"\x01([A-Za-z]+)\x02([^\x01]*)")


def read_points(path, points):
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\s*", line)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = dict(FIELD.findall(match.group(1)))
            kind = fields.get("page", "").split("/")[0]
            if kind not in ("v_line", "v_branch", "v_user") or "f" not in fields:
                raise ValueError(f"{path}:{number}: unknown point {kind or 'without page'}")
            if not re.fullmatch(r"\d+(-\d+)?(,\d+(-\d+)?)*", fields.get("S", fields.get("l", ""))):
                raise ValueError(f"{path}:{number}: unparsed line span")
            label = ""
            if kind == "v_user":
                # Verilator names a module specialized by its parameters
                # MODULE__S<n>, so the builds' points of one property merge
                module = re.sub(r"__.*$", "", fields["page"].split("/")[-1])
                label = module + "." + fields.get("o", "")
            key = (kind, fields["f"], fields.get("l"), fields.get("n"), fields.get("o"),
                   fields.get("S", fields.get("l")), label)
            points[key] += int(match.group(2))


def lines_of(span):
    lines = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def read_exclusions(path):
    rules = []
    if not os.path.exists(path):
        return rules
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?\s+(.+)", line)
            if not match:
                raise ValueError(f"{path}:{number}: expected FILE:LINE[-LINE] REASON")
            first = int(match.group(2))
            rules.append((match.group(1), first, int(match.group(3) or first), match.group(4)))
    return rules


def excluded(rules, name, span):
    return any(name == rule[0] and set(lines_of(span)) <= set(range(rule[1], rule[2] + 1))
               for rule in rules)


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else "top"


def report(points, rules, plan, out):
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    covers = {}
    skipped = 0
    for (kind, name, _, _, _, span, label), count in points.items():
        if kind == "v_user":
            if name.startswith("dv/checkers/"):
                covers[label] = covers.get(label, 0) + count
            continue
        if not name.startswith("rtl/"):
            continue
        if excluded(rules, name, span):
            skipped += 1
            continue
        unit = unit_of(name)
        if kind == "v_line":
            for line in lines_of(span):
                key = (name, line)
                lines[unit][key] = lines[unit].get(key, 0) + count
        else:
            branches[unit][0] += 1
            branches[unit][1] += count > 0

    text = []
    text.append(f"{'unit':<10} {'lines':>7} {'hit':>7} {'line %':>7} "
                f"{'branches':>9} {'hit':>7} {'branch %':>8}")
    total = [0, 0, 0, 0]
    for unit in sorted(set(lines) | set(branches)):
        line_count = len(lines[unit])
        line_hit = sum(1 for count in lines[unit].values() if count > 0)
        branch_count, branch_hit = branches[unit]
        total = [total[0] + line_count, total[1] + line_hit,
                 total[2] + branch_count, total[3] + branch_hit]
        text.append(f"{unit:<10} {line_count:>7} {line_hit:>7} "
                    f"{100.0 * line_hit / max(line_count, 1):>7.1f} {branch_count:>9} "
                    f"{branch_hit:>7} {100.0 * branch_hit / max(branch_count, 1):>8.1f}")
    line_pct = 100.0 * total[1] / max(total[0], 1)
    branch_pct = 100.0 * total[3] / max(total[2], 1)
    text.append(f"{'all':<10} {total[0]:>7} {total[1]:>7} {line_pct:>7.1f} {total[2]:>9} "
                f"{total[3]:>7} {branch_pct:>8.1f}")
    text.append(f"points excluded: {skipped} ({len(rules)} rules)")

    text.append("")
    text.append("cover points not hit:")
    missing = sorted(label for label, count in covers.items() if count == 0)
    text.extend(f"  {label}" for label in missing)
    absent = sorted(label for label in plan if label not in covers)
    text.append("plan cover points without a property in the build:")
    text.extend(f"  {label}" for label in absent)
    text.append(f"cover points: {len(covers) - len(missing)} of {len(covers)} hit")

    with open(os.path.join(out, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(text) + "\n")
    print("\n".join(text))
    return line_pct, branch_pct, missing, absent, total[0] > 0 and total[2] > 0


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--name", default="")
    parser.add_argument("--limit", type=int, default=600)
    parser.add_argument("--vflags", default="", help="further Verilator options")
    parser.add_argument("--report-only", action="store_true",
                        help="merge the data of an earlier run without building or running")
    args = parser.parse_args()

    tests, errors = run_tests.parse_list(args.list, args.limit)
    if errors:
        print("\n".join(errors))
        return 1
    tests = [t for t in tests if t.flist == TB_FLIST and t.top == TB_TOP]
    tests = run_tests.select(tests, args.name, "")
    if not tests:
        print("coverage: no top-level tests selected")
        return 1
    os.makedirs(args.out, exist_ok=True)

    groups = collections.defaultdict(list)
    for test in tests:
        groups[tuple(test.params)].append(test)
    print(f"coverage: {len(tests)} tests in {len(groups)} builds")

    problems = []
    points = collections.Counter()
    if args.report_only:
        problems.append("report of an earlier run")
        for test in tests:
            data = os.path.join(args.out, "run", test.name, "coverage.dat")
            if not os.path.exists(data):
                problems.append(f"{test.name} has no coverage data")
                continue
            try:
                read_points(data, points)
            except ValueError as error:
                problems.append(str(error))
        groups = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs // 2)) as builders, \
            concurrent.futures.ThreadPoolExecutor(args.jobs) as runners:
        built = {
            builders.submit(build, list(params), args.out, args.vflags.split()): params
            for params in groups
        }
        runs = []
        for future in concurrent.futures.as_completed(built):
            params = built[future]
            tag, binary = future.result()
            if binary is None:
                problems.append(f"build {tag} ({','.join(params)}) failed")
                print(f"coverage: build {tag} failed, see {args.out}/build/{tag}/build.log")
                continue
            runs += [runners.submit(run, test, binary, args.out) for test in groups[params]]
        for future in concurrent.futures.as_completed(runs):
            test, outcome, data, seconds = future.result()
            note = f" (known: {test.known})" if test.known else ""
            print(f"coverage: {test.name:<36} {outcome:<8} {seconds:6.0f} s{note}")
            if outcome != "pass" and not test.known:
                problems.append(f"{test.name} {outcome}")
            if data is None:
                problems.append(f"{test.name} wrote no coverage data")
                continue
            try:
                read_points(data, points)
            except ValueError as error:
                problems.append(str(error))

    try:
        rules = read_exclusions(EXCLUDE)
        plan = [line.split()[0] for line in open(PLAN_POINTS, encoding="utf-8")
                if line.strip() and not line.startswith("#")]
    except (OSError, ValueError) as error:
        print(f"coverage: {error}")
        return 1

    line_pct, branch_pct, missing, absent, complete = report(points, rules, plan, args.out)
    if not complete:
        problems.append("no RTL lines or branches in the data")
    if line_pct < TARGET or branch_pct < TARGET:
        problems.append(f"lines {line_pct:.1f}% and branches {branch_pct:.1f}%, "
                        f"target {TARGET:.0f}%")
    if missing:
        problems.append(f"{len(missing)} cover points not hit")
    if absent:
        problems.append(f"{len(absent)} plan cover points have no property")
    if args.name:
        problems.append("a subset of the tests was run")
    if args.vflags:
        problems.append(f"built with further options {args.vflags}")
    for problem in problems:
        print(f"coverage: {problem}")
    print("coverage: " + ("FAIL" if problems else "PASS"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
