#!/usr/bin/env python3
"""Print the cells of every top-level unit of cv_top from the synthesis statistics."""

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


def instance_path(module):
    return "cv_top" if module == "cv_top" else module.partition("$")[2]


def inside(module, prefix):
    path = instance_path(module)
    return path == prefix or path.startswith(prefix + ".")


def sums(entries):
    cells = sum(entry["cells"] for entry in entries)
    macros = sum(entry["macros"] for entry in entries)
    flops = sum(entry["flops"] for entry in entries)
    area = sum(entry["area"] for entry in entries)
    return cells - macros, flops, macros, area


def read_list(config, name):
    """Instance names of one list of the flow configuration."""
    text = open(config).read().replace("\\\n", " ")
    match = re.search(rf"^{name}\s*=(.*)$", text, re.MULTILINE)
    if not match:
        sys.exit(f"units: no {name} list in {config}")
    return [pair.split(":")[0] for pair in match.group(1).split()]


def layouts(units, parts):
    """Units laid out whole, then the parts of the units that are split."""
    split = [unit for unit in units if any(part.startswith(unit + ".") for part in parts)]
    return [unit for unit in units if unit not in split] + parts, split


def unit_parts(root, config, unit):
    """Cells of the parts and of the own logic of one split unit, synthesized alone."""
    parts = [part for part in read_list(config, "PARTS") if part.startswith(unit + ".")]
    if not parts:
        sys.exit(f"units: {unit} has no parts in {config}")
    hits = glob.glob(f"{glob.escape(root)}/**/synth_stat.txt", recursive=True)
    if not hits:
        sys.exit(f"units: no synth_stat.txt under {root}")
    text = open(hits[0]).read()
    modules = read_modules(text)
    tops = [module for module in modules if "$" not in module]
    if len(tops) != 1:
        sys.exit(f"units: {root} does not hold one unit synthesized alone")
    top = tops[0]
    total = re.search(rf"^\s+(\d+)\s+\S+\s+{re.escape(top)}$", text, re.MULTILINE)
    if not total:
        sys.exit(f"units: {top} statistics not found")

    print(f"| {unit} part | module | standard cells | flops | macros |")
    print("|---|---|---|---|---|")
    left = set(modules)
    grand = [0, 0, 0]
    too_large = []
    for part in parts:
        prefix = f"{top}.{part[len(unit) + 1:]}"
        found = [module for module in modules if inside(module, prefix)]
        heads = [module for module in found if instance_path(module) == prefix]
        if len(heads) != 1:
            sys.exit(f"units: {prefix} is not a module of its own in the netlist (flattened?)")
        left -= set(found)
        figures = sums([modules[name] for name in found])
        grand = [a + b for a, b in zip(grand, figures[:3])]
        print(f"| {part} | {heads[0].partition('$')[0]} | {figures[0]:,} | {figures[1]:,} | {figures[2]} |")
        if figures[0] > LAYOUT_LIMIT:
            too_large.append(part)
    figures = sums([modules[name] for name in left])
    grand = [a + b for a, b in zip(grand, figures[:3])]
    print(f"| (own logic of {unit}) | {top} | {figures[0]:,} | {figures[1]:,} | {figures[2]} |")
    print(f"| total | | {grand[0]:,} | {grand[1]:,} | {grand[2]} |")
    if figures[0] > LAYOUT_LIMIT:
        too_large.append(f"{unit}(own logic)")
    if grand[0] + grand[2] != int(total.group(1)):
        sys.exit(f"units: part sums give {grand[0] + grand[2]} cells, the hierarchy {total.group(1)}")
    if too_large:
        print(f"above {LAYOUT_LIMIT:,} standard cells: {' '.join(too_large)}")


def main():
    if sys.argv[1] == "--unit":
        unit_parts(*sys.argv[2:5])
        return
    if sys.argv[1] in ("--list", "--paths"):
        units = read_list(sys.argv[2], "UNITS")
        parts = read_list(sys.argv[2], "PARTS")
        instances = layouts(units, parts)[0]
        if sys.argv[1] == "--paths":
            # Timing tools separate the levels of the netlist with a slash
            for unit in units:
                instances = [name.replace(unit + ".", unit + "/", 1) if name.startswith(unit + ".")
                             else name for name in instances]
        print(" ".join(instances))
        return
    enforce_limit = sys.argv[1] == "--limit"
    root, config = sys.argv[2:4] if enforce_limit else sys.argv[1:3]
    units = read_list(config, "UNITS")
    parts = read_list(config, "PARTS")
    hits = glob.glob(f"{glob.escape(root)}/**/synth_stat.txt", recursive=True)
    if not hits:
        sys.exit(f"units: no synth_stat.txt under {root}")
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

    # Split units by part, with the parent's own logic, which no layout holds
    laid_out, split = layouts(units, parts)
    too_large = []
    for unit in split:
        print()
        print(f"| {unit} part | module | standard cells | flops | macros |")
        print("|---|---|---|---|---|")
        _, found = members(unit)
        left = set(found)
        for part in parts:
            if not part.startswith(unit + "."):
                continue
            module, part_found = members(part)
            left -= set(part_found)
            figures = sums([modules[name] for name in part_found])
            print(f"| {part} | {module} | {figures[0]:,} | {figures[1]:,} | {figures[2]} |")
        figures = sums([modules[name] for name in left])
        print(f"| (own logic of {unit}) | | {figures[0]:,} | {figures[1]:,} | {figures[2]} |")
        if figures[0] > LAYOUT_LIMIT:
            too_large.append(f"{unit}(own logic)")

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
