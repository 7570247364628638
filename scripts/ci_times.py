#!/usr/bin/env python3
"""Write the table of expected CPU seconds per job from the times that make ci measured."""

import argparse
import os
import sys

HEADER = ("# Expected CPU seconds of each test run, mutant and proof, which orders the jobs of\n"
          "# make ci longest first. Written by scripts/ci_times.py from the times measured in\n"
          "# {source}; do not edit by hand.\n")
SOURCES = ("cpu-tests.tsv", "cpu-mutants.tsv", "cpu-formal.tsv")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="scripts/ci_times.tsv")
    parser.add_argument("--source", default="a run of make ci",
                        help="the run the times come from, named in the table's header")
    parser.add_argument("times", help="the TIMES folder of that run")
    args = parser.parse_args()

    rows = {}
    for name in SOURCES:
        path = os.path.join(args.times, name)
        if not os.path.exists(path):
            sys.exit(f"ci_times: {path} is missing, so the table would leave out its jobs")
        with open(path) as handle:
            for line in handle:
                key, cpu, _ = line.rstrip("\n").split("\t")
                rows[key] = float(cpu)
    with open(args.out, "w") as handle:
        handle.write(HEADER.format(source=args.source))
        for key in sorted(rows):
            handle.write(f"{key}\t{rows[key]:.0f}\n")
    print(f"{len(rows)} jobs in {args.out}")


if __name__ == "__main__":
    main()
