#!/usr/bin/env python3
import argparse
import collections
import re
import sys

TARGET = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")
EXCLUSION = re.compile(r"^(rtl/\S+):(\d+)(?:-(\d+))?\s+(\S.*)$")
COVER_EXCLUSION = re.compile(r"^(cp_[a-z0-9_]+)\s+(\S.*)$")
PLAN_NAME = re.compile(r"``(cp_[a-z0-9_]+)``")


def line_set(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, raw in enumerate(handle, 1):
            raw = raw.rstrip("\n")
            if not raw or raw.startswith("#"):
                continue
            match = POINT.match(raw)
            if not match:
                sys.exit(f"{path}:{number}: cannot parse coverage line")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def read_exclusions(path):
    exclusions = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            match = EXCLUSION.match(text)
            if not match or len(match.group(4).split()) < 3:
                sys.exit(f"{path}:{number}: expected 'rtl/file:first[-last] reason'")
            first = int(match.group(2))
            exclusions.append((match.group(1), first, int(match.group(3) or first), number))
    return exclusions


def read_cover_exclusions(path):
    names = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            match = COVER_EXCLUSION.match(text)
            if not match or len(match.group(2).split()) < 3:
                sys.exit(f"{path}:{number}: expected 'cp_name reason of three words or more'")
            if match.group(1) in names:
                sys.exit(f"{path}:{number}: {match.group(1)} is listed twice")
            names[match.group(1)] = match.group(2)
    return names


# The plan's tables end at its Code coverage section, and a name there is the last cell of a row.
def read_plan_names(path):
    with open(path) as handle:
        text = handle.read().split("\nCode coverage\n")[0]
    names = set()
    for row in re.split(r"\n   \* - ", text):
        cells = re.split(r"\n     - ", row)
        if len(cells) >= 5:
            names.update(PLAN_NAME.findall(cells[4]))
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-files", default="dv/checkers/cv_cover_points",
                        help="path prefix of the checker files that hold the cover points")
    parser.add_argument("--cover-exclusions", required=True)
    parser.add_argument("--plan", required=True)
    options = parser.parse_args()

    points = read_points(options.data)
    exclusions = read_exclusions(options.exclusions)
    cover_exclusions = read_cover_exclusions(options.cover_exclusions)
    plan_names = read_plan_names(options.plan)
    if not plan_names:
        sys.exit(f"{options.plan}: no cover point names in the tables")
    used = set()

    def excluded(name, line):
        for file, first, last, number in exclusions:
            if file == name and first <= line <= last:
                used.add(number)
                return True
        return False

    # A line is hit when any block or arm that holds it ran. A branch is one arm, summed over
    # every instance and parameter set.
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    for point in points:
        name = point.get("f", "")
        if (name.startswith(options.cover_files) and name.endswith(".sv")
                and point.get("t") not in ("line", "branch")):
            covers[point.get("o", "")] += point["count"]
        if not name.startswith("rtl/") or point.get("t") not in ("line", "branch"):
            continue
        for line in line_set(point.get("S", "")):
            if not excluded(name, line):
                lines[(name, line)] = max(lines[(name, line)], point["count"])
        if point["t"] == "branch" and not excluded(name, int(point["l"])):
            branches[(name, point["l"], point.get("n"), point.get("o"))] += point["count"]

    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in lines.items():
        table[name][0] += count > 0
        table[name][1] += 1
    for (name, *_), count in branches.items():
        table[name][2] += count > 0
        table[name][3] += 1
    if not table:
        sys.exit(f"{options.data}: no RTL coverage points")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    def row_text(name, row):
        return (f"{name:44} {f'{row[0]}/{row[1]}':>15} {percent(row[0], row[1]):6.1f} "
                f"{f'{row[2]}/{row[3]}':>15} {percent(row[2], row[3]):6.1f}")

    print(f"{'file':44} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    total = [0, 0, 0, 0]
    for name in sorted(table):
        total = [a + b for a, b in zip(total, table[name])]
        print(row_text(name, table[name]))
    print(row_text("total", total))
    line_total, branch_total = percent(total[0], total[1]), percent(total[2], total[3])
    print(f"exclusions: {len(exclusions)} ranges")

    hit = sorted(key for key, count in covers.items() if count)
    missed = sorted(key for key, count in covers.items() if not count)
    print(f"cover points: {len(hit)}/{len(covers)} hit, {len(cover_exclusions)} listed")
    for label in missed:
        state = "listed" if label in cover_exclusions else "FAIL"
        print(f"  {state} not hit: {label}")

    # A plan name is written as one point of that name or as points named after it per case.
    unwritten = sorted(name for name in plan_names
                       if not any(key == name or key.startswith(name + "_") for key in covers))
    print(f"plan names: {len(plan_names) - len(unwritten)}/{len(plan_names)} written")
    for name in unwritten:
        state = "listed" if name in cover_exclusions else "FAIL"
        print(f"  {state} not written: {name}")

    failed = False
    for file, first, last, number in exclusions:
        if number not in used:
            print(f"FAIL exclusion {file}:{first}-{last} matches no coverage point")
            failed = True
    if not covers:
        print(f"FAIL no cover points from {options.cover_files}*.sv")
        failed = True
    if any(name not in cover_exclusions for name in unwritten):
        failed = True
    if any(label not in cover_exclusions for label in missed):
        failed = True
    for name in sorted(cover_exclusions):
        if name not in covers and name not in unwritten:
            print(f"FAIL cover exclusion {name} names no cover point and no unwritten plan name")
            failed = True
        elif covers[name]:
            print(f"FAIL cover exclusion {name} was hit")
            failed = True
    for label, value in (("line", line_total), ("branch", branch_total)):
        if value < TARGET:
            print(f"FAIL {label} coverage {value:.1f}% is below {TARGET:.0f}%")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
