#!/usr/bin/env python3
# ============================================================================
# cov_report.py : coverage figures of a merged Verilator data file
# ============================================================================
"""Print line, branch and toggle coverage of rtl/ by unit, and cover group bins.

A code point counts as hit when any instance of its module, under any
parameters, hits it, so a unit that is instantiated by its unit testbench and
by the top is measured once.
Every cover group of the verification plan must appear in the data.
"""

import re
import sys
from collections import defaultdict

GOAL = 90.0
CODE_TYPES = ("line", "branch", "toggle")
COLUMNS = ("source", "line", "branch", "toggle")
PLAN_GROUPS = (
    "cg_apb", "cg_command", "cg_state", "cg_global", "cg_irq", "cg_read", "cg_write",
    "cg_stall", "cg_job", "cg_rule", "cg_frame", "cg_sb", "cg_entry", "cg_completion",
    "cg_quantum", "cg_grant", "cg_partition", "cg_cache_wait", "cg_abort", "cg_tie",
)
POINT = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"FAIL coverage: {message}")
    sys.exit(1)


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT.match(text)
            if not match:
                fail(f"unparsed line {number} of {path}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}% ({hit}/{total})" if total else "   n/a"


def main():
    if len(sys.argv) != 2:
        fail("usage: cov_report.py merged.dat")
    points = read_points(sys.argv[1])

    # code points of rtl/, merged over instances
    code = defaultdict(bool)
    user = defaultdict(bool)
    for fields, count in points:
        source = fields.get("f", "")
        kind = fields.get("t", "")
        if not source.startswith("rtl/"):
            continue
        key = tuple(sorted((k, v) for k, v in fields.items() if k not in ("h", "page")))
        unit = source.split("/")[1]
        if kind in ("line", "branch"):
            for span in filter(None, fields.get("S", "").split(",")):
                first, _, last = span.partition("-")
                for number in range(int(first), int(last or first) + 1):
                    code[(unit, "source", (source, number))] |= count > 0
        if kind in CODE_TYPES:
            code[(unit, kind, key)] |= count > 0
        else:
            user[(source, fields.get("o", ""), fields.get("l", ""))] |= count > 0
    if not code:
        fail("no line, branch or toggle point of rtl/ in the data")

    units = sorted({unit for unit, _, _ in code})
    totals = {kind: [0, 0] for kind in COLUMNS}
    print(f"{'unit':10} {'source lines':>20} {'line blocks':>20} {'branches':>20} {'toggles':>22}")
    for unit in units:
        row = []
        for kind in COLUMNS:
            hits = [hit for (u, k, _), hit in code.items() if u == unit and k == kind]
            totals[kind][0] += sum(hits)
            totals[kind][1] += len(hits)
            row.append(percent(sum(hits), len(hits)))
        print(f"{unit:10} {row[0]:>20} {row[1]:>20} {row[2]:>20} {row[3]:>22}")
    row = [percent(*totals[kind]) for kind in COLUMNS]
    print(f"{'rtl':10} {row[0]:>20} {row[1]:>20} {row[2]:>20} {row[3]:>22}")
    for kind, name in (("source", "source lines"), ("branch", "branches")):
        hit, total = totals[kind]
        verdict = "met" if 100.0 * hit >= GOAL * total else "not met"
        print(f"goal {GOAL:.0f}% of {name}: {percent(hit, total).strip()}, {verdict}")
    # line and branch holes by file, for the unit designers
    holes = defaultdict(set)
    for (unit, kind, key), hit in code.items():
        if kind in ("line", "branch") and not hit:
            fields = dict(key)
            holes[fields["f"]].add(int(fields["l"]))
    for source in sorted(holes):
        print(f"holes {source}: lines {' '.join(str(n) for n in sorted(holes[source]))}")
    if user:
        print(f"RTL cover points: {percent(sum(user.values()), len(user))}")
        for (source, name, line), hit in sorted(user.items()):
            if not hit:
                print(f"  never hit: {source}:{line} {name}")
    else:
        print("RTL cover points: none in the data")

    # cover groups of the testbench
    bins = defaultdict(dict)
    for fields, count in points:
        if fields.get("t") == "covergroup":
            group = fields.get("page", "").split("/")[-1]
            bins[group][fields.get("h", "")] = bins[group].get(fields.get("h", ""), 0) + count
    missing = [group for group in PLAN_GROUPS if group not in bins]
    if missing:
        fail(f"cover groups without data: {' '.join(missing)}")
    hit_all = total_all = 0
    for group in PLAN_GROUPS:
        counts = bins[group]
        hit = sum(1 for count in counts.values() if count > 0)
        hit_all += hit
        total_all += len(counts)
        print(f"{group:14} {percent(hit, len(counts))}")
        for name, count in sorted(counts.items()):
            if count == 0:
                print(f"  hole: {name}")
    print(f"cover points: {percent(hit_all, total_all)}")


if __name__ == "__main__":
    main()
