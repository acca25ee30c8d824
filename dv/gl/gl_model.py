#!/usr/bin/env python3
# ============================================================================
# gl_model.py : simulation model of a unit netlist
# ============================================================================
"""Write a unit netlist with each standard cell replaced by its function.

Usage: gl_model.py [--fold] [--rename OLD=NEW] NETLIST LIB [LIB ...] > model.v

Every instance of a Liberty cell becomes one continuous assignment per output
with the cell's function over the nets on its pins, and every flop one always
block. Verilator would inline a cell module the same way, but only after it
has stored every instance and pin, which took most of its memory. Instances
of other modules and RAM macros are kept as they are.

With --fold, an unnamed net that one combinational cell drives and one cell
reads is written into the reader's expression and not declared.
"""

import gzip
import re
import sys

TOKEN = re.compile(r"\s*(?:([A-Za-z_][A-Za-z0-9_]*)|([01])|([!*+^()&|]))")
PIN = re.compile(r"\s*\.(\w+)\((.*)\),?\s*$")
UNNAMED = re.compile(r"(?<![\w\\$.])_\d+_(?!\w)")
SCALAR = re.compile(r"\s*wire (_\d+_);\s*$")


class Cell:
    def __init__(self, name):
        self.name = name
        self.pins = {}
        self.flop = None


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


def single_reads(cell):
    """Input pins that the cell's functions read exactly once, never on an edge."""
    functions = [f for d, f in cell.pins.values() if d == "output" and f]
    edges = set()
    if cell.flop:
        functions.append(cell.flop["next_state"])
        for key in ("clocked_on", "clear", "preset"):
            if key in cell.flop:
                edges.add(cell.flop[key].strip().lstrip("!"))
    reads = {}
    for function in functions:
        for name in re.findall(r"[A-Za-z_]\w*", function):
            reads[name] = reads.get(name, 0) + 1
    return {pin for pin, count in reads.items() if count == 1 and pin not in edges}


class Module:
    """One netlist module, written with its cells as functions."""

    def __init__(self, cells, fold):
        self.cells = cells
        self.fold = fold
        self.lines = []
        self.instances = []
        self.folded = {}

    def expression(self, text, nets):
        out = []
        position = 0
        text = text.strip()
        while position < len(text):
            match = TOKEN.match(text, position)
            if not match:
                raise ValueError(f"function '{text}' not parsed")
            name, constant, operator = match.groups()
            if name:
                if name not in nets:
                    raise ValueError(f"function '{text}' names unknown pin {name}")
                out.append(self.net(nets[name]))
            elif constant:
                out.append("1'b" + constant)
            else:
                out.append({"!": "~", "*": "&", "+": "|"}.get(operator, operator))
            position = match.end()
        return "".join(out)

    def net(self, name):
        if name.strip() in self.folded:
            return "(" + self.function(self.folded.pop(name.strip())) + ")"
        return name

    def function(self, instance):
        cell, _, nets = instance
        (pin,) = [p for p, (d, _) in cell.pins.items() if d == "output"]
        return self.expression(cell.pins[pin][1], nets)

    def choose_folds(self):
        """Unnamed scalar nets with one combinational driver and one cell reader."""
        uses = {}
        for line in self.lines:
            if isinstance(line, str) and not SCALAR.match(line):
                for name in UNNAMED.findall(line):
                    uses[name] = uses.get(name, 0) + 2
        drivers = {}
        for instance in self.instances:
            cell, _, nets = instance
            outputs = [p for p, (d, _) in cell.pins.items() if d == "output"]
            once = single_reads(cell)
            for pin, net in nets.items():
                name = net.strip()
                uses[name] = uses.get(name, 0) + (1 if pin in once or pin in outputs else 2)
                if not cell.flop and outputs == [pin]:
                    drivers[name] = instance
        declared = {m.group(1) for line in self.lines if isinstance(line, str) for m in [SCALAR.match(line)] if m}
        return {n: i for n, i in drivers.items() if n in declared and uses.get(n) == 2}

    def write(self, out):
        if self.fold:
            self.folded = self.choose_folds()
        # readers first take what they fold, so that every folded net is used once
        kept = set(self.folded)
        body = []
        for serial, line in enumerate(self.lines):
            if isinstance(line, str):
                match = SCALAR.match(line)
                if not (match and match.group(1) in kept):
                    body.append(line.replace(" , ", " ,\n    "))
            elif line[2].get(self.output_pin(line), "").strip() not in kept:
                body.append(self.instance(line, serial))
        if self.folded:
            raise ValueError(f"{len(self.folded)} folded nets without a reader")
        out.write("".join(body))

    def output_pin(self, instance):
        outputs = [p for p, (d, _) in instance[0].pins.items() if d == "output"]
        return outputs[0] if len(outputs) == 1 and not instance[0].flop else None

    def instance(self, instance, serial):
        cell, name, connections = instance
        nets = {pin: net.strip() + " " for pin, net in connections.items() if net.strip()}
        lines = []

        # flop state
        if cell.flop:
            state, state_n = cell.flop["state"]
            register = f"gl_state_{serial}"
            nets[state], nets[state_n] = register, f"~{register}"
            events, branches = [self.edge(cell.flop["clocked_on"], nets)[0]], []
            for key, value in (("clear", "1'b0"), ("preset", "1'b1")):
                if key in cell.flop:
                    event, condition = self.edge(cell.flop[key], nets)
                    events.append(event)
                    branches.append((condition, value))
            lines.append(f"  reg {register};")
            lines.append(f"  always @({' or '.join(events)})")
            prefix = "    "
            for condition, value in branches:
                lines.append(f"{prefix}if ({condition}) {register} <= {value};")
                prefix = "    else "
            lines.append(f"{prefix}{register} <= {self.expression(cell.flop['next_state'], nets)};")

        # outputs
        for pin, (direction, function) in cell.pins.items():
            if direction == "output" and pin in nets:
                if function is None:
                    raise ValueError(f"output {pin} of {name} has no function")
                lines.append(f"  assign {nets[pin]} = {self.expression(function, nets)};")
        return "\n".join(lines) + "\n"

    @staticmethod
    def edge(text, nets):
        """Event and condition of a flop clock, clear or preset of the form X or !X."""
        text = text.strip()
        if text.startswith("!") and text[1:] in nets:
            return f"negedge {nets[text[1:]]}", f"~{nets[text[1:]]}"
        if text in nets:
            return f"posedge {nets[text]}", nets[text]
        raise ValueError(f"flop condition '{text}' not supported")


def main():
    args = sys.argv[1:]
    renames = {}
    fold = False
    while args and args[0] in ("--rename", "--fold"):
        if args[0] == "--fold":
            fold, args = True, args[1:]
        else:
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
    module = Module(cells, fold)
    current = None
    with open(args[0]) as netlist:
        for line in netlist:
            # cell instance
            if current is not None:
                if line.strip() == ");":
                    module.lines.append(current)
                    module.instances.append(current)
                    current = None
                elif match := PIN.match(line):
                    current[2][match.group(1)] = match.group(2)
                else:
                    sys.exit(f"gl_model.py: line not parsed in {current[1]}: {line.strip()}")
                continue
            words = line.split()
            if len(words) == 3 and words[0] in cells and words[2] == "(":
                current = (cells[words[0]], words[1], {})
                continue
            if words[:1] == ["(*"]:
                continue

            # module boundaries and every other line
            if words[:1] == ["module"]:
                name = words[1].split("(")[0]
                if name in renames:
                    line = line.replace(name, renames[name], 1)
            module.lines.append(line)
            if words[:1] == ["endmodule"]:
                try:
                    module.write(out)
                except ValueError as error:
                    sys.exit(f"gl_model.py: {error}")
                module = Module(cells, fold)
    if current is not None or module.lines:
        sys.exit("gl_model.py: netlist ends inside a module")


if __name__ == "__main__":
    main()
