# =============================================================================
# gen_rings.py : ring resizes and pointer writes around open transfers
# =============================================================================

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from gen_harq import (CPL_RING, DEFAULT_TIMEOUT, IRQ_CPL, NORMAL, REG_CNT_DROPS,  # noqa: E402
                      REG_CTRL, REG_FRAME_TIMEOUT, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_STATUS,
                      RING_HEAD, RING_SIZE, RING_TAIL, SLVERR, URGENT, load_code, ring_reg)
from gen_soak import held_job  # noqa: E402
from gen_soak2 import RESPONSE_WAIT, JobMaker  # noqa: E402

STATUS_IDLE = 0x2

# Memory latency that keeps a descriptor read open while the test case
# resizes its ring
SLOW_MEMORY = 300


# =============================================================================
# Completion ring by its pointers
# =============================================================================

class CompletionRing:
    """Records written and held by the rule of the specification: a ring of
    size 0 or 1 is always full, otherwise full when (tail + 1) mod size
    equals head."""

    def __init__(self, size):
        self.size = size
        self.head = 0
        self.tail = 0
        self.held = 0
        self.written = 0

    def room(self):
        if self.size < 2:
            return 0
        return (self.head - self.tail - 1) % self.size

    def release(self):
        count = min(self.held, self.room())
        self.held -= count
        self.written += count
        if count:
            self.tail = (self.tail + count) % self.size

    def complete(self, count):
        self.held += count
        self.release()

    def resize(self, size):
        self.size = size & 0xFFFF
        self.head = 0
        self.tail = 0
        self.release()

    def head_answer(self, head):
        return 0 if head < self.size else SLVERR

    def move_head(self, head):
        if self.head_answer(head) == 0:
            self.head = head
            self.release()


def ring_case(stim, size, seed, tag):
    """Program the small code with a completion ring of the given size and
    its interrupt enabled, and return a job maker and the ring's count."""
    stim.cpl_size = size
    stim.setup({0: load_code("gf4_z8_mb1")})
    stim.wr(REG_IRQ_ENABLE, IRQ_CPL)
    return JobMaker(stim, random.Random(seed), tag), CompletionRing(size)


def check_ring(stim, ring):
    """Records written so far, none beyond, and the completion pointers."""
    stim.cmd("wait_cpl", ring.written)
    stim.cmd("wait", RESPONSE_WAIT)
    stim.cmd("check_cpl", ring.written)
    stim.rd(ring_reg(CPL_RING, RING_TAIL), ring.tail)
    stim.rd(ring_reg(CPL_RING, RING_HEAD), ring.head)
    stim.rd(REG_STATUS, 0 if ring.held else STATUS_IDLE, STATUS_IDLE)


def clear_cpl(stim):
    stim.wr(REG_IRQ_STATUS, IRQ_CPL)
    stim.cmd("irq", 0)


def write_head(stim, ring, head):
    stim.wr(ring_reg(CPL_RING, RING_HEAD), head, ring.head_answer(head))
    ring.move_head(head)


def post_jobs(stim, job, slots, seq, note):
    for slot in slots:
        desc, frame = job(slot, seq)
        stim.job(desc, frame, note=note)


# =============================================================================
# Completion ring shrunk below its occupancy
# =============================================================================

def test_cpl_ring_shrink(stim):
    job, ring = ring_case(stim, 8, 0x5A1, 0x5A100000)

    # Seven records fill the ring, the eighth is held
    post_jobs(stim, job, range(8), 1, "ring of 8 entries")
    ring.complete(8)
    stim.cmd("wait", 1000)
    check_ring(stim, ring)
    stim.cmd("irq", 1)
    stim.rd(REG_IRQ_STATUS, IRQ_CPL, IRQ_CPL)
    clear_cpl(stim)
    stim.cmd("wait", 300)
    stim.cmd("irq", 0)

    # Refused while fetching is on
    stim.wr(ring_reg(CPL_RING, RING_SIZE), 3, SLVERR)
    stim.rd(ring_reg(CPL_RING, RING_SIZE), 8)
    check_ring(stim, ring)

    # Bits above [15:0] leave a ring of size 0, which holds every record
    stim.wr(REG_CTRL, 0)
    stim.wr(ring_reg(CPL_RING, RING_SIZE), 0x0001_0000)
    ring.resize(0x0001_0000)
    stim.rd(ring_reg(CPL_RING, RING_SIZE), 0)
    write_head(stim, ring, 0)
    stim.cmd("wait", 500)
    check_ring(stim, ring)
    stim.cmd("irq", 0)

    # Size 1 still holds them after a write of its only head value
    stim.wr(ring_reg(CPL_RING, RING_SIZE), 0x0001_0001)
    ring.resize(0x0001_0001)
    stim.rd(ring_reg(CPL_RING, RING_SIZE), 1)
    write_head(stim, ring, 1)
    write_head(stim, ring, 0)
    stim.cmd("wait", 500)
    check_ring(stim, ring)
    stim.cmd("irq", 0)

    # Size 3 below the seven unread records empties the ring
    stim.wr(ring_reg(CPL_RING, RING_SIZE), 3)
    ring.resize(3)
    check_ring(stim, ring)
    stim.cmd("irq", 1)
    write_head(stim, ring, 5)
    write_head(stim, ring, 3)
    check_ring(stim, ring)
    clear_cpl(stim)

    # Posted while fetching is off, then run through the small ring
    post_jobs(stim, job, range(4), 2, "ring of 3 entries")
    stim.cmd("wait", 400)
    stim.cmd("check_cpl", ring.written)
    stim.rd(ring_reg(NORMAL, RING_HEAD), 8)
    stim.wr(REG_CTRL, 1)
    ring.complete(4)
    stim.cmd("wait", 1000)
    check_ring(stim, ring)
    for head in (2, 1):
        clear_cpl(stim)
        write_head(stim, ring, head)
        check_ring(stim, ring)
        stim.cmd("irq", 1)
    stim.check_counters()


# =============================================================================
# Completion head written to fill and empty the ring at its wrap
# =============================================================================

def test_cpl_head_wrap(stim):
    job, ring = ring_case(stim, 4, 0x4E4, 0x4E400000)

    # Full at tail 3 with head 0
    post_jobs(stim, job, range(8), 1, "ring of 4 entries")
    ring.complete(8)
    stim.cmd("wait", 1000)
    check_ring(stim, ring)
    clear_cpl(stim)

    # Head at the tail empties the ring, whose records then wrap
    write_head(stim, ring, 3)
    check_ring(stim, ring)
    stim.cmd("irq", 1)
    clear_cpl(stim)

    # Head one past the tail leaves it full
    write_head(stim, ring, 3)
    stim.cmd("wait", 500)
    check_ring(stim, ring)
    stim.cmd("irq", 0)

    # Head 0 lets one record out, full again at the wrap
    write_head(stim, ring, 0)
    check_ring(stim, ring)
    stim.cmd("irq", 1)
    clear_cpl(stim)
    write_head(stim, ring, 3)
    check_ring(stim, ring)
    stim.cmd("irq", 1)
    clear_cpl(stim)

    # New jobs behind a ring with room for two
    post_jobs(stim, job, range(3), 2, "ring of 4 entries, head 3")
    ring.complete(3)
    stim.cmd("wait", 1000)
    check_ring(stim, ring)
    clear_cpl(stim)
    write_head(stim, ring, ring.tail)
    check_ring(stim, ring)
    stim.cmd("irq", 1)
    stim.check_counters()


# =============================================================================
# Descriptor ring resized while its read is open
# =============================================================================

def resize_ring(stim, ring, size):
    stim.wr(ring_reg(ring, RING_SIZE), size)
    stim.ring_size[ring] = size
    stim.tail[ring] = 0


def test_desc_size_read_open(stim):
    [tiny] = stim.setup_codes("gf4_z8_mb1")
    job = JobMaker(stim, random.Random(0xD5E), 0xD5E00000)
    stim.cmd("mem_lat", SLOW_MEMORY, SLOW_MEMORY)
    drops = 0

    desc, frame = job(0, 1)
    stim.job(desc, frame, note="moves the head off entry 0")
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("wait", SLOW_MEMORY + RESPONSE_WAIT)

    # The ring is emptied under the open read, and fetching comes back
    # before or after its data
    for number, gap in enumerate([10, 400]):
        lost, lost_frame = job(1, 2 + number)
        stim.comment(f"descriptor {lost.tag:08X}: read open while the ring is resized, "
                     "never run")
        stim.post(lost)
        stim.cmd("wait", 20)
        stim.wr(REG_CTRL, 0)
        resize_ring(stim, NORMAL, 4)
        stim.rd(ring_reg(NORMAL, RING_HEAD), 0)
        stim.rd(ring_reg(NORMAL, RING_TAIL), 0)
        stim.cmd("wait", gap)
        stim.wr(REG_CTRL, 1)
        stim.cmd("wait", SLOW_MEMORY + 100)
        stim.rd(ring_reg(NORMAL, RING_HEAD), 0)
        stim.cmd("check_cpl", stim.jobs)

        # Its frame finds no job
        stim.wr(REG_FRAME_TIMEOUT, 600)
        stim.send(lost, lost_frame)
        drops += 1
        stim.cmd("wait", 1200)
        stim.rd(REG_CNT_DROPS, drops)
        stim.cmd("check_cpl", stim.jobs)
        stim.wr(REG_FRAME_TIMEOUT, DEFAULT_TIMEOUT)

        desc, frame = job(4 + number, 1)
        stim.job(desc, frame, note="first descriptor of the emptied ring")
        stim.cmd("wait_cpl", stim.jobs)
        stim.cmd("wait", SLOW_MEMORY + RESPONSE_WAIT)
        stim.rd(ring_reg(NORMAL, RING_HEAD), 1)

    # Another ring resized under the open read leaves it to be read again
    desc, frame = job(2, 5)
    stim.post(desc)
    stim.cmd("wait", 20)
    stim.wr(REG_CTRL, 0)
    resize_ring(stim, URGENT, 4)
    stim.wr(REG_CTRL, 1)
    stim.send(desc, frame)
    stim.expect_job(desc, frame, note="read open while the urgent ring is resized")
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("wait", SLOW_MEMORY + RESPONSE_WAIT)
    stim.rd(ring_reg(NORMAL, RING_HEAD), stim.tail[NORMAL])

    # Three descriptors posted while fetching is off, then the ring shrinks
    stim.wr(REG_CTRL, 0)
    resize_ring(stim, NORMAL, 4)
    posted = [job(slot, 6) for slot in (3, 6, 7)]
    for desc, _ in posted:
        stim.post(desc)
    resize_ring(stim, NORMAL, 2)
    stim.rd(ring_reg(NORMAL, RING_HEAD), 0)
    stim.rd(ring_reg(NORMAL, RING_TAIL), 0)
    stim.wr(REG_CTRL, 1)
    stim.cmd("wait", 2 * SLOW_MEMORY)
    stim.cmd("check_cpl", stim.jobs)

    # Doorbells fetch entries 0 and 1 as memory holds them, never entry 2
    for entry, tail in enumerate([1, 0]):
        desc, frame = posted[entry]
        stim.tail[NORMAL] = tail
        stim.wr(ring_reg(NORMAL, RING_TAIL), tail)
        stim.send(desc, frame)
        stim.expect_job(desc, frame, note=f"left at entry {entry} of the shrunk ring")
        stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("wait", SLOW_MEMORY + RESPONSE_WAIT)
    stim.rd(ring_reg(NORMAL, RING_HEAD), 0)

    # A new descriptor is posted at the entry of the open read before its
    # data comes, so the data must not be taken for the new descriptor
    lost, lost_frame = job(1, 9)
    stim.comment(f"descriptor {lost.tag:08X}: read open at entry 0, never run")
    stim.post(lost)
    stim.cmd("wait", 20)
    stim.wr(REG_CTRL, 0)
    resize_ring(stim, NORMAL, 2)
    desc, frame = job(4, 9)
    stim.post(desc)
    stim.wr(REG_CTRL, 1)
    stim.send(desc, frame)
    stim.expect_job(desc, frame, note="posted at entry 0 under the open read")
    stim.cmd("wait_cpl", stim.jobs)
    stim.wr(REG_FRAME_TIMEOUT, 600)
    stim.send(lost, lost_frame)
    drops += 1
    stim.cmd("wait", 1200)
    stim.rd(REG_CNT_DROPS, drops)
    stim.rd(ring_reg(NORMAL, RING_HEAD), 1)
    stim.cmd("expect_drop", drops)
    stim.check_counters()


# =============================================================================
# Fetching turned off where a record write is answered
# =============================================================================

def test_cpl_write_open(stim):
    job, ring = ring_case(stim, 3, 0xC0E, 0xC0E00000)

    desc, frame = job(0, 1)
    stim.job(desc, frame, note="record at entry 0")
    ring.complete(1)
    check_ring(stim, ring)

    # The reads around a write of 0 give the edge at which CTRL changes
    for phase in range(4):
        stim.cmd("calibrate", f"{REG_CTRL:04X}", "00000000", phase)
        stim.wr(REG_CTRL, 1)

    # B and C are fetched first, and their frames follow the hold, so that
    # B's record is open when fetching stops and C is held behind it
    held = [held_job(stim, *job(slot, 2), note="frame sent after the hold")
            for slot in (1, 2)]
    stim.cmd("wait", 300)
    stim.cmd("hold_record")
    for desc, frame, result in held:
        stim.send(desc, frame)
        stim.expect(result)
        stim.results.append(result)
    stim.cmd("meet", f"{REG_CTRL:04X}", "00000000")
    ring.complete(2)
    check_ring(stim, ring)
    stim.rd(REG_CTRL, 0)
    stim.cmd("irq", 1)
    clear_cpl(stim)

    # C goes out with fetching still off, a later descriptor waits
    late, late_frame = job(3, 2)
    stim.post(late)
    write_head(stim, ring, ring.tail)
    check_ring(stim, ring)
    stim.cmd("irq", 1)
    stim.rd(ring_reg(NORMAL, RING_HEAD), 3)
    stim.wr(REG_CTRL, 1)
    stim.send(late, late_frame)
    stim.expect_job(late, late_frame, note="posted while fetching was off")
    ring.complete(1)
    check_ring(stim, ring)
    stim.check_counters()


RING_TESTS = {
    "cpl_ring_shrink": test_cpl_ring_shrink,
    "cpl_head_wrap": test_cpl_head_wrap,
    "desc_size_read_open": test_desc_size_read_open,
    "cpl_write_open": test_cpl_write_open,
}
