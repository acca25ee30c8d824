#!/usr/bin/env python3
# ============================================================================
# gl_model.py : simulation model of a unit netlist
# ============================================================================
"""Write a unit netlist with each standard cell replaced by its function.

Usage: gl_model.py [--rename OLD=NEW] NETLIST LIB [LIB ...] > model.v

Every instance of a Liberty cell becomes one continuous assignment per output
with the cell's function over the nets on its pins, and every flop one always
block. Verilator would inline a cell module the same way, but only after it
has stored every instance and pin, which took most of its memory.
Instances of other modules and RAM macros are kept as they are.
"""

import gzip
import re
import sys

TOKEN = re.compile(r"\s*(?:([A-Za-z_][A-Za-z0-9_]*)|([01])|([!*+^()&|]))")
PIN = re.compile(r"\s*\.(\w+)\((.*)\),?\s*$")


class Cell:
    def __init__(self, name):
        self.name = name
        self.pins = {}
        self.flop = None


def expression(text, pins):
    """Liberty function to a Verilog expression over the values in pins."""
    out = []
    position = 0
    text = text.strip()
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            raise ValueError(f"function '{text}' not parsed")
        name, constant, operator = match.groups()
        if name:
            if name not in pins:
                raise ValueError(f"function '{text}' names unknown pin {name}")
            out.append(pins[name])
        elif constant:
            out.append("1'b" + constant)
        else:
            out.append({"!": "~", "*": "&", "+": "|"}.get(operator, operator))
        position = match.end()
    return "".join(out)


def read_library(text, cells):
    cell = None
    for line in text.splitlines():
        line = line.strip()
        if match := re.match(r"cell\s*\(\s*\"?(\w+)\"?\s*\)", line):
            cell, group = Cell(match.group(1)), None
            cells[cell.name] = cell
        elif cell is None:
            continue
        elif re.match(r"(latch|statetable)\s*\(", line):
            del cells[cell.name]
            cell = None
        elif match := re.match(r"ff\s*\(\s*(\w+)\s*,\s*(\w+)\s*\)", line):
            cell.flop, group = {"state": match.groups()}, "ff"
        elif match := re.match(r"pin\s*\(\s*\"?(\w+)\"?\s*\)", line):
            pin, group = match.group(1), "pin"
            cell.pins[pin] = [None, None]
        elif match := re.match(r"(direction|function)\s*:\s*\"?([^\";]*)\"?\s*;", line):
            if group == "pin":
                cell.pins[pin][0 if match.group(1) == "direction" else 1] = match.group(2)
        elif match := re.match(r"(clocked_on|next_state|clear|preset)\s*:\s*\"([^\"]*)\"", line):
            if group == "ff":
                cell.flop[match.group(1)] = match.group(2)


def edge(text, nets):
    """Event and condition of a flop clock, clear or preset of the form X or !X."""
    text = text.strip()
    if text.startswith("!") and text[1:] in nets:
        return f"negedge {nets[text[1:]]}", f"~{nets[text[1:]]}"
    if text in nets:
        return f"posedge {nets[text]}", nets[text]
    raise ValueError(f"flop condition '{text}' not supported")


def instance(cell, name, connections, serial):
    nets = {pin: net.strip() + " " for pin, net in connections.items() if net.strip()}
    lines = []

    # flop state
    if cell.flop:
        state, state_n = cell.flop["state"]
        register = f"gl_state_{serial}"
        nets[state], nets[state_n] = register, f"~{register}"
        clock = edge(cell.flop["clocked_on"], nets)[0]
        events, branches = [clock], []
        for key, value in (("clear", "1'b0"), ("preset", "1'b1")):
            if key in cell.flop:
                event, condition = edge(cell.flop[key], nets)
                events.append(event)
                branches.append((condition, value))
        lines.append(f"  reg {register};")
        lines.append(f"  always @({' or '.join(events)})")
        prefix = "    "
        for condition, value in branches:
            lines.append(f"{prefix}if ({condition}) {register} <= {value};")
            prefix = "    else "
        lines.append(f"{prefix}{register} <= {expression(cell.flop['next_state'], nets)};")

    # outputs
    for pin, (direction, function) in cell.pins.items():
        if direction == "output" and pin in nets:
            if function is None:
                raise ValueError(f"output {pin} of {name} has no function")
            lines.append(f"  assign {nets[pin]} = {expression(function, nets)};")
    return lines


def main():
    args = sys.argv[1:]
    renames = {}
    while args and args[0] == "--rename":
        old, new = args[1].split("=")
        renames[old] = new
        args = args[2:]
    cells = {}
    for path in args[1:]:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as library:
            read_library(library.read(), cells)

    out = sys.stdout
    out.write(f"// model of {args[0].split('/')[-1]} written by dv/gl/gl_model.py\n")
    serial = 0
    current = None
    with open(args[0]) as netlist:
        for line in netlist:
            # cell instance
            if current is not None:
                if line.strip() == ");":
                    try:
                        out.write("\n".join(instance(cells[current[0]], current[1], current[2], serial)))
                    except ValueError as error:
                        sys.exit(f"gl_model.py: {current[0]} {current[1]}: {error}")
                    out.write("\n")
                    serial += 1
                    current = None
                elif match := PIN.match(line):
                    current[2][match.group(1)] = match.group(2)
                else:
                    sys.exit(f"gl_model.py: line not parsed in {current[1]}: {line.strip()}")
                continue
            words = line.split()
            if len(words) == 3 and words[0] in cells and words[2] == "(":
                current = (words[0], words[1], {})
                continue
            if words[:1] == ["(*"]:
                continue

            # everything else, with long concatenations broken into lines
            if words[:1] == ["module"]:
                name = words[1].split("(")[0]
                if name in renames:
                    line = line.replace(name, renames[name], 1)
            out.write(line.replace(" , ", " ,\n    "))
    if current is not None:
        sys.exit(f"gl_model.py: netlist ends inside {current[1]}")


if __name__ == "__main__":
    main()
