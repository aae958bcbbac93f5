#!/usr/bin/env python3
# ============================================================================
# run_tests.py : parallel regression runner for dv/tests.list
# ============================================================================

import argparse
import concurrent.futures
import dataclasses
import fnmatch
import os
import re
import subprocess
import sys
import time

PASS_LINE = "BKD_TEST PASS"
FAIL_PREFIX = "BKD_TEST FAIL"


# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------
@dataclasses.dataclass
class Test:
    name: str
    flist: str
    top: str
    tags: list
    params: list
    plusargs: list
    seed: str
    limit: int
    known: str


def split_list(field):
    return [] if field == "-" else [item for item in field.split(",") if item]


def parse_list(path, default_limit):
    tests = []
    errors = []
    names = set()
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            where = f"{path}:{number}"
            known = None
            if "known:" in line:
                line, known = line.split("known:", 1)
                known = known.strip()
                if not known:
                    errors.append(f"{where}: known: needs a reason")
                    continue
            words = line.split()
            if len(words) < 7:
                errors.append(f"{where}: expected 7 fields, found {len(words)}")
                continue
            name, flist, top, tags, params, plusargs, seed = words[:7]
            limit = default_limit
            extra = words[7:]
            for word in extra:
                match = re.fullmatch(r"limit=(\d+)", word)
                if match:
                    limit = int(match.group(1))
                else:
                    errors.append(f"{where}: unexpected field '{word}'")
            if not re.fullmatch(r"[A-Za-z0-9_]+", name):
                errors.append(f"{where}: bad test name '{name}'")
            if name in names:
                errors.append(f"{where}: test '{name}' listed twice")
            names.add(name)
            if not re.fullmatch(r"\d+", seed):
                errors.append(f"{where}: seed must be a number, not '{seed}'")
            param_list = split_list(params)
            for param in param_list:
                if not re.fullmatch(r"[A-Za-z_][A-Za-z0-9_]*=\S+", param):
                    errors.append(f"{where}: bad parameter '{param}'")
            plusarg_list = split_list(plusargs)
            for plusarg in plusarg_list:
                if not plusarg.startswith("+"):
                    errors.append(f"{where}: plusarg '{plusarg}' must start with +")
            tests.append(
                Test(name, flist, top, split_list(tags), param_list, plusarg_list,
                     seed, limit, known))
    return tests, errors


def select(tests, names, tags):
    chosen = tests
    if names:
        patterns = names.split(",")
        chosen = [t for t in chosen if any(fnmatch.fnmatchcase(t.name, p) for p in patterns)]
    if tags:
        wanted = set(tags.split(","))
        chosen = [t for t in chosen if wanted & set(t.tags)]
    return chosen


# ----------------------------------------------------------------------------
# One test
# ----------------------------------------------------------------------------
def judge(test, directory):
    """Return (verdict, detail); verdict is pass, fail, nobuild, timeout or error."""
    try:
        with open(os.path.join(directory, "outcome"), encoding="utf-8") as handle:
            outcome = handle.read().split()
    except OSError:
        return "error", "no outcome written"
    if not outcome:
        return "error", "empty outcome"
    if outcome[0] == "nobuild":
        return "nobuild", "did not build"
    if outcome[0] == "timeout":
        return "timeout", f"wall-clock limit of {test.limit} s reached"
    if outcome[0] == "fault":
        return "error", "simulator stopped on a design fault, see sim.log"
    if outcome[0] != "ran":
        return "error", "simulator ended abnormally (" + " ".join(outcome) + ")"

    exit_code = int(outcome[1])
    passed_line = False
    fail_lines = []
    with open(os.path.join(directory, "sim.log"), encoding="utf-8", errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith(FAIL_PREFIX):
                fail_lines.append(line)
            elif line.strip() == f"{PASS_LINE} {test.name}":
                passed_line = True
    if fail_lines:
        return "fail", fail_lines[0]
    if exit_code != 0:
        return "fail", f"simulator exit code {exit_code}"
    if not passed_line:
        return "fail", f"no '{PASS_LINE} {test.name}' line"
    return "pass", ""


def run_one(test, args):
    directory = os.path.join(args.out, test.name)
    os.makedirs(directory, exist_ok=True)
    command = [args.sim, directory, test.flist, test.top, test.seed, str(test.limit)]
    command += test.params + test.plusargs + [f"+SEED={test.seed}"]
    with open(os.path.join(directory, "command"), "w", encoding="utf-8") as handle:
        handle.write(" ".join(command) + "\n")
    start = time.monotonic()
    code, output, cpu = run_timed(command, args.root)
    seconds = time.monotonic() - start
    if code != 0:
        return test, "error", output.strip() or f"runner exit code {code}", seconds, cpu
    verdict, detail = judge(test, directory)
    return test, verdict, detail, seconds, cpu


def run_timed(command, root):
    """Run a command, return its exit code, its output and the CPU seconds of its process tree."""
    process = subprocess.Popen(command, cwd=root, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True)
    output = process.stdout.read()
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    process.stdout.close()
    return process.returncode, output, usage.ru_utime + usage.ru_stime


# ----------------------------------------------------------------------------
# Order
# ----------------------------------------------------------------------------
# Longest first, from the processor times of dv/times.tsv. A test missing from
# the table is placed by its wall-clock limit, which is the larger for the
# longer tests.
def measured_seconds(path):
    times = {}
    if not os.path.exists(path):
        return times
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if len(words) == 3 and words[0] == "test" and re.fullmatch(r"\d+(\.\d+)?", words[2]):
                times[words[1]] = float(words[2])
    return times


def longest_first(tests, times):
    return sorted(tests, key=lambda test: -times.get(test.name, test.limit / 10.0))


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Run the tests of a test list in parallel.")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--root", default=".")
    parser.add_argument("--sim", required=True, help="simulator wrapper")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--limit", type=int, default=300, help="default wall-clock limit in s")
    parser.add_argument("--name", default="", help="comma-separated names or patterns")
    parser.add_argument("--tags", default="", help="comma-separated tags, any of them")
    parser.add_argument("--times", default="dv/times.tsv", help="measured processor times")
    parser.add_argument("--tier", default="", help="run only lines with this tag, when no "
                        "name or tags are given")
    args = parser.parse_args()

    args.root = os.path.abspath(args.root)
    args.out = os.path.abspath(args.out)
    args.sim = os.path.abspath(os.path.join(args.root, args.sim))
    list_path = os.path.join(args.root, args.list)

    tests, errors = parse_list(list_path, args.limit)
    if errors:
        for error in errors:
            print(error)
        print("0 passed, 1 failed")
        return 1
    tier = args.tier if not args.name and not args.tags else ""
    chosen = select(tests, args.name, args.tags or tier)
    if not tests:
        print(f"{args.list} lists no test")
        print("0 passed, 1 failed")
        return 1
    if not chosen:
        print(f"no test in {args.list} matches name '{args.name}' tags '{args.tags}'")
        print("0 passed, 1 failed")
        return 1

    os.makedirs(args.out, exist_ok=True)
    chosen = longest_first(chosen, measured_seconds(os.path.join(args.root, args.times)))
    results = []
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, test, args) for test in chosen]
        for future in concurrent.futures.as_completed(futures):
            test, verdict, detail, seconds, cpu = future.result()
            results.append((test, verdict, detail, seconds, cpu))
            label = verdict.upper()
            if test.known:
                label = "KNOWN-" + label
            text = f"{label:14s} {test.name:32s} {seconds:7.1f} s"
            if detail:
                text += f"  {detail}"
            print(text, flush=True)

    # Summary
    results.sort(key=lambda item: item[0].name)
    with open(os.path.join(args.out, "results.tsv"), "w", encoding="utf-8") as handle:
        handle.write("name\tverdict\tknown\tseconds\tdetail\tcpu\n")
        for test, verdict, detail, seconds, cpu in results:
            handle.write(f"{test.name}\t{verdict}\t{'yes' if test.known else 'no'}\t"
                         f"{seconds:.1f}\t{detail}\t{cpu:.1f}\n")

    passed = sum(1 for t, v, *_ in results if v == "pass")
    failed = sum(1 for t, v, *_ in results if v != "pass" and not t.known)
    known_failing = [t for t, v, *_ in results if v != "pass" and t.known]
    known_passing = [t for t, v, *_ in results if v == "pass" and t.known]

    for test in known_failing:
        print(f"known failure: {test.name} ({test.known})")
    for test in known_passing:
        print(f"known failure now passes: {test.name}, take 'known:' off its line")
    print(f"{len(known_failing)} known failures, {len(known_passing)} known now passing")
    cpu_total = sum(cpu for *_, cpu in results)
    print(f"{time.monotonic() - started:.0f} s wall, {cpu_total:.0f} s CPU in {len(results)} tests")
    print(f"{passed} passed, {failed} failed")
    if tier:
        print(f"{len(results)} of {len(tests)} lines of {args.list} ran (tier {tier}), "
              "the full list is make regress")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
