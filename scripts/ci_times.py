#!/usr/bin/env python3
"""Write the table of expected CPU seconds per job from the times that make ci measured."""

import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
from run_tests import read_list  # noqa: E402

HEADER = ("# Expected CPU seconds of each test run, mutant and proof, which orders the jobs of\n"
          "# make ci longest first. Written by scripts/ci_times.py from the times measured in\n"
          "# {source}; do not edit by hand.\n")
SOURCES = ("cpu-tests.tsv", "cpu-mutants.tsv", "cpu-formal.tsv")
TEST_LINE = re.compile(r"^(?:PASS|FAIL|KNOWN) +(\S+)(?: seed=(\d+))?.*\[\d+ s, (\d+) s CPU\]$")
MUTANT_LINE = re.compile(r"^MUTANT (M\d+) \S+ \S+ \[(\d+) s CPU\]")
PROOF_LINE = re.compile(r"^# (\w+) .* s of the \d+ s limit, (\d+) s CPU$")


def from_times(folder):
    rows = {}
    for name in SOURCES:
        path = os.path.join(folder, name)
        if not os.path.exists(path):
            sys.exit(f"ci_times: {path} is missing, so the table would leave out its jobs")
        with open(path) as handle:
            for line in handle:
                key, cpu, _ = line.rstrip("\n").split("\t")
                rows[key] = float(cpu)
    return rows


def suites():
    """Suite name of every test and seed in the lists, as scripts/run_tests.py names them."""
    found = {}
    for folder in ("dv/tests", "dv/sram", "dv/unit"):
        for name in sorted(os.listdir(os.path.join(ROOT, folder))):
            if name.endswith(".list"):
                listing = f"{folder}/{name}"
                suite = re.sub(r"^dv/|\.list$", "", listing).replace("/", "-")
                for test in read_list(os.path.join(ROOT, listing)):
                    found.setdefault((test["name"], test["seed"]), suite)
    return found


def from_log(path):
    """The per-job lines of a make ci log, for a run that ended before its scripts wrote TIMES."""
    rows = {}
    known = suites()
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            test, mutant, proof = TEST_LINE.match(line), MUTANT_LINE.match(line), PROOF_LINE.match(line)
            if test and test.group(2):
                suite = known.get((test.group(1), test.group(2)))
                if suite:
                    rows[f"{suite}/{test.group(1)}/{test.group(2)}"] = float(test.group(3))
            elif test:
                rows[f"self-tests/{test.group(1)}"] = float(test.group(3))
            elif mutant:
                rows[f"mutant/{mutant.group(1)}"] = float(mutant.group(2))
            elif proof:
                rows[f"proof/{proof.group(1)}"] = float(proof.group(2))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(ROOT, "scripts", "ci_times.tsv"))
    parser.add_argument("--source", default="a run of make ci",
                        help="the run the times come from, named in the table's header")
    parser.add_argument("--log", action="store_true", help="read the output of make ci, not TIMES")
    parser.add_argument("times", help="the TIMES folder of that run, or its log with --log")
    args = parser.parse_args()

    rows = from_log(args.times) if args.log else from_times(args.times)
    with open(args.out, "w") as handle:
        handle.write(HEADER.format(source=args.source))
        for key in sorted(rows):
            handle.write(f"{key}\t{rows[key]:.0f}\n")
    print(f"{len(rows)} jobs in {args.out}")


if __name__ == "__main__":
    main()
