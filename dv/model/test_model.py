#!/usr/bin/env python3
# =============================================================================
# test_model.py : self-test of the reference model
# =============================================================================

import contextlib
import inspect
import io
import math
import sys
from functools import lru_cache

import numpy as np

import mme_model as model

results = {"passed": 0, "failed": 0}


def check(name, condition, detail=""):
    if condition:
        results["passed"] += 1
    else:
        results["failed"] += 1
        print("FAIL %s %s" % (name, detail))


# =============================================================================
# Filters
# =============================================================================

def test_filter_table():
    for family in range(4):
        for phase in range(8):
            taps = model.TAPS[family, phase]
            check("sum f%d p%d" % (family, phase), taps.sum() == 128, str(taps))
        check("impulse f%d" % family, list(model.TAPS[family, 0]) == [0, 0, 0, 128, 0, 0, 0, 0])
        for phase in range(1, 4):
            check("mirror f%d p%d" % (family, phase),
                  list(model.TAPS[family, 8 - phase]) == list(model.TAPS[family, phase][::-1]))
    check("sharp 1/8", list(model.TAPS[1, 1]) == [-2, 5, -13, 125, 17, -6, 3, -1])
    check("smooth 7/8", list(model.TAPS[2, 7]) == [0, -3, 2, 41, 63, 29, -2, -2])
    check("bilinear 5/8", list(model.TAPS[3, 5]) == [0, 0, 0, 48, 80, 0, 0, 0])


def test_interpolation(rng):
    for bd in (8, 10):
        for family in range(4):
            ref = rng.integers(0, 1 << bd, size=(40, 56))
            job = model.Job(family=family, bd10=int(bd == 10), width=56, height=40,
                            range_x=12, range_y=10)
            search = model.SuperblockSearch(job, ref, ref, 0, 0)
            for _ in range(12):
                vx = int(rng.integers(-96, 97))
                vy = int(rng.integers(-80, 81))
                bx, by = 8 * int(rng.integers(0, 8)), 8 * int(rng.integers(0, 8))
                direct = model.interpolate_block(ref, bx, by, vx, vy, family, bd)
                plane = search.plane(vx & 7, vy & 7)
                row = by + (vy >> 3) + search.margin_y - 3
                col = bx + (vx >> 3) + search.margin_x - 3
                fast = plane[row:row + 8, col:col + 8]
                check("window bd%d f%d v(%d,%d)" % (bd, family, vx, vy),
                      np.array_equal(direct, window_block(ref, bx, by, vx, vy, family, bd)))
                check("interp bd%d f%d v(%d,%d) b(%d,%d)" % (bd, family, vx, vy, bx, by),
                      np.array_equal(direct, fast))


def test_overshoot():
    # a 10-bit step edge drives the sharp filter past both rails in the first pass
    ref = np.zeros((24, 24), dtype=np.int64)
    ref[:, 12:] = 1023
    ref[12:, :] = np.where(np.arange(24) % 2 == 0, 1023, 0)
    taps = model.TAPS[1, 4]
    raw = [sum(int(taps[k]) * int(ref[4, c - 3 + k]) for k in range(8)) for c in range(3, 20)]
    check("overshoot present", max(raw) > 1023 * 128 and min(raw) < 0)
    job = model.Job(family=1, bd10=1, width=24, height=24, range_x=4, range_y=4)
    search = model.SuperblockSearch(job, ref, ref, 0, 0)
    for vx, vy in ((4, 4), (4, 2), (3, 5), (-4, 4)):
        direct = model.interpolate_block(ref, 8, 8, vx, vy, 1, 10)
        plane = search.plane(vx & 7, vy & 7)
        row = 8 + (vy >> 3) + search.margin_y - 3
        col = 8 + (vx >> 3) + search.margin_x - 3
        check("overshoot v(%d,%d)" % (vx, vy), np.array_equal(direct, plane[row:row + 8, col:col + 8]))
        check("overshoot range", direct.min() >= 0 and direct.max() <= 1023)


# =============================================================================
# Cost and averaging
# =============================================================================

def reference_class(magnitude):
    z = magnitude - 1
    if z < 16:
        return 0
    return (z >> 3).bit_length() - 1


def test_cost_class():
    for component in range(-600, 601):
        expected = 0 if component == 0 else 1 + reference_class(abs(component))
        check("class %d" % component, int(model.cost_index(component)) == expected)
    known = {0: 0, 1: 1, 16: 1, 17: 2, 32: 2, 33: 3, 64: 3, 65: 4, 128: 4, 129: 5, 256: 5,
             257: 6, 512: 6}
    for component, expected in known.items():
        check("class known %d" % component, int(model.cost_index(component)) == expected)
    table = list(range(10, 26))
    check("vector cost", int(model.vector_cost(table, 0, -17)) == 10 + 12)


def test_averaging(rng):
    for height, width in ((16, 16), (18, 21), (37, 5 + 64)):
        plane = rng.integers(0, 1024, size=(height, width))
        avg = model.average_plane(plane)
        check("avg shape %dx%d" % (width, height),
              avg.shape == (math.ceil(height / 4), math.ceil(width / 4)))
        for ay in range(avg.shape[0]):
            for ax in range(avg.shape[1]):
                total = sum(int(plane[min(4 * ay + j, height - 1), min(4 * ax + i, width - 1)])
                            for j in range(4) for i in range(4))
                if (total + 8) >> 4 != avg[ay, ax]:
                    check("avg %d,%d" % (ax, ay), False)
                    return
        check("avg values %dx%d" % (width, height), True)


# =============================================================================
# Brute-force search, one sample at a time
# =============================================================================

def window_block(ref, bx, by, vx, vy, family, bd):
    """8x8 prediction from its own 15x15 window, one pass per direction."""
    height, width = ref.shape
    rows = np.clip(by + (vy >> 3) - 3 + np.arange(15), 0, height - 1)
    cols = np.clip(bx + (vx >> 3) - 3 + np.arange(15), 0, width - 1)
    window = ref[rows][:, cols].astype(np.int64)
    top = (1 << bd) - 1
    hpass = np.clip((np.lib.stride_tricks.sliding_window_view(window, 8, axis=1)
                     @ model.TAPS[family, vx & 7] + 64) >> 7, 0, top)
    vpass = np.clip((np.lib.stride_tricks.sliding_window_view(hpass, 8, axis=0)
                     @ model.TAPS[family, vy & 7] + 64) >> 7, 0, top)
    return vpass


class BruteForce:
    def __init__(self, job, src, ref):
        self.job, self.src, self.ref = job, src, ref
        self.height, self.width = src.shape

    @lru_cache(maxsize=None)
    def block(self, bx, by, vx, vy):
        return window_block(self.ref, bx, by, vx, vy, self.job.family, self.job.bd)

    def sad(self, part, sb_x, sb_y, vx, vy):
        size, row, col = model.PARTS[part]
        total = 0
        for by in range(row, row + size, 8):
            for bx in range(col, col + size, 8):
                x0, y0 = 64 * sb_x + bx, 64 * sb_y + by
                if x0 >= self.width or y0 >= self.height:
                    continue
                pred = self.block(x0, y0, vx, vy)
                rows = min(8, self.height - y0)
                cols = min(8, self.width - x0)
                source = self.src[y0:y0 + rows, x0:x0 + cols]
                total += int(np.abs(source - pred[:rows, :cols]).sum())
        return total

    def cost(self, vx, vy):
        def index(c):
            return 0 if c == 0 else 1 + reference_class(abs(c))
        return self.job.cost[index(vx)] + self.job.cost[index(vy)]

    def key(self, sad, vx, vy):
        cost = self.cost(vx, vy)
        return (sad + ((self.job.lam * cost) >> 8), cost, vy, vx)

    def in_range(self, vx, vy):
        return abs(vx) <= 8 * self.job.range_x and abs(vy) <= 8 * self.job.range_y

    def part_valid(self, part, sb_x, sb_y):
        _, row, col = model.PARTS[part]
        return 64 * sb_x + col < self.width and 64 * sb_y + row < self.height

    def coarse(self, avg_src, avg_ref, sb_x, sb_y):
        avg_h, avg_w = avg_src.shape
        reach_x, reach_y = self.job.range_x >> 2, self.job.range_y >> 2
        scores = []
        quad_scores = [[] for _ in range(4)]
        for dy in range(-reach_y, reach_y + 1):
            for dx in range(-reach_x, reach_x + 1):
                quad_totals = [0] * 4
                for j in range(16):
                    for i in range(16):
                        ax, ay = 16 * sb_x + i, 16 * sb_y + j
                        if ax < avg_w and ay < avg_h:
                            rx = min(max(ax + dx, 0), avg_w - 1)
                            ry = min(max(ay + dy, 0), avg_h - 1)
                            quad_totals[j // 8 * 2 + i // 8] += \
                                abs(int(avg_src[ay, ax]) - int(avg_ref[ry, rx]))
                scores.append((sum(quad_totals), dy, dx))
                for quad in range(4):
                    quad_scores[quad].append((quad_totals[quad], dy, dx))
        scores.sort()
        picks = scores[:2] if len(scores) > 1 else scores * 2
        picks += [min(quad_scores[quad]) for quad in range(4)]
        return [(4 * dx, 4 * dy) for _, dy, dx in picks]

    def blocks(self, avg_src, avg_ref, sb_x, sb_y, count):
        avg_h, avg_w = avg_src.shape
        reach_x, reach_y = self.job.range_x >> 2, self.job.range_y >> 2
        scores = [[] for _ in range(16)]
        for dy in range(-reach_y, reach_y + 1):
            for dx in range(-reach_x, reach_x + 1):
                totals = [0] * 16
                for j in range(16):
                    for i in range(16):
                        ax, ay = 16 * sb_x + i, 16 * sb_y + j
                        if ax < avg_w and ay < avg_h:
                            rx = min(max(ax + dx, 0), avg_w - 1)
                            ry = min(max(ay + dy, 0), avg_h - 1)
                            totals[j // 4 * 4 + i // 4] += \
                                abs(int(avg_src[ay, ax]) - int(avg_ref[ry, rx]))
                for block in range(16):
                    scores[block].append((totals[block], dy, dx))
        picks = [sorted(score)[:count] for score in scores]
        return [[(4 * dx, 4 * dy) for _, dy, dx in (pick * count)[:count]] for pick in picks]

    def part_key(self, part, sb_x, sb_y, vector):
        vx, vy = 8 * vector[0], 8 * vector[1]
        return self.key(self.sad(part, sb_x, sb_y, vx, vy), vx, vy)

    def search(self, avg_ref, block_rule=None):
        job = self.job
        avg_src = model.average_plane(self.src)
        out = {}
        line = {}
        for sb_y in range(job.sb_rows):
            for sb_x in range(job.sb_cols):
                left = line.get((sb_x - 1, sb_y), (0, 0))
                above = line.get((sb_x, sb_y - 1), (0, 0))
                coarse = self.coarse(avg_src, avg_ref, sb_x, sb_y)
                cands = coarse[:2] + [left, above, (0, 0)]
                center_a = min(cands, key=lambda c: self.part_key(0, sb_x, sb_y, c))
                if block_rule is not None:
                    blocks = self.blocks(avg_src, avg_ref, sb_x, sb_y, block_rule[1])
                centers_b = []
                for quad in range(4):
                    pool = [c for c in cands + [coarse[2 + quad]] if c != center_a]
                    centers_b.append(min(pool, key=lambda c: self.part_key(1 + quad, sb_x, sb_y, c))
                                     if pool else center_a)
                result = []
                for part in range(85):
                    if not self.part_valid(part, sb_x, sb_y):
                        result.append((0, 0, 0, False))
                        continue
                    size, row, col = model.PARTS[part]
                    centers = [(center_a, 4)]
                    if size < 64:
                        centers.append((centers_b[row // 32 * 2 + col // 32], 4))
                    if size <= 16 and block_rule is not None:
                        centers += [(center, block_rule[0])
                                    for center in blocks[row // 16 * 4 + col // 16]]
                    points = set()
                    for (cx, cy), reach in centers:
                        for iy in range(cy - reach, cy + reach + 1):
                            for ix in range(cx - reach, cx + reach + 1):
                                if abs(ix) <= job.range_x and abs(iy) <= job.range_y:
                                    points.add((8 * ix, 8 * iy))
                    best = min(points, key=lambda v: self.key(self.sad(part, sb_x, sb_y, *v), *v))
                    if part == 0:
                        line[(sb_x, sb_y)] = (best[0] // 8, best[1] // 8)
                    for step in ((4, 2) if job.quarter_stop else (4, 2, 1)):
                        options = [best] + [(best[0] + step * dx, best[1] + step * dy)
                                            for dy in (-1, 0, 1) for dx in (-1, 0, 1)
                                            if (dx, dy) != (0, 0)]
                        options = [v for v in options if self.in_range(*v)]
                        best = min(options, key=lambda v: self.key(self.sad(part, sb_x, sb_y, *v), *v))
                    result.append((best[0], best[1], self.sad(part, sb_x, sb_y, *best), True))
                out[(sb_x, sb_y)] = result
        return out

    def exhaustive(self, sb_x, sb_y):
        job = self.job
        result = []
        for part in range(85):
            if not self.part_valid(part, sb_x, sb_y):
                result.append((0, 0, 0, False))
                continue
            points = [(8 * ix, 8 * iy) for iy in range(-job.range_y, job.range_y + 1)
                      for ix in range(-job.range_x, job.range_x + 1)]
            best = min(points, key=lambda v: self.key(self.sad(part, sb_x, sb_y, *v), *v))
            for step in (4, 2, 1):
                options = [(best[0] + step * dx, best[1] + step * dy)
                           for dy in (-1, 0, 1) for dx in (-1, 0, 1)]
                options = [v for v in options if self.in_range(*v)]
                best = min(options, key=lambda v: self.key(self.sad(part, sb_x, sb_y, *v), *v))
            result.append((best[0], best[1], self.sad(part, sb_x, sb_y, *best), True))
        return result


def smooth_frame(rng, height, width, bd):
    base = rng.integers(0, 1 << bd, size=(height // 4 + 3, width // 4 + 3))
    up = np.kron(base, np.ones((4, 4), dtype=np.int64))[:height, :width]
    noise = rng.integers(-3, 4, size=(height, width))
    return np.clip(up + noise, 0, (1 << bd) - 1)


def test_search_vs_brute(rng):
    cases = [
        dict(width=24, height=20, family=0, bd10=0, quarter_stop=0, range_x=6, range_y=5, lam=0),
        dict(width=72, height=18, family=1, bd10=1, quarter_stop=0, range_x=9, range_y=4, lam=300),
        dict(width=20, height=70, family=2, bd10=0, quarter_stop=1, range_x=5, range_y=8, lam=40),
        dict(width=17, height=16, family=3, bd10=1, quarter_stop=0, range_x=3, range_y=2, lam=0),
    ]
    for number, fields in enumerate(cases):
        job = model.Job(search_en=1, **fields)
        job.cost = [int(v) for v in rng.integers(0, 60, size=16)]
        bd = job.bd
        ref = smooth_frame(rng, job.height, job.width, bd)
        src = np.roll(ref, (1, -2), axis=(0, 1))
        src = np.clip(src + rng.integers(-2, 3, size=src.shape), 0, (1 << bd) - 1)
        avg_ref = model.average_plane(ref)
        avg_src = model.average_plane(src)
        for rule in (model.BLOCK_RULE, None):
            brute = BruteForce(job, src, ref).search(avg_ref, (1, 2) if rule else None)
            line = {}
            for sb_y in range(job.sb_rows):
                for sb_x in range(job.sb_cols):
                    left = line.get((sb_x - 1, sb_y), (0, 0))
                    above = line.get((sb_x, sb_y - 1), (0, 0))
                    if rule:
                        result = model.search_superblock(job, src, ref, avg_src, avg_ref,
                                                         sb_x, sb_y, left, above)
                    else:
                        result = model.search_superblock(job, src, ref, avg_src, avg_ref,
                                                         sb_x, sb_y, left, above, None)
                    vectors, sads, valid, line[(sb_x, sb_y)] = result
                    fast = [(int(v[0]), int(v[1]), int(s), bool(ok))
                            for v, s, ok in zip(vectors, sads, valid)]
                    expected = brute[(sb_x, sb_y)]
                    bad = [p for p in range(85) if fast[p] != expected[p]]
                    check("search %s case %d sb (%d,%d)" % ("spec" if rule else "quadrant",
                                                            number, sb_x, sb_y), not bad,
                          "parts %s: %s vs %s" % (bad[:3], [fast[p] for p in bad[:3]],
                                                  [expected[p] for p in bad[:3]]))


def test_block_rule_vs_brute(rng):
    cases = [
        (dict(width=40, height=36, family=0, bd10=0, quarter_stop=0, range_x=9, range_y=6,
              lam=20), (2, 1)),
        (dict(width=24, height=70, family=3, bd10=1, quarter_stop=1, range_x=8, range_y=9,
              lam=0), (1, 2)),
        (dict(width=40, height=40, family=1, bd10=0, quarter_stop=0, range_x=8, range_y=4,
              lam=30), (1, 2)),
    ]
    for number, (fields, rule) in enumerate(cases):
        job = model.Job(search_en=1, **fields)
        job.cost = [int(v) for v in rng.integers(0, 60, size=16)]
        ref = smooth_frame(rng, job.height, job.width, job.bd)
        src = np.roll(ref, (-3, 5), axis=(0, 1))
        src[8:24, 16:32] = np.roll(ref, (2, -7), axis=(0, 1))[8:24, 16:32]
        if number == 2:
            # motion past the range puts block centers on its corners, so their squares clip
            src = np.roll(ref, (-6, -11), axis=(0, 1))
            src[16:32, 0:16] = np.roll(ref, (6, 11), axis=(0, 1))[16:32, 0:16]
        avg_src, avg_ref = model.average_plane(src), model.average_plane(ref)
        brute = BruteForce(job, src, ref)
        expected = brute.search(avg_ref, rule)
        changed = [sb for sb, parts in brute.search(avg_ref).items() if parts != expected[sb]]
        check("block rule case %d moves a vector" % number, changed)
        corners = set()
        line = {}
        for sb_y in range(job.sb_rows):
            for sb_x in range(job.sb_cols):
                blocks = model.block_candidates(job, avg_src, avg_ref, sb_x, sb_y, rule[1])
                check("block centers case %d" % number,
                      blocks == brute.blocks(avg_src, avg_ref, sb_x, sb_y, rule[1]))
                corners |= {center for centers in blocks for center in centers
                            if abs(center[0]) == job.range_x and abs(center[1]) == job.range_y}
                left = line.get((sb_x - 1, sb_y), (0, 0))
                above = line.get((sb_x, sb_y - 1), (0, 0))
                vectors, sads, valid, line[(sb_x, sb_y)] = model.search_superblock(
                    job, src, ref, avg_src, avg_ref, sb_x, sb_y, left, above, rule)
                fast = [(int(v[0]), int(v[1]), int(s), bool(ok))
                        for v, s, ok in zip(vectors, sads, valid)]
                bad = [p for p in range(85) if fast[p] != expected[(sb_x, sb_y)][p]]
                check("block rule case %d sb (%d,%d)" % (number, sb_x, sb_y), not bad,
                      "parts %s" % bad[:5])
        check("block rule case %d centers on range corners" % number,
              number != 2 or corners, str(corners))


def test_coarse(rng):
    for width, height, range_x, range_y in ((100, 70, 64, 32), (40, 24, 13, 6), (16, 16, 3, 2)):
        job = model.Job(width=width, height=height, range_x=range_x, range_y=range_y)
        avg_src = model.average_plane(rng.integers(0, 40, size=(height, width)))
        avg_ref = model.average_plane(rng.integers(0, 40, size=(height, width)))
        brute = BruteForce(job, avg_src, avg_src)
        for sb_y in range(job.sb_rows):
            for sb_x in range(job.sb_cols):
                fast = model.coarse_candidates(job, avg_src, avg_ref, sb_x, sb_y)
                expected = brute.coarse(avg_src, avg_ref, sb_x, sb_y)
                check("coarse %dx%d sb (%d,%d)" % (width, height, sb_x, sb_y),
                      [tuple(c) for c in fast] == expected, "%s vs %s" % (fast, expected))
    flat = np.zeros((4, 4), dtype=np.int64)
    job = model.Job(width=16, height=16, range_x=8, range_y=4)
    check("coarse ties", model.coarse_candidates(job, flat, flat, 0, 0)
          == [(-8, -4), (-4, -4)] + [(-8, -4)] * 4)


def test_exhaustive_vs_brute(rng):
    job = model.Job(search_en=1, width=20, height=16, family=0, bd10=0, range_x=3, range_y=2, lam=0)
    ref = smooth_frame(rng, 16, 20, 8)
    src = np.roll(ref, (1, 1), axis=(0, 1))
    vectors, sads, valid, _ = model.exhaustive_superblock(job, src, ref, 0, 0)
    fast = [(int(v[0]), int(v[1]), int(s), bool(ok)) for v, s, ok in zip(vectors, sads, valid)]
    expected = BruteForce(job, src, ref).exhaustive(0, 0)
    bad = [p for p in range(85) if fast[p] != expected[p]]
    check("exhaustive", not bad, "parts %s" % bad[:5])


# =============================================================================
# Refinement centers
# =============================================================================

def quadrant_sads(job, avg_src, avg_ref, sb_x, sb_y):
    """QSAD of every quadrant and offset, as (qsad, dy, dx) lists per quadrant."""
    avg_h, avg_w = avg_src.shape
    reach_x, reach_y = job.range_x >> 2, job.range_y >> 2
    scores = [[] for _ in range(4)]
    for quad in range(4):
        cols = 16 * sb_x + 8 * (quad & 1) + np.arange(8)
        rows = 16 * sb_y + 8 * (quad >> 1) + np.arange(8)
        cols, rows = cols[cols < avg_w], rows[rows < avg_h]
        source = avg_src[rows][:, cols].astype(np.int64)
        for dy in range(-reach_y, reach_y + 1):
            for dx in range(-reach_x, reach_x + 1):
                ref_rows = np.clip(rows + dy, 0, avg_h - 1)
                ref_cols = np.clip(cols + dx, 0, avg_w - 1)
                total = int(np.abs(source - avg_ref[ref_rows][:, ref_cols]).sum())
                scores[quad].append((total, dy, dx))
    return scores


def quadrant_minima(job, avg_src, avg_ref, sb_x, sb_y):
    return [(4 * dx, 4 * dy) for _, dy, dx in
            (min(scores) for scores in quadrant_sads(job, avg_src, avg_ref, sb_x, sb_y))]


def planted_quadrants(avg_ref, shifts):
    """Averaged source whose quadrant q of every SB is avg_ref moved by shifts[q]."""
    avg_h, avg_w = avg_ref.shape
    avg_src = np.zeros_like(avg_ref)
    for ay in range(avg_h):
        for ax in range(avg_w):
            dx, dy = shifts[(ay % 16) // 8 * 2 + (ax % 16) // 8]
            avg_src[ay, ax] = avg_ref[min(max(ay + dy, 0), avg_h - 1),
                                      min(max(ax + dx, 0), avg_w - 1)]
    return avg_src


def test_quadrant_minima(rng):
    # random planes, partial SBs and quadrants with no sample in the frame
    for width, height, range_x, range_y in ((100, 70, 64, 32), (72, 40, 18, 9), (136, 72, 26, 13),
                                            (40, 24, 4, 3), (20, 16, 3, 7)):
        job = model.Job(width=width, height=height, range_x=range_x, range_y=range_y)
        avg_src = model.average_plane(rng.integers(0, 1024, size=(height, width)))
        avg_ref = model.average_plane(rng.integers(0, 1024, size=(height, width)))
        for sb_y in range(job.sb_rows):
            for sb_x in range(job.sb_cols):
                fast = [tuple(c) for c in model.coarse_candidates(job, avg_src, avg_ref, sb_x, sb_y)]
                expected = quadrant_minima(job, avg_src, avg_ref, sb_x, sb_y)
                check("quad minima %dx%d r%d,%d sb (%d,%d)" % (width, height, range_x, range_y,
                                                              sb_x, sb_y),
                      fast[2:] == expected, "%s vs %s" % (fast[2:], expected))
                # no candidate can lie outside the range, so section 6.6 has no rule for one
                for vx, vy in fast:
                    check("coarse in range", abs(vx) <= range_x and abs(vy) <= range_y)

    # a quadrant outside the averaged frame scores 0 everywhere and takes the first offset
    job = model.Job(width=72, height=40, range_x=12, range_y=8)
    plane = rng.integers(0, 256, size=(40, 72))
    avg = model.average_plane(plane)
    fast = model.coarse_candidates(job, avg, model.average_plane(plane[::-1]), 1, 0)
    check("quad outside frame", fast[3] == (-12, -8) and fast[5] == (-12, -8), str(fast))
    scores = quadrant_sads(job, avg, avg, 1, 0)
    check("quad outside frame sums", all(s[0] == 0 for s in scores[1] + scores[3]))

    # planted quadrant motion, reach limits included, gives a unique zero per quadrant
    job = model.Job(width=160, height=128, range_x=24, range_y=16)
    avg_ref = rng.integers(0, 1024, size=(32, 40))
    shifts = [(6, -4), (-6, 4), (-2, 3), (5, 1)]
    avg_src = planted_quadrants(avg_ref, shifts)
    fast = model.coarse_candidates(job, avg_src, avg_ref, 1, 0)
    check("quad planted", fast[2:] == [(4 * dx, 4 * dy) for dx, dy in shifts], str(fast))
    scores = quadrant_sads(job, avg_src, avg_ref, 1, 0)
    check("quad planted unique", all(sorted(s)[1][0] > 0 for s in scores))

    # periodic content: several offsets tie at zero, lower dy and then lower dx wins
    job = model.Job(width=160, height=128, range_x=20, range_y=12)
    table = rng.integers(0, 1024, size=(3, 5))
    y, x = np.mgrid[0:32, 0:40]
    avg_ref = table[y % 3, x % 5]
    avg_src = planted_quadrants(avg_ref, [(1, 1), (2, 0), (-1, 2), (0, -1)])
    for sb_y in range(2):
        scores = quadrant_sads(job, avg_src, avg_ref, 1, sb_y)
        fast = model.coarse_candidates(job, avg_src, avg_ref, 1, sb_y)
        for quad in range(4):
            zeros = sorted((dy, dx) for total, dy, dx in scores[quad] if total == 0)
            check("quad tie count sb %d q%d" % (sb_y, quad), len(zeros) > 1, str(zeros))
            check("quad tie order sb %d q%d" % (sb_y, quad),
                  bool(zeros) and fast[2 + quad] == (4 * zeros[0][1], 4 * zeros[0][0]),
                  "%s vs %s" % (fast[2 + quad], zeros[:2]))

    # flat planes: every offset ties, so every quadrant takes (-CX, -CY)
    flat = np.full((16, 16), 9, dtype=np.int64)
    job = model.Job(width=64, height=64, range_x=13, range_y=6)
    check("quad flat", model.coarse_candidates(job, flat, flat, 0, 0)[2:] == [(-12, -4)] * 4)


def block_sads(job, avg_src, avg_ref, sb_x, sb_y):
    """BSAD of every block and offset, as (bsad, dy, dx) lists per block."""
    avg_h, avg_w = avg_src.shape
    reach_x, reach_y = job.range_x >> 2, job.range_y >> 2
    scores = [[] for _ in range(16)]
    for block in range(16):
        cols = 16 * sb_x + 4 * (block & 3) + np.arange(4)
        rows = 16 * sb_y + 4 * (block >> 2) + np.arange(4)
        cols, rows = cols[cols < avg_w], rows[rows < avg_h]
        source = avg_src[rows][:, cols].astype(np.int64)
        for dy in range(-reach_y, reach_y + 1):
            for dx in range(-reach_x, reach_x + 1):
                ref_rows = np.clip(rows + dy, 0, avg_h - 1)
                ref_cols = np.clip(cols + dx, 0, avg_w - 1)
                total = int(np.abs(source - avg_ref[ref_rows][:, ref_cols]).sum())
                scores[block].append((total, dy, dx))
    return scores


def block_rule_centers(job, avg_src, avg_ref, sb_x, sb_y):
    """K0 and K1 of every block from the sorted sums, K1 = K0 with one offset."""
    out = []
    for scores in block_sads(job, avg_src, avg_ref, sb_x, sb_y):
        ranked = sorted(scores)
        ranked = ranked[:2] if len(ranked) > 1 else ranked * 2
        out.append([(4 * dx, 4 * dy) for _, dy, dx in ranked])
    return out


def test_block_centers(rng):
    # random planes, partial SBs and blocks with no sample in the frame
    for width, height, range_x, range_y in ((100, 70, 64, 32), (72, 40, 18, 9), (136, 72, 26, 13),
                                            (40, 24, 4, 3), (20, 16, 3, 7), (16, 16, 3, 2)):
        job = model.Job(width=width, height=height, range_x=range_x, range_y=range_y)
        avg_src = model.average_plane(rng.integers(0, 1024, size=(height, width)))
        avg_ref = model.average_plane(rng.integers(0, 1024, size=(height, width)))
        for sb_y in range(job.sb_rows):
            for sb_x in range(job.sb_cols):
                fast = model.block_candidates(job, avg_src, avg_ref, sb_x, sb_y, 2)
                expected = block_rule_centers(job, avg_src, avg_ref, sb_x, sb_y)
                check("block centers %dx%d r%d,%d sb (%d,%d)" % (width, height, range_x, range_y,
                                                                sb_x, sb_y),
                      fast == expected, "%s vs %s" % (fast[:2], expected[:2]))
                check("block centers in range", all(abs(x) <= range_x and abs(y) <= range_y
                                                    for centers in fast for x, y in centers))
                check("block sums width", all(total < 1 << 14 for scores in
                                              block_sads(job, avg_src, avg_ref, sb_x, sb_y)
                                              for total, _, _ in scores))

    # equal sums at (1, -1) and (-1, 0) alone give K0 = (4, -4) and K1 = (-4, 0)
    job = model.Job(width=160, height=192, range_x=8, range_y=4)
    table = rng.permutation(7) * 90 + 5
    y, x = np.mgrid[0:48, 0:40]
    avg_ref = table[(x + 2 * y) % 7]
    avg_src = table[(x + 2 * y - 1) % 7]
    scores = block_sads(job, avg_src, avg_ref, 1, 1)
    check("block tie pair zeros", all(sorted((dy, dx) for total, dy, dx in s if total == 0)
                                      == [(-1, 1), (0, -1)] for s in scores))
    check("block tie pair", model.block_candidates(job, avg_src, avg_ref, 1, 1, 2)
          == [[(4, -4), (-4, 0)]] * 16)

    # three equal sums in one row
    table = rng.permutation(6) * 150 + 7
    avg_ref = table[x % 2 + 2 * (y % 3)]
    scores = block_sads(job, avg_ref, avg_ref, 1, 1)
    check("block tie row zeros", all(sorted((dy, dx) for total, dy, dx in s if total == 0)
                                     == [(0, -2), (0, 0), (0, 2)] for s in scores))
    check("block tie row", model.block_candidates(job, avg_ref, avg_ref, 1, 1, 2)
          == [[(-8, 0), (0, 0)]] * 16)

    # a single offset
    for range_x, range_y in ((3, 2), (0, 0), (2, 3)):
        job = model.Job(width=72, height=40, range_x=range_x, range_y=range_y)
        avg_src = model.average_plane(rng.integers(0, 1024, size=(40, 72)))
        avg_ref = model.average_plane(rng.integers(0, 1024, size=(40, 72)))
        for sb_x in range(2):
            check("block single offset r%d,%d" % (range_x, range_y),
                  model.block_candidates(job, avg_src, avg_ref, sb_x, 0, 2) == [[(0, 0)] * 2] * 16)

    # blocks outside the averaged frame (18 x 10) take the first two offsets, even as
    # neighbours, and the partial blocks follow the sums of their inside positions
    for range_x, range_y, first in ((12, 8, [(-12, -8), (-8, -8)]), (3, 8, [(0, -8), (0, -4)]),
                                    (13, 3, [(-12, 0), (-8, 0)])):
        job = model.Job(width=72, height=40, range_x=range_x, range_y=range_y)
        avg_src = model.average_plane(rng.integers(0, 1024, size=(40, 72)))
        avg_ref = model.average_plane(rng.integers(0, 1024, size=(40, 72)))
        fast = model.block_candidates(job, avg_src, avg_ref, 1, 0, 2)
        scores = block_sads(job, avg_src, avg_ref, 1, 0)
        outside = [k for k in range(16) if k & 3 or k >> 2 == 3]
        check("block outside sums r%d,%d" % (range_x, range_y),
              all(total == 0 for k in outside for total, _, _ in scores[k]))
        check("block outside r%d,%d" % (range_x, range_y),
              all(fast[k] == first for k in outside), str(fast))
        check("block partial r%d,%d" % (range_x, range_y),
              fast == block_rule_centers(job, avg_src, avg_ref, 1, 0)
              and all(max(scores[k])[0] > 0 for k in range(0, 12, 4)), str(fast))

    # block squares clipped by the range
    for center, rx, ry, size in (((8, 4), 8, 4, 4), ((-8, -4), 8, 4, 4), ((-8, 0), 8, 4, 6),
                                 ((0, 4), 9, 4, 6), ((0, 0), 0, 0, 1), ((0, 0), 1, 0, 3),
                                 ((4, -4), 9, 6, 9)):
        job = model.Job(range_x=rx, range_y=ry)
        got = model.square(center, 1, rx, ry)
        check("block square %s r%d,%d" % (center, rx, ry), len(got) == size
              and set(got) == square_points(center, job, 1) and len(set(got)) == len(got),
              str(got))


def integer_result(job, src, ref, avg_src, avg_ref, sb_x, sb_y, left, above, rule):
    """search_superblock with the fractional steps switched off."""
    saved = model.SuperblockSearch.fractional
    model.SuperblockSearch.fractional = lambda self, best, best_sad, steps: (best, best_sad)
    try:
        return model.search_superblock(job, src, ref, avg_src, avg_ref, sb_x, sb_y, left, above,
                                       rule)
    finally:
        model.SuperblockSearch.fractional = saved


def test_rule_sets(rng):
    # rule selection
    check("rule spec", model.rule_of("spec", 3, 1) == (1, 2) == model.BLOCK_RULE)
    check("rule quadrant", model.rule_of("quadrant") is None)
    check("rule block16", model.rule_of("block16", 3, 2) == (3, 2))
    for function in (model.search_superblock, model.search_job, model.grade_job,
                     model.search_quality):
        check("default rule %s" % function.__name__,
              inspect.signature(function).parameters["block_rule"].default == model.BLOCK_RULE)

    # sets of the large partitions and the union
    cases = [
        dict(width=136, height=72, family=0, bd10=0, range_x=16, range_y=8, lam=60,
             shifts=[(6, -3), (-7, 5), (2, 7), (-4, -6)], blocks={1: (-12, 4), 6: (8, -8),
                                                                 12: (12, 8)}),
        dict(width=72, height=72, family=3, bd10=1, range_x=9, range_y=6, lam=0,
             shifts=[(1, 1), (-2, 0), (0, 3), (2, -1)], blocks={0: (-8, -4), 5: (8, 4),
                                                                10: (8, -4), 15: (-8, 4)}),
    ]
    for number, fields in enumerate(cases):
        shifts = fields.pop("shifts")
        planted = fields.pop("blocks")
        job = model.Job(search_en=1, **fields)
        job.cost = [int(v) for v in rng.integers(0, 60, size=16)]
        src, ref = quadrant_frames(rng, job, shifts, blocks=planted)
        avg_src, avg_ref = model.average_plane(src), model.average_plane(ref)
        line = {}
        moved = 0
        for sb_y in range(job.sb_rows):
            for sb_x in range(job.sb_cols):
                where = "case %d sb (%d,%d)" % (number, sb_x, sb_y)
                left = line.get((sb_x - 1, sb_y), (0, 0))
                above = line.get((sb_x, sb_y - 1), (0, 0))
                spec = model.search_superblock(job, src, ref, avg_src, avg_ref, sb_x, sb_y,
                                               left, above)
                quad = model.search_superblock(job, src, ref, avg_src, avg_ref, sb_x, sb_y,
                                               left, above, None)
                check("large partitions keep their sets " + where,
                      np.array_equal(spec[0][:5], quad[0][:5])
                      and np.array_equal(spec[1][:5], quad[1][:5]) and spec[3] == quad[3])
                moved += int((spec[0][5:] != quad[0][5:]).any())
                line[(sb_x, sb_y)] = spec[3]

                # integer results of both rules
                search = model.SuperblockSearch(job, src, ref, sb_x, sb_y)
                got = [integer_result(job, src, ref, avg_src, avg_ref, sb_x, sb_y, left, above,
                                      rule) for rule in (model.BLOCK_RULE, None)]
                keys = [search.keys(sads, vectors) for vectors, sads, _, _ in got]
                valid = got[0][2]
                check("union never worse " + where, (keys[0] <= keys[1])[valid].all())
                check("union same key same vector " + where,
                      ((keys[0] != keys[1]) | (got[0][0] == got[1][0]).all(axis=1))[valid].all())

                # repeated pairs
                vectors, sads, _, _ = got[1]
                parts = np.repeat(np.arange(model.NUM_PARTS), 3)
                cands = np.repeat(vectors, 3, axis=0)
                same = search.keep_best(vectors, sads, parts, cands)
                check("union repeats " + where, np.array_equal(same[0], vectors)
                      and np.array_equal(same[1], sads))
                extra = np.repeat(vectors + 8, 2, axis=0)
                twice = search.keep_best(vectors, sads, parts[::3].repeat(2), extra)
                once = search.keep_best(vectors, sads, np.arange(model.NUM_PARTS), vectors + 8)
                check("union once " + where, np.array_equal(twice[0], once[0])
                      and np.array_equal(twice[1], once[1]))
        check("block rule moves small partitions case %d" % number, moved > 0)

    # every block square inside the square of A
    job = model.Job(search_en=1, width=136, height=40, family=2, bd10=0, range_x=3, range_y=2,
                    lam=20)
    job.cost = [int(v) for v in rng.integers(0, 60, size=16)]
    src, ref = quadrant_frames(rng, job, [(2, 1), (-3, 2), (0, 0), (1, -2)])
    avg_src, avg_ref = model.average_plane(src), model.average_plane(ref)
    line = {}
    for sb_x in range(job.sb_cols):
        left = line.get((sb_x - 1, 0), (0, 0))
        spec = model.search_superblock(job, src, ref, avg_src, avg_ref, sb_x, 0, left, (0, 0))
        quad = model.search_superblock(job, src, ref, avg_src, avg_ref, sb_x, 0, left, (0, 0),
                                       None)
        check("union inside A sb %d" % sb_x, all(np.array_equal(a, b) for a, b in
                                                 zip(spec[:3], quad[:3])) and spec[3] == quad[3])
        line[(sb_x, 0)] = spec[3]


def integer_sads(job, src, ref, sb_x, sb_y, vectors):
    """Full-pel SADs of all 85 partitions at each vector, one slice per partition."""
    height, width = src.shape
    rows = 64 * sb_y + np.arange(64)
    cols = 64 * sb_x + np.arange(64)
    inside = (rows[:, None] < height) & (cols[None, :] < width)
    source = src[np.minimum(rows, height - 1)][:, np.minimum(cols, width - 1)]
    out = {}
    for ix, iy in vectors:
        pred = ref[np.clip(rows + iy, 0, height - 1)][:, np.clip(cols + ix, 0, width - 1)]
        diff = np.where(inside, np.abs(source - pred), 0)
        out[(ix, iy)] = [int(diff[row:row + size, col:col + size].sum())
                         for size, row, col in model.PARTS]
    return out


def center_rule(brute, sads, cands, quad_cands):
    """A and Bq of section 6.6 from the candidate SADs."""
    def key(part, vector):
        return brute.key(sads[vector][part], 8 * vector[0], 8 * vector[1])
    center_a = min(set(cands), key=lambda v: key(0, v))
    centers_b = []
    for quad in range(4):
        pool = set(cands + [quad_cands[quad]]) - {center_a}
        centers_b.append(min(pool, key=lambda v: key(1 + quad, v)) if pool else center_a)
    return center_a, centers_b


def square_points(center, job, reach=4):
    cx, cy = center
    return {(ix, iy) for iy in range(cy - reach, cy + reach + 1)
            for ix in range(cx - reach, cx + reach + 1)
            if abs(ix) <= job.range_x and abs(iy) <= job.range_y}


def quadrant_frames(rng, job, shifts, noise=2, blocks=None):
    """Reference and a source whose quadrant q of every SB moves by shifts[q], and
    16x16 block k by blocks[k] where given."""
    top = (1 << job.bd) - 1
    ref = smooth_frame(rng, job.height, job.width, job.bd)
    y, x = np.mgrid[0:job.height, 0:job.width]
    quad = (y % 64) // 32 * 2 + (x % 64) // 32
    move = np.array(shifts)[quad]
    block = (y % 64) // 16 * 4 + (x % 64) // 16
    for number, shift in (blocks or {}).items():
        move[block == number] = shift
    src = ref[np.clip(y + move[..., 1], 0, job.height - 1), np.clip(x + move[..., 0], 0, job.width - 1)]
    src = src + rng.integers(-noise, noise + 1, size=src.shape)
    return np.clip(src, 0, top), ref


def test_center_choice(rng):
    job = model.Job(search_en=1, width=72, height=70, range_x=10, range_y=7, lam=90, family=1)
    job.cost = [int(v) for v in rng.integers(0, 50, size=16)]
    src, ref = quadrant_frames(rng, job, [(3, -2), (-5, 4), (7, 6), (0, -6)])
    brute = BruteForce(job, src, ref)
    space = [(ix, iy) for iy in range(-7, 8) for ix in range(-10, 11)]
    for sb_y in range(job.sb_rows):
        for sb_x in range(job.sb_cols):
            search = model.SuperblockSearch(job, src, ref, sb_x, sb_y)
            sads = integer_sads(job, src, ref, sb_x, sb_y, space)
            where = "sb (%d,%d)" % (sb_x, sb_y)

            # every candidate equal to ZERO: Bq = A = ZERO
            center_a, centers_b = model.refinement_centers(search, [(0, 0)] * 6, (0, 0), (0, 0))
            check("centers all equal " + where, center_a == (0, 0) and centers_b == [(0, 0)] * 4,
                  "%s %s" % (center_a, centers_b))

            # every candidate but ABOVE and ZERO is the best 64x64 vector: A is that
            # vector and every Bq is ZERO, the only other one (or A when A is ZERO)
            best = min(space, key=lambda v: brute.key(sads[v][0], 8 * v[0], 8 * v[1]))
            center_a, centers_b = model.refinement_centers(search, [best] * 6, best, (0, 0))
            check("centers dup A " + where, center_a == best and centers_b == [(0, 0)] * 4,
                  "%s %s vs %s" % (center_a, centers_b, best))

            # random candidate lists with repeats, against the rule computed from brute SADs
            for trial in range(40):
                picks = [space[int(i)] for i in rng.integers(0, len(space), size=8)]
                if trial % 4 == 0:
                    picks[1] = picks[0]
                if trial % 4 == 1:
                    picks[2], picks[3] = picks[0], picks[0]
                if trial % 4 == 2:
                    picks[4:8] = [picks[int(rng.integers(0, 4))] for _ in range(4)]
                coarse = picks[0:2] + picks[4:8]
                left, above = picks[2], picks[3]
                cands = [picks[0], picks[1], left, above, (0, 0)]
                expected = center_rule(brute, sads, cands, picks[4:8])
                got = model.refinement_centers(search, coarse, left, above)
                check("centers rule %s trial %d" % (where, trial), got == expected,
                      "%s vs %s, candidates %s quads %s" % (got, expected, cands, picks[4:8]))
                center_a, centers_b = got
                for quad, center_b in enumerate(centers_b):
                    check("centers differ from A", center_b != center_a
                          or set(cands + [picks[4 + quad]]) == {center_a})

    # squares at and past the range limits are clipped to the range
    job = model.Job(range_x=10, range_y=7)
    for center in ((10, 7), (-10, -7), (8, -6), (0, 0), (10, 0), (3, 7)):
        got = set(model.square(center, 4, 10, 7))
        check("square %s" % (center,), got == square_points(center, job)
              and all(abs(x) <= 10 and abs(y) <= 7 for x, y in got))
    check("square corner size", len(model.square((10, 7), 4, 10, 7)) == 25)
    check("square zero range", model.square((0, 0), 4, 0, 0) == [(0, 0)])


def test_integer_sets(rng):
    saved_fractional = model.SuperblockSearch.fractional
    cases = [
        dict(width=100, height=72, family=0, bd10=0, range_x=12, range_y=8, lam=40,
             shifts=[(6, -3), (-7, 5), (2, 7), (-4, -6)], blocks={5: (-8, 4), 15: (8, -8)}),
        dict(width=72, height=100, family=1, bd10=1, range_x=9, range_y=6, lam=200,
             shifts=[(9, 6), (-9, -6), (-8, 5), (8, -5)], blocks={2: (-8, -4), 9: (4, 4)}),
        dict(width=40, height=24, family=2, bd10=0, range_x=3, range_y=2, lam=10,
             shifts=[(2, 1), (-3, 2), (0, 0), (1, -2)], blocks={}),
    ]
    for number, fields in enumerate(cases):
        shifts = fields.pop("shifts")
        planted = fields.pop("blocks")
        job = model.Job(search_en=1, **fields)
        job.cost = [int(v) for v in rng.integers(0, 60, size=16)]
        src, ref = quadrant_frames(rng, job, shifts, blocks=planted)
        avg_src, avg_ref = model.average_plane(src), model.average_plane(ref)
        brute = BruteForce(job, src, ref)
        space = [(ix, iy) for iy in range(-job.range_y, job.range_y + 1)
                 for ix in range(-job.range_x, job.range_x + 1)]
        line = {}
        spread = 0
        from_blocks = 0
        for sb_y in range(job.sb_rows):
            for sb_x in range(job.sb_cols):
                left = line.get((sb_x - 1, sb_y), (0, 0))
                above = line.get((sb_x, sb_y - 1), (0, 0))
                where = "case %d sb (%d,%d)" % (number, sb_x, sb_y)
                sads = integer_sads(job, src, ref, sb_x, sb_y, space)
                coarse = [tuple(c) for c in model.coarse_candidates(job, avg_src, avg_ref, sb_x, sb_y)]
                center_a, centers_b = center_rule(brute, sads, coarse[:2] + [left, above, (0, 0)],
                                                  coarse[2:])
                blocks = brute.blocks(avg_src, avg_ref, sb_x, sb_y, 2)
                search = model.SuperblockSearch(job, src, ref, sb_x, sb_y)
                got = model.refinement_centers(search, coarse, left, above)
                check("integer centers " + where, got == (center_a, centers_b),
                      "%s vs %s" % (got, (center_a, centers_b)))
                spread += len(set(centers_b) - {center_a}) > 1

                # the integer result: fractional steps switched off for this call
                model.SuperblockSearch.fractional = lambda self, best, best_sad, steps: (best, best_sad)
                try:
                    vectors, _, valid, integer_64 = model.search_superblock(
                        job, src, ref, avg_src, avg_ref, sb_x, sb_y, left, above)
                finally:
                    model.SuperblockSearch.fractional = saved_fractional
                final, _, _, _ = model.search_superblock(job, src, ref, avg_src, avg_ref,
                                                         sb_x, sb_y, left, above)
                line[(sb_x, sb_y)] = integer_64
                for part in np.nonzero(valid)[0]:
                    centers = evaluated_centers(part, center_a, centers_b, blocks)
                    points = set()
                    for center, reach, _, _ in centers:
                        points |= square_points(center, job, reach)
                    best = min(points, key=lambda v: brute.key(sads[v][part], 8 * v[0], 8 * v[1]))
                    vector = (int(vectors[part, 0]) >> 3, int(vectors[part, 1]) >> 3)
                    check("integer in set %s part %d" % (where, part), vector in points
                          and int(vectors[part, 0]) % 8 == 0 and int(vectors[part, 1]) % 8 == 0,
                          "%s centers %s %s" % (vector, center_a, centers_b))
                    check("integer best %s part %d" % (where, part), vector == best,
                          "%s vs %s" % (vector, best))
                    check("final near a center %s part %d" % (where, part),
                          any(abs(int(final[part, 0]) - 8 * cx) <= 8 * reach + 7
                              and abs(int(final[part, 1]) - 8 * cy) <= 8 * reach + 7
                              for (cx, cy), reach, _, _ in centers))
                    check("region %s part %d" % (where, part),
                          region_holds(part, vector, final[part], centers))
                    near = [reach for center, reach, _, _ in centers
                            if vector in square_points(center, job, reach)]
                    from_blocks += near == [1] or near == [1, 1]
                check("integer 64x64 " + where, integer_64 == vector_of(vectors[0]))
        check("distinct Bq case %d" % number, number == 2 or spread > 0)
        check("block squares used case %d" % number, number == 2 or from_blocks > 0)


def evaluated_centers(part, center_a, centers_b, blocks):
    """(center, reach, region corner, region size) of each square a partition sees.

    The corner is the region's first sample from the SB corner. Region A is 80x80 at
    A - 8, region Bq 48x48 at the quadrant corner + Bq - 8, and a block region 26x26
    at the block corner + K - 5.
    """
    size, row, col = model.PARTS[part]
    centers = [(center_a, 4, (center_a[0] - 8, center_a[1] - 8), 80)]
    if size < 64:
        quad = int(model.PART_QUAD[part])
        bx, by = centers_b[quad]
        centers.append((centers_b[quad], 4,
                        (32 * (quad & 1) + bx - 8, 32 * (quad >> 1) + by - 8), 48))
    if size <= 16:
        block = int(model.PART_BLOCK[part])
        for kx, ky in blocks[block]:
            centers.append(((kx, ky), 1, (16 * (block & 3) + kx - 5, 16 * (block >> 2) + ky - 5),
                            26))
    return centers


def region_holds(part, integer, final, centers):
    """The 8-tap windows of the final vector lie in the region of every center whose
    square holds the integer vector, and at least one square holds it."""
    size, row, col = model.PARTS[part]
    holding = [(origin, extent) for (cx, cy), reach, origin, extent in centers
               if abs(integer[0] - cx) <= reach and abs(integer[1] - cy) <= reach]
    for origin, extent in holding:
        for axis, start in ((0, col), (1, row)):
            first = start + (int(final[axis]) >> 3) - 3
            last = start + size - 1 + (int(final[axis]) >> 3) + 4
            if first < origin[axis] or last > origin[axis] + extent - 1:
                return False
    return bool(holding)


def test_region_extent():
    # Vectors within reach of a center, moved by up to 7/8 pel, on the partitions that
    # read the center's region: their 8-tap windows fill the region exactly.
    center = (5, -3)
    regions = [(-1, 4, [0], (0, 0), 80, 8)]
    regions += [(quad, 4, list(model.QUAD_PARTS[quad]), (32 * (quad & 1), 32 * (quad >> 1)),
                 48, 8) for quad in range(4)]
    regions += [(4 + block, 1, list(model.BLOCK_PARTS[block]),
                 (16 * (block & 3), 16 * (block >> 2)), 26, 5) for block in range(16)]
    for name, reach, parts, corner, extent, margin in regions:
        low = [8 * (c - reach) - 7 for c in center]
        high = [8 * (c + reach) + 7 for c in center]
        for axis in (0, 1):
            starts = [model.PARTS[p][2 - axis] for p in parts]
            sizes = [model.PARTS[p][0] for p in parts]
            first = min(start + (low[axis] >> 3) - 3 for start in starts)
            last = max(start + size - 1 + (high[axis] >> 3) + 4 for start, size in zip(starts, sizes))
            origin = corner[axis] + center[axis] - margin
            check("region extent %d axis %d" % (name, axis),
                  first == origin and last == origin + extent - 1,
                  "%d..%d, region %d..%d" % (first, last, origin, origin + extent - 1))


def vector_of(eighth):
    return (int(eighth[0]) >> 3, int(eighth[1]) >> 3)


# =============================================================================
# Region edges on real searches
# =============================================================================

REGION_KINDS = {80: "A", 48: "B", 26: "K"}
REGION_EDGES = ("left", "right", "top", "bottom")
WINNER_FLOOR = 36
EVALUATED_FLOOR = 360


def bilinear_frame(rng, height, width, bd, spacing=6):
    base = rng.integers(0, 1 << bd, size=(height // spacing + 2, width // spacing + 2))
    rows = np.array([np.interp(np.arange(width) / spacing, np.arange(base.shape[1]), line)
                     for line in base])
    full = np.array([np.interp(np.arange(height) / spacing, np.arange(base.shape[0]), column)
                     for column in rows.T]).T
    return np.clip(np.rint(full), 0, (1 << bd) - 1).astype(np.int64)


def edge_offset(rng, index, count, sides, reach):
    if index == 0 and "low" in sides:
        return -8 * reach - int(rng.integers(1, 8))
    if index == count - 1 and "high" in sides:
        return 8 * reach + int(rng.integers(0, 8))
    return 0


def edge_motion(rng, job, modes):
    """Eighth-pel motion of every 8x8 block, (rows, columns, 2).

    Each region of an SB's mode (the SB, its quadrants or its 16x16 blocks) moves by
    a full-pel base on the 4-pel coarse grid. Its border blocks on the named sides
    move the reach of the region's square further out, plus 0 to 7/8 pel on the high
    side and 1/8 to 7/8 pel on the low side, so that many of their winners sit on
    the edge of the square and their windows on the edge of the region.
    """
    rows8, cols8 = -(-job.height // 8), -(-job.width // 8)
    motion = np.zeros((rows8, cols8, 2), dtype=np.int64)
    grid_x, grid_y = (job.range_x - 5) // 4, (job.range_y - 5) // 4

    def base():
        return (4 * int(rng.integers(-grid_x, grid_x + 1)),
                4 * int(rng.integers(-grid_y, grid_y + 1)))

    both = ("low", "high")
    for sb_y in range(job.sb_rows):
        for sb_x in range(job.sb_cols):
            mode = modes[(sb_y * job.sb_cols + sb_x) % len(modes)]
            if mode == "sb":
                groups = [(0, 0, 8, base(), both, both, 4)]
            elif mode == "block":
                groups = [(2 * (block >> 2), 2 * (block & 3), 2, base(), both, both, 1)
                          for block in range(16)]
            else:
                # outer: sides on the SB's border, inner: sides on the other quadrants
                outer = mode == "quadrant outer"
                groups = []
                for quad in range(4):
                    side_x = ("low",) if (quad & 1 == 0) == outer else ("high",)
                    side_y = ("low",) if (quad >> 1 == 0) == outer else ("high",)
                    groups.append((4 * (quad >> 1), 4 * (quad & 1), 4, base(), side_x, side_y, 4))
            for row0, col0, count, (cx, cy), side_x, side_y, reach in groups:
                for row in range(count):
                    for col in range(count):
                        y8, x8 = 8 * sb_y + row0 + row, 8 * sb_x + col0 + col
                        if y8 < rows8 and x8 < cols8:
                            motion[y8, x8] = (8 * cx + edge_offset(rng, col, count, side_x, reach),
                                              8 * cy + edge_offset(rng, row, count, side_y, reach))
    return motion


def edge_frames(rng, job, modes):
    """Reference and a source predicted block by block from it along edge_motion."""
    ref = bilinear_frame(rng, job.height, job.width, job.bd)
    motion = edge_motion(rng, job, modes)
    src = np.zeros_like(ref)
    for y8 in range(motion.shape[0]):
        for x8 in range(motion.shape[1]):
            vx, vy = (int(v) for v in motion[y8, x8])
            block = window_block(ref, 8 * x8, 8 * y8, vx, vy, job.family, job.bd)
            rows, cols = min(8, job.height - 8 * y8), min(8, job.width - 8 * x8)
            src[8 * y8:8 * y8 + rows, 8 * x8:8 * x8 + cols] = block[:rows, :cols]
    return src, ref


def traced_search(job, src, ref, avg_src, avg_ref, sb_x, sb_y, left, above):
    """search_superblock, with the integer results and every fractional candidate kept.

    Candidates out of range are replaced by the vector they were offset from, which
    is evaluated anyway.
    """
    trace = {"evaluated": []}
    fractional, refine = model.SuperblockSearch.fractional, model.SuperblockSearch.refine

    def traced_fractional(self, best, best_sad, steps):
        trace["integer"] = best.copy()
        return fractional(self, best, best_sad, steps)

    def traced_refine(self, best, best_sad, offsets):
        cands = best[:, None, :] + np.asarray(offsets)[None, :, :]
        trace["evaluated"].append(np.where(self.in_range(cands)[..., None], cands,
                                           best[:, None, :]))
        return refine(self, best, best_sad, offsets)

    model.SuperblockSearch.fractional = traced_fractional
    model.SuperblockSearch.refine = traced_refine
    try:
        result = model.search_superblock(job, src, ref, avg_src, avg_ref, sb_x, sb_y, left, above)
    finally:
        model.SuperblockSearch.fractional, model.SuperblockSearch.refine = fractional, refine
    return result, trace["integer"], np.concatenate(trace["evaluated"], axis=1)


def region_hits(part, integer, vector, centers):
    """(kind, edge) of every edge of a holding region that the 8-tap windows reach."""
    size, row, col = model.PARTS[part]
    hits = []
    for (cx, cy), reach, origin, extent in centers:
        if abs(integer[0] - cx) > reach or abs(integer[1] - cy) > reach:
            continue
        for axis, start, low, high in ((0, col, "left", "right"), (1, row, "top", "bottom")):
            if start + (int(vector[axis]) >> 3) - 3 == origin[axis]:
                hits.append((REGION_KINDS[extent], low))
            if start + size - 1 + (int(vector[axis]) >> 3) + 4 == origin[axis] + extent - 1:
                hits.append((REGION_KINDS[extent], high))
    return hits


def test_region_edges(rng):
    cases = [
        (dict(width=192, height=192, family=0, bd10=0, quarter_stop=0, range_x=16, range_y=12,
              lam=8), ["sb", "quadrant outer", "quadrant inner", "block"]),
        (dict(width=192, height=128, family=1, bd10=1, quarter_stop=0, range_x=14, range_y=10,
              lam=8), ["block", "quadrant inner", "sb", "quadrant outer"]),
        (dict(width=136, height=80, family=3, bd10=0, quarter_stop=1, range_x=13, range_y=9,
              lam=0), ["quadrant outer", "sb", "block"]),
        (dict(width=128, height=192, family=2, bd10=1, quarter_stop=0, range_x=10, range_y=13,
              lam=16), ["quadrant inner", "block", "sb"]),
    ]
    winners = {(kind, edge): 0 for kind in "ABK" for edge in REGION_EDGES}
    evaluated = dict(winners)
    for number, (fields, modes) in enumerate(cases):
        job = model.Job(search_en=1, **fields)
        job.cost = [int(v) for v in rng.integers(0, 20, size=16)]
        src, ref = edge_frames(rng, job, modes)
        avg_src, avg_ref = model.average_plane(src), model.average_plane(ref)
        line = {}
        for sb_y in range(job.sb_rows):
            for sb_x in range(job.sb_cols):
                where = "case %d sb (%d,%d)" % (number, sb_x, sb_y)
                left = line.get((sb_x - 1, sb_y), (0, 0))
                above = line.get((sb_x, sb_y - 1), (0, 0))
                result, integer, tried = traced_search(job, src, ref, avg_src, avg_ref,
                                                       sb_x, sb_y, left, above)
                vectors, _, valid, line[(sb_x, sb_y)] = result

                # centers from the model, checked against the rule elsewhere
                search = model.SuperblockSearch(job, src, ref, sb_x, sb_y)
                coarse = model.coarse_candidates(job, avg_src, avg_ref, sb_x, sb_y)
                center_a, centers_b = model.refinement_centers(search, coarse, left, above)
                blocks = model.block_candidates(job, avg_src, avg_ref, sb_x, sb_y, 2)

                bad_winners, bad_evaluated = [], []
                for part in np.nonzero(valid)[0]:
                    centers = evaluated_centers(part, center_a, centers_b, blocks)
                    start = vector_of(integer[part])
                    final = tuple(int(v) for v in vectors[part])
                    if not region_holds(part, start, final, centers):
                        bad_winners.append((int(part), start, final))
                    for hit in region_hits(part, start, final, centers):
                        winners[hit] += 1
                    for vector in {tuple(int(v) for v in c) for c in tried[part]}:
                        if not region_holds(part, start, vector, centers):
                            bad_evaluated.append((int(part), start, vector))
                        for hit in region_hits(part, start, vector, centers):
                            evaluated[hit] += 1
                check("region edges winners " + where, not bad_winners,
                      "part, integer, final %s centers %s %s" % (bad_winners[:3], center_a,
                                                                 centers_b))
                check("region edges evaluated " + where, not bad_evaluated,
                      "part, integer, vector %s" % bad_evaluated[:3])

    for name, counts, floor in (("winners", winners, WINNER_FLOOR),
                                ("evaluated", evaluated, EVALUATED_FLOOR)):
        print("region edge hits, %s: %s" % (name, ", ".join(
            "%s %s %d" % (kind, edge, count) for (kind, edge), count in counts.items())))
        for (kind, edge), count in counts.items():
            check("region edge %s %s %s" % (name, kind, edge), count >= floor,
                  "%d below %d" % (count, floor))


def test_large_frame_vs_brute(rng):
    # three SB columns, the last 8 wide, and a second SB row cut to 16 rows
    job = model.Job(search_en=1, width=136, height=80, family=1, bd10=1, quarter_stop=0,
                    range_x=12, range_y=9, lam=24)
    job.cost = [int(v) for v in rng.integers(0, 60, size=16)]
    src, ref = edge_frames(rng, job, ["sb", "block", "quadrant outer"])
    avg_src, avg_ref = model.average_plane(src), model.average_plane(ref)
    expected = BruteForce(job, src, ref).search(avg_ref, model.BLOCK_RULE)
    line = {}
    valid_parts = 0
    for sb_y in range(job.sb_rows):
        for sb_x in range(job.sb_cols):
            left = line.get((sb_x - 1, sb_y), (0, 0))
            above = line.get((sb_x, sb_y - 1), (0, 0))
            vectors, sads, valid, line[(sb_x, sb_y)] = model.search_superblock(
                job, src, ref, avg_src, avg_ref, sb_x, sb_y, left, above)
            fast = [(int(v[0]), int(v[1]), int(s), bool(ok))
                    for v, s, ok in zip(vectors, sads, valid)]
            bad = [p for p in range(85) if fast[p] != expected[(sb_x, sb_y)][p]]
            check("large frame sb (%d,%d)" % (sb_x, sb_y), not bad,
                  "parts %s: %s vs %s" % (bad[:3], [fast[p] for p in bad[:3]],
                                          [expected[(sb_x, sb_y)][p] for p in bad[:3]]))
            valid_parts += int(valid.sum())
    check("large frame partitions", valid_parts == 85 + 85 + 15 + 23 + 23 + 5, str(valid_parts))


# =============================================================================
# Descriptors, records and job flow
# =============================================================================

def test_descriptor():
    job = model.Job(search_en=1, avg_writeback=1, quarter_stop=1, family=2, bd10=1, width=640,
                    height=360, range_x=64, range_y=32, lam=1234, src_stride=1280,
                    ref_stride=1280, avg_stride=320, src_addr=0x12_3456_7800,
                    ref_addr=0x01_0000_0000, src_avg_addr=0x40, ref_avg_addr=0x60,
                    record_addr=0xAB_0000_0020, tag=0xCAFEF00D)
    raw = job.encode()
    back = model.Job.decode(raw)
    check("desc length", len(raw) == 64)
    for name in model.Job.FIELDS:
        check("desc field %s" % name, getattr(back, name) == getattr(job, name))
    check("desc valid", back.valid())
    check("desc word0", raw[0:4] == bytes([0x37, 0, 0, 0x4D]))
    for name, value in (("magic", 0x4C), ("width", 15), ("height", 2305), ("range_x", 65),
                        ("range_y", 33), ("src_stride", 1248), ("avg_stride", 288),
                        ("ref_addr", 0x10), ("reserved", {12: 1}), ("reserved", {0: 1 << 7})):
        bad = model.Job.decode(raw)
        setattr(bad, name, value)
        check("desc invalid %s" % name, not model.Job.decode(bad.encode()).valid())
    bad = model.Job.decode(raw)
    bad.search_en, bad.avg_writeback = 0, 0
    check("desc invalid no work", not bad.valid())
    unused = model.Job.decode(raw)
    unused.search_en, unused.ref_stride = 0, 32
    check("desc ref stride unused", unused.valid())


def test_record_layout():
    vectors = np.zeros((85, 2), dtype=np.int64)
    vectors[0] = (-3, 5)
    sads = np.zeros(85, dtype=np.int64)
    sads[0] = 0x3FFFFF
    valid = np.ones(85, dtype=bool)
    valid[84] = False
    raw = model.record_image(2, 3, 0x11223344, vectors, sads, valid)
    check("record header", bytes(raw[0:8]) == bytes([2, 0, 3, 0, 0x44, 0x33, 0x22, 0x11]))
    check("record entry 0", bytes(raw[32:40]) == bytes([0xFD, 0xFF, 5, 0, 0xFF, 0xFF, 0x3F, 0x80]))
    check("record entry 84", bytes(raw[32 + 8 * 84:40 + 8 * 84]) == bytes(8))
    check("record tail", not raw[712:].any() and not raw[8:32].any())
    back_vectors, back_sads, back_valid = model.decode_record(raw)
    check("record decode", back_vectors[0].tolist() == [-3, 5] and back_sads[0] == 0x3FFFFF
          and not back_valid[84])
    cpl = model.completion_image(model.FLUSHED, 7, 0xA5A5A5A5, 0x12345)
    check("completion", bytes(cpl[0:14]) == bytes([6, 0, 0, 0, 7, 0, 0, 0, 0xA5, 0xA5, 0xA5, 0xA5,
                                                   0x45, 0x23]))


def test_session_flow(rng):
    memory = model.Memory()
    frame = rng.integers(0, 256, size=(20, 40))
    model.write_plane(memory, 0x10000, 64, frame, False)
    model.write_plane(memory, 0x20000, 64, frame, False)
    model.write_plane(memory, 0x30000, 32, model.average_plane(frame), False)
    good = model.Job(search_en=1, avg_writeback=1, width=40, height=20, range_x=8, range_y=8,
                     src_stride=64, ref_stride=64, avg_stride=32, src_addr=0x10000,
                     ref_addr=0x20000, ref_avg_addr=0x30000, src_avg_addr=0x38000,
                     record_addr=0x40000, tag=7)
    bad = model.Job.decode(good.encode())
    bad.magic, bad.tag = 0, 8
    session = model.Session(desc_base=0x1000, cpl_base=0x2000, ring_log2=2,
                            windows=[(0, 0xFFFFF, 1, 1)])
    memory.write(0x1000 + 64 * 3, good.encode())
    memory.write(0x1000, bad.encode())
    expect = model.Expectation()
    halted, code, written = model.run_session(memory, expect, session, 3, 6)
    check("flow halt", halted and code == model.BAD_DESCRIPTOR and written == 2)
    check("flow completion ok", bytes(expect.exact.read(0x2000 + 96, 14))
          == bytes([0, 0, 0, 0, 1, 0, 0, 0, 7, 0, 0, 0, 3, 0]))
    check("flow completion bad", bytes(expect.exact.read(0x2000, 14))
          == bytes([1, 0, 0, 0, 0, 0, 0, 0, 8, 0, 0, 0, 4, 0]))
    avg = model.average_plane(frame)
    check("flow writeback", np.array_equal(expect.exact.read(0x38000 + 32 * 4, 10), avg[4]))
    session.windows = [(0, 0x1FFFF, 1, 1), (0x30000, 0xFFFFF, 1, 1)]
    expect = model.Expectation()
    halted, code, written = model.run_session(memory, expect, session, 3, 4)
    check("flow window fault", halted and code == model.WINDOW_FAULT)

    # a fetch fault behind a valid job, which still completes
    session.windows = [(0, 0xFFFFF, 1, 1)]
    memory.write(0x1000 + 64 * 1, good.encode())
    expect = model.Expectation()
    halted, code, written = model.run_session(memory, expect, session, 5, 7,
                                              fetch_faults={6: model.READ_ERROR})
    check("flow fetch fault", halted and code == model.READ_ERROR and written == 1)
    check("flow fetch fault older job", bytes(expect.exact.read(0x2000 + 32, 14))
          == bytes([0, 0, 0, 0, 1, 0, 0, 0, 7, 0, 0, 0, 5, 0]))
    check("flow fetch fault no completion", not expect.care.read(0x2000 + 64, 32).any())


def test_session_kills():
    kills = model.SessionKills()
    for index in range(10, 14):
        kills.admit(index)
    kills.fault(10, model.READ_ERROR)
    kills.resume()
    kills.admit(14)
    kills.admit(15)
    kills.fault(15, model.READ_ERROR)
    kills.fault(12, model.READ_ERROR)
    check("kills codes", [kills.code(i) for i in range(10, 16)] ==
          [model.READ_ERROR] + [model.FLUSHED] * 3 + [model.OK, model.READ_ERROR])
    check("kills halt", kills.state == kills.HALTED and kills.error == model.READ_ERROR)
    kills.resume()
    kills.admit(16)
    kills.admit(17)
    kills.fault(17, model.WINDOW_FAULT)
    kills.fault(16, model.READ_ERROR)
    check("kills older fault after halt", kills.code(16) == model.READ_ERROR and
          kills.code(17) == model.FLUSHED and kills.error == model.WINDOW_FAULT)
    kills.resume()
    kills.admit(18)
    kills.abort(18)
    check("kills abort", kills.code(18) == model.ABORTED and kills.error == model.ABORTED)

    # invalid descriptor halts first, then faults of older jobs
    kills = model.SessionKills()
    for index in range(20, 23):
        kills.admit(index)
    kills.fault(22, model.BAD_DESCRIPTOR)
    kills.fault(20, model.READ_ERROR)
    check("kills invalid descriptor re-coded", [kills.code(i) for i in range(20, 23)] ==
          [model.READ_ERROR, model.FLUSHED, model.FLUSHED] and kills.error == model.BAD_DESCRIPTOR)
    kills = model.SessionKills()
    for index in range(30, 32):
        kills.admit(index)
    kills.fault(31, model.BAD_DESCRIPTOR)
    kills.completion_fault(30, model.WRITE_ERROR)
    check("kills completion fault after invalid descriptor",
          kills.code(30) == model.OK and kills.code(31) == model.FLUSHED and
          kills.error == model.BAD_DESCRIPTOR)

    # ABORT after RESUME whose oldest job an earlier halt killed
    kills = model.SessionKills()
    kills.admit(40)
    kills.fault(40, model.READ_ERROR)
    kills.resume()
    kills.admit(41)
    kills.abort(40)
    check("kills abort of a killed job", kills.code(40) == model.READ_ERROR and
          kills.code(41) == model.FLUSHED and kills.error == model.ABORTED)

    # a fetch fault halts the session and leaves the admitted jobs running
    kills = model.SessionKills()
    kills.admit(50)
    kills.fetch_fault(model.READ_ERROR)
    check("kills fetch fault", kills.code(50) == model.OK and kills.state == kills.HALTED
          and kills.error == model.READ_ERROR)
    kills.resume()
    kills.admit(51)
    kills.fetch_fault(model.WINDOW_FAULT)
    kills.fault(50, model.READ_ERROR)
    check("kills fault after fetch fault", kills.code(50) == model.READ_ERROR and
          kills.code(51) == model.FLUSHED and kills.error == model.WINDOW_FAULT)


def test_record_check(rng):
    memory = model.Memory()
    frame = rng.integers(0, 256, size=(40, 130))
    model.write_plane(memory, 0x10000, 160, frame, False)
    model.write_plane(memory, 0x20000, 160, np.roll(frame, 2, axis=1), False)
    model.write_plane(memory, 0x30000, 64, model.average_plane(frame), False)
    job = model.Job(search_en=1, width=130, height=40, range_x=8, range_y=8, src_stride=160,
                    ref_stride=160, avg_stride=64, src_addr=0x10000, ref_addr=0x20000,
                    ref_avg_addr=0x30000, record_addr=0x40000, tag=0x5A)
    job.index, job.cpl_addr = 5, 0x2020
    records = model.search_job(memory, job)
    second = job.record_addr + model.RECORD_BYTES

    def run(status, started, poisoned=(), errors=(), windows=None, tag=0x5A, sad_error=False,
            summary=None):
        job.windows = windows or [(0, 0xFFFFF, 1, 1)]
        actual = model.Memory()
        for sb_x, sb_y, vectors, sads, valid in records:
            actual.write(job.record_addr + model.RECORD_BYTES * sb_x,
                         model.record_image(sb_x, sb_y, job.tag, vectors, sads + sad_error,
                                            valid).tobytes())
        for addr in poisoned:
            actual.write(addr, bytes([model.POISON]) * 32)
        if status is None:
            actual.write(job.cpl_addr, bytes([model.POISON]) * model.CPL_BYTES)
        else:
            actual.write(job.cpl_addr, model.completion_image(status, started, tag, 5).tobytes())
        return model.check_records(memory, actual, [job], errors, summary)

    middle = [second + 32 * beat for beat in range(8, 16)]
    failures, notes = run(model.OK, 3)
    check("record check clean", not failures and not notes, failures[:2])
    failures, notes = run(model.WRITE_ERROR, 3, middle, middle)
    check("record check partial exempt", not failures and len(notes) == 1
          and notes[0].startswith("EXEMPT") and "sb (1,0)" in notes[0], (failures[:2], notes))
    failures, notes = run(model.READ_ERROR, 3, middle, middle)
    check("record check partial read error exempt", not failures and len(notes) == 1
          and notes[0].startswith("EXEMPT") and "sb (1,0)" in notes[0], (failures[:2], notes))
    failures, _ = run(model.READ_ERROR, 3, middle, [])
    check("record check partial read error unanswered", failures)
    failures, _ = run(model.WRITE_ERROR, 3, middle, middle, tag=0x5B)
    check("record check partial other completion", failures)
    third = [second + model.RECORD_BYTES + 32 * beat for beat in range(16, 24)]
    failures, _ = run(model.WRITE_ERROR, 3, middle + third, middle)
    check("record check second partial", failures and all("sb (2,0)" in f for f in failures),
          failures[:2])
    failures, _ = run(model.WRITE_ERROR, 1, middle + third, middle)
    check("record check past RECORDS", failures)
    first = [job.record_addr + 32 * beat for beat in range(24)]
    failures, _ = run(model.WRITE_ERROR, 3, first + middle, middle)
    check("record check started missing", failures
          and all("sb (0,0)" in f for f in failures), failures[:2])
    blank = model.Memory()
    blank.write(job.cpl_addr, model.completion_image(model.WRITE_ERROR, 3, 0x5A, 5).tobytes())
    failures, notes = model.check_records(memory, blank, [job], middle)
    check("record check unseen", not failures and len(notes) == 3
          and sum(note.startswith("UNSEEN") for note in notes) == 2, notes)
    failures, _ = run(model.WRITE_ERROR, 3, middle, middle, sad_error=True)
    check("record check others in full", failures
          and not any("sb (1,0)" in f for f in failures), failures[:2])

    # window ends in the middle of the second record
    limit = second + 12 * 32 - 1
    outside = [addr for addr in range(second + 12 * 32, second + 2 * model.RECORD_BYTES, 32)]
    failures, notes = run(model.WINDOW_FAULT, 2, outside, windows=[(0, limit, 1, 1)])
    check("record check window fault", not failures and len(notes) == 1, (failures[:2], notes))
    failures, _ = run(model.WINDOW_FAULT, 2, outside + middle[:4], windows=[(0, limit, 1, 1)])
    check("record check window fault record free", not failures)
    failures, _ = run(model.WINDOW_FAULT, 2, first[:4] + outside, windows=[(0, limit, 1, 1)])
    check("record check window fault other record", failures)
    failures, notes = run(model.FLUSHED, 2, outside, windows=[(0, limit, 1, 1)])
    check("record check window fault flushed", not failures and len(notes) == 1,
          (failures[:2], notes))

    # two write windows meet in the middle of the second record
    split = [(0, limit, 1, 1), (limit + 1, 0xFFFFF, 1, 1)]
    failures, notes = run(model.WINDOW_FAULT, 3, middle, windows=split)
    check("record check window span", not failures and len(notes) == 1
          and "single write window" in notes[0], (failures[:2], notes))
    failures, notes = run(model.READ_ERROR, 3, middle, windows=split)
    check("record check window span killed", not failures and len(notes) == 1, notes)
    failures, _ = run(model.OK, 3, middle, windows=split)
    check("record check window span OK", failures)
    failures, notes = run(model.OK, 3, windows=split)
    check("record check window span split", not failures and not notes, (failures[:2], notes))

    # every beat of a started record, none of a later one
    failures, _ = run(model.WRITE_ERROR, 3, first[:1] + middle, middle)
    check("record check header beat", failures and all("sb (0,0)" in f for f in failures),
          failures[:2])
    failures, _ = run(model.WRITE_ERROR, 3, middle + [second + 32 * 23])
    check("record check last beat", failures and all("sb (1,0)" in f for f in failures),
          failures[:2])
    failures, _ = run(model.WRITE_ERROR, 1, middle + third, middle + third[:2])
    check("record check error past RECORDS", any("sb (2,0)" in f for f in failures),
          failures[:2])

    # a session reset kills the job before its completion
    job.reset_kill = True
    summary = []
    failures, notes = run(None, 0, middle, middle, summary=summary)
    check("record check reset error", not failures and len(notes) == 1
          and "job reset" in notes[0] and "partly written" in notes[0], (failures[:2], notes))
    check("record check reset summary", len(summary) == 1 and "no completion" in summary[0]
          and "3 of 3 records read" in summary[0] and "1 exempt" in summary[0], summary)
    failures, notes = run(None, 0, third)
    check("record check reset partial", not failures and len(notes) == 1
          and notes[0].startswith("PARTIAL"), (failures[:2], notes))
    job.reset_kill = False
    failures, _ = run(None, 0, middle, middle)
    check("record check no completion error", failures)
    failures, _ = run(None, 0, third)
    check("record check no completion partial", failures)
    summary = []
    failures, _ = run(model.WRITE_ERROR, 3, middle, middle, summary=summary)
    check("record check summary", not failures and len(summary) == 1
          and "WRITE_ERROR RECORDS 3: 3 of 3 records read, 2 checked whole" in summary[0],
          summary)


# =============================================================================
# Rectangular partitions
# =============================================================================

# first number, count, width, height and position of q for each group of the
# numbering table
NUMBERING = [(0, 1, 64, 64, lambda q: (0, 0)),
             (1, 4, 32, 32, lambda q: (32 * (q % 2), 32 * (q // 2))),
             (5, 16, 16, 16, lambda q: (16 * (q % 4), 16 * (q // 4))),
             (21, 64, 8, 8, lambda q: (8 * (q % 8), 8 * (q // 8))),
             (85, 2, 64, 32, lambda q: (0, 32 * q)),
             (87, 2, 32, 64, lambda q: (32 * q, 0)),
             (89, 8, 32, 16, lambda q: (32 * (q % 2), 16 * (q // 2))),
             (97, 8, 16, 32, lambda q: (16 * (q % 4), 32 * (q // 4))),
             (105, 32, 16, 8, lambda q: (16 * (q % 4), 8 * (q // 4))),
             (137, 32, 8, 16, lambda q: (8 * (q % 8), 16 * (q // 8)))]
BOXES = [None] * 169
for _first, _count, _width, _height, _place in NUMBERING:
    for _q in range(_count):
        BOXES[_first + _q] = _place(_q) + (_width, _height)


def inside(inner, outer):
    return (outer[0] <= inner[0] and inner[0] + inner[2] <= outer[0] + outer[2]
            and outer[1] <= inner[1] and inner[1] + inner[3] <= outer[1] + outer[3])


def parent_of(part):
    _, _, width, height = BOXES[part]
    return next(p for p in range(85) if BOXES[p][2] == max(width, height)
                and inside(BOXES[part], BOXES[p]))


def children_of(part):
    _, _, width, height = BOXES[part]
    return [p for p in range(85) if BOXES[p][2] == min(width, height)
            and inside(BOXES[p], BOXES[part])]


def test_rect_geometry():
    shapes = [(w, h, y, x) for x, y, w, h in BOXES]
    check("rect shapes", shapes == [tuple(int(v) for v in s) for s in model.SHAPES])
    check("rect parents", [parent_of(p) for p in range(85, 169)]
          == model.PART_PARENT[85:].tolist())
    check("rect children", [children_of(p) for p in range(85, 169)]
          == model.PART_CHILDREN[85:].tolist())
    check("rect tiles", all(sum(BOXES[p][2] * BOXES[p][3] for p in range(first, first + count))
                            == 64 * 64 for first, count, *_ in NUMBERING))


class BruteRect(BruteForce):
    """Direct search of squares and rectangles, from the partitions' boxes."""

    def box_sad(self, part, sb_x, sb_y, vx, vy):
        x, y, width, height = BOXES[part]
        total = 0
        for by in range(y, y + height, 8):
            for bx in range(x, x + width, 8):
                x0, y0 = 64 * sb_x + bx, 64 * sb_y + by
                if x0 >= self.width or y0 >= self.height:
                    continue
                pred = self.block(x0, y0, vx, vy)
                rows, cols = min(8, self.height - y0), min(8, self.width - x0)
                total += int(np.abs(self.src[y0:y0 + rows, x0:x0 + cols]
                                    - pred[:rows, :cols]).sum())
        return total

    def box_valid(self, part, sb_x, sb_y):
        x, y, _, _ = BOXES[part]
        return 64 * sb_x + x < self.width and 64 * sb_y + y < self.height

    def best(self, part, sb_x, sb_y, options):
        return min(options, key=lambda v: self.key(self.box_sad(part, sb_x, sb_y, *v), *v))

    def search_rect(self, avg_ref, rule, block_rule=(1, 2)):
        job = self.job
        avg_src = model.average_plane(self.src)
        steps = (4, 2) if job.quarter_stop else (4, 2, 1)
        ring = [(dx, dy) for dy in (-1, 0, 1) for dx in (-1, 0, 1) if (dx, dy) != (0, 0)]
        out, line, taken = {}, {}, {"taken": 0, "refused": 0}
        for sb_y in range(job.sb_rows):
            for sb_x in range(job.sb_cols):
                coarse = self.coarse(avg_src, avg_ref, sb_x, sb_y)
                cands = coarse[:2] + [line.get((sb_x - 1, sb_y), (0, 0)),
                                      line.get((sb_x, sb_y - 1), (0, 0)), (0, 0)]
                center_a = min(cands, key=lambda c: self.part_key(0, sb_x, sb_y, c))
                blocks = self.blocks(avg_src, avg_ref, sb_x, sb_y, block_rule[1])
                centers_b = []
                for quad in range(4):
                    pool = [c for c in cands + [coarse[2 + quad]] if c != center_a]
                    centers_b.append(min(pool, key=lambda c: self.part_key(1 + quad, sb_x, sb_y,
                                                                           c))
                                     if pool else center_a)

                # squares: evaluated set, integer result, region code, step centers
                state = {}
                for part in range(85):
                    x, y, size, _ = BOXES[part]
                    squares = [("A", center_a, 4)]
                    if size < 64:
                        squares.append(("B", centers_b[y // 32 * 2 + x // 32], 4))
                    if size <= 16:
                        squares += [(name, center, block_rule[0]) for name, center in
                                    zip(("K0", "K1"), blocks[y // 16 * 4 + x // 16])]
                    points = {(8 * ix, 8 * iy) for _, (cx, cy), reach in squares
                              for iy in range(cy - reach, cy + reach + 1)
                              for ix in range(cx - reach, cx + reach + 1)
                              if abs(ix) <= job.range_x and abs(iy) <= job.range_y}
                    if not self.box_valid(part, sb_x, sb_y):
                        state[part] = dict(points=points, valid=False)
                        continue
                    best = self.best(part, sb_x, sb_y, points)
                    code = next(name for name, (cx, cy), reach in squares
                                if abs(best[0] // 8 - cx) <= reach
                                and abs(best[1] // 8 - cy) <= reach)
                    centers = []
                    for step in steps:
                        centers.append(best)
                        options = [best] + [(best[0] + step * dx, best[1] + step * dy)
                                            for dx, dy in ring]
                        best = self.best(part, sb_x, sb_y,
                                         [v for v in options if self.in_range(*v)])
                    state[part] = dict(points=points, valid=True, code=code, centers=centers,
                                       final=best, sad=self.box_sad(part, sb_x, sb_y, *best))
                    if part == 0:
                        line[(sb_x, sb_y)] = (centers[0][0] // 8, centers[0][1] // 8)

                # rectangles: integer result on the parent's set, then the candidates
                result = [(*state[p]["final"], state[p]["sad"], True) if state[p]["valid"]
                          else (0, 0, 0, False) for p in range(85)]
                for part in range(85, 169):
                    if not self.box_valid(part, sb_x, sb_y):
                        result.append((0, 0, 0, False))
                        continue
                    parent = state[parent_of(part)]
                    integer = self.best(part, sb_x, sb_y, parent["points"])
                    sads = {integer: self.box_sad(part, sb_x, sb_y, *integer)}
                    for center, step in zip(parent["centers"], steps):
                        for dx, dy in ring:
                            vector = (center[0] + step * dx, center[1] + step * dy)
                            if self.in_range(*vector):
                                sads[vector] = self.box_sad(part, sb_x, sb_y, *vector)
                    x, y, width, height = BOXES[part]
                    one_quadrant = width < 64 and height < 64
                    if rule == "items123" and max(width, height) >= 32:
                        pair = children_of(part)
                        for child, other in (pair, pair[::-1]):
                            held = state[child]
                            if not held["valid"]:
                                continue
                            if held["code"] == "A" or held["code"] == "B" and one_quadrant:
                                sads[held["final"]] = held["sad"] + self.box_sad(
                                    other, sb_x, sb_y, *held["final"])
                                taken["taken"] += 1
                            else:
                                taken["refused"] += 1
                    best = min(sads, key=lambda v: self.key(sads[v], *v))
                    result.append((best[0], best[1], sads[best], True))
                out[(sb_x, sb_y)] = result
        return out, taken

    def exhaustive_rect(self, sb_x, sb_y):
        job = self.job
        result = []
        for part in range(169):
            if not self.box_valid(part, sb_x, sb_y):
                result.append((0, 0, 0, False))
                continue
            best = self.best(part, sb_x, sb_y, [(8 * ix, 8 * iy)
                                                for iy in range(-job.range_y, job.range_y + 1)
                                                for ix in range(-job.range_x, job.range_x + 1)])
            for step in (4, 2, 1):
                options = [(best[0] + step * dx, best[1] + step * dy)
                           for dy in (-1, 0, 1) for dx in (-1, 0, 1)]
                best = self.best(part, sb_x, sb_y, [v for v in options if self.in_range(*v)])
            result.append((best[0], best[1], self.box_sad(part, sb_x, sb_y, *best), True))
        return result


def rect_frames(rng, job):
    """Smooth reference, source moved by one vector with a patch moved by another, so
    the two halves of some rectangles prefer different vectors."""
    ref = smooth_frame(rng, job.height, job.width, job.bd)
    src = np.roll(ref, (1, -2), axis=(0, 1))
    patch = np.roll(ref, (-1, 1), axis=(0, 1))
    src[8:24, 16:40] = patch[8:24, 16:40]
    src[32:48, 0:16] = patch[32:48, 0:16]
    noise = rng.integers(-2, 3, size=src.shape)
    return np.clip(src + noise, 0, (1 << job.bd) - 1), ref


def split_frames(rng, job, top, bottom):
    """Smooth reference, and a source whose 8x8 blocks are predictions at the eighth-pel
    vector top, or bottom in the lower 16 rows of each 32x32 quadrant."""
    ref = bilinear_frame(rng, job.height, job.width, job.bd)
    src = np.zeros_like(ref)
    for by in range(0, job.height, 8):
        for bx in range(0, job.width, 8):
            vx, vy = bottom if by % 32 >= 16 else top
            block = window_block(ref, bx, by, vx, vy, job.family, job.bd)
            src[by:by + 8, bx:bx + 8] = block[:job.height - by, :job.width - bx]
    noise = rng.integers(-1, 2, size=src.shape)
    return np.clip(src + noise, 0, (1 << job.bd) - 1), ref


def rows_of(vectors, sads, valid):
    return [(int(v[0]), int(v[1]), int(s), bool(ok)) for v, s, ok in zip(vectors, sads, valid)]


def test_rect_vs_brute(rng):
    # partial SB column and row, every small range, quarter stop
    cases = [
        dict(width=72, height=40, family=0, bd10=0, quarter_stop=0, range_x=6, range_y=5, lam=16),
        dict(width=40, height=72, family=1, bd10=1, quarter_stop=1, range_x=4, range_y=3, lam=0),
        dict(width=48, height=44, family=2, bd10=0, quarter_stop=0, range_x=0, range_y=0, lam=8),
        dict(width=48, height=40, family=3, bd10=0, quarter_stop=0, range_x=1, range_y=2, lam=40),
        dict(width=40, height=48, family=0, bd10=1, quarter_stop=1, range_x=2, range_y=1, lam=4),
        dict(width=24, height=20, family=1, bd10=0, quarter_stop=0, range_x=2, range_y=0, lam=0),
        dict(width=64, height=40, family=0, bd10=0, quarter_stop=0, range_x=6, range_y=6, lam=0),
        dict(width=64, height=64, family=2, bd10=0, quarter_stop=0, range_x=12, range_y=8, lam=0),
    ]
    taken, refused, moved = 0, 0, 0
    for number, fields in enumerate(cases):
        job = model.Job(search_en=1, rect=1, **fields)
        job.cost = [int(v) for v in rng.integers(0, 60, size=16)]
        plain = model.Job(search_en=1, **fields)
        plain.cost = job.cost
        if number < 6:
            src, ref = rect_frames(rng, job)
        elif number == 6:
            # halves of each quadrant at different fractional vectors, for the children
            src, ref = split_frames(rng, job, (13, -6), (-11, 5))
        else:
            # a quadrant and a block far from the rest, so children hold codes B and K
            ref = bilinear_frame(rng, job.height, job.width, job.bd)
            src = np.roll(ref, (0, -1), axis=(0, 1))
            src[32:64, 32:64] = np.roll(ref, (0, -9), axis=(0, 1))[32:64, 32:64]
            src[0:16, 0:16] = np.roll(ref, (6, 10), axis=(0, 1))[0:16, 0:16]
        avg_src, avg_ref = model.average_plane(src), model.average_plane(ref)
        brute = BruteRect(job, src, ref)
        results = {}
        for rule in model.RECT_RULES:
            expected, count = brute.search_rect(avg_ref, rule)
            taken, refused = taken + count["taken"], refused + count["refused"]
            line, results[rule] = {}, {}
            for sb_y in range(job.sb_rows):
                for sb_x in range(job.sb_cols):
                    left = line.get((sb_x - 1, sb_y), (0, 0))
                    above = line.get((sb_x, sb_y - 1), (0, 0))
                    vectors, sads, valid, line[(sb_x, sb_y)] = model.search_superblock(
                        job, src, ref, avg_src, avg_ref, sb_x, sb_y, left, above,
                        rect_rule=rule)
                    fast = results[rule][(sb_x, sb_y)] = rows_of(vectors, sads, valid)
                    want = expected[(sb_x, sb_y)]
                    bad = [p for p in range(169) if fast[p] != want[p]]
                    check("rect %s case %d sb (%d,%d)" % (rule, number, sb_x, sb_y), not bad,
                          "parts %s: %s vs %s" % (bad[:3], [fast[p] for p in bad[:3]],
                                                  [want[p] for p in bad[:3]]))
                    squares = model.search_superblock(plain, src, ref, avg_src, avg_ref, sb_x,
                                                      sb_y, left, above)
                    check("rect squares case %d sb (%d,%d)" % (number, sb_x, sb_y),
                          rows_of(*squares[:3]) == fast[:85])
        moved += sum(a != b for sb in results["items12"]
                     for a, b in zip(results["items12"][sb], results["items123"][sb]))

        # valid rectangles of the partial SBs, counted from the boxes
        width, height = job.width, job.height
        for (sb_x, sb_y), rows in results["items12"].items():
            want = [64 * sb_x + BOXES[p][0] < width and 64 * sb_y + BOXES[p][1] < height
                    for p in range(169)]
            check("rect valid case %d sb (%d,%d)" % (number, sb_x, sb_y),
                  [row[3] for row in rows] == want)
    check("rect children taken and refused", taken > 0 and refused > 0, (taken, refused))
    check("rect children move a vector", moved > 0, str(moved))


def test_rect_exhaustive_vs_brute(rng):
    job = model.Job(search_en=1, rect=1, width=72, height=24, family=2, bd10=0, range_x=3,
                    range_y=2, lam=12)
    job.cost = [int(v) for v in rng.integers(0, 40, size=16)]
    src, ref = rect_frames(rng, job)
    brute = BruteRect(job, src, ref)
    plain = model.Job(search_en=1, width=72, height=24, family=2, range_x=3, range_y=2, lam=12)
    plain.cost = job.cost
    for sb_x in range(2):
        vectors, sads, valid, uncorrelated = model.exhaustive_superblock(job, src, ref, sb_x, 0)
        fast = rows_of(vectors, sads, valid)
        want = brute.exhaustive_rect(sb_x, 0)
        bad = [p for p in range(169) if fast[p] != want[p]]
        check("rect exhaustive sb %d" % sb_x, not bad, "parts %s" % bad[:5])
        squares = model.exhaustive_superblock(plain, src, ref, sb_x, 0)
        check("rect exhaustive squares sb %d" % sb_x, rows_of(*squares[:3]) == fast[:85]
              and np.array_equal(squares[3], uncorrelated[:85]))


def test_rect_descriptor():
    job = model.Job(search_en=1, rect=1, quarter_stop=1, family=1, width=640, height=360,
                    range_x=64, range_y=32, src_stride=640, ref_stride=640, avg_stride=160,
                    record_addr=0x1000, tag=3)
    raw = job.encode()
    check("rect word0", raw[0:4] == bytes([0x4D, 0, 0, 0x4D]))
    back = model.Job.decode(raw)
    check("rect decode", back.rect == 1 and back.valid() and back.record_bytes == 1408)
    clear = model.Job.decode(raw)
    clear.rect = 0
    check("rect clear", clear.encode()[0] == 0x0D and clear.record_bytes == 768)
    for bit in range(7, 24):
        bad = bytearray(raw)
        bad[0:4] = (int.from_bytes(raw[0:4], "little") | 1 << bit).to_bytes(4, "little")
        check("rect reserved bit %d" % bit, not model.Job.decode(bytes(bad)).valid())
    writeback = model.Job.decode(raw)
    writeback.search_en, writeback.avg_writeback = 0, 1
    check("rect without search", model.Job.decode(writeback.encode()).valid())


def test_rect_record_layout(rng):
    vectors = rng.integers(-512, 512, size=(169, 2))
    sads = rng.integers(0, 1 << 22, size=169)
    valid = rng.integers(0, 2, size=169).astype(bool)
    raw = model.record_image(9, 4, 0xA1B2C3D4, vectors, sads, valid)
    check("rect record size", len(raw) == 1408)
    check("rect record header", bytes(raw[0:8]) == bytes([9, 0, 4, 0, 0xD4, 0xC3, 0xB2, 0xA1])
          and not raw[8:32].any())
    for part in (0, 84, 85, 104, 136, 168):
        word = int.from_bytes(bytes(raw[32 + 8 * part:40 + 8 * part]), "little")
        want = (int(vectors[part, 0]) & 0xFFFF | (int(vectors[part, 1]) & 0xFFFF) << 16
                | int(sads[part]) << 32 | int(valid[part]) << 63)
        check("rect record entry %d" % part, word == want)
    check("rect record tail", not raw[1384:].any())
    back_vectors, back_sads, back_valid = model.decode_record(raw)
    check("rect record decode", np.array_equal(back_vectors, vectors)
          and np.array_equal(back_sads, sads) and np.array_equal(back_valid, valid))
    short = model.record_image(9, 4, 0xA1B2C3D4, vectors[:85], sads[:85], valid[:85])
    check("rect clear record", len(short) == 768 and np.array_equal(short[:712], raw[:712])
          and not short[712:].any())


def rect_memory(rng, record_addr):
    memory = model.Memory()
    frame = rng.integers(0, 256, size=(40, 130))
    model.write_plane(memory, 0x10000, 160, frame, False)
    model.write_plane(memory, 0x20000, 160, np.roll(frame, 2, axis=1), False)
    model.write_plane(memory, 0x30000, 64, model.average_plane(frame), False)
    job = model.Job(search_en=1, rect=1, width=130, height=40, range_x=8, range_y=8,
                    src_stride=160, ref_stride=160, avg_stride=64, src_addr=0x10000,
                    ref_addr=0x20000, ref_avg_addr=0x30000, record_addr=record_addr, tag=0x77)
    return memory, job


def test_rect_records(rng):
    # record 1 runs from 0x40DA0 to 0x4131F, across the 4 KiB boundary at 0x41000
    memory, job = rect_memory(rng, 0x40820)
    job.index, job.cpl_addr = 2, 0x2040
    records = model.search_job(memory, job)
    check("rect job records", len(records) == 3 and all(len(r[2]) == 169 for r in records))
    second = job.record_addr + 1408
    check("rect record crosses 4 KiB", second >> 12 != (second + 1407) >> 12)
    high = [addr for addr in range(second, second + 1408, 32) if addr >= 0x41000]
    low = [addr for addr in range(second, second + 1408, 32) if addr < 0x41000]

    def run(status, started, poisoned=(), errors=(), windows=None, sad_error=False):
        job.windows = windows or [(0, 0xFFFFF, 1, 1)]
        actual = model.Memory()
        for sb_x, sb_y, vectors, sads, valid in records:
            actual.write(job.record_addr + 1408 * sb_x,
                         model.record_image(sb_x, sb_y, job.tag, vectors, sads + sad_error,
                                            valid).tobytes())
        for addr in poisoned:
            actual.write(addr, bytes([model.POISON]) * 32)
        if status is None:
            actual.write(job.cpl_addr, bytes([model.POISON]) * model.CPL_BYTES)
        else:
            actual.write(job.cpl_addr,
                         model.completion_image(status, started, job.tag, 2).tobytes())
        return model.check_records(memory, actual, [job], errors)

    failures, notes = run(model.OK, 3)
    check("rect check clean", not failures and not notes, failures[:2])
    failures, _ = run(model.OK, 3, sad_error=True)
    check("rect check SAD", any(" part 104:" in f for f in failures), failures[:2])
    failures, notes = run(model.WRITE_ERROR, 3, high, high[:1])
    check("rect check second burst exempt", not failures and len(notes) == 1
          and "%d of 44 beats untouched" % len(high) in notes[0], (failures[:2], notes))
    failures, notes = run(model.WRITE_ERROR, 3, low, low[:1])
    check("rect check first burst exempt", not failures and len(notes) == 1, (failures, notes))
    failures, _ = run(model.OK, 3, high)
    check("rect check second burst missing", failures and all("sb (1,0)" in f for f in failures)
          and "of 44 beats" in failures[0], failures[:2])
    failures, _ = run(model.WRITE_ERROR, 1, high, high[:1])
    check("rect check past RECORDS", failures, failures[:2])
    third = list(range(second + 1408, second + 2 * 1408, 32))
    failures, notes = run(model.WINDOW_FAULT, 2, high + third, windows=[(0, 0x40FFF, 1, 1)])
    check("rect check window at the boundary", not failures and len(notes) == 1
          and "single write window" in notes[0], (failures[:2], notes))

    # a session reset leaves the second burst of the crossing record unissued
    job.reset_kill = True
    failures, notes = run(None, 0, high + third)
    check("rect check reset partial", not failures and len(notes) == 1
          and notes[0].startswith("PARTIAL") and "sb (1,0)" in notes[0], (failures[:2], notes))
    job.reset_kill = False
    failures, _ = run(None, 0, high + third)
    check("rect check no completion partial", failures)

    # the record window follows the record size
    session = model.Session(windows=[(0, 0x2FFFFF, 1, 0), (0x40800, 0x40820 + 3 * 768 - 1, 0, 1)])
    check("rect record window", not model.job_window_ok(session, job))
    job.rect = 0
    check("rect clear record window", model.job_window_ok(session, job))
    job.rect = 1
    expect = model.Expectation()
    check("rect run job", model.run_job(memory, expect, job, 0) == 3)
    check("rect expected records", np.array_equal(
        expect.exact.read(job.record_addr + 2 * 1408, 1408),
        model.record_image(*records[2][:2], job.tag, *records[2][2:])))


def test_rect_quality(rng):
    memory, job = rect_memory(rng, 0x40000)
    job.cost = [int(v) for v in rng.integers(0, 30, size=16)]
    actual = model.Memory()
    for sb_x, sb_y, vectors, sads, valid in model.search_job(memory, job):
        actual.write(job.record_addr + 1408 * sb_x,
                     model.record_image(sb_x, sb_y, job.tag, vectors, sads, valid).tobytes())
    own = model.grade_job(memory, None, job)
    graded = model.grade_job(memory, actual, job)
    check("rect grade of a run", own == graded and own[2] == 0 and own[1][1] > 0, (own, graded))
    check("rect grade at least exhaustive", all(f >= b for f, b in zip(own[0], own[1])), own)
    job.rect = 0
    plain = model.grade_job(memory, None, job)
    check("rect grade squares", plain[0][0] == own[0][0] and plain[1][0] == own[1][0]
          and plain[0][1] == plain[1][1] == 0, (plain, own))
    job.rect = 1
    printed = io.StringIO()
    with contextlib.redirect_stdout(printed):
        misses = model.search_quality(memory, actual, [job], limit=-1.0)
    text = printed.getvalue()
    check("rect quality line", misses == [job.tag] and " rect: mean SAD above exhaustive, "
          "squares " in text and ", rectangles " in text and ", all " in text
          and text.count("MISS") == 4, text)


def main():
    rng = np.random.default_rng(2026)
    test_filter_table()
    test_interpolation(rng)
    test_overshoot()
    test_cost_class()
    test_averaging(rng)
    test_descriptor()
    test_record_layout()
    test_session_flow(rng)
    test_session_kills()
    test_record_check(rng)
    test_coarse(rng)
    test_search_vs_brute(rng)
    test_exhaustive_vs_brute(rng)
    test_quadrant_minima(rng)
    test_center_choice(rng)
    test_integer_sets(rng)
    test_region_extent()
    test_block_centers(rng)
    test_rule_sets(rng)
    test_block_rule_vs_brute(np.random.default_rng(16))
    test_region_edges(np.random.default_rng(7))
    test_large_frame_vs_brute(np.random.default_rng(11))
    test_rect_geometry()
    test_rect_descriptor()
    test_rect_record_layout(rng)
    test_rect_records(rng)
    test_rect_quality(rng)
    test_rect_exhaustive_vs_brute(np.random.default_rng(5))
    test_rect_vs_brute(np.random.default_rng(3))
    print("%d passed, %d failed" % (results["passed"], results["failed"]))
    return 1 if results["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
