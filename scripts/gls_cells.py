#!/usr/bin/env python3
"""Write a copy of a netlist with every standard cell replaced by its Liberty function."""

import argparse
import gzip
import re
import sys


# LIBERTY READER
def open_text(path):
    if path.endswith(".gz"):
        return gzip.open(path, "rt")
    return open(path)


class Group:
    def __init__(self, kind, args):
        self.kind = kind
        self.args = args
        self.attrs = {}
        self.children = []


HEADER = re.compile(r"^\s*(\w+)\s*\(([^)]*)\)\s*\{\s*$")
SIMPLE = re.compile(r'^\s*(\w+)\s*:\s*("(?:[^"]*)"|[^;]*?)\s*;')


def read_cells(path, wanted):
    """Cell groups named in wanted, with their pins and state groups. Tables are skipped."""
    cells = {}
    stack = []
    skip_depth = 0
    with open_text(path) as handle:
        for line in handle:
            stripped = line.strip()
            if skip_depth:
                skip_depth += stripped.count("{") - stripped.count("}")
                continue
            header = HEADER.match(line)
            if header:
                kind, args = header.group(1), header.group(2).strip().strip('"')
                if not stack and kind != "library":
                    skip_depth = 1
                    continue
                if kind == "cell" and args not in wanted:
                    skip_depth = 1
                    continue
                if len(stack) >= 1 and stack[-1].kind == "library" and kind != "cell":
                    skip_depth = 1
                    continue
                if stack and stack[-1].kind == "pin" or kind in ("timing", "internal_power",
                                                                 "leakage_power", "pg_pin"):
                    skip_depth = 1
                    continue
                group = Group(kind, args)
                if stack:
                    stack[-1].children.append(group)
                stack.append(group)
                if kind == "cell":
                    cells[args] = group
                continue
            if stripped.startswith("}"):
                if stack:
                    stack.pop()
                continue
            simple = SIMPLE.match(line)
            if simple and stack:
                stack[-1].attrs[simple.group(1)] = simple.group(2).strip('"').strip()
    return cells


# BOOLEAN FUNCTIONS
# Liberty precedence from high to low: postfix ' and prefix !, then ^, then * & or a space,
# then + and |.
TOKEN = re.compile(r"\s*(?:(\w+)|(.))")


def tokens(text):
    out = []
    for match in TOKEN.finditer(text):
        if match.group(1):
            out.append(("id", match.group(1)))
        elif match.group(2).strip():
            out.append(("op", match.group(2)))
    return out


class Parser:
    def __init__(self, text, names):
        self.items = tokens(text)
        self.position = 0
        self.names = names

    def peek(self):
        return self.items[self.position] if self.position < len(self.items) else (None, None)

    def take(self):
        item = self.peek()
        self.position += 1
        return item

    def parse(self):
        result = self.parse_or()
        if self.position != len(self.items):
            raise ValueError("trailing tokens")
        return result

    def parse_or(self):
        terms = [self.parse_and()]
        while self.peek() in (("op", "+"), ("op", "|")):
            self.take()
            terms.append(self.parse_and())
        return terms[0] if len(terms) == 1 else "(" + " | ".join(terms) + ")"

    def parse_and(self):
        terms = [self.parse_xor()]
        while True:
            kind, value = self.peek()
            if (kind, value) in (("op", "*"), ("op", "&")):
                self.take()
                terms.append(self.parse_xor())
            elif kind == "id" or (kind, value) in (("op", "("), ("op", "!")):
                terms.append(self.parse_xor())
            else:
                break
        return terms[0] if len(terms) == 1 else "(" + " & ".join(terms) + ")"

    def parse_xor(self):
        terms = [self.parse_unary()]
        while self.peek() == ("op", "^"):
            self.take()
            terms.append(self.parse_unary())
        return terms[0] if len(terms) == 1 else "(" + " ^ ".join(terms) + ")"

    def parse_unary(self):
        if self.peek() == ("op", "!"):
            self.take()
            return "(~" + self.parse_unary() + ")"
        value = self.parse_primary()
        while self.peek() == ("op", "'"):
            self.take()
            value = "(~" + value + ")"
        return value

    def parse_primary(self):
        kind, value = self.take()
        if (kind, value) == ("op", "("):
            inner = self.parse_or()
            if self.take() != ("op", ")"):
                raise ValueError("missing )")
            return inner
        if kind == "id":
            if value in ("0", "1"):
                return "1'b" + value
            if value not in self.names:
                raise ValueError("unknown name " + value)
            return value
        raise ValueError("unexpected token %r" % (value,))


def expression(text, names):
    return Parser(text, names).parse()


# CELL FUNCTIONS
class Template:
    """A cell's outputs and state as expressions over its pin names."""

    def __init__(self, name, cell):
        pins = [child for child in cell.children if child.kind == "pin"]
        self.name = name
        self.inputs = [pin.args for pin in pins if pin.attrs.get("direction") == "input"]
        self.outputs = {}
        self.states = []
        names = set(self.inputs)
        groups = [child for child in cell.children if child.kind in ("ff", "latch")]
        for group in groups:
            names.update(part.strip() for part in group.args.split(","))
        for group in groups:
            variables = [part.strip() for part in group.args.split(",")]
            clear = group.attrs.get("clear")
            preset = group.attrs.get("preset")
            if clear and preset:
                raise ValueError("clear and preset together are not modelled")
            state = {
                "kind": group.kind,
                "variables": variables,
                "clear": expression(clear, names) if clear else None,
                "preset": expression(preset, names) if preset else None,
            }
            if group.kind == "ff":
                state["event"] = group.attrs["clocked_on"].strip()
                if state["event"].lstrip("!").strip() not in self.inputs:
                    raise ValueError("clocked_on is not a plain pin")
                if clear or preset:
                    raise ValueError("asynchronous clear or preset is not modelled")
                state["next"] = expression(group.attrs["next_state"], names)
            else:
                state["enable"] = expression(group.attrs["enable"], names)
                state["next"] = expression(group.attrs["data_in"], names)
            self.states.append(state)
        for pin in pins:
            if pin.attrs.get("direction") != "output":
                continue
            function = pin.attrs.get("function")
            if function is None:
                raise ValueError("output %s has no function" % pin.args)
            self.outputs[pin.args] = expression(function, names)

    def write(self, connections, number):
        """Lines for one instance, with pins replaced by the connected nets."""
        nets = {pin: "(" + net + " )" for pin, net in connections.items()}
        for pin in self.inputs:
            if pin not in nets:
                raise ValueError("%s: input %s is not connected" % (self.name, pin))
        lines = []
        for index, state in enumerate(self.states):
            variable = "gls_state_%d_%d" % (number, index)
            true_name, *other = state["variables"]
            nets[true_name] = variable
            if other:
                nets[other[0]] = "(~" + variable + ")"
            lines.append("  logic %s;" % variable)
            next_value = substitute(state["next"], nets)
            if state["kind"] == "ff":
                event = state["event"]
                edge = "negedge" if event.startswith("!") else "posedge"
                clock = connections[event.lstrip("!").strip()]
                lines.append("  always_ff @(%s %s ) %s <= %s;" % (edge, clock, variable, next_value))
            else:
                body = "if (%s) %s = %s;" % (substitute(state["enable"], nets), variable, next_value)
                if state["preset"]:
                    body = "if (%s) %s = 1'b1; else %s" % (
                        substitute(state["preset"], nets), variable, body)
                if state["clear"]:
                    body = "if (%s) %s = 1'b0; else %s" % (
                        substitute(state["clear"], nets), variable, body)
                lines.append("  always_latch %s" % body)
        for pin, function in self.outputs.items():
            if pin in connections and connections[pin]:
                lines.append("  assign %s = %s;" % (connections[pin], substitute(function, nets)))
        return lines


NAME = re.compile(r"(?<!')\b[A-Za-z_]\w*\b")


def substitute(text, nets):
    return NAME.sub(lambda match: nets.get(match.group(0), match.group(0)), text)


# NETLIST REWRITE
# Cells are written in place rather than as modules of their own, because Verilator was still
# elaborating the half million cell instances of the 64 KiB netlist after 55 minutes. Macros and
# the netlist's own modules stay as they are.
INSTANCE = re.compile(r"^(\s*)([A-Za-z_][\w$]*)\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\((.*?)\);", re.S | re.M)
PIN = re.compile(r"\.(\w+)\s*\(\s*(.*?)\s*\)\s*(?=,|$)", re.S)


def rewrite(text, templates):
    count = 0
    used = set()

    def replace(match):
        nonlocal count
        cell = match.group(2)
        if cell not in templates:
            return match.group(0)
        connections = {pin: net.strip() for pin, net in PIN.findall(match.group(4))}
        count += 1
        used.add(cell)
        return "\n".join(templates[cell].write(connections, count))

    return INSTANCE.sub(replace, text), count, used


def cell_names(paths):
    names = set()
    pattern = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
    for path in paths:
        with open_text(path) as handle:
            for line in handle:
                match = pattern.match(line)
                if match:
                    names.add(match.group(1))
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("liberty", nargs="+")
    args = parser.parse_args()

    known = cell_names(args.liberty)
    with open(args.netlist) as handle:
        text = handle.read()
    used = {match.group(2) for match in INSTANCE.finditer(text)} & known
    if not used:
        sys.exit("no cell of the Liberty files is used in " + args.netlist)

    cells = {}
    for path in args.liberty:
        cells.update(read_cells(path, used))
    missing = used - set(cells)
    if missing:
        sys.exit("cells without a Liberty group: " + " ".join(sorted(missing)))
    templates = {}
    for name in sorted(used):
        try:
            templates[name] = Template(name, cells[name])
        except (ValueError, KeyError) as error:
            sys.exit("%s: %s" % (name, error))

    try:
        text, count, written = rewrite(text, templates)
    except ValueError as error:
        sys.exit(str(error))
    if written != used:
        sys.exit("cells left unwritten: " + " ".join(sorted(used - written)))
    header = ("// Generated by scripts/gls_cells.py from %s and the Liberty functions of its cells."
              " Do not edit.\n" % args.netlist.split("/")[-1])
    with open(args.out, "w") as handle:
        handle.write(header + text)
    print("%d instances of %d cells written from their Liberty functions to %s" %
          (count, len(used), args.out))


if __name__ == "__main__":
    main()
