#!/usr/bin/env python3
# ============================================================================
# draw.py : draws mutant lines and writes the mutant table
# ============================================================================

import argparse
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.md"

TOKEN = re.compile(r"""
   (?P<ws>\s+)
  |(?P<str>"(?:\\.|[^"\\])*")
  |(?P<num>\d[\d_]*\s*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|'[01xXzZ](?![\w'])|\d[\d_]*)
  |(?P<id>[A-Za-z_$][\w$]*(?:::[A-Za-z_]\w*)*)
  |(?P<op><<<|>>>|===|!==|<<|>>|<=|>=|==|!=|&&|\|\||->|=>|\+:|-:|\+\+|--|::|[-+*/%<>=!~&|^?:(){}\[\],;.'\#@`])
""", re.X)

DECLARATION = {"logic", "wire", "reg", "bit", "byte", "int", "integer", "localparam",
               "parameter", "genvar", "input", "output", "inout", "typedef", "automatic",
               "string", "real", "var", "const", "import", "module", "package", "function",
               "task", "endfunction", "endtask", "for", "case", "unique", "priority"}
CONTROL = {"state", "valid", "ready", "fire", "grant", "granted", "busy", "done", "first",
           "last", "full", "empty", "count", "cnt", "left", "ptr", "pointer", "head", "tail",
           "credit", "pending", "outstanding", "kill", "stall", "start", "abort", "issue",
           "en", "enable", "push", "pop", "flush"}
SHIFTS = {"<<", ">>", "<<<", ">>>"}
SWAPS = {"==": "!=", "!=": "==", "&&": "||", "||": "&&", "&": "|", "|": "&", "+": "-", "-": "+",
         "<": "<=", ">": ">=", ">=": ">", "1'b1": "1'b0", "1'b0": "1'b1", "'0": "'1", "'1": "'0"}


def tokens(code):
    out = []
    for match in TOKEN.finditer(code):
        if match.lastgroup != "ws":
            out.append((match.lastgroup, match.group(), match.start(), match.end()))
    return out


def ternary_swap(code, toks, index):
    depth, colon, end = 0, None, None
    for kind, text, start, stop in toks[index + 1:]:
        if text in "([{":
            depth += 1
        elif text in ")]}":
            depth -= 1
        if depth < 0 or (depth == 0 and text in ",;"):
            end = start
            break
        if depth == 0 and text == "?":
            return None
        if depth == 0 and text == ":" and colon is None:
            colon = (start, stop)
    if colon is None or end is None:
        return None
    arm_true = code[toks[index][3]:colon[0]].strip()
    arm_false = code[colon[1]:end].strip()
    return (toks[index][3], end, f" {arm_false} : {arm_true}")


def ranges(toks):
    # token indices inside a part-select bound or an assignment target
    inside, stack, target = set(), [], len(toks)
    for index, (kind, text, *_) in enumerate(toks):
        if text in "([{":
            stack.append((text, index, False))
        elif text in (":", "+:", "-:") and stack and stack[-1][0] == "[":
            stack[-1] = stack[-1][:2] + (True,)
        elif text in ")]}" and stack:
            opener, start, is_range = stack.pop()
            if is_range:
                inside.update(range(start, index))
        elif text in ("=", "<=") and not stack and target == len(toks):
            target = index
    return inside, target


def mutations(code):
    toks = tokens(code)
    inside, target = ranges(toks)
    found = []
    depth = 0
    assigned = toks[0][1] in ("assign", "return")
    for index, (kind, text, start, stop) in enumerate(toks):
        prev = toks[index - 1] if index else (None, "", 0, 0)
        after = toks[index + 1] if index + 1 < len(toks) else (None, "", 0, 0)
        operand = prev[0] in ("id", "num") or prev[1] in (")", "]", "}")
        if text in "([{":
            depth += 1
        elif text in ")]}":
            depth -= 1
        elif text == "=" and depth == 0:
            assigned = True
        elif text == "<=":
            if depth or assigned:
                found.append(("<= to <", start, stop, "<"))
            assigned = True
        elif text in ("==", "!=", "&&", "||"):
            found.append((f"{text} to {SWAPS[text]}", start, stop, SWAPS[text]))
        elif text in ("+", "-") and operand and index not in inside:
            found.append((f"{text} to {SWAPS[text]}", start, stop, SWAPS[text]))
        elif text in ("&", "|", "<", ">", ">=") and operand:
            found.append((f"{text} to {SWAPS[text]}", start, stop, SWAPS[text]))
        elif text in ("!", "~") and after[1] not in ("&", "|", "^"):
            found.append((f"{text} removed", start, stop, ""))
        elif kind == "num" and text in SWAPS:
            found.append((f"{text} to {SWAPS[text]}", start, stop, SWAPS[text]))
        elif text in SHIFTS and after[1].isdigit():
            found.append(("shift +1", after[2], after[3], str(int(after[1]) + 1)))
        elif text == "?":
            swap = ternary_swap(code, toks, index)
            if swap:
                found.append(("?: arms swapped",) + swap)
        if (text == "[" and prev[0] == "id" and after[1].isdigit() and index > target
                and index + 2 < len(toks) and toks[index + 2][1] == "]"):
            found.append(("bit index +1", after[2], after[3], str(int(after[1]) + 1)))
    return found, toks


def candidates(path):
    skip_until = None
    conditional = 0
    comment = False
    macro_depth = 0
    block_depth = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        code = line.split("//", 1)[0]
        stripped = code.strip()

        # comments, conditional blocks, macros
        if comment:
            comment = "*/" not in code
            continue
        if stripped.startswith("/*"):
            comment = "*/" not in code
            continue
        if re.match(r"`if(n?def)\b", stripped):
            conditional += 1
        elif stripped.startswith("`endif"):
            conditional -= 1
            continue
        if macro_depth:
            macro_depth += code.count("(") - code.count(")")
            continue
        if stripped.startswith("`"):
            macro_depth = max(code.count("(") - code.count(")"), 0)
            continue
        if conditional:
            continue

        # reset branches and the macro branch of the RAM wrappers
        begins = len(re.findall(r"\bbegin\b", code))
        ends = len(re.findall(r"\bend\b", code))
        if block_depth:
            block_depth = 0 if block_depth - ends <= 0 else block_depth + begins - ends
            continue
        if re.search(r"\bif\s*\(\s*!\s*rst_\w*\s*\)", code) or "begin : g_macro" in code:
            block_depth = 1 if begins else 0
            continue
        if "begin : g_" in code:
            continue

        # headers, typedefs, function signatures and declarations
        if skip_until:
            if re.search(skip_until, stripped):
                skip_until = None
            continue
        first = stripped.split(" ", 1)[0]
        if first in ("module", "function", "task") and not stripped.endswith(";"):
            skip_until = r"\)\s*;$"
        elif first == "typedef" and not stripped.endswith(";"):
            skip_until = r"}.*;$"
        elif first in ("localparam", "parameter", "logic") and not stripped.endswith(";"):
            skip_until = r";$"
        if not stripped or skip_until:
            continue

        # declarations, assertions, structure
        toks = tokens(code)
        words = [text for kind, text, *_ in toks if kind == "id"]
        if (first in DECLARATION or re.match(r"\w+_[te](\s*\[[^]]*\])*\s+\w", stripped)
                or re.match(r"\.[A-Z]", stripped) or "`" in code or '"' in code
                or re.search(r"\b(assert|assume|cover|property)\b|\$(error|fatal|display)", code)):
            continue
        found, _ = mutations(code)
        if found:
            control = any(part in CONTROL for word in words for part in word.lower().split("_"))
            yield number, line, found, "control" if control else "datapath"


def shuffled(items, seed):
    with tempfile.NamedTemporaryFile() as source:
        for block in range(4096):
            source.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"], check=True,
                                input="".join(f"{item}\n" for item in items),
                                capture_output=True, text=True)
    return result.stdout.split()


def cell(text):
    return "`" + text.strip().replace("|", "\\|") + "`"


HEADER = """\
<!-- ========================================================================
     table.md : deliberate test bugs for the unit testbenches
     ===================================================================== -->

# Moab-ME Mutant Table

## 1 Purpose

Every row below is a deliberate test bug. It is a one-line change to the RTL
that `dv/mutants/run.sh` applies to a copy of the repository under
`build/mutants/<id>/`, never to the working tree, to show that the named unit
test catches it. No row is ever applied to the shipped design.

## 2 Draw

`dv/mutants/draw.py` draws from the `.sv` files of every unit that has a unit
testbench, with the seed `moab-me-mutants-1`. The following lines are never
drawn:

- comments, blank lines, declarations, typedefs, and port, parameter and
  function argument lists
- `for` headers and generate conditions
- reset branches, because most reset values are overwritten before they are
  read
- the ASAP7 macro branch of the RAM wrappers, which simulation does not build
- assertions, macro calls and every `` `ifdef `` or `` `ifndef `` block
- lines with no operator from section 3

A line is control when an underscore-separated part of one of its identifiers
is one of `state`, `valid`, `ready`, `fire`, `grant`, `granted`, `busy`,
`done`, `first`, `last`, `full`, `empty`, `count`, `cnt`, `left`, `ptr`,
`pointer`, `head`, `tail`, `credit`, `pending`, `outstanding`, `kill`,
`stall`, `start`, `abort`, `issue`, `en`, `enable`, `push`, `pop` or `flush`.
Every other line is datapath.

Each unit's lines are shuffled by `shuf`, which reads a byte stream hashed
from the seed. The units are then visited in alphabetical order, one line per
visit, until each class holds 15 lines. The fault of a line is picked from the
operators that apply to it, with a generator seeded by the seed and the
line's location. Later draws use a new seed and only add rows. A row leaves
the table only when its mutant does not build or its line no longer exists.

## 3 Operators

The faults are taken from this list:

- `==` and `!=` exchanged, `&&` and `||` exchanged, `&` and `|` exchanged
- `+` and `-` exchanged
- `<` to `<=`, `<=` to `<`, `>` to `>=`, `>=` to `>`
- `!` or `~` removed
- `1'b0` and `1'b1` exchanged, `'0` and `'1` exchanged
- a constant bit index or shift amount increased by one
- the arms of `?:` swapped

The bounds of a part-select and the constant index of an assignment target
are left alone, because such faults mostly change a width or drive a signal
twice.

## 4 Rows

The table gives each mutant, the test that must catch it and the result of the
last run (`killed`, `survived`, `no-build`, `timeout` or `not run`).

| Id | Unit | Location | Class | Old text | New text | Test | Result |
|----|------|----------|-------|----------|----------|------|--------|
"""


def main():
    parser = argparse.ArgumentParser(description="draw mutant lines")
    parser.add_argument("--seed", default="moab-me-mutants-1")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    args = parser.parse_args()

    table = TABLE.read_text() if TABLE.exists() else HEADER
    rows = [line for line in table.splitlines() if re.match(r"\| \d+ \| \w+ \| rtl/", line)]
    taken = {line.split("|")[3].strip() for line in rows}
    units = sorted(path.parent.name for path in ROOT.glob("dv/unit/*/tb_mme_*.sv")
                   if (ROOT / "rtl" / path.parent.name).is_dir())

    # candidate lines of each unit, shuffled
    pool = {}
    for unit in units:
        lines = {}
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            for number, text, found, kind in candidates(path):
                location = f"{path.relative_to(ROOT)}:{number}"
                if location not in taken:
                    lines[location] = (unit, text, found, kind)
        pool[unit] = [lines[location] + (location,) for location in
                      shuffled(lines, f"{args.seed}/{unit}")]

    # one line per unit per round until both classes are full
    room = {"control": args.control, "datapath": args.datapath}
    picked = []
    while any(room.values()) and any(pool.values()):
        for unit in units:
            while pool[unit]:
                entry = pool[unit].pop(0)
                if room[entry[3]]:
                    room[entry[3]] -= 1
                    picked.append(entry)
                    break
    if any(room.values()):
        sys.exit(f"draw: too few candidate lines, {room} left")

    # fault per line
    new_rows = []
    # ids continue after the highest one, so a row that left keeps its id unused
    first_id = max((int(line.split("|")[1]) for line in rows), default=0) + 1
    for number, (unit, text, found, kind, location) in enumerate(picked, first_id):
        name, start, stop, replacement = random.Random(f"{args.seed}/{location}").choice(found)
        code = text.split("//", 1)[0].rstrip()
        mutant = code[:start] + replacement + code[stop:]
        new_rows.append(f"| {number} | {unit} | {location} | {kind} | {cell(code)} | "
                        f"{cell(mutant)} | test-{unit} | not run |")

    lines = table.splitlines()
    last = max(i for i, line in enumerate(lines)
               if re.match(r"\| \d+ \| \w+ \| rtl/", line) or line.startswith("|----|------|"))
    lines[last + 1:last + 1] = new_rows
    TABLE.write_text("\n".join(lines) + "\n")
    print(f"draw: {len(new_rows)} rows added to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
