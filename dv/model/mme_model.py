#!/usr/bin/env python3
# =============================================================================
# mme_model.py : transaction-level model of the motion-estimation engine
# =============================================================================

import argparse
import hashlib
import multiprocessing
import os
import sys

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

# =============================================================================
# Constants
# =============================================================================

SB = 64
NUM_PARTS = 85
NUM_RECTS = 84
NUM_PARTS_RECT = NUM_PARTS + NUM_RECTS
RECORD_BYTES = 768
RECORD_BYTES_RECT = 1408
CPL_BYTES = 32
DESC_BYTES = 64
DESC_MAGIC = 0x4D
POISON = 0xEE

OK, BAD_DESCRIPTOR, WINDOW_FAULT, READ_ERROR, WRITE_ERROR, ABORTED, FLUSHED = range(7)

# block squares of the specified search: radius and centers per 16x16 block
BLOCK_RULE = (1, 2)

# fractional candidates of a rectangle: its integer result and its parent's
# neighbours (items12), or those and its children's final vectors (items123,
# the specified rule)
RECT_RULES = ("items12", "items123")
RECT_RULE = "items123"

# 1/8, 2/8, 3/8 and 4/8 taps of regular, sharp, smooth and bilinear, from
# Table 1 of the interpolator paper (sharp 1/8 with its missing comma restored)
HALF_TAPS = [
    [[-1, 3, -10, 122, 18, -6, 2, 0],
     [-1, 4, -16, 112, 37, -11, 4, -1],
     [-1, 5, -19, 97, 58, -16, 5, -1],
     [-1, 6, -19, 78, 78, -19, 6, -1]],
    [[-2, 5, -13, 125, 17, -6, 3, -1],
     [-4, 9, -20, 115, 37, -13, 6, -2],
     [-4, 10, -24, 100, 59, -19, 9, -3],
     [-4, 11, -23, 80, 80, -23, 11, -4]],
    [[-2, -2, 29, 63, 41, 2, -3, 0],
     [-2, -3, 24, 62, 46, 5, -4, 0],
     [-1, -4, 18, 59, 51, 9, -4, 0],
     [-1, -4, 14, 55, 55, 14, -4, -1]],
    [[0, 0, 0, 112, 16, 0, 0, 0],
     [0, 0, 0, 96, 32, 0, 0, 0],
     [0, 0, 0, 80, 48, 0, 0, 0],
     [0, 0, 0, 64, 64, 0, 0, 0]],
]


def filter_bank():
    bank = np.zeros((4, 8, 8), dtype=np.int64)
    for family in range(4):
        bank[family, 0, 3] = 128
        for phase in range(1, 5):
            bank[family, phase] = HALF_TAPS[family][phase - 1]
        for phase in range(5, 8):
            bank[family, phase] = bank[family, 8 - phase, ::-1]
    return bank


TAPS = filter_bank()

# square geometry in record order: (size, row, column) in samples
PARTS = [(64, 0, 0)]
for _size in (32, 16, 8):
    _grid = SB // _size
    PARTS += [(_size, _size * (i // _grid), _size * (i % _grid)) for i in range(_grid * _grid)]
SQUARE_BASE = {64: 0, 32: 1, 16: 5, 8: 21}

# every partition of a RECT record: (width, height, row, column) in samples
RECT_SIZES = ((64, 32), (32, 64), (32, 16), (16, 32), (16, 8), (8, 16))
SHAPES = [(size, size, row, col) for size, row, col in PARTS]
for _width, _height in RECT_SIZES:
    _cols = SB // _width
    SHAPES += [(_width, _height, _height * (i // _cols), _width * (i % _cols))
               for i in range(_cols * (SB // _height))]
PART_WIDTH = np.array([s[0] for s in SHAPES])
PART_HEIGHT = np.array([s[1] for s in SHAPES])
PART_ROW = np.array([s[2] for s in SHAPES])
PART_COL = np.array([s[3] for s in SHAPES])
PART_SIZE = PART_WIDTH[:NUM_PARTS]
PART_QUAD = np.where((PART_WIDTH == 64) | (PART_HEIGHT == 64), -1,
                     PART_ROW // 32 * 2 + PART_COL // 32)
QUAD_PARTS = [np.nonzero(PART_QUAD[:NUM_PARTS] == q)[0] for q in range(4)]
PART_BLOCK = np.where((PART_WIDTH <= 16) & (PART_HEIGHT <= 16),
                      PART_ROW // 16 * 4 + PART_COL // 16, -1)
BLOCK_PARTS = [np.nonzero(PART_BLOCK[:NUM_PARTS] == b)[0] for b in range(16)]


def square_at(size, row, col):
    return SQUARE_BASE[size] + row // size * (SB // size) + col // size


# parent (the square a rectangle halves) and children (the two squares that tile it)
PART_PARENT = np.array([-1] * NUM_PARTS + [
    square_at(max(w, h), r // max(w, h) * max(w, h), c // max(w, h) * max(w, h))
    for w, h, r, c in SHAPES[NUM_PARTS:]])
PART_CHILDREN = np.array([(-1, -1)] * NUM_PARTS + [
    (square_at(min(w, h), r, c), square_at(min(w, h), r + (h > w) * w, c + (w > h) * h))
    for w, h, r, c in SHAPES[NUM_PARTS:]])

# rectangles that take their children's vectors under items123
CHILD_RECTS = np.nonzero(np.maximum(PART_WIDTH, PART_HEIGHT) >= 32)[0]
CHILD_RECTS = CHILD_RECTS[CHILD_RECTS >= NUM_PARTS]


# =============================================================================
# Vector cost
# =============================================================================

def cost_index(component):
    magnitude = np.abs(np.asarray(component, dtype=np.int64))
    z = np.maximum(magnitude - 1, 0)
    high = z >> 3
    mv_class = np.zeros_like(z)
    for bit in range(1, 12):
        mv_class = np.where(high >= (1 << bit), bit, mv_class)
    return np.where(magnitude == 0, 0, 1 + mv_class)


def vector_cost(cost_table, vx, vy):
    table = np.asarray(cost_table, dtype=np.int64)
    return table[cost_index(vx)] + table[cost_index(vy)]


def order_key(sad, cost, lam, vx, vy):
    """Lexicographic J, C, vy, vx packed into one int64 (smaller wins)."""
    j = np.asarray(sad, dtype=np.int64) + ((lam * np.asarray(cost, dtype=np.int64)) >> 8)
    return (((j << 10) + cost) << 10 | (np.asarray(vy, dtype=np.int64) + 512)) << 11 \
        | (np.asarray(vx, dtype=np.int64) + 1024)


# =============================================================================
# Interpolation
# =============================================================================

def filter_rows(plane, taps, max_value):
    """One horizontal pass: rounds by 7 bits and clamps."""
    width = plane.shape[-1] - 7
    acc = sum(int(taps[k]) * plane[..., k:k + width] for k in range(8))
    return np.clip((acc + 64) >> 7, 0, max_value)


def interpolate_block(ref, bx, by, vx, vy, family, bd):
    """Direct 8x8 block prediction, one sample at a time."""
    height, width = ref.shape
    max_value = (1 << bd) - 1
    ix, fx, iy, fy = vx >> 3, vx & 7, vy >> 3, vy & 7

    def sample(x, y):
        return int(ref[min(max(y, 0), height - 1), min(max(x, 0), width - 1)])

    hpass = [[0] * 8 for _ in range(15)]
    for r in range(15):
        for c in range(8):
            acc = sum(int(TAPS[family, fx, k]) * sample(bx + ix + c - 3 + k, by + iy + r - 3)
                      for k in range(8))
            hpass[r][c] = min(max((acc + 64) >> 7, 0), max_value)
    block = np.zeros((8, 8), dtype=np.int64)
    for r in range(8):
        for c in range(8):
            acc = sum(int(TAPS[family, fy, k]) * hpass[r + k][c] for k in range(8))
            block[r, c] = min(max((acc + 64) >> 7, 0), max_value)
    return block


def average_plane(plane):
    height, width = plane.shape
    avg_h, avg_w = -(-height // 4), -(-width // 4)
    rows = np.clip(np.arange(avg_h * 4), 0, height - 1)
    cols = np.clip(np.arange(avg_w * 4), 0, width - 1)
    padded = plane[rows][:, cols].astype(np.int64)
    sums = padded.reshape(avg_h, 4, avg_w, 4).sum(axis=(1, 3))
    return (sums + 8) >> 4


# =============================================================================
# Superblock search
# =============================================================================

RING = [(dx, dy) for dy in (-1, 0, 1) for dx in (-1, 0, 1) if (dx, dy) != (0, 0)]


class SuperblockSearch:
    """Search state of one SB: source block, reference window, phase planes."""

    def __init__(self, job, src, ref, sb_x, sb_y):
        self.job = job
        height, width = src.shape
        self.x0, self.y0 = SB * sb_x, SB * sb_y
        self.margin_x = job.range_x + 8
        self.margin_y = job.range_y + 8

        rows = self.y0 + np.arange(SB)
        cols = self.x0 + np.arange(SB)
        inside = (rows[:, None] < height) & (cols[None, :] < width)
        self.mask = inside.astype(np.int32)
        self.source = src[np.minimum(rows, height - 1)][:, np.minimum(cols, width - 1)]
        self.source = (self.source * self.mask).astype(np.int32)
        self.count = NUM_PARTS_RECT if job.rect else NUM_PARTS
        self.part_valid = (self.y0 + PART_ROW[:self.count] < height) & \
            (self.x0 + PART_COL[:self.count] < width)

        win_rows = np.clip(np.arange(self.y0 - self.margin_y, self.y0 + SB + self.margin_y),
                           0, height - 1)
        win_cols = np.clip(np.arange(self.x0 - self.margin_x, self.x0 + SB + self.margin_x),
                           0, width - 1)
        self.window = ref[win_rows][:, win_cols].astype(np.int64)
        self.planes = {}

    def plane(self, fx, fy):
        """Prediction plane for one phase pair, indexed from (x0-mx+3, y0-my+3)."""
        key = (fx, fy)
        if key not in self.planes:
            max_value = (1 << self.job.bd) - 1
            taps = TAPS[self.job.family]
            hpass = filter_rows(self.window, taps[fx], max_value)
            vpass = filter_rows(hpass.T, taps[fy], max_value).T
            self.planes[key] = np.ascontiguousarray(vpass, dtype=np.int32)
        return self.planes[key]

    def sads85(self, vectors, chunk=384):
        """SADs of every partition for each eighth-pel vector, shape (N, 85) or (N, 169)."""
        vectors = np.asarray(vectors, dtype=np.int64).reshape(-1, 2)
        out = np.zeros((len(vectors), self.count), dtype=np.int64)
        phase = (vectors[:, 1] & 7) * 8 + (vectors[:, 0] & 7)
        for key in np.unique(phase):
            picked = np.nonzero(phase == key)[0]
            views = sliding_window_view(self.plane(int(key) % 8, int(key) // 8), (SB, SB))
            for start in range(0, len(picked), chunk):
                index = picked[start:start + chunk]
                off_y = (vectors[index, 1] >> 3) + self.margin_y - 3
                off_x = (vectors[index, 0] >> 3) + self.margin_x - 3
                diff = np.abs(views[off_y, off_x] - self.source) * self.mask
                out[index] = tree_sums(diff, self.count > NUM_PARTS)
        return out

    def part_sads(self, parts, vectors):
        """SAD of partition parts[i] at vectors[i]."""
        parts = np.asarray(parts, dtype=np.int64)
        vectors = np.asarray(vectors, dtype=np.int64).reshape(-1, 2)
        out = np.zeros(len(parts), dtype=np.int64)
        shape = PART_WIDTH[parts] * 128 + PART_HEIGHT[parts]
        for kind in np.unique(shape):
            level = np.nonzero(shape == kind)[0]
            row0 = PART_ROW[parts[level]]
            col0 = PART_COL[parts[level]]
            src_rows = row0[:, None, None] + np.arange(kind % 128)[None, :, None]
            src_cols = col0[:, None, None] + np.arange(kind // 128)[None, None, :]
            source = self.source[src_rows, src_cols]
            mask = self.mask[src_rows, src_cols]
            vec = vectors[level]
            phase = (vec[:, 1] & 7) * 8 + (vec[:, 0] & 7)
            for key in np.unique(phase):
                sel = np.nonzero(phase == key)[0]
                plane = self.plane(int(key) % 8, int(key) // 8)
                rows = src_rows[sel] + ((vec[sel, 1] >> 3) + self.margin_y - 3)[:, None, None]
                cols = src_cols[sel] + ((vec[sel, 0] >> 3) + self.margin_x - 3)[:, None, None]
                diff = np.abs(plane[rows, cols] - source[sel]) * mask[sel]
                out[level[sel]] = diff.reshape(len(sel), -1).sum(axis=1)
        return out

    def keys(self, sads, vectors):
        vectors = np.asarray(vectors, dtype=np.int64).reshape(-1, 2)
        vx, vy = vectors[:, 0], vectors[:, 1]
        cost = vector_cost(self.job.cost, vx, vy)
        if np.ndim(sads) == 2:
            vx, vy, cost = vx[:, None], vy[:, None], cost[:, None]
        return order_key(sads, cost, self.job.lam, vx, vy)

    def best_of_set(self, vectors):
        """Best vector of a shared candidate set for every partition."""
        vectors = np.asarray(vectors, dtype=np.int64).reshape(-1, 2)
        sads = self.sads85(vectors)
        pick = np.argmin(self.keys(sads, vectors), axis=0)
        return vectors[pick].copy(), sads[pick, np.arange(self.count)]

    def in_range(self, vectors):
        return (np.abs(vectors[..., 0]) <= 8 * self.job.range_x) & \
            (np.abs(vectors[..., 1]) <= 8 * self.job.range_y)

    def refine(self, best, best_sad, offsets):
        """Replace each partition's vector by the best of itself and its neighbours.

        The first len(best) partitions take part, so the squares of a RECT job can
        step alone.
        """
        count = len(best)
        parts = np.repeat(np.arange(count), len(offsets))
        cands = (best[:, None, :] + np.asarray(offsets)[None, :, :]).reshape(-1, 2)
        usable = self.in_range(cands) & self.part_valid[parts]
        cand_sad = np.zeros(len(cands), dtype=np.int64)
        cand_sad[usable] = self.part_sads(parts[usable], cands[usable])
        key = np.full(len(cands), np.iinfo(np.int64).max)
        key[usable] = self.keys(cand_sad[usable], cands[usable])
        key = key.reshape(count, len(offsets))
        own_key = self.keys(best_sad, best)
        choice = np.argmin(key, axis=1)
        better = (key[np.arange(count), choice] < own_key) & self.part_valid[:count]
        flat = np.arange(count) * len(offsets) + choice
        best = np.where(better[:, None], cands[flat], best)
        best_sad = np.where(better, cand_sad[flat], best_sad)
        return best, best_sad

    def keep_best(self, best, best_sad, parts, cands):
        """Keep for each partition the best of its vector and its (parts[i], cands[i]) pairs."""
        usable = self.in_range(cands) & self.part_valid[parts]
        parts, cands = parts[usable], cands[usable]
        sads = self.part_sads(parts, cands)
        keys = self.keys(sads, cands)
        order = np.lexsort((keys, parts))
        first = order[np.r_[True, parts[order][1:] != parts[order][:-1]]] if len(order) else order
        win = first[keys[first] < self.keys(best_sad[parts[first]], best[parts[first]])]
        best, best_sad = best.copy(), best_sad.copy()
        best[parts[win]], best_sad[parts[win]] = cands[win], sads[win]
        return best, best_sad

    def fractional(self, best, best_sad, steps, centers=None):
        """The steps around each partition's vector. centers, if given, gets the
        vectors that each step started from."""
        for step in steps:
            if centers is not None:
                centers.append(best.copy())
            best, best_sad = self.refine(best, best_sad, [(step * dx, step * dy) for dx, dy in RING])
        return best, best_sad

    def rectangles(self, best, best_sad, steps, centers, takes=None):
        """Fractional choice of every rectangle from its candidates.

        best holds the squares' final vectors and the rectangles' integer results,
        and centers the squares' vectors at the start of each step. A rectangle
        takes the neighbours its parent evaluated at every step and, where takes
        (rectangles, 2) allows, its children's final vectors.
        """
        rects = np.arange(NUM_PARTS, NUM_PARTS_RECT)
        parents = PART_PARENT[rects]
        ring = np.array(RING, dtype=np.int64)
        cands = np.concatenate([centers[number][parents][:, None, :] + step * ring[None, :, :]
                                for number, step in enumerate(steps)], axis=1)
        parts = np.repeat(rects, cands.shape[1])
        cands = cands.reshape(-1, 2)
        if takes is not None:
            children = PART_CHILDREN[rects]
            parts = np.concatenate([parts, np.broadcast_to(rects[:, None], takes.shape)[takes]])
            cands = np.concatenate([cands, best[children[takes]]])
        return self.keep_best(best, best_sad, parts, cands)

    def finish(self, best, best_sad):
        best = np.where(self.part_valid[:, None], best, 0)
        best_sad = np.where(self.part_valid, best_sad, 0)
        return best, best_sad, self.part_valid.copy()


def coarse_scan(job, avg_src, avg_ref, sb_x, sb_y):
    """Absolute differences of the averaged SB at every coarse offset, (offsets, 16, 16)."""
    avg_h, avg_w = avg_src.shape
    reach_x, reach_y = job.range_x >> 2, job.range_y >> 2
    ax0, ay0 = 16 * sb_x, 16 * sb_y
    rows = ay0 + np.arange(16)
    cols = ax0 + np.arange(16)
    mask = ((rows[:, None] < avg_h) & (cols[None, :] < avg_w)).astype(np.int64)
    block = avg_src[np.minimum(rows, avg_h - 1)][:, np.minimum(cols, avg_w - 1)] * mask
    ref_rows = np.clip(np.arange(ay0 - reach_y, ay0 + 16 + reach_y), 0, avg_ref.shape[0] - 1)
    ref_cols = np.clip(np.arange(ax0 - reach_x, ax0 + 16 + reach_x), 0, avg_ref.shape[1] - 1)
    window = avg_ref[ref_rows][:, ref_cols].astype(np.int64)
    diff = np.abs(sliding_window_view(window, (16, 16)) - block) * mask
    grid_w = 2 * reach_x + 1

    def offsets(picks):
        return [(4 * (int(p) % grid_w - reach_x), 4 * (int(p) // grid_w - reach_y)) for p in picks]
    return diff.reshape(-1, 16, 16), offsets


def coarse_candidates(job, avg_src, avg_ref, sb_x, sb_y):
    """c0, c1 and the best offset of each quadrant, in full pel."""
    diff, offsets = coarse_scan(job, avg_src, avg_ref, sb_x, sb_y)
    quads = diff.reshape(-1, 2, 8, 2, 8).sum(axis=(2, 4)).reshape(-1, 4)
    order = np.argsort(quads.sum(axis=1), kind="stable")
    picks = [order[0], order[1] if len(order) > 1 else order[0]]
    picks += [np.argmin(quads[:, quad]) for quad in range(4)]
    return offsets(picks)


def block_candidates(job, avg_src, avg_ref, sb_x, sb_y, count=1):
    """The count best coarse offsets of each 16x16 block in raster order, in full pel."""
    diff, offsets = coarse_scan(job, avg_src, avg_ref, sb_x, sb_y)
    blocks = diff.reshape(-1, 4, 4, 4, 4).sum(axis=(2, 4)).reshape(-1, 16)
    order = np.argsort(blocks, axis=0, kind="stable")
    picks = order[np.minimum(np.arange(count), len(order) - 1)]
    return [offsets(picks[:, block]) for block in range(16)]


def tree_sums(diff, rect=False):
    """85 partition SADs, or 169 with rect, from (N, 64, 64) absolute differences, in
    record order."""
    count = diff.shape[0]
    b8 = diff.reshape(count, 8, 8, 8, 8).sum(axis=(2, 4), dtype=np.int64)
    b16 = b8.reshape(count, 4, 2, 4, 2).sum(axis=(2, 4))
    b32 = b16.reshape(count, 2, 2, 2, 2).sum(axis=(2, 4))
    b64 = b32.sum(axis=(1, 2))
    sums = [b64[:, None], b32.reshape(count, 4), b16.reshape(count, 16), b8.reshape(count, 64)]
    if rect:
        sums += [b32.sum(axis=2), b32.sum(axis=1),
                 b16.reshape(count, 4, 2, 2).sum(axis=3).reshape(count, 8),
                 b16.reshape(count, 2, 2, 4).sum(axis=2).reshape(count, 8),
                 b8.reshape(count, 8, 4, 2).sum(axis=3).reshape(count, 32),
                 b8.reshape(count, 4, 2, 8).sum(axis=2).reshape(count, 32)]
    return np.concatenate(sums, axis=1)


def square(center, reach, range_x, range_y):
    cx, cy = center
    return [(x, y) for y in range(cy - reach, cy + reach + 1) for x in range(cx - reach, cx + reach + 1)
            if abs(x) <= range_x and abs(y) <= range_y]


def refinement_centers(search, coarse, left, above):
    """Center A of the SB and center B of each quadrant, from the candidate checks."""
    cands = np.array(list(coarse[:2]) + [left, above, (0, 0)], dtype=np.int64)
    keys = search.keys(search.sads85(cands * 8), cands * 8)
    center_a = tuple(int(c) for c in cands[np.argmin(keys[:, 0])])
    quad_cands = np.array(coarse[2:], dtype=np.int64)
    quad_sads = search.sads85(quad_cands * 8)[np.arange(4), 1 + np.arange(4)]
    quad_keys = search.keys(quad_sads, quad_cands * 8)
    centers_b = []
    for quad in range(4):
        pool = [(keys[i, 1 + quad], tuple(int(c) for c in cands[i])) for i in range(5)]
        pool.append((quad_keys[quad], tuple(int(c) for c in quad_cands[quad])))
        pool = sorted(item for item in pool if item[1] != center_a)
        centers_b.append(pool[0][1] if pool else center_a)
    return center_a, centers_b


def search_superblock(job, src, ref, avg_src, avg_ref, sb_x, sb_y, left, above,
                      block_rule=BLOCK_RULE, rect_rule=RECT_RULE):
    """Engine search of one SB. Returns vectors (85, 2), or (169, 2) for a RECT job,
    SADs, valid and the 64x64 integer result.

    block_rule (r, n) adds a ±r square around each of the n best coarse offsets of
    every 16x16 block, seen by the block's 16x16 and 8x8 partitions. BLOCK_RULE is
    the specified search, and None keeps the squares of A and Bq alone (the
    quadrant rule). A rectangle sees its parent's squares, and rect_rule names its
    fractional candidates.
    """
    search = SuperblockSearch(job, src, ref, sb_x, sb_y)
    coarse = coarse_candidates(job, avg_src, avg_ref, sb_x, sb_y)
    center_a, centers_b = refinement_centers(search, coarse, left, above)

    # integer refinement: A on every partition, B of a quadrant on its own
    square_a = set(square(center_a, 4, job.range_x, job.range_y))
    best, best_sad = search.best_of_set(np.array(sorted(square_a), dtype=np.int64) * 8)
    for quad, center_b in enumerate(centers_b):
        points = square_a | set(square(center_b, 4, job.range_x, job.range_y))
        vectors, sads = search.best_of_set(np.array(sorted(points), dtype=np.int64) * 8)
        parts = np.nonzero(PART_QUAD[:search.count] == quad)[0]
        best[parts], best_sad[parts] = vectors[parts], sads[parts]
    blocks = None
    if block_rule is not None:
        radius, count = block_rule
        blocks = block_candidates(job, avg_src, avg_ref, sb_x, sb_y, count)
        block_parts = [np.nonzero(PART_BLOCK[:search.count] == block)[0] for block in range(16)]
        pairs = [(part, point) for block, centers in enumerate(blocks) for center in centers
                 for point in square(center, radius, job.range_x, job.range_y)
                 for part in block_parts[block]]
        parts = np.array([part for part, _ in pairs], dtype=np.int64)
        cands = np.array([point for _, point in pairs], dtype=np.int64).reshape(-1, 2) * 8
        best, best_sad = search.keep_best(best, best_sad, parts, cands)
    integer_64 = (int(best[0, 0]) >> 3, int(best[0, 1]) >> 3)

    # fractional steps
    steps = (4, 2) if job.quarter_stop else (4, 2, 1)
    if search.count == NUM_PARTS:
        best, best_sad = search.fractional(best, best_sad, steps)
        vectors, sads, valid = search.finish(best, best_sad)
        return vectors, sads, valid, integer_64

    # squares step alone, then each rectangle picks from its candidates
    centers = []
    squares, square_sads = search.fractional(best[:NUM_PARTS], best_sad[:NUM_PARTS], steps,
                                             centers)
    takes = None
    if rect_rule == "items123":
        # a child's vector counts when its region holds the whole rectangle
        codes = region_codes(best[:NUM_PARTS] >> 3, center_a, centers_b, blocks, block_rule)
        rects = np.arange(NUM_PARTS, NUM_PARTS_RECT)
        children = PART_CHILDREN[rects]
        takes = search.part_valid[children] & np.isin(rects, CHILD_RECTS)[:, None] & (
            (codes[children] == REGION_A)
            | ((codes[children] == REGION_B) & (PART_QUAD[rects, None] >= 0)))
    best, best_sad = search.rectangles(np.concatenate([squares, best[NUM_PARTS:]]),
                                       np.concatenate([square_sads, best_sad[NUM_PARTS:]]),
                                       steps, centers, takes)
    vectors, sads, valid = search.finish(best, best_sad)
    return vectors, sads, valid, integer_64


REGION_A, REGION_B, REGION_K0, REGION_K1 = range(4)


def region_codes(integer, center_a, centers_b, blocks, block_rule):
    """Region code of each square's full-pel integer result: the first square of its
    evaluated set that holds it, in the order A, Bq, K0(k), K1(k)."""
    def distance(centers):
        return np.abs(integer - np.asarray(centers, dtype=np.int64)).max(axis=-1)

    quads = PART_QUAD[:NUM_PARTS]
    codes = np.full(NUM_PARTS, REGION_K1)
    if blocks is not None:
        block = PART_BLOCK[:NUM_PARTS]
        first = [blocks[k][0] if k >= 0 else center_a for k in block]
        codes[(block >= 0) & (distance(first) <= block_rule[0])] = REGION_K0
    quad_centers = [centers_b[q] if q >= 0 else center_a for q in quads]
    codes[(quads >= 0) & (distance(quad_centers) <= 4)] = REGION_B
    codes[distance(center_a) <= 4] = REGION_A
    return codes


def exhaustive_superblock(job, src, ref, sb_x, sb_y):
    """Every integer vector in range for every partition, then the three fractional steps.

    Also flags the uncorrelated partitions, whose best integer SAD is at least 0.4
    of their median integer SAD over the range, as on noise that changes every frame.
    """
    search = SuperblockSearch(job, src, ref, sb_x, sb_y)
    points = np.array(square((0, 0), max(job.range_x, job.range_y), job.range_x, job.range_y),
                      dtype=np.int64) * 8
    all_sads = search.sads85(points)
    pick = np.argmin(search.keys(all_sads, points), axis=0)
    best, best_sad = points[pick].copy(), all_sads[pick, np.arange(search.count)]
    uncorrelated = 5 * best_sad >= 2 * np.median(all_sads, axis=0)
    best, best_sad = search.fractional(best, best_sad, (4, 2, 1))
    vectors, sads, valid = search.finish(best, best_sad)
    return vectors, sads, valid, uncorrelated & valid


# =============================================================================
# Memory
# =============================================================================

class Memory:
    """Sparse byte memory in 4 KiB pages, with a written flag per 32-byte beat."""

    PAGE = 4096

    def __init__(self):
        self.pages = {}
        self.touched = {}

    def _page(self, number):
        if number not in self.pages:
            self.pages[number] = np.zeros(self.PAGE, dtype=np.uint8)
            self.touched[number] = np.zeros(self.PAGE // 32, dtype=bool)
        return self.pages[number]

    def write(self, addr, data):
        data = np.frombuffer(bytes(data), dtype=np.uint8)
        pos = 0
        while pos < len(data):
            number, offset = divmod(addr + pos, self.PAGE)
            length = min(self.PAGE - offset, len(data) - pos)
            self._page(number)[offset:offset + length] = data[pos:pos + length]
            self.touched[number][offset // 32:(offset + length + 31) // 32] = True
            pos += length

    def read(self, addr, length):
        out = np.zeros(length, dtype=np.uint8)
        pos = 0
        while pos < length:
            number, offset = divmod(addr + pos, self.PAGE)
            size = min(self.PAGE - offset, length - pos)
            if number in self.pages:
                out[pos:pos + size] = self.pages[number][offset:offset + size]
            pos += size
        return out

    def beats(self):
        for number in sorted(self.pages):
            for beat in np.nonzero(self.touched[number])[0]:
                yield number * self.PAGE + 32 * int(beat), \
                    self.pages[number][32 * beat:32 * beat + 32]

    def save(self, path):
        with open(path, "w") as out:
            for addr, data in self.beats():
                out.write("%010x %s\n" % (addr, data[::-1].tobytes().hex()))

    @classmethod
    def load(cls, path):
        memory = cls()
        with open(path) as lines:
            for line in lines:
                fields = line.split()
                if not fields:
                    continue
                data = bytes.fromhex(fields[-1])[::-1]
                memory.write(int(fields[0], 16), data)
        return memory


def read_plane(memory, addr, stride, width, height, bd10):
    bps = 2 if bd10 else 1
    rows = np.stack([memory.read(addr + y * stride, width * bps) for y in range(height)])
    if bd10:
        return (rows.view("<u2") & 0x3FF).astype(np.int64)
    return rows.astype(np.int64)


def plane_bytes(plane, bd10):
    if bd10:
        return np.ascontiguousarray(plane, dtype="<u2").view(np.uint8)
    return np.ascontiguousarray(plane, dtype=np.uint8)


def write_plane(memory, addr, stride, plane, bd10):
    raw = plane_bytes(plane, bd10)
    for y in range(plane.shape[0]):
        memory.write(addr + y * stride, raw[y].tobytes())


# =============================================================================
# Descriptors and records
# =============================================================================

class Job:
    FIELDS = ("search_en", "avg_writeback", "quarter_stop", "rect", "family", "bd10", "width",
              "height", "range_x", "range_y", "lam", "src_stride", "ref_stride", "avg_stride",
              "src_addr", "ref_addr", "src_avg_addr", "ref_avg_addr", "record_addr", "tag")

    def __init__(self, **fields):
        self.magic = DESC_MAGIC
        self.reserved = 0
        self.cost = [0] * 16
        self.reset_kill = False
        for name in self.FIELDS:
            setattr(self, name, fields.get(name, 0))
        for name, value in fields.items():
            setattr(self, name, value)

    @property
    def bd(self):
        return 10 if self.bd10 else 8

    @property
    def bps(self):
        return 2 if self.bd10 else 1

    @property
    def record_bytes(self):
        return RECORD_BYTES_RECT if self.rect else RECORD_BYTES

    @property
    def sb_cols(self):
        return -(-self.width // SB)

    @property
    def sb_rows(self):
        return -(-self.height // SB)

    def encode(self):
        words = [0] * 16
        words[0] = (self.search_en | self.avg_writeback << 1 | self.quarter_stop << 2
                    | self.family << 3 | self.bd10 << 5 | self.rect << 6 | self.magic << 24)
        words[1] = self.width | self.height << 16
        words[2] = self.range_x | self.range_y << 8 | self.lam << 16
        words[3] = self.src_stride | self.ref_stride << 16
        words[4] = self.avg_stride
        words[5] = ((self.src_addr >> 32) | (self.ref_addr >> 32) << 8
                    | (self.src_avg_addr >> 32) << 16 | (self.ref_avg_addr >> 32) << 24)
        words[6] = self.src_addr & 0xFFFFFFFF
        words[7] = self.ref_addr & 0xFFFFFFFF
        words[8] = self.src_avg_addr & 0xFFFFFFFF
        words[9] = self.ref_avg_addr & 0xFFFFFFFF
        words[10] = self.record_addr & 0xFFFFFFFF
        words[11] = self.record_addr >> 32
        words[15] = self.tag
        for index, value in self.reserved_words().items():
            words[index] |= value
        return np.array(words, dtype="<u4").tobytes()

    def reserved_words(self):
        return dict(self.reserved) if isinstance(self.reserved, dict) else {}

    @classmethod
    def decode(cls, raw):
        w = np.frombuffer(bytes(raw), dtype="<u4").astype(np.int64)
        job = cls(search_en=int(w[0] & 1), avg_writeback=int(w[0] >> 1 & 1),
                  quarter_stop=int(w[0] >> 2 & 1), family=int(w[0] >> 3 & 3),
                  bd10=int(w[0] >> 5 & 1), rect=int(w[0] >> 6 & 1),
                  width=int(w[1] & 0xFFFF), height=int(w[1] >> 16),
                  range_x=int(w[2] & 0xFF), range_y=int(w[2] >> 8 & 0xFF), lam=int(w[2] >> 16),
                  src_stride=int(w[3] & 0xFFFF), ref_stride=int(w[3] >> 16),
                  avg_stride=int(w[4] & 0xFFFF),
                  src_addr=int(w[5] & 0xFF) << 32 | int(w[6]),
                  ref_addr=int(w[5] >> 8 & 0xFF) << 32 | int(w[7]),
                  src_avg_addr=int(w[5] >> 16 & 0xFF) << 32 | int(w[8]),
                  ref_avg_addr=int(w[5] >> 24 & 0xFF) << 32 | int(w[9]),
                  record_addr=int(w[11] & 0xFF) << 32 | int(w[10]), tag=int(w[15]))
        job.magic = int(w[0] >> 24)
        job.reserved = {0: int(w[0]) & 0x00FFFF80, 4: int(w[4]) & 0xFFFF0000,
                        11: int(w[11]) & 0xFFFFFF00, 12: int(w[12]), 13: int(w[13]),
                        14: int(w[14])}
        return job

    def valid(self):
        bps = self.bps
        addresses = (self.src_addr, self.ref_addr, self.src_avg_addr, self.ref_avg_addr,
                     self.record_addr, self.src_stride, self.ref_stride, self.avg_stride)
        checks = [self.magic == DESC_MAGIC,
                  not any(self.reserved_words().values()),
                  16 <= self.width <= 4096,
                  16 <= self.height <= 2304,
                  self.range_x <= 64,
                  self.range_y <= 32,
                  bool(self.search_en or self.avg_writeback),
                  all(value & 31 == 0 for value in addresses),
                  self.src_stride >= self.width * bps,
                  not self.search_en or self.ref_stride >= self.width * bps,
                  self.avg_stride >= -(-self.width // 4) * bps]
        return all(checks)


def record_image(sb_x, sb_y, tag, vectors, sads, valid):
    """SB record of 85 partitions, or of 169 for a RECT job."""
    raw = np.zeros(RECORD_BYTES if len(vectors) == NUM_PARTS else RECORD_BYTES_RECT,
                   dtype=np.uint8)
    raw[0:8] = np.frombuffer(np.array([sb_x, sb_y], dtype="<u2").tobytes()
                             + np.array([tag], dtype="<u4").tobytes(), dtype=np.uint8)
    entries = ((vectors[:, 0].astype(np.int64) & 0xFFFF)
               | (vectors[:, 1].astype(np.int64) & 0xFFFF) << 16
               | (sads.astype(np.int64) & 0x3FFFFF) << 32
               | valid.astype(np.int64) << 63)
    raw[32:32 + 8 * len(entries)] = np.frombuffer(entries.astype("<u8").tobytes(), dtype=np.uint8)
    return raw


def completion_image(status, records, tag, index):
    raw = np.zeros(CPL_BYTES, dtype=np.uint8)
    raw[0] = status
    raw[4:12] = np.frombuffer(np.array([records, tag], dtype="<u4").tobytes(), dtype=np.uint8)
    raw[12:14] = np.frombuffer(np.array([index & 0xFFFF], dtype="<u2").tobytes(), dtype=np.uint8)
    return raw


def decode_record(raw):
    count = NUM_PARTS_RECT if len(raw) == RECORD_BYTES_RECT else NUM_PARTS
    entries = np.frombuffer(bytes(raw[32:32 + 8 * count]), dtype="<u8").astype(np.uint64)
    vx = (entries & np.uint64(0xFFFF)).astype(np.int64)
    vy = (entries >> np.uint64(16) & np.uint64(0xFFFF)).astype(np.int64)
    vx = np.where(vx >= 0x8000, vx - 0x10000, vx)
    vy = np.where(vy >= 0x8000, vy - 0x10000, vy)
    sad = (entries >> np.uint64(32) & np.uint64(0x3FFFFF)).astype(np.int64)
    valid = (entries >> np.uint64(63)).astype(bool)
    return np.stack([vx, vy], axis=1), sad, valid


# =============================================================================
# Jobs and sessions
# =============================================================================

class Session:
    def __init__(self, desc_base=0, cpl_base=0, ring_log2=1, cost=None, windows=()):
        self.desc_base = desc_base
        self.cpl_base = cpl_base
        self.ring_log2 = ring_log2 if 1 <= ring_log2 <= 10 else 1
        self.cost = list(cost) if cost is not None else [0] * 16
        self.windows = list(windows)

    @property
    def entries(self):
        return 1 << self.ring_log2


def covered(windows, start, length, write):
    """True when every 32-byte beat of [start, start+length) lies in an enabled window."""
    if length <= 0:
        return True
    first = start & ~31
    beats = np.arange(first, start + length, 32, dtype=np.int64)
    ok = np.zeros(len(beats), dtype=bool)
    for base, limit, read_en, write_en in windows:
        if write_en if write else read_en:
            ok |= (beats >> 6 >= base >> 6) & (beats >> 6 <= limit >> 6)
    return bool(ok.all())


def plane_in_windows(windows, addr, stride, row_bytes, rows, write):
    return all(covered(windows, addr + y * stride, row_bytes, write) for y in range(rows))


def job_window_ok(session, job):
    windows = session.windows
    bps = job.bps
    avg_w, avg_h = -(-job.width // 4), -(-job.height // 4)
    ok = plane_in_windows(windows, job.src_addr, job.src_stride, job.width * bps, job.height, False)
    if job.search_en:
        ok &= plane_in_windows(windows, job.ref_addr, job.ref_stride, job.width * bps,
                               job.height, False)
        ok &= plane_in_windows(windows, job.ref_avg_addr, job.avg_stride, avg_w * bps, avg_h, False)
        ok &= covered(windows, job.record_addr, job.record_bytes * job.sb_cols * job.sb_rows,
                      True)
    if job.avg_writeback:
        ok &= plane_in_windows(windows, job.src_avg_addr, job.avg_stride, avg_w * bps, avg_h, True)
    return ok


_search_cache = {}


def search_job(memory, job, exhaustive=False, block_rule=BLOCK_RULE, rect_rule=RECT_RULE):
    """Search every SB of a job. Returns a list of (sb_x, sb_y, vectors, sads, valid).

    The exhaustive search adds the uncorrelated flags to each entry.
    """
    src = read_plane(memory, job.src_addr, job.src_stride, job.width, job.height, job.bd10)
    ref = read_plane(memory, job.ref_addr, job.ref_stride, job.width, job.height, job.bd10)
    avg_src = average_plane(src)
    avg_ref = read_plane(memory, job.ref_avg_addr, job.avg_stride, avg_src.shape[1],
                         avg_src.shape[0], job.bd10)
    key = (hash(src.tobytes()), hash(ref.tobytes()), hash(avg_ref.tobytes()), job.width,
           job.height, job.bd10, job.family, job.range_x, job.range_y, job.lam,
           job.quarter_stop, tuple(job.cost), exhaustive, block_rule, job.rect,
           rect_rule if job.rect else None)
    if key in _search_cache:
        return _search_cache[key]
    results = []
    line = {}
    for sb_y in range(job.sb_rows):
        for sb_x in range(job.sb_cols):
            if exhaustive:
                results.append((sb_x, sb_y) + exhaustive_superblock(job, src, ref, sb_x, sb_y))
                continue
            left = line[(sb_x - 1, sb_y)] if sb_x > 0 else (0, 0)
            above = line[(sb_x, sb_y - 1)] if sb_y > 0 else (0, 0)
            vectors, sads, valid, integer_64 = search_superblock(
                job, src, ref, avg_src, avg_ref, sb_x, sb_y, left, above, block_rule, rect_rule)
            line[(sb_x, sb_y)] = integer_64
            results.append((sb_x, sb_y, vectors, sads, valid))
    _search_cache[key] = results
    return results


class Expectation:
    """Expected memory after a run: exact beats and beats that may stay untouched."""

    def __init__(self):
        self.exact = Memory()
        self.care = Memory()
        self.optional = set()

    def put(self, addr, data, care=None, optional=False):
        data = np.asarray(data, dtype=np.uint8)
        self.exact.write(addr, data.tobytes())
        care = np.full(len(data), 0xFF, dtype=np.uint8) if care is None else care
        self.care.write(addr, np.asarray(care, dtype=np.uint8).tobytes())
        if optional:
            self.optional.update(range(addr & ~31, addr + len(data), 32))

    def save(self, path):
        cares = dict(self.care.beats())
        with open(path, "w") as out:
            for addr, data in self.exact.beats():
                mask = int.from_bytes(np.packbits(cares[addr] != 0, bitorder="little").tobytes(),
                                      "little")
                kind = "O" if addr in self.optional else "E"
                out.write("%s %010x %08x %s\n" % (kind, addr, mask, data[::-1].tobytes().hex()))


def run_job(memory, expect, job, index, optional=False):
    """Search a valid job and put its records and averaged plane. Returns the record count."""
    records = 0
    if job.search_en:
        for sb_x, sb_y, vectors, sads, valid in search_job(memory, job):
            sb_index = sb_y * job.sb_cols + sb_x
            expect.put(job.record_addr + job.record_bytes * sb_index,
                       record_image(sb_x, sb_y, job.tag, vectors, sads, valid), optional=optional)
            records += 1
    if job.avg_writeback:
        src = read_plane(memory, job.src_addr, job.src_stride, job.width, job.height, job.bd10)
        avg = average_plane(src)
        raw = plane_bytes(avg, job.bd10)
        for y in range(avg.shape[0]):
            expect.put(job.src_avg_addr + y * job.avg_stride, raw[y], optional=optional)
    return records


def run_session(memory, expect, session, head, tail, faults=None, optional=False,
                fetch_faults=None):
    """Fetch descriptors head..tail-1 in ring order and put every expected write.

    faults maps a descriptor index to an error code forced by the test (read errors,
    aborts), and fetch_faults maps one to the code of an error response on its
    descriptor fetch. A fetch fault admits no job and writes no completion, and every
    job admitted before it runs to its end. Returns (halted, error code, completions
    written).
    """
    faults = faults or {}
    fetch_faults = fetch_faults or {}
    written = 0
    for index in range(head, tail):
        slot = index % session.entries
        desc_addr = session.desc_base + DESC_BYTES * slot
        cpl_addr = session.cpl_base + CPL_BYTES * slot
        if not covered(session.windows, desc_addr, DESC_BYTES, False):
            return True, WINDOW_FAULT, written
        if index in fetch_faults:
            return True, fetch_faults[index], written
        job = Job.decode(memory.read(desc_addr, DESC_BYTES))
        job.cost = session.cost
        if not job.valid():
            expect.put(cpl_addr, completion_image(BAD_DESCRIPTOR, 0, job.tag, index))
            return True, BAD_DESCRIPTOR, written + 1
        code = faults.get(index, OK if job_window_ok(session, job) else WINDOW_FAULT)
        if code != OK:
            # records of a faulting job depend on timing, so only its status is checked
            care = np.full(CPL_BYTES, 0xFF, dtype=np.uint8)
            care[4:8] = 0
            expect.put(cpl_addr, completion_image(code, 0, job.tag, index), care=care)
            return True, code, written + 1
        records = run_job(memory, expect, job, index, optional=optional)
        expect.put(cpl_addr, completion_image(OK, records, job.tag, index), optional=optional)
        written += 1
    return False, OK, written


class SessionKills:
    """Completion codes and halt state of one session's admitted jobs under the fault,
    abort and resume rules. Events are given in the order in which they take effect."""

    RUNNING, HALTED = 1, 2

    def __init__(self):
        self.admitted = []
        self.codes = {}
        self.state = self.RUNNING
        self.error = OK

    def admit(self, index):
        self.admitted.append(index)

    def halt(self, code):
        if self.state == self.RUNNING:
            self.state = self.HALTED
            self.error = code

    def flush_after(self, index):
        """No later job can have an issued completion here, so each one is flushed, also
        one that an earlier fault, an invalid descriptor or an ABORT gave its own code."""
        for later in self.admitted:
            if later > index:
                self.codes[later] = FLUSHED

    def fault(self, index, code):
        """A fault of a killed job changes nothing, also after RESUME."""
        if index in self.codes:
            return
        self.codes[index] = code
        self.flush_after(index)
        self.halt(code)

    def fetch_fault(self, code):
        """A descriptor fetch fault admits nothing and kills no job, so every admitted job
        keeps its code and runs to its end while the session is halted."""
        self.halt(code)

    def completion_fault(self, index, code):
        """A completion write fault keeps the job's own code, also for a killed job."""
        self.flush_after(index)
        self.halt(code)

    def abort(self, oldest_open):
        """ABORT in RUNNING, with the oldest job whose completion is not yet issued. A job
        that an earlier halt killed keeps its code."""
        if self.state != self.RUNNING:
            return
        if oldest_open is not None:
            self.codes.setdefault(oldest_open, ABORTED)
            self.flush_after(oldest_open)
        self.halt(ABORTED)

    def resume(self):
        if self.state == self.HALTED:
            self.state = self.RUNNING

    def code(self, index):
        return self.codes.get(index, OK)


# =============================================================================
# Checks on a finished run
# =============================================================================

def completion_of(actual, job):
    """Status and RECORDS of a job's completion in the run's memory, or None when the slot
    holds no completion of this job."""
    raw = actual.read(job.cpl_addr, CPL_BYTES)
    status = int(raw[0])
    records, tag = np.frombuffer(raw[4:12].tobytes(), dtype="<u4")
    index = int(np.frombuffer(raw[12:14].tobytes(), dtype="<u2")[0])
    if status > FLUSHED or int(tag) != job.tag or index != job.index & 0xFFFF:
        return None
    return status, int(records)


def held_whole(windows, start, length, write):
    """True when one enabled window holds every 64-byte block of [start, start+length)."""
    first, last = start >> 6, (start + length - 1) >> 6
    return any((write_en if write else read_en) and base >> 6 <= first and last <= limit >> 6
               for base, limit, read_en, write_en in windows)


def error_records(job, write_errors):
    """SB indices of the records that hold a beat with an error response."""
    count = job.sb_cols * job.sb_rows
    return {(addr - job.record_addr) // job.record_bytes for addr in write_errors
            if job.record_addr <= addr < job.record_addr + job.record_bytes * count}


def faulted_records(job, status, write_errors):
    """SB indices of the records whose write may have taken a WINDOW_FAULT or WRITE_ERROR,
    in a job that completes with any code but OK, or that a session reset killed before
    its completion was written. The job's own code can differ, because a fault of a killed
    job changes nothing.

    A record that no single write window holds whole may have had a burst refused, because
    the firewall refuses a burst that spans two windows and the split into bursts is free.
    """
    if status == OK or (status is None and not job.reset_kill):
        return set()
    count = job.sb_cols * job.sb_rows
    skipped = error_records(job, write_errors)
    skipped.update(sb_index for sb_index in range(count)
                   if not held_whole(job.windows, job.record_addr + job.record_bytes * sb_index,
                                     job.record_bytes, True))
    return skipped


CODE_NAMES = ("OK", "BAD_DESCRIPTOR", "WINDOW_FAULT", "READ_ERROR", "WRITE_ERROR", "ABORTED",
              "FLUSHED")


def check_records(memory, actual, jobs, write_errors=(), summary=None):
    """Range and SAD checks of the records a run wrote. Returns (failures, notes).

    write_errors holds the beat addresses of writes that took an error response. A record
    that reads as all zero is not in the memory image, which holds only the beats that the
    case expects. With a summary list, one line is added for every job that completes with
    a code other than OK, or that has no completion and records in the image.
    """
    failures = []
    notes = []
    write_errors = set(write_errors)
    for job in jobs:
        if not job.search_en:
            continue
        src = read_plane(memory, job.src_addr, job.src_stride, job.width, job.height, job.bd10)
        ref = read_plane(memory, job.ref_addr, job.ref_stride, job.width, job.height, job.bd10)
        completion = completion_of(actual, job)
        status, started = completion if completion is not None else (None, None)
        skipped = faulted_records(job, status, write_errors)
        erred = error_records(job, write_errors)
        count = job.sb_cols * job.sb_rows
        size, beats = job.record_bytes, job.record_bytes // 32
        tally = dict(read=0, whole=0, untouched=0, exempt=0, partial=0)
        for sb_y in range(job.sb_rows):
            for sb_x in range(job.sb_cols):
                sb_index = sb_y * job.sb_cols + sb_x
                addr = job.record_addr + size * sb_index
                raw = actual.read(addr, size)
                where = "tag %08x sb (%d,%d)" % (job.tag, sb_x, sb_y)
                if raw.any():
                    tally["read"] += 1
                blank = int((raw.reshape(-1, 32) == POISON).all(axis=1).sum())
                held = "untouched" if blank == beats else \
                    "written whole" if blank == 0 else \
                    "partly written, %d of %d beats untouched" % (blank, beats)

                # the faulted write may leave its record missing or partly written
                if sb_index in skipped and (started is None or sb_index < started):
                    cause = "its write took an error response" if sb_index in erred else \
                        "no single write window holds it whole"
                    notes.append("EXEMPT %s: %s, %s, record %s, not checked"
                                 % (where, "job reset before its completion" if status is None
                                    else CODE_NAMES[status], cause, held))
                    tally["exempt"] += 1
                    continue

                # RECORDS tells which records were started
                if not raw.any():
                    if started is not None and sb_index < started:
                        notes.append("UNSEEN %s: started record not in the memory image"
                                     % where)
                    continue
                untouched = blank == beats
                if started is not None and sb_index >= started:
                    if not untouched or sb_index in erred:
                        failures.append("%s: written, but RECORDS is %d" % (where, started))
                    tally["untouched"] += 1
                    continue
                if untouched:
                    if started is not None:
                        failures.append("%s: started record missing, RECORDS is %d"
                                        % (where, started))
                    tally["untouched"] += 1
                    continue

                # A session reset completes only the bursts already issued, so a record of
                # a job that it killed can lack its later beats.
                if blank:
                    if status is None and job.reset_kill:
                        notes.append("PARTIAL %s: job reset before its completion, %s"
                                     % (where, held))
                        tally["partial"] += 1
                        continue
                    failures.append("%s: %s record %s" % (
                        where, "started" if started is not None else "written", held))
                else:
                    tally["whole"] += 1

                vectors, sads, valid = decode_record(raw)
                search = SuperblockSearch(job, src, ref, sb_x, sb_y)
                if not np.array_equal(valid, search.part_valid):
                    failures.append("%s: valid bits differ" % where)
                inside = search.in_range(vectors)
                for part in np.nonzero(~inside)[0]:
                    failures.append("%s part %d: vector %s out of range" % (where, part, vectors[part]))
                usable = np.nonzero(inside & search.part_valid)[0]
                model = search.part_sads(usable, vectors[usable])
                for part, sad in zip(usable, model):
                    if sad != sads[part]:
                        failures.append("%s part %d: SAD %d, model %d at %s"
                                        % (where, part, sads[part], sad, vectors[part]))
        if summary is not None and status != OK and (status is not None or tally["read"]):
            summary.append("FAULTED tag %08x %s: %d of %d records read, %d checked whole, "
                           "%d untouched, %d exempt, %d partly written"
                           % (job.tag, "no completion" if status is None else
                              "%s RECORDS %d" % (CODE_NAMES[status], started), tally["read"],
                              count, tally["whole"], tally["untouched"], tally["exempt"],
                              tally["partial"]))
    return failures, notes


def load_write_errors(path):
    with open(path) as lines:
        return [int(line, 16) for line in lines if line.strip()]


EXHAUSTIVE_NAMES = ("sb_x", "sb_y", "vectors", "sads", "valid", "uncorrelated")


def exhaustive_job(memory, job, cache=None):
    """Exhaustive search of a job, kept as one file per job in the cache folder if given.

    A RECT job has a file of its own, and it also writes the squares' file, whose
    figures are those of its first 85 partitions.
    """
    if cache is None:
        return search_job(memory, job, exhaustive=True)
    planes = [read_plane(memory, job.src_addr, job.src_stride, job.width, job.height, job.bd10),
              read_plane(memory, job.ref_addr, job.ref_stride, job.width, job.height, job.bd10)]
    digest = hashlib.sha1(b"".join(plane.tobytes() for plane in planes))
    digest.update(repr((job.width, job.height, job.bd10, job.family, job.range_x, job.range_y,
                        job.lam, tuple(job.cost))).encode())
    path = os.path.join(cache, "exhaustive_%s.npz" % digest.hexdigest()[:16])
    rect_path = os.path.join(cache, "exhaustive_rect_%s.npz" % digest.hexdigest()[:16])
    own = rect_path if job.rect else path
    if os.path.exists(own):
        saved = np.load(own)
        return [(int(x), int(y), v, s, ok, u) for x, y, v, s, ok, u in
                zip(*(saved[name] for name in EXHAUSTIVE_NAMES))]
    results = search_job(memory, job, exhaustive=True)
    os.makedirs(cache, exist_ok=True)
    columns = [np.array(column) for column in zip(*results)]
    files = [(own, columns)]
    if job.rect and not os.path.exists(path):
        files.append((path, columns[:2] + [column[:, :NUM_PARTS] for column in columns[2:]]))
    for name, arrays in files:
        np.savez(name + ".%d.tmp.npz" % os.getpid(), **dict(zip(EXHAUSTIVE_NAMES, arrays)))
        os.replace(name + ".%d.tmp.npz" % os.getpid(), name)
    return results


def grade_job(memory, actual, job, block_rule=BLOCK_RULE, cache=None, rect_rule=RECT_RULE):
    """SAD sums of the graded search and the exhaustive one, and the missing records.

    Returns (found, best, missing, uncorrelated excess), with found and best as
    [squares, rectangles].
    """
    engine = None if actual is not None else search_job(memory, job, block_rule=block_rule,
                                                         rect_rule=rect_rule)
    found, best = [0, 0], [0, 0]
    missing = floor = 0
    for number, (sb_x, sb_y, _, sads, valid, uncorrelated) in enumerate(
            exhaustive_job(memory, job, cache)):
        if engine is None:
            raw = actual.read(job.record_addr + job.record_bytes * (sb_y * job.sb_cols + sb_x),
                              job.record_bytes)
            if (raw == POISON).all() or not raw.any():
                missing += 1
                continue
            _, got, got_valid = decode_record(raw)
        else:
            _, _, _, got, got_valid = engine[number]
        for group, parts in enumerate((slice(0, NUM_PARTS), slice(NUM_PARTS, None))):
            found[group] += int(got[parts][got_valid[parts]].sum())
            best[group] += int(sads[parts][valid[parts]].sum())
        floor += int((got - sads)[uncorrelated & got_valid].sum())
    return found, best, missing, floor


def search_quality(memory, actual, jobs, limit=0.04, block_rule=BLOCK_RULE, floor=False,
                   cache=None, processes=1, rect_rule=RECT_RULE):
    """Mean SAD of the reported vectors against the exhaustive search, one line per job.

    actual is the memory image of a run, or None to grade the model's own search.
    With floor, each line adds the excess on uncorrelated partitions. A RECT job is
    graded on its squares, its rectangles and all its partitions, each against the
    limit.
    """
    jobs = [job for job in jobs if job.search_en]
    tasks = [(memory, actual, job, block_rule, cache, rect_rule) for job in jobs]
    if processes > 1:
        with multiprocessing.get_context("fork").Pool(processes) as pool:
            grades = pool.starmap(grade_job, tasks)
    else:
        grades = [grade_job(*task) for task in tasks]
    misses = []
    for job, (found, best, missing, excess) in zip(jobs, grades):
        groups = [(found[0], best[0])]
        if job.rect:
            groups += [(found[1], best[1]), (sum(found), sum(best))]
        ratios = [part / whole - 1.0 if whole else 0.0 for part, whole in groups]
        over = [ratio > limit for ratio in ratios]
        miss = any(over) or missing > 0
        share = ""
        if floor:
            points = 100.0 * excess / sum(best) if sum(best) else 0.0
            share = ", uncorrelated %.2f points (%.0f%% of the excess)" \
                % (points, 100.0 * points / (100.0 * ratios[-1]) if ratios[-1] > 0 else 0.0)
        if job.rect:
            figures = ", ".join("%s %.2f%%%s" % (name, 100.0 * ratio, " MISS" if high else "")
                                for name, ratio, high in zip(("squares", "rectangles", "all"),
                                                             ratios, over))
            text = " rect: mean SAD above exhaustive, %s" % figures
        else:
            text = ": mean SAD %.2f%% above exhaustive" % (100.0 * ratios[0])
        print("job tag %08x %dx%d %d-bit family %d%s%s, limit %.2f%%%s%s %s"
              % (job.tag, job.width, job.height, job.bd, job.family,
                 " quarter stop" if job.quarter_stop else "", text, 100.0 * limit,
                 ", %d records missing" % missing if missing else "", share,
                 "MISS" if miss else "ok"))
        if miss:
            misses.append(job.tag)
    return misses


def load_jobs(path, slots=False):
    """Jobs of a case, each with its session's cost table from costs.txt beside it.

    With slots, each job also gets its completion address, its session's windows and
    whether a session reset may kill it from slots.txt beside it.
    """
    folder = os.path.dirname(path)
    costs = {}
    with open(os.path.join(folder, "costs.txt")) as lines:
        for line in lines:
            fields = line.split()
            if fields and fields[0] == "cost":
                costs[int(fields[1], 16)] = [int(v) for v in fields[2:18]]
    jobs = []
    with open(path) as lines:
        for line in lines:
            fields = line.split()
            if fields and fields[0] == "job":
                job = Job.decode(bytes.fromhex(fields[-1]))
                job.cost = costs[int(fields[1], 16)]
                job.session, job.index = int(fields[1], 16), int(fields[2], 16)
                jobs.append(job)
    if not slots:
        return jobs

    # completion slots in job order, windows by session, jobs a session reset may kill
    cpl_addrs = []
    windows = {}
    resets = set()
    with open(os.path.join(folder, "slots.txt")) as lines:
        for line in lines:
            fields = line.split()
            if not fields:
                continue
            values = [int(v, 16) for v in fields[1:]]
            if fields[0] == "cpl" and len(values) == 3:
                cpl_addrs.append(values)
            elif fields[0] == "win" and len(values) == 5:
                windows.setdefault(values[0], []).append(tuple(values[1:]))
            elif fields[0] == "reset" and len(values) == 2:
                resets.add(tuple(values))
            else:
                raise ValueError("unparsed line in slots.txt: %s" % line.strip())
    if len(cpl_addrs) != len(jobs):
        raise ValueError("slots.txt has %d completions for %d jobs" % (len(cpl_addrs), len(jobs)))
    for job, (session, index, addr) in zip(jobs, cpl_addrs):
        if (session, index) != (job.session, job.index):
            raise ValueError("slots.txt and jobs.txt disagree at job %x of session %x"
                             % (job.index, job.session))
        job.cpl_addr = addr
        job.windows = windows.get(session, [])
        job.reset_kill = (session, index) in resets
    return jobs


def rule_of(name, radius=2, centers=1):
    """block_rule of a --rule choice: spec, quadrant, or block16 with its radius and centers."""
    if name == "spec":
        return BLOCK_RULE
    if name == "quadrant":
        return None
    return (radius, centers)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Moab-ME transaction-level model")
    sub = parser.add_subparsers(dest="command", required=True)
    check = sub.add_parser("check", help="range and SAD checks of the records a run wrote")
    check.add_argument("--mem", required=True, help="initial memory image")
    check.add_argument("--actual", required=True, help="memory image dumped after the run")
    check.add_argument("--jobs", required=True, help="jobs list of the case")
    check.add_argument("--write-errors", required=True,
                       help="beat addresses of the writes that took an error response")
    quality = sub.add_parser("quality", help="search quality against the exhaustive search")
    quality.add_argument("--mem", required=True, help="initial memory image")
    quality.add_argument("--actual", help="memory image dumped after the run, or none to "
                         "grade the model's own search")
    quality.add_argument("--jobs", required=True, help="jobs list of the case")
    quality.add_argument("--rule", choices=("spec", "quadrant", "block16"), default="spec",
                         help="center rule of the model's search: spec, quadrant for the "
                         "squares of A and Bq alone, or the trial rule block16 with squares "
                         "around each 16x16 block's best coarse offsets")
    quality.add_argument("--radius", type=int, default=2, help="block16 square radius")
    quality.add_argument("--centers", type=int, default=1, choices=(1, 2),
                         help="block16 centers per block")
    quality.add_argument("--rect", choices=RECT_RULES,
                         help="grade the model's own search with RECT set on every job, with "
                         "this rule for the rectangles' fractional candidates")
    quality.add_argument("--floor", action="store_true",
                         help="report the excess on uncorrelated partitions")
    quality.add_argument("--cache", help="folder that keeps the exhaustive search per job")
    quality.add_argument("--processes", type=int, default=1, choices=(1, 2))
    args = parser.parse_args(argv)

    memory = Memory.load(args.mem)
    actual = Memory.load(args.actual) if args.actual else None
    if args.command == "quality":
        if (args.rule != "spec" or args.rect) and actual is not None:
            parser.error("--rule and --rect grade the model's own search, without --actual")
        rule = rule_of(args.rule, args.radius, args.centers)
        jobs = load_jobs(args.jobs)
        for job in jobs:
            job.rect = job.rect or int(args.rect is not None)
        misses = search_quality(memory, actual, jobs, block_rule=rule, floor=args.floor,
                                cache=args.cache, processes=args.processes,
                                rect_rule=args.rect or RECT_RULE)
        for tag in misses:
            print("FAIL job tag %08x misses the search quality target" % tag)
        print("PASS" if not misses else "FAIL %d jobs" % len(misses))
        return 1 if misses else 0
    if actual is None:
        parser.error("check needs --actual")
    try:
        jobs = load_jobs(args.jobs, slots=True)
        write_errors = load_write_errors(args.write_errors)
    except (OSError, ValueError) as error:
        print("FAIL record check cannot run: %s" % error)
        return 1
    summary = []
    failures, notes = check_records(memory, actual, jobs, write_errors, summary)
    for note in notes + summary:
        print(note)
    for failure in failures[:50]:
        print("FAIL " + failure)
    print("PASS" if not failures else "FAIL %d record checks" % len(failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
