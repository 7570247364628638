#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants.tsv, or apply each to a copy and run its test."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import threading

from jobslots import Pool, Slots, read_expected, run as run_measured, write_measured, write_total

SLOTS = None

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\+ 1'b1", "- 1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r" < ", " <= "),
    (r" > ", " >= "),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|grant|hold|pop|push|count|state|ptr|pointer|full|empty|last|"
    r"restart|running|owed|drain|pending|enable|start|done|busy|due|stall|\bif\b")


def unit_files(file_list):
    with open(os.path.join(ROOT, file_list)) as handle:
        names = [line.strip() for line in handle if line.strip() and not line.startswith(("+", "-", "//"))]
    return [n for n in names if n.startswith(("rtl/core/", "rtl/sram/"))]


def mutate(text):
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():] + text[len(code):]
    return None


def candidates(files):
    rows = []
    for name in files:
        with open(os.path.join(ROOT, name)) as handle:
            for number, text in enumerate(handle, start=1):
                stripped = text.strip()
                if not stripped or stripped.startswith(("//", "import", "module", "localparam", "parameter")):
                    continue
                if stripped.startswith(("input", "output", "logic", "typedef", "assert", "cover")):
                    continue
                new = mutate(text.rstrip("\n"))
                if new is None:
                    continue
                kind = "control" if CONTROL_WORDS.search(stripped) else "data"
                rows.append((name, number, kind, text.rstrip("\n"), new))
    return rows


def shuffled(rows):
    lines = "\n".join(str(index) for index in range(len(rows))) + "\n"
    result = subprocess.run(["shuf"], input=lines, capture_output=True, text=True, check=True)
    return [rows[int(index)] for index in result.stdout.split()]


def draw(args):
    existing = read_table(args.table) if os.path.exists(args.table) else []
    taken = {(row["file"], int(row["line"])) for row in existing}
    pool = [row for row in candidates(unit_files(args.file_list)) if (row[0], row[1]) not in taken]
    control = [row for row in shuffled(pool) if row[2] == "control"][: args.count // 2]
    data = [row for row in shuffled(pool) if row[2] == "data"][: args.count - len(control)]
    tests = dict(line.split() for line in open(os.path.join(ROOT, args.unit_tests)) if line.strip())
    # Rows whose line is gone have left the table, so numbering continues after the highest id.
    next_id = max((int(row["id"][1:]) for row in existing), default=0) + 1
    for name, number, kind, old, new in control + data:
        unit = os.path.basename(name).split(".")[0]
        test = next((tests[key] for key in sorted(tests, key=len, reverse=True) if unit.startswith(key)), "")
        existing.append({"id": f"M{next_id:02d}", "unit": unit, "file": name, "line": number,
                         "kind": kind, "old": old.strip(), "new": new.strip(), "test": test})
        next_id += 1
    with open(args.table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(existing)
    print(f"{len(existing)} rows in {args.table}")


def read_table(path):
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def copy_tree(name, args):
    work = os.path.join(args.build, name)
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", "build_*", ".git"))
    return work


def build_env(args):
    # Verilator flattens the design, so a one-line fault changes most of its C++; the shared cache
    # saves the runtime library and the C model, which are the same in every copy.
    env = dict(os.environ)
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_DIR=os.path.join(ROOT, "build", "ccache"),
                   CCACHE_BASEDIR=ROOT, CCACHE_NOHASHDIR="1")
    return env


TARGETS = {
    "sram": "build/sram_tb/Vcv_sram_tb",
    "undo": "build/undo_tb/Vcv_undo_log_tb",
    "hold": "build/hold_tb/Vcv_hold_buffer_tb",
    "wdt": "build/wdt_tb/Vcv_watchdog_tb",
    "evlog": "build/evlog_tb/Vcv_event_log_tb",
    "regfile": "build/regfile_tb/Vcv_regfile_tb",
    "top": "build/tb_plain/Vcv_tb_top",
}
# A top-level mutant builds the bench with only the test area that holds its test. Verilating the
# full bench took 180 s of CPU time per copy against 30 s for one area, and the area build runs
# its test faster.
TOP_AREA_TARGET = "build/tb_area/Vcv_tb_top"
AREA_FILE = re.compile(r"cv_tests_(\w+)\.svh$")


# TOOL PROOFS
# A row noted as proved survives its test and is then proved equivalent on its mutated copy, in
# every run. Each proof names its kind and what it reads from the two trees.
PROOFS = {
    "M17": {"kind": "same-netlist", "top": "cv_top"},
    "M18": {"kind": "equiv", "wrapper": "formal/cv_voter_eq.sv", "top": "cv_voter_eq",
            "blacklist": ["u_voter.u_aw.credit_ok", "u_voter.u_w.credit_ok",
                          "u_voter.u_ar.credit_ok"]},
    "M36": {"kind": "step", "wrapper": "formal/cv_hold_buffer_eq.sv", "top": "cv_hold_buffer_eq",
            "given": "formal/hold_place.sby"},
}
EQUIV_STATUS = re.compile(r"Of those cells (\d+) are proven and (\d+) are unproven")


def rtl_files(tree):
    with open(os.path.join(tree, "rtl", "cv_top.f")) as handle:
        names = [line.strip() for line in handle if line.strip() and not line.startswith(("+", "-", "//"))]
    return [os.path.join(tree, name) for name in names]


def makefile_sizes():
    text = open(os.path.join(ROOT, "Makefile")).read()
    sizes = [re.search(rf"^{name}\s*:=\s*(\d+)", text, re.MULTILINE) for name in ("SRAM_FULL", "SRAM_LAYOUT")]
    if not all(sizes):
        raise SystemExit("mutants: SRAM_FULL or SRAM_LAYOUT missing from the Makefile")
    return [int(size.group(1)) for size in sizes]


def yosys(script, folder, name, args):
    path = os.path.join(folder, name + ".ys")
    with open(path, "w") as handle:
        handle.write(script)
    log = os.path.join(folder, name + ".log")
    try:
        result = subprocess.run(["yosys", "-q", "-l", log, "-s", path], capture_output=True, text=True,
                                timeout=args.proof_timeout, cwd=folder)
    except subprocess.TimeoutExpired:
        return None, log
    return result.returncode, log


def prove_same_netlist(proof, gate, folder, args):
    """Both shipped SRAM sizes elaborate to the same netlist in the two trees."""
    netlists = {}
    for size in makefile_sizes():
        for side, tree in (("gold", ROOT), ("gate", gate)):
            out = os.path.join(folder, f"{side}_{size}.il")
            script = (f"read_slang {' '.join(rtl_files(tree))} --top {proof['top']} -G SRAM_BYTES={size}\n"
                      f"hierarchy -top {proof['top']}\nwrite_rtlil {out}\n")
            code, log = yosys(script, folder, f"{side}_{size}", args)
            if code != 0:
                return False, f"{side} at {size} bytes did not elaborate, see {log}"
            # Source locations name the tree, so they are left out of the comparison.
            with open(out) as handle:
                netlists[side, size] = [line for line in handle if "attribute \\src " not in line]
    sizes = sorted({size for _, size in netlists})
    if netlists["gold", sizes[0]] == netlists["gold", sizes[1]]:
        return False, "the size parameter did not reach the netlist"
    for size in sizes:
        if netlists["gold", size] != netlists["gate", size]:
            return False, f"netlists differ at {size} bytes"
    return True, f"yosys: same {proof['top']} netlist at {' and '.join(str(s) for s in sizes)} bytes"


def prove_given(proof, folder, args):
    """The properties that an equivalence proof takes as given, proved on the unmutated unit."""
    config = os.path.join(ROOT, proof["given"])
    run_folder = os.path.join(folder, "given")
    try:
        result = subprocess.run(["sby", "-f", "-d", run_folder, config], capture_output=True, text=True,
                                timeout=args.proof_timeout, cwd=os.path.dirname(config))
    except subprocess.TimeoutExpired:
        return False, f"{proof['given']} timed out"
    status = os.path.join(run_folder, "status")
    verdict = open(status).read().split()[0] if os.path.exists(status) else "none"
    if result.returncode != 0 or verdict != "PASS":
        return False, f"{proof['given']} returned {verdict}"
    return True, f"sby proved {os.path.basename(proof['given'])}"


def read_unit(tree, proof):
    return [f"read_slang -D FORMAL {' '.join(rtl_files(tree))} {os.path.join(tree, proof['wrapper'])} "
            f"--top {proof['top']}", f"hierarchy -top {proof['top']}", "proc", "flatten", "memory",
            "opt_clean"]


def prove_step(proof, gate, folder, args):
    """One step of the two units from any shared state that meets the given properties."""
    ok, detail = prove_given(proof, folder, args)
    if not ok:
        return False, detail
    # Every flop and memory bit becomes a shared input and its next value an output, so a single
    # step covers every state. Init values are dropped, or the check would see only the first cycle.
    lines = []
    for side, tree in (("gold", ROOT), ("gate", gate)):
        lines += read_unit(tree, proof)
        lines += ["chformal -assert2assume", "chformal -lower", "expose -evert-dff", "opt_clean",
                  f"rename {proof['top']} {side}", f"design -stash {side}"]
    miter = os.path.join(folder, "miter.il")
    lines += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
              "miter -equiv -flatten -make_assert gold gate miter", "hierarchy -top miter",
              "select -assert-none t:$*dff* t:$*latch* t:$mem*", "setattr -unset init w:*",
              f"write_rtlil {miter}"]
    code, log = yosys("\n".join(lines) + "\n", folder, "miter", args)
    if code != 0:
        return False, f"yosys miter {'timed out' if code is None else 'failed'}, see {log}"
    config = os.path.join(folder, "step.sby")
    with open(config, "w") as handle:
        handle.write("[options]\nmode bmc\ndepth 1\n\n[engines]\nsmtbmc bitwuzla\n\n"
                     f"[script]\nread_rtlil miter.il\nprep -top miter\n\n[files]\n{miter}\n")
    run_folder = os.path.join(folder, "step")
    try:
        subprocess.run(["sby", "-f", "-d", run_folder, config], capture_output=True, text=True,
                       timeout=args.proof_timeout, cwd=folder)
    except subprocess.TimeoutExpired:
        return False, "sby step check timed out"
    status = os.path.join(run_folder, "status")
    verdict = open(status).read().split()[0] if os.path.exists(status) else "none"
    if verdict != "PASS":
        return False, f"sby step check returned {verdict}"
    return True, f"{detail}, sby proved one step of {proof['top']} equivalent from every such state"


def prove_equiv(proof, gate, folder, args):
    """Flattened gold and gate units with every named signal matched and each match proved."""
    blacklist = os.path.join(folder, "blacklist.txt")
    with open(blacklist, "w") as handle:
        handle.write("".join(name + "\n" for name in proof["blacklist"]))
    lines = []
    for side, tree in (("gold", ROOT), ("gate", gate)):
        lines += read_unit(tree, proof)
        lines += [f"rename {proof['top']} {side}", f"design -stash {side}"]
    lines += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
              f"equiv_make -blacklist {blacklist} gold gate equiv", "hierarchy -top equiv",
              "equiv_simple", "equiv_induct", "equiv_status"]
    code, log = yosys("\n".join(lines) + "\n", folder, "equiv", args)
    if code is None:
        return False, "yosys equivalence timed out"
    counts = EQUIV_STATUS.findall(open(log).read()) if os.path.exists(log) else []
    if code != 0 or not counts:
        return False, f"yosys equivalence did not finish, see {log}"
    proven, unproven = (int(value) for value in counts[-1])
    if unproven != 0 or proven == 0:
        return False, f"yosys equivalence: {unproven} of {proven + unproven} matches unproven"
    return True, f"yosys equiv proved {proven} matches of {proof['top']}"


def prove(row, gate, args):
    proof = PROOFS.get(row["id"])
    if proof is None:
        return False, "no proof is set up for this row"
    folder = os.path.join(gate, "build", "proof")
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder, exist_ok=True)
    if proof["kind"] == "same-netlist":
        return prove_same_netlist(proof, gate, folder, args)
    if proof["kind"] == "step":
        return prove_step(proof, gate, folder, args)
    return prove_equiv(proof, gate, folder, args)


def suite_of(row):
    return row["test"].split(":")[0]


def target_of(row):
    return TARGETS[suite_of(row)]


def area_of(test):
    """The test area whose dispatch task names the test: exactly one must."""
    folder = os.path.join(ROOT, "dv", "tests")
    areas = []
    for name in sorted(os.listdir(folder)):
        match = AREA_FILE.match(name)
        if match and re.search(rf'"{re.escape(test)}"\s*:', open(os.path.join(folder, name)).read()):
            areas.append(match.group(1).upper())
    if len(areas) != 1:
        raise SystemExit(f"mutants: test {test} is named by {len(areas)} test areas")
    return areas[0]


def passed(sim):
    # A bench may print one TEST line per test it runs: every one of them must pass.
    verdicts = [line for line in sim.stdout.splitlines() if line.startswith("TEST ")]
    return bool(verdicts) and sim.returncode == 0 and all(" PASS" in line for line in verdicts)


def simulate(binary, test, seed, cwd, args):
    """The run of one test, or None when it passed the wall-clock limit, and its CPU seconds."""
    sim, cpu, _ = run_measured([binary, f"+test={test}", f"+seed={seed}", "+verilator+rand+reset+2"],
                               timeout=args.timeout, cwd=cwd)
    return sim, cpu


def build_of(row):
    """The bench a row's copy builds and the make arguments that build it."""
    _, test, _ = row["test"].split(":")
    if suite_of(row) == "top":
        return TOP_AREA_TARGET, [TOP_AREA_TARGET, f"TB_AREA={area_of(test)}"]
    target = target_of(row)
    return target, [target]


def run_one(row, notes, args, built):
    """Judge one row. built is set once the copy's bench is built or cannot be."""
    cpu = [0.0]
    try:
        return judge(row, notes, args, cpu, built) + (cpu[0],)
    finally:
        built.set()


def judge(row, notes, args, cpu, built):
    work = copy_tree(row["id"], args)
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "line-gone", ""
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    _, test, seed = row["test"].split(":")
    target, make_args = build_of(row)
    # A fault that slang rejects (an index out of bounds, say) does not build in this project.
    lint, used, _ = run_measured(["slang", "-q", "-f", "rtl/cv_top.f", "--top", "cv_top"], cwd=work)
    cpu[0] += used
    if lint.returncode != 0:
        return row, "no-build", lint.stdout[-400:] + lint.stderr[-400:]
    # Mutant builds carry no coverage counters: they run faster and make coverage does not read them.
    build, used, _ = run_measured(["make", "-C", work] + make_args + [f"JOBS={args.build_jobs}", "COV_FLAGS="],
                                  env=build_env(args), pass_fds=SLOTS.pass_fds)
    cpu[0] += used
    built.set()
    if build.returncode != 0:
        return row, "no-build", build.stdout[-400:] + build.stderr[-400:]
    sim, used = simulate(os.path.join(work, target), test, seed, work, args)
    cpu[0] += used
    if sim is None:
        return row, "timeout", ""
    # The area build holds one area: a test it does not know is a fault of this script, no kill.
    if "unknown test" in sim.stdout:
        return row, "no-verdict", f"{test} is not in area {area_of(test)}"
    verdict = [line for line in sim.stdout.splitlines() if line.startswith("TEST ")]
    if not verdict:
        return row, "killed" if sim.returncode != 0 else "no-verdict", sim.stdout[-300:]
    failing = [line for line in verdict if " PASS" not in line]
    shutil.rmtree(os.path.join(work, "build"), ignore_errors=True)
    if not passed(sim):
        return row, "killed", failing[-1] if failing else verdict[-1]
    if notes.get(row["id"], ("", ""))[0] != "proved":
        return row, "survived", verdict[-1]
    # A proved row counts only if its proof passes on this copy in this run.
    ok, detail = prove(row, work, args)
    return row, "proved" if ok else "not-proved", detail


MEASURED = "cpu-mutants.tsv"


def run(args):
    global SLOTS
    args.build = os.path.abspath(args.build)
    rows = [row for row in read_table(args.table) if not args.only or row["id"] in args.only]
    SLOTS = Slots(args.jobs)
    # Alone, each copy compiles with build_jobs jobs of its own; under make -j its compile jobs
    # come from the same slots.
    row_slots = SLOTS if SLOTS.shared else Slots(max(1, args.jobs // args.build_jobs))
    # The unmutated benches are the project's own builds, made here if make test has not made them.
    targets = sorted({target_of(row) for row in rows})
    warm = subprocess.run(["make", "-C", ROOT] + targets + [f"JOBS={args.jobs}"],
                          capture_output=True, text=True, pass_fds=SLOTS.pass_fds)
    if warm.returncode != 0:
        print(f"mutants: unmutated build of {' '.join(targets)} failed")
        print(warm.stdout[-400:] + warm.stderr[-400:])
        print("0 passed, 1 failed")
        return 1
    os.makedirs(args.build, exist_ok=True)
    expected = read_expected(args.expected)
    if args.times:
        expected.update(read_expected(os.path.join(args.times, MEASURED)))

    def check_base(suite_test):
        _, test, seed = suite_test.split(":")
        row = next(r for r in rows if r["test"] == suite_test)
        if suite_of(row) == "top":
            area_of(test)
        sim, cpu = simulate(os.path.join(ROOT, target_of(row)), test, seed, args.build, args)
        return sim is not None and passed(sim), cpu

    measured = {}
    base = sorted({row["test"] for row in rows}, key=lambda key: -expected.get(f"base/{key}", 0.0))
    failed_base = []
    for suite_test, (ok, cpu) in Pool(SLOTS).run([(1, check_base, key) for key in base]):
        measured[f"base/{suite_test}"] = (cpu, 0.0)
        if not ok:
            failed_base.append(suite_test)
    for suite_test in sorted(failed_base):
        print(f"mutants: {suite_test} fails on the unmutated design, so it cannot judge a mutant")
    if failed_base:
        print("0 passed, 1 failed")
        return 1
    notes = read_notes(args.notes)
    # The longest rows start first. The first row of each bench fills the compile cache, so the
    # other rows of that bench wait for its build and then compile only the files the fault changed.
    order = sorted(range(len(rows)), key=lambda i: (-expected.get(f"mutant/{rows[i]['id']}", 0.0),
                                                    suite_of(rows[i]) != "top", i))
    first_build = {}
    jobs = []
    for i in order:
        config = tuple(build_of(rows[i])[1])
        built = threading.Event()
        after = first_build.get(config) if shutil.which("ccache") else None
        jobs.append((1, lambda item: run_one(rows[item[0]], notes, args, item[1]), (i, built), after))
        first_build.setdefault(config, built)
    results = {}
    for (i, _), (row, status, detail, cpu) in Pool(row_slots).run(jobs):
        results[i] = status
        measured[f"mutant/{row['id']}"] = (cpu, 0.0)
        print(f"MUTANT {row['id']} {row['unit']}:{row['line']} {status} [{cpu:.0f} s CPU] "
              f"{' '.join(detail.split())[:160]}")
        sys.stdout.flush()
    total = sum(cpu for cpu, _ in measured.values())
    print(f"mutants CPU time {total:.0f} s")
    if args.times:
        write_measured(os.path.join(args.times, MEASURED), measured)
        write_total(args.times, "mutants", total)
    results = [results[i] for i in range(len(rows))]
    waived = {key for key, (kind, _) in notes.items() if kind == "waived"}
    if len(waived) > 2:
        print(f"mutants: {len(waived)} waivers, at most 2 are allowed")
        print("0 passed, 1 failed")
        return 1
    counts = {"killed": 0, "proved": 0, "waived": 0, "known-issue": 0}
    bad = []
    for row, status in zip(rows, results):
        kind, reason = notes.get(row["id"], ("", ""))
        accepted = {"": ["killed"], "proved": ["proved"], "waived": ["survived"],
                    "known-issue": ["survived"]}.get(kind, [])
        # A build error is never a kill, so a row that does not build is only waived, and only
        # when its note says so.
        if kind == "waived" and "does not build" in reason:
            accepted = ["no-build"]
        if status in accepted:
            counts["killed" if status == "killed" else kind] += 1
            if kind:
                print(f"MUTANT {row['id']} {kind}: {reason}")
            continue
        if kind:
            print(f"MUTANT {row['id']} noted {kind} but {status}, so its note does not hold")
        bad.append(row["id"])
    print(f"mutants: {counts['killed']} killed, {counts['proved']} proved equivalent, "
          f"{counts['waived']} waived, {counts['known-issue']} known issues, {len(bad)} failures")
    print(f"{counts['killed'] + counts['proved']} passed, {len(bad)} failed")
    return 1 if bad else 0


def read_notes(path):
    notes = {}
    if path and os.path.exists(path):
        for line in open(path):
            if line.strip() and not line.startswith("#"):
                key, kind, reason = line.rstrip("\n").split("\t")
                notes[key] = (kind, reason)
    return notes


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--table", default=os.path.join(ROOT, "dv/mutants.tsv"))
    draw_parser.add_argument("--file-list", default="rtl/cv_top.f")
    draw_parser.add_argument("--unit-tests", default="dv/mutant_tests.txt")
    draw_parser.add_argument("--count", type=int, default=30)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--table", default=os.path.join(ROOT, "dv/mutants.tsv"))
    run_parser.add_argument("--build", default=os.path.join(ROOT, "build/mutants"))
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs per mutant build")
    # A fault that stops the sequencer runs to the testbench's 400,000-cycle watchdog, which takes
    # about eight minutes on a loaded machine.
    run_parser.add_argument("--timeout", type=int, default=1200)
    run_parser.add_argument("--proof-timeout", type=int, default=3600)
    run_parser.add_argument("--only", nargs="*")
    run_parser.add_argument("--expected", help="expected CPU seconds of each row, longest first")
    run_parser.add_argument("--times", help="folder for the CPU seconds of each row")
    run_parser.add_argument("--notes", default=os.path.join(ROOT, "dv/mutant_notes.tsv"))
    args = parser.parse_args()
    sys.exit(draw(args) if args.command == "draw" else run(args))


if __name__ == "__main__":
    main()
