#!/usr/bin/env python3
"""Print the paths that run from an input of a layout part straight to one of its outputs, with no
register between, from the part's RTL elaborated alone by yosys."""

import argparse
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
# The cone search stops at these cells, so a path through a flop or a RAM is not straight.
STATE_CELLS = ("$dff,$dffe,$sdff,$sdffe,$sdffce,$adff,$adffe,$aldff,$aldffe,$dffsr,$dffsre,"
               "$mem_v2,$memwr_v2,$memrd_v2")
RESETS = {"clk", "rst_ni", "rst_por_ni"}


def parts(config, prefix, sram_bytes):
    text = open(config).read().replace("\\\n", " ")
    entries = re.search(r"^PARTS\s*=(.*)$", text, re.MULTILINE).group(1).split()
    rows = str(sram_bytes // 64 // 8)
    names = [entry.split(":")[0] for entry in entries]
    seen = {}
    for entry in entries:
        fields = entry.split(":")
        # A split part is laid out by its own parts
        if not fields[0].startswith(prefix) or any(name.startswith(fields[0] + ".") for name in names):
            continue
        parameters = tuple(field.replace("$(SRAM_ROWS)", rows).replace("$(SRAM_BYTES)", str(sram_bytes))
                           for field in fields[2:])
        seen.setdefault((fields[1], parameters), []).append(fields[0])
    return seen


def yosys(script, folder):
    path = os.path.join(folder, "run.ys")
    with open(path, "w") as handle:
        handle.write(script)
    result = subprocess.run(["yosys", "-q", "-s", path], cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"thru_paths: yosys failed\n{result.stderr[-600:]}")


def listed(path):
    return [line.strip().split("/")[-1] for line in open(path) if line.strip()]


def straight(module, parameters, folder):
    values = " ".join(f"-G {parameter}" for parameter in parameters)
    front = (f"read_slang -f rtl/cv_top.f --top {module} {values}\nhierarchy -top {module}\n"
             "proc\nflatten\nopt_clean\n")
    inputs = os.path.join(folder, "inputs.txt")
    yosys(front + f"tee -q -o {inputs} select -list i:*\n", folder)
    names = [name for name in listed(inputs) if name not in RESETS]
    script = front
    for index, name in enumerate(names):
        script += f"tee -q -o {folder}/out{index}.txt select -list i:{name} %co*:-{STATE_CELLS} o:* %i\n"
    yosys(script, folder)
    return [(name, sorted(listed(f"{folder}/out{index}.txt"))) for index, name in enumerate(names)
            if listed(f"{folder}/out{index}.txt")]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--config", default=os.path.join(ROOT, "syn/config.mk"))
    parser.add_argument("--prefix", default="u_sram_ctrl.")
    parser.add_argument("--sram-bytes", type=int, default=65536)
    args = parser.parse_args()
    print("| part | input | outputs |")
    print("|---|---|---|")
    with tempfile.TemporaryDirectory() as folder:
        for (module, parameters), instances in parts(args.config, args.prefix, args.sram_bytes).items():
            for name, outputs in straight(module, parameters, folder):
                print(f"| {module} | {name} | {' '.join(outputs)} |")
            sys.stdout.flush()


if __name__ == "__main__":
    main()
