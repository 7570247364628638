#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

TIME_LIMIT = 900
TEST_LINE = re.compile(r"^TEST (\S+) seed=(\d+) (PASS|FAIL)(.*)$")
SUMMARY_LINES = ("EGRESS-LATENCY", "RECOVERY-CYCLES")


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


def run_sim(binary, test):
    command = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{test['seed']}",
               f"+test={test['name']}", f"+seed={test['seed']}"] + test["args"]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        return "FAIL", f"wall-clock limit of {TIME_LIMIT} s", ""
    verdicts = [m for m in map(TEST_LINE.match, result.stdout.splitlines()) if m]
    extra = "".join(f" {line}" for line in result.stdout.splitlines()
                    if line.startswith(SUMMARY_LINES))
    if len(verdicts) != 1:
        return "FAIL", f"{len(verdicts)} TEST lines, exit code {result.returncode}", extra
    match = verdicts[0]
    if match.group(1) != test["name"] or match.group(2) != test["seed"]:
        return "FAIL", f"TEST line names {match.group(1)} seed={match.group(2)}", extra
    if match.group(3) == "PASS" and result.returncode != 0:
        return "FAIL", f"PASS line but exit code {result.returncode}", extra
    return match.group(3), match.group(4).strip(), extra


def run_selftest(executable):
    try:
        result = subprocess.run([executable], capture_output=True, text=True, timeout=TIME_LIMIT)
    except (subprocess.TimeoutExpired, OSError) as error:
        return "FAIL", str(error), ""
    if result.returncode != 0:
        return "FAIL", f"exit code {result.returncode}", ""
    counts = re.findall(r"^(\d+) passed, (\d+) failed$", result.stdout, re.MULTILINE)
    if not counts:
        return "FAIL", "no 'N passed, N failed' line", ""
    passed, failed = map(int, counts[-1])
    if failed or not passed:
        return "FAIL", f"{passed} passed, {failed} failed", ""
    return "PASS", f"{passed} checks", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", action="append", default=[])
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("binary", nargs="?")
    parser.add_argument("tests", nargs="?", default="dv/tests/tests.list")
    options = parser.parse_args()

    jobs = []
    if options.binary:
        options.suite.append(f"{options.binary}:{options.tests}")
    if not options.suite:
        parser.error("no binary or suite given")
    for suite in options.suite:
        binary, _, listing = suite.partition(":")
        if binary == "selftest":
            jobs.append((os.path.basename(listing), None, listing))
            continue
        if not os.access(binary, os.X_OK):
            jobs.append((f"{binary}", None, None))
            continue
        for test in read_list(listing):
            jobs.append((f"{test['name']} seed={test['seed']}", test, binary))

    def run(job):
        label, test, target = job
        if target is None:
            return "FAIL", "binary missing", ""
        if test is None:
            return run_selftest(target)
        return run_sim(target, test)

    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max(options.jobs, 1)) as pool:
        for (label, test, _), (verdict, reason, extra) in zip(jobs, pool.map(run, jobs)):
            known = test and test["known"]
            if verdict == "PASS":
                passed += 1
                note = f" (listed as known issue: {known})" if known else ""
                print(f"PASS  {label}{note}{extra}")
            elif known:
                print(f"KNOWN {label}: {reason} (known issue: {known})")
            else:
                failed += 1
                print(f"FAIL  {label}: {reason}{extra}")
            sys.stdout.flush()

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
