#!/usr/bin/env python3
import argparse
import os
import re
import statistics
import sys
import time

from jobslots import Pool, Slots, read_expected, run as run_measured, write_measured, write_total

TIME_LIMIT = 3600
TESTS = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "dv", "tests")
AREA_FILE = re.compile(r"^cv_tests_(\w+)\.svh$")
TEST_LINE = re.compile(r"^TEST (\S+) seed=(\d+) (PASS|FAIL)(.*)$")
SUMMARY_LINES = ("EGRESS-LATENCY", "RECOVERY-CYCLES", "CLASSIFICATION")


def read_list(path):
    tests = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line, _, comment = raw.partition("#")
            words = line.split()
            if not words:
                continue
            if len(words) < 2 or not words[1].isdigit():
                sys.exit(f"{path}:{number}: expected 'name seed [plusargs...]'")
            known = comment.strip()
            known = known[len("known-issue:"):].strip() if known.startswith("known-issue:") else None
            tests.append({"name": words[0], "seed": words[1], "args": words[2:], "known": known})
    return tests


def area_of(name):
    """The test area whose dispatch task names the test, or None unless exactly one does."""
    areas = [AREA_FILE.match(file).group(1) for file in sorted(os.listdir(TESTS))
             if AREA_FILE.match(file) and re.search(rf'"{re.escape(name)}"\s*(,\s*"\w+"\s*)*:',
                                                    open(os.path.join(TESTS, file)).read())]
    return areas[0] if len(areas) == 1 else None


def run_sim(binary, test, extra_args):
    command = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{test['seed']}",
               f"+test={test['name']}", f"+seed={test['seed']}"] + test["args"] + extra_args
    result, cpu, _ = run_measured(command, timeout=TIME_LIMIT)
    if result is None:
        return "FAIL", f"wall-clock limit of {TIME_LIMIT} s", "", cpu
    verdicts = [m for m in map(TEST_LINE.match, result.stdout.splitlines()) if m]
    extra = "".join(f" {line}" for line in result.stdout.splitlines()
                    if line.startswith(SUMMARY_LINES))
    if len(verdicts) != 1:
        return "FAIL", f"{len(verdicts)} TEST lines, exit code {result.returncode}", extra, cpu
    match = verdicts[0]
    if match.group(1) != test["name"] or match.group(2) != test["seed"]:
        return "FAIL", f"TEST line names {match.group(1)} seed={match.group(2)}", extra, cpu
    if match.group(3) == "PASS" and result.returncode != 0:
        return "FAIL", f"PASS line but exit code {result.returncode}", extra, cpu
    return match.group(3), match.group(4).strip(), extra, cpu


def run_selftest(executable, extra_args):
    try:
        result, cpu, _ = run_measured([executable] + extra_args, timeout=TIME_LIMIT)
    except OSError as error:
        return "FAIL", str(error), "", 0.0
    if result is None:
        return "FAIL", f"wall-clock limit of {TIME_LIMIT} s", "", cpu
    if result.returncode != 0:
        return "FAIL", f"exit code {result.returncode}", "", cpu
    counts = re.findall(r"^(\d+) passed, (\d+) failed$", result.stdout, re.MULTILINE)
    if not counts:
        return "FAIL", "no 'N passed, N failed' line", "", cpu
    passed, failed = map(int, counts[-1])
    if failed or not passed:
        return "FAIL", f"{passed} passed, {failed} failed", "", cpu
    return "PASS", f"{passed} checks", "", cpu


MEASURED = "cpu-tests.tsv"


def job_key(job):
    label, test, target, _, suite = job
    if test is None:
        return f"self-tests/{os.path.basename(target or label)}"
    return f"{suite}/{test['name']}/{test['seed']}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", action="append", default=[])
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--coverage", metavar="DIR",
                        help="write one Verilator coverage file per run into DIR")
    parser.add_argument("--plain-suite", action="append", default=[],
                        help="a suite whose binary holds no RTL and writes no coverage file")
    parser.add_argument("--split-suite", action="append", default=[], metavar="COV:PLAIN:LIST",
                        help="the first run of each test name on the coverage build COV, the "
                        "other seeds on the build PLAIN without counters, which runs faster")
    parser.add_argument("--long-suite", action="append", default=[], metavar="PLAIN:LIST",
                        help="long runs on a build without counters")
    parser.add_argument("--early-suite", action="append", default=[], metavar="BIN:LIST",
                        help="a long suite that counts coverage")
    parser.add_argument("--area-build", action="append", default=[], metavar="AREA=BINARY",
                        help="run the long runs of the test area AREA on BINARY, a build that "
                        "holds that area only")
    parser.add_argument("--first-only", action="store_true",
                        help="run only the first seed of each name in the split suites")
    parser.add_argument("--times", metavar="DIR",
                        help="write the wall-clock seconds of each list and the CPU seconds of "
                        "each run into DIR")
    parser.add_argument("--expected", metavar="TABLE",
                        help="expected CPU seconds of each run, which orders the runs longest "
                        "first")
    parser.add_argument("binary", nargs="?")
    parser.add_argument("tests", nargs="?", default="dv/tests/tests.list")
    options = parser.parse_args()

    jobs = []
    if options.binary:
        options.suite.append(f"{options.binary}:{options.tests}")
    if not options.suite and not options.split_suite and not options.early_suite:
        parser.error("no binary or suite given")
    area_builds = dict(item.split("=", 1) for item in options.area_build)
    # Runs without an expected time keep this order among themselves.
    suites = [(suite, False, True) for suite in options.long_suite]
    suites += [(suite, True, False) for suite in options.early_suite]
    suites += [(suite, "first", False) for suite in options.split_suite]
    suites += [(suite, True, False) for suite in options.suite]
    suites += [(suite, False, False) for suite in options.plain_suite]
    for suite, covered, long_runs in suites:
        binary, _, listing = suite.partition(":")
        plain = binary
        if covered == "first":
            plain, _, listing = listing.partition(":")
        if binary == "selftest":
            jobs.append((os.path.basename(listing), None, listing, covered, "self-tests"))
            continue
        suite_name = re.sub(r"^dv/|\.list$", "", listing).replace("/", "-")
        tests = read_list(listing)
        targets = {test["name"]: binary for test in tests}
        # A long run whose area has no build of its own runs on the full bench.
        if long_runs:
            targets = {name: area_builds.get(area_of(name), binary) for name in targets}
        missing = [b for b in {plain} | set(targets.values()) if not os.access(b, os.X_OK)]
        if missing:
            jobs.append((" ".join(missing), None, None, covered, suite_name))
            continue
        seen = set()
        for test in tests:
            label = f"{test['name']} seed={test['seed']}"
            if covered == "first":
                first = test["name"] not in seen
                seen.add(test["name"])
                if options.first_only and not first:
                    continue
                jobs.append((label + ("" if first else " (no coverage)"), test,
                             binary if first else plain, first, suite_name))
            else:
                jobs.append((label, test, targets[test["name"]], covered, suite_name))

    spans = {}
    cpu_times = {}

    def run(item):
        index, job = item
        start = time.monotonic()
        verdict, reason, extra, cpu = run_job(index, job)
        end = time.monotonic()
        spans.setdefault(job[4], []).append((start, end, cpu))
        cpu_times[job_key(job)] = (cpu, end - start)
        return verdict, reason, f"{extra} [{end - start:.0f} s, {cpu:.0f} s CPU]"

    def run_job(index, job):
        label, test, target, covered, _ = job
        if target is None:
            return "FAIL", "binary missing", "", 0.0
        extra_args = []
        covered = covered and options.coverage
        if covered:
            name = re.sub(r"[^A-Za-z0-9_.]+", "_", f"{os.path.basename(target)}_{label}")
            data = os.path.join(options.coverage, f"{index:04d}_{name}.dat")
            extra_args.append(f"+verilator+coverage+file+{data}")
        if test is None:
            result = run_selftest(target, extra_args)
        else:
            result = run_sim(target, test, extra_args)
        # A run that passes without leaving its coverage data fails the coverage run.
        if covered and result[0] == "PASS" and not os.path.exists(data):
            return "FAIL", f"no coverage data in {data}", result[2], result[3]
        return result

    # The longest runs start first, by the CPU seconds last measured in this build folder or
    # else by the committed table. A run in neither takes the median of its list.
    expected = read_expected(options.expected)
    if options.times:
        expected.update(read_expected(os.path.join(options.times, MEASURED)))
    by_suite = {}
    for job in jobs:
        if job_key(job) in expected:
            by_suite.setdefault(job[4], []).append(expected[job_key(job)])
    everything = [value for values in by_suite.values() for value in values]
    fallback = statistics.median(everything) if everything else 0.0

    def weight(job):
        values = by_suite.get(job[4])
        return expected.get(job_key(job), statistics.median(values) if values else fallback)

    order = sorted(enumerate(jobs), key=lambda item: (-weight(item[1]), item[0]))

    passed = failed = 0
    # Verdicts are printed as runs finish, so a long run does not hold back the others' lines.
    pool = Pool(Slots(options.jobs))
    for (index, job), (verdict, reason, extra) in pool.run([(1, run, item) for item in order]):
        label, test, _, _, _ = job
        known = test and test["known"]
        if verdict == "PASS":
            passed += 1
            note = f" (listed as known issue: {known})" if known else ""
            print(f"PASS  {label}{note}{extra}")
        elif known:
            print(f"KNOWN {label}: {reason} (known issue: {known}){extra}")
        else:
            failed += 1
            print(f"FAIL  {label}: {reason}{extra}")
        sys.stdout.flush()

    # LIST TIMES
    # A list's wall-clock time runs from its first start to its last end, beside the other lists.
    print(f"{'list':<24} {'runs':>5} {'wall s':>8} {'sum of runs s':>14} {'CPU s':>8}")
    for name, times in spans.items():
        wall = max(end for _, end, _ in times) - min(start for start, _, _ in times)
        total = sum(end - start for start, end, _ in times)
        cpu = sum(cpu for _, _, cpu in times)
        print(f"{name:<24} {len(times):>5} {wall:>8.0f} {total:>14.0f} {cpu:>8.0f}")
        if options.times:
            os.makedirs(options.times, exist_ok=True)
            with open(os.path.join(options.times, f"list-{name}"), "w") as handle:
                handle.write(f"{wall:.0f}\n")
    total = sum(cpu for cpu, _ in cpu_times.values())
    print(f"CPU time of the runs {total:.0f} s")
    if options.times:
        write_measured(os.path.join(options.times, MEASURED), cpu_times)
        write_total(options.times, "test", total)

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
