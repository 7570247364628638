#!/usr/bin/env python3
"""Print cell count, area, slack and route errors of an ORFS run; fail when a figure is missing."""

import glob
import json
import re
import sys


def find(root, pattern):
    hits = glob.glob(f"{glob.escape(root)}/**/{pattern}", recursive=True)
    if not hits:
        sys.exit(f"report: no {pattern} under {root}")
    return hits[0]


def number(text, pattern, what):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        sys.exit(f"report: {what} not found")
    return float(match.group(1))


def metrics(root, name):
    return json.load(open(find(root, name)))


def metric(values, key):
    if key not in values:
        sys.exit(f"report: metric {key} not found")
    return float(values[key])


def main():
    if sys.argv[1] == "--summary":
        summary(sys.argv[2], sys.argv[3:])
        return
    root, stage = sys.argv[1], sys.argv[2]
    stat = open(find(root, "synth_stat.txt")).read()
    top = re.search(r"^=== design hierarchy ===\n(?:.*\n)*?\s+\d+\s+\S+\s+(\S+)$", stat, re.MULTILINE)
    if not top:
        sys.exit("report: design hierarchy not found")
    design = top.group(1)
    cells = number(stat, rf"^\s+(\d+)\s+\S+\s+{re.escape(design)}$", f"cell count of {design}")
    area = number(stat, rf"Chip area for top module '\\{re.escape(design)}':\s+([\d.]+)", "chip area")
    print(f"design={design} cells={int(cells)} area_um2={area:.0f}")
    # Every triplicated register must keep three copies, each with its own flops.
    copies = re.findall(r"^=== (cv_tmr_copy\S*g_copy\[(\d)\]\.u_copy) ===\n(.*?)(?=^===|\Z)", stat,
                        re.MULTILINE | re.DOTALL)
    per_index = [sum(1 for _, index, _ in copies if index == str(k)) for k in range(3)]
    empty = [name for name, _, body in copies if "DFF" not in body]
    print(f"tmr_copies={per_index[0]}/{per_index[1]}/{per_index[2]} copies_without_flops={len(empty)}")
    # A unit may hold no triplicated register at all, cv_top always does.
    if (design == "cv_top" and not copies) or len(set(per_index)) != 1 or empty:
        sys.exit("report: a triplicated register lost a copy")
    report = "2_floorplan_final.rpt" if stage == "synth" else "6_finish.rpt"
    timing = open(find(root, report)).read()
    worst = number(timing, r"worst slack max\s+(-?[\d.]+)", "setup worst slack")
    tns = number(timing, r"tns max\s+(-?[\d.]+)", "setup total negative slack")
    print(f"setup_worst_slack_ps={worst:.1f} setup_tns_ps={tns:.1f}")
    if stage == "synth":
        # The flow's figure above includes the unbuffered reset tree; judge the data paths.
        data = open(find(root, "data_paths.rpt")).read()
        worst = number(data, r"^worst slack max\s+(-?[\d.]+)", "data-path worst slack")
        tns = number(data, r"^tns max\s+(-?[\d.]+)", "data-path total negative slack")
        print(f"data_worst_slack_ps={worst:.1f} data_tns_ps={tns:.1f}")
    if stage == "pnr":
        finish = metrics(root, "6_report.json")
        route = metrics(root, "5_2_route.json")
        hold = metric(finish, "finish__timing__hold__ws")
        drc = metric(route, "detailedroute__route__drc_errors")
        print(f"hold_worst_slack_ps={hold:.1f} route_drc_errors={int(drc)}")
        corners = {}
        for line in open(find(root, "corners.rpt")):
            corner, check, slack = line.split()
            if slack == "none":
                sys.exit(f"report: no {check} path at corner {corner}")
            corners[(corner, check)] = float(slack)
        for corner in ("WC", "BC"):
            if (corner, "setup") not in corners or (corner, "hold") not in corners:
                sys.exit(f"report: corner {corner} missing from corners.rpt")
            print(f"corner={corner} setup_ps={corners[(corner, 'setup')]:.1f} "
                  f"hold_ps={corners[(corner, 'hold')]:.1f}")
        if hold < 0 or min(corners[(corner, "hold")] for corner in ("WC", "BC")) < 0:
            sys.exit("report: negative hold slack")
        if drc != 0:
            sys.exit("report: router DRC violations left")
        worst = min(worst, *(corners[(corner, "setup")] for corner in ("WC", "BC")))
    if worst < 0:
        sys.exit("report: negative setup slack")


def summary(logs, units):
    """One line for each layout of make pnr from its log, and a failure if any missed."""
    missed = 0
    for unit in units:
        try:
            status = int(open(f"{logs}/{unit}.rc").read())
            lines = open(f"{logs}/{unit}.log").read().splitlines()
        except (OSError, ValueError):
            status, lines = None, []
        figures = [line for line in lines if line.startswith(("setup_worst", "hold_worst", "corner="))]
        verdict = [line for line in lines if line.startswith("report:")]
        if status == 0 and figures:
            result = "meets every figure"
        else:
            missed += 1
            result = verdict[-1] if verdict else "stopped before its report, see its log"
        print(f"{unit}: {result}")
        for line in figures:
            print(f"  {line}")
    print(f"pnr: {len(units) - missed} of {len(units)} layouts meet every figure")
    if missed:
        sys.exit(1)


if __name__ == "__main__":
    main()
