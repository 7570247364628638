#!/usr/bin/env python3
import argparse
import csv
import io
import os
import re
import shutil
import subprocess
import sys

from jobslots import Pool, Slots, read_expected, run as run_measured, write_measured, write_total

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
FORMAL = os.path.join(ROOT, "formal")
TIME_LIMIT = 3600

# Each proof names its SymbiYosys file, the sizes it runs at, and the package constants it
# replaces where the shipped sizes are too large. A proof whose .sby file removes some of the
# checker's assertions lists the ones it keeps. A proof marked regress runs only in make regress,
# outside CI, because its time varies too much with the load of the machine. The same properties
# run in CI at a smaller size.
HOLD_ORDER_PROPERTIES = [
    "watched_aw_once", "watched_aw_in_turn", "watched_aw_intact", "watched_aw_committed",
    "committed_write_kept", "a_ring_age_order", "a_steer_count", "a_steer_holds_unplaced",
    "a_same_intake", "a_issue_pointer", "a_issue_stage", "a_beat_credits", "a_same_ram_choice",
    "watched_sent_at_most_once", "watched_waiting_turn", "watched_sent_flags",
    "watched_commit_flag", "watched_place_flag", "watched_entry_kept", "watched_w_after_aw",
    "watched_w_once_each", "freed_after_beats", "sent_counts_issued", "sent_counts_read",
    "answered_prefix", "beat_queue_count", "beat_read_started", "beats_in_bursts",
    "watched_burst_turn", "watched_no_beats_before_aw", "watched_beats_sent", "watched_w_intact",
    "beats_in_order", "beats_placed_in_turn", "watched_beats_placed", "watched_beat_stored",
    "watched_aw_released_in_bound", "watched_aw_wait"]

EGRESS_RELEASE_PROPERTIES = [
    "aw_in_flight", "watched_aw_intact", "watched_aw_in_bound", "port_w_owed", "bursts_owed",
    "watched_w_intact", "watched_w_in_bound", "watched_held_w_after_aw"]

# Without measured times the proofs start in this order, the longest of earlier runs first.
PROOFS = [
    {"name": "hold_order_wide", "sby": "hold_order_wide.sby",
     "sizes": {"HOLD_WRITES": 4, "HOLD_BEATS": 8, "MAX_OUTSTANDING": 4},
     "only": HOLD_ORDER_PROPERTIES, "regress": True},
    {"name": "hold_release", "sby": "hold_release.sby",
     "sizes": {"HOLD_WRITES": 2, "HOLD_BEATS": 2, "MAX_OUTSTANDING": 2, "AXI_ADDR_W": 1,
               "AXI_ID_W": 1, "AXI_LEN_W": 2},
     "note": "HOLD_WRITES=2, HOLD_BEATS=2, MAX_OUTSTANDING=2, writes of 1 or 2 beats, 2 IDs",
     "only": HOLD_ORDER_PROPERTIES + ["watched_released_in_bound"]},
    {"name": "egress_release", "sby": "egress_release.sby",
     "sizes": {"MAX_OUTSTANDING": 2, "AXI_LEN_W": 1, "AXI_ID_W": 1, "EGRESS_ID_W": 2,
               "AXI_ADDR_W": 1, "AXI_DATA_W": 8},
     "note": "MAX_OUTSTANDING=2, bursts of 1 or 2 beats, 2 IDs, one free data bit",
     "only": EGRESS_RELEASE_PROPERTIES},
    {"name": "sequencer_cover", "sby": "sequencer_cover.sby",
     "sizes": {"STATE_WORDS": 2, "LANE_RESET_CYCLES": 2}},    {"name": "voter_channel", "sby": "voter_channel.sby", "sizes": {},
     "note": "WIDTH=4, DEPTH=4"},
    {"name": "voter_hold", "sby": "voter_hold.sby", "sizes": {}, "note": "shipped sizes"},
    {"name": "egress_stage", "sby": "egress_stage.sby", "sizes": {}, "note": "WIDTH=4"},
    {"name": "egress_release_cover", "sby": "egress_release_cover.sby",
     "sizes": {"MAX_OUTSTANDING": 2, "AXI_LEN_W": 1, "AXI_ID_W": 1, "EGRESS_ID_W": 2,
               "AXI_ADDR_W": 1, "AXI_DATA_W": 8},
     "note": "MAX_OUTSTANDING=2, bursts of 1 or 2 beats, 2 IDs, one free data bit"},
    {"name": "hold_order", "sby": "hold_order.sby",
     "sizes": {"HOLD_WRITES": 2, "HOLD_BEATS": 2, "MAX_OUTSTANDING": 2, "AXI_ADDR_W": 1,
               "AXI_ID_W": 1, "AXI_LEN_W": 2},
     "note": "HOLD_WRITES=2, HOLD_BEATS=2, MAX_OUTSTANDING=2, writes of 1 or 2 beats, 2 IDs",
     "only": HOLD_ORDER_PROPERTIES},
    {"name": "hold_release_cover", "sby": "hold_release_cover.sby",
     "sizes": {"HOLD_WRITES": 2, "HOLD_BEATS": 2, "MAX_OUTSTANDING": 2, "AXI_ADDR_W": 1,
               "AXI_ID_W": 1, "AXI_LEN_W": 2},
     "note": "HOLD_WRITES=2, HOLD_BEATS=2, MAX_OUTSTANDING=2, writes of 1 or 2 beats, 2 IDs",
     "only": ["due_after_aw_waits"]},
    {"name": "hold_answer", "sby": "hold_answer.sby",
     "sizes": {"HOLD_WRITES": 2, "HOLD_BEATS": 2, "MAX_OUTSTANDING": 2, "AXI_ADDR_W": 1,
               "AXI_ID_W": 1, "AXI_LEN_W": 2},
     "note": "HOLD_WRITES=2, HOLD_BEATS=2, MAX_OUTSTANDING=2, writes of 1 or 2 beats, 2 IDs",
     "only": ["answer_owed", "answer_after_place", "rule_list_fits"]},
    {"name": "order_idle", "sby": "order_idle.sby",
     "sizes": {"MAX_OUTSTANDING": 2, "AXI_ID_W": 1},
     "note": "2 order-table entries, 2 IDs", "only": ["idle_means_answered"]},
    {"name": "hold_order_cover", "sby": "hold_order_cover.sby",
     "sizes": {"HOLD_WRITES": 2, "HOLD_BEATS": 2, "MAX_OUTSTANDING": 2, "AXI_ADDR_W": 1,
               "AXI_ID_W": 1, "AXI_LEN_W": 2},
     "note": "HOLD_WRITES=2, HOLD_BEATS=2, MAX_OUTSTANDING=2, writes of 1 or 2 beats, 2 IDs"},
    {"name": "hold_cover", "sby": "hold_cover.sby",
     "sizes": {"HOLD_WRITES": 4, "HOLD_BEATS": 8, "MAX_OUTSTANDING": 4}},
    {"name": "sequencer_rule", "sby": "sequencer_rule.sby", "sizes": {}, "note": "shipped sizes"},
]


def small_package(sizes, path):
    """Write a copy of cv_pkg with the given constants replaced, each exactly once."""
    with open(os.path.join(ROOT, "rtl", "pkg", "cv_pkg.sv")) as handle:
        text = handle.read()
    for name, value in sizes.items():
        pattern = re.compile(r"(localparam int unsigned %s = )\d+;" % name)
        text, count = pattern.subn(r"\g<1>%d;" % value, text)
        if count != 1:
            sys.exit(f"cv_pkg.sv: {name} found {count} times, expected once")
    with open(path, "w") as handle:
        handle.write(text)


def prepare(proof, work):
    """Copy the .sby file with absolute source paths, and the small package where asked."""
    os.makedirs(work, exist_ok=True)
    package = None
    if proof["sizes"]:
        package = os.path.join(work, "cv_pkg.sv")
        small_package(proof["sizes"], package)
    lines = []
    section = None
    with open(os.path.join(FORMAL, proof["sby"])) as handle:
        for raw in handle:
            line = raw.rstrip("\n")
            if line.startswith("["):
                section = line
            elif section == "[files]" and line.strip():
                source = os.path.normpath(os.path.join(FORMAL, line.strip()))
                if package and os.path.basename(source) == "cv_pkg.sv":
                    source = package
                if not os.path.exists(source):
                    sys.exit(f"{proof['sby']}: missing file {line.strip()}")
                line = source
            lines.append(line)
    config = os.path.join(work, proof["sby"])
    with open(config, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return config


LABEL = re.compile(r"^\s*(\w+)\s*:\s*\n\s*(assert|cover)\s+property", re.MULTILINE)


def labels(config, kind):
    """Names of the labelled assertions or cover points in the source files of a proof."""
    names = set()
    section = None
    with open(config) as handle:
        for line in handle:
            if line.startswith("["):
                section = line.strip()
            elif section == "[files]" and line.strip():
                with open(line.strip()) as source:
                    names.update(name for name, found in LABEL.findall(source.read())
                                 if found == kind)
    return names


def options(config):
    mode, depth = "prove", None
    with open(config) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 2 and words[0] == "mode":
                mode = words[1]
            if len(words) == 2 and words[0] == "depth":
                depth = int(words[1])
    return mode, depth


def engines(name):
    """Engines of a .sby file, which sby runs side by side, so each takes a job slot."""
    count = 0
    section = None
    with open(os.path.join(FORMAL, name)) as handle:
        for line in handle:
            if line.startswith("["):
                section = line.strip()
            elif section == "[engines]" and line.strip() and not line.strip().startswith("#"):
                count += 1
    return max(count, 1)


def run(proof, build):
    work = os.path.join(build, proof["name"])
    if os.path.isdir(work):
        shutil.rmtree(work)
    config = prepare(proof, work + "_cfg")
    mode, depth = options(config)
    result, cpu, seconds = run_measured(["sby", "-f", config, "-d", work], timeout=TIME_LIMIT)
    if result is None:
        code, note = None, f"wall-clock limit of {TIME_LIMIT} s"
    else:
        code, note = result.returncode, ""

    rows = []
    if os.path.isdir(work):
        status = subprocess.run(["sby", "--statusfmt", "csv", "--latest", work],
                                capture_output=True, text=True)
        rows = list(csv.DictReader(io.StringIO(status.stdout)))
    properties = {}
    for row in rows:
        if row.get("kind") not in ("ASSERT", "COVER"):
            continue
        name = row["name"].split(".")[-1]
        scope = row["name"].rsplit(".", 1)[0].split(".", 1)[-1].replace("\\", "")
        properties[f"{scope}.{name}"] = row

    verdicts = []
    for name in sorted(properties):
        row = properties[name]
        if row["kind"] == "COVER":
            if row["status"] == "PASS":
                verdicts.append(("PASS", name, f"reached at step {row['depth']}"))
            else:
                verdicts.append(("FAIL", name, f"not reached within depth {depth}"))
        elif row["status"] == "PASS" and code == 0:
            result_text = "proved" if mode == "prove" else f"bounded, depth {depth}"
            verdicts.append(("PASS", name, result_text))
        elif row["status"] == "FAIL":
            verdicts.append(("FAIL", name, f"counterexample at step {row['depth']}, "
                                           f"trace {row['trace']}"))
        else:
            verdicts.append(("FAIL", name, f"undecided ({row['status']})"))
    reported = {name.rsplit(".", 1)[-1] for name in properties}
    expected = set(proof["only"]) if "only" in proof else labels(
        config, "cover" if mode == "cover" else "assert")
    for missing in sorted(expected - reported):
        verdicts.append(("FAIL", missing, "not reported by sby"))
    if not verdicts:
        verdicts.append(("FAIL", "(no property)", note or f"sby exit code {code}, no status"))
    elif code != 0 and all(verdict[0] == "PASS" for verdict in verdicts):
        verdicts.append(("FAIL", "(run)", note or f"sby exit code {code}"))
    return verdicts, seconds, cpu


# Proof files that another job runs: hold_place is the given property of mutant M36's proof,
# which make mutants proves in every run.
RUN_ELSEWHERE = {"hold_place.sby"}
MEASURED = "cpu-formal.tsv"


def main():
    parser = argparse.ArgumentParser(description="Run every SymbiYosys proof.")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--regress", action="store_true",
                        help="run the proofs marked regress instead of the others")
    parser.add_argument("--expected", help="expected CPU seconds of each proof, longest first")
    parser.add_argument("--times", help="folder for the CPU seconds of each proof")
    parser.add_argument("proofs", nargs="*", help="proof names, all when none are given")
    args = parser.parse_args()

    if args.proofs:
        chosen = [proof for proof in PROOFS if proof["name"] in args.proofs]
    else:
        chosen = [proof for proof in PROOFS if proof.get("regress", False) == args.regress]
    unknown = set(args.proofs) - {proof["name"] for proof in PROOFS}
    if unknown:
        sys.exit(f"unknown proof: {' '.join(sorted(unknown))}")
    if shutil.which("sby") is None:
        print("FAIL sby not found")
        return 1

    os.makedirs(args.build, exist_ok=True)
    failed = 0
    passed = 0
    # A .sby file that no table names would never run, so it fails the run.
    if not args.proofs:
        listed = {proof["sby"] for proof in PROOFS} | RUN_ELSEWHERE
        for name in sorted(set(os.listdir(FORMAL)) - listed):
            if name.endswith(".sby"):
                print(f"FAIL {name} is in no proof table of scripts/formal.py", flush=True)
                failed += 1

    # The proofs are independent. Each takes a job slot per engine, the longest first by the CPU
    # seconds last measured in this build folder or else by the committed table.
    expected = read_expected(args.expected)
    if args.times:
        expected.update(read_expected(os.path.join(args.times, MEASURED)))
    order = sorted(chosen, key=lambda proof: -expected.get(f"proof/{proof['name']}", 0.0))
    pool = Pool(Slots(args.jobs))
    jobs = [(engines(proof["sby"]), lambda proof: run(proof, os.path.abspath(args.build)), proof)
            for proof in order]
    measured = {}
    for proof, (verdicts, seconds, cpu) in pool.run(jobs):
        measured[f"proof/{proof['name']}"] = (cpu, seconds)
        sizes = proof.get("note") or ", ".join(f"{key}={value}"
                                               for key, value in proof["sizes"].items())
        print(f"# {proof['name']} ({sizes}) {seconds:.0f} s of the {TIME_LIMIT} s limit, "
              f"{cpu:.0f} s CPU", flush=True)
        for verdict, name, text in verdicts:
            print(f"{verdict} {proof['name']} {name} {text}", flush=True)
            if verdict == "PASS":
                passed += 1
            else:
                failed += 1
    total = sum(cpu for cpu, _ in measured.values())
    print(f"formal CPU time {total:.0f} s")
    if args.times:
        write_measured(os.path.join(args.times, MEASURED), measured)
        write_total(args.times, "formal", total)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
