#!/usr/bin/env python3
# ============================================================================
# coverage.py : line, branch and cover-point coverage in Verilator
# ============================================================================

import argparse
import collections
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

TB_FLIST = "dv/tb/bkd_tb.f"
TB_TOP = "bkd_tb_top"
RTL_FLIST = "rtl/bkd_adapter.f"
VLT = "dv/cov/bkd_cov.vlt"
EXCLUDE = "dv/cov/exclusions.txt"
PLAN_POINTS = "dv/cov/plan_points.txt"
SELECTION = "dv/cov/selection.txt"
TARGET = 90.0
BUILD_JOBS = 2
# One compile of the top-level testbench peaks near 9 GB, most of it in the
# C++ job of the test tasks, so compiles run side by side only as far as the
# memory free at the start holds them. Three at once ran a 24 GB machine out
# of memory.
COMPILE_GB = 9


def compile_slots():
    try:
        with open("/proc/meminfo", encoding="utf-8") as meminfo:
            for line in meminfo:
                if line.startswith("MemAvailable:"):
                    return max(1, min(3, int(line.split()[1]) // (COMPILE_GB * 1024 * 1024)))
    except OSError:
        pass
    return 1


COMPILES = threading.BoundedSemaphore(compile_slots())
LONG_FLITS = 10000

# Tag of a test that places its event by the testbench's random draws and
# checks that it reached it. Verilator draws other random streams, so there
# it can miss the state and fail, and it is left out of coverage.
SIM_ONLY = "simonly"

# Tag of a test whose checker fires in Verilator and not in the simulator, in
# four or two states, with the cause not found. It is listed as a known issue
# and left out of coverage.
VERILATOR_FAILS = "vlfails"

# ----------------------------------------------------------------------------
# Builds and test selection
# ----------------------------------------------------------------------------
# A top-level test of the list runs when its parameters are exactly those of
# one build below, it is not marked known and it sends at most LONG_FLITS
# flits a stack. Every other top-level test is left out, because one more
# build costs about 5 CPU minutes and the builds below already take every
# value of STACKS, RDI_BYTES and MODULES, retry buffers of short and of tall
# macro tiles, and the short millisecond timers. No build at 512 bytes is
# taken, because the two 512-byte builds would add about 2,800 CPU seconds
# to a run that must fit the CI time (doc/known_issues.rst). The goodput
# runs send 32,000 flits a stack and take over 3 CPU minutes each in
# Verilator. Known failures end before Verilator writes its counts, so they
# would add nothing.
#
# Of these, make coverage runs only the builds and tests named in
# dv/cov/selection.txt, which scripts/cov_select.py chooses from the counts of
# each test in a run of all of them (make coverage-all).
BUILDS = (
    ("dual", "STACKS=2,RDI_BYTES=256,MODULES=1,RETRY_DEPTH=128"),
    ("single", "STACKS=1,RDI_BYTES=256,MODULES=1,RETRY_DEPTH=128"),
    ("w64", "STACKS=2,RDI_BYTES=64,MODULES=1,RETRY_DEPTH=128"),
    ("w128", "STACKS=2,RDI_BYTES=128,MODULES=1,RETRY_DEPTH=128"),
    ("quad", "STACKS=2,RDI_BYTES=256,MODULES=4,RETRY_DEPTH=128"),
    ("w64_m2", "STACKS=2,RDI_BYTES=64,MODULES=2,RETRY_DEPTH=128"),
    ("timers", "STACKS=2,RDI_BYTES=256,MODULES=1,RETRY_DEPTH=128,LCLK_KHZ=50"),
    ("d32", "STACKS=2,RDI_BYTES=256,MODULES=1,RETRY_DEPTH=32"),
)

# Unit testbench builds: name, file list, top and parameters. A unit build is
# listed only where its tests reach RTL points that the top-level builds
# leave. The retx unit tests at 256 bytes and 32 flits reach the Ack held
# before the transmit side runs, and its other four parameter sets add no
# point beyond that. All tests of a unit build run unless marked known.
UNIT_BUILDS = (
    ("unit_retx_w256_d32", "dv/unit/retx/bkd_retx_tb.f", "bkd_retx_tb",
     "RDI_BYTES=256,RETRY_DEPTH=32"),
)
ALL_BUILDS = tuple((name, TB_FLIST, TB_TOP, params) for name, params in BUILDS) + UNIT_BUILDS


def flits_of(test):
    for plusarg in test.plusargs:
        match = re.fullmatch(r"\+FLITS=(\d+)", plusarg)
        if match:
            return int(match.group(1))
    return 0


# Verilation runs on one core and the C++ compile on BUILD_JOBS, at most three
# compiles at a time, because gcc needs over 6 GB for the testbench top. The
# fast classes are split into eight groups, so that only the testbench top
# compiles alone (about 7 minutes); in one group the build took twice as long. Verilator's
# gate optimization is off, because it took 395 of the 440 s of verilation
# and leaves the same coverage points. C++ optimization is off, because the
# testbench top with its tests becomes one function of over 30 MB of C++,
# which gcc took over 20 minutes to compile at -Os.
VERILATOR = [
    "verilator", "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line",
    "--coverage-user", "-fno-gate", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--output-split",
    "20000", "--output-split-cfuncs", "20000", "--output-groups", "8", "-j", "1"
]
COMPILE = ["make", "OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]


def choose(tests):
    chosen = {entry[0]: [] for entry in ALL_BUILDS}
    build_of = {(flist, top, params): name for name, flist, top, params in ALL_BUILDS}
    left_out = []
    for test in tests:
        name = build_of.get((test.flist, test.top, ",".join(test.params)))
        if name is None:
            reason = "parameter set not built"
        elif test.known:
            reason = "known: " + test.known
        elif SIM_ONLY in test.tags:
            reason = "reaches its state only with the simulator's random streams"
        elif VERILATOR_FAILS in test.tags:
            reason = "a checker fires in Verilator only (doc/known_issues.rst)"
        elif flits_of(test) > LONG_FLITS:
            reason = f"more than {LONG_FLITS} flits a stack"
        else:
            chosen[name].append(test)
            continue
        # Only top-level tests are counted as left out
        if test.flist == TB_FLIST and test.top == TB_TOP:
            left_out.append((test, reason))
    return chosen, left_out


# ----------------------------------------------------------------------------
# Cores
# ----------------------------------------------------------------------------
class Cores:
    """Counts the cores in use, so that builds and runs together stay in JOBS."""

    def __init__(self, count):
        self.count = count
        self.free = count
        self.waiting = []
        self.runs = 0
        self.run_share = count % BUILD_JOBS if count > BUILD_JOBS else 0
        self.condition = threading.Condition()

    # Builds take cores in the order of their rank, the build with the most
    # tests first. While builds wait, runs keep only the cores that no whole
    # build step fits in, because the builds are the longest steps and their
    # tests wait on them.
    def take(self, wanted, rank=None):
        wanted = min(wanted, self.count)
        with self.condition:
            if rank is not None:
                self.waiting.append(rank)
                self.condition.wait_for(
                    lambda: self.free >= wanted and rank == min(self.waiting))
                self.waiting.remove(rank)
            else:
                self.condition.wait_for(lambda: self.free >= wanted and (
                    not self.waiting or self.runs < self.run_share))
                self.runs += 1
            self.free -= wanted
            self.condition.notify_all()
        return wanted

    def give(self, taken, build_step=False):
        with self.condition:
            self.free += taken
            if not build_step:
                self.runs -= 1
            self.condition.notify_all()


# ----------------------------------------------------------------------------
# Builds and runs
# ----------------------------------------------------------------------------
def execute(command, log, limit=None):
    """Run a command, return its exit code (None on time-out) and its CPU seconds."""
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT)
    timer = threading.Timer(limit, process.kill) if limit else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    expired = timer is not None and not timer.is_alive() and process.returncode < 0
    if timer:
        timer.cancel()
    return (None if expired else process.returncode), usage.ru_utime + usage.ru_stime


def build(name, rank, flist, top, params, out, extra, cores, reuse):
    mdir = os.path.join(out, "build", name)
    binary = os.path.join(mdir, f"V{top}")
    if reuse and os.path.exists(binary):
        return name, binary, 0.0, 0.0
    if os.path.isdir(mdir):
        shutil.rmtree(mdir)
    os.makedirs(mdir)
    start = time.time()
    verilate = VERILATOR + ["--top-module", top, "-Mdir", mdir, VLT] + extra + ["-f", flist]
    verilate += [f"-G{param}" for param in params.split(",")]
    with open(os.path.join(mdir, "build.log"), "w", encoding="utf-8") as log:
        log.write(" ".join(verilate) + "\n")
        log.flush()
        taken = cores.take(1, rank)
        try:
            code, cpu = execute(verilate, log)
        finally:
            cores.give(taken, build_step=True)
        if code == 0:
            COMPILES.acquire()
            taken = cores.take(BUILD_JOBS, rank)
            compile_step = COMPILE + ["-C", mdir, "-f", f"V{top}.mk", "-j", str(taken)]
            log.write(" ".join(compile_step) + "\n")
            log.flush()
            try:
                code, compile_cpu = execute(compile_step, log)
            finally:
                cores.give(taken, build_step=True)
                COMPILES.release()
            cpu += compile_cpu
    ok = code == 0 and os.path.exists(binary)
    return name, binary if ok else None, time.time() - start, cpu


def run(test, binary, out, cores):
    directory = os.path.join(out, "run", test.name)
    os.makedirs(directory, exist_ok=True)
    data = os.path.join(directory, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)
    command = [binary] + test.plusargs + [
        f"+SEED={test.seed}", f"+verilator+seed+{test.seed}",
        f"+verilator+coverage+file+{data}"
    ]
    taken = cores.take(1)
    start = time.time()
    try:
        with open(os.path.join(directory, "sim.log"), "w", encoding="utf-8") as log:
            code, cpu = execute(command, log, test.limit)
    finally:
        cores.give(taken)
    seconds = time.time() - start
    with open(os.path.join(directory, "sim.log"), encoding="utf-8", errors="replace") as log:
        text = log.read()
    if code is None:
        outcome = "timeout"
    elif f"{run_tests.FAIL_PREFIX} {test.name}" in text:
        outcome = "fail"
    elif code == 0 and f"{run_tests.PASS_LINE} {test.name}" in text:
        outcome = "pass"
    else:
        outcome = f"error {code}"
    return test, outcome, data if os.path.exists(data) else None, seconds, cpu


def expected_seconds(out):
    """Run times of the last run, to start the longest tests first."""
    times = {}
    path = os.path.join(out, "times.txt")
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                words = line.split()
                if len(words) == 2 and re.fullmatch(r"\d+(\.\d+)?", words[1]):
                    times[words[0]] = float(words[1])
    return times


def read_selection(path):
    """Builds and tests of the committed choice, with their measured CPU seconds."""
    builds = {}
    tests = {}
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#")[0].strip()
            if not line:
                continue
            words = line.split()
            if words[0] == "build" and len(words) == 3:
                builds[words[1]] = float(words[2])
            elif words[0] == "test" and len(words) == 4:
                tests[words[2]] = (words[1], float(words[3]))
            else:
                raise ValueError(f"{path}:{number}: expected 'build NAME CPU' or "
                                 "'test BUILD NAME CPU'")
    return builds, tests


def apply_selection(chosen, builds, tests, problems):
    """Keep the chosen builds and tests, and name every entry that no longer matches."""
    kept = {}
    found = set()
    for build, group in chosen.items():
        if build not in builds:
            continue
        kept[build] = [test for test in group if tests.get(test.name, ("",))[0] == build]
        found.update(test.name for test in kept[build])
    for build in builds:
        if build not in chosen:
            problems.append(f"selected build {build} is not a coverage build")
        elif not kept.get(build):
            problems.append(f"selected build {build} has no selected test")
    for name in sorted(set(tests) - found):
        problems.append(f"selected test {name} is not a coverage test of build {tests[name][0]}")
    return kept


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
    covers = {}
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"cover\s+(\w+\.\w+)\s+(\S.{9,})", line)
            if match:
                covers[match.group(1)] = match.group(2)
                continue
            match = re.fullmatch(r"(rtl/\S+):(\d+)(?:-(\d+))?\s+(\S.{9,})", line)
            if not match:
                raise ValueError(f"{path}:{number}: expected rtl/FILE:LINE[-LINE] REASON "
                                 "or cover CHECKER.PROPERTY REASON")
            first = int(match.group(2))
            rules.append([match.group(1), first, int(match.group(3) or first), match.group(4), 0])
    return rules, covers


def excluded(rules, name, span):
    lines = set(lines_of(span))
    for rule in rules:
        if name == rule[0] and lines <= set(range(rule[1], rule[2] + 1)):
            rule[4] += 1
            return True
    return False


def rtl_units():
    units = set()
    with open(RTL_FLIST, encoding="utf-8") as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if line.startswith("rtl/") and line.endswith(".v"):
                units.add(unit_of(line))
    return units


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, count):
    return 100.0 * hit / count if count else 0.0


def report(points, rules, cover_rules, plan, out, notes):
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
        if kind == "v_line":
            for line in lines_of(span):
                lines[name][line] = lines[name].get(line, 0) + count
        else:
            branches[name][0] += 1
            branches[name][1] += count > 0

    text = list(notes)
    text.append("")
    text.append(f"{'file':<36} {'lines':>6} {'hit':>6} {'line %':>7} "
                f"{'branches':>9} {'hit':>6} {'branch %':>9}")
    total = [0, 0, 0, 0]
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for name in sorted(set(lines) | set(branches)):
        row = [len(lines[name]), sum(1 for count in lines[name].values() if count > 0),
               branches[name][0], branches[name][1]]
        total = [a + b for a, b in zip(total, row)]
        units[unit_of(name)] = [a + b for a, b in zip(units[unit_of(name)], row)]
        text.append(f"{name:<36} {row[0]:>6} {row[1]:>6} {percent(row[1], row[0]):>7.1f} "
                    f"{row[2]:>9} {row[3]:>6} {percent(row[3], row[2]):>9.1f}")
    line_pct = percent(total[1], total[0])
    branch_pct = percent(total[3], total[2])
    text.append(f"{'all':<36} {total[0]:>6} {total[1]:>6} {line_pct:>7.1f} "
                f"{total[2]:>9} {total[3]:>6} {branch_pct:>9.1f}")
    text.append(f"points excluded: {skipped} ({len(rules)} rules)")

    text.append("")
    text.append(f"{'unit':<36} {'lines':>6} {'hit':>6} {'line %':>7} "
                f"{'branches':>9} {'hit':>6} {'branch %':>9}")
    for unit, row in sorted(units.items()):
        text.append(f"{unit:<36} {row[0]:>6} {row[1]:>6} {percent(row[1], row[0]):>7.1f} "
                    f"{row[2]:>9} {row[3]:>6} {percent(row[3], row[2]):>9.1f}")

    text.append("")
    missing = sorted(label for label, count in covers.items() if count == 0)
    absent = sorted(label for label in plan if label not in covers)
    text.append("cover points not hit:")
    for label in missing:
        if label in cover_rules:
            text.append(f"  {label} (excluded: {cover_rules[label]})")
        else:
            text.append(f"  {label}{'' if label in plan else ' (not in the plan)'}")
    text.append("plan cover points without a property in the builds:")
    text.extend(f"  {label}" for label in absent)
    text.append(f"cover points: {len(covers) - len(missing)} of {len(covers)} hit")

    with open(os.path.join(out, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(text) + "\n")
    print("\n".join(text))
    seen_units = {unit for unit, row in units.items() if row[0] or row[2]}
    missing = [label for label in missing if label in plan and label not in cover_rules]
    return line_pct, branch_pct, missing, absent, seen_units, covers


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point coverage.")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--name", default="", help="run only these tests (the check then fails)")
    parser.add_argument("--limit", type=int, default=600)
    parser.add_argument("--vflags", default="", help="further Verilator options")
    parser.add_argument("--builds", default="", help="only these builds (the check then fails)")
    parser.add_argument("--reuse", action="store_true",
                        help="keep binaries of an earlier run (the check then fails)")
    parser.add_argument("--report-only", action="store_true",
                        help="merge the data of an earlier run without building or running")
    parser.add_argument("--selection", default=SELECTION,
                        help="builds and tests to run, from scripts/cov_select.py")
    parser.add_argument("--all", action="store_true",
                        help="run every coverage test, as scripts/cov_select.py needs")
    args = parser.parse_args()
    started = time.time()

    for program in ("verilator", "verilator_coverage", "make"):
        if shutil.which(program) is None:
            print(f"coverage: {program} not found")
            print("coverage: FAIL")
            return 1

    tests, errors = run_tests.parse_list(args.list, args.limit)
    if errors:
        print("\n".join(errors))
        return 1
    chosen, left_out = choose(tests)
    problems = []
    selected = {}
    if not args.all and not os.path.exists(args.selection):
        print(f"coverage: {args.selection} not found, so every coverage test runs")
        args.all = True
    if not args.all:
        try:
            build_times, selected = read_selection(args.selection)
        except (OSError, ValueError) as error:
            print(f"coverage: {error}")
            print("coverage: FAIL")
            return 1
        eligible = sum(len(group) for group in chosen.values())
        chosen = apply_selection(chosen, build_times, selected, problems)
        skipped = eligible - sum(len(group) for group in chosen.values())
    if args.name:
        chosen = {name: run_tests.select(group, args.name, "") for name, group in chosen.items()}
    if args.builds:
        chosen = {name: group for name, group in chosen.items() if name in args.builds.split(",")}
    chosen = {name: group for name, group in chosen.items() if group}
    if not chosen:
        print("coverage: no tests selected")
        return 1
    os.makedirs(args.out, exist_ok=True)
    count = sum(len(group) for group in chosen.values())
    print(f"coverage: {count} tests in {len(chosen)} builds, {len(left_out)} top-level "
          f"tests left out")
    if not args.all:
        print(f"coverage: {skipped} further tests of the builds left out by {args.selection}")

    if args.name:
        problems.append("a subset of the tests was run")
    if args.vflags:
        problems.append(f"built with further options {args.vflags}")
    if args.builds:
        problems.append("a subset of the builds was run")
    if args.reuse:
        problems.append("binaries of an earlier run may have been used")
    for name, _, top, params in ALL_BUILDS:
        if name not in chosen and not args.name and not args.builds and args.all:
            problems.append(f"build {name} ({top}, {params}) has no test")

    data_files = []
    times = {}
    cpu_total = 0.0
    if args.report_only:
        problems.append("report of an earlier run")
        for group in chosen.values():
            for test in group:
                data = os.path.join(args.out, "run", test.name, "coverage.dat")
                if os.path.exists(data):
                    data_files.append(data)
                else:
                    problems.append(f"{test.name} has no coverage data")
    else:
        cores = Cores(max(1, args.jobs))
        previous = expected_seconds(args.out)
        for name, (_, cpu) in selected.items():
            previous.setdefault(name, cpu)
        build_of = {entry[0]: entry[1:] for entry in ALL_BUILDS}
        # Unit builds compile last, because their tests take under a second
        units = {entry[0] for entry in UNIT_BUILDS}
        order = sorted(chosen,
                       key=lambda name: (name in units,
                                         -sum(previous.get(t.name, 60) for t in chosen[name])))
        workers = len(order) + max(1, args.jobs)
        with concurrent.futures.ThreadPoolExecutor(workers) as pool:
            builds = [pool.submit(build, name, rank, *build_of[name], args.out,
                                  args.vflags.split(), cores, args.reuse)
                      for rank, name in enumerate(order)]
            runs = []
            for future in concurrent.futures.as_completed(builds):
                name, binary, seconds, cpu = future.result()
                print(f"coverage: build {name:<30} {'done' if binary else 'FAILED':<8} "
                      f"{seconds:6.0f} s {cpu:6.0f} s CPU")
                times[f"build:{name}"] = cpu
                cpu_total += cpu
                if binary is None:
                    problems.append(f"build {name} failed, see {args.out}/build/{name}/build.log")
                    continue
                group = sorted(chosen[name], key=lambda t: -previous.get(t.name, 60))
                runs += [pool.submit(run, test, binary, args.out, cores) for test in group]
            for future in concurrent.futures.as_completed(runs):
                test, outcome, data, seconds, cpu = future.result()
                times[test.name] = cpu
                cpu_total += cpu
                print(f"coverage: {test.name:<38} {outcome:<8} {seconds:6.0f} s {cpu:6.0f} s CPU")
                if outcome != "pass":
                    problems.append(f"{test.name} {outcome}, see {args.out}/run/{test.name}")
                if data is None:
                    problems.append(f"{test.name} wrote no coverage data")
                else:
                    data_files.append(data)
        with open(os.path.join(args.out, "times.txt"), "w", encoding="utf-8") as handle:
            handle.writelines(f"{name} {seconds:.1f}\n" for name, seconds in sorted(times.items()))

    # Merge
    merged = os.path.join(args.out, "merged.dat")
    points = collections.Counter()
    if data_files and shutil.which("verilator_coverage") is None:
        problems.append("verilator_coverage not found")
    elif data_files:
        result = subprocess.run(["verilator_coverage", "--write", merged] + sorted(data_files),
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                check=False)
        if result.returncode != 0 or not os.path.exists(merged):
            problems.append("verilator_coverage could not merge the data: " +
                            result.stdout.strip()[-300:])
        else:
            try:
                read_points(merged, points)
            except ValueError as error:
                problems.append(str(error))

    try:
        rules, cover_rules = read_exclusions(EXCLUDE)
        with open(PLAN_POINTS, encoding="utf-8") as handle:
            plan = [line.split()[0] for line in handle
                    if line.strip() and not line.startswith("#")]
    except (OSError, ValueError) as error:
        print(f"coverage: {error}")
        return 1

    built = [f"{name} ({params})" for name, _, _, params in ALL_BUILDS if name in chosen]
    notes = [f"builds: {', '.join(built)}",
             f"tests run: {count}" + ("" if args.all else f", chosen by {args.selection}"),
             "top-level tests left out:"]
    reasons = collections.Counter(reason if not reason.startswith("known") else "known"
                                  for _, reason in left_out)
    notes += [f"  {number:>4} {reason}" for reason, number in sorted(reasons.items())]
    line_pct, branch_pct, missing, absent, seen_units, properties = report(
        points, rules, cover_rules, plan, args.out, notes)

    # Verdict
    for unit in sorted(rtl_units() - seen_units):
        problems.append(f"no coverage points for unit {unit}")
    for rule in rules:
        if rule[4] == 0:
            problems.append(f"exclusion {rule[0]}:{rule[1]}-{rule[2]} matches no point")
    for label in sorted(cover_rules):
        if label not in properties:
            problems.append(f"exclusion of cover point {label} matches no property")
        elif properties[label] > 0:
            problems.append(f"excluded cover point {label} was hit")
    if line_pct < TARGET or branch_pct < TARGET:
        problems.append(f"lines {line_pct:.1f}% and branches {branch_pct:.1f}%, "
                        f"target {TARGET:.0f}%")
    if missing:
        problems.append(f"{len(missing)} plan cover points not hit")
    if absent:
        problems.append(f"{len(absent)} plan cover points have no property")
    for problem in problems:
        print(f"coverage: {problem}")
    print(f"coverage: {time.time() - started:.0f} s wall, {cpu_total:.0f} s CPU in builds and runs")
    print("coverage: " + ("FAIL" if problems else "PASS"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
