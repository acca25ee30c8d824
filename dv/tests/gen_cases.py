#!/usr/bin/env python3
# =============================================================================
# gen_cases.py : top-level test inputs and expected results
# =============================================================================

import argparse
import copy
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
ID, VERSION, CTRL, STATUS, OUT_MIN, IRQ_STATUS, PERF_SB = 0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18
CMD_ABORT, CMD_RESET, CMD_RESUME = 1, 2, 4
IDLE, RUNNING, HALTED, RESETTING = 0, 1, 2, 3
SLVERR, DECERR = 2, 3

# resetapb modes: memory side reset too, access started during reset
WITH_MEMORY, DURING = 1, 2

# second ring of a session, used after a session reset
RING2_DESC, RING2_CPL = 0x8000, 0x4000


def reg(session, name):
    return SESSION_BLOCK + 0x100 * session + REG[name]


def record_bytes(job):
    return model.RECORD_BYTES_RECT if job.rect else model.RECORD_BYTES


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
        self.slots = []
        self.sessions = {}
        self.tails = {}
        self.made = {}
        self.frame_next = {}
        self.write_next = {}
        self.frames = {}
        self.marks = set()
        self.reset_kills = set()

    def base(self, session):
        return REGION + REGION_SIZE * session

    def emit(self, *fields):
        self.script.append(" ".join(f if isinstance(f, str) else "%x" % f for f in fields))

        # every job put before a session RESET may be killed by it
        write = {"apbw": fields[1:3], "apbwat": fields[2:4]}.get(fields[0])
        if write is not None:
            addr, data = write
            session, offset = divmod(addr - SESSION_BLOCK, 0x100)
            if addr >= SESSION_BLOCK and offset == REG["CMD"] and data & CMD_RESET:
                self.reset_kills.update((s, index) for s, index, _ in self.jobs if s == session)

    def apbw(self, addr, data, err=0):
        self.emit("apbw", addr, data, err)

    def apbr(self, addr, data, mask=0xFFFFFFFF, err=0):
        self.emit("apbr", addr, data, mask, err)

    # session registers and windows
    def add_session(self, session, ring_log2=4, cost=None, sched=None, live_cap=None,
                    read_back=0):
        base = self.base(session)
        cost = list(cost) if cost is not None else [0, 4, 8, 12, 16, 20, 24, 28] + [32] * 8
        windows = [(base + DESC_OFF, base + DESC_OFF + DESC_SIZE - 1, 1, 0),
                   (base + FRAME_OFF, base + FRAME_OFF + FRAME_SIZE - 1, 1, 0),
                   (base + WRITE_OFF, base + WRITE_OFF + WRITE_SIZE - 1, read_back, 1),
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
                 quarter_stop=0, search_en=1, avg_writeback=0, rect=0, tag=None):
        height, width = src.shape
        src_addr, src_stride, _, avg_stride = self.add_frame(session, src, bd10)
        ref_addr, ref_stride, ref_avg_addr, _ = self.add_frame(session, ref, bd10)
        job = model.Job(search_en=search_en, avg_writeback=avg_writeback,
                        quarter_stop=quarter_stop, rect=rect, family=family, bd10=bd10,
                        width=width, height=height, range_x=range_x, range_y=range_y, lam=lam,
                        src_stride=src_stride, ref_stride=ref_stride, avg_stride=avg_stride,
                        src_addr=src_addr, ref_addr=ref_addr, ref_avg_addr=ref_avg_addr)
        # Number tags by the jobs made rather than by the ring tail, because a helper may
        # make several jobs before it puts the first, and a session reset restarts the ring.
        number = self.made.get(session, 0)
        self.made[session] = number + 1
        job.tag = tag if tag is not None else (session << 24) | 0x5A0000 | number
        area = record_bytes(job) * job.sb_cols * job.sb_rows
        job.record_addr = self.alloc(self.write_next, session, area)
        job.src_avg_addr = self.alloc(self.write_next, session,
                                      avg_stride * -(-height // 4))
        self.memory.write(job.record_addr, bytes([model.POISON]) * area)
        self.memory.write(job.src_avg_addr, bytes([model.POISON]) * avg_stride * -(-height // 4))
        return job

    def put_job(self, session, job):
        """Write a descriptor at the next ring slot. Returns its index."""
        state = self.sessions[session]
        index = self.tails[session]
        self.memory.write(state.desc_base + 64 * (index % state.entries), job.encode())
        self.jobs.append((session, index, job))
        self.slots.append((session, index, self.cpl_addr(session, index)))
        self.tails[session] = index + 1
        return index

    def ring(self, session):
        self.apbw(reg(session, "DOORBELL"), self.tails[session] & 0xFFFF)

    def expect_jobs(self, session, head, tail, faults=None, optional=False, fetch_faults=None):
        state = self.sessions[session]
        return model.run_session(self.memory, self.expect, state, head, tail, faults, optional,
                                 fetch_faults)

    def wait_completions(self, session, count, timeout=0x4000000):
        self.emit("pollge", reg(session, "CPL_COUNT"), count & 0xFFFF, timeout)

    def wait_state(self, session, state, timeout=0x400000):
        self.emit("poll", reg(session, "STATUS"), state, 3, timeout)

    def check_status(self, session, state, error=0):
        self.apbr(reg(session, "STATUS"), state | error << 8, 0xF03)

    def set_cost(self, session, cost):
        self.sessions[session].cost = list(cost)
        for word in range(4):
            value = sum(cost[4 * word + i] << (8 * i) for i in range(4))
            self.apbw(reg(session, "COST") + 4 * word, value)

    def second_ring(self, session, ring_log2=4, desc_base=None, cpl_base=None):
        """Move the rings of an idle session to fresh slots, as software does after a reset."""
        old = self.sessions[session]
        desc_base = old.desc_base + RING2_DESC if desc_base is None else desc_base
        cpl_base = old.cpl_base + RING2_CPL if cpl_base is None else cpl_base
        state = model.Session(desc_base=desc_base, cpl_base=cpl_base, ring_log2=ring_log2,
                              cost=old.cost, windows=old.windows)
        self.sessions[session] = state
        self.tails[session] = 0
        self.apbw(reg(session, "DESC_LO"), state.desc_base & 0xFFFFFFC0)
        self.apbw(reg(session, "DESC_HI"), state.desc_base >> 32)
        self.apbw(reg(session, "CPL_LO"), state.cpl_base & 0xFFFFFFE0)
        self.apbw(reg(session, "CPL_HI"), state.cpl_base >> 32)
        self.apbw(reg(session, "RING_LOG2"), ring_log2)
        self.memory.write(state.cpl_base, bytes([model.POISON]) * (32 * state.entries))

    def ring_to(self, session, tail):
        self.apbw(reg(session, "DOORBELL"), tail & 0xFFFF)

    def cpl_addr(self, session, index):
        state = self.sessions[session]
        return state.cpl_base + 32 * (index % state.entries)

    def expect_killed(self, session, index, job, code):
        """Halting code exact, records only where they were started."""
        job.cost = self.sessions[session].cost
        model.run_job(self.memory, self.expect, job, index, optional=True)
        self.expect_code(session, index, job, code)

    def expect_faulted_records(self, session, job, started=0, failed=()):
        """Records of a faulted job: the first ones exact, failed ones masked, the rest
        exact where they were written."""
        job.cost = self.sessions[session].cost
        for sb_x, sb_y, vectors, sads, valid in model.search_job(self.memory, job):
            sb_index = sb_y * job.sb_cols + sb_x
            addr = job.record_addr + record_bytes(job) * sb_index
            image = model.record_image(sb_x, sb_y, job.tag, vectors, sads, valid)
            if sb_index in failed:
                # A record whose write took an error response may be missing or partly
                # written, so none of its bytes is compared. The record check exempts it.
                care = np.zeros(record_bytes(job), dtype=np.uint8)
                self.expect.put(addr, image, care=care)
            else:
                self.expect.put(addr, image, optional=sb_index >= started)

    def expect_code(self, session, index, job, code):
        """Completion with its halting code, RECORDS left free."""
        care = np.full(model.CPL_BYTES, 0xFF, dtype=np.uint8)
        care[4:8] = 0
        self.expect.put(self.cpl_addr(session, index),
                        model.completion_image(code, 0, job.tag, index), care=care)

    def expect_flushed(self, session, index, job, records=False):
        """FLUSHED when the job was admitted before the halt, untouched otherwise. With
        records, RECORDS is left free and the records are compared where they were written."""
        care = np.full(model.CPL_BYTES, 0xFF, dtype=np.uint8)
        if records:
            care[4:8] = 0
            self.expect_faulted_records(session, job)
        self.expect.put(self.cpl_addr(session, index),
                        model.completion_image(model.FLUSHED, 0, job.tag, index), care=care,
                        optional=True)

    def expect_no_records(self, job):
        """Record area of a job that has no SBs, such as an invalid descriptor's."""
        self.expect_untouched(job.record_addr, record_bytes(job) * job.sb_cols * job.sb_rows)

    def expect_untouched(self, addr, length):
        self.expect.put(addr, np.full(length, model.POISON, dtype=np.uint8))

    def mark_sbs(self, session, job):
        """Tell the testbench the source read of each SB's first row, which starts the SB."""
        for sb_y in range(job.sb_rows):
            for sb_x in range(job.sb_cols):
                addr = job.src_addr + 64 * sb_y * job.src_stride + 64 * sb_x * job.bps
                if addr not in self.marks:
                    self.marks.add(addr)
                    self.emit("mark", addr, session, sb_x)

    def pace_job(self, job, before):
        """A paced job: the rows of its first SB, its size and the SBs rung before it."""
        low = job.src_addr
        high = job.src_addr + (min(64, job.height) - 1) * job.src_stride + 64 * job.bps - 1
        self.emit("pacejob", low, high, job.sb_cols * job.sb_rows, before)

    def record_area(self, job):
        return job.record_addr, job.record_addr + record_bytes(job) * job.sb_cols * job.sb_rows - 1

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
        with open(os.path.join(folder, "slots.txt"), "w") as out:
            for session, index, addr in self.slots:
                out.write("cpl %x %x %x\n" % (session, index, addr))
            for session, state in sorted(self.sessions.items()):
                for window in state.windows:
                    out.write("win %x %x %x %x %x\n" % ((session,) + tuple(window)))
            for session, index in sorted(self.reset_kills):
                out.write("reset %x %x\n" % (session, index))
        with open(os.path.join(folder, "costs.txt"), "w") as out:
            for session, state in sorted(self.sessions.items()):
                out.write("cost %x %s\n" % (session, " ".join("%d" % v for v in state.cost)))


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


def acceptance(name, rect):
    """The acceptance jobs of use case 1, with RECT clear or set in every job."""
    case = Case(name, 2)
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
                                family=family, quarter_stop=quarter_stop, lam=64, rect=rect)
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


def case_perf_single_session():
    return acceptance("perf_single_session", 0)


def case_perf_single_session_rect():
    return acceptance("perf_single_session_rect", 1)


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


def case_reset_with_memory_traffic():
    case = Case("reset_with_memory_traffic", 4)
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
    case.emit("resetapb", WITH_MEMORY, 0, ID, 0x4D4D4531, 0xFFFFFFFF, 0)
    case.apbr(reg(0, "HEAD"), 0)
    case.check_status(0, IDLE)

    # again in mid-traffic, with the access already waiting in reset
    for session in (0, 2):
        case.program(session)
    case.enable()
    case.ring(0)
    case.ring(2)
    case.emit("wait", 12000)
    case.emit("resetapb", WITH_MEMORY | DURING, 0, reg(2, "STATUS"), IDLE, 3, 0)
    case.apbr(CTRL, 0)

    # the jobs run again from ring slot 0
    for session in (0, 2):
        case.program(session)
    case.enable()
    case.ring(0)
    case.ring(2)
    case.wait_completions(0, 2)
    case.wait_completions(2, 2)
    case.apbr(STATUS, 1, 1)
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
    case.expect_killed(2, 0, abort_job, model.ABORTED)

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
    case.expect_jobs(0, 0, 1)
    case.expect_killed(0, 1, jobs[1], model.READ_ERROR)
    case.expect_flushed(0, 2, jobs[2], records=True)
    case.expect_jobs(1, 0, 2)
    case.expect_no_records(bad)

    # session reset clears the halted session
    case.apbw(reg(0, "CMD"), CMD_RESET)
    case.wait_state(0, IDLE)
    case.apbr(reg(0, "HEAD"), 0)
    case.apbr(reg(0, "CPL_COUNT"), 0)
    case.apbr(reg(0, "STATUS"), IDLE, 0xF03)
    case.emit("irq", 0, 0)
    return case


def decoy(case, table, session, size):
    """An area inside a session's window that none of its jobs touches, fenced for the run."""
    addr = case.alloc(table, session, size)
    case.emit("fence", addr, addr + size - 1)
    return addr


def rogue_jobs(case, rogue, victims):
    """Rogue descriptors: references and records outside its windows, a corrupt one, a read
    error and a long job to abort. Three land wholly inside the victims' windows."""
    rng = case.rng
    frame = smooth(rng, 128, 192, 8)
    plane = 192 * 128
    outside = case.make_job(rogue, frame, frame)
    outside.ref_addr = UNMAPPED
    guard = case.make_job(rogue, frame, frame)
    guard.ref_addr = case.base(victims[0]) + FRAME_OFF + FRAME_SIZE - GUARD
    other_ref = case.make_job(rogue, frame, frame)
    other_ref.ref_addr = decoy(case, case.frame_next, victims[1], plane)
    other_src = case.make_job(rogue, frame, frame)
    other_src.src_addr = decoy(case, case.frame_next, victims[0], plane)
    other_record = case.make_job(rogue, shifted(rng, frame, 2, 1, 8), frame)
    other_record.record_addr = decoy(case, case.write_next, victims[2],
                                     model.RECORD_BYTES * other_record.sb_cols *
                                     other_record.sb_rows)
    corrupt = case.make_job(rogue, frame, frame)
    corrupt.magic = 0x44
    failing = case.make_job(rogue, shifted(rng, frame, 1, 1, 8), frame)
    long_frame = smooth(rng, 360, 640, 8)
    long_job = case.make_job(rogue, shifted(rng, long_frame, 2, 2, 8), long_frame)
    return [(outside, model.WINDOW_FAULT), (guard, model.WINDOW_FAULT),
            (other_ref, model.WINDOW_FAULT), (other_src, model.WINDOW_FAULT),
            (other_record, model.WINDOW_FAULT), (corrupt, model.BAD_DESCRIPTOR),
            (failing, model.READ_ERROR), (long_job, model.ABORTED)]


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
    plan = rogue_jobs(case, rogue, normal)

    # areas the victims write, compared between the two runs
    written = [(case.base(s) + WRITE_OFF, case.write_next[s] - 1) for s in normal]
    written += [(case.sessions[s].cpl_base, case.sessions[s].cpl_base + 32 * 3 - 1)
                for s in normal]

    # run without the rogue
    case.enable()
    case.emit("tstart", 0)
    for session in normal:
        case.ring(session)
    for session in normal:
        case.wait_completions(session, 3)
    mask = sum(1 << session for session in normal)
    case.emit("tdone", 0, searches, mask)
    for low, high in written:
        case.emit("snap", low, high)

    # same run with the rogue
    case.emit("reset")
    case.emit("reload")
    for session in normal + (rogue,):
        case.program(session)
    for session in normal:
        case.apbw(reg(session, "SCHED"), 8 << 8)
    for job, code in plan:
        case.put_job(rogue, job)
    failing_index = [code for _, code in plan].index(model.READ_ERROR)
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
    case.emit("tdone", 1, searches, mask)
    case.emit("tcompare", 0, 1, 5)
    for low, high in written:
        case.emit("same", low, high)
    for session in normal:
        case.expect_jobs(session, 0, 3)
    for index, (job, code) in enumerate(plan):
        faults = {index: code} if code in (model.READ_ERROR, model.ABORTED) else None
        case.expect_jobs(rogue, index, index + 1, faults=faults)
    return case


# The window starts at the first grant, with every session's first job
# admitted, and counts SB starts from the source reads.
FAIR_WEIGHTS = [1, 1, 2, 2, 4, 4, 8, 8]
FAIR_LIVE = 8
FAIR_TOTAL = 2000
FAIR_CAP, FAIR_DEPTH = 0x40, 8
LIVE_START_LIMIT = 40000


def fair_share(name, seed, short_jobs, live_period, live_jobs, every_bounded):
    case = Case(name, seed)
    rng = case.rng
    weights = FAIR_WEIGHTS
    live = FAIR_LIVE
    pairs = []
    for _ in range(2):
        ref = smooth(rng, 128, 256, 8)
        pairs.append((shifted(rng, ref, 6, -3, 8), ref))
    for session, weight in enumerate(weights):
        case.add_session(session, ring_log2=6, sched=weight << 8)
    case.add_session(live, ring_log2=8, sched=1 | 8 << 4, live_cap=FAIR_DEPTH << 8 | FAIR_CAP)

    # backlogged VoD sessions, with 40% more work than the window needs
    for session, weight in enumerate(weights):
        share = 0.75 * weight / sum(weights)
        jobs = min(int(share * FAIR_TOTAL / 8 * 1.4) + 3, case.sessions[session].entries)
        for number in range(jobs):
            src, ref = pairs[number % 2]
            job = case.make_job(session, src, ref, lam=32, range_x=8 if short_jobs else 64,
                                range_y=8 if short_jobs else 32, quarter_stop=int(short_jobs))
            case.put_job(session, job)
            case.mark_sbs(session, job)
        case.expect_jobs(session, 0, jobs, optional=True)
        case.emit("rung", session, 8 * jobs)

    # the live session rings one full-range job per period
    before = 0
    for number in range(live_jobs):
        src, ref = pairs[number % 2]
        job = case.make_job(live, src, ref, lam=32)
        case.put_job(live, job)
        case.mark_sbs(live, job)
        case.pace_job(job, before)
        before += job.sb_cols * job.sb_rows
    case.expect_jobs(live, 0, live_jobs, optional=True)

    for session in range(len(weights)):
        case.ring(session)
    for session in range(len(weights)):
        case.emit("pollge", reg(session, "HEAD"), 1, 0x10000)
    case.emit("cap", live, FAIR_CAP, FAIR_DEPTH)
    case.emit("trace", 1)
    case.emit("clearstats")
    case.emit("pace", live, 0, live_period)
    case.enable()
    case.emit("fair", FAIR_TOTAL, live, FAIR_CAP, FAIR_DEPTH)
    for session, weight in enumerate(weights):
        case.emit("share", session, weight, sum(weights))
    case.emit("pacestop", LIVE_START_LIMIT, int(every_bounded))

    # drain, so that no record is left half written when the run ends
    case.apbw(CTRL, 3)
    case.emit("poll", STATUS, 1, 1, 0x400000)
    return case


# The live demand is above its cap at a job of 8 SBs every 40,000 cycles and
# below it at one every 160,000 cycles (about 15% at 3,100 cycles per SB).
def case_fair_share_full_range():
    return fair_share("fair_share_full_range", 7, False, 40000, 200, False)


def case_fair_share_short_jobs():
    return fair_share("fair_share_short_jobs", 8, True, 40000, 200, False)


def case_fair_share_live_below_cap():
    return fair_share("fair_share_live_below_cap", 9, False, 160000, 60, True)


# =============================================================================
# Resets
# =============================================================================

def case_reset_quiesce_traffic():
    case = Case("reset_quiesce_traffic", 20)
    rng = case.rng
    for session in (0, 2):
        case.add_session(session)
        ref = smooth(rng, 128, 192, 8)
        for number in range(2):
            case.put_job(session, case.make_job(session, shifted(rng, ref, 4 - number, 3, 8), ref,
                                                avg_writeback=1, range_x=32, range_y=16))
    case.enable()
    case.ring(0)
    case.ring(2)
    case.emit("wait", 15000)

    # quiesce, wait for idle, then reset the block alone
    case.apbw(CTRL, 3)
    case.emit("poll", STATUS, 1, 1, 0x100000)
    case.emit("memidle")
    case.emit("resetapb", DURING, 0, ID, 0x4D4D4531, 0xFFFFFFFF, 0)

    # every register back at its reset value
    for addr, value in ((VERSION, 0x00010000), (CTRL, 0), (STATUS, 1), (OUT_MIN, 0x20),
                        (IRQ_STATUS, 0), (PERF_SB, 0)):
        case.apbr(addr, value)
    for session in (0, 2):
        for name, value in (("SCHED", 0x100), ("LIVE_CAP", 0x840), ("BW_RATE", 0),
                            ("BW_DEPTH", 0xFFFFF), ("OUT_LIMIT", 0x40), ("DESC_LO", 0),
                            ("RING_LOG2", 1), ("DOORBELL", 0), ("HEAD", 0), ("CPL_COUNT", 0),
                            ("COST", 0), ("STATUS", 0), ("IRQ_ENABLE", 0), ("IRQ_PENDING", 0)):
            case.apbr(reg(session, name), value)
    case.emit("irq", 0, 0)

    # a second block reset with the access in the first cycle after it
    case.emit("resetapb", 0, 1, OUT_MIN, 0x11, 0xFFFFFFFF, 0)
    case.apbr(OUT_MIN, 0x11)
    case.apbw(OUT_MIN, 0x20)

    # the jobs run again from ring slot 0
    for session in (0, 2):
        case.program(session)
    case.enable()
    case.ring(0)
    case.ring(2)
    case.wait_completions(0, 2)
    case.wait_completions(2, 2)
    for session in (0, 2):
        case.check_status(session, IDLE)
        case.expect_jobs(session, 0, 2)
    return case


def case_apb_first_cycle_after_reset():
    case = Case("apb_first_cycle_after_reset", 21)
    case.add_session(3)
    steps = [(WITH_MEMORY, 0, ID, 0x4D4D4531, 0xFFFFFFFF, 0),
             (WITH_MEMORY | DURING, 0, VERSION, 0x00010000, 0xFFFFFFFF, 0),
             (0, 0, STATUS, 1, 1, 0),
             (DURING, 0, reg(3, "STATUS"), IDLE, 0xF03, 0),
             (WITH_MEMORY, 1, CTRL, 2, 0, 0),
             (0, 1, OUT_MIN, 0x05, 0, 0),
             (DURING, 1, reg(3, "SCHED"), 0x31, 0, 0),
             (WITH_MEMORY, 0, 0x0800, 0, 0xFFFFFFFF, 1),
             (0, 1, ID, 0, 0, 1)]
    for mode, write, addr, data, mask, err in steps:
        case.emit("resetapb", mode, write, addr, data, mask, err)
        if write and not err:
            case.apbr(addr, data)
    case.apbr(reg(3, "RING_LOG2"), 1)
    return case


def case_session_reset_backpressure():
    case = Case("session_reset_backpressure", 22)
    rng = case.rng
    case.add_session(0)
    case.add_session(1)
    ref = smooth(rng, 128, 192, 8)
    src = shifted(rng, ref, -7, 4, 8)
    old = case.make_job(0, src, ref, range_x=32, range_y=16)
    case.put_job(0, old)
    other_ref = smooth(rng, 128, 128, 8)
    case.put_job(1, case.make_job(1, shifted(rng, other_ref, 3, 3, 8), other_ref))
    old_ring = case.sessions[0]

    # hold WREADY low from the first record write of session 0
    low, high = case.record_area(old)
    case.emit("watch", low, high)
    case.emit("holdw", 1)
    case.enable()
    case.ring(0)
    case.emit("waitwatch", 1, 0x200000)
    case.apbw(reg(0, "CMD"), CMD_RESET)
    case.check_status(0, RESETTING)
    case.apbw(reg(0, "DOORBELL"), 1, err=1)
    case.ring(1)
    case.emit("wait", 3000)
    case.check_status(0, RESETTING)

    # release, then nothing of the old job may land
    case.emit("holdw", 0)
    case.wait_state(0, IDLE)
    case.emit("fence", low, high)
    case.emit("fence", old_ring.cpl_base, old_ring.cpl_base + 32 * old_ring.entries - 1)
    case.expect_untouched(old_ring.cpl_base, 32)
    case.check_status(0, IDLE)
    case.apbr(reg(0, "HEAD"), 0)
    case.apbr(reg(0, "CPL_COUNT"), 0)
    case.apbr(reg(0, "IRQ_PENDING"), 0)

    # software moves the ring and reruns the search
    case.second_ring(0)
    case.put_job(0, case.make_job(0, src, ref, range_x=32, range_y=16))
    case.ring(0)
    case.wait_completions(0, 1)
    case.wait_completions(1, 1)
    case.expect_jobs(0, 0, 1)
    case.expect_jobs(1, 0, 1)
    return case


# =============================================================================
# Faults
# =============================================================================

def case_fault_on_next_job():
    case = Case("fault_on_next_job", 23)
    rng = case.rng
    ref = smooth(rng, 128, 192, 8)
    for session in (0, 1):
        case.add_session(session, sched=16 << 8)
    jobs = {}
    for session in (0, 1):
        jobs[session] = [case.make_job(session, shifted(rng, ref, 5 - 4 * n + session, 2, 8), ref)
                         for n in range(3)]
    jobs[1][1].ref_addr = UNMAPPED
    for session in (0, 1):
        for job in jobs[session]:
            case.put_job(session, job)
    case.emit("inject", jobs[0][1].src_addr, SLVERR)
    case.enable()
    case.ring(0)
    case.ring(1)
    for session, code in ((0, model.READ_ERROR), (1, model.WINDOW_FAULT)):
        case.wait_state(session, HALTED)
        case.wait_completions(session, 2)
        case.check_status(session, HALTED, code)
        case.apbr(reg(session, "IRQ_PENDING"), 2, 2)
        case.expect_flushed(session, 2, jobs[session][2], records=True)
    case.expect_jobs(0, 0, 1)
    case.expect_killed(0, 1, jobs[0][1], model.READ_ERROR)
    case.expect_jobs(1, 0, 2)
    return case


def case_bad_desc_after_valid():
    case = Case("bad_desc_after_valid", 24)
    rng = case.rng
    case.add_session(0)
    ref = smooth(rng, 64, 128, 8)
    corruptions = [("magic", 0x44), ("reserved", {12: 1}), ("width", 15), ("range_x", 65),
                   ("src_stride", None), ("search_en", 0)]
    for number, (field, value) in enumerate(corruptions):
        case.put_job(0, case.make_job(0, shifted(rng, ref, number - 2, 1, 8), ref, range_x=16,
                                      range_y=8))
        bad = case.make_job(0, ref, ref, range_x=16, range_y=8)
        if field == "src_stride":
            bad.src_stride += 16
        else:
            setattr(bad, field, value)
        case.put_job(0, bad)
    last = case.make_job(0, shifted(rng, ref, 1, 1, 8), ref, range_x=16, range_y=8)
    case.put_job(0, last)
    case.enable()
    case.ring(0)

    # each halt admits nothing past the bad descriptor until RESUME
    for number in range(len(corruptions)):
        done = 2 * number + 2
        case.wait_state(0, HALTED)
        case.wait_completions(0, done)
        case.apbr(reg(0, "HEAD"), done)
        case.check_status(0, HALTED, model.BAD_DESCRIPTOR)
        case.expect_jobs(0, done - 2, done)
        case.apbw(reg(0, "CMD"), CMD_RESUME)
    case.wait_completions(0, case.tails[0])
    case.wait_state(0, IDLE)
    case.expect_jobs(0, case.tails[0] - 1, case.tails[0])
    return case


def case_abort_between_quanta():
    case = Case("abort_between_quanta", 25)
    rng = case.rng
    frame = smooth(rng, 64, 256, 8)

    # admitted, never granted: grants are held off by ENABLE
    case.add_session(2)
    held = case.make_job(2, shifted(rng, frame, 2, 2, 8), frame)
    case.put_job(2, held)
    case.ring(2)
    case.emit("poll", reg(2, "HEAD"), 1, 0xFFFF, 0x10000)
    case.emit("wait", 200)
    case.apbw(reg(2, "CMD"), CMD_ABORT)
    case.wait_state(2, HALTED)
    case.check_status(2, HALTED, model.ABORTED)

    # one SB granted, then starved by its bandwidth bucket
    case.add_session(1)
    case.apbw(reg(1, "BW_RATE"), 1)
    case.apbw(reg(1, "BW_DEPTH"), 968 + 2016)
    case.apbw(reg(1, "CMD"), CMD_RESET)
    case.wait_state(1, IDLE)
    starved = case.make_job(1, shifted(rng, frame, -3, 1, 8), frame)
    case.put_job(1, starved)
    case.enable()
    case.wait_completions(2, 1)
    case.ring(1)
    case.emit("pollge", PERF_SB, 1, 0x100000)
    case.emit("wait", 3000)
    case.apbr(PERF_SB, 1)
    case.apbw(reg(1, "CMD"), CMD_ABORT)
    case.wait_state(1, HALTED)
    case.wait_completions(1, 1)
    case.check_status(1, HALTED, model.ABORTED)
    case.apbr(reg(1, "IRQ_PENDING"), 3, 3)

    # resumed with nothing left, both go idle
    for session in (1, 2):
        case.apbw(reg(session, "CMD"), CMD_RESUME)
        case.wait_state(session, IDLE)
        case.check_status(session, IDLE, model.ABORTED)
    case.expect.put(case.cpl_addr(2, 0), model.completion_image(model.ABORTED, 0, held.tag, 0))
    case.expect.put(case.cpl_addr(1, 0), model.completion_image(model.ABORTED, 1, starved.tag, 0))
    starved.cost = case.sessions[1].cost
    first = model.search_job(case.memory, starved)[0]
    case.expect.put(starved.record_addr, model.record_image(first[0], first[1], starved.tag,
                                                            *first[2:]))
    case.expect_untouched(starved.record_addr + model.RECORD_BYTES, model.RECORD_BYTES)
    return case


def case_fault_mid_quantum():
    case = Case("fault_mid_quantum", 26)
    rng = case.rng
    ref = smooth(rng, 128, 256, 8)
    jobs = {}
    for session in (0, 1, 2):
        case.add_session(session, sched=8 << 8)
        jobs[session] = case.make_job(session, shifted(rng, ref, 2 * session - 3, 3, 8), ref)
        case.put_job(session, jobs[session])
    more = case.make_job(1, shifted(rng, ref, 6, -2, 8), ref)
    case.put_job(1, more)

    # SLVERR on the third SB of session 0 and an abort of session 2 in its quantum
    case.emit("inject", jobs[0].src_addr + 128, SLVERR)
    case.enable()
    case.ring(0)
    case.ring(2)
    case.ring(1)
    case.emit("wait", 15000)
    case.apbw(reg(2, "CMD"), CMD_ABORT)
    case.wait_state(0, HALTED)
    case.wait_state(2, HALTED)
    case.wait_completions(0, 1)
    case.wait_completions(2, 1)
    case.wait_completions(1, 2)
    case.check_status(0, HALTED, model.READ_ERROR)
    case.check_status(2, HALTED, model.ABORTED)
    case.check_status(1, IDLE)
    case.expect_killed(0, 0, jobs[0], model.READ_ERROR)
    case.expect_killed(2, 0, jobs[2], model.ABORTED)
    case.expect_jobs(1, 0, 2)
    return case


def case_write_fault():
    case = Case("write_fault", 27)
    rng = case.rng
    ref = smooth(rng, 128, 128, 8)
    jobs = {}
    for session in (0, 1, 2):
        case.add_session(session)
        jobs[session] = [case.make_job(session, shifted(rng, ref, n - session, 2, 8), ref,
                                       avg_writeback=int(session == 2)) for n in range(3)]

    # SLVERR on a record, a record area in a read-only window, SLVERR on an averaged row
    case.emit("injectw", jobs[0][1].record_addr + model.RECORD_BYTES, SLVERR)
    outside = jobs[1][1]
    outside.record_addr = case.base(1) + FRAME_OFF + FRAME_SIZE - 2 * GUARD
    case.memory.write(outside.record_addr, bytes([model.POISON]) * model.RECORD_BYTES *
                      outside.sb_cols * outside.sb_rows)
    case.emit("injectw", jobs[2][1].src_avg_addr + jobs[2][1].avg_stride, SLVERR)
    for session in (0, 1, 2):
        for job in jobs[session]:
            case.put_job(session, job)
        case.ring(session)
    case.enable()
    for session, code in ((0, model.WRITE_ERROR), (1, model.WINDOW_FAULT),
                          (2, model.WRITE_ERROR)):
        case.wait_state(session, HALTED)
        case.wait_completions(session, 2)
        case.check_status(session, HALTED, code)
        case.expect_jobs(session, 0, 1)
        case.expect_code(session, 1, jobs[session][1], code)

        # Session 0's SB 0 was started before the failed record. Session 2's averaged rows
        # are not expected, because the specification sets no content for the averaged
        # plane of a faulted job.
        if session == 0:
            case.expect_faulted_records(session, jobs[session][1], started=1, failed={1})
        else:
            case.expect_faulted_records(session, jobs[session][1])
        case.expect_flushed(session, 2, jobs[session][2], records=True)

    # SLVERR on a record of a job that a session reset kills while the response is held
    case.add_session(3)
    small = smooth(rng, 64, 64, 8)
    held = case.make_job(3, shifted(rng, small, 2, 1, 8), small, range_x=16, range_y=8)
    case.put_job(3, held)
    case.emit("injectw", held.record_addr, SLVERR)
    case.emit("hold", 0, 2, held.record_addr, held.record_addr + 31, 0)
    case.ring(3)
    case.emit("holdwait", 0, 1, 0x40000)
    case.apbw(reg(3, "CMD"), CMD_RESET)
    case.emit("wait", 0x100)
    case.check_status(3, RESETTING)
    case.emit("release", 0)
    case.wait_state(3, IDLE)
    case.apbr(reg(3, "HEAD"), 0)
    case.apbr(reg(3, "CPL_COUNT"), 0)
    case.check_status(3, IDLE)
    case.expect_untouched(case.cpl_addr(3, 0), model.CPL_BYTES)
    case.expect_faulted_records(3, held)
    return case


def case_write_fault_mid_record():
    """SLVERR on beat 12 of SB 1's record and DECERR on beat 20 of SB 2's record, each in
    its own session, so that the faulted record is left partly written."""
    case = Case("write_fault_mid_record", 58)
    rng = case.rng
    ref = smooth(rng, 128, 192, 8)
    faults = {0: (1, 12, SLVERR), 1: (2, 20, DECERR)}
    jobs = {}
    for session, (sb_index, beat, resp) in faults.items():
        case.add_session(session)
        jobs[session] = [case.make_job(session, shifted(rng, ref, n + session, -1, 8), ref,
                                       range_x=16, range_y=8) for n in range(3)]
        case.emit("injectw", jobs[session][1].record_addr + model.RECORD_BYTES * sb_index
                  + 32 * beat, resp)
        for job in jobs[session]:
            case.put_job(session, job)
        case.ring(session)
    case.enable()
    for session in faults:
        case.wait_state(session, HALTED)
        case.wait_completions(session, 2)
        case.check_status(session, HALTED, model.WRITE_ERROR)
        case.expect_jobs(session, 0, 1)
        case.expect_code(session, 1, jobs[session][1], model.WRITE_ERROR)

        # records ahead of the faulted one were started before it, the later ones may be
        sb_index = faults[session][0]
        case.expect_faulted_records(session, jobs[session][1], started=sb_index,
                                    failed={sb_index})
        case.expect_flushed(session, 2, jobs[session][2], records=True)
    return case


def case_completion_write_fault():
    case = Case("completion_write_fault", 28)
    rng = case.rng
    ref = smooth(rng, 64, 128, 8)
    for session in (0, 1):
        case.add_session(session)
    jobs = {s: [case.make_job(s, shifted(rng, ref, 3 * n - s, 1, 8), ref, range_x=24, range_y=12)
                for n in range(2)] for s in (0, 1)}
    for session in (0, 1):
        for job in jobs[session]:
            case.put_job(session, job)

    # SLVERR on the first completion, and a completion ring in a read-only window
    case.emit("injectw", case.cpl_addr(0, 0), SLVERR)
    state = case.sessions[1]
    state.cpl_base = case.base(1) + FRAME_OFF + FRAME_SIZE - 2 * GUARD
    case.apbw(reg(1, "CPL_LO"), state.cpl_base & 0xFFFFFFE0)
    case.apbw(reg(1, "CPL_HI"), state.cpl_base >> 32)
    case.enable()
    case.ring_to(0, 1)
    case.ring_to(1, 1)
    for session, code in ((0, model.WRITE_ERROR), (1, model.WINDOW_FAULT)):
        case.wait_state(session, HALTED)
        case.wait_completions(session, 1)
        case.apbr(reg(session, "HEAD"), 1)
        case.check_status(session, HALTED, code)
        case.apbr(reg(session, "IRQ_PENDING"), 3, 3)
        jobs[session][0].cost = case.sessions[session].cost
        model.run_job(case.memory, case.expect, jobs[session][0], 0)

    # session 0 resumes and its next completion lands
    case.emit("clear", case.cpl_addr(0, 0), 1)
    case.apbw(reg(0, "CMD"), CMD_RESUME)
    case.ring_to(0, 2)
    case.wait_completions(0, 2)
    case.wait_state(0, IDLE)
    case.check_status(0, IDLE, model.WRITE_ERROR)
    case.expect_jobs(0, 1, 2)
    return case


def case_desc_fetch_fault():
    case = Case("desc_fetch_fault", 29)
    rng = case.rng
    ref = smooth(rng, 64, 128, 8)
    for session in (0, 1):
        case.add_session(session)
    jobs = {s: [case.make_job(s, shifted(rng, ref, 2 * n + s, -1, 8), ref, range_x=24,
                              range_y=12) for n in range(2)] for s in (0, 1)}
    for session in (0, 1):
        for job in jobs[session]:
            case.put_job(session, job)

    # SLVERR on the second descriptor, and a descriptor window holding only slot 0
    slot1 = case.sessions[0].desc_base + 64
    case.emit("inject", slot1, SLVERR)
    desc_base = case.sessions[1].desc_base
    case.emit("winreg", 1, 0, desc_base, desc_base + 63, 1, 0)
    case.emit("fence", desc_base + 64, desc_base + 127)
    case.enable()
    case.ring(0)
    case.ring(1)
    for session, code in ((0, model.READ_ERROR), (1, model.WINDOW_FAULT)):
        case.wait_state(session, HALTED)
        case.wait_completions(session, 1)
        case.apbr(reg(session, "HEAD"), 1)
        case.check_status(session, HALTED, code)
        case.expect_jobs(session, 0, 1)
    case.expect_untouched(case.cpl_addr(1, 1), 32)

    # the descriptor is fetched again after RESUME
    case.emit("clear", slot1, 0)
    case.apbw(reg(0, "CMD"), CMD_RESUME)
    case.wait_completions(0, 2)
    case.wait_state(0, IDLE)
    case.expect_jobs(0, 1, 2)

    # a window change needs a session reset
    case.apbw(reg(1, "CMD"), CMD_RESET)
    case.wait_state(1, IDLE)
    case.apbr(reg(1, "HEAD"), 0)
    case.check_status(1, IDLE)
    return case


# =============================================================================
# Scheduling
# =============================================================================

def case_slow_neighbour():
    case = Case("slow_neighbour", 30)
    rng = case.rng
    others, live, slow = (0, 1), 2, 3
    ref = smooth(rng, 128, 192, 8)
    for session in others + (live, slow):
        case.add_session(session)
    searches = 0
    for session in others:
        for number in range(3):
            job = case.make_job(session, shifted(rng, ref, number - session, 2, 8), ref)
            case.put_job(session, job)
            searches += job.sb_cols * job.sb_rows
    live_ref = smooth(rng, 64, 128, 8)
    case.put_job(live, case.make_job(live, shifted(rng, live_ref, 2, 2, 8), live_ref))
    searches += 2
    slow_job = case.make_job(slow, shifted(rng, ref, -4, 4, 8), ref)
    case.put_job(slow, slow_job)

    def run(timer, with_slow):
        for session in others:
            case.apbw(reg(session, "SCHED"), 4 << 8)
        case.apbw(reg(live, "SCHED"), 1 | 8 << 4)
        if with_slow:
            # lowest rate, one SB of bucket, lowest outstanding limit
            case.apbw(reg(slow, "SCHED"), 8 << 8)
            case.apbw(reg(slow, "BW_RATE"), 1)
            case.apbw(reg(slow, "BW_DEPTH"), 968 + 2016)
            case.apbw(reg(slow, "OUT_LIMIT"), 1)
            case.apbw(reg(slow, "CMD"), CMD_RESET)
            case.wait_state(slow, IDLE)
        case.enable()
        case.emit("tstart", timer)
        if with_slow:
            case.ring(slow)
        for session in others:
            case.ring(session)
        case.emit("wait", 20000)
        case.emit("live", live)
        case.ring(live)
        case.emit("livecheck", 40000, 0x100000)
        for session in others:
            case.wait_completions(session, 3)
        case.wait_completions(live, 1)
        case.emit("tstop", timer, searches)

    run(0, False)
    case.emit("reset")
    case.emit("reload")
    for session in others + (live, slow):
        case.program(session)
    run(1, True)
    case.emit("tcompare", 0, 1, 5)
    case.apbr(reg(slow, "CPL_COUNT"), 0)
    for session in others + (live,):
        case.expect_jobs(session, 0, case.tails[session])
    slow_job.cost = case.sessions[slow].cost
    first = model.search_job(case.memory, slow_job)[0]
    case.expect.put(slow_job.record_addr, model.record_image(first[0], first[1], slow_job.tag,
                                                             *first[2:]), optional=True)
    case.expect_untouched(slow_job.record_addr + model.RECORD_BYTES, model.RECORD_BYTES)
    case.expect_untouched(case.cpl_addr(slow, 0), 32)
    return case


def case_live_start_slow_pipeline():
    """Live starts behind the slowest load the specification allows: 10-bit full-range
    quanta of 8 SBs, reads at 400 cycles, heavy backpressure, and a neighbour at the lowest
    rate, bucket and outstanding limit (OUT_MIN left at its reset value)."""
    case = Case("live_start_slow_pipeline", 42)
    rng = case.rng
    others, slow, live = (0, 1, 2), 3, 4
    case.emit("latency", 400, 400, 100, 300)
    case.emit("stall", 50)
    for session in others:
        case.add_session(session, sched=8 << 8)
    case.add_session(slow, sched=8 << 8)
    case.apbw(reg(slow, "BW_RATE"), 1)
    case.apbw(reg(slow, "BW_DEPTH"), 968 + 2016)
    case.apbw(reg(slow, "OUT_LIMIT"), 1)
    case.add_session(live, sched=1 | 8 << 4)
    ref = smooth(rng, 128, 256, 10)
    src = shifted(rng, ref, 5, -4, 10)
    for session in others:
        for number in range(3):
            job = case.make_job(session, src, ref, bd10=1, family=1, lam=16)
            case.put_job(session, job)
            case.mark_sbs(session, job)
    slow_job = case.make_job(slow, src, ref, bd10=1, family=1, lam=16)
    case.put_job(slow, slow_job)
    case.mark_sbs(slow, slow_job)
    live_ref = smooth(rng, 64, 128, 10)
    before = 0
    for number in range(5):
        job = case.make_job(live, shifted(rng, live_ref, number - 2, 1, 10), live_ref, bd10=1,
                            lam=16)
        case.put_job(live, job)
        case.mark_sbs(live, job)
        case.pace_job(job, before)
        before += job.sb_cols * job.sb_rows
    for session in others + (slow,):
        case.ring(session)
    case.emit("cap", live, 0x40, 8)
    case.emit("clearstats")
    case.enable()
    case.emit("wait", 20000)
    case.emit("pace", live, 0, 45000)
    case.wait_completions(live, 5)
    case.emit("pacestop", LIVE_START_LIMIT, 1)
    for session in others:
        case.wait_completions(session, 3)
    for session in others + (live,):
        case.expect_jobs(session, 0, case.tails[session])
    slow_job.cost = case.sessions[slow].cost
    first = model.search_job(case.memory, slow_job)[0]
    case.expect.put(slow_job.record_addr, model.record_image(first[0], first[1], slow_job.tag,
                                                             *first[2:]), optional=True)
    return case


def case_live_rotation():
    case = Case("live_rotation", 31)
    rng = case.rng
    busy, quiet = 4, 9
    case.add_session(busy, sched=1 | 9 << 4, live_cap=0x101)
    case.add_session(quiet, sched=1 | 2 << 4, live_cap=0x101)
    wide = smooth(rng, 64, 512, 8)
    for number in range(3):
        case.put_job(busy, case.make_job(busy, shifted(rng, wide, number, 2, 8), wide))
    small = smooth(rng, 64, 64, 8)
    for number in range(2):
        case.put_job(quiet, case.make_job(quiet, shifted(rng, small, 2 - number, 3, 8), small))
    case.enable()
    case.ring(busy)
    case.emit("wait", 5000)
    case.ring_to(quiet, 1)
    case.wait_completions(quiet, 1)

    # both past their caps: the second job goes by rotation
    case.emit("live", quiet)
    case.ring_to(quiet, 2)
    case.emit("livecheck", 40000, 0x100000)
    case.wait_completions(quiet, 2)
    case.wait_completions(busy, 3)
    for session in (busy, quiet):
        case.expect_jobs(session, 0, case.tails[session])
    return case


def case_rate_change():
    """Sections 3.5 and 8: a live session's RATE and BW_DEPTH and a VoD session's WEIGHT
    written while all three sessions have work, each write placed after the next grant or
    quantum end of any session, so that it completes before, inside or after the decision
    of the next grant. The RATE is low enough for the bucket to hold the live session back,
    and the reference takes every value from the APB writes."""
    case = Case("rate_change", 70)
    rng = case.rng
    live, vod, other = 3, 5, 6
    case.add_session(live, sched=1 | 4 << 4, live_cap=0x280)
    case.add_session(vod, sched=1 << 8)
    case.add_session(other, sched=1 << 8)
    case.apbw(reg(live, "BW_RATE"), 0x0100)
    case.apbw(reg(live, "BW_DEPTH"), 3000)
    frame = smooth(rng, 64, 256, 8)
    for session, jobs in ((live, 4), (vod, 6), (other, 3)):
        for number in range(jobs):
            moved = shifted(rng, frame, number - 1, 1 + session % 3, 8)
            case.put_job(session, case.make_job(session, moved, frame, range_x=16,
                                                range_y=8, lam=16))
    case.enable()
    for session in (live, vod, other):
        case.ring(session)

    # Event 0 is a grant and 1 a quantum end of any session. The write starts after
    # the delay and completes 7 to 8 cycles later, where the next grant is offered
    # about 10 cycles after a quantum end.
    grant, end = 0, 1

    # WEIGHT writes that complete 1 or 2 cycles before the next grant, alternately
    # raising and lowering it
    for number in range(16):
        case.emit("quantumwait", end, 1 + number // 2 % 2, 0x100000)
        case.apbw(reg(vod, "SCHED"), (4 if number % 2 == 0 else 1) << 8)

    # Writes of both sessions at several points. The last write leaves the live
    # session unregulated, so that its last SBs do not wait for the bucket.
    writes = [(end, 0, vod, "SCHED", 6 << 8),
              (end, 2, live, "BW_RATE", 0x0040),
              (end, 4, vod, "SCHED", 1 << 8),
              (grant, 0, live, "BW_RATE", 0x0200),
              (end, 6, vod, "SCHED", 0),
              (grant, 300, live, "BW_RATE", 0),
              (end, 1, vod, "SCHED", 3 << 8),
              (end, 3, live, "BW_RATE", 0x0100),
              (end, 5, vod, "SCHED", 8 << 8),
              (grant, 2, live, "BW_DEPTH", 4000),
              (end, 0, live, "BW_RATE", 0x0080),
              (end, 8, vod, "SCHED", 2 << 8),
              (end, 7, live, "BW_RATE", 0x0400),
              (grant, 1, vod, "SCHED", 4 << 8),
              (end, 2, live, "BW_RATE", 0x0060),
              (end, 4, vod, "SCHED", 1 << 8),
              (end, 0, live, "BW_RATE", 0)]
    for event, delay, session, name, value in writes:
        case.emit("quantumwait", event, delay, 0x100000)
        case.apbw(reg(session, name), value)
    for session in (live, vod, other):
        case.wait_completions(session, case.tails[session])
        case.expect_jobs(session, 0, case.tails[session])
    return case


def case_cost_table_rewrite():
    case = Case("cost_table_rewrite", 32)
    rng = case.rng
    old_cost = [0, 6, 12, 20, 30, 44, 60, 80] + [90] * 8
    new_cost = [40, 0, 2, 4, 8, 16, 32, 64] + [99] * 8
    other_cost = [0, 1, 2, 3, 60, 70, 80, 90] + [95] * 8
    case.add_session(0, cost=old_cost, sched=1 << 8)
    case.add_session(1, cost=other_cost, sched=1 << 8)
    ref = smooth(rng, 128, 192, 8)
    src = shifted(rng, ref, 9, -5, 8)
    first = case.make_job(0, src, ref, lam=700)
    case.put_job(0, first)
    case.put_job(1, case.make_job(1, shifted(rng, ref, -6, 3, 8), ref, lam=700))
    case.enable()
    case.ring(1)
    case.ring(0)

    # rewrite the table while job 0 is in flight, then ring job 1
    case.emit("poll", reg(0, "HEAD"), 1, 0xFFFF, 0x10000)
    case.emit("wait", 4000)
    case.expect_jobs(0, 0, 1)
    first.cost = old_cost
    old_records = model.search_job(case.memory, first)
    case.set_cost(0, new_cost)
    case.apbr(reg(0, "CPL_COUNT"), 0, 0xFFFF)
    case.put_job(0, case.make_job(0, src, ref, lam=700))
    case.ring(0)
    case.wait_completions(0, 2)
    case.wait_completions(1, 1)
    case.expect_jobs(0, 1, 2)
    case.expect_jobs(1, 0, 1)
    first.cost = new_cost
    new_records = model.search_job(case.memory, first)
    if all(np.array_equal(a[2], b[2]) for a, b in zip(old_records, new_records)):
        raise RuntimeError("cost tables give the same vectors")
    return case


def case_job_overlap_latency():
    case = Case("job_overlap_latency", 33)
    rng = case.rng
    case.emit("latency", 400, 400, 100, 300)
    case.emit("stall", 50)
    for session in (0, 1):
        case.add_session(session)
        ref = smooth(rng, 64, 128, 8)
        for number in range(3):
            case.put_job(session, case.make_job(session, shifted(rng, ref, number, session, 8),
                                                ref, range_x=24, range_y=12))
    case.enable()
    case.ring(0)
    case.ring(1)
    for session in (0, 1):
        case.wait_completions(session, 3)
        case.wait_state(session, IDLE)
        case.expect_jobs(session, 0, 3)
    case.apbr(STATUS, 1, 1)
    return case


def case_abort_during_other_sb():
    """ABORT of one session swept over two SB periods of another session, whose SBs pass the
    interpolator between the aborted session's SBs. Each step rings a job of both sessions
    and aborts after the first record of the other session's job."""
    case = Case("abort_during_other_sb", 40)
    rng = case.rng
    victim, aborted = 0, 1
    steps, step = 16, 400
    for session in (victim, aborted):
        case.add_session(session, ring_log2=5, sched=1 << 8)
    ref = smooth(rng, 128, 256, 8)
    other = smooth(rng, 128, 256, 8)
    case.enable()
    for number in range(steps):
        job = case.make_job(victim, shifted(rng, ref, 3 - number % 7, 2, 8), ref, lam=16,
                            family=number % 4)
        case.put_job(victim, job)
        killed = case.make_job(aborted, shifted(rng, other, -2, number % 3, 8), other, lam=16)
        case.put_job(aborted, killed)
        low, high = case.record_area(job)
        case.emit("watch", low, high)
        case.ring(victim)
        case.ring(aborted)
        case.emit("waitwatch", 1, 0x100000)
        case.emit("wait", 2000 + step * number)
        case.apbw(reg(aborted, "CMD"), CMD_ABORT)
        case.wait_state(aborted, HALTED)
        case.wait_completions(aborted, number + 1)
        case.check_status(aborted, HALTED, model.ABORTED)
        case.apbw(reg(aborted, "CMD"), CMD_RESUME)
        case.wait_state(aborted, IDLE)
        case.expect_killed(aborted, number, killed, model.ABORTED)
    case.wait_completions(victim, steps)
    case.check_status(victim, IDLE)
    case.expect_jobs(victim, 0, steps)
    return case


def case_irq_sessions():
    """Several sessions complete and fault together. Each line follows only its own
    enabled causes and pending bits clear by writing one."""
    case = Case("irq_sessions", 41)
    rng = case.rng
    sessions = range(6)
    enables = [1, 2, 3, 0, 3, 2]
    for session in sessions:
        case.add_session(session)
        case.apbw(reg(session, "IRQ_ENABLE"), enables[session])
    ref = smooth(rng, 64, 64, 8)

    def job(session, number):
        return case.make_job(session, shifted(rng, ref, number - session, 1, 8), ref,
                             range_x=16, range_y=8)

    # 0 completes, 1 and 3 hit a bad descriptor, 2 takes SLVERR, 4 has no work, 5 completes
    plan = {0: [job(0, 0), job(0, 1)], 1: [job(1, 0), job(1, 1)], 2: [job(2, 0)],
            3: [job(3, 0), job(3, 1)], 5: [job(5, 0), job(5, 1)]}
    plan[1][1].magic = 0x44
    plan[3][1].magic = 0x44
    case.emit("inject", plan[2][0].src_addr, SLVERR)
    for session, jobs in plan.items():
        for item in jobs:
            case.put_job(session, item)
    case.emit("irqallow", 0x07, 0)
    case.enable()
    for session in plan:
        case.ring(session)
    for session, count, state, code in ((0, 2, IDLE, 0), (1, 2, HALTED, model.BAD_DESCRIPTOR),
                                        (2, 1, HALTED, model.READ_ERROR),
                                        (3, 2, HALTED, model.BAD_DESCRIPTOR), (5, 2, IDLE, 0)):
        case.wait_completions(session, count)
        case.wait_state(session, state)
        case.check_status(session, state, code)
    for session, pending in enumerate([1, 3, 3, 3, 0, 1]):
        case.apbr(reg(session, "IRQ_PENDING"), pending, 3)
        case.emit("irq", session, int(pending & enables[session] != 0))
    case.apbr(IRQ_STATUS, 0x07)

    # more traffic on 5 while lines 0 to 2 stay up and 3 to 5 stay down
    case.emit("irqallow", 0x07, 0x07)
    more = job(5, 2)
    case.put_job(5, more)
    case.ring(5)
    case.wait_completions(5, 3)
    case.apbr(reg(5, "IRQ_PENDING"), 1, 3)
    case.expect_jobs(5, 0, 3)

    # write one clears, write zero leaves the bit, a disabled cause keeps the line low
    steps = [(0, "IRQ_PENDING", 2, 1, 1), (0, "IRQ_PENDING", 1, 0, 0),
             (1, "IRQ_PENDING", 0, 3, 1), (1, "IRQ_PENDING", 1, 2, 1),
             (1, "IRQ_PENDING", 2, 0, 0), (2, "IRQ_PENDING", 1, 2, 1),
             (2, "IRQ_PENDING", 2, 0, 0), (3, "IRQ_ENABLE", 2, 3, 1),
             (3, "IRQ_ENABLE", 0, 3, 0), (3, "IRQ_PENDING", 3, 0, 0),
             (5, "IRQ_ENABLE", 1, 1, 1), (5, "IRQ_PENDING", 1, 0, 0)]
    up = 0x07
    for session, name, value, pending, line in steps:
        case.emit("irqallow", up | 1 << session, up & ~(1 << session))
        case.apbw(reg(session, name), value)
        case.emit("irq", session, line)
        case.apbr(reg(session, "IRQ_PENDING"), pending, 3)
        up = up | 1 << session if line else up & ~(1 << session)
        case.emit("irqallow", up, up)
    case.apbr(IRQ_STATUS, 0)
    case.apbr(reg(4, "IRQ_PENDING"), 0, 3)
    case.expect_jobs(0, 0, 2)
    case.expect_jobs(1, 0, 2)
    case.expect_killed(2, 0, plan[2][0], model.READ_ERROR)
    case.expect_jobs(3, 0, 2)
    case.expect_no_records(plan[1][1])
    case.expect_no_records(plan[3][1])
    return case


# =============================================================================
# Search corners
# =============================================================================

def case_small_frames_back_to_back():
    case = Case("small_frames_back_to_back", 34)
    rng = case.rng
    case.add_session(0)
    for height, width in ((64, 64), (64, 256)):
        refs = [smooth(rng, height, width, 8) for _ in range(3)]
        src = shifted(rng, refs[1], 3, -2, 8)
        for number, ref in enumerate(refs):
            case.put_job(0, case.make_job(0, src, ref, family=number, range_x=32, range_y=16))
    case.enable()
    case.ring(0)
    case.wait_completions(0, case.tails[0])
    case.expect_jobs(0, 0, case.tails[0])
    return case


def case_avg_then_search():
    case = Case("avg_then_search", 35)
    rng = case.rng
    case.emit("latency", 100, 400, 200, 600)
    case.add_session(0, read_back=1)
    for height, width, search in ((64, 64, 1), (64, 128, 0)):
        plane = smooth(rng, height, width, 8)
        other = smooth(rng, height, width, 8)
        writer = case.make_job(0, plane, other, avg_writeback=1, search_en=search)
        reader = case.make_job(0, shifted(rng, plane, 11, 6, 8), plane)
        reader.ref_avg_addr = writer.src_avg_addr
        case.put_job(0, writer)
        index = case.put_job(0, reader)

        # the model searches against the plane that the writer leaves in memory
        later = copy.deepcopy(case.memory)
        model.write_plane(later, writer.src_avg_addr, writer.avg_stride,
                          model.average_plane(plane), 0)
        case.expect_jobs(0, index - 1, index)
        model.run_session(later, case.expect, case.sessions[0], index, index + 1)
        reader.cost = case.sessions[0].cost
        if all(np.array_equal(a[2], b[2]) for a, b in
               zip(model.search_job(case.memory, reader), model.search_job(later, reader))):
            raise RuntimeError("averaged reference does not change the search")
    case.enable()
    case.ring(0)
    case.wait_completions(0, case.tails[0])
    return case


def narrow_frame(width, seed):
    case = Case("narrow_frame_w%d" % width, seed)
    rng = case.rng
    case.add_session(0, sched=1 << 8)
    case.add_session(1, sched=1 << 8)
    height = 256 if width == 48 else 320
    tall = smooth(rng, height, width, 8)
    tall10 = smooth(rng, 192, width, 10)
    case.put_job(0, case.make_job(0, shifted(rng, tall, -5, 22, 8), tall, lam=24))
    case.put_job(0, case.make_job(0, shifted(rng, tall10, 7, -20, 10), tall10, bd10=1, family=1,
                                  lam=24))
    case.enable()
    case.ring(0)
    case.wait_completions(0, 2)

    # the same shape interleaved SB by SB with another session
    case.put_job(0, case.make_job(0, shifted(rng, tall, 3, 27, 8), tall, lam=24))
    square = smooth(rng, 128, 128, 8)
    case.put_job(1, case.make_job(1, shifted(rng, square, -9, 4, 8), square, lam=24))
    case.ring(0)
    case.ring(1)
    case.wait_completions(0, 3)
    case.wait_completions(1, 1)
    case.expect_jobs(0, 0, 3)
    case.expect_jobs(1, 0, 1)
    return case


def case_narrow_frame_w48():
    return narrow_frame(48, 36)


def case_narrow_frame_w64():
    return narrow_frame(64, 37)


def case_edge_vectors():
    case = Case("edge_vectors", 38)
    rng = case.rng
    case.add_session(0)
    ref = smooth(rng, 80, 128, 8)
    for dx, dy in ((60, 31), (-60, -31), (63, -32), (-64, 32)):
        case.put_job(0, case.make_job(0, shifted(rng, ref, dx, dy, 8), ref, lam=4))
    ref10 = smooth(rng, 72, 96, 10)
    case.put_job(0, case.make_job(0, shifted(rng, ref10, -50, 25, 10), ref10, bd10=1, family=1,
                                  lam=4))
    tiny = smooth(rng, 16, 16, 8)
    case.put_job(0, case.make_job(0, shifted(rng, tiny, 12, -9, 8), tiny, family=2))
    case.enable()
    case.ring(0)
    case.wait_completions(0, case.tails[0])
    case.expect_jobs(0, 0, case.tails[0])
    return case


# =============================================================================
# Refinement centers
# =============================================================================

def moved_block(ref, x0, y0, size, dx, dy):
    """size x size block of ref at (x0 + dx, y0 + dy), edges replicated."""
    height, width = ref.shape
    rows = np.clip(y0 + dy + np.arange(size), 0, height - 1)
    cols = np.clip(x0 + dx + np.arange(size), 0, width - 1)
    return ref[rows][:, cols]


class CenterWalk:
    """The model's centers of one job, SB by SB in raster order."""

    def __init__(self, job, src, ref):
        self.job, self.src, self.ref = job, src, ref
        self.avg_ref = model.average_plane(ref)
        self.line = {}

    def centers(self, sb_x, sb_y):
        left = self.line.get((sb_x - 1, sb_y), (0, 0))
        above = self.line.get((sb_x, sb_y - 1), (0, 0))
        avg_src = model.average_plane(self.src)
        search = model.SuperblockSearch(self.job, self.src, self.ref, sb_x, sb_y)
        coarse = model.coarse_candidates(self.job, avg_src, self.avg_ref, sb_x, sb_y)
        return model.refinement_centers(search, coarse, left, above)

    def advance(self, sb_x, sb_y):
        left = self.line.get((sb_x - 1, sb_y), (0, 0))
        above = self.line.get((sb_x, sb_y - 1), (0, 0))
        *_, integer_64 = model.search_superblock(
            self.job, self.src, self.ref, model.average_plane(self.src), self.avg_ref,
            sb_x, sb_y, left, above)
        self.line[(sb_x, sb_y)] = integer_64

    def walk(self):
        out = {}
        for sb_y in range(self.job.sb_rows):
            for sb_x in range(self.job.sb_cols):
                out[(sb_x, sb_y)] = self.centers(sb_x, sb_y)
                self.advance(sb_x, sb_y)
        return out


def quadrant_source(rng, case, session, ref, bd, reach, **fields):
    """A job whose every 32x32 quadrant moves by its own vector of up to reach pel.

    The vectors of each SB are drawn again until the model's four Bq differ from
    A and from each other.
    """
    height, width = ref.shape
    src = np.zeros_like(ref)
    job = model.Job(search_en=1, width=width, height=height, bd10=int(bd == 10), **fields)
    job.cost = case.sessions[session].cost
    walk = CenterWalk(job, src, ref)
    for sb_y in range(job.sb_rows):
        for sb_x in range(job.sb_cols):
            for _ in range(200):
                shifts = [tuple(int(v) for v in rng.integers(-reach, reach + 1, size=2))
                          for _ in range(4)]
                if min(max(abs(a[0] - b[0]), abs(a[1] - b[1]))
                       for n, a in enumerate(shifts) for b in shifts[n + 1:]) < 9:
                    continue
                for quad, (dx, dy) in enumerate(shifts):
                    x0, y0 = 64 * sb_x + 32 * (quad & 1), 64 * sb_y + 32 * (quad >> 1)
                    block = moved_block(ref, x0, y0, 32, dx, dy)
                    block = block + rng.integers(-2, 3, size=block.shape)
                    src[y0:y0 + 32, x0:x0 + 32] = np.clip(block, 0, (1 << bd) - 1)
                center_a, centers_b = walk.centers(sb_x, sb_y)
                if center_a not in centers_b and len(set(centers_b)) == 4:
                    break
            else:
                raise RuntimeError("no quadrant motion with four distinct Bq at SB (%d,%d)"
                                   % (sb_x, sb_y))
            walk.advance(sb_x, sb_y)
    return case.make_job(session, src, ref, bd10=int(bd == 10), **fields)


def case_quad_motion():
    """Each 32x32 quadrant of every SB moves by its own vector of up to 20 pel."""
    case = Case("quad_motion", 40)
    rng = case.rng
    case.add_session(0)
    ref = smooth(rng, 128, 192, 8, cell=4)
    case.put_job(0, quadrant_source(rng, case, 0, ref, 8, 20, family=0, range_x=32,
                                    range_y=24, lam=24))
    ref10 = smooth(rng, 128, 128, 10, cell=4)
    case.put_job(0, quadrant_source(rng, case, 0, ref10, 10, 20, family=1, range_x=24,
                                    range_y=20, lam=24))
    case.enable()
    case.ring(0)
    case.wait_completions(0, case.tails[0])
    case.expect_jobs(0, 0, case.tails[0])
    return case


def case_quad_motion_interleaved():
    """Two sessions with quadrant motion, interleaved SB by SB."""
    case = Case("quad_motion_interleaved", 45)
    rng = case.rng
    case.add_session(0, sched=1 << 8)
    case.add_session(1, sched=1 << 8)
    ref = smooth(rng, 128, 192, 8, cell=4)
    case.put_job(0, quadrant_source(rng, case, 0, ref, 8, 20, family=2, range_x=28,
                                    range_y=20, lam=16))
    ref10 = smooth(rng, 128, 192, 10, cell=4)
    case.put_job(1, quadrant_source(rng, case, 1, ref10, 10, 16, family=3, range_x=20,
                                    range_y=16, lam=16, quarter_stop=1))
    case.enable()
    case.ring(0)
    case.ring(1)
    case.wait_completions(0, 1)
    case.wait_completions(1, 1)
    case.expect_jobs(0, 0, 1)
    case.expect_jobs(1, 0, 1)
    return case


def center_stats(case, session, job, src, ref):
    """SBs whose Bq all equal A, and SBs whose four Bq are one vector."""
    job.cost = case.sessions[session].cost
    centers = CenterWalk(job, src, ref).walk().values()
    same_as_a = sum(all(b == a for b in bs) for a, bs in centers)
    shared = sum(len(set(bs)) == 1 for _, bs in centers)
    return same_as_a, shared


def case_uniform_motion():
    """The whole frame moves by one vector, so the candidates repeat."""
    case = Case("uniform_motion", 41)
    rng = case.rng
    case.add_session(0)
    same_as_a = shared = 0
    ref = smooth(rng, 128, 192, 8)
    for (dx, dy), family, range_x, range_y in (((13, -7), 3, 32, 16), ((0, 0), 3, 16, 8),
                                                ((2, 1), 0, 3, 3)):
        src = shifted(rng, ref, dx, dy, 8)
        job = case.make_job(0, src, ref, family=family, range_x=range_x, range_y=range_y,
                            lam=32)
        case.put_job(0, job)
        stats = center_stats(case, 0, job, src, ref)
        same_as_a, shared = same_as_a + stats[0], shared + stats[1]
    ref10 = smooth(rng, 128, 128, 10)
    src10 = shifted(rng, ref10, -9, 5, 10)
    job = case.make_job(0, src10, ref10, bd10=1, family=2, range_x=24, range_y=12, lam=32)
    case.put_job(0, job)
    stats = center_stats(case, 0, job, src10, ref10)
    same_as_a, shared = same_as_a + stats[0], shared + stats[1]
    if not same_as_a or shared <= same_as_a:
        raise RuntimeError("uniform motion: %d SBs with Bq = A, %d with one shared Bq"
                           % (same_as_a, shared))
    case.enable()
    case.ring(0)
    case.wait_completions(0, case.tails[0])
    case.expect_jobs(0, 0, case.tails[0])
    return case


def edge_source(rng, ref, bd, shifts):
    """Quadrant q of every SB moved by shifts[q], edges replicated."""
    height, width = ref.shape
    src = np.zeros_like(ref)
    for y0 in range(0, height, 32):
        for x0 in range(0, width, 32):
            dx, dy = shifts[(y0 % 64) // 32 * 2 + (x0 % 64) // 32]
            block = moved_block(ref, x0, y0, 32, dx, dy)[:height - y0, :width - x0]
            src[y0:y0 + 32, x0:x0 + 32] = block
    noise = rng.integers(-2, 3, size=src.shape)
    return np.clip(src + noise, 0, (1 << bd) - 1)


def case_range_limit_edges():
    """Quadrant centers at the range limits, partial SBs at the right and bottom edges."""
    case = Case("range_limit_edges", 42)
    rng = case.rng
    case.add_session(0)
    near = 0
    plan = [(8, 200, 136, 1, 26, 14, [(25, 13), (-26, -14), (-23, 12), (30, -17)]),
            (10, 150, 90, 0, 20, 9, [(-20, 9), (19, -8), (22, 0), (-18, -11)]),
            (8, 100, 70, 2, 6, 5, [(6, 5), (-6, -5), (7, 0), (0, -6)])]
    for bd, width, height, family, range_x, range_y, shifts in plan:
        ref = smooth(rng, height, width, bd, cell=4)
        src = edge_source(rng, ref, bd, shifts)
        job = case.make_job(0, src, ref, bd10=int(bd == 10), family=family, range_x=range_x,
                            range_y=range_y, lam=16)
        case.put_job(0, job)
        job.cost = case.sessions[0].cost
        for center_a, centers_b in CenterWalk(job, src, ref).walk().values():
            near += sum(abs(x) > range_x - 4 or abs(y) > range_y - 4
                        for x, y in [center_a] + centers_b)
    if near < 8:
        raise RuntimeError("range limits: only %d centers within 4 of the limit" % near)
    case.enable()
    case.ring(0)
    case.wait_completions(0, case.tails[0])
    case.expect_jobs(0, 0, case.tails[0])
    return case


def case_small_range_quarter_stop():
    """Ranges below 4 pel, where coarse search has a single offset, and quarter stop."""
    case = Case("small_range_quarter_stop", 43)
    rng = case.rng
    case.add_session(0)
    ref = smooth(rng, 96, 128, 8, cell=4)
    ref10 = smooth(rng, 80, 136, 10, cell=4)
    plan = [(ref, 8, 3, 2, 3, [(2, 1), (-3, -2), (1, -2), (-1, 2)]),
            (ref, 8, 3, 0, 0, [(1, 1), (0, 0), (-1, 0), (0, 1)]),
            (ref10, 10, 2, 12, 3, [(9, 2), (-11, -3), (4, 1), (-2, 3)]),
            (ref10, 10, 3, 3, 14, [(3, -10), (-2, 13), (1, 6), (-3, 0)])]
    for frame, bd, family, range_x, range_y, shifts in plan:
        src = edge_source(rng, frame, bd, shifts)
        case.put_job(0, case.make_job(0, src, frame, bd10=int(bd == 10), family=family,
                                      range_x=range_x, range_y=range_y, lam=16,
                                      quarter_stop=1))
    case.enable()
    case.ring(0)
    case.wait_completions(0, case.tails[0])
    case.expect_jobs(0, 0, case.tails[0])
    return case


def case_quad_ties():
    """Periodic and flat quadrants, where many offsets tie on QSAD and on J."""
    case = Case("quad_ties", 44)
    rng = case.rng
    case.add_session(0)
    for bd, height, width, family in ((8, 96, 192, 0), (10, 192, 96, 1)):
        top = (1 << bd) - 1
        y, x = np.mgrid[0:height, 0:width]
        kind = (x // 64 + y // 64) % 3
        periodic = rng.integers(0, top + 1, size=(2, 3))[(y // 4) % 2, (x // 4) % 3]
        ref = np.where(kind == 0, periodic,
                       np.where(kind == 1, top // 3, smooth(rng, height, width, bd)))
        src = shifted(rng, ref, 8, -4, bd, noise=0)
        for lam in (0, 64):
            case.put_job(0, case.make_job(0, src, ref, bd10=int(bd == 10), family=family,
                                          range_x=20, range_y=12, lam=lam))
    case.enable()
    case.ring(0)
    case.wait_completions(0, case.tails[0])
    case.expect_jobs(0, 0, case.tails[0])
    return case


# =============================================================================
# Faults across a RESUME
# =============================================================================

def trailing_fault_job(case, session, rng):
    """One SB of averaged writeback whose every source row takes SLVERR. Rows 1 to 63 are
    held by the slave until the trigger. Returns the job and the held range."""
    frame = smooth(rng, 64, 64, 8)
    job = case.make_job(session, frame, frame, search_en=0, avg_writeback=1)
    for row in range(job.height):
        case.emit("inject", job.src_addr + row * job.src_stride, SLVERR)
    return job, (job.src_addr + job.src_stride, job.src_addr + job.height * job.src_stride - 1)


def plane_range(addr, stride, height):
    return addr, addr + stride * height - 1


def case_fault_after_resume():
    """Job k takes SLVERR on its first source row while the slave holds its other rows.
    The session is resumed at once, and job k + 1 is rung, fetched and granted. The held
    rows of job k return, all with SLVERR, together with job k + 1's first read of the
    plane that fails for it: its source plane outside the windows, SLVERR on its first
    source row, its reference plane outside the windows, or no failure at all."""
    case = Case("fault_after_resume", 46)
    rng = case.rng
    session = 0
    case.add_session(session, ring_log2=4)
    case.apbw(reg(session, "OUT_LIMIT"), 0x7F)
    case.enable()
    ref = smooth(rng, 64, 128, 8)
    rounds = [("source_window", model.WINDOW_FAULT), ("source_slverr", model.READ_ERROR),
              ("reference_window", model.WINDOW_FAULT), ("healthy", model.OK)]
    for number, (kind, code) in enumerate(rounds):
        lead, held = trailing_fault_job(case, session, rng)
        lead_index = case.put_job(session, lead)
        follower = case.make_job(session, shifted(rng, ref, number - 2, 1, 8), ref, range_x=16,
                                 range_y=8, lam=16)
        source = plane_range(follower.src_addr, follower.src_stride, follower.height)
        if kind == "source_window":
            follower.src_addr = UNMAPPED
            trigger = plane_range(follower.ref_addr, follower.ref_stride, follower.height)
        elif kind == "source_slverr":
            case.emit("inject", follower.src_addr, SLVERR)
            trigger = (follower.src_addr, follower.src_addr + 63)
        else:
            if kind == "reference_window":
                follower.ref_addr = UNMAPPED
            trigger = source

        # job k halts on its first row, with the others held
        case.emit("holdr", held[0], held[1], trigger[0], trigger[1], 40000)
        case.ring(session)
        case.wait_state(session, HALTED, timeout=0x40000)

        # resume at once and ring job k + 1
        follower_index = case.put_job(session, follower)
        case.ring(session)
        case.apbw(reg(session, "CMD"), CMD_RESUME)
        case.wait_completions(session, follower_index + 1, timeout=0x40000)

        # job k searches nothing, so it starts no record
        case.expect.put(case.cpl_addr(session, lead_index),
                        model.completion_image(model.READ_ERROR, 0, lead.tag, lead_index))
        case.expect_untouched(lead.record_addr, model.RECORD_BYTES)
        if code == model.OK:
            case.wait_state(session, IDLE, timeout=0x40000)
            case.check_status(session, IDLE, model.READ_ERROR)
            case.expect_jobs(session, follower_index, follower_index + 1)
        else:
            case.check_status(session, HALTED, code)
            case.apbr(reg(session, "IRQ_PENDING"), 2, 2)
            case.expect_killed(session, follower_index, follower, code)
            case.apbw(reg(session, "CMD"), CMD_RESUME)
            case.wait_state(session, IDLE, timeout=0x40000)
    return case


def case_write_fault_after_resume():
    """Job k's first SB record write is issued and its SLVERR response held by the slave
    when job k is aborted. The session is resumed, job k + 1 is rung and fetched, and the
    held response returns with job k + 1's first source read, which fails in the first
    round and succeeds in the second."""
    case = Case("write_fault_after_resume", 50)
    rng = case.rng
    session = 0
    case.add_session(session, ring_log2=4)
    case.enable()
    ref = smooth(rng, 64, 128, 8)
    for number, code in enumerate((model.READ_ERROR, model.OK)):
        lead = case.make_job(session, shifted(rng, ref, 2 - number, 1, 8), ref, range_x=16,
                             range_y=8, lam=16)
        lead_index = case.put_job(session, lead)
        records = case.record_area(lead)
        case.emit("injectw", lead.record_addr, SLVERR)
        follower = case.make_job(session, shifted(rng, ref, number - 3, 2, 8), ref,
                                 range_x=16, range_y=8, lam=16)
        source = plane_range(follower.src_addr, follower.src_stride, follower.height)
        if code != model.OK:
            case.emit("inject", follower.src_addr, SLVERR)

        # job k aborted with its first record write issued and its response held
        case.emit("holdr", records[0], records[1], source[0], source[0] + 63, 60000)
        case.emit("watch", *records)
        case.ring(session)
        case.emit("waitwatch", 1, 0x20000)
        case.apbw(reg(session, "CMD"), CMD_ABORT)
        case.wait_state(session, HALTED, timeout=0x20000)

        # resume at once and ring job k + 1
        follower_index = case.put_job(session, follower)
        case.ring(session)
        case.apbw(reg(session, "CMD"), CMD_RESUME)
        case.wait_completions(session, follower_index + 1, timeout=0x40000)
        case.expect_code(session, lead_index, lead, model.ABORTED)
        case.expect_faulted_records(session, lead, failed={0})
        if code == model.OK:
            case.wait_state(session, IDLE, timeout=0x40000)
            case.check_status(session, IDLE, model.ABORTED)
            case.expect_jobs(session, follower_index, follower_index + 1)
        else:
            case.check_status(session, HALTED, code)
            case.expect_killed(session, follower_index, follower, code)
            case.apbw(reg(session, "CMD"), CMD_RESUME)
            case.wait_state(session, IDLE, timeout=0x40000)
    return case


# =============================================================================
# Late faults of killed jobs
# =============================================================================

def expect_codes(case, session, kills, jobs):
    """Expected completions of a session's jobs from the kill rules of the model."""
    for index, job in jobs.items():
        code = kills.code(index)
        if code == model.OK:
            case.expect_jobs(session, index, index + 1)
        else:
            case.expect_killed(session, index, job, code)


def killed_batch(case, session, rng, ref, count=4):
    """Jobs of one SB of 64 x 16. The first and the third take SLVERR on their first source
    row, which the slave holds until hold 0 and hold 1 are released."""
    jobs = {}
    for number in range(count):
        src = shifted(rng, ref, 3 - 2 * number, 1, 8)
        job = case.make_job(session, src, ref, range_x=16, range_y=8, lam=16)
        jobs[case.put_job(session, job)] = job
    for hold, number in enumerate((0, 2)):
        row = list(jobs.values())[number].src_addr
        case.emit("inject", row, SLVERR)
        case.emit("hold", hold, 1, row, row + 63, 0)
    return jobs


def kill_batch(case, session, kills, jobs):
    """Ring the batch, let the third job's read be caught and every job be admitted, then
    release the first job's fault."""
    indices = sorted(jobs)
    case.ring(session)
    case.emit("holdwait", 1, 1, 0x20000)
    case.emit("pollge", reg(session, "HEAD"), indices[-1] + 1, 0x20000)
    for index in indices:
        kills.admit(index)
    case.emit("release", 0)
    kills.fault(indices[0], model.READ_ERROR)
    case.wait_state(session, HALTED, timeout=0x20000)
    case.check_status(session, HALTED, model.READ_ERROR)
    case.emit("held", 1, 1)


def case_late_fault_killed_job():
    """Jobs k to k + 3 are killed by a read fault of job k while a read of job k + 2 is held
    by the slave. After RESUME job k + 4 runs and job k + 5 takes a read fault, which kills
    jobs that do not include k to k + 3. The held read of job k + 2 then returns SLVERR
    before its completion is issued. It belongs to a killed job, so it changes nothing
    (sections 7.5 and 9.2, R11): job k + 4 completes with exact records."""
    case = Case("late_fault_killed_job", 51)
    rng = case.rng
    session = 3
    case.add_session(session, ring_log2=4)
    case.enable()
    ref = smooth(rng, 16, 64, 8)
    kills = model.SessionKills()

    # two healthy jobs first, so the killed ones sit in the middle of the ring
    jobs = {}
    for number in range(2):
        job = case.make_job(session, shifted(rng, ref, number + 1, -1, 8), ref, range_x=16,
                            range_y=8, lam=16)
        jobs[case.put_job(session, job)] = job
        kills.admit(number)
    case.ring(session)
    case.wait_completions(session, 2, timeout=0x20000)

    # jobs k to k + 3 killed, with job k + 2's read held
    batch = killed_batch(case, session, rng, ref)
    jobs.update(batch)
    kill_batch(case, session, kills, batch)

    # job k + 4 healthy, job k + 5 faults on its first source row
    healthy = case.make_job(session, shifted(rng, ref, -2, 1, 8), ref, range_x=16, range_y=8,
                            lam=16)
    healthy_index = case.put_job(session, healthy)
    failing = case.make_job(session, shifted(rng, ref, 2, 2, 8), ref, range_x=16, range_y=8,
                            lam=16)
    failing_index = case.put_job(session, failing)
    jobs.update({healthy_index: healthy, failing_index: failing})
    case.emit("inject", failing.src_addr, SLVERR)
    case.ring(session)
    case.apbw(reg(session, "CMD"), CMD_RESUME)
    kills.resume()
    kills.admit(healthy_index)
    kills.admit(failing_index)
    kills.fault(failing_index, model.READ_ERROR)
    case.wait_state(session, HALTED, timeout=0x20000)
    case.emit("pollge", reg(session, "HEAD"), failing_index + 1, 0x100)

    # the killed job's read returns SLVERR before its completion is issued
    case.emit("held", 1, 1)
    case.emit("apbshow", reg(session, "CPL_COUNT"))
    case.emit("release", 1)
    kills.fault(sorted(batch)[2], model.READ_ERROR)
    case.wait_completions(session, failing_index + 1, timeout=0x40000)
    case.check_status(session, HALTED, kills.error)
    case.apbr(reg(session, "HEAD"), failing_index + 1)

    # the session runs on after RESUME
    case.apbw(reg(session, "CMD"), CMD_RESUME)
    kills.resume()
    last = case.make_job(session, shifted(rng, ref, 1, 2, 8), ref, range_x=16, range_y=8,
                         lam=16)
    last_index = case.put_job(session, last)
    jobs[last_index] = last
    kills.admit(last_index)
    case.ring(session)
    case.wait_completions(session, last_index + 1, timeout=0x40000)
    case.wait_state(session, IDLE, timeout=0x20000)
    case.check_status(session, IDLE, kills.error)
    expect_codes(case, session, kills, jobs)
    return case


def case_late_fault_two_resumes():
    """Jobs k to k + 2 are killed by a read fault of job k while a read of job k + 2 is held
    by the slave. The session is resumed, job k + 3 takes a read fault and halts it again,
    and it is resumed a second time. Job k + 4 runs and job k + 5 takes a read fault. Only
    then does the held read of job k + 2 return SLVERR, with the session halted for a later
    job. The fault of a killed job changes nothing after any number of resumes (section
    9.2, R9 and R11): job k + 4 completes with exact records."""
    case = Case("late_fault_two_resumes", 52)
    rng = case.rng
    session = 5
    case.add_session(session, ring_log2=3)
    case.enable()
    ref = smooth(rng, 16, 64, 8)
    kills = model.SessionKills()

    # jobs k to k + 2 killed, with job k + 2's read held
    jobs = killed_batch(case, session, rng, ref, count=3)
    kill_batch(case, session, kills, jobs)

    # first RESUME: job k + 3 takes a read fault
    failing = case.make_job(session, shifted(rng, ref, -1, 1, 8), ref, range_x=16, range_y=8,
                            lam=16)
    failing_index = case.put_job(session, failing)
    jobs[failing_index] = failing
    case.emit("inject", failing.src_addr, SLVERR)
    case.ring(session)
    case.apbw(reg(session, "CMD"), CMD_RESUME)
    kills.resume()
    kills.admit(failing_index)
    kills.fault(failing_index, model.READ_ERROR)
    case.wait_state(session, HALTED, timeout=0x20000)
    case.check_status(session, HALTED, kills.error)

    # second RESUME: job k + 4 runs and job k + 5 takes a read fault
    healthy = case.make_job(session, shifted(rng, ref, 2, -1, 8), ref, range_x=16, range_y=8,
                            lam=16)
    healthy_index = case.put_job(session, healthy)
    second = case.make_job(session, shifted(rng, ref, -2, 2, 8), ref, range_x=16, range_y=8,
                           lam=16)
    second_index = case.put_job(session, second)
    jobs.update({healthy_index: healthy, second_index: second})
    case.emit("inject", second.src_addr, SLVERR)
    case.ring(session)
    case.apbw(reg(session, "CMD"), CMD_RESUME)
    kills.resume()
    kills.admit(healthy_index)
    kills.admit(second_index)
    kills.fault(second_index, model.READ_ERROR)
    case.wait_state(session, HALTED, timeout=0x20000)
    case.emit("pollge", reg(session, "HEAD"), second_index + 1, 0x100)

    # the killed job's read returns SLVERR
    case.emit("held", 1, 1)
    case.emit("apbshow", reg(session, "CPL_COUNT"))
    case.emit("release", 1)
    kills.fault(sorted(jobs)[2], model.READ_ERROR)
    case.wait_completions(session, second_index + 1, timeout=0x40000)
    case.check_status(session, HALTED, kills.error)
    case.apbw(reg(session, "CMD"), CMD_RESUME)
    case.wait_state(session, IDLE, timeout=0x20000)
    expect_codes(case, session, kills, jobs)
    return case


# =============================================================================
# Kills that meet a busy interpolator or an open quantum
# =============================================================================

def case_abort_own_sb_in_interp():
    """A session searching alone is aborted in the middle of each of three jobs of 8 SBs, at
    three offsets after its first source read, so that fractional search holds its own SBs
    and a quantum of 8 is cut short with some SBs accepted."""
    case = Case("abort_own_sb_in_interp", 47)
    rng = case.rng
    session = 1
    case.add_session(session, sched=8 << 8)
    ref = smooth(rng, 64, 512, 8)
    case.enable()
    for number, delay in enumerate((6000, 8500, 11000)):
        job = case.make_job(session, shifted(rng, ref, 4 - 3 * number, 2, 8), ref, lam=16,
                            family=number)
        index = case.put_job(session, job)
        case.emit("watchr", *plane_range(job.src_addr, job.src_stride, job.height))
        case.ring(session)
        case.emit("waitwatch", 1, 0x20000)
        case.emit("wait", delay)
        case.apbw(reg(session, "CMD"), CMD_ABORT)
        case.wait_state(session, HALTED, timeout=0x20000)
        case.wait_completions(session, index + 1, timeout=0x40000)
        case.check_status(session, HALTED, model.ABORTED)
        case.expect_killed(session, index, job, model.ABORTED)
        case.apbw(reg(session, "CMD"), CMD_RESUME)
        case.wait_state(session, IDLE, timeout=0x20000)

    return case


def case_reset_own_sb_in_interp():
    """A session searching alone is reset in the middle of a job of 8 SBs at three offsets
    after its first source read, so that fractional search holds its own SB. After each
    reset the rings move to fresh slots and the next job of the session runs to its end."""
    case = Case("reset_own_sb_in_interp", 53)
    rng = case.rng
    session = 1
    case.add_session(session, sched=8 << 8)
    ref = smooth(rng, 64, 512, 8)
    case.enable()
    first_ring = case.sessions[session]
    for number, delay in enumerate((6000, 8500, 11000)):
        job = case.make_job(session, shifted(rng, ref, 3 - 2 * number, 1, 8), ref, lam=16,
                            family=number % 2)
        index = case.put_job(session, job)
        case.emit("watchr", *plane_range(job.src_addr, job.src_stride, job.height))
        case.ring(session)
        case.emit("waitwatch", 1, 0x20000)
        case.emit("wait", delay)
        old_ring = case.sessions[session]
        case.apbw(reg(session, "CMD"), CMD_RESET)
        case.wait_state(session, IDLE, timeout=0x20000)
        case.apbr(reg(session, "HEAD"), 0)
        case.apbr(reg(session, "CPL_COUNT"), 0)
        case.apbr(reg(session, "STATUS"), IDLE, 0xF03)

        # records of the reset job may land, its completion never does
        job.cost = old_ring.cost
        model.run_job(case.memory, case.expect, job, index, optional=True)
        slot = old_ring.cpl_base + 32 * (index % old_ring.entries)
        case.emit("fence", slot, slot + 31)
        case.expect_untouched(slot, 32)
        case.second_ring(session, ring_log2=old_ring.ring_log2,
                         desc_base=first_ring.desc_base + 64 * first_ring.entries * (number + 1),
                         cpl_base=first_ring.cpl_base + 32 * first_ring.entries * (number + 1))

    job = case.make_job(session, shifted(rng, ref, -2, 2, 8), ref, lam=16, family=2)
    index = case.put_job(session, job)
    case.ring(session)
    case.wait_completions(session, index + 1, timeout=0x80000)
    case.expect_jobs(session, index, index + 1)
    case.check_status(session, IDLE)
    return case


def case_kill_behind_other_session():
    """Session 3 is aborted, reset and faulted while session 2's SBs fill the pipeline, its
    abort and reset coming right after its first window fill. A fifth session is aborted and
    reset while four others hold the four window partitions, so that its open quantum has no
    SB accepted. Session 4 is reset with its job admitted and the engine idle. The records
    of the other sessions stay exact."""
    case = Case("kill_behind_other_session", 48)
    rng = case.rng
    busy, killed, idle = 2, 3, 4
    case.add_session(busy, sched=8 << 8)
    case.add_session(killed, sched=8 << 8)
    case.add_session(idle)
    ref = smooth(rng, 64, 512, 8)
    small = smooth(rng, 64, 256, 8)
    case.enable()

    def start_busy(number):
        job = case.make_job(busy, shifted(rng, ref, number - 3, 2, 8), ref, lam=16,
                            family=number)
        case.put_job(busy, job)
        case.emit("watchr", *plane_range(job.src_addr, job.src_stride, job.height))
        case.ring(busy)
        case.emit("waitwatch", 1, 0x20000)

    def ring_killed(job):
        index = case.put_job(killed, job)
        case.emit("watchr", *plane_range(job.ref_addr, job.ref_stride, job.height))
        case.ring(killed)
        case.emit("waitwatch", 1, 0x40000)
        return index

    # abort at the first window fill of session 3's quantum
    start_busy(0)
    aborted = case.make_job(killed, shifted(rng, small, 2, -1, 8), small, lam=16)
    index = ring_killed(aborted)
    case.apbw(reg(killed, "CMD"), CMD_ABORT)
    case.wait_state(killed, HALTED, timeout=0x20000)
    case.wait_completions(killed, index + 1, timeout=0x40000)
    case.check_status(killed, HALTED, model.ABORTED)
    case.expect_killed(killed, index, aborted, model.ABORTED)
    case.apbw(reg(killed, "CMD"), CMD_RESUME)
    case.wait_state(killed, IDLE, timeout=0x40000)

    # session reset at the same point, then a fresh ring
    start_busy(1)
    old_ring = case.sessions[killed]
    reset_job = case.make_job(killed, shifted(rng, small, -1, 1, 8), small, lam=16)
    index = ring_killed(reset_job)
    case.apbw(reg(killed, "CMD"), CMD_RESET)
    case.wait_state(killed, IDLE, timeout=0x40000)
    case.apbr(reg(killed, "HEAD"), 0)
    case.apbr(reg(killed, "CPL_COUNT"), 0)
    case.emit("fence", old_ring.cpl_base + 32 * index, old_ring.cpl_base + 32 * index + 31)
    case.expect_untouched(old_ring.cpl_base + 32 * index, 32)
    case.second_ring(killed)

    # SLVERR on session 3's first source row. Its read is issued when a source
    # slot frees, as an SB of session 2 leaves fractional search, so the memory
    # holds the response back by four lengths into session 2's next SBs.
    start_busy(2)
    tiny = smooth(rng, 64, 64, 8)
    for number, delay in enumerate((600, 1200, 1800, 2400)):
        case.emit("wait", 3000)
        failing = case.make_job(killed, shifted(rng, tiny, number, 2, 8), tiny, range_x=8,
                                range_y=8)
        case.emit("inject", failing.src_addr, SLVERR)
        case.emit("holdr", failing.src_addr, failing.src_addr + 63, 0, 0, delay)
        index = case.put_job(killed, failing)
        case.ring(killed)
        case.wait_state(killed, HALTED, timeout=0x40000)
        case.wait_completions(killed, index + 1, timeout=0x40000)
        case.check_status(killed, HALTED, model.READ_ERROR)
        case.expect_killed(killed, index, failing, model.READ_ERROR)
        case.apbw(reg(killed, "CMD"), CMD_RESUME)
        case.wait_state(killed, IDLE, timeout=0x40000)
    case.wait_completions(busy, 3, timeout=0x80000)
    case.expect_jobs(busy, 0, 3)

    # Four sessions hold the four window partitions, so the fifth session's
    # quantum waits at the reference cache with no SB accepted when it is
    # aborted, and in a second round reset.
    holders, waiting = (5, 6, 7, 8), 9
    for session in holders + (waiting,):
        case.add_session(session, sched=1 << 8)
    for command in (CMD_ABORT, CMD_RESET):
        for session in holders:
            case.put_job(session, case.make_job(session, shifted(rng, tiny, session - 6, 1, 8),
                                                tiny, range_x=8, range_y=8))
        blocked = case.make_job(waiting, shifted(rng, small, 2, 2, 8), small, range_x=8,
                                range_y=8)
        index = case.put_job(waiting, blocked)
        for session in holders + (waiting,):
            case.ring(session)
        case.emit("pollge", reg(waiting, "HEAD"), index + 1, 0x20000)
        case.emit("wait", 1500)
        case.apbw(reg(waiting, "CMD"), command)
        if command == CMD_ABORT:
            case.wait_state(waiting, HALTED, timeout=0x40000)
            case.wait_completions(waiting, index + 1, timeout=0x40000)
            case.expect_killed(waiting, index, blocked, model.ABORTED)
            case.apbw(reg(waiting, "CMD"), CMD_RESUME)
        else:
            case.expect_untouched(case.cpl_addr(waiting, index), 32)
        case.wait_state(waiting, IDLE, timeout=0x40000)
        for session in holders:
            case.wait_completions(session, case.tails[session], timeout=0x40000)
    for session in holders:
        case.expect_jobs(session, 0, case.tails[session])

    # session reset with a job admitted and nothing in the pipeline
    case.apbw(CTRL, 0)
    case.emit("poll", STATUS, 1, 1, 0x40000)
    admitted = case.make_job(idle, small, small, range_x=8, range_y=8)
    index = case.put_job(idle, admitted)
    case.ring(idle)
    case.emit("pollge", reg(idle, "HEAD"), 1, 0x20000)
    case.apbw(reg(idle, "CMD"), CMD_RESET)
    case.wait_state(idle, IDLE, timeout=0x20000)
    case.apbr(reg(idle, "HEAD"), 0)
    case.expect_untouched(case.cpl_addr(idle, index), 32)
    case.expect_untouched(admitted.record_addr, model.RECORD_BYTES * 4)
    case.enable()
    return case


# =============================================================================
# Kills of a granted quantum before its first SB is taken
# =============================================================================

OPEN_KILLS = ("abort", "reset", "fault")


def open_quantum_kill(case, session, rng, frame, kill, busy=None, busy_job=None, strict=1):
    """One job of eight SBs whose reads the slave holds, so that the pipeline fills with its
    first SBs and a later quantum is granted with none of its SBs taken. The quantum is then
    cut by ABORT, by RESET, or by SLVERR on the job's first source row, which the release
    returns. With busy, another session's
    job runs ahead of it and the kill comes after that job's first record is written, while
    its next SB is in fractional search. A kill ends the quantum with no SB accepted
    (section 8.1), which strict makes a check."""
    job = case.make_job(session, shifted(rng, frame, 2, 1, 8), frame, range_x=16, range_y=8,
                        lam=16)
    index = case.put_job(session, job)
    if kill == "fault":
        case.emit("inject", job.src_addr, SLVERR)
    case.emit("holdwin", 0, 1, session, 1, 0)
    if busy is not None:
        case.put_job(busy, busy_job)
        case.emit("watch", *case.record_area(busy_job))
        case.ring(busy)
        case.emit("pollge", reg(busy, "HEAD"), case.tails[busy], 0x10000)
    case.ring(session)
    case.emit("holdwait", 0, 1, 0x10000)
    case.emit("waitopen", session, 200, 0x10000)
    # Integer refinement is slower than fractional search, so fractional search
    # idles for a few hundred cycles after each SB. The kill waits until the
    # next SB of the other session has entered it.
    if busy is not None:
        case.emit("waitwatch", 1, 0x20000)
        case.emit("wait", 1500)
        case.emit("waitopen", session, 0, 0x1000)

    if kill == "abort":
        case.apbw(reg(session, "CMD"), CMD_ABORT)
        case.wait_state(session, HALTED, timeout=0x10000)
        case.emit("release", 0)
        case.wait_completions(session, index + 1, timeout=0x20000)
        case.check_status(session, HALTED, model.ABORTED)
        case.expect_killed(session, index, job, model.ABORTED)
        case.apbw(reg(session, "CMD"), CMD_RESUME)
        case.wait_state(session, IDLE, timeout=0x10000)
    elif kill == "reset":
        old_ring = case.sessions[session]
        case.apbw(reg(session, "CMD"), CMD_RESET)
        case.emit("held", 0, 1)
        case.apbr(reg(session, "STATUS"), RESETTING, 3)
        case.emit("release", 0)
        case.wait_state(session, IDLE, timeout=0x20000)
        case.apbr(reg(session, "HEAD"), 0)
        case.apbr(reg(session, "CPL_COUNT"), 0)
        case.apbr(reg(session, "STATUS"), IDLE, 0xF03)
        slot = old_ring.cpl_base + 32 * (index % old_ring.entries)
        case.emit("fence", slot, slot + 31)
        case.expect_untouched(slot, 32)
        case.second_ring(session, ring_log2=old_ring.ring_log2)
    else:
        case.emit("release", 0)
        case.wait_state(session, HALTED, timeout=0x10000)
        case.wait_completions(session, index + 1, timeout=0x20000)
        case.check_status(session, HALTED, model.READ_ERROR)
        case.expect_killed(session, index, job, model.READ_ERROR)
        case.apbw(reg(session, "CMD"), CMD_RESUME)
        case.wait_state(session, IDLE, timeout=0x10000)
    case.emit("emptyend", session, strict)
    if busy is not None:
        case.wait_completions(busy, case.tails[busy], timeout=0x40000)


def after_open_kills(case, session, others, rng):
    """The killed session and four others each run a job at once, so that five sessions
    share the four window partitions and the source slots. A partition or slot left behind
    by a kill shows as a hang or a wrong record."""
    frame = smooth(rng, 16, 128, 8)
    for number, other in enumerate((session,) + others):
        case.put_job(other, case.make_job(other, shifted(rng, frame, number - 2, 2, 8), frame,
                                          range_x=16, range_y=8, lam=16))

    # timed holds on the killed session's completion write and one neighbour's reads
    case.emit("holdwin", 1, 2, session, 3, 300)
    case.emit("holdwin", 2, 1, others[0], 1, 500)
    for other in (session,) + others:
        case.ring(other)
    for other in (session,) + others:
        case.wait_completions(other, case.tails[other], timeout=0x80000)
        case.wait_state(other, IDLE, timeout=0x10000)
    case.emit("holdwait", 1, 1, 0)
    case.emit("holdwait", 2, 1, 0)


def case_open_quantum_kill():
    """A session searching alone is aborted, reset and faulted while its second quantum is
    granted and its first SB not yet taken, because the slave holds every read of its frame
    window. Each kill must end the quantum, complete the job with its code or none after
    RESET, and leave the partition and source slot free for the next jobs."""
    case = Case("open_quantum_kill", 53)
    rng = case.rng
    session, others = 6, (7, 8, 9, 10)
    for number in (session,) + others:
        case.add_session(number, ring_log2=3)
    case.enable()
    frame = smooth(rng, 16, 512, 8)
    for kill in OPEN_KILLS:
        open_quantum_kill(case, session, rng, frame, kill)
    after_open_kills(case, session, others, rng)
    for number in (session,) + others:
        first = 0 if number != session else case.tails[number] - 1
        case.expect_jobs(number, first, case.tails[number])
    return case


def case_open_quantum_kill_busy():
    """The kills of open_quantum_kill, each given while another session's SB is in the
    pipeline behind the first record of its job, so that the kill meets that session's SB
    in fractional search. The other session's records stay exact."""
    case = Case("open_quantum_kill_busy", 54)
    rng = case.rng
    session, busy, others = 11, 12, (13, 14, 15)
    for number in (session, busy) + others:
        case.add_session(number, ring_log2=3, sched=(8 << 8) if number == busy else None)
    case.enable()
    frame = smooth(rng, 16, 512, 8)
    busy_frame = smooth(rng, 64, 192, 8)
    for number, kill in enumerate(OPEN_KILLS):
        busy_job = case.make_job(busy, shifted(rng, busy_frame, number - 1, 2, 8), busy_frame,
                                 range_x=16, range_y=8, lam=16)
        open_quantum_kill(case, session, rng, frame, kill, busy=busy, busy_job=busy_job,
                          strict=0)
    after_open_kills(case, session, (busy,) + others, rng)
    case.expect_jobs(busy, 0, case.tails[busy])
    for number in others:
        case.expect_jobs(number, 0, case.tails[number])
    case.expect_jobs(session, case.tails[session] - 1, case.tails[session])
    return case


# =============================================================================
# Kills around the region copy of integer refinement
# =============================================================================

COPY_TIMEOUT = 0x40000


def copy_kill_case(name, seed, command, delay):
    """Session 2 searches a full-range job alone, and then again beside session 1, whose
    first job is killed by ABORT or RESET a fixed delay after the acceptance or the
    copy_ab_done of its first copy. Sessions 3 to 5 then run a job each, so that one of
    them takes session 1's partition."""
    case = Case(name, seed)
    rng = case.rng
    killed, kept, later = 1, 2, (3, 4, 5)
    for session in (killed, kept) + later:
        case.add_session(session)
    ref = smooth(rng, 64, 192, 8)
    small = smooth(rng, 64, 64, 8)
    kept_job = case.make_job(kept, shifted(rng, ref, 9, -5, 8), ref, lam=16)
    case.put_job(kept, kept_job)
    killed_jobs = [case.make_job(killed, shifted(rng, ref, -7, 4, 8), ref, lam=16),
                   case.make_job(killed, shifted(rng, small, 3, 2, 8), small, range_x=16,
                                 range_y=8, lam=16)]
    for job in killed_jobs:
        case.put_job(killed, job)
    later_jobs = {}
    for session in later:
        later_jobs[session] = case.make_job(session, shifted(rng, small, session - 4, 3, 8),
                                            small, lam=16)
        case.put_job(session, later_jobs[session])
    written = [case.record_area(kept_job),
               (case.cpl_addr(kept, 0), case.cpl_addr(kept, 0) + 31)]
    case.emit("copycheck", 1)

    # session 2 alone
    case.enable()
    case.ring(kept)
    case.wait_completions(kept, 1)
    for low, high in written:
        case.emit("snap", low, high)

    # both sessions from a global reset, session 1 killed in its first copy
    case.emit("reset")
    case.emit("reload")
    for session in (killed, kept) + later:
        case.program(session)
    case.enable()
    case.ring(killed)
    case.ring(kept)
    case.emit("pollge", reg(killed, "HEAD"), 2, 0x10000)
    if command == CMD_ABORT:
        case.emit("copywait", killed, 1, COPY_TIMEOUT)
    else:
        case.emit("copyreqwait", killed, 1, COPY_TIMEOUT)
    case.emit("wait", delay)
    case.apbw(reg(killed, "CMD"), command)
    if command == CMD_ABORT:
        case.wait_state(killed, HALTED, timeout=0x20000)
        case.wait_completions(killed, 2, timeout=0x40000)
        case.check_status(killed, HALTED, model.ABORTED)
        case.emit("killphase", killed, 2, 1)
        case.expect_killed(killed, 0, killed_jobs[0], model.ABORTED)
        case.expect.put(case.cpl_addr(killed, 1),
                        model.completion_image(model.FLUSHED, 0, killed_jobs[1].tag, 1))
    else:
        case.wait_state(killed, IDLE, timeout=0x20000)
        case.apbr(reg(killed, "HEAD"), 0)
        case.apbr(reg(killed, "CPL_COUNT"), 0)
        case.check_status(killed, IDLE)
        case.emit("killphase", killed, 1, 1)
        slots = case.cpl_addr(killed, 0), case.cpl_addr(killed, 1) + 31
        case.emit("fence", *slots)
        case.expect_untouched(slots[0], 64)
        for index, job in enumerate(killed_jobs):
            job.cost = case.sessions[killed].cost
            model.run_job(case.memory, case.expect, job, index, optional=True)

    # three more sessions, so that the partitions change hands
    for session in later:
        case.ring(session)
    for session in (kept,) + later:
        case.wait_completions(session, 1, timeout=0x80000)
        case.wait_state(session, IDLE, timeout=0x10000)
    case.emit("moved", killed)
    if command == CMD_ABORT:
        case.apbw(reg(killed, "CMD"), CMD_RESUME)
        case.wait_state(killed, IDLE, timeout=0x10000)
    case.emit("copyend")
    for low, high in written:
        case.emit("same", low, high)
    for session in (kept,) + later:
        case.expect_jobs(session, 0, 1)
    return case


def case_abort_during_block_copy():
    """ABORT of session 1 about 300 cycles after copy_ab_done of its first SB, in the block
    copy, which lasts about 835 cycles."""
    return copy_kill_case("abort_during_block_copy", 61, CMD_ABORT, 300)


def case_reset_during_ab_copy():
    """RESET of session 1 about 100 cycles after its first copy request is accepted, in the
    copy of A and B0 to B3, which lasts about 275 cycles."""
    return copy_kill_case("reset_during_ab_copy", 62, CMD_RESET, 100)


def case_fault_before_copy_request():
    """SLVERR on the first source row of SB 1 of session 1's job, held by the memory until
    SB 0 has passed its window check, so that the fault kills SB 0 in its candidate checks,
    before its copy request. The session is resumed and runs a full-range job on the
    partition it kept."""
    case = Case("fault_before_copy_request", 63)
    rng = case.rng
    session = 1
    case.add_session(session)
    ref = smooth(rng, 64, 256, 8)
    small = smooth(rng, 64, 64, 8)
    faulted = case.make_job(session, shifted(rng, ref, 6, -3, 8), ref, lam=16)
    flushed = case.make_job(session, shifted(rng, small, 2, 1, 8), small, range_x=16,
                            range_y=8, lam=16)
    for job in (faulted, flushed):
        case.put_job(session, job)
    row = faulted.src_addr + 64 * faulted.bps
    case.emit("inject", row, SLVERR)
    case.emit("hold", 0, 1, row, row + 63, 0)
    case.emit("copycheck", 1)
    case.enable()
    case.ring(session)
    case.emit("pollge", reg(session, "HEAD"), 2, 0x10000)
    case.emit("holdwait", 0, 1, COPY_TIMEOUT)
    case.emit("winwait", session, 1, COPY_TIMEOUT)
    case.emit("wait", 100)
    case.emit("release", 0)
    case.wait_state(session, HALTED, timeout=0x20000)
    case.wait_completions(session, 2, timeout=0x40000)
    case.check_status(session, HALTED, model.READ_ERROR)
    case.emit("killphase", session, 0, 1)
    case.expect_killed(session, 0, faulted, model.READ_ERROR)
    case.expect.put(case.cpl_addr(session, 1),
                    model.completion_image(model.FLUSHED, 0, flushed.tag, 1))

    # resumed, the next job runs whole
    resumed = case.make_job(session, shifted(rng, ref, -8, 5, 8), ref, lam=16)
    index = case.put_job(session, resumed)
    case.ring(session)
    case.apbw(reg(session, "CMD"), CMD_RESUME)
    case.wait_completions(session, index + 1, timeout=0x80000)
    case.wait_state(session, IDLE, timeout=0x10000)
    case.check_status(session, IDLE, model.READ_ERROR)
    case.emit("partkeep", session)
    case.emit("copyend")
    case.expect_jobs(session, index, index + 1)
    return case


def case_aborts_before_refill():
    """Sessions 1 and 5 search 10-bit full-range jobs at a read latency of 400 cycles, and
    sessions 2 to 4 one SB each, granted in the order 1, 2, 3, 4, 5, so that session 5's
    first SB waits for a window partition. Sessions 2 to 4 are aborted late in the block
    copy of session 1's first SB, and session 5 takes the partition that copy frees. Its
    window wait is checked against the refill bound."""
    case = Case("aborts_before_refill", 64)
    rng = case.rng
    searched, aborted, waiting = 1, (2, 3, 4), 5
    sessions = (searched,) + aborted + (waiting,)
    for session in sessions:
        case.add_session(session)
    ref = smooth(rng, 64, 128, 10)
    small = smooth(rng, 64, 64, 10)
    jobs = {searched: case.make_job(searched, shifted(rng, ref, 11, -6, 10), ref, bd10=1,
                                    lam=16),
            waiting: case.make_job(waiting, shifted(rng, ref, -9, 7, 10), ref, bd10=1,
                                   lam=16, family=1)}
    for session in aborted:
        jobs[session] = case.make_job(session, shifted(rng, small, session - 3, 2, 10), small,
                                      bd10=1, lam=16)
    for session in sessions:
        case.put_job(session, jobs[session])
    case.emit("latency", 400, 400, 2, 30)
    case.emit("copycheck", 1)

    # every job admitted before the first grant
    for session in sessions:
        case.ring(session)
    for session in sessions:
        case.emit("pollge", reg(session, "HEAD"), 1, 0x10000)
    case.enable()
    case.emit("copywait", searched, 1, COPY_TIMEOUT)
    case.emit("wait", 600)
    for session in aborted:
        case.apbw(reg(session, "CMD"), CMD_ABORT)
    for session in aborted:
        case.wait_state(session, HALTED, timeout=0x20000)
        case.wait_completions(session, 1, timeout=0x40000)
        case.check_status(session, HALTED, model.ABORTED)
        case.emit("killphase", session, 2, 0)
        case.expect_killed(session, 0, jobs[session], model.ABORTED)
    for session in (searched, waiting):
        case.wait_completions(session, 1, timeout=0x80000)
        case.wait_state(session, IDLE, timeout=0x10000)
    case.emit("order", 5, *sessions)
    case.emit("refill", waiting)
    case.emit("copyend")
    for session in (searched, waiting):
        case.expect_jobs(session, 0, 1)
    return case


def case_refill_wait_behind_aborts():
    """Session 0 searches a 10-bit full-range job of 5 x 3 SBs with WEIGHT 7, so that its
    first visit ends after SB 6. Sessions 1 to 4 then get one SB each, and session 4 takes
    session 0's partition. Sessions 2 to 4 are aborted late in the block copy of session
    1's SB, so that SB (2, 1) of session 0, whose window lies wholly inside the frame,
    takes session 1's partition with a full refill of 2,016 beats behind the killed SBs.
    The read channel is slowed during the refill, so the SB must wait for its window, and
    the wait is required and bounded."""
    case = Case("refill_wait_behind_aborts", 65)
    rng = case.rng
    waiting, searched, aborted = 0, 1, (2, 3, 4)
    sessions = (waiting, searched) + aborted
    case.add_session(waiting, sched=7 << 8)
    for session in (searched,) + aborted:
        case.add_session(session)
    ref = smooth(rng, 192, 320, 10)
    small = smooth(rng, 64, 64, 10)
    jobs = {waiting: case.make_job(waiting, shifted(rng, ref, -10, 6, 10), ref, bd10=1,
                                   lam=16, family=2),
            searched: case.make_job(searched, shifted(rng, small, 5, -3, 10), small, bd10=1,
                                    range_x=16, range_y=8, lam=16)}
    for session in aborted:
        jobs[session] = case.make_job(session, shifted(rng, small, session - 3, 2, 10), small,
                                      bd10=1, lam=16)
    for session in sessions:
        case.put_job(session, jobs[session])
    case.emit("latency", 400, 400, 2, 30)
    case.emit("copycheck", 1)

    # every job admitted before the first grant, which goes to session 0
    for session in sessions:
        case.ring(session)
    for session in sessions:
        case.emit("pollge", reg(session, "HEAD"), 1, 0x10000)
    case.enable()
    case.emit("copywait", searched, 1, COPY_TIMEOUT)
    case.emit("wait", 600)
    for session in aborted:
        case.apbw(reg(session, "CMD"), CMD_ABORT)

    # Hold back four due read beats in five until session 0's SB (2, 1) has passed its
    # window check. At the usual one in five its refill ends before the SB arrives.
    case.emit("stall", 80)
    case.emit("winwait", waiting, 8, COPY_TIMEOUT)
    case.emit("stall", 20)

    # aborted sessions, then the two searched jobs
    for session in aborted:
        case.wait_state(session, HALTED, timeout=0x20000)
        case.wait_completions(session, 1, timeout=0x40000)
        case.check_status(session, HALTED, model.ABORTED)
        case.emit("killphase", session, 2, 0)
        case.expect_killed(session, 0, jobs[session], model.ABORTED)
    for session in (searched, waiting):
        case.wait_completions(session, 1, timeout=0x80000)
        case.wait_state(session, IDLE, timeout=0x10000)
    case.emit("refillwait", waiting)
    case.emit("copyend")
    for session in (searched, waiting):
        case.expect_jobs(session, 0, 1)
    return case


# =============================================================================
# Ties decided by the vertical component
# =============================================================================

def case_candidate_ties_vy():
    """Frames on which candidates and neighbours differing only in vy have the same J and
    the same cost: flat planes, and planes that repeat every 8 rows, searched with a cost
    table of one value and again with a rising one."""
    case = Case("candidate_ties_vy", 49)
    rng = case.rng
    flat_cost = [12] * 16
    case.add_session(0, cost=flat_cost)
    case.add_session(1)
    flat = np.full((64, 128), 90, dtype=np.int64)
    rows = rng.integers(0, 256, size=8)
    columns = rng.integers(-20, 21, size=128)
    periodic = np.clip(rows[np.arange(128) % 8][:, None] + columns[None, :], 0, 255)
    moved = shifted(rng, periodic, 3, 0, 8, noise=0)
    for session in (0, 1):
        case.put_job(session, case.make_job(session, flat, flat, range_x=16, range_y=12,
                                            lam=32))
        case.put_job(session, case.make_job(session, moved, periodic, range_x=12,
                                            range_y=16, lam=16, family=session + 1))
    case.enable()
    for session in (0, 1):
        case.ring(session)
    for session in (0, 1):
        case.wait_completions(session, 2)
        case.expect_jobs(session, 0, 2)
    return case


# =============================================================================
# Cover point cases
# =============================================================================

MODES = [(family, bd10, quarter_stop) for family in range(4) for bd10 in (0, 1)
         for quarter_stop in (0, 1)]


def fraction_moved(ref, vx, vy, family, bd):
    """Frame whose every sample is the prediction of ref at vector (vx, vy), in eighth pel."""
    margin = 16
    height, width = ref.shape
    padded = np.pad(ref, margin, mode="edge")
    ix, fx, iy, fy = vx >> 3, vx & 7, vy >> 3, vy & 7
    window = padded[margin + iy - 3:margin + iy + height + 4,
                    margin + ix - 3:margin + ix + width + 4]
    across = model.filter_rows(window, model.TAPS[family, fx], (1 << bd) - 1)
    return model.filter_rows(across.T, model.TAPS[family, fy], (1 << bd) - 1).T


def case_every_session_and_mode():
    """Every session is rung once as VoD and once as live. Sessions 0 to 15 search one SB as
    VoD, in the 16 modes of FAMILY, BD10 and QUARTER_STOP. The other jobs write back the
    averaged plane of a 16 x 16 frame."""
    case = Case("every_session_and_mode", 51)
    rng = case.rng
    frames = {bd: smooth(rng, 64, 64, bd) for bd in (8, 10)}
    tiny = smooth(rng, 16, 16, 8)
    for session in range(32):
        case.add_session(session, ring_log2=1)
    case.enable()
    for live in (0, 1):
        for session in range(32):
            if live:
                case.apbw(reg(session, "SCHED"), 1 | (session % 16) << 4)
            if live or session >= 16:
                case.put_job(session, case.make_job(session, tiny, tiny, search_en=0,
                                                    avg_writeback=1))
                continue
            family, bd10, quarter_stop = MODES[session]
            bd = 10 if bd10 else 8
            ref = frames[bd]
            src = shifted(rng, ref, session % 5 - 2, 1, bd)
            case.put_job(session, case.make_job(session, src, ref, bd10=bd10, family=family,
                                                quarter_stop=quarter_stop, range_x=8,
                                                range_y=8, lam=16))
        for session in range(32):
            case.ring(session)
        for session in range(32):
            case.wait_completions(session, live + 1)
    for session in range(32):
        case.wait_state(session, IDLE)
        case.apbr(reg(session, "IRQ_PENDING"), 1, 3)
        case.expect_jobs(session, 0, 2)
    return case


def case_bilinear_fraction_phases():
    """Bilinear jobs whose source is the reference moved by a fractional vector, so that the
    reported phases are 3, 4 and 5 in x and in y."""
    case = Case("bilinear_fraction_phases", 52)
    rng = case.rng
    case.add_session(0)
    ref = smooth(rng, 64, 128, 8, cell=16)
    for vx, vy in ((19, 13), (-4, 19), (13, -12)):
        src = fraction_moved(ref, vx, vy, 3, 8)
        case.put_job(0, case.make_job(0, src, ref, family=3, range_x=8, range_y=8, lam=4))
    case.enable()
    case.ring(0)
    case.wait_completions(0, case.tails[0])
    case.expect_jobs(0, 0, case.tails[0])
    return case


def case_stride_rules():
    """Descriptors whose source, reference or averaged stride is aligned but shorter than a
    row, one rule each. Each halts the session until RESUME."""
    case = Case("stride_rules", 53)
    rng = case.rng
    case.add_session(0)
    frame = smooth(rng, 64, 128, 10)
    short = {"src_stride": 224, "ref_stride": 224, "avg_stride": 32}
    for number, (field, stride) in enumerate(short.items()):
        bad = case.make_job(0, shifted(rng, frame, number, 1, 10), frame, bd10=1, range_x=8,
                            range_y=8)
        setattr(bad, field, stride)
        case.put_job(0, bad)
    small = smooth(rng, 64, 64, 8)
    case.put_job(0, case.make_job(0, shifted(rng, small, 2, 1, 8), small, range_x=8, range_y=8))
    case.enable()
    case.ring(0)
    for done in range(1, len(short) + 1):
        case.wait_state(0, HALTED)
        case.wait_completions(0, done)
        case.apbr(reg(0, "HEAD"), done)
        case.check_status(0, HALTED, model.BAD_DESCRIPTOR)
        case.expect_jobs(0, done - 1, done)
        case.apbw(reg(0, "CMD"), CMD_RESUME)
    case.wait_completions(0, case.tails[0])
    case.wait_state(0, IDLE)
    case.expect_jobs(0, case.tails[0] - 1, case.tails[0])
    return case


def case_read_write_responses():
    """The memory answers EXOKAY instead of OKAY throughout. DECERR on a descriptor, a
    source row, a window fill, an averaged reference row, an averaged row and a record,
    and SLVERR on a window fill and an averaged reference row, each in its own session.
    Session 8 runs clean jobs."""
    case = Case("read_write_responses", 54)
    rng = case.rng
    case.emit("exokay", 1)
    ref = smooth(rng, 64, 64, 8)
    plan = [("desc", DECERR), ("source", DECERR), ("window", SLVERR), ("window", DECERR),
            ("coarse", SLVERR), ("coarse", DECERR), ("avg", DECERR), ("record", DECERR)]
    jobs = {}
    for session, (transfer, resp) in enumerate(plan):
        case.add_session(session)
        job = case.make_job(session, shifted(rng, ref, session - 4, 2, 8), ref, range_x=8,
                            range_y=8, avg_writeback=int(transfer == "avg"))
        jobs[session] = job
        case.put_job(session, job)
        avg_rows = -(-job.height // 4)
        if transfer == "desc":
            case.emit("inject", case.sessions[session].desc_base, resp)
        elif transfer == "source":
            case.emit("inject", job.src_addr, resp)
        elif transfer == "window":
            for row in range(job.height):
                case.emit("inject", job.ref_addr + row * job.ref_stride, resp)
        elif transfer == "coarse":
            for row in range(avg_rows):
                case.emit("inject", job.ref_avg_addr + row * job.avg_stride, resp)
        elif transfer == "avg":
            case.emit("injectw", job.src_avg_addr + job.avg_stride, resp)
        else:
            # every beat of the record fails, so that no part of it is written
            for beat in range(model.RECORD_BYTES // 32):
                case.emit("injectw", job.record_addr + 32 * beat, resp)
    clean = 8
    case.add_session(clean)
    for number in range(2):
        case.put_job(clean, case.make_job(clean, shifted(rng, ref, number + 1, -2, 8), ref,
                                          range_x=8, range_y=8, avg_writeback=1))
    case.enable()
    for session in range(len(plan) + 1):
        case.ring(session)
    for session, (transfer, resp) in enumerate(plan):
        write = transfer in ("avg", "record")
        code = model.WRITE_ERROR if write else model.READ_ERROR
        case.wait_state(session, HALTED)
        if transfer == "desc":
            case.apbr(reg(session, "HEAD"), 0)
            case.check_status(session, HALTED, code)
            continue
        case.wait_completions(session, 1)
        case.check_status(session, HALTED, code)
        case.expect_killed(session, 0, jobs[session], code)

    # the descriptor is fetched again after RESUME
    case.emit("clear", case.sessions[0].desc_base, 0)
    case.apbw(reg(0, "CMD"), CMD_RESUME)
    case.wait_completions(0, 1)
    case.wait_state(0, IDLE)
    case.expect_jobs(0, 0, 1)
    case.wait_completions(clean, 2)
    case.wait_state(clean, IDLE)
    case.expect_jobs(clean, 0, 2)
    case.emit("exokay", 0)
    return case


def case_commands_every_state():
    """Every command, none and several bits in CMD, given in each state after a read of
    STATE. The session is held RUNNING by ENABLE at 0 and RESETTING by a source read that
    the memory holds. Refused register accesses go with them."""
    case = Case("commands_every_state", 55)
    rng = case.rng
    session = 0
    case.add_session(session)
    frame = smooth(rng, 64, 64, 8)

    def job():
        return case.make_job(session, shifted(rng, frame, 1, 2, 8), frame, range_x=8,
                             range_y=8)

    def commands(state, error, values):
        for value in values:
            case.check_status(session, state, error)
            case.apbw(reg(session, "CMD"), value, err=int(bin(value).count("1") > 1))

    # idle: nothing happens, RESET passes through RESETTING
    commands(IDLE, 0, (0, CMD_ABORT, CMD_RESUME, 3, 6))
    case.check_status(session, IDLE)
    case.apbw(reg(session, "CMD"), CMD_RESET)
    case.wait_state(session, IDLE)

    # running with grants held off, then ABORT
    aborted = job()
    case.put_job(session, aborted)
    case.ring(session)
    case.emit("pollge", reg(session, "HEAD"), 1, 0x10000)
    commands(RUNNING, 0, (0, CMD_RESUME, 5, 7))
    case.apbw(reg(session, "DESC_LO"), 0, err=1)
    case.apbw(reg(session, "SCHED") + 0x40, 0, err=1)
    case.check_status(session, RUNNING)
    case.apbw(reg(session, "CMD"), CMD_ABORT)
    case.wait_state(session, HALTED)
    case.enable()
    case.wait_completions(session, 1)
    case.expect.put(case.cpl_addr(session, 0),
                    model.completion_image(model.ABORTED, 0, aborted.tag, 0))

    # halted: ABORT ignored, RESUME runs the session to idle
    commands(HALTED, model.ABORTED, (0, CMD_ABORT, 3, 5))
    case.check_status(session, HALTED, model.ABORTED)
    case.apbw(reg(session, "CMD"), CMD_RESUME)
    case.wait_state(session, IDLE)
    case.check_status(session, IDLE, model.ABORTED)

    # running again, then RESET
    case.apbw(CTRL, 0)
    killed = job()
    case.put_job(session, killed)
    case.ring(session)
    case.emit("pollge", reg(session, "HEAD"), 2, 0x10000)
    first_ring = case.sessions[session]
    case.check_status(session, RUNNING, model.ABORTED)
    case.apbw(reg(session, "CMD"), CMD_RESET)
    case.wait_state(session, IDLE)
    case.apbr(reg(session, "HEAD"), 0)
    case.expect_untouched(case.cpl_addr(session, 1), 32)
    case.second_ring(session)
    case.enable()

    # halted by a bad descriptor, then RESET
    bad = job()
    bad.magic = 0x44
    case.put_job(session, bad)
    case.ring(session)
    case.wait_state(session, HALTED)
    case.wait_completions(session, 1)
    case.expect_jobs(session, 0, 1)
    case.check_status(session, HALTED, model.BAD_DESCRIPTOR)
    case.apbw(reg(session, "CMD"), CMD_RESET)
    case.wait_state(session, IDLE)
    case.second_ring(session, desc_base=first_ring.desc_base + 64 * first_ring.entries,
                     cpl_base=first_ring.cpl_base + 32 * first_ring.entries)

    # resetting while the memory holds the first source read for 30000 cycles
    held = job()
    case.put_job(session, held)
    low, high = plane_range(held.src_addr, held.src_stride, held.height)
    case.emit("holdr", low, high, 0, 0, 30000)
    case.emit("watchr", low, high)
    case.ring(session)
    case.emit("waitwatch", 1, 0x10000)
    case.apbw(reg(session, "CMD"), CMD_RESET)
    commands(RESETTING, 0, (0, CMD_ABORT, CMD_RESET, CMD_RESUME, 3, 6))
    case.apbw(reg(session, "CPL_LO"), 0, err=1)
    case.apbw(reg(session, "DOORBELL"), 1, err=1)
    case.check_status(session, RESETTING)
    case.wait_state(session, IDLE)
    case.apbr(reg(session, "HEAD"), 0)
    case.expect_untouched(case.cpl_addr(session, 0), 32)

    # an empty offset of a session block, and addresses that no register occupies
    case.apbr(reg(session, "SCHED") + 0x14, 0, err=1)
    case.apbr(reg(31, "SCHED") + 0xFC, 0, err=1)
    case.apbw(0x0800, 1, err=1)
    case.apbw(0x3000, 1, err=1)
    case.apbw(reg(session, "SCHED") + 0xD0, 1, err=1)

    # another session still runs a job
    other = 1
    case.add_session(other)
    case.put_job(other, case.make_job(other, shifted(rng, frame, 2, 1, 8), frame, range_x=8,
                                      range_y=8))
    case.ring(other)
    case.wait_completions(other, 1)
    case.wait_state(other, IDLE)
    case.expect_jobs(other, 0, 1)
    return case


def case_late_faults():
    """A source read fault on the last SB of a job of 8 SBs, after records of the job were
    started. The SLVERR response to job k's completion write is held by the memory while
    job k + 1 writes records, so that job k + 1 is flushed with records started."""
    case = Case("late_faults", 56)
    rng = case.rng
    wide = smooth(rng, 64, 512, 8)
    small = smooth(rng, 64, 64, 8)
    for session in (0, 1):
        case.add_session(session, sched=8 << 8)

    # read fault on SB 7 of 8
    late = case.make_job(0, shifted(rng, wide, 3, 2, 8), wide, range_x=16, range_y=8)
    after = case.make_job(0, shifted(rng, wide, -2, 1, 8), wide, range_x=16, range_y=8)
    case.put_job(0, late)
    case.put_job(0, after)
    case.emit("inject", late.src_addr + 7 * 64, SLVERR)

    # completion write fault of job k, held for 30000 cycles
    lead = case.make_job(1, shifted(rng, small, 2, -1, 8), small, range_x=16, range_y=8)
    flushed = case.make_job(1, shifted(rng, wide, 1, 1, 8), wide, range_x=16, range_y=8)
    case.put_job(1, lead)
    case.put_job(1, flushed)
    slot = case.cpl_addr(1, 0)
    case.emit("injectw", slot, SLVERR)
    case.emit("holdr", slot, slot + 31, 0, 0, 30000)
    case.emit("watch", *case.record_area(flushed))
    case.enable()
    case.ring(0)
    case.ring(1)
    case.emit("waitwatch", 1, 0x20000)

    case.wait_state(0, HALTED, timeout=0x100000)
    case.wait_completions(0, 1, timeout=0x100000)
    case.emit("wait", 2000)
    case.check_status(0, HALTED, model.READ_ERROR)
    case.expect_killed(0, 0, late, model.READ_ERROR)
    case.expect_flushed(0, 1, after, records=True)

    # job k ran to its end, its completion slot is left undefined
    case.wait_state(1, HALTED, timeout=0x100000)
    case.wait_completions(1, 2, timeout=0x100000)
    case.check_status(1, HALTED, model.WRITE_ERROR)
    lead.cost = case.sessions[1].cost
    model.run_job(case.memory, case.expect, lead, 0)
    case.expect_killed(1, 1, flushed, model.FLUSHED)
    return case


def case_live_full_grant_wide_rows():
    """A live session with a full cap bucket of DEPTH 8 runs a 10-bit job of 8 SBs in one row
    of 512 samples. A VoD session then runs 10-bit and 8-bit frames 64 samples wide whose
    reference and averaged rows follow each other in memory without a gap."""
    case = Case("live_full_grant_wide_rows", 57)
    rng = case.rng
    live, vod = 5, 6
    case.add_session(live, sched=1 | 4 << 4, live_cap=0x840)
    case.add_session(vod)
    wide = smooth(rng, 64, 512, 10)
    case.put_job(live, case.make_job(live, shifted(rng, wide, 5, 3, 10), wide, bd10=1, lam=16))
    for bd10 in (1, 0):
        bd = 10 if bd10 else 8
        tall = smooth(rng, 256, 64, bd)
        job = case.make_job(vod, shifted(rng, tall, -3, 4, bd), tall, bd10=bd10, lam=16)
        job.ref_stride = 64 * job.bps
        job.ref_addr = case.alloc(case.frame_next, vod, job.ref_stride * job.height)
        model.write_plane(case.memory, job.ref_addr, job.ref_stride, tall, bd10)
        case.put_job(vod, job)
    case.enable()
    case.ring(live)
    case.wait_completions(live, 1)
    case.ring(vod)
    case.wait_completions(vod, 2)
    for session in (live, vod):
        case.wait_state(session, IDLE)
        case.expect_jobs(session, 0, case.tails[session])
    return case


# =============================================================================
# Races placed at exact cycles
# =============================================================================

# The race command sets an origin RACE_LEAD cycles ahead. The held error response
# is handed over RACE_AT cycles after the origin, and a racing APB write or second
# response is placed at RACE_AT plus its offset.
RACE_LEAD = 0x40
RACE_AT = 0x20
RACE_WAIT = 0x40000
ABORT_SWEEP = range(-10, 11)
COMMAND_SWEEP = range(-4, 5)


def race_frame(case):
    return smooth(case.rng, 16, 64, 8)


def race_job(case, session, ref, shift):
    src = shifted(case.rng, ref, shift, 1, 8)
    return case.make_job(session, src, ref, range_x=16, range_y=8, lam=16)


def expect_code_free(case, session, index, job):
    """Completion of a job whose code the outcome command checks, RECORDS left free, and
    its records where they were started."""
    job.cost = case.sessions[session].cost
    model.run_job(case.memory, case.expect, job, index, optional=True)
    care = np.full(model.CPL_BYTES, 0xFF, dtype=np.uint8)
    care[0] = 0
    care[4:8] = 0
    case.expect.put(case.cpl_addr(session, index),
                    model.completion_image(model.OK, 0, job.tag, index), care=care)


def outcome(case, session, index, first, second=None):
    """ERROR and the code of one job, each pair given as (ERROR, code)."""
    second = first if second is None else second
    case.emit("outcome", session, case.cpl_addr(session, index), *first, *second)


def abort_fault_round(case, session, ref, kind, at):
    """Jobs k to k + 2 of one SB, all admitted. Job k's first source row (read) or first
    record burst (write) takes SLVERR, which the memory holds. ABORT is written at an
    offset from the cycle of the released response, or before the release, or after the
    fault has halted the session."""
    jobs = [race_job(case, session, ref, 3 - 2 * n) for n in range(3)]
    indices = [case.put_job(session, job) for job in jobs]
    lead = jobs[0]
    if kind == "read":
        case.emit("inject", lead.src_addr, SLVERR)
        case.emit("hold", 0, 1, lead.src_addr, lead.src_addr + 63, 0)
        fault = model.READ_ERROR
    else:
        case.emit("injectw", lead.record_addr, SLVERR)
        case.emit("hold", 0, 2, lead.record_addr, lead.record_addr + 31, 0)
        fault = model.WRITE_ERROR
    case.ring(session)
    case.emit("holdwait", 0, 1, RACE_WAIT)
    case.emit("pollge", reg(session, "HEAD"), indices[-1] + 1, RACE_WAIT)

    command = reg(session, "CMD")
    if at == "before":
        case.apbw(command, CMD_ABORT)
        case.wait_state(session, HALTED, timeout=RACE_WAIT)
        case.emit("release", 0)
        case.emit("wait", 0x100)
        allowed = [(model.ABORTED, model.ABORTED)]
    elif at == "after":
        case.emit("release", 0)
        case.wait_state(session, HALTED, timeout=RACE_WAIT)
        case.apbw(command, CMD_ABORT)
        allowed = [(fault, fault)]
    else:
        case.emit("race", RACE_LEAD)
        case.emit("releaseat", 0, RACE_AT)
        case.emit("apbwat", RACE_AT + at, command, CMD_ABORT)
        case.emit("racewait", 0, RACE_AT, RACE_WAIT)
        allowed = [(model.ABORTED, model.ABORTED), (fault, fault)]

    # one halt, job k with the halting code, the rest flushed
    case.wait_state(session, HALTED, timeout=RACE_WAIT)
    case.wait_completions(session, indices[-1] + 1, timeout=RACE_WAIT)
    case.apbr(reg(session, "HEAD"), indices[-1] + 1)
    case.apbr(reg(session, "CPL_COUNT"), indices[-1] + 1)
    case.apbr(reg(session, "IRQ_PENDING"), 2, 2)
    outcome(case, session, indices[0], *allowed)
    expect_code_free(case, session, indices[0], lead)
    for index, job in zip(indices[1:], jobs[1:]):
        case.expect_killed(session, index, job, model.FLUSHED)
    case.apbw(reg(session, "IRQ_PENDING"), 3)
    case.apbw(command, CMD_RESUME)
    case.wait_state(session, IDLE, timeout=RACE_WAIT)


def case_abort_fault_same_job():
    """Rule R8 on one job: ABORT and an error response of the oldest unfinished job, a
    read in session 0 and a record write in session 1, with the ABORT's access phase
    swept from 10 cycles before to 10 cycles after the response."""
    case = Case("abort_fault_same_job", 61)
    ref = race_frame(case)
    for session in (0, 1):
        case.add_session(session, ring_log2=7)
    case.enable()
    for session, kind in ((0, "read"), (1, "write")):
        for at in ["before"] + list(ABORT_SWEEP) + ["after"]:
            abort_fault_round(case, session, ref, kind, at)
    return case


def held_completion(case, session, ref, hold, count=3):
    """Jobs k to k + 2 of one SB. Job k's completion write takes SLVERR, held by the
    memory, and every record of job k + 1 is written while job k + 1 waits for it. With
    a count of 1 only job k is rung."""
    jobs = [race_job(case, session, ref, 2 - 2 * n) for n in range(count)]
    indices = [case.put_job(session, job) for job in jobs]
    slot = case.cpl_addr(session, indices[0])
    case.emit("injectw", slot, SLVERR)
    case.emit("hold", hold, 2, slot, slot + 31, 0)
    if count > 1:
        case.emit("watch", *case.record_area(jobs[1]))
    case.ring(session)
    case.emit("holdwait", hold, 1, RACE_WAIT)
    if count > 1:
        case.emit("waitwatch", 1, RACE_WAIT)
    case.emit("pollge", reg(session, "HEAD"), indices[-1] + 1, RACE_WAIT)
    return jobs, indices


def expect_completion_fault(case, session, jobs, indices, state=HALTED):
    """Job k counted with its slot undefined and its record written, job k + 1 flushed
    with its record, and job k + 2 flushed."""
    case.wait_completions(session, indices[-1] + 1, timeout=RACE_WAIT)
    case.wait_state(session, state, timeout=RACE_WAIT)
    case.apbr(reg(session, "HEAD"), indices[-1] + 1)
    case.apbr(reg(session, "CPL_COUNT"), indices[-1] + 1)
    case.check_status(session, state, model.WRITE_ERROR)
    for job in jobs:
        job.cost = case.sessions[session].cost
    model.run_job(case.memory, case.expect, jobs[0], indices[0])
    model.run_job(case.memory, case.expect, jobs[1], indices[1])
    case.expect.put(case.cpl_addr(session, indices[1]),
                    model.completion_image(model.FLUSHED, 1, jobs[1].tag, indices[1]))
    case.expect_killed(session, indices[2], jobs[2], model.FLUSHED)


def resume_idle(case, session):
    case.apbw(reg(session, "IRQ_PENDING"), 3)
    case.apbw(reg(session, "CMD"), CMD_RESUME)
    case.wait_state(session, IDLE, timeout=RACE_WAIT)


def held_read(case, session, ref, hold, fail):
    """One job of one SB with its first source row held, with or without SLVERR."""
    job = race_job(case, session, ref, 1)
    index = case.put_job(session, job)
    if fail:
        case.emit("inject", job.src_addr, SLVERR)
    case.emit("hold", hold, 1, job.src_addr, job.src_addr + 63, 0)
    case.ring(session)
    case.emit("holdwait", hold, 1, RACE_WAIT)
    return job, index


def completion_race_round(case, ref, kind, at, primary, other=None):
    """One completion write fault of the primary session with job k + 1 done, and the
    racing event of the round at an offset from its response. The other session's held
    read is set up last, because its SB holds up the SBs behind it in the pipeline, and
    its held completion has no job behind it, because a job-end that waits for it holds
    up the completions of every other session."""
    if kind == "write_other":
        other_jobs, other_indices = held_completion(case, other, ref, 1, count=1)
    jobs, indices = held_completion(case, primary, ref, 0)
    if kind == "read_other":
        other_job, other_index = held_read(case, other, ref, 1, True)
        follower = race_job(case, other, ref, -1)
        follower_index = case.put_job(other, follower)
        case.ring(other)
        case.emit("pollge", reg(other, "HEAD"), follower_index + 1, RACE_WAIT)
    elif kind in ("abort_other", "reset_other"):
        other_job, other_index = held_read(case, other, ref, 1, False)
    case.emit("wait", 0x200)

    case.emit("race", RACE_LEAD)
    case.emit("releaseat", 0, RACE_AT)
    command = {"abort_same": (primary, CMD_ABORT), "resume_same": (primary, CMD_RESUME),
               "reset_same": (primary, CMD_RESET), "abort_other": (other, CMD_ABORT),
               "reset_other": (other, CMD_RESET)}.get(kind)
    if kind in ("read_other", "write_other"):
        case.emit("releaseat", 1, RACE_AT + at)
    if command is not None:
        case.emit("apbwat", RACE_AT + at, reg(command[0], "CMD"), command[1])
    case.emit("racewait", 0, RACE_AT, RACE_WAIT)
    if kind in ("read_other", "write_other"):
        case.emit("racewait", 1, RACE_AT + at, RACE_WAIT)

    # primary session
    if kind == "abort_same":
        # Either goes first, and ERROR shows which. Job k + 1 ends FLUSHED both
        # ways, because the completion fault re-codes an ABORTED job-end whose
        # completion was not issued.
        case.wait_completions(primary, indices[-1] + 1, timeout=RACE_WAIT)
        case.wait_state(primary, HALTED, timeout=RACE_WAIT)
        case.apbr(reg(primary, "CPL_COUNT"), indices[-1] + 1)
        outcome(case, primary, indices[1], (model.ABORTED, model.FLUSHED),
                (model.WRITE_ERROR, model.FLUSHED))
        for job in jobs:
            job.cost = case.sessions[primary].cost
        model.run_job(case.memory, case.expect, jobs[0], indices[0])
        model.run_job(case.memory, case.expect, jobs[1], indices[1])
        care = np.full(model.CPL_BYTES, 0xFF, dtype=np.uint8)
        care[0] = 0
        case.expect.put(case.cpl_addr(primary, indices[1]),
                        model.completion_image(model.OK, 1, jobs[1].tag, indices[1]), care=care)
        case.expect_killed(primary, indices[2], jobs[2], model.FLUSHED)
        resume_idle(case, primary)
    elif kind == "reset_same":
        # job k + 1 may be flushed before the reset, never completed otherwise
        case.wait_state(primary, IDLE, timeout=RACE_WAIT)
        case.apbr(reg(primary, "HEAD"), 0)
        case.apbr(reg(primary, "CPL_COUNT"), 0)
        case.check_status(primary, IDLE, 0)
        for job in jobs:
            job.cost = case.sessions[primary].cost
        model.run_job(case.memory, case.expect, jobs[0], indices[0])
        model.run_job(case.memory, case.expect, jobs[1], indices[1])
        case.expect.put(case.cpl_addr(primary, indices[1]),
                        model.completion_image(model.FLUSHED, 1, jobs[1].tag, indices[1]),
                        optional=True)
        model.run_job(case.memory, case.expect, jobs[2], indices[2], optional=True)
        care = np.full(model.CPL_BYTES, 0xFF, dtype=np.uint8)
        care[4:8] = 0
        case.expect.put(case.cpl_addr(primary, indices[2]),
                        model.completion_image(model.FLUSHED, 0, jobs[2].tag, indices[2]),
                        care=care, optional=True)
    elif kind == "resume_same":
        # RESUME before the fault is ignored, after it the session runs out to IDLE
        case.wait_completions(primary, indices[-1] + 1, timeout=RACE_WAIT)
        case.apbw(reg(primary, "CMD"), CMD_RESUME)
        expect_completion_fault(case, primary, jobs, indices, state=IDLE)
    else:
        expect_completion_fault(case, primary, jobs, indices)
        resume_idle(case, primary)

    # other session
    if kind == "read_other":
        case.wait_state(other, HALTED, timeout=RACE_WAIT)
        case.wait_completions(other, follower_index + 1, timeout=RACE_WAIT)
        case.check_status(other, HALTED, model.READ_ERROR)
        case.expect_killed(other, other_index, other_job, model.READ_ERROR)
        case.expect_killed(other, follower_index, follower, model.FLUSHED)
        resume_idle(case, other)
    elif kind == "write_other":
        case.wait_state(other, HALTED, timeout=RACE_WAIT)
        case.wait_completions(other, other_indices[0] + 1, timeout=RACE_WAIT)
        case.apbr(reg(other, "HEAD"), other_indices[0] + 1)
        case.apbr(reg(other, "CPL_COUNT"), other_indices[0] + 1)
        case.check_status(other, HALTED, model.WRITE_ERROR)
        other_jobs[0].cost = case.sessions[other].cost
        model.run_job(case.memory, case.expect, other_jobs[0], other_indices[0])
        resume_idle(case, other)
    elif kind == "abort_other":
        case.wait_state(other, HALTED, timeout=RACE_WAIT)
        case.emit("release", 1)
        case.wait_completions(other, other_index + 1, timeout=RACE_WAIT)
        case.check_status(other, HALTED, model.ABORTED)
        case.expect_killed(other, other_index, other_job, model.ABORTED)
        resume_idle(case, other)
    elif kind == "reset_other":
        case.emit("wait", 0x100)
        case.check_status(other, RESETTING, 0)
        case.emit("release", 1)
        case.wait_state(other, IDLE, timeout=RACE_WAIT)
        case.apbr(reg(other, "HEAD"), 0)
        case.apbr(reg(other, "CPL_COUNT"), 0)
        case.expect_untouched(case.cpl_addr(other, other_index), model.CPL_BYTES)


def case_completion_write_fault_race():
    """A completion write takes SLVERR while the next job of its session is done and
    waits for it. The response meets another session's read or completion write fault,
    and ABORT, RESUME and RESET of the same session or of another one, at offsets from
    its cycle."""
    case = Case("completion_write_fault_race", 62)
    ref = race_frame(case)
    rounds = [("alone", 0)]
    rounds += [("read_other", at) for at in (-2, -1, 0, 1, 2)]
    rounds += [("write_other", at) for at in (-2, -1, 1, 2)]
    rounds += [(kind, at) for kind in ("abort_same", "resume_same", "reset_same")
               for at in COMMAND_SWEEP]
    rounds += [(kind, at) for kind in ("abort_other", "reset_other") for at in (-1, 0, 1)]

    # one session for each kind of round, resumed between rounds, except where a
    # session reset would restart its ring
    sessions = iter(range(32))
    shared = {}
    for kind, _ in rounds:
        if kind not in shared:
            shared[kind] = next(sessions)
            if kind in ("read_other", "write_other", "abort_other", "reset_other"):
                shared[kind] = (shared[kind], next(sessions))
    plan = []
    for kind, at in rounds:
        primary = shared[kind]
        other = None
        if isinstance(primary, tuple):
            primary, other = primary
        if kind == "reset_same":
            primary = next(sessions)
        if kind == "reset_other":
            other = next(sessions)
        plan.append((kind, at, primary, other))
    for session in sorted({s for _, _, p, o in plan for s in (p, o) if s is not None}):
        case.add_session(session, ring_log2=6)
    case.enable()
    for kind, at, primary, other in plan:
        completion_race_round(case, ref, kind, at, primary, other)
    return case


LONG_HOLD = 20000


def late_completion_round(case, session, ref, held, crowd=None):
    """The last job of a session, whose completion write takes SLVERR after the memory
    held its response for a number of cycles, or with 0 until it is released. A crowd
    round places an event of another session at an offset from that response: a read or
    a record write error response, or ABORT."""
    job = race_job(case, session, ref, 1)
    index = case.put_job(session, job)
    slot = case.cpl_addr(session, index)
    case.emit("injectw", slot, SLVERR)
    case.emit("hold", 0, 2, slot, slot + 31, held)
    case.ring(session)
    case.emit("holdwait", 0, 1, RACE_WAIT)
    if crowd is not None:
        kind, other, at = crowd
        other_job = race_job(case, other, ref, -1)
        other_index = case.put_job(other, other_job)
        code = fault_hold(case, 1, other, other_index, other_job,
                          {"abort": "read", "read": "read", "record": "record"}[kind])
        if kind == "abort":
            case.emit("clear", other_job.src_addr, 0)
        case.ring(other)
        case.emit("holdwait", 1, 1, RACE_WAIT)
        case.emit("wait", 0x200)
    if held == 0:
        if crowd is None:
            case.emit("wait", LONG_HOLD)
        case.check_status(session, RUNNING, 0)
        case.apbr(reg(session, "CPL_COUNT"), index)
        case.emit("race", RACE_LEAD)
        case.emit("releaseat", 0, RACE_AT)
        if crowd is not None and kind != "abort":
            case.emit("releaseat", 1, RACE_AT + at)

    # RUNNING until the fault halts the session, never IDLE
    if crowd is not None and kind == "abort":
        case.emit("apbwat", RACE_AT + at, reg(other, "CMD"), CMD_ABORT)
    case.emit("pollpath", reg(session, "STATUS"), 3, HALTED, RUNNING, RACE_WAIT)
    if held == 0:
        case.emit("racewait", 0, RACE_AT, RACE_WAIT)
    case.wait_completions(session, index + 1, timeout=RACE_WAIT)
    case.apbr(reg(session, "HEAD"), index + 1)
    case.apbr(reg(session, "CPL_COUNT"), index + 1)
    case.check_status(session, HALTED, model.WRITE_ERROR)
    case.apbr(reg(session, "IRQ_PENDING"), 2, 2)
    case.apbw(reg(session, "IRQ_PENDING"), 1)
    case.emit("irq", session, 1)
    job.cost = case.sessions[session].cost
    model.run_job(case.memory, case.expect, job, index)

    # the other session halts with its own code
    if crowd is not None:
        if kind == "abort":
            case.wait_state(other, HALTED, timeout=RACE_WAIT)
            case.emit("release", 1)
            code = model.ABORTED
        else:
            case.emit("racewait", 1, RACE_AT + at, RACE_WAIT)
        case.wait_state(other, HALTED, timeout=RACE_WAIT)
        case.wait_completions(other, other_index + 1, timeout=RACE_WAIT)
        case.check_status(other, HALTED, code)
        other_job.cost = case.sessions[other].cost
        case.expect_killed(other, other_index, other_job, code)
        resume_idle(case, other)
    resume_idle(case, session)


def case_late_completion_fault_idle():
    """Sections 7.5 and 4.2: a completion write fault of a session's last job halts the
    session with WRITE_ERROR, with the response held 32 cycles, just past the memory's
    longest write latency, and 20,000 cycles, and with a read or record write error
    response or an ABORT of another session near that response. STATE is polled back
    to back from the hold to the halt."""
    case = Case("late_completion_fault_idle", 63)
    ref = race_frame(case)
    crowds = [("read", at) for at in (-2, -1, 0, 1)]
    crowds += [("record", at) for at in (-2, -1, 1)]
    crowds += [("abort", at) for at in (-2, -1, 0, 1)]
    others = {"read": 30, "record": 31, "abort": 29}
    for session in list(range(2 + len(crowds))) + sorted(others.values()):
        case.add_session(session)
    case.enable()
    late_completion_round(case, 0, ref, 32)
    late_completion_round(case, 1, ref, 0)
    for session, (kind, at) in enumerate(crowds, 2):
        late_completion_round(case, session, ref, 0, (kind, others[kind], at))
    return case


def fault_hold(case, hold, session, index, job, kind):
    """SLVERR on one transfer of a job, held by the memory until released."""
    if kind == "completion":
        slot = case.cpl_addr(session, index)
        case.emit("injectw", slot, SLVERR)
        case.emit("hold", hold, 2, slot, slot + 31, 0)
        return model.WRITE_ERROR
    if kind == "record":
        case.emit("injectw", job.record_addr, SLVERR)
        case.emit("hold", hold, 2, job.record_addr, job.record_addr + 31, 0)
        return model.WRITE_ERROR
    case.emit("inject", job.src_addr, SLVERR)
    case.emit("hold", hold, 1, job.src_addr, job.src_addr + 63, 0)
    return model.READ_ERROR


def held_pair(case, session, ref, kinds):
    """Jobs k to k + 2 of one SB, all admitted, with a held fault of each kind given, in
    job order from job k, on holds 0, 1 and so on."""
    jobs = [race_job(case, session, ref, 2 - 2 * n) for n in range(3)]
    indices = [case.put_job(session, job) for job in jobs]
    codes = [fault_hold(case, hold, session, indices[number], jobs[number], kind)
             for hold, (number, kind) in enumerate(kinds)]
    case.ring(session)
    for hold in range(len(kinds)):
        case.emit("holdwait", hold, 1, RACE_WAIT)
    case.emit("pollge", reg(session, "HEAD"), indices[-1] + 1, RACE_WAIT)
    case.emit("wait", 0x200)
    case.apbr(reg(session, "STATUS"), RUNNING, 3)
    return jobs, indices, codes


def expect_older_fault(case, session, jobs, indices, older, errors):
    """Job k with its own fault, jobs k + 1 and k + 2 flushed, and ERROR one of the two
    codes given."""
    case.wait_completions(session, indices[-1] + 1, timeout=RACE_WAIT)
    case.wait_state(session, HALTED, timeout=RACE_WAIT)
    case.apbr(reg(session, "HEAD"), indices[-1] + 1)
    case.apbr(reg(session, "CPL_COUNT"), indices[-1] + 1)
    case.apbr(reg(session, "IRQ_PENDING"), 2, 2)
    for job in jobs:
        job.cost = case.sessions[session].cost
    if older == "completion":
        model.run_job(case.memory, case.expect, jobs[0], indices[0])
    else:
        outcome(case, session, indices[0], (errors[0], model.WRITE_ERROR),
                (errors[1], model.WRITE_ERROR))
        case.expect_killed(session, indices[0], jobs[0], model.WRITE_ERROR)
    for index, job in zip(indices[1:], jobs[1:]):
        outcome(case, session, index, (errors[0], model.FLUSHED), (errors[1], model.FLUSHED))
        case.expect_killed(session, index, job, model.FLUSHED)
    resume_idle(case, session)


def fault_order_round(case, session, ref, older, younger, order):
    """A fault of job k and a fault of job k + 1, the younger one taken first, both
    released in one cycle, or released in consecutive cycles in either order."""
    jobs, indices, codes = held_pair(case, session, ref, [(0, older), (1, younger)])
    if order == "before":
        case.emit("release", 1)
        case.wait_state(session, HALTED, timeout=RACE_WAIT)
        case.check_status(session, HALTED, codes[1])
        case.emit("release", 0)
        errors = (codes[1], codes[1])
    else:
        lead = {"same": (0, 0), "younger": (1, 0), "older": (0, 1)}[order]
        case.emit("race", RACE_LEAD)
        for hold in (0, 1):
            case.emit("releaseat", hold, RACE_AT + lead[hold])
        for hold in (0, 1):
            case.emit("racewait", hold, RACE_AT + lead[hold], RACE_WAIT)
        errors = (codes[0], codes[1]) if order == "younger" else (codes[0], codes[0])
    expect_older_fault(case, session, jobs, indices, older, errors)


def case_fault_order_two_jobs():
    """Section 7.5: faults of two jobs of one session take effect in job order. A record
    write fault of job k + 1 is taken before, or released beside, the completion write
    fault of job k, and a source read fault of job k + 1 before or beside a record write
    fault of job k. Job k + 1 always completes FLUSHED. ERROR keeps the first halt's code
    when the session halted before job k's fault (rule R9), takes job k's code when both
    responses come in one cycle or job k's comes first, and may be either when job
    k + 1's comes one cycle ahead."""
    case = Case("fault_order_two_jobs", 64)
    ref = race_frame(case)
    rounds = [("completion", "record", order) for order in ("before", "younger", "older")]
    rounds += [("record", "read", order) for order in ("before", "same", "younger", "older")]
    for session in range(2):
        case.add_session(session, ring_log2=6)
    case.enable()
    for older, younger, order in rounds:
        fault_order_round(case, 0 if older == "completion" else 1, ref, older, younger, order)
    return case


def abort_two_faults_round(case, session, ref, at, read_lead):
    """Job k's completion write and job k + 2's first source row take SLVERR, held by the
    memory. Job k + 1 is done and waits for job k's completion, so ABORT's first job is
    k + 1. The read is released read_lead cycles before the write response, and ABORT is
    written at an offset from the write response."""
    jobs, indices, _ = held_pair(case, session, ref, [(0, "completion"), (2, "read")])
    case.emit("race", RACE_LEAD)
    case.emit("releaseat", 0, RACE_AT)
    case.emit("releaseat", 1, RACE_AT - read_lead)
    case.emit("apbwat", RACE_AT + at, reg(session, "CMD"), CMD_ABORT)
    case.emit("racewait", 0, RACE_AT, RACE_WAIT)
    case.emit("racewait", 1, RACE_AT - read_lead, RACE_WAIT)

    # job k's fault flushes k + 1 and k + 2 in every order
    if at == 0 and read_lead == 0:
        errors = (model.WRITE_ERROR, model.WRITE_ERROR)
    elif read_lead == 0:
        errors = (model.WRITE_ERROR, model.ABORTED)
    else:
        errors = (model.WRITE_ERROR, model.READ_ERROR)
    expect_older_fault(case, session, jobs, indices, "completion", errors)


def case_abort_two_faults():
    """Rule R8 with two faults of one session: the completion write fault of job k and a
    read fault of job k + 2 meet an ABORT whose first job is k + 1. In the round where
    all three fall in one cycle the fault of job k goes first, so the session halts with
    WRITE_ERROR and jobs k + 1 and k + 2 complete FLUSHED. Around that cycle ERROR may
    take the code of the event that arrived first, and the job codes stay the same."""
    case = Case("abort_two_faults", 65)
    ref = race_frame(case)
    case.add_session(0, ring_log2=6)
    case.enable()
    for at, read_lead in [(0, 0), (-1, 0), (1, 0), (0, 1), (0, 2), (1, 1), (2, 2)]:
        abort_two_faults_round(case, 0, ref, at, read_lead)
    return case


def resume_fault_round(case, session, ref, at):
    """Job k + 1's source read fault halts the session with READ_ERROR while job k's
    record write response is held with SLVERR. RESUME is written at an offset from that
    response, or well before or after it."""
    jobs, indices, _ = held_pair(case, session, ref, [(0, "record"), (1, "read")])
    case.emit("release", 1)
    case.wait_state(session, HALTED, timeout=RACE_WAIT)
    case.check_status(session, HALTED, model.READ_ERROR)
    command = reg(session, "CMD")
    if at == "before":
        case.apbw(command, CMD_RESUME)
        case.check_status(session, RUNNING, model.READ_ERROR)
        case.emit("wait", 0x100)
        case.emit("release", 0)
    elif at == "after":
        case.emit("release", 0)
        case.emit("wait", 0x100)
        case.check_status(session, HALTED, model.READ_ERROR)
        case.apbw(command, CMD_RESUME)
    else:
        case.emit("race", RACE_LEAD)
        case.emit("releaseat", 0, RACE_AT)
        case.emit("apbwat", RACE_AT + at, command, CMD_RESUME)
        case.emit("racewait", 0, RACE_AT, RACE_WAIT)

    # The fault first leaves HALTED and READ_ERROR, and RESUME then runs the session
    # out to IDLE. RESUME first lets the fault halt the session again.
    case.wait_completions(session, indices[-1] + 1, timeout=RACE_WAIT)
    case.emit("wait", 0x100)
    fault_first = IDLE | model.READ_ERROR << 8
    resume_first = HALTED | model.WRITE_ERROR << 8
    if at == "after" or at == 0:
        allowed = (fault_first, fault_first)
    elif at == "before":
        allowed = (resume_first, resume_first)
    else:
        allowed = (fault_first, resume_first)
    case.emit("apbr2", reg(session, "STATUS"), 0xF03, *allowed)
    case.apbr(reg(session, "HEAD"), indices[-1] + 1)
    case.apbr(reg(session, "CPL_COUNT"), indices[-1] + 1)
    errors = tuple(code >> 8 for code in allowed)
    outcome(case, session, indices[0], (errors[0], model.WRITE_ERROR),
            (errors[1], model.WRITE_ERROR))
    for job in jobs:
        job.cost = case.sessions[session].cost
    case.expect_killed(session, indices[0], jobs[0], model.WRITE_ERROR)
    for index, job in zip(indices[1:], jobs[1:]):
        outcome(case, session, index, (errors[0], model.FLUSHED), (errors[1], model.FLUSHED))
        case.expect_killed(session, index, job, model.FLUSHED)
    resume_idle(case, session)


def case_resume_beside_fault():
    """A RESUME and the record write fault of job k, admitted before the halt by job
    k + 1 and not killed. A fault that comes first, or in the RESUME's cycle, is taken in
    HALTED: job k completes WRITE_ERROR, jobs k + 1 and k + 2 FLUSHED, and ERROR keeps
    READ_ERROR. A fault after the RESUME halts the session again with WRITE_ERROR."""
    case = Case("resume_beside_fault", 66)
    ref = race_frame(case)
    case.add_session(0, ring_log2=6)
    case.enable()
    for at in ["before", -2, -1, 0, 1, 2, "after"]:
        resume_fault_round(case, 0, ref, at)
    return case


# =============================================================================
# Invalid descriptor behind an older fault
# =============================================================================

BAD_FIELDS = {"read": ("magic", 0x44), "record": ("range_y", 33),
              "completion": ("reserved", {12: 1}), "two": ("width", 15),
              "abort": ("search_en", 0), "resume": ("magic", 0x4C)}


def expect_bad_round(case, session, kills, jobs, indices, bad, completion_faulted):
    """Completions from the kill rules of the model. The invalid job has no SB, so its
    completion has RECORDS 0 and its record area stays untouched."""
    for index, job in zip(indices, jobs):
        job.cost = case.sessions[session].cost
        code = kills.code(index)
        if index == bad:
            case.expect.put(case.cpl_addr(session, index),
                            model.completion_image(code, 0, job.tag, index))
        elif index == completion_faulted:
            model.run_job(case.memory, case.expect, job, index)
        elif code == model.OK:
            case.expect_jobs(session, index, index + 1)
        else:
            case.expect_killed(session, index, job, code)


def bad_desc_round(case, session, bystander, ref, variant):
    """Job k takes SLVERR on its first source row, first record burst or completion write,
    held by the memory. The invalid descriptor behind it, at k + 1 or at k + 2 behind a
    valid job, halts the session with BAD_DESCRIPTOR while the response is held, and one
    valid job is rung behind it. The abort round writes ABORT in HALTED, and the resume
    round resumes the session before the release. The bystander runs one job meanwhile."""
    kind = {"record": "record", "completion": "completion"}.get(variant, "read")
    jobs = [race_job(case, session, ref, 2)]
    if variant == "two":
        jobs.append(race_job(case, session, ref, -1))
    bad_job = race_job(case, session, ref, 0)
    record_low, record_high = case.record_area(bad_job)
    setattr(bad_job, *BAD_FIELDS[variant])
    jobs += [bad_job, race_job(case, session, ref, -2)]
    for number, job in enumerate(jobs):
        job.tag = (session << 24) | 0x5A0000 | (case.tails[session] + number)
    indices = [case.put_job(session, job) for job in jobs]
    bad, last = indices[-2], indices[-1]
    code = fault_hold(case, 0, session, indices[0], jobs[0], kind)
    other = race_job(case, bystander, ref, 1)
    other_index = case.put_job(bystander, other)
    case.expect_untouched(record_low, record_high + 1 - record_low)

    kills = model.SessionKills()
    for index in indices[:-1]:
        kills.admit(index)
    case.ring(session)
    case.ring(bystander)

    # halted by the invalid job with job k's response still held
    case.emit("holdwait", 0, 1, RACE_WAIT)
    case.wait_state(session, HALTED, timeout=RACE_WAIT)
    kills.fault(bad, model.BAD_DESCRIPTOR)
    case.check_status(session, HALTED, model.BAD_DESCRIPTOR)
    case.apbr(reg(session, "IRQ_PENDING"), 2, 2)
    case.emit("wait", 0x100)
    case.apbr(reg(session, "HEAD"), bad + 1)
    case.apbr(reg(session, "CPL_COUNT"), indices[0])
    case.emit("held", 0, 1)
    if variant == "abort":
        case.apbw(reg(session, "CMD"), CMD_ABORT)
        case.emit("wait", 0x40)
        case.check_status(session, HALTED, model.BAD_DESCRIPTOR)
    if variant == "resume":
        case.apbw(reg(session, "IRQ_PENDING"), 3)
        case.apbw(reg(session, "CMD"), CMD_RESUME)
        kills.resume()
        kills.admit(last)
        case.emit("pollge", reg(session, "HEAD"), last + 1, RACE_WAIT)
        case.check_status(session, RUNNING, model.BAD_DESCRIPTOR)

    # the older fault re-codes every later job, the invalid one included
    case.emit("release", 0)
    if kind == "completion":
        kills.completion_fault(indices[0], code)
    else:
        kills.fault(indices[0], code)
    done = last + 1 if variant == "resume" else bad + 1
    case.wait_completions(session, done, timeout=RACE_WAIT)
    case.wait_state(session, HALTED, timeout=RACE_WAIT)
    case.emit("wait", 0x100)
    case.check_status(session, HALTED, kills.error)
    case.apbr(reg(session, "HEAD"), done)
    case.apbr(reg(session, "CPL_COUNT"), done)
    case.apbr(reg(session, "IRQ_PENDING"), 2, 2)
    admitted = len(indices) if variant == "resume" else len(indices) - 1
    expect_bad_round(case, session, kills, jobs[:admitted], indices[:admitted], bad,
                     indices[0] if kind == "completion" else None)

    # the job behind the invalid one runs only after RESUME
    if variant != "resume":
        kills.resume()
        kills.admit(last)
    resume_idle(case, session)
    case.wait_completions(session, last + 1, timeout=RACE_WAIT)
    case.check_status(session, IDLE, kills.error)
    if variant != "resume":
        case.expect_jobs(session, last, last + 1)

    # nothing seen by the bystander
    case.wait_completions(bystander, other_index + 1, timeout=RACE_WAIT)
    case.wait_state(bystander, IDLE, timeout=RACE_WAIT)
    case.check_status(bystander, IDLE, 0)
    case.apbr(reg(bystander, "IRQ_PENDING"), 1, 3)
    case.expect_jobs(bystander, other_index, other_index + 1)


def case_bad_desc_recoded_by_older_fault():
    """Sections 5.3, 7.5 and 9.2 and rule R9: an invalid descriptor halts the session with
    BAD_DESCRIPTOR while a fault of an older job is held by the memory. When the fault is
    taken, the older job completes with its code and every later admitted job, the invalid
    one included, FLUSHED, in index order, and ERROR keeps BAD_DESCRIPTOR. ABORT in HALTED
    is ignored. After a RESUME given before the release (R18), the fault halts the session
    again with its own code. Another session runs beside it and sees nothing."""
    case = Case("bad_desc_recoded_by_older_fault", 67)
    ref = race_frame(case)
    for session in (0, 1):
        case.add_session(session, ring_log2=6)
    case.emit("irqallow", 0x3, 0)
    case.enable()
    for variant in ("read", "record", "completion", "two", "abort", "resume"):
        bad_desc_round(case, 0, 1, ref, variant)
    return case


# =============================================================================
# ABORT beside the fault of a killed job
# =============================================================================

KILLED_FAULT_SWEEP = (-4, -3, -2, -1, 0, 1, 2, 3, 4, 6, 8, 12, 16, 24)


def killed_fault_abort_round(case, session, ref, at):
    """Job k's read fault halts the session while job k + 1's first source row is held
    with SLVERR, which keeps job k + 1's FLUSHED completion back. After RESUME job k + 2
    runs with its first source row held. The killed job's response is released and ABORT
    written at an offset from it. The fault changes nothing. An ABORT written before the
    response takes job k + 1 as its first job, which keeps FLUSHED, so job k + 2 completes
    FLUSHED. From the response on, job k + 1's completion can be issued before the ABORT
    takes effect (rule R7), and job k + 2 then completes ABORTED."""
    jobs = [race_job(case, session, ref, 2 - 2 * n) for n in range(3)]
    indices = [case.put_job(session, job) for job in jobs[:2]]
    kills = model.SessionKills()
    for hold, job in enumerate(jobs[:2]):
        fault_hold(case, hold, session, None, job, "read")
    case.ring(session)
    case.emit("holdwait", 0, 1, RACE_WAIT)
    case.emit("holdwait", 1, 1, RACE_WAIT)
    case.emit("pollge", reg(session, "HEAD"), indices[-1] + 1, RACE_WAIT)
    for index in indices:
        kills.admit(index)
    case.emit("release", 0)
    kills.fault(indices[0], model.READ_ERROR)
    case.wait_state(session, HALTED, timeout=RACE_WAIT)
    case.wait_completions(session, indices[0] + 1, timeout=RACE_WAIT)
    case.emit("held", 1, 1)

    # job k + 2 open after RESUME
    indices.append(case.put_job(session, jobs[2]))
    case.emit("hold", 2, 1, jobs[2].src_addr, jobs[2].src_addr + 63, 0)
    case.ring(session)
    case.apbw(reg(session, "IRQ_PENDING"), 3)
    case.apbw(reg(session, "CMD"), CMD_RESUME)
    kills.resume()
    kills.admit(indices[2])
    case.emit("holdwait", 2, 1, RACE_WAIT)
    case.emit("pollge", reg(session, "HEAD"), indices[-1] + 1, RACE_WAIT)
    case.check_status(session, RUNNING, model.READ_ERROR)

    case.emit("race", RACE_LEAD)
    case.emit("releaseat", 1, RACE_AT)
    case.emit("apbwat", RACE_AT + at, reg(session, "CMD"), CMD_ABORT)
    case.emit("racewait", 1, RACE_AT, RACE_WAIT)
    kills.fault(indices[1], model.READ_ERROR)
    kills.abort(indices[1])

    case.wait_state(session, HALTED, timeout=RACE_WAIT)
    case.check_status(session, HALTED, model.ABORTED)
    case.emit("release", 2)
    case.wait_completions(session, indices[-1] + 1, timeout=RACE_WAIT)
    case.emit("wait", 0x100)
    case.check_status(session, HALTED, model.ABORTED)
    case.apbr(reg(session, "HEAD"), indices[-1] + 1)
    case.apbr(reg(session, "CPL_COUNT"), indices[-1] + 1)
    case.apbr(reg(session, "IRQ_PENDING"), 3, 3)
    for index, job in zip(indices[:2], jobs):
        job.cost = case.sessions[session].cost
        case.expect_killed(session, index, job, kills.code(index))
    last = model.ABORTED if at > -2 else model.FLUSHED
    outcome(case, session, indices[2], (model.ABORTED, model.FLUSHED), (model.ABORTED, last))
    jobs[2].cost = case.sessions[session].cost
    expect_code_free(case, session, indices[2], jobs[2])
    resume_idle(case, session)


def case_abort_beside_killed_fault():
    """Rules R7 and R8 and section 9.3 for an ABORT written beside the late read fault of
    a job killed before a RESUME. The fault changes nothing and the ABORT halts the
    session with ABORTED at every offset. Job k + 2 completes FLUSHED while the killed
    job is the oldest without an issued completion, and ABORTED once that completion can
    be issued first."""
    case = Case("abort_beside_killed_fault", 68)
    ref = race_frame(case)
    case.add_session(0, ring_log2=6)
    case.enable()
    for at in KILLED_FAULT_SWEEP:
        killed_fault_abort_round(case, 0, ref, at)
    return case


# =============================================================================
# Older fault against the fetch of an invalid descriptor
# =============================================================================

BAD_FETCH_SWEEP = {"record": range(-6, 7), "read": (-6, -4, -3, 1, 2, 4, 6)}

# A flushed job-end leaves the descriptor engine within 33 cycles and the result
# writer within 8. The pipeline between them has no bound of its own, so one SB
# period of the search rate target stands in for it, with the memory's longest
# write latency. The job-end passes the pipeline behind the SB of the bystander
# session's job, so the time-out starts once that job's completion is counted.
FLUSH_WAIT = 33 + 4387 + 8 + 30


def halt_outcome(case, session, index, timeout, allowed, tie=False):
    """Wait for CPL_COUNT to reach HEAD and STATE to leave RUNNING, then require one of
    the allowed (HEAD, STATE, ERROR, code) outcomes, the code read from completion slot
    index. With tie, only the outcome the previous call matched is allowed."""
    case.emit("haltoutcome", session, case.cpl_addr(session, index), timeout, int(tie),
              len(allowed))
    for head, state, error, code in allowed:
        case.emit(head & 0xFFFF, state, error, code)


def bad_fetch_round(case, session, bystander, ref, kind, at):
    """Job k takes SLVERR on its first record burst or first source row, held by the
    memory, and the fetch of the invalid descriptor k + 1 is held as well. Job k's fault
    is raised at the race origin and the fetch's first beat at an offset from it. A fetch
    still in flight when the fault is taken is discarded, HEAD stays at k + 1, the fault
    halts the session, and the invalid descriptor is fetched again after RESUME. A fetch
    completed before admits job k + 1, and job k's fault gives it FLUSHED. ERROR then
    takes BAD_DESCRIPTOR or job k's code, whichever halt is taken first."""
    lead = race_job(case, session, ref, 2)
    bad_job = race_job(case, session, ref, 0)
    bad_job.magic = 0x44
    record_low, record_high = case.record_area(bad_job)
    first = case.put_job(session, lead)
    bad = case.put_job(session, bad_job)
    code = fault_hold(case, 0, session, first, lead, kind)
    slot = case.sessions[session].desc_base + 64 * (bad % case.sessions[session].entries)
    case.emit("hold", 1, 1, slot, slot + 63, 0)
    other = race_job(case, bystander, ref, 1)
    other_index = case.put_job(bystander, other)
    case.expect_untouched(record_low, record_high + 1 - record_low)
    case.ring(session)
    case.ring(bystander)
    case.emit("holdwait", 0, 1, RACE_WAIT)
    case.emit("holdwait", 1, 1, RACE_WAIT)
    case.emit("wait", 0x80)
    case.apbr(reg(session, "HEAD"), bad)
    case.apbr(reg(session, "STATUS"), RUNNING, 3)

    # the read fault is raised on its second beat
    case.emit("race", RACE_LEAD)
    fault_at = RACE_AT - 1 if kind == "read" else RACE_AT
    case.emit("releaseat", 0, fault_at)
    case.emit("releaseat", 1, RACE_AT + at)
    case.emit("racewait", 0, fault_at, RACE_WAIT)
    case.emit("racewait", 1, RACE_AT + at, RACE_WAIT)

    # fetch discarded, admitted and halted first, or admitted behind job k's halt
    case.wait_completions(session, bad, timeout=RACE_WAIT)
    case.wait_state(session, HALTED, timeout=RACE_WAIT)
    case.wait_completions(bystander, other_index + 1, timeout=RACE_WAIT)
    halt_outcome(case, session, bad, FLUSH_WAIT,
                 [(bad, HALTED, code, model.POISON),
                  (bad + 1, HALTED, model.BAD_DESCRIPTOR, model.FLUSHED),
                  (bad + 1, HALTED, code, model.FLUSHED)])
    case.apbr(reg(session, "IRQ_PENDING"), 2, 2)
    lead.cost = case.sessions[session].cost
    case.expect_killed(session, first, lead, code)
    outcome(case, session, first, (code, code), (model.BAD_DESCRIPTOR, code))

    # The discarded fetch is read again and halts with BAD_DESCRIPTOR. The admitted one
    # leaves nothing to fetch, so RESUME runs the session out to IDLE.
    case.apbw(reg(session, "IRQ_PENDING"), 3)
    case.apbw(reg(session, "CMD"), CMD_RESUME)
    case.wait_completions(session, bad + 1, timeout=RACE_WAIT)
    halt_outcome(case, session, bad, FLUSH_WAIT,
                 [(bad + 1, HALTED, model.BAD_DESCRIPTOR, model.BAD_DESCRIPTOR),
                  (bad + 1, IDLE, model.BAD_DESCRIPTOR, model.FLUSHED),
                  (bad + 1, IDLE, code, model.FLUSHED)], tie=True)
    care = np.full(model.CPL_BYTES, 0xFF, dtype=np.uint8)
    care[0] = 0
    case.expect.put(case.cpl_addr(session, bad),
                    model.completion_image(model.BAD_DESCRIPTOR, 0, bad_job.tag, bad), care=care)
    resume_idle(case, session)

    # nothing seen by the bystander
    case.wait_state(bystander, IDLE, timeout=RACE_WAIT)
    case.check_status(bystander, IDLE, 0)
    case.apbr(reg(bystander, "IRQ_PENDING"), 1, 3)
    case.apbw(reg(bystander, "IRQ_PENDING"), 3)
    case.expect_jobs(bystander, other_index, other_index + 1)


def case_bad_fetch_beside_fault():
    """Section 9.2 and rule R9 at the top level: an older job's record write or read
    fault raised at a sweep of offsets around the last beat of the invalid descriptor's
    fetch. Every offset ends with HEAD at k + 1 and ERROR with job k's code, or HEAD at
    k + 2, job k + 1 FLUSHED and ERROR either BAD_DESCRIPTOR or job k's code, and job
    k + 1's completion is written without RESUME. Job k always has its own code, and
    session 1 runs one job in each round and sees nothing."""
    case = Case("bad_fetch_beside_fault", 69)
    ref = race_frame(case)
    for session in (0, 1):
        case.add_session(session, ring_log2=6)
    case.enable()
    for kind, sweep in BAD_FETCH_SWEEP.items():
        for at in sweep:
            bad_fetch_round(case, 0, 1, ref, kind, at)
    return case


# =============================================================================
# ABORT put back behind a waiting RESUME
# =============================================================================

# The CMD write takes three wait states, so a RESUME whose access phase comes two
# cycles ahead of job k's response completes one cycle after it and waits for the
# fault from its first cycle. The ABORT's access phase can follow six cycles later
# at the earliest.
PUT_BACK_RESUME = -2
PUT_BACK_SWEEP = (6, 7, 8, 10)

# (cycles from job k's first record response to its others, cycle of job k + 1's read
# error response or None when job k + 1 halts the session)
PUT_BACK_FAULTS = ((1, None), (2, None), (1, 1), (2, 1), (3, 1), (2, -1))


def put_back_round(case, session, bystander, ref, at, tail, read_at):
    """Every record burst of job k takes SLVERR with its response held, and a source read
    fault of a later job halts the session: job k + 1's or, with read_at given, job
    k + 2's, while job k + 1's own source read error is held as well. Job k's first
    response is released at the race origin and its others tail cycles later, job
    k + 1's read at read_at, RESUME is written at PUT_BACK_RESUME and ABORT at an offset
    after RESUME. Job k's fault goes first and flushes every later job. RESUME waits for
    the session's faults, and an ABORT written while it waits joins the queue behind it
    and is put back after it. The ABORT halts the session again with ABORTED, and every
    job keeps its code, whether the ABORT's first job is k or, when job k's completion
    was issued first (rule R7), a later one."""
    jobs = [race_job(case, session, ref, 2 - 2 * n) for n in range(3)]
    indices = [case.put_job(session, job) for job in jobs]
    halting = 1 if read_at is None else 2
    kills = model.SessionKills()
    low, high = case.record_area(jobs[0])
    for addr in range(low, high + 1, 32):
        case.emit("injectw", addr, SLVERR)
    case.emit("hold", 0, 2, low, low + 31, 0)
    case.emit("hold", 2, 2, low + 32, high, 0)
    fault_hold(case, 1, session, indices[halting], jobs[halting], "read")
    releases = [(0, 0), (2, tail)]
    if read_at is not None:
        fault_hold(case, 3, session, indices[1], jobs[1], "read")
        releases.append((3, read_at))
    other = race_job(case, bystander, ref, 1)
    other_index = case.put_job(bystander, other)
    case.ring(session)
    case.ring(bystander)
    for hold in sorted([1] + [hold for hold, _ in releases]):
        case.emit("holdwait", hold, 1, RACE_WAIT)
    case.emit("pollge", reg(session, "HEAD"), indices[-1] + 1, RACE_WAIT)
    for index in indices:
        kills.admit(index)
    case.emit("wait", 0x200)
    case.apbr(reg(session, "STATUS"), RUNNING, 3)

    # a later job halts the session, job k still runs
    case.emit("release", 1)
    kills.fault(indices[halting], model.READ_ERROR)
    case.wait_state(session, HALTED, timeout=RACE_WAIT)
    case.check_status(session, HALTED, model.READ_ERROR)
    case.apbw(reg(session, "IRQ_PENDING"), 3)

    # job k's faults, RESUME and ABORT
    command = reg(session, "CMD")
    case.emit("race", RACE_LEAD)
    for hold, offset in releases:
        case.emit("releaseat", hold, RACE_AT + offset)
    case.emit("apbwat", RACE_AT + PUT_BACK_RESUME, command, CMD_RESUME)
    case.emit("apbwat", RACE_AT + PUT_BACK_RESUME + at, command, CMD_ABORT)
    for hold, offset in releases:
        case.emit("racewait", hold, RACE_AT + offset, RACE_WAIT)
    if read_at is not None and read_at < 0:
        kills.fault(indices[1], model.READ_ERROR)
    kills.fault(indices[0], model.WRITE_ERROR)
    kills.resume()
    kills.abort(indices[0])

    # halted again by the ABORT, job codes from the faults alone
    case.wait_completions(session, indices[-1] + 1, timeout=RACE_WAIT)
    case.wait_state(session, HALTED, timeout=RACE_WAIT)
    case.emit("wait", 0x100)
    case.check_status(session, HALTED, model.ABORTED)
    case.apbr(reg(session, "HEAD"), indices[-1] + 1)
    case.apbr(reg(session, "CPL_COUNT"), indices[-1] + 1)
    case.apbr(reg(session, "IRQ_PENDING"), 3, 3)
    for job in jobs:
        job.cost = case.sessions[session].cost
    for index in indices:
        outcome(case, session, index, (kills.error, kills.code(index)))
    case.expect_code(session, indices[0], jobs[0], kills.code(indices[0]))
    case.expect_faulted_records(session, jobs[0], failed={0})
    expect_codes(case, session, kills, dict(zip(indices[1:], jobs[1:])))
    resume_idle(case, session)

    # nothing seen by the bystander
    case.wait_completions(bystander, other_index + 1, timeout=RACE_WAIT)
    case.wait_state(bystander, IDLE, timeout=RACE_WAIT)
    case.check_status(bystander, IDLE, 0)
    case.apbr(reg(bystander, "IRQ_PENDING"), 1, 3)
    case.apbw(reg(bystander, "IRQ_PENDING"), 3)
    case.expect_jobs(bystander, other_index, other_index + 1)


def case_abort_put_back():
    """Sections 4.3 and 9.3 and rules R7, R8 and R18: an ABORT written while a RESUME of the
    halted session waits for the fault of an older job takes effect after the RESUME, put
    back into the command register once the session's faults are gone, and halts the
    session again with ABORTED. The ABORT's write is swept over the end of the RESUME's
    wait, beside one or two record write errors of job k and a read error of job k + 1.
    Session 1 runs one job in each round and sees nothing. The make target runs the case
    with +abort_put_back, so it fails unless at least one ABORT was put back."""
    case = Case("abort_put_back", 70)
    ref = race_frame(case)
    for session in (0, 1):
        case.add_session(session, ring_log2=7)
    case.emit("irqallow", 0x3, 0)
    case.enable()
    for tail, read_at in PUT_BACK_FAULTS:
        for at in PUT_BACK_SWEEP:
            put_back_round(case, 0, 1, ref, at, tail, read_at)
    return case


# Completion rings of the hold crowd lie side by side above the last session's region,
# each in a window of its own, so that one memory hold catches the completion writes of
# a run of sessions and nothing else of theirs.
CROWD_CPL = REGION + 32 * REGION_SIZE
CROWD_CPL_SIZE = 0x2000


def crowd_ring(case, session):
    """Move the completion ring and window 3 of a new session into the crowd area."""
    low = CROWD_CPL + CROWD_CPL_SIZE * session
    state = case.sessions[session]
    state.windows[3] = (low, low + CROWD_CPL_SIZE - 1, 0, 1)
    case.emit("win", session, 3, low, low + CROWD_CPL_SIZE - 1, 0, 1)
    case.second_ring(session, ring_log2=6, desc_base=state.desc_base, cpl_base=low)


def crowd_job(case, session, ref, shift):
    """One SB with its averaged writeback and no search."""
    src = shifted(case.rng, ref, shift, 1, 8)
    return case.make_job(session, src, ref, search_en=0, avg_writeback=1)


def hold_crowd_round(case, ref, target, writers, readers, avg_at, commands, doorbells,
                     fetchers=(), quiesce_end=0):
    """The target session's job-end k is held for a source read fault of its job k + 1
    while a crowd of other sessions' faults drains ahead of that fault. The AXI port
    drains its pending slots in turn over the sessions, so the crowd is made of the
    sessions that follow the target, each with its fault pending by the time its turn
    comes: completion write errors of the writers, one response a cycle in session order
    from CROWD_AT, source read errors of the readers, whose SBs wait behind the target's,
    and window faults of the fetchers' descriptor fetches, which start one after another
    once QUIESCE is cleared. The target's and the readers' read bursts come one every
    other cycle from CROWD_AT. Job k's last averaged row is released avg_at cycles from
    CROWD_AT, which sets when its job-end reaches the result writer. ABORT and RESUME of
    writers are written while the crowd drains, and some writers are rung for one more
    job once every writer's fault is raised."""
    # writers: job run, completion issued, its SLVERR response held
    written = {}
    for number, session in enumerate(writers):
        job = crowd_job(case, session, ref, number % 3 - 1)
        index = case.put_job(session, job)
        case.emit("injectw", case.cpl_addr(session, index), SLVERR)
        written[session] = (job, index)
    low = CROWD_CPL + CROWD_CPL_SIZE * writers[0]
    case.emit("hold", 0, 2, low, low + CROWD_CPL_SIZE * len(writers) - 1, 0)
    for session in writers:
        case.ring(session)
    case.emit("holdwait", 0, len(writers), RACE_WAIT)

    # target: job k's last averaged row held, which keeps its SB in the source unit, and
    # job k + 1's first source row held with SLVERR
    lead_job = crowd_job(case, target, ref, 2)
    next_job = race_job(case, target, ref, -1)
    lead_index = case.put_job(target, lead_job)
    next_index = case.put_job(target, next_job)
    last_row = lead_job.src_avg_addr + lead_job.avg_stride * (-(-lead_job.height // 4) - 1)
    case.emit("hold", 1, 2, last_row, last_row + 31, 0)
    case.emit("inject", next_job.src_addr, SLVERR)
    case.emit("hold", 2, 1, next_job.src_addr, next_job.src_addr + 63, 0)
    case.ring(target)
    case.emit("holdwait", 1, 1, RACE_WAIT)
    case.emit("holdwait", 2, 1, RACE_WAIT)

    # readers: one SB each behind the target's, its first source row held with SLVERR
    read = {}
    for hold, session in enumerate(readers, 3):
        job = race_job(case, session, ref, hold % 3 - 1)
        index = case.put_job(session, job)
        case.emit("inject", job.src_addr, SLVERR)
        case.emit("hold", hold, 1, job.src_addr, job.src_addr + 63, 0)
        case.ring(session)
        read[session] = (job, index)
    for hold in range(3, 3 + len(readers)):
        case.emit("holdwait", hold, 1, RACE_WAIT)
    case.emit("wait", 0x200)

    # Fetchers have their descriptor window closed for reads. They are rung, or resumed
    # after the last round, under QUIESCE, so that their fetches fail one after another
    # from the cycle that clears it.
    fetched = {}
    if fetchers:
        case.apbw(CTRL, 3)
        for session in fetchers:
            state = case.sessions[session]
            if state.windows[0][2]:
                low, high, _, write_en = state.windows[0]
                state.windows[0] = (low, high, 0, write_en)
                case.emit("win", session, 0, low, high, 0, write_en)
                fetched[session] = case.put_job(session, crowd_job(case, session, ref, 0))
                case.ring(session)
            else:
                fetched[session] = case.tails[session] - 1
                case.apbw(reg(session, "IRQ_PENDING"), 3)
                case.apbw(reg(session, "CMD"), CMD_RESUME)

    # one write response a cycle from the writers, and read bursts from the target and
    # the readers every other cycle
    case.emit("race", CROWD_LEAD)
    case.emit("releaseat", 1, CROWD_AT + avg_at)
    case.emit("releaseat", 0, CROWD_AT)
    for hold in range(2, 3 + len(readers)):
        case.emit("releaseat", hold, CROWD_AT + 2 * (hold - 2))

    # ABORT and RESUME in turn from a first cycle, each naming the writer whose response
    # came a given number of cycles before its access phase
    responses = {session: CROWD_AT + number for number, session in enumerate(writers)}
    first, aim, kinds = commands
    writes = []
    strict = {}
    for number, command in enumerate(kinds):
        access = CROWD_AT + first + APB_GAP * number
        session = min(writers, key=lambda s: abs(access - aim - responses[s]))
        writes.append((access, reg(session, "CMD"), command))
        # An ABORT whose write ends after the fault is raised waits for it (rule R8).
        # Nearer the response the order of the two is free.
        if command == CMD_ABORT:
            strict[session] = access + APB_READY > responses[session] + 1
    later = {}
    for session in writers[len(writers) - doorbells:] if doorbells else []:
        job = crowd_job(case, session, ref, 0)
        later[session] = (job, case.put_job(session, job))
        start = max(max(responses.values()) + 2, writes[-1][0] + APB_GAP if writes else 0)
        writes.append((start, reg(session, "DOORBELL"), case.tails[session] & 0xFFFF))
    # The memory keeps the cycle of a hold's first response only until its next one,
    # so the writers' hold is waited for before the writes.
    if fetchers and quiesce_end <= avg_at:
        case.emit("apbwat", CROWD_AT + quiesce_end, CTRL, 1)
    case.emit("racewait", 1, CROWD_AT + avg_at, RACE_WAIT)
    if fetchers and quiesce_end > avg_at:
        case.emit("apbwat", CROWD_AT + quiesce_end, CTRL, 1)
    case.emit("racewait", 0, CROWD_AT, RACE_WAIT)
    for access, addr, data in writes:
        case.emit("apbwat", access, addr, data)
    for hold in range(2, 3 + len(readers)):
        case.emit("racewait", hold, CROWD_AT + 2 * (hold - 2), RACE_WAIT)

    # target: job k completes, job k + 1 with READ_ERROR
    case.wait_state(target, HALTED, timeout=RACE_WAIT)
    case.wait_completions(target, next_index + 1, timeout=RACE_WAIT)
    case.apbr(reg(target, "HEAD"), next_index + 1)
    case.check_status(target, HALTED, model.READ_ERROR)
    case.expect_jobs(target, lead_index, next_index)
    case.expect_killed(target, next_index, next_job, model.READ_ERROR)
    resume_idle(case, target)

    # readers: job with READ_ERROR
    for session, (job, index) in read.items():
        case.wait_state(session, HALTED, timeout=RACE_WAIT)
        case.wait_completions(session, index + 1, timeout=RACE_WAIT)
        case.check_status(session, HALTED, model.READ_ERROR)
        case.expect_killed(session, index, job, model.READ_ERROR)
        resume_idle(case, session)

    # fetchers: halted by WINDOW_FAULT with nothing admitted
    for session, index in fetched.items():
        case.wait_state(session, HALTED, timeout=RACE_WAIT)
        case.apbr(reg(session, "HEAD"), index)
        case.apbr(reg(session, "CPL_COUNT"), index)
        case.check_status(session, HALTED, model.WINDOW_FAULT)
        case.expect_untouched(case.cpl_addr(session, index), model.CPL_BYTES)

    # writers: counted with their slot undefined and halted by WRITE_ERROR, or by an
    # ABORT written near the response, and the rung job run after RESUME
    for session, (job, index) in written.items():
        case.wait_completions(session, index + 1, timeout=RACE_WAIT)
        job.cost = case.sessions[session].cost
        model.run_job(case.memory, case.expect, job, index)
        resume_idle(case, session)
        last = index + 1
        if session in later:
            last = later[session][1] + 1
            case.wait_completions(session, last, timeout=RACE_WAIT)
            case.wait_state(session, IDLE, timeout=RACE_WAIT)
            case.expect_jobs(session, last - 1, last)
        case.apbr(reg(session, "HEAD"), last)
        case.apbr(reg(session, "CPL_COUNT"), last)
        if strict.get(session, True):
            case.check_status(session, IDLE, model.WRITE_ERROR)
        else:
            case.emit("apbr2", reg(session, "STATUS"), 0xF03, IDLE | model.WRITE_ERROR << 8,
                      IDLE | model.ABORTED << 8)


# The crowd's first response comes CROWD_AT cycles into the race, which leaves room to
# release the target's averaged row before it.
CROWD_LEAD = 0xC0
CROWD_AT = 0x80

# The testbench's APB write of CMD reaches PREADY three cycles into its access phase,
# and the next write can start its access phase six cycles after the last one.
APB_READY = 3
APB_GAP = 6

# Target, writers, readers, release of the target's averaged row from CROWD_AT, commands
# as (first access phase from CROWD_AT, cycles from the response of the writer each one
# names, kinds), doorbells. The result writer keeps at most 16 writes outstanding, which
# limits the writers, and the source unit's slots, which hold the target's two SBs,
# leave room for two readers. The job-end reaches its wait a pipeline latency after its
# averaged row, so the largest crowd is run at five offsets. At the earliest one the
# job-end leaves before its session's fault is raised and is not held.
HOLD_CROWD_ROUNDS = [
    (0, range(1, 5), range(5, 6), -12, (3, 1, [CMD_ABORT]), 0),
    (0, range(1, 9), range(9, 11), -12, (3, 1, [CMD_ABORT, CMD_RESUME]), 1),
    (0, range(1, 13), range(13, 15), -12, (3, 1, [CMD_ABORT, CMD_RESUME]), 1),
    (0, range(1, 17), range(17, 19), -13, (3, 1, [CMD_ABORT, CMD_RESUME, CMD_ABORT]), 2),
    (0, range(1, 17), range(17, 19), -12, (3, 1, [CMD_ABORT, CMD_RESUME, CMD_ABORT]), 2),
    (0, range(1, 17), range(17, 19), -11, (3, 3, [CMD_RESUME] * 3), 2),
    (0, range(1, 17), range(17, 19), -10, (3, 1, [CMD_ABORT, CMD_RESUME, CMD_ABORT]), 2),
    (0, range(1, 17), range(17, 19), -8, (3, 1, [CMD_ABORT, CMD_RESUME, CMD_ABORT]), 2),
    (31, range(13, 29), range(29, 31), -12, (3, 1, [CMD_ABORT, CMD_RESUME, CMD_ABORT]), 2),
    (31, range(13, 29), range(29, 31), -12, (3, 1, []), 0),
]


# Sessions after the readers whose descriptor fetches fail in the firewall, and the
# rounds with them, as above with the cycle that clears QUIESCE in place of doorbells.
# The fetches fail about 11 cycles apart, so only the first few come in time.
HOLD_CROWD_FETCHERS = range(19, 32)
HOLD_CROWD_FETCH_ROUNDS = [
    (0, range(1, 17), range(17, 19), -12, (3, 1, []), -8),
    (0, range(1, 17), range(17, 19), -12, (3, 1, []), -6),
    (0, range(1, 17), range(17, 19), -12, (3, 1, []), -14),
]


def case_hold_crowd():
    """Architecture section 8.4.1 driven towards its bound: a job-end waits while the read
    fault of the next job of its session drains behind the completion write errors of up
    to 16 other sessions, the read errors of two more and, in the last rounds, the
    descriptor fetch window faults of a few more, with ABORT, RESUME and DOORBELL writes
    of other sessions during the hold, in rounds of 4, 8, 12 and 16 writers. Every code,
    record and averaged row is checked."""
    case = Case("hold_crowd", 70)
    ref = race_frame(case)
    for session in range(32):
        case.add_session(session)
        crowd_ring(case, session)
    case.enable()
    for target, writers, readers, avg_at, commands, doorbells in HOLD_CROWD_ROUNDS:
        hold_crowd_round(case, ref, target, list(writers), list(readers), avg_at, commands,
                         doorbells)

    # the last rounds, with fetchers whose windows stay closed to the end of the case
    for target, writers, readers, avg_at, commands, quiesce_end in HOLD_CROWD_FETCH_ROUNDS:
        hold_crowd_round(case, ref, target, list(writers), list(readers), avg_at, commands,
                         0, HOLD_CROWD_FETCHERS, quiesce_end)
    return case


# =============================================================================
# Rectangular partitions
# =============================================================================

# first partition, width and height of each rectangle group
RECT_GROUPS = ((85, 64, 32), (87, 32, 64), (89, 32, 16), (97, 16, 32), (105, 16, 8),
               (137, 8, 16))
SQUARE_FIRST = {64: 0, 32: 1, 16: 5}

# SB charge of a RECT job plus a partition refill, the least BW_DEPTH that runs it
RECT_CHARGE = 988 + 2016


def rect_parent(part):
    """The square that a rectangle halves."""
    first, width, height = [group for group in RECT_GROUPS if group[0] <= part][-1]
    q = part - first
    x, y = width * (q % (64 // width)), height * (q // (64 // width))
    size = max(width, height)
    return SQUARE_FIRST[size] + y // size * (64 // size) + x // size


RECT_PARENTS = np.array([rect_parent(part) for part in range(85, 169)])


def split_source(rng, ref, bd, reach, spread=3):
    """Every SB moved by its own vector of up to reach pel, and each half of every 16x16
    block by up to spread pel more, split across and down by turns, edges replicated."""
    height, width = ref.shape
    src = np.zeros_like(ref)
    for sb_y in range(0, height, 64):
        for sb_x in range(0, width, 64):
            dx, dy = (int(v) for v in rng.integers(-reach, reach + 1, size=2))
            for y0 in range(sb_y, min(sb_y + 64, height), 16):
                for x0 in range(sb_x, min(sb_x + 64, width), 16):
                    tall = (x0 + y0) // 16 % 2
                    half_w, half_h = (8, 16) if tall else (16, 8)
                    for half in range(2):
                        x1, y1 = x0 + 8 * half * tall, y0 + 8 * half * (1 - tall)
                        if x1 >= width or y1 >= height:
                            continue
                        ex, ey = (int(v) for v in rng.integers(-spread, spread + 1, size=2))
                        rows = np.clip(y1 + dy + ey + np.arange(half_h), 0, height - 1)
                        cols = np.clip(x1 + dx + ex + np.arange(half_w), 0, width - 1)
                        src[y1:y1 + half_h, x1:x1 + half_w] = \
                            ref[rows][:, cols][:height - y1, :width - x1]
    noise = rng.integers(-2, 3, size=src.shape)
    return np.clip(src + noise, 0, (1 << bd) - 1)


def rect_spread(case, session, job, share=0.2):
    """Fail unless a share of the job's valid rectangles report a vector other than their
    parent's in the model, so that the rectangles do not merely repeat the squares."""
    job.cost = case.sessions[session].cost
    valid_rects = apart = 0
    for _, _, vectors, _, valid in model.search_job(case.memory, job):
        rects = valid[85:169]
        valid_rects += int(rects.sum())
        apart += int((rects & np.any(vectors[85:169] != vectors[RECT_PARENTS], axis=1)).sum())
    if apart < share * valid_rects:
        raise RuntimeError("tag %08x: %d of %d valid rectangles leave their parent's vector"
                           % (job.tag, apart, valid_rects))


def case_rect_mixed():
    """RECT and RECT-clear jobs back to back in each of two sessions, which alternate SB by
    SB, so that every job runs beside a job of the other kind. Both kinds search the same
    frames."""
    case = Case("rect_mixed", 80)
    rng = case.rng
    for session in (0, 1):
        case.add_session(session, sched=1 << 8)
    ref = smooth(rng, 128, 128, 8, cell=4)
    ref10 = smooth(rng, 64, 192, 10, cell=4)
    src = split_source(rng, ref, 8, 12)
    src10 = split_source(rng, ref10, 10, 12)
    plan = {0: [(src, ref, 0, 0, 16, 1), (src, ref, 0, 1, 16, 0), (src10, ref10, 1, 2, 40, 1)],
            1: [(src, ref, 0, 0, 16, 0), (src10, ref10, 1, 1, 40, 1), (src, ref, 0, 2, 16, 0)]}
    for session, jobs in plan.items():
        for frame, reference, bd10, family, lam, rect in jobs:
            job = case.make_job(session, frame, reference, bd10=bd10, family=family, lam=lam,
                                quarter_stop=int(session == 1 and rect), rect=rect)
            case.put_job(session, job)
            if rect:
                rect_spread(case, session, job)
    case.enable()
    case.ring(0)
    case.ring(1)
    for session in (0, 1):
        case.wait_completions(session, case.tails[session])
    for session in (0, 1):
        case.check_status(session, IDLE)
        case.expect_jobs(session, 0, case.tails[session])
    return case


def case_rect_edges():
    """RECT jobs on frames that are not a multiple of 64, so that rectangles and their
    children lie half or wholly out of frame, with vectors past the frame edges."""
    case = Case("rect_edges", 81)
    rng = case.rng
    case.add_session(0)
    plan = [(100, 40, 8, 0, 30, -12, 64, 32),
            (136, 80, 10, 1, -40, 20, 64, 32),
            (40, 100, 8, 2, 6, -30, 32, 32),
            (72, 24, 10, 3, -20, 5, 24, 16),
            (17, 16, 8, 0, 5, 3, 16, 8)]
    for width, height, bd, family, dx, dy, range_x, range_y in plan:
        ref = smooth(rng, height, width, bd, cell=4)
        src = split_source(rng, shifted(rng, ref, dx, dy, bd, noise=0), bd, 2)
        case.put_job(0, case.make_job(0, src, ref, bd10=int(bd == 10), family=family,
                                      range_x=range_x, range_y=range_y, lam=8, rect=1))
    case.enable()
    case.ring(0)
    case.wait_completions(0, case.tails[0])
    case.check_status(0, IDLE)
    case.expect_jobs(0, 0, case.tails[0])
    return case


def case_rect_ranges():
    """RECT jobs with RANGE_X and RANGE_Y of 0, 1 and 2, with and without QUARTER_STOP, and
    one at full range with QUARTER_STOP."""
    case = Case("rect_ranges", 82)
    rng = case.rng
    case.add_session(0)
    ref = smooth(rng, 64, 128, 8, cell=4)
    ref10 = smooth(rng, 72, 96, 10, cell=4)
    plan = [(0, 0, 0), (1, 1, 0), (2, 2, 1), (0, 2, 0), (2, 0, 1), (1, 2, 1), (2, 1, 0),
            (64, 32, 1)]
    for number, (range_x, range_y, quarter_stop) in enumerate(plan):
        frame, bd = (ref10, 10) if number % 3 == 2 else (ref, 8)
        src = split_source(rng, frame, bd, 2, spread=2)
        case.put_job(0, case.make_job(0, src, frame, bd10=int(bd == 10), family=number % 4,
                                      range_x=range_x, range_y=range_y, lam=8,
                                      quarter_stop=quarter_stop, rect=1))
    case.enable()
    case.ring(0)
    case.wait_completions(0, case.tails[0])
    case.check_status(0, IDLE)
    case.expect_jobs(0, 0, case.tails[0])
    return case


def case_rect_write_fault():
    """Faults inside 44-beat records of RECT jobs of 3 SBs: SLVERR on beat 30 of SB 1's
    record, a write window that ends before beat 20 of SB 2's record, and DECERR on beat
    40 of SB 2's record, the first beat past the 4 KiB boundary that the record crosses.
    A clean RECT job of 6 SBs writes two records that cross a 4 KiB boundary."""
    case = Case("rect_write_fault", 83)
    rng = case.rng
    ref = smooth(rng, 64, 192, 8, cell=4)
    size = model.RECORD_BYTES_RECT
    faults = {0: (1, 30, SLVERR, model.WRITE_ERROR), 1: (2, 20, None, model.WINDOW_FAULT),
              2: (2, 40, DECERR, model.WRITE_ERROR)}
    jobs = {}
    for session, (sb_index, beat, resp, _) in faults.items():
        case.add_session(session)
        jobs[session] = [case.make_job(session, split_source(rng, ref, 8, 6), ref,
                                       range_x=16, range_y=8, lam=16, family=n, rect=1)
                         for n in range(3)]
        addr = jobs[session][1].record_addr + size * sb_index + 32 * beat
        if resp is not None:
            case.emit("injectw", addr, resp)
        else:
            # The window registers end at the faulting beat, and the memory model keeps
            # the wider window, so that a beat past the limit is caught by the fence.
            low, high, read_en, write_en = case.sessions[session].windows[2]
            case.sessions[session].windows[2] = (low, addr - 1, read_en, write_en)
            case.emit("winreg", session, 2, low, addr - 1, read_en, write_en)
            case.emit("fence", addr, high)
    if (jobs[2][1].record_addr + 2 * size) // 4096 * 4096 + 4096 != \
            jobs[2][1].record_addr + 2 * size + 32 * 40:
        raise RuntimeError("beat 40 of SB 2's record is not the first past a 4 KiB boundary")

    case.add_session(3)
    wide = smooth(rng, 64, 384, 8, cell=4)
    clean = case.make_job(3, split_source(rng, wide, 8, 6), wide, range_x=16, range_y=8,
                          lam=16, rect=1)
    crossing = [n for n in range(6) if (clean.record_addr + size * n) // 4096
                != (clean.record_addr + size * (n + 1) - 1) // 4096]
    if len(crossing) != 2:
        raise RuntimeError("%d records of the clean job cross a 4 KiB boundary" % len(crossing))

    for session in faults:
        for job in jobs[session]:
            case.put_job(session, job)
        case.ring(session)
    case.put_job(3, clean)
    case.ring(3)
    case.enable()
    for session, (sb_index, _, _, code) in faults.items():
        case.wait_state(session, HALTED)
        case.wait_completions(session, 2)
        case.check_status(session, HALTED, code)
        case.expect_jobs(session, 0, 1)
        case.expect_code(session, 1, jobs[session][1], code)

        # records ahead of the faulted one were started before it, the later ones may be
        case.expect_faulted_records(session, jobs[session][1], started=sb_index,
                                    failed={sb_index})
        case.expect_flushed(session, 2, jobs[session][2], records=True)
    case.wait_completions(3, 1)
    case.check_status(3, IDLE)
    case.expect_jobs(3, 0, 1)
    return case


def case_rect_bw_depth():
    """BW_DEPTH one beat below and at the charge of one RECT SB with a partition refill.
    Session 0 (RECT, 3,003 beats) is never granted while sessions 1 (RECT, 3,004 beats)
    and 2 (RECT clear, 3,003 beats) run and for a long bound after, and runs once its
    BW_DEPTH is raised to 3,004."""
    case = Case("rect_bw_depth", 84)
    rng = case.rng
    frame = smooth(rng, 64, 128, 8, cell=4)
    plan = {0: (RECT_CHARGE - 1, 1), 1: (RECT_CHARGE, 1), 2: (RECT_CHARGE - 1, 0)}
    for session, (depth, rect) in plan.items():
        case.add_session(session)
        case.apbw(reg(session, "BW_RATE"), 0x400)
        case.apbw(reg(session, "BW_DEPTH"), depth)
        case.apbw(reg(session, "CMD"), CMD_RESET)
        case.wait_state(session, IDLE)
        case.put_job(session, case.make_job(session, split_source(rng, frame, 8, 6), frame,
                                            range_x=16, range_y=8, lam=16, rect=rect))
    case.enable()
    for session in plan:
        case.ring(session)
    case.wait_completions(1, 1)
    case.wait_completions(2, 1)
    case.emit("wait", 300000)
    case.apbr(reg(0, "HEAD"), 1)
    case.apbr(reg(0, "CPL_COUNT"), 0)
    case.check_status(0, RUNNING)
    case.apbr(PERF_SB, 4)

    case.apbw(reg(0, "BW_DEPTH"), RECT_CHARGE)
    case.wait_completions(0, 1, timeout=0x100000)
    case.wait_state(0, IDLE)
    for session in plan:
        case.check_status(session, IDLE)
        case.expect_jobs(session, 0, 1)
    return case


def case_rect_abort_reset():
    """A RECT SB of one session is aborted, or its session reset, in fractional search,
    while a RECT SB of another session is in integer refinement behind it. Each round
    puts a job of 2 SBs in both sessions. The killed session's job is granted first as one
    quantum, and the command is sent a delay after the other session's first SB has copied
    its regions A and B0 to B3, which it does as the killed session's second SB enters
    fractional search. The kill meets the other session's block copy after the first
    delay and no copy after the others. The other session's records stay exact."""
    case = Case("rect_abort_reset", 85)
    rng = case.rng
    busy, aborted, reset = 2, 1, 3
    case.add_session(busy)
    for session in (aborted, reset):
        case.add_session(session, sched=8 << 8)
    ref = smooth(rng, 64, 128, 8, cell=4)
    first_ring = case.sessions[reset]
    rounds = [(killed, delay, phase) for killed in (aborted, reset)
              for delay, phase in ((400, 2), (1100, 0), (1700, 0))]
    copies = resets = 0
    case.emit("copycheck", 1)
    case.enable()
    for number, (killed, delay, phase) in enumerate(rounds):
        job = case.make_job(killed, split_source(rng, ref, 8, 10), ref, lam=16,
                            family=number % 4, rect=1)
        index = case.put_job(killed, job)
        other = case.make_job(busy, split_source(rng, ref, 8, 10), ref, lam=16,
                              family=(number + 1) % 4, rect=1)
        case.put_job(busy, other)
        case.ring(killed)
        case.emit("pollge", reg(killed, "HEAD"), index + 1, 0x10000)
        case.ring(busy)
        case.emit("copywait", busy, copies + 1, COPY_TIMEOUT)
        copies += other.sb_cols * other.sb_rows
        case.emit("wait", delay)
        case.emit("killarm", killed)
        if killed == aborted:
            case.apbw(reg(killed, "CMD"), CMD_ABORT)
            case.wait_state(killed, HALTED, timeout=0x20000)
            case.wait_completions(killed, index + 1, timeout=0x40000)
            case.check_status(killed, HALTED, model.ABORTED)
            case.emit("killphase", killed, phase, 0)
            case.expect_killed(killed, index, job, model.ABORTED)
            case.apbw(reg(killed, "CMD"), CMD_RESUME)
            case.wait_state(killed, IDLE, timeout=0x20000)
        else:
            old_ring = case.sessions[killed]
            case.apbw(reg(killed, "CMD"), CMD_RESET)
            case.wait_state(killed, IDLE, timeout=0x20000)
            case.apbr(reg(killed, "HEAD"), 0)
            case.apbr(reg(killed, "CPL_COUNT"), 0)
            case.emit("killphase", killed, phase, 0)

            # records of the reset job may land, its completion never does
            job.cost = old_ring.cost
            model.run_job(case.memory, case.expect, job, index, optional=True)
            slot = case.cpl_addr(killed, index)
            case.emit("fence", slot, slot + 31)
            case.expect_untouched(slot, 32)
            resets += 1
            case.second_ring(killed, ring_log2=old_ring.ring_log2,
                             desc_base=first_ring.desc_base + 64 * first_ring.entries * resets,
                             cpl_base=first_ring.cpl_base + 32 * first_ring.entries * resets)
        case.wait_completions(busy, number + 1, timeout=0x80000)
    case.emit("copyend")
    case.check_status(busy, IDLE)
    case.expect_jobs(busy, 0, len(rounds))
    return case


def case_rect_late_read_fault():
    """A source read fault on the last SB of a RECT job of 8 SBs, after records of the job
    were started, and a RECT job behind it that is flushed."""
    case = Case("rect_late_read_fault", 86)
    rng = case.rng
    wide = smooth(rng, 64, 512, 8)
    case.add_session(0, sched=8 << 8)
    late = case.make_job(0, shifted(rng, wide, 3, 2, 8), wide, range_x=16, range_y=8, rect=1)
    after = case.make_job(0, shifted(rng, wide, -2, 1, 8), wide, range_x=16, range_y=8, rect=1)
    case.put_job(0, late)
    case.put_job(0, after)
    case.emit("inject", late.src_addr + 7 * 64, SLVERR)
    case.enable()
    case.ring(0)

    case.wait_state(0, HALTED, timeout=0x100000)
    case.wait_completions(0, 1, timeout=0x100000)
    case.emit("wait", 2000)
    case.check_status(0, HALTED, model.READ_ERROR)
    case.expect_killed(0, 0, late, model.READ_ERROR)
    case.expect_flushed(0, 1, after, records=True)
    return case


# =============================================================================
# Fetch fault, outstanding limit, doorbell and ring rules
# =============================================================================

# Cycles that a halted session is given to complete its admitted job.
FETCH_WAIT = 100000


def fetch_fault_round(case, session, frame, small, enable):
    """Job k writes back the averaged plane of a 640 x 64 frame, 10 SBs in two quanta at
    WEIGHT 8, and job k + 1 is one SB. Job k + 1's descriptor fetch is held by the memory
    and answered with SLVERR once job k's first source read has been seen, or, without
    enable, with CTRL.ENABLE at 0 until the fault has been taken. Job k runs to its end
    and completes while the session stays halted, nothing is fetched before RESUME, and
    job k + 1 is fetched once after it and runs."""
    state = case.sessions[session]
    rng = case.rng
    lead = case.make_job(session, shifted(rng, frame, 2, 1, 8), frame, search_en=0,
                         avg_writeback=1)
    after = case.make_job(session, shifted(rng, small, 1, 1, 8), small, range_x=16, range_y=8,
                          lam=16)
    first = case.put_job(session, lead)
    second = case.put_job(session, after)
    slot = state.desc_base + 64 * (second % state.entries)
    ring = (state.desc_base, state.desc_base + 64 * state.entries - 1)
    case.emit("inject", slot, SLVERR)
    case.emit("hold", 0, 1, slot, slot + 63, 0)
    case.apbw(reg(session, "IRQ_PENDING"), 3)

    # the fault is taken during job k's first quantum, or before any grant
    if enable:
        case.emit("watchr", lead.src_addr, lead.src_addr + lead.src_stride * lead.height - 1)
    else:
        case.apbw(CTRL, 0)
    case.ring(session)
    case.emit("holdwait", 0, 1, RACE_WAIT)
    if enable:
        case.emit("waitwatch", 1, RACE_WAIT)
    else:
        case.emit("pollge", reg(session, "HEAD"), first + 1, RACE_WAIT)
    case.emit("watchr", *ring)
    case.emit("release", 0)
    halted, code, written = case.expect_jobs(session, first, second + 1,
                                             fetch_faults={second: model.READ_ERROR})
    if not halted or written != 1:
        raise RuntimeError("the model does not halt at the fetch fault")
    case.wait_state(session, HALTED, timeout=RACE_WAIT)
    case.apbr(reg(session, "HEAD"), first + 1)
    if not enable:
        case.apbr(reg(session, "CPL_COUNT"), first)
        case.apbw(CTRL, 1)

    # job k completes with the session halted and nothing fetched
    case.emit("pollpath", reg(session, "CPL_COUNT"), 0xFFFF, first + 1, first, FETCH_WAIT)
    case.check_status(session, HALTED, code)
    case.apbr(reg(session, "HEAD"), first + 1)
    case.apbr(reg(session, "IRQ_PENDING"), 3, 3)
    case.emit("wait", 0x400)
    case.emit("watched", 0, 0)

    # RESUME fetches job k + 1 once
    case.emit("clear", slot, 0)
    resume_idle(case, session)
    case.emit("watched", 1, 1)
    case.apbr(reg(session, "HEAD"), second + 1)
    case.apbr(reg(session, "CPL_COUNT"), second + 1)
    case.check_status(session, IDLE, code)
    case.expect_jobs(session, second, second + 1)


def case_fetch_fault_admitted_job():
    """Sections 7.5, 9.2 and 9.3: a descriptor fetch fault halts the session while an
    admitted job still has SBs to grant. The job runs to its end and CPL_COUNT reaches
    HEAD without RESUME, with the fault taken during the job's first quantum and again
    with CTRL.ENABLE at 0 until after the fault."""
    case = Case("fetch_fault_admitted_job", 87)
    case.add_session(0, ring_log2=3, sched=8 << 8)
    frame = smooth(case.rng, 64, 640, 8)
    small = race_frame(case)
    case.enable()
    fetch_fault_round(case, 0, frame, small, enable=True)
    fetch_fault_round(case, 0, frame, small, enable=False)
    return case


def case_out_limit_zero():
    """Section 7.6: with OUT_MIN and the session's OUT_LIMIT both 0 the session's limit is
    1. One job of two SBs that searches and writes its averaged plane runs with at most one
    read burst of the session outstanding, and completes."""
    case = Case("out_limit_zero", 88)
    rng = case.rng
    case.add_session(0)
    case.apbw(OUT_MIN, 0)
    case.apbw(reg(0, "OUT_LIMIT"), 0)
    case.apbr(OUT_MIN, 0)
    case.apbr(reg(0, "OUT_LIMIT"), 0)
    ref = smooth(rng, 64, 128, 8)
    job = case.make_job(0, shifted(rng, ref, 3, -2, 8), ref, range_x=16, range_y=8, lam=16,
                        avg_writeback=1)
    case.put_job(0, job)
    case.enable()
    case.emit("outclear")
    case.ring(0)
    case.emit("pollpath", reg(0, "CPL_COUNT"), 0xFFFF, 1, 0, 200000)
    case.emit("outpeak", 0, 1)
    case.apbr(reg(0, "HEAD"), 1)
    case.wait_state(0, IDLE, timeout=0x1000)
    case.check_status(0, IDLE)
    case.expect_jobs(0, 0, 1)
    return case


# DOORBELL writes during the end of a session reset, one every six cycles, at each phase
RESET_SWEEP_PERIOD = 6


def case_doorbell_as_reset_ends():
    """Sections 3.1, 4.2 and rule R3: a session is reset while the reference reads of its
    job are held by the memory. The reads are released and DOORBELL = 1 is written every
    6 cycles from the release, one round for each phase of that period, so that in one
    round a write lands in the first cycle after the reset ends. Every write before the
    end is refused. The first write accepted sets TAIL to 1, and the job is fetched again
    from ring slot 0, runs and completes. Each later round first resets the idle session
    and moves its rings to fresh slots, so that slot 0 holds the round's own job."""
    case = Case("doorbell_as_reset_ends", 89)
    case.add_session(0, ring_log2=2)
    desc_base = case.sessions[0].desc_base
    cpl_base = case.sessions[0].cpl_base
    case.enable()
    for phase in range(RESET_SWEEP_PERIOD):
        # counters back to 0 and a fresh ring, so that slot 0 holds this round's job
        if phase:
            case.apbw(reg(0, "CMD"), CMD_RESET)
            case.wait_state(0, IDLE)
            case.second_ring(0, ring_log2=2, desc_base=desc_base + 0x400 * phase,
                             cpl_base=cpl_base + 0x100 * phase)
        ref = race_frame(case)
        job = race_job(case, 0, ref, phase % 3 - 1)
        case.put_job(0, job)
        rows = -(-job.height // 4)
        case.emit("hold", 0, 1, job.ref_addr, job.ref_avg_addr + job.avg_stride * rows - 1, 0)
        case.ring(0)
        case.emit("holdwait", 0, 1, RACE_WAIT)
        case.emit("wait", 0x800)
        case.apbw(reg(0, "CMD"), CMD_RESET)
        case.check_status(0, RESETTING)

        # the reads return at the race origin and the writes follow at one phase
        case.emit("race", RACE_LEAD)
        case.emit("releaseat", 0, RACE_AT)
        case.emit("ringsweep", reg(0, "DOORBELL"), 1, RACE_AT + phase, RESET_SWEEP_PERIOD,
                  0x1000)
        case.apbr(reg(0, "DOORBELL"), 1)
        case.wait_completions(0, 1, timeout=RACE_WAIT)
        case.wait_state(0, IDLE, timeout=RACE_WAIT)
        case.apbr(reg(0, "HEAD"), 1)
        case.check_status(0, IDLE)
        case.expect_jobs(0, 0, 1)
    return case


# Descriptors of jobs whose ring slot still holds an earlier descriptor wait in the
# descriptor window at this offset until the script copies them into the slot.
STAGE_OFF = 0xC000

# access phases of the DOORBELL write that moves TAIL back, from the first beat of the
# held fetch, whose last beat follows one cycle later
REWIND_SWEEP = range(-4, 7)


def stage_job(case, session, job):
    """Put a job in a slot that holds an earlier, completed descriptor, as software does
    once that job has completed. Returns its index."""
    state = case.sessions[session]
    index = case.tails[session]
    staging = state.desc_base + STAGE_OFF + 64 * index
    case.memory.write(staging, job.encode())
    case.jobs.append((session, index, job))
    case.slots.append((session, index, case.cpl_addr(session, index)))
    case.tails[session] = index + 1
    case.emit("copy", staging, state.desc_base + 64 * (index % state.entries), 64)
    return index


def expect_staged(case, session, index, job):
    """Records and completion of a staged job that runs to its end."""
    job.cost = case.sessions[session].cost
    records = model.run_job(case.memory, case.expect, job, index)
    case.expect.put(case.cpl_addr(session, index),
                    model.completion_image(model.OK, records, job.tag, index))


def case_tail_rewind_during_fetch():
    """Section 4.1 and rule R1: jobs 0 to 3 complete and leave their descriptors in the
    ring of 4 slots. Job 4 is written to slot 0 and DOORBELL = 5, and the memory holds the
    fetch of descriptor 4 for 400 cycles. DOORBELL = 4, equal to HEAD, is written 20 cycles
    into the hold. The fetch is discarded, HEAD stays 4 and no descriptor is read until
    DOORBELL = 5 is written again, which fetches descriptor 4 once and runs it. Then the
    DOORBELL write is swept from 4 cycles before to 6 cycles after the first beat of the
    fetch. Each round ends with the write accepted, the fetch discarded and read again
    after the next DOORBELL, or with the write refused, because the fetch was admitted
    first, and the job run at once."""
    case = Case("tail_rewind_during_fetch", 90)
    ref = race_frame(case)
    case.add_session(0, ring_log2=2)
    state = case.sessions[0]
    ring = (state.desc_base, state.desc_base + 64 * state.entries - 1)
    doorbell = reg(0, "DOORBELL")
    case.enable()

    # jobs 0 to 3 leave their descriptors in the ring
    for number in range(4):
        case.put_job(0, race_job(case, 0, ref, number % 3 - 1))
    case.ring(0)
    case.wait_completions(0, 4, timeout=RACE_WAIT)
    case.wait_state(0, IDLE, timeout=RACE_WAIT)
    case.expect_jobs(0, 0, 4)

    # TAIL moved back to HEAD 20 cycles into the held fetch of job 4
    job = race_job(case, 0, ref, 2)
    index = stage_job(case, 0, job)
    slot = state.desc_base + 64 * (index % state.entries)
    case.emit("hold", 0, 1, slot, slot + 63, 400)
    case.ring(0)
    case.emit("holdwait", 0, 1, RACE_WAIT)
    case.emit("watchr", *ring)
    case.emit("wait", 20)
    case.apbw(doorbell, index)
    case.emit("wait", 0x400)
    case.emit("watched", 0, 0)
    case.apbr(reg(0, "HEAD"), index)
    case.apbr(doorbell, index)
    case.apbr(reg(0, "CPL_COUNT"), index)
    case.check_status(0, IDLE)
    case.ring(0)
    case.wait_completions(0, index + 1, timeout=RACE_WAIT)
    case.wait_state(0, IDLE, timeout=RACE_WAIT)
    case.apbr(reg(0, "HEAD"), index + 1)
    case.emit("watched", 1, 1)
    expect_staged(case, 0, index, job)

    # Disarm hold 0, which is matched ahead of hold 1 and would otherwise
    # take every later fetch of slot 0 for 400 cycles.
    case.emit("release", 0)

    # the write swept across the admission of the fetch
    for at in REWIND_SWEEP:
        job = race_job(case, 0, ref, at % 3 - 1)
        index = stage_job(case, 0, job)
        slot = state.desc_base + 64 * (index % state.entries)
        case.emit("hold", 1, 1, slot, slot + 63, 0)
        case.ring(0)
        case.emit("holdwait", 1, 1, RACE_WAIT)
        case.emit("watchr", *ring)
        case.emit("race", RACE_LEAD)
        case.emit("releaseat", 1, RACE_AT)
        case.emit("apbwtry", RACE_AT + at, doorbell, index)
        case.emit("racewait", 1, RACE_AT, RACE_WAIT)
        case.emit("wait", 0x400)
        case.emit("watched", 0, 0)
        case.emit("apbrace", reg(0, "HEAD"), 0xFFFF, index, index + 1)
        case.emit("apbrace", doorbell, 0xFFFF, index, index + 1)
        case.ring(0)
        case.wait_completions(0, index + 1, timeout=RACE_WAIT)
        case.wait_state(0, IDLE, timeout=RACE_WAIT)
        case.apbr(reg(0, "HEAD"), index + 1)
        case.emit("watched", 1, 0)
        expect_staged(case, 0, index, job)
    return case


CASES = {"smoke": case_smoke, "perf_single_session": case_perf_single_session,
         "corners": case_corners, "fault": case_fault, "isolation": case_isolation,
         "fair_share_full_range": case_fair_share_full_range,
         "fair_share_short_jobs": case_fair_share_short_jobs,
         "fair_share_live_below_cap": case_fair_share_live_below_cap,
         "reset_with_memory_traffic": case_reset_with_memory_traffic,
         "reset_quiesce_traffic": case_reset_quiesce_traffic,
         "apb_first_cycle_after_reset": case_apb_first_cycle_after_reset,
         "session_reset_backpressure": case_session_reset_backpressure,
         "fault_on_next_job": case_fault_on_next_job,
         "bad_desc_after_valid": case_bad_desc_after_valid,
         "bad_desc_recoded_by_older_fault": case_bad_desc_recoded_by_older_fault,
         "abort_between_quanta": case_abort_between_quanta,
         "fault_mid_quantum": case_fault_mid_quantum,
         "write_fault": case_write_fault,
         "write_fault_mid_record": case_write_fault_mid_record,
         "completion_write_fault": case_completion_write_fault,
         "desc_fetch_fault": case_desc_fetch_fault,
         "slow_neighbour": case_slow_neighbour,
         "live_rotation": case_live_rotation,
         "rate_change": case_rate_change,
         "live_start_slow_pipeline": case_live_start_slow_pipeline,
         "abort_during_other_sb": case_abort_during_other_sb,
         "irq_sessions": case_irq_sessions,
         "cost_table_rewrite": case_cost_table_rewrite,
         "job_overlap_latency": case_job_overlap_latency,
         "small_frames_back_to_back": case_small_frames_back_to_back,
         "avg_then_search": case_avg_then_search,
         "narrow_frame_w48": case_narrow_frame_w48,
         "narrow_frame_w64": case_narrow_frame_w64,
         "edge_vectors": case_edge_vectors,
         "quad_motion": case_quad_motion,
         "uniform_motion": case_uniform_motion,
         "range_limit_edges": case_range_limit_edges,
         "small_range_quarter_stop": case_small_range_quarter_stop,
         "quad_ties": case_quad_ties,
         "quad_motion_interleaved": case_quad_motion_interleaved,
         "fault_after_resume": case_fault_after_resume,
         "abort_own_sb_in_interp": case_abort_own_sb_in_interp,
         "reset_own_sb_in_interp": case_reset_own_sb_in_interp,
         "kill_behind_other_session": case_kill_behind_other_session,
         "candidate_ties_vy": case_candidate_ties_vy,
         "write_fault_after_resume": case_write_fault_after_resume,
         "every_session_and_mode": case_every_session_and_mode,
         "bilinear_fraction_phases": case_bilinear_fraction_phases,
         "stride_rules": case_stride_rules,
         "read_write_responses": case_read_write_responses,
         "commands_every_state": case_commands_every_state,
         "late_faults": case_late_faults,
         "live_full_grant_wide_rows": case_live_full_grant_wide_rows,
         "late_fault_killed_job": case_late_fault_killed_job,
         "late_fault_two_resumes": case_late_fault_two_resumes,
         "open_quantum_kill": case_open_quantum_kill,
         "open_quantum_kill_busy": case_open_quantum_kill_busy,
         "abort_during_block_copy": case_abort_during_block_copy,
         "reset_during_ab_copy": case_reset_during_ab_copy,
         "fault_before_copy_request": case_fault_before_copy_request,
         "aborts_before_refill": case_aborts_before_refill,
         "abort_fault_same_job": case_abort_fault_same_job,
         "completion_write_fault_race": case_completion_write_fault_race,
         "late_completion_fault_idle": case_late_completion_fault_idle,
         "fault_order_two_jobs": case_fault_order_two_jobs,
         "abort_two_faults": case_abort_two_faults,
         "resume_beside_fault": case_resume_beside_fault,
         "refill_wait_behind_aborts": case_refill_wait_behind_aborts,
         "abort_beside_killed_fault": case_abort_beside_killed_fault,
         "bad_fetch_beside_fault": case_bad_fetch_beside_fault,
         "abort_put_back": case_abort_put_back,
         "hold_crowd": case_hold_crowd,
         "perf_single_session_rect": case_perf_single_session_rect,
         "rect_mixed": case_rect_mixed,
         "rect_edges": case_rect_edges,
         "rect_ranges": case_rect_ranges,
         "rect_write_fault": case_rect_write_fault,
         "rect_bw_depth": case_rect_bw_depth,
         "rect_abort_reset": case_rect_abort_reset,
         "rect_late_read_fault": case_rect_late_read_fault,
         "fetch_fault_admitted_job": case_fetch_fault_admitted_job,
         "out_limit_zero": case_out_limit_zero,
         "doorbell_as_reset_ends": case_doorbell_as_reset_ends,
         "tail_rewind_during_fetch": case_tail_rewind_during_fetch}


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
