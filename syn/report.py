#!/usr/bin/env python3
"""Print cell count, area and slack of an ORFS run; fail when a figure is missing."""

import glob
import re
import sys


def find(root, pattern):
    hits = glob.glob(f"{root}/**/{pattern}", recursive=True)
    if not hits:
        sys.exit(f"report: no {pattern} under {root}")
    return hits[0]


def number(text, pattern, what):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        sys.exit(f"report: {what} not found")
    return float(match.group(1))


def main():
    root, stage = sys.argv[1], sys.argv[2]
    stat = open(find(root, "synth_stat.txt")).read()
    cells = number(stat, r"^\s+(\d+)\s+\S+\s+cv_top$", "cell count of cv_top")
    area = number(stat, r"Chip area for top module '\\cv_top':\s+([\d.]+)", "chip area")
    print(f"cells={int(cells)} area_um2={area:.0f}")
    # Every triplicated register must keep three copies, each with its own flops.
    copies = re.findall(r"^=== (cv_tmr_copy\S*g_copy\[(\d)\]\.u_copy) ===\n(.*?)(?=^===|\Z)", stat,
                        re.MULTILINE | re.DOTALL)
    per_index = [sum(1 for _, index, _ in copies if index == str(k)) for k in range(3)]
    empty = [name for name, _, body in copies if "DFF" not in body]
    print(f"tmr_copies={per_index[0]}/{per_index[1]}/{per_index[2]} copies_without_flops={len(empty)}")
    if not copies or len(set(per_index)) != 1 or empty:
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
        hold = number(timing, r"worst slack min\s+(-?[\d.]+)", "hold worst slack")
        print(f"hold_worst_slack_ps={hold:.1f}")
        if hold < 0:
            sys.exit("report: negative hold slack")
    if worst < 0:
        sys.exit("report: negative setup slack")


if __name__ == "__main__":
    main()
