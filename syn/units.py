#!/usr/bin/env python3
"""Print the cells of every top-level unit of cv_top, or of one unit or part synthesized alone,
from the synthesis statistics."""

import glob
import re
import sys

SECTION = re.compile(r"^=== (.+) ===$")
COUNT = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)$")
AREA = re.compile(r"^\s+Chip area for (?:top )?module '\\(\S+)': ([\d.]+)$")
LAYOUT_LIMIT = 40000
TOTAL = re.compile(r"^\s+(\d+)\s+\S+\s+cv_top$", re.MULTILINE)


def read_modules(text):
    """Local cell count, flops, macros and area of every module section."""
    modules = {}
    name = None
    for line in text.splitlines():
        header = SECTION.match(line)
        if header and header.group(1) == "design hierarchy":
            break
        if header:
            name = header.group(1)
            modules[name] = {"cells": None, "flops": 0, "macros": 0, "area": None, "in_cells": False}
            continue
        if name is None:
            continue
        entry = modules[name]
        area_line = AREA.match(line)
        if area_line and area_line.group(1) == name:
            entry["area"] = float(area_line.group(2))
            continue
        match = COUNT.match(line)
        if not match:
            continue
        count, kind = int(match.group(1)), match.group(3)
        if kind == "cells":
            entry["cells"] = count
            entry["in_cells"] = True
        elif kind == "submodules":
            entry["in_cells"] = False
        elif entry["in_cells"]:
            if kind.startswith("fakeram"):
                entry["macros"] += count
            elif "DFF" in kind:
                entry["flops"] += count
    # A module made only of submodules (cv_top once its glue logic is gone) prints no cell line.
    for entry in modules.values():
        if entry["cells"] is None and entry["area"] == 0.0:
            entry["cells"] = 0
    missing = [module for module, entry in modules.items()
               if entry["cells"] is None or entry["area"] is None]
    if missing:
        sys.exit(f"units: no cell count or area for {missing[0]}")
    return modules


def instance_path(module, top="cv_top"):
    return top if module == top else module.partition("$")[2]


def inside(module, prefix, top="cv_top"):
    path = instance_path(module, top)
    return path == prefix or path.startswith(prefix + ".")


def sums(entries):
    cells = sum(entry["cells"] for entry in entries)
    macros = sum(entry["macros"] for entry in entries)
    flops = sum(entry["flops"] for entry in entries)
    area = sum(entry["area"] for entry in entries)
    return cells - macros, flops, macros, area


def stat_files(root):
    """The statistics of the run in root itself, not of a unit run in a folder below it."""
    hits = glob.glob(f"{glob.escape(root)}/reports/**/synth_stat.txt", recursive=True)
    if len(hits) != 1:
        sys.exit(f"units: {len(hits)} synth_stat.txt files under {root}/reports, expected one")
    return hits


def config_text(config):
    return open(config).read().replace("\\\n", " ")


def list_entries(text, name):
    """Entries of one list of the flow configuration."""
    match = re.search(rf"^{name}\s*=(.*)$", text, re.MULTILINE)
    if not match:
        sys.exit(f"units: no {name} list in the flow configuration")
    return match.group(1).split()


def read_list(config, name):
    """Instance names of one list of the flow configuration."""
    return [pair.split(":")[0] for pair in list_entries(config_text(config), name)]


def layouts(units, parts):
    """Units and parts laid out whole, and the split ones, whose parts are listed below them."""
    split = [name for name in units + parts if any(part.startswith(name + ".") for part in parts)]
    return [name for name in units + parts if name not in split], split


def direct_parts(name, parts):
    """Parts of a split unit or part that no other part below it holds."""
    below = [part for part in parts if part.startswith(name + ".")]
    return [part for part in below
            if not any(part.startswith(other + ".") for other in below if other != part)]


def slash_path(name, instances):
    """Instance path with a slash at every boundary of a kept module, as timing tools name it."""
    characters = list(name)
    for other in instances:
        if name.startswith(other + "."):
            characters[len(other)] = "/"
    return "".join(characters)


def split_tables(unit_list, parts, members, modules):
    """Print one table for each split unit or part; return the own logic above the limit."""
    too_large = []
    for unit in unit_list:
        print()
        print(f"| {unit} part | module | standard cells | flops | macros |")
        print("|---|---|---|---|---|")
        _, found = members(unit)
        left = set(found)
        for part in direct_parts(unit, parts):
            module, part_found = members(part)
            left -= set(part_found)
            figures = sums([modules[name] for name in part_found])
            print(f"| {part} | {module} | {figures[0]:,} | {figures[1]:,} | {figures[2]} |")
        figures = sums([modules[name] for name in left])
        print(f"| (own logic of {unit}) | | {figures[0]:,} | {figures[1]:,} | {figures[2]} |")
        if figures[0] > LAYOUT_LIMIT:
            too_large.append(f"{unit}(own logic)")
    return too_large


def unit_alone(unit, root, config):
    """Cells of one unit or part synthesized alone as the top, by its parts and own logic."""
    text = config_text(config)
    entries = [entry.split(":") for name in ("UNITS", "PARTS") for entry in list_entries(text, name)]
    design = next((entry[1] for entry in entries if entry[0] == unit), None)
    if design is None:
        sys.exit(f"units: {unit} is not in UNITS or PARTS")
    parts = [entry[0][len(unit) + 1:] for entry in entries if entry[0].startswith(unit + ".")]
    hits = stat_files(root)
    text = open(hits[0]).read()
    modules = read_modules(text)
    if design not in modules:
        sys.exit(f"units: {design} statistics not found")
    # A design without kept submodules prints no hierarchy section, only its own cells.
    total = re.search(rf"^\s+(\d+)\s+\S+\s+{re.escape(design)}$", text, re.MULTILINE)
    if total:
        total = int(total.group(1))
    elif len(modules) == 1 and "=== design hierarchy ===" not in text:
        total = modules[design]["cells"]
    else:
        sys.exit(f"units: {design} statistics not found")

    def members(instance):
        found = [module for module in modules if inside(module, instance, design)]
        top = [module for module in found if instance_path(module, design) == instance]
        if len(top) != 1:
            name = unit + instance[len(design):]
            sys.exit(f"units: {name} is not a module of its own in the netlist (flattened?)")
        return top[0].partition("$")[0], found

    print(f"| {unit} part | module | standard cells | flops | macros |")
    print("|---|---|---|---|---|")
    left = set(modules)
    too_large = []
    below = [design + "." + part for part in parts]
    split = layouts([], below)[1]
    for part in direct_parts(design, below):
        module, found = members(part)
        left -= set(found)
        figures = sums([modules[name] for name in found])
        print(f"| {unit}.{part[len(design) + 1:]} | {module} | {figures[0]:,} | {figures[1]:,} | {figures[2]} |")
        # A split part is laid out by its own parts, which the tables below check
        if figures[0] > LAYOUT_LIMIT and part not in split:
            too_large.append(f"{unit}.{part[len(design) + 1:]}")
    figures = sums([modules[name] for name in left])
    print(f"| (own logic of {unit}) | | {figures[0]:,} | {figures[1]:,} | {figures[2]} |")
    if figures[0] > LAYOUT_LIMIT:
        too_large.append(f"{unit}(own logic)")
    grand = sums(modules.values())
    print(f"| total | {design} | {grand[0]:,} | {grand[1]:,} | {grand[2]} |")
    if grand[0] + grand[2] != total:
        sys.exit(f"units: module sums give {grand[0] + grand[2]} cells, the hierarchy {total}")
    # Parts that are split again, by their own parts
    too_large += split_tables(split, below, members, modules)
    if too_large:
        print(f"above {LAYOUT_LIMIT:,} standard cells: {' '.join(too_large)}")


def main():
    if sys.argv[1] in ("--list", "--paths", "--split-paths"):
        units = read_list(sys.argv[2], "UNITS")
        parts = read_list(sys.argv[2], "PARTS")
        laid_out, split = layouts(units, parts)
        instances = split if sys.argv[1] == "--split-paths" else laid_out
        if sys.argv[1] != "--list":
            instances = [slash_path(name, units + parts) for name in instances]
        print(" ".join(instances))
        return
    if sys.argv[1] == "--unit":
        unit_alone(*sys.argv[2:5])
        return
    enforce_limit = sys.argv[1] == "--limit"
    root, config = sys.argv[2:4] if enforce_limit else sys.argv[1:3]
    units = read_list(config, "UNITS")
    parts = read_list(config, "PARTS")
    hits = stat_files(root)
    text = open(hits[0]).read()
    modules = read_modules(text)
    total = TOTAL.search(text)
    if "cv_top" not in modules or not total:
        sys.exit("units: cv_top statistics not found")

    def members(instance):
        prefix = f"cv_top.{instance}"
        found = [module for module in modules if inside(module, prefix)]
        top = [module for module in found if instance_path(module) == prefix]
        if len(top) != 1:
            sys.exit(f"units: {prefix} is not a module of its own in the netlist (flattened?)")
        return top[0].partition("$")[0], found

    rows = []
    counted = set()
    for unit in units:
        module, found = members(unit)
        counted.update(found)
        rows.append((unit, module, [modules[name] for name in found]))
    rest = [module for module in modules if module not in counted]
    rows.append(("(top level and anything not listed)", "cv_top", [modules[module] for module in rest]))

    print("| unit instance | module | standard cells | flops | macros | area um2 |")
    print("|---|---|---|---|---|---|")
    grand = [0, 0, 0, 0.0]
    for unit, module, entries in rows:
        figures = sums(entries)
        grand = [a + b for a, b in zip(grand, figures)]
        print(f"| {unit} | {module} | {figures[0]:,} | {figures[1]:,} | {figures[2]} | {figures[3]:,.0f} |")
    print(f"| total | | {grand[0]:,} | {grand[1]:,} | {grand[2]} | {grand[3]:,.0f} |")
    if grand[0] + grand[2] != int(total.group(1)):
        sys.exit(f"units: unit sums give {grand[0] + grand[2]} cells, the hierarchy {total.group(1)}")

    # Split units and parts by part, with the parent's own logic, which no layout holds
    laid_out, split = layouts(units, parts)
    too_large = split_tables(split, parts, members, modules)

    for instance in laid_out:
        _, found = members(instance)
        if sums([modules[name] for name in found])[0] > LAYOUT_LIMIT:
            too_large.append(instance)
    if too_large:
        print(f"above {LAYOUT_LIMIT:,} standard cells: {' '.join(too_large)}")
    if enforce_limit and too_large:
        sys.exit(f"units: above {LAYOUT_LIMIT:,} standard cells, no layout split: {' '.join(too_large)}")


if __name__ == "__main__":
    main()
