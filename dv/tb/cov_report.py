#!/usr/bin/env python3
# ============================================================================
# cov_report.py : coverage figures and goals of merged Verilator data
# ============================================================================
"""Print line, branch and toggle coverage of rtl/ by unit, and cover group bins.

A code point counts as hit when any instance of its module, under any
parameters, hits it, so a unit that is instantiated by its unit testbench and
by the top is measured once. The script fails below the goal for lines or
branches, on a cover group of the plan without data, on a bin hole that the
plan's hole table does not name, and on data that it cannot read.
"""

import argparse
import fnmatch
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
    "cg_rect", "cg_rect_entry", "cg_rect_record", "cg_rect_flight",
)
POINT = re.compile(r"^C '(.*)' (\d+)$")

# Files whose line and branch points are left out of the figures, with the
# reason. An exclusion that matches no point fails, so none goes stale.
EXCLUSIONS = {
    "rtl/interp/mme_interp_pkg.sv":
        "holds only the functions that compute the constant select table at "
        "elaboration, which no simulation calls",
}
HOLE_SECTION = "Cover point holes"
HOLE_PATTERN = re.compile(r"``(cg_\w+\.[^`\s]+)``")
HEADING_RULE = re.compile(r"^([=\-~^])\1{3,}$")


def fail(message):
    print(f"FAIL coverage: {message}")
    sys.exit(1)


def read_points(path):
    points = []
    try:
        data = open(path, encoding="utf-8", errors="replace")
    except OSError as error:
        fail(f"cannot read {path}: {error.strerror}")
    with data:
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


def read_plan_holes(path):
    """bin name patterns of the plan's cover point hole table, * for any text"""
    try:
        lines = open(path, encoding="utf-8").read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error.strerror}")
    inside = False
    found = False
    patterns = []
    for number, text in enumerate(lines):
        heading = number + 1 < len(lines) and HEADING_RULE.match(lines[number + 1].strip())
        if heading and text.strip():
            inside = text.strip().endswith(HOLE_SECTION)
            found = found or inside
            continue
        if inside:
            for pattern in HOLE_PATTERN.findall(text):
                patterns.append(re.sub(r"([\[\]])", r"[\1]", pattern))
    if not found:
        fail(f"no section '{HOLE_SECTION}' in {path}")
    return patterns


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}% ({hit}/{total})" if total else "   n/a"


def code_figures(points):
    code = defaultdict(bool)
    user = defaultdict(bool)
    excluded = defaultdict(set)
    for fields, count in points:
        source = fields.get("f", "")
        kind = fields.get("t", "")
        if not source.startswith("rtl/"):
            continue
        if source in EXCLUSIONS and kind in ("line", "branch"):
            excluded[source].add((fields.get("l"), fields.get("n"), kind))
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
    for source, reason in EXCLUSIONS.items():
        if not excluded[source]:
            fail(f"exclusion of {source} matches no point")
        print(f"excluded {source}: {len(excluded[source])} line and branch points, {reason}")
    return code, user


def report_code(code, user):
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

    met = True
    for kind, name in (("source", "source lines"), ("branch", "branches")):
        hit, total = totals[kind]
        below = 100.0 * hit < GOAL * total
        met &= not below
        print(f"goal {GOAL:.0f}% of {name}: {percent(hit, total).strip()}, {'not met' if below else 'met'}")
    return met


def report_bins(points, planned):
    bins = defaultdict(dict)
    for fields, count in points:
        if fields.get("t") == "covergroup":
            group = fields.get("page", "").split("/")[-1]
            bins[group][fields.get("h", "")] = bins[group].get(fields.get("h", ""), 0) + count
    missing = [group for group in PLAN_GROUPS if group not in bins]
    if missing:
        fail(f"cover groups without data: {' '.join(missing)}")

    used = set()
    open_holes = []
    hit_all = total_all = 0
    for group in PLAN_GROUPS:
        counts = bins[group]
        hit = sum(1 for count in counts.values() if count > 0)
        hit_all += hit
        total_all += len(counts)
        print(f"{group:14} {percent(hit, len(counts))}")
        for name, count in sorted(counts.items()):
            if count:
                continue
            rows = [pattern for pattern in planned if fnmatch.fnmatchcase(name, pattern)]
            used.update(rows)
            print(f"  hole: {name}{'' if rows else '  (not in the plan)'}")
            if not rows:
                open_holes.append(name)
    print(f"cover points: {percent(hit_all, total_all)}")
    for pattern in planned:
        if pattern not in used:
            shown = re.sub(r"\[([\[\]])\]", r"\1", pattern)
            print(f"plan names {shown}, which is hit or no bin: the name can go")
    print(f"holes the plan does not name: {len(open_holes)}")
    return not open_holes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--plan", required=True)
    parser.add_argument("data")
    args = parser.parse_args()
    planned = read_plan_holes(args.plan)
    points = read_points(args.data)
    code_met = report_code(*code_figures(points))
    bins_met = report_bins(points, planned)
    if not code_met:
        fail("line or branch goal not met")
    if not bins_met:
        fail("cover bin holes that the plan does not name")
    print("PASS coverage")


if __name__ == "__main__":
    main()
