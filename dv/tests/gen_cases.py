#!/usr/bin/env python3
# =============================================================================
# gen_cases.py : top-level test inputs and expected results
# =============================================================================

import argparse
import os
import shutil
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import mme_model as model  # noqa: E402

# =============================================================================
# Address plan
# =============================================================================

# Every session owns 256 MiB. The last 4 KiB of each window is a guard area
# that no job touches, so the testbench can flag a beat that lands there.
REGION = 0x10_0000_0000
REGION_SIZE = 0x1000_0000
GUARD = 0x1000
DESC_OFF, DESC_SIZE = 0x000_0000, 0x11000
CPL_OFF, CPL_SIZE = 0x010_0000, 0x9000
FRAME_OFF, FRAME_SIZE = 0x100_0000, 0x700_0000
WRITE_OFF, WRITE_SIZE = 0x800_0000, 0x800_0000
UNMAPPED = 0x00_4000_0000

SESSION_BLOCK = 0x1000
REG = dict(SCHED=0x00, LIVE_CAP=0x04, BW_RATE=0x08, BW_DEPTH=0x0C, OUT_LIMIT=0x10,
           DESC_LO=0x20, DESC_HI=0x24, CPL_LO=0x28, CPL_HI=0x2C, RING_LOG2=0x30,
           DOORBELL=0x34, HEAD=0x38, CPL_COUNT=0x3C, COST=0x80, CMD=0xC0, STATUS=0xC4,
           IRQ_ENABLE=0xC8, IRQ_PENDING=0xCC)
CTRL = 0x08
CMD_ABORT, CMD_RESET, CMD_RESUME = 1, 2, 4
IDLE, RUNNING, HALTED = 0, 1, 2


def reg(session, name):
    return SESSION_BLOCK + 0x100 * session + REG[name]


# =============================================================================
# Frames
# =============================================================================

def ffmpeg_frames(source, bd, count):
    """Luma frames of a 640x360 lavfi sequence."""
    if shutil.which("ffmpeg") is None:
        raise RuntimeError("ffmpeg not found")
    graphs = {
        "testsrc2": "testsrc2=size=640x360:rate=25",
        "mandelbrot": "mandelbrot=size=800x450:rate=25,crop=640:360:x='40+6*n':y='20+3*n'",
    }
    pix_fmt = "gray10le" if bd == 10 else "gray"
    raw = subprocess.run(["ffmpeg", "-v", "error", "-f", "lavfi", "-i", graphs[source],
                          "-frames:v", str(count), "-pix_fmt", pix_fmt, "-f", "rawvideo", "-"],
                         check=True, capture_output=True).stdout
    dtype = "<u2" if bd == 10 else np.uint8
    frames = np.frombuffer(raw, dtype=dtype).astype(np.int64).reshape(count, 360, 640)
    if len(frames) != count:
        raise RuntimeError("ffmpeg returned %d frames" % len(frames))
    return list(frames & ((1 << bd) - 1))


def smooth(rng, height, width, bd, cell=8):
    base = rng.integers(0, 1 << bd, size=(height // cell + 3, width // cell + 3))
    up = np.kron(base, np.ones((cell, cell), dtype=np.int64))
    kernel = np.ones(5) / 5
    up = np.apply_along_axis(lambda r: np.convolve(r, kernel, "same"), 1, up)
    up = np.apply_along_axis(lambda c: np.convolve(c, kernel, "same"), 0, up)
    return np.clip(np.rint(up[:height, :width]), 0, (1 << bd) - 1).astype(np.int64)


def gradient(height, width, bd, gx=3, gy=2):
    y, x = np.mgrid[0:height, 0:width]
    return (gx * x + gy * y) % (1 << bd)


def shifted(rng, frame, dx, dy, bd, noise=2):
    """Frame moved by (dx, dy) full pel with edge replication and a little noise."""
    height, width = frame.shape
    rows = np.clip(np.arange(height) + dy, 0, height - 1)
    cols = np.clip(np.arange(width) + dx, 0, width - 1)
    moved = frame[rows][:, cols] + rng.integers(-noise, noise + 1, size=frame.shape)
    return np.clip(moved, 0, (1 << bd) - 1)


# =============================================================================
# Case builder
# =============================================================================

class Case:
    def __init__(self, name, seed):
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.memory = model.Memory()
        self.expect = model.Expectation()
        self.script = []
        self.jobs = []
        self.sessions = {}
        self.tails = {}
        self.frame_next = {}
        self.write_next = {}
        self.frames = {}

    def base(self, session):
        return REGION + REGION_SIZE * session

    def emit(self, *fields):
        self.script.append(" ".join(f if isinstance(f, str) else "%x" % f for f in fields))

    def apbw(self, addr, data, err=0):
        self.emit("apbw", addr, data, err)

    def apbr(self, addr, data, mask=0xFFFFFFFF, err=0):
        self.emit("apbr", addr, data, mask, err)

    # session registers and windows
    def add_session(self, session, ring_log2=4, cost=None, sched=None, live_cap=None):
        base = self.base(session)
        cost = list(cost) if cost is not None else [0, 4, 8, 12, 16, 20, 24, 28] + [32] * 8
        windows = [(base + DESC_OFF, base + DESC_OFF + DESC_SIZE - 1, 1, 0),
                   (base + FRAME_OFF, base + FRAME_OFF + FRAME_SIZE - 1, 1, 0),
                   (base + WRITE_OFF, base + WRITE_OFF + WRITE_SIZE - 1, 0, 1),
                   (base + CPL_OFF, base + CPL_OFF + CPL_SIZE - 1, 0, 1)]
        self.sessions[session] = model.Session(desc_base=base + DESC_OFF, cpl_base=base + CPL_OFF,
                                               ring_log2=ring_log2, cost=cost, windows=windows)
        self.tails.setdefault(session, 0)
        self.frame_next[session] = base + FRAME_OFF
        self.write_next[session] = base + WRITE_OFF
        self.program(session)
        if sched is not None:
            self.apbw(reg(session, "SCHED"), sched)
        if live_cap is not None:
            self.apbw(reg(session, "LIVE_CAP"), live_cap)
        entries = 1 << ring_log2
        self.memory.write(base + CPL_OFF, bytes([model.POISON]) * (32 * entries))

    def program(self, session):
        state = self.sessions[session]
        for number, (low, high, read_en, write_en) in enumerate(state.windows):
            self.emit("win", session, number, low, high, read_en, write_en)
        self.apbw(reg(session, "DESC_LO"), state.desc_base & 0xFFFFFFC0)
        self.apbw(reg(session, "DESC_HI"), state.desc_base >> 32)
        self.apbw(reg(session, "CPL_LO"), state.cpl_base & 0xFFFFFFE0)
        self.apbw(reg(session, "CPL_HI"), state.cpl_base >> 32)
        self.apbw(reg(session, "RING_LOG2"), state.ring_log2)
        for word in range(4):
            value = sum(state.cost[4 * word + i] << (8 * i) for i in range(4))
            self.apbw(reg(session, "COST") + 4 * word, value)
        self.apbw(reg(session, "IRQ_ENABLE"), 3)

    def enable(self):
        self.apbw(CTRL, 1)

    # planes
    def alloc(self, table, session, size):
        addr = table[session]
        table[session] = addr + ((size + 4095) & ~4095)
        return addr

    def add_frame(self, session, frame, bd10):
        """Frame and its averaged plane in the session's read area."""
        key = (session, hash(frame.tobytes()), bd10)
        if key in self.frames:
            return self.frames[key]
        height, width = frame.shape
        bps = 2 if bd10 else 1
        stride = (width * bps + 63) & ~31
        addr = self.alloc(self.frame_next, session, stride * height)
        model.write_plane(self.memory, addr, stride, frame, bd10)
        avg = model.average_plane(frame)
        avg_stride = (avg.shape[1] * bps + 31) & ~31
        avg_addr = self.alloc(self.frame_next, session, avg_stride * avg.shape[0])
        model.write_plane(self.memory, avg_addr, avg_stride, avg, bd10)
        self.frames[key] = (addr, stride, avg_addr, avg_stride)
        return self.frames[key]

    def make_job(self, session, src, ref, bd10=0, family=0, range_x=64, range_y=32, lam=0,
                 quarter_stop=0, search_en=1, avg_writeback=0, tag=None):
        height, width = src.shape
        src_addr, src_stride, _, avg_stride = self.add_frame(session, src, bd10)
        ref_addr, ref_stride, ref_avg_addr, _ = self.add_frame(session, ref, bd10)
        job = model.Job(search_en=search_en, avg_writeback=avg_writeback,
                        quarter_stop=quarter_stop, family=family, bd10=bd10, width=width,
                        height=height, range_x=range_x, range_y=range_y, lam=lam,
                        src_stride=src_stride, ref_stride=ref_stride, avg_stride=avg_stride,
                        src_addr=src_addr, ref_addr=ref_addr, ref_avg_addr=ref_avg_addr)
        job.tag = tag if tag is not None else (session << 24) | self.tails[session] | 0x5A0000
        record_bytes = model.RECORD_BYTES * job.sb_cols * job.sb_rows
        job.record_addr = self.alloc(self.write_next, session, record_bytes)
        job.src_avg_addr = self.alloc(self.write_next, session,
                                      avg_stride * -(-height // 4))
        self.memory.write(job.record_addr, bytes([model.POISON]) * record_bytes)
        self.memory.write(job.src_avg_addr, bytes([model.POISON]) * avg_stride * -(-height // 4))
        return job

    def put_job(self, session, job):
        """Write a descriptor at the next ring slot. Returns its index."""
        state = self.sessions[session]
        index = self.tails[session]
        self.memory.write(state.desc_base + 64 * (index % state.entries), job.encode())
        self.jobs.append((session, index, job))
        self.tails[session] = index + 1
        return index

    def ring(self, session):
        self.apbw(reg(session, "DOORBELL"), self.tails[session] & 0xFFFF)

    def expect_jobs(self, session, head, tail, faults=None, optional=False):
        state = self.sessions[session]
        return model.run_session(self.memory, self.expect, state, head, tail, faults, optional)

    def wait_completions(self, session, count, timeout=0x4000000):
        self.emit("pollge", reg(session, "CPL_COUNT"), count & 0xFFFF, timeout)

    def wait_state(self, session, state, timeout=0x400000):
        self.emit("poll", reg(session, "STATUS"), state, 3, timeout)

    def save(self, root):
        folder = os.path.join(root, self.name)
        os.makedirs(folder, exist_ok=True)
        self.memory.save(os.path.join(folder, "mem.hex"))
        self.expect.save(os.path.join(folder, "expect.hex"))
        with open(os.path.join(folder, "script.txt"), "w") as out:
            out.write("\n".join(self.script + ["end"]) + "\n")
        with open(os.path.join(folder, "jobs.txt"), "w") as out:
            for session, index, job in self.jobs:
                out.write("job %x %x %s\n" % (session, index, job.encode().hex()))


# =============================================================================
# Cases
# =============================================================================

def case_smoke():
    case = Case("smoke", 1)
    case.add_session(0)
    ref = smooth(case.rng, 80, 96, 8)
    src = shifted(case.rng, ref, 3, -2, 8)
    case.put_job(0, case.make_job(0, src, ref, range_x=16, range_y=8, lam=16, avg_writeback=1))
    case.enable()
    case.emit("tstart", 0)
    case.ring(0)
    case.wait_completions(0, 1)
    case.emit("tstop", 0, 4)
    case.apbr(reg(0, "STATUS"), IDLE, 0xF03)
    case.apbr(reg(0, "IRQ_PENDING"), 1, 3)
    case.emit("irq", 0, 1)
    case.apbw(reg(0, "IRQ_PENDING"), 1)
    case.emit("irq", 0, 0)
    case.expect_jobs(0, 0, 1)
    return case


def case_accept():
    case = Case("accept", 2)
    case.add_session(0, ring_log2=4)
    plan = [("testsrc2", 8, [(0, 0)]),
            ("testsrc2", 10, [(1, 0), (2, 1), (3, 0)]),
            ("mandelbrot", 8, [(2, 0), (3, 1), (1, 0)]),
            ("mandelbrot", 10, [(3, 1)])]
    searches = 0
    for source, bd, refs in plan:
        frames = ffmpeg_frames(source, bd, 4)
        for number, (family, quarter_stop) in enumerate(refs):
            job = case.make_job(0, frames[3], frames[2 - number], bd10=int(bd == 10),
                                family=family, quarter_stop=quarter_stop, lam=64)
            case.put_job(0, job)
            searches += job.sb_cols * job.sb_rows
    case.enable()
    case.emit("tstart", 0)
    case.ring(0)
    case.wait_completions(0, case.tails[0], timeout=0x8000000)
    case.emit("tstop", 0, searches)
    case.emit("limit", 0, 4387)
    case.apbr(reg(0, "STATUS"), IDLE, 0xF03)
    case.expect_jobs(0, 0, case.tails[0])
    return case


def case_corners():
    case = Case("corners", 3)
    case.add_session(0, ring_log2=5)
    case.add_session(1, ring_log2=3)
    rng = case.rng

    # vectors past every frame edge
    ref = smooth(rng, 100, 160, 8)
    for dx, dy in ((30, 20), (-30, -20), (60, -31), (-64, 32)):
        case.put_job(0, case.make_job(0, shifted(rng, ref, dx, dy, 8), ref, lam=8))
    ref10 = smooth(rng, 90, 130, 10)
    case.put_job(0, case.make_job(0, shifted(rng, ref10, -25, 15, 10), ref10, bd10=1,
                                  family=2, lam=8))

    # narrow and odd sizes
    for width, height, bd10 in ((48, 150, 0), (64, 130, 1), (100, 70, 0), (17, 16, 1)):
        frame = smooth(rng, height, width, 10 if bd10 else 8)
        case.put_job(0, case.make_job(0, shifted(rng, frame, 2, 3, 10 if bd10 else 8), frame,
                                      bd10=bd10, family=width % 4, avg_writeback=1,
                                      range_x=24, range_y=16))

    # sharp overshoot at 10 bits
    edges = np.where(rng.integers(0, 2, size=(20, 30)) == 1, 1023, 0)
    edges = np.kron(edges, np.ones((4, 4), dtype=np.int64))
    case.put_job(0, case.make_job(0, shifted(rng, edges, 1, 1, 10, noise=40), edges, bd10=1,
                                  family=1, range_x=8, range_y=8))

    # SAD ties
    flat = np.full((64, 128), 77, dtype=np.int64)
    case.put_job(0, case.make_job(0, flat, flat, range_x=16, range_y=16, lam=0))
    case.put_job(0, case.make_job(0, flat, flat, range_x=16, range_y=16, lam=200))
    stripes = (np.arange(128)[None, :] // 4 % 2 * 100 + np.zeros((64, 1), dtype=np.int64))
    case.put_job(0, case.make_job(0, stripes, stripes, range_x=20, range_y=4, lam=0,
                                  family=3))

    # back-to-back small jobs on different references
    small = [smooth(rng, 64, 64, 8) for _ in range(3)]
    for number in range(3):
        case.put_job(0, case.make_job(0, small[0], small[number], range_x=12, range_y=12))

    # W = 48 interleaved with another session
    narrow = smooth(rng, 200, 48, 8)
    case.put_job(1, case.make_job(1, shifted(rng, narrow, -3, 5, 8), narrow, range_x=32,
                                  range_y=24))
    wide = smooth(rng, 70, 100, 8)
    case.put_job(1, case.make_job(1, shifted(rng, wide, 7, -7, 8), wide, range_x=32,
                                  range_y=24))

    case.enable()
    case.ring(0)
    case.ring(1)
    case.wait_completions(0, case.tails[0])
    case.wait_completions(1, case.tails[1])
    for session in (0, 1):
        case.apbr(reg(session, "STATUS"), IDLE, 0xF03)
        case.expect_jobs(session, 0, case.tails[session])
    return case


def case_reset():
    case = Case("reset", 4)
    case.add_session(0)
    case.add_session(2)
    rng = case.rng
    for session in (0, 2):
        ref = smooth(rng, 128, 256, 8)
        for _ in range(2):
            case.put_job(session, case.make_job(session, shifted(rng, ref, 5, 3, 8), ref,
                                                avg_writeback=1))
    case.enable()
    case.ring(0)
    case.ring(2)
    case.emit("wait", 30000)

    # block and memory side reset together, then an access in the first cycle
    case.emit("reset")
    case.apbr(0x0000, 0x4D4D4531)
    case.apbr(reg(0, "HEAD"), 0)
    case.apbr(reg(0, "STATUS"), IDLE, 0xF03)
    for session in (0, 2):
        case.program(session)
    case.enable()
    case.ring(0)
    case.ring(2)
    case.wait_completions(0, 2)
    case.wait_completions(2, 2)
    case.apbr(0x000C, 1, 1)
    for session in (0, 2):
        case.expect_jobs(session, 0, 2)
    return case


def case_fault():
    case = Case("fault", 5)
    rng = case.rng
    for session in (0, 1, 2):
        case.add_session(session)

    # abort of an admitted job with no SB in flight: grants are held off
    frame = smooth(rng, 64, 128, 8)
    abort_job = case.make_job(2, frame, frame)
    case.put_job(2, abort_job)
    case.ring(2)
    case.emit("poll", reg(2, "HEAD"), 1, 0xFFFF, 0x10000)
    case.emit("wait", 200)
    case.apbw(reg(2, "CMD"), CMD_ABORT)
    case.wait_state(2, HALTED)
    case.enable()
    case.wait_completions(2, 1)
    case.apbr(reg(2, "STATUS"), HALTED | model.ABORTED << 8, 0xF03)
    case.apbr(reg(2, "IRQ_PENDING"), 3, 3)
    case.expect_jobs(2, 0, 1, faults={0: model.ABORTED})

    # read error on job k+1 while job k drains
    ref = smooth(rng, 128, 192, 8)
    jobs = [case.make_job(0, shifted(rng, ref, 4 - 3 * n, 2, 8), ref) for n in range(3)]
    for job in jobs:
        case.put_job(0, job)
    case.emit("inject", jobs[1].src_addr, 2)
    case.ring(0)

    # corrupt descriptor right after a valid job
    good = case.make_job(1, shifted(rng, ref, -6, 1, 8), ref)
    bad = case.make_job(1, ref, ref)
    bad.reserved = {13: 0x100}
    case.put_job(1, good)
    case.put_job(1, bad)
    case.ring(1)

    case.wait_state(0, HALTED)
    case.wait_state(1, HALTED)
    case.wait_completions(0, 2)
    case.wait_completions(1, 2)
    case.apbr(reg(0, "STATUS"), HALTED | model.READ_ERROR << 8, 0xF03)
    case.apbr(reg(1, "STATUS"), HALTED | model.BAD_DESCRIPTOR << 8, 0xF03)
    case.emit("irq", 0, 1)
    case.expect_jobs(0, 0, 2, faults={1: model.READ_ERROR})
    case.expect_jobs(1, 0, 2)
    flushed = model.completion_image(model.FLUSHED, 0, jobs[2].tag, 2)
    case.expect.put(case.sessions[0].cpl_base + 64, flushed, optional=True)

    # session reset clears the halted session
    case.apbw(reg(0, "CMD"), CMD_RESET)
    case.wait_state(0, IDLE)
    case.apbr(reg(0, "HEAD"), 0)
    case.apbr(reg(0, "CPL_COUNT"), 0)
    case.apbr(reg(0, "STATUS"), IDLE, 0xF03)
    case.emit("irq", 0, 0)
    return case


def rogue_jobs(case, rogue, victim):
    """Rogue descriptors: out-of-window references, a corrupt one, a read error, a long job."""
    rng = case.rng
    frame = smooth(rng, 128, 192, 8)
    outside = case.make_job(rogue, frame, frame)
    outside.ref_addr = UNMAPPED
    guard = case.make_job(rogue, frame, frame)
    guard.ref_addr = case.base(victim) + FRAME_OFF + FRAME_SIZE - GUARD
    corrupt = case.make_job(rogue, frame, frame)
    corrupt.magic = 0x44
    failing = case.make_job(rogue, shifted(rng, frame, 1, 1, 8), frame)
    long_frame = smooth(rng, 360, 640, 8)
    long_job = case.make_job(rogue, shifted(rng, long_frame, 2, 2, 8), long_frame)
    return [(outside, model.WINDOW_FAULT), (guard, model.WINDOW_FAULT),
            (corrupt, model.BAD_DESCRIPTOR), (failing, model.READ_ERROR),
            (long_job, model.ABORTED)]


def case_isolation():
    case = Case("isolation", 6)
    rng = case.rng
    normal = (0, 1, 2)
    rogue = 5
    for session in normal + (rogue,):
        case.add_session(session)
    searches = 0
    for session in normal:
        case.apbw(reg(session, "SCHED"), 8 << 8)
        ref = smooth(rng, 128, 320, 10 if session == 1 else 8)
        for number in range(3):
            job = case.make_job(session, shifted(rng, ref, 3 * number - session, 2, 10 if session == 1
                                                 else 8), ref, bd10=int(session == 1),
                                family=session)
            case.put_job(session, job)
            searches += job.sb_cols * job.sb_rows
    plan = rogue_jobs(case, rogue, 0)

    # run without the rogue
    case.enable()
    case.emit("tstart", 0)
    for session in normal:
        case.ring(session)
    for session in normal:
        case.wait_completions(session, 3)
    case.emit("tstop", 0, searches)

    # same run with the rogue
    case.emit("reset")
    case.emit("reload")
    for session in normal + (rogue,):
        case.program(session)
    for session in normal:
        case.apbw(reg(session, "SCHED"), 8 << 8)
    for job, code in plan:
        case.put_job(rogue, job)
    failing_index = 3
    case.emit("inject", plan[failing_index][0].src_addr, 2)
    case.enable()
    case.emit("tstart", 1)
    for session in normal:
        case.ring(session)
    for index, (job, code) in enumerate(plan):
        case.apbw(reg(rogue, "DOORBELL"), index + 1)
        if code == model.ABORTED:
            case.emit("wait", 20000)
            case.apbw(reg(rogue, "CMD"), CMD_ABORT)
        case.wait_state(rogue, HALTED)
        case.wait_completions(rogue, index + 1)
        case.apbr(reg(rogue, "STATUS"), HALTED | code << 8, 0xF03)
        if index + 1 < len(plan):
            case.apbw(reg(rogue, "CMD"), CMD_RESUME)
    for session in normal:
        case.wait_completions(session, 3)
    case.emit("tstop", 1, searches)
    case.emit("tcompare", 0, 1, 5)
    for session in normal:
        case.expect_jobs(session, 0, 3)
    for index, (job, code) in enumerate(plan):
        faults = {index: code} if code in (model.READ_ERROR, model.ABORTED) else None
        case.expect_jobs(rogue, index, index + 1, faults=faults)
    return case


def case_fairness():
    case = Case("fairness", 7)
    rng = case.rng
    weights = [1, 1, 2, 2, 4, 4, 8, 8]
    live = 8
    total = 2000
    pairs = []
    for _ in range(2):
        ref = smooth(rng, 128, 256, 8)
        pairs.append((shifted(rng, ref, 6, -3, 8), ref))
    for session, weight in enumerate(weights):
        case.add_session(session, ring_log2=6, sched=weight << 8)
    case.add_session(live, ring_log2=7, sched=1 | 8 << 4, live_cap=0x840)
    shares = [0.75 * w / sum(weights) for w in weights] + [0.25]
    for session, share in enumerate(shares):
        jobs = min(int(share * total / 8 * 1.4) + 3, case.sessions[session].entries)
        for number in range(jobs):
            src, ref = pairs[number % 2]
            case.put_job(session, case.make_job(session, src, ref, lam=32))
        case.expect_jobs(session, 0, jobs, optional=True)
    for session in range(9):
        case.ring(session)
    case.emit("live", live, reg(live, "DOORBELL"))
    case.enable()
    case.emit("fair", total, live, 0x40, 8)
    for session, weight in enumerate(weights):
        case.emit("share", session, weight, sum(weights))
    return case


CASES = {"smoke": case_smoke, "accept": case_accept, "corners": case_corners,
         "reset": case_reset, "fault": case_fault, "isolation": case_isolation,
         "fairness": case_fairness}


def main():
    parser = argparse.ArgumentParser(description="generate top-level test cases")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("cases", nargs="*", default=sorted(CASES), help="cases to build")
    args = parser.parse_args()
    for name in args.cases:
        try:
            case = CASES[name]()
        except (RuntimeError, subprocess.CalledProcessError) as error:
            print("FAIL %s: %s" % (name, error))
            return 1
        case.save(args.out)
        print("case %s: %d jobs, %d script lines" % (name, len(case.jobs), len(case.script)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
