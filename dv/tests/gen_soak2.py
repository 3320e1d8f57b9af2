# =============================================================================
# gen_soak2.py : error and limit path test cases
# =============================================================================

import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model.block import (DECODE_FAIL, DESC_INVALID, FRAME_LENGTH, FRAME_MISSING, OK,  # noqa: E402
                         Descriptor, descriptor_refusal, run_job)
from model.channel import make_frame  # noqa: E402
from model.code import Code  # noqa: E402
from model.encode import run_encode_job  # noqa: E402
from model.harq import HarqStore  # noqa: E402
from model.ratematch import buffer_length  # noqa: E402
from gen_harq import (BACKGROUND, CPL_BASE, CPL_RING, DECERR, DEFAULT_TIMEOUT,  # noqa: E402
                      EXOKAY, IRQ_ALL, IRQ_CODE, IRQ_CPL, IRQ_DROP, IRQ_ERR, IRQ_FAIL, IRQ_FATAL,
                      NORMAL, REG_CNT_DROPS, REG_CTRL, REG_ERR_INFO, REG_FATAL_INFO,
                      REG_FRAME_TIMEOUT, REG_HARQ_CLEAR, REG_HARQ_STATUS, REG_IRQ_ENABLE,
                      REG_IRQ_STATUS, REG_STATUS, RING_HEAD, RING_SIZE, RING_TAIL, SLVERR, URGENT,
                      code_blk, code_cmd, codeword, encode_frame, encode_job, expect, fatal_info,
                      harq_end, harq_job, harq_status, load_code, noisy_frame, read_fatal_info,
                      ring_reg)

# Descriptor bits that no field uses (47, 55:50 and 63:61)
RESERVED_BITS = 1 << 47 | 0x3F << 50 | 0x7 << 61

# A record's write response can be held up to 32 cycles by the testbench
RESPONSE_WAIT = 50


def post_raw(stim, desc, extra, ring=NORMAL):
    """Post a descriptor with extra bits ORed into its word."""
    stim.posted[desc.tag] = desc
    addr = stim.ring_base[ring] + 16 * stim.tail[ring]
    stim.cmd("mem", f"{addr:08X}", f"{desc.pack() | extra:032X}")
    stim.tail[ring] = (stim.tail[ring] + 1) % stim.ring_size[ring]
    stim.wr(ring_reg(ring, RING_TAIL), stim.tail[ring])


def raw_job(stim, desc, frame, extra, note):
    result = stim.predict(desc, frame, note=note)
    post_raw(stim, desc, extra)
    stim.send(desc, frame)
    stim.expect(result)
    stim.results.append(result)
    return result


def settle(stim):
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("wait", RESPONSE_WAIT)


def check_halt_end(stim, done, info):
    """Close a halt test on the records that were written, which are the
    only ones the counters see."""
    settle(stim)
    stim.rd(ring_reg(CPL_RING, RING_TAIL), len(done))
    stim.rd(REG_FATAL_INFO, info)
    stim.results = done
    stim.check_counters()


class JobMaker:
    """Noiseless decode jobs at cap 6, tagged in order after the given tag."""

    def __init__(self, stim, rng, tag, nc=2):
        self.stim = stim
        self.rng = rng
        self.tag = tag
        self.nc = nc

    def next_tag(self):
        self.tag += 1
        return self.tag

    def __call__(self, slot, seq, entry=0):
        code = self.stim.codes[entry][0]
        desc = Descriptor(tag=self.next_tag(), slot=slot, seq=seq, code=entry, e=code.n,
                          nc=self.nc, cap=6)
        return desc, make_frame(code, codeword(code, self.rng), code.n, 0, 0, 0)


# =============================================================================
# Descriptor fields at their limits
# =============================================================================

def test_limit_fields(stim):
    small, tiny = stim.setup_codes("gf4_z16_mb2", "gf4_z8_mb1")
    rng = random.Random(0x11F0)
    nrng = np.random.default_rng(0x11F0)
    tag = 0x11F00000
    full = small.n

    def decode(label, extra=0, snr=None, **fields):
        nonlocal tag
        tag += 1
        values = dict(tag=tag, slot=tag % 8, seq=tag % 16, code=0, e=full, nc=1, cap=8)
        values.update(fields)
        desc = Descriptor(**values)
        code, valid = stim.codes[desc.code]
        if descriptor_refusal(desc, code, valid, stim.build) is None:
            word = codeword(code, rng, desc.s)
            frame = make_frame(code, word, desc.e, desc.k0, desc.s, desc.p, snr,
                               nrng if snr is not None else None)
        else:
            frame = make_frame(code, codeword(code, rng), code.n, 0, 0, 0)
        result = raw_job(stim, desc, frame, extra, label)
        stim.cmd("wait_cpl", stim.jobs)
        return result

    # E at and past its limits
    assert decode("E 0", e=0).completion.status == DESC_INVALID
    assert decode("E 16385", e=16385).completion.status == DESC_INVALID
    assert decode("E 65535", e=0xFFFF).completion.status == DESC_INVALID

    # Reserved bits set, each field at a limit
    assert decode("reserved bits, cap 31", RESERVED_BITS, snr=5.0,
                  cap=31, nc=2).completion.status in (OK, DECODE_FAIL)
    assert decode("reserved bits, cap 32 in five bits", RESERVED_BITS,
                  cap=0).completion.status == DESC_INVALID
    assert decode("reserved bits, nc 0", RESERVED_BITS, nc=0).completion.status == DESC_INVALID
    assert decode("cap 1, nc 2, noisy", snr=4.0, cap=1, nc=2).completion.status in (OK,
                                                                                   DECODE_FAIL)

    # P takes every information position left
    length = buffer_length(small, 0, small.km)
    decode("P = Km, parity only", snr=9.0, p=small.km, e=length)
    length = buffer_length(small, 17, small.km - 17)
    decode("S 17, P = Km - S", snr=9.0, s=17, p=small.km - 17, e=length, k0=length - 1)
    assert decode("S 17, P = Km - S + 1", s=17, p=small.km - 16,
                  e=length).completion.status == DESC_INVALID

    # k0 at L - 1 with a wrap at once, and E of two buffers plus one
    length = buffer_length(small, 5, 3)
    decode("k0 L - 1, E 2L + 1", snr=2.0, s=5, p=3, k0=length - 1, e=2 * length + 1, nc=2)
    assert decode("k0 L", s=5, p=3, k0=length, e=length).completion.status == DESC_INVALID
    assert decode("S Km", s=small.km, e=10).completion.status == DESC_INVALID

    # An entry rewritten after its commit is not valid until committed again
    stim.comment("entry 1: a block word written after the commit clears valid")
    row, col = sorted(tiny.blocks)[0]
    shift, coef = tiny.blocks[(row, col)]
    stim.wr(code_blk(1, row, col), Code.block_word(shift, coef))
    stim.rd(code_cmd(1), 0, 0x7)
    stim.codes[1] = (tiny, False)
    assert decode("entry written, not committed", code=1,
                  e=tiny.n).completion.status == DESC_INVALID
    stim.cmd("wait", RESPONSE_WAIT)
    stim.wr(code_cmd(1), 0)
    stim.rd(code_cmd(1), 0, 0x7)
    stim.wr(code_cmd(1), 1)
    stim.rd(code_cmd(1), 1, 0x7)
    stim.codes[1] = (tiny, True)
    assert decode("committed again", code=1, e=tiny.n, snr=6.0).completion.status in (
        OK, DECODE_FAIL)

    # Encode descriptors ignore the decode fields and reserved bits
    if stim.build.has_enc:
        for slot, s, extra, label in [(15, 0, RESERVED_BITS, "reserved bits"),
                                      (8, small.km - 1, 0, "S Km - 1")]:
            tag += 1
            desc = Descriptor(tag=tag, slot=slot, seq=3, code=0, encode=True, s=s, e=0, nc=0,
                              cap=0, k0=0xFFFF, p=0xFFFF, harq_combine=True, et_disable=True)
            info = [rng.randrange(small.q) for _ in range(small.km - s)]
            result = run_encode_job(desc, small, True, info, None, stim.build)
            assert result.completion.status == OK
            stim.comment(f"encode job {desc.tag:08X} slot {slot} S {s}: {label}, decode fields "
                         "out of range")
            post_raw(stim, desc, extra)
            encode_frame(stim, desc, info, small.q)
            expect(stim, result)
            stim.cmd("wait_cpl", stim.jobs)

        # One beat too many, S = Km, and a decode slot
        info = [rng.randrange(small.q) for _ in range(small.km)]
        for slot, s, beats, label in [(12, 0, 2, "one beat too many"), (13, small.km, 1, "S Km"),
                                      (7, 0, None, "decode slot")]:
            tag += 1
            desc = Descriptor(tag=tag, slot=slot, seq=5, code=0, encode=True, s=s, e=1)
            result = encode_job(stim, desc, info[:small.km - s], beats=beats, note=label)
            assert result.completion.status != OK
            stim.cmd("wait_cpl", stim.jobs)
    stim.check_counters()


# =============================================================================
# Descriptor rings of size 0 and 1, pointers at their bounds
# =============================================================================

def test_desc_ring_tiny(stim):
    [small] = stim.setup_codes("gf4_z16_mb2")
    rng = random.Random(0x7117)
    tag = 0x71170000

    def job(ring, slot, seq):
        nonlocal tag
        tag += 1
        desc = Descriptor(tag=tag, slot=slot, seq=seq, code=0, e=small.n, nc=2, cap=6)
        frame = make_frame(small, codeword(small, rng), small.n, 0, 0, 0)
        return desc, frame

    # Sizes 0 and 1 take no doorbell that would make them non-empty
    stim.wr(REG_CTRL, 0)
    stim.wr(ring_reg(NORMAL, RING_SIZE), 0)
    stim.wr(ring_reg(URGENT, RING_SIZE), 1)
    stim.wr(ring_reg(BACKGROUND, RING_SIZE), 0xFFFF)
    stim.ring_size = [1, 0, 0xFFFF]
    stim.tail = [0, 0, 0]
    stim.wr(REG_CTRL, 1)
    held = {}
    for ring in (URGENT, NORMAL):
        desc, frame = job(ring, ring, 1)
        held[ring] = (desc, frame)
        addr = stim.ring_base[ring]
        stim.cmd("mem", f"{addr:08X}", f"{desc.pack():032X}")
    stim.wr(ring_reg(NORMAL, RING_TAIL), 0, SLVERR)
    stim.wr(ring_reg(NORMAL, RING_TAIL), 1, SLVERR)
    stim.wr(ring_reg(URGENT, RING_TAIL), 1, SLVERR)
    stim.wr(ring_reg(URGENT, RING_TAIL), 0)

    # The whole word is compared, not its low half
    stim.wr(ring_reg(BACKGROUND, RING_TAIL), 0xFFFF, SLVERR)
    stim.wr(ring_reg(BACKGROUND, RING_TAIL), 0x0001_0000, SLVERR)
    stim.wr(ring_reg(BACKGROUND, RING_TAIL), 0x8000_0000, SLVERR)
    stim.wr(ring_reg(CPL_RING, RING_HEAD), 0x0001_0000, SLVERR)
    stim.wr(ring_reg(CPL_RING, RING_HEAD), stim.cpl_size, SLVERR)
    stim.cmd("wait", 400)
    stim.cmd("check_cpl", 0)
    for ring in range(3):
        stim.rd(ring_reg(ring, RING_HEAD), 0)
        stim.rd(ring_reg(ring, RING_TAIL), 0)
    stim.rd(ring_reg(CPL_RING, RING_HEAD), 0)
    stim.rd(REG_STATUS, 2, 0x3)

    # Size 2 is the smallest ring that works, across its wrap
    stim.wr(REG_CTRL, 0)
    stim.wr(ring_reg(URGENT, RING_SIZE), 2)
    stim.wr(ring_reg(NORMAL, RING_SIZE), 2)
    stim.wr(ring_reg(BACKGROUND, RING_SIZE), 2)
    stim.ring_size = [2, 2, 2]
    stim.wr(REG_CTRL, 1)
    for ring in (URGENT, NORMAL):
        desc, frame = held[ring]
        result = stim.predict(desc, frame, note=f"left in ring {ring} while it was unusable")
        stim.tail[ring] = 1
        stim.wr(ring_reg(ring, RING_TAIL), 1)
        stim.send(desc, frame)
        stim.expect(result)
        stim.results.append(result)
    stim.cmd("wait_cpl", stim.jobs)
    for number in range(5):
        ring = [URGENT, NORMAL, BACKGROUND][number % 3]
        desc, frame = job(ring, 2 + number % 5, 2 + number)
        stim.job(desc, frame, ring=ring, note=f"ring {ring} of two entries")
        stim.cmd("wait_cpl", stim.jobs)
    for ring in range(3):
        stim.rd(ring_reg(ring, RING_HEAD), stim.tail[ring])

    # A tail written back to the head takes back descriptors not yet fetched
    stim.wr(REG_CTRL, 0)
    stim.wr(ring_reg(BACKGROUND, RING_SIZE), 4)
    stim.ring_size[BACKGROUND] = 4
    stim.tail[BACKGROUND] = 0
    taken = [job(BACKGROUND, slot, 9) for slot in (6, 7)]
    for desc, _ in taken:
        stim.post(desc, BACKGROUND)
    stim.wr(ring_reg(BACKGROUND, RING_TAIL), 0)
    stim.wr(REG_CTRL, 1)
    stim.cmd("wait", 400)
    stim.cmd("check_cpl", stim.jobs)
    stim.rd(ring_reg(BACKGROUND, RING_HEAD), 0)
    stim.wr(ring_reg(BACKGROUND, RING_TAIL), 2)
    for desc, frame in taken:
        stim.send(desc, frame)
        stim.expect_job(desc, frame, note="posted again by a second doorbell")
    stim.cmd("wait_cpl", stim.jobs)
    stim.rd(ring_reg(BACKGROUND, RING_HEAD), 2)
    stim.check_counters()


# =============================================================================
# EXOKAY on the manager port, under long memory latency
# =============================================================================

def test_axi_exokay(stim):
    [small] = stim.setup_codes("gf4_z16_mb2")
    stim.wr(REG_IRQ_ENABLE, IRQ_FATAL)
    rng = random.Random(0xE0C)
    nrng = np.random.default_rng(0xE0C)
    tag = 0xE0C00000
    done = []

    def job(slot, snr=5.0):
        nonlocal tag
        tag += 1
        desc = Descriptor(tag=tag, slot=slot, seq=tag % 16, code=0, e=small.n, nc=2, cap=6)
        frame = make_frame(small, codeword(small, rng), small.n, 0, 0, 0, snr, nrng)
        return desc, frame

    def halted(info):
        stim.rd(REG_STATUS, 1, 1)
        stim.rd(REG_FATAL_INFO, info)
        stim.rd(REG_IRQ_STATUS, IRQ_FATAL, IRQ_FATAL)
        stim.cmd("irq", 1)
        stim.rd(ring_reg(CPL_RING, RING_TAIL), len(done))

    def clear(info):
        stim.wr(REG_IRQ_STATUS, IRQ_FATAL)
        stim.rd(REG_STATUS, 0, 1)
        stim.rd(REG_FATAL_INFO, info)
        stim.cmd("irq", 0)

    desc, frame = job(0)
    done.append(stim.job(desc, frame, note="record at entry 0"))
    settle(stim)

    # Record write answered EXOKAY
    record_info = fatal_info(EXOKAY)
    stim.cmd("mem_lat", 60, 200)
    stim.cmd("mem_err", f"{CPL_BASE + 16:08X}", EXOKAY)
    desc, frame = job(1)
    stim.comment("record write answered EXOKAY")
    stim.job(desc, frame, note="its record write gets EXOKAY")
    settle(stim)
    halted(record_info)
    clear(record_info)
    desc, frame = job(2)
    done.append(stim.job(desc, frame, note="record at entry 1 after the clear"))
    settle(stim)

    # Descriptor read answered EXOKAY, read again after the clear
    read_info = read_fatal_info(URGENT, EXOKAY)
    head = stim.tail[URGENT]
    stim.cmd("mem_err", f"{stim.ring_base[URGENT] + 16 * head:08X}", EXOKAY)
    desc, frame = job(3)
    stim.comment("descriptor read answered EXOKAY")
    stim.post(desc, URGENT)
    stim.cmd("wait_fetch", 4)
    stim.cmd("wait", 400)
    halted(read_info)
    stim.rd(ring_reg(URGENT, RING_HEAD), head)
    clear(read_info)
    stim.send(desc, frame)
    done.append(stim.expect_job(desc, frame, note="read again after the clear"))
    settle(stim)

    # Back-to-back jobs on slow memory fill the completion queue
    stim.cmd("mem_lat", 150, 300)
    for number in range(6):
        desc, frame = job(number, snr=6.0)
        done.append(stim.job(desc, frame, ring=number % 3, note="slow memory"))
    check_halt_end(stim, done, read_info)


# =============================================================================
# Interrupt causes and enables
# =============================================================================

def test_irq_causes(stim):
    [small] = stim.setup_codes("gf4_z16_mb2")
    rng = random.Random(0x1A0)
    tag = 0x1A000000

    def clear_all():
        stim.wr(REG_IRQ_STATUS, IRQ_ALL)
        stim.rd(REG_IRQ_STATUS, 0)
        stim.cmd("irq", 0)

    # CODE from a refused commit, raised when its enable is written later
    bad = Code(4, 12, 4, 1, {(0, 0): (1, 1), (0, 3): (2, 2)})
    stim.program(3, bad)
    stim.rd(REG_IRQ_STATUS, IRQ_CODE)
    stim.cmd("irq", 0)
    stim.wr(REG_IRQ_ENABLE, IRQ_CODE)
    stim.cmd("irq", 1)
    stim.wr(REG_IRQ_STATUS, IRQ_ALL & ~IRQ_CODE)
    stim.cmd("irq", 1)
    stim.wr(REG_IRQ_STATUS, IRQ_CODE)
    stim.cmd("irq", 0)

    # ERR from an invalid descriptor, with ERR_INFO
    stim.wr(REG_IRQ_ENABLE, IRQ_ERR | IRQ_CODE)
    tag += 1
    desc = Descriptor(tag=tag, slot=5, seq=9, code=3, e=small.n)
    frame = make_frame(small, codeword(small, rng), small.n, 0, 0, 0)
    stim.job(desc, frame, note="entry refused")
    settle(stim)
    stim.rd(REG_IRQ_STATUS, IRQ_CPL | IRQ_ERR)
    stim.rd(REG_ERR_INFO, DESC_INVALID | 5 << 8 | 9 << 12)
    stim.cmd("irq", 1)
    clear_all()

    # DROP from a frame for no job, CPL left disabled
    stim.wr(REG_FRAME_TIMEOUT, 400)
    stim.wr(REG_IRQ_ENABLE, IRQ_DROP)
    stray = Descriptor(tag=0, slot=6, seq=2, code=0, e=small.n)
    stim.frame(stray, make_frame(small, [0] * small.n, small.n, 0, 0, 0), small.q)
    stim.cmd("wait", 1200)
    stim.rd(REG_IRQ_STATUS, IRQ_DROP)
    stim.cmd("irq", 1)
    clear_all()
    stim.cmd("expect_drop", 1)

    # ERR from a missing frame, FAIL from a failed decode
    stim.wr(REG_IRQ_ENABLE, IRQ_FAIL)
    tag += 1
    desc = Descriptor(tag=tag, slot=1, seq=4, code=0, e=small.n, nc=1, cap=3)
    stim.post(desc)
    stim.expect_status(desc, FRAME_MISSING, "no frame")
    settle(stim)
    stim.rd(REG_IRQ_STATUS, IRQ_CPL | IRQ_ERR)
    stim.rd(REG_ERR_INFO, FRAME_MISSING | 1 << 8 | 4 << 12)
    stim.cmd("irq", 0)
    stim.wr(REG_FRAME_TIMEOUT, DEFAULT_TIMEOUT)
    for seed in range(200):
        tag += 1
        desc = Descriptor(tag=tag, slot=2, seq=7, code=0, e=small.n, nc=1, cap=1,
                          et_disable=True)
        frame = noisy_frame(small, codeword(small, rng), 1.5, seed)
        if run_job(desc, small, True, frame, stim.offset, stim.build).completion.status \
                == DECODE_FAIL:
            break
    stim.job(desc, frame, note="fails at cap 1")
    settle(stim)
    stim.rd(REG_IRQ_STATUS, IRQ_CPL | IRQ_ERR | IRQ_FAIL)
    stim.cmd("irq", 1)
    stim.wr(REG_IRQ_ENABLE, IRQ_CODE | IRQ_DROP | IRQ_FATAL)
    stim.cmd("irq", 0)
    stim.wr(REG_IRQ_ENABLE, IRQ_CPL)
    stim.cmd("irq", 1)
    clear_all()
    stim.wr(REG_IRQ_ENABLE, 0)
    stim.check_counters()


# =============================================================================
# CTRL.ENABLE and HARQ_CLEAR with jobs in flight
# =============================================================================

def enable_clear_min(stim, small):
    """Without HARQ a clear is taken whatever the job table holds."""
    rng = random.Random(0xEC2)
    jobs = []
    for slot in (2, 5):
        desc = Descriptor(tag=0xEC200000 + slot, slot=slot, seq=slot, code=0, e=small.n, nc=2,
                          cap=6)
        jobs.append((desc, make_frame(small, codeword(small, rng), small.n, 0, 0, 0)))
        stim.post(desc)
    stim.cmd("wait", 300)
    stim.wr(REG_CTRL, 0)
    stim.wr(REG_HARQ_CLEAR, 0xFF)
    stim.rd(REG_HARQ_CLEAR, 0)
    stim.rd(REG_HARQ_STATUS, 0)
    for desc, frame in jobs:
        stim.expect_job(desc, frame, note="fetched before CTRL.ENABLE fell")
        stim.send(desc, frame)
    stim.cmd("wait_cpl", stim.jobs)
    stim.wr(REG_CTRL, 1)
    stim.check_counters()


def test_enable_clear_live(stim):
    [small] = stim.setup_codes("gf4_z16_mb2")
    if not stim.build.has_harq:
        enable_clear_min(stim, small)
        return
    store = HarqStore()
    rng = random.Random(0xEC1)
    tag = 0xEC100000

    def desc_for(slot, seq, combine=False):
        nonlocal tag
        tag += 1
        return Descriptor(tag=tag, slot=slot, seq=seq, code=0, e=small.n, nc=2, cap=6,
                          harq_combine=combine)

    # Processes 0 to 3 valid
    words = {}
    for slot in range(4):
        words[slot] = codeword(small, rng)
        harq_job(stim, store, desc_for(slot, 1), noisy_frame(small, words[slot], 6.0, slot),
                 note="fills the process")
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)

    # Fetched jobs of slots 2 and 5 wait for frames while fetching is turned off
    live = [desc_for(2, 2, True), desc_for(5, 2)]
    for desc in live:
        stim.post(desc)
    stim.cmd("wait", 300)
    stim.wr(REG_CTRL, 0)
    later = desc_for(6, 3)
    stim.post(later)
    stim.cmd("wait", 200)
    stim.rd(ring_reg(NORMAL, RING_HEAD), (stim.tail[NORMAL] - 1) % stim.ring_size[NORMAL])

    # A clear that names a live slot is refused for every bit it holds
    stim.wr(REG_HARQ_CLEAR, 0x0B | 1 << 2, SLVERR)
    stim.wr(REG_HARQ_CLEAR, 1 << 5, SLVERR)
    harq_status(stim, store)
    stim.wr(REG_HARQ_CLEAR, 1 << 1)
    store.clear(1 << 1)
    harq_status(stim, store)

    # The fetched jobs finish while fetching stays off
    frames = [noisy_frame(small, words[2], 6.0, 20), noisy_frame(small, codeword(small, rng),
                                                                 6.0, 21)]
    for desc, frame in zip(live, frames):
        harq_job(stim, store, desc, frame, note="fetched before CTRL.ENABLE fell",
                 send_frame=False)
        stim.send(desc, frame)
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("wait", RESPONSE_WAIT)
    harq_status(stim, store)
    stim.wr(REG_HARQ_CLEAR, 1 << 2 | 1 << 5)
    store.clear(1 << 2 | 1 << 5)
    harq_status(stim, store)

    # Fetching on again takes the held descriptor
    frame = noisy_frame(small, codeword(small, rng), 6.0, 22)
    harq_job(stim, store, later, frame, note="posted while fetching was off",
             send_frame=False)
    stim.wr(REG_CTRL, 1)
    stim.send(later, frame)
    stim.cmd("wait_cpl", stim.jobs)
    harq_job(stim, store, desc_for(1, 9, True), noisy_frame(small, words[1], 6.0, 23),
             note="process 1 cleared, harq_reset")
    harq_end(stim, store)


# =============================================================================
# Sequence numbers at the older limit, timeouts shortened later
# =============================================================================

def test_stream_seq_edges(stim):
    [small] = stim.setup_codes("gf4_z16_mb2")
    stim.wr(REG_FRAME_TIMEOUT, 600)
    job = JobMaker(stim, random.Random(0x5E0), 0x5E000000, nc=1)
    drops = 0

    def stray(slot, seq):
        desc = Descriptor(tag=0, slot=slot, seq=seq, code=0, e=small.n)
        stim.frame(desc, make_frame(small, [0] * small.n, small.n, 0, 0, 0), small.q)

    # A waiting frame half a sequence ahead is kept until its timeout, one
    # step less is older and goes once the job is fetched. Each job is
    # posted 250 cycles after its stray frame starts to wait.
    for slot, stray_seq, label in [(3, 0, "seq 8 ahead, kept until the timeout"),
                                   (4, 1, "seq 7 behind, dropped")]:
        stray(slot, stray_seq)
        stim.cmd("wait", 250)
        desc, frame = job(slot, 8)
        stim.job(desc, frame, note=f"after a stray frame of {label}")
        drops += 1
        stim.cmd("wait_cpl", stim.jobs)
        stim.cmd("wait", RESPONSE_WAIT)
        stim.rd(REG_CNT_DROPS, drops)

    # The job comes first, so the kept frame holds the stream past its timer
    desc, frame = job(5, 8)
    stim.post(desc)
    stim.cmd("wait", 100)
    stray(5, 0)
    stim.frame(desc, frame, small.q)
    stim.expect_status(desc, FRAME_MISSING, "frame behind a kept stray frame")
    drops += 2
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("wait", 1500)
    stim.rd(REG_CNT_DROPS, drops)

    # An invalid job without a frame ends at the timeout, not at its fetch
    desc = Descriptor(tag=job.next_tag(), slot=0, seq=9, code=0, e=small.n, nc=3, cap=6)
    stim.post(desc)
    stim.cmd("wait", 300)
    stim.cmd("check_cpl", stim.jobs)
    stim.expect_status(desc, DESC_INVALID, "nc 3, no frame")
    stim.cmd("wait_cpl", stim.jobs)

    # Timeouts written after a long wait expire at once
    stim.wr(REG_FRAME_TIMEOUT, 0)
    desc, frame = job(6, 2)
    stim.post(desc)
    stray(7, 3)
    stim.cmd("wait", 3000)
    stim.cmd("check_cpl", stim.jobs)
    stim.rd(REG_CNT_DROPS, drops)
    stim.expect_status(desc, FRAME_MISSING, "timeout written after 3,000 cycles")
    stim.wr(REG_FRAME_TIMEOUT, 1000)
    drops += 1
    stim.cmd("wait", 100)
    stim.cmd("check_cpl", stim.jobs)
    stim.rd(REG_CNT_DROPS, drops)
    stim.cmd("expect_drop", drops)
    stim.wr(REG_FRAME_TIMEOUT, DEFAULT_TIMEOUT)
    stim.check_counters()


# =============================================================================
# Locks and slots freed by a failed or discarded record
# =============================================================================

def test_halt_releases(stim):
    small = load_code("gf4_z16_mb2")
    tiny = load_code("gf4_z8_mb1")
    stim.setup({0: small, 1: tiny, 2: tiny})
    stim.wr(REG_IRQ_ENABLE, IRQ_FATAL)
    job = JobMaker(stim, random.Random(0x4A1), 0x4A100000)
    done = []
    info = fatal_info(DECERR)
    harq_answer = SLVERR if stim.build.has_harq else 0

    desc, frame = job(0, 1)
    done.append(stim.job(desc, frame, note="record at entry 0"))
    settle(stim)

    # Job A fails its record write while job B waits for its frame
    stim.cmd("mem_err", f"{CPL_BASE + 16:08X}", DECERR)
    failing, failing_frame = job(1, 2, 1)
    waiting, waiting_frame = job(2, 3, 2)
    stim.post(waiting)
    stim.post(failing)
    stim.cmd("wait", 200)
    stim.send(failing, failing_frame)
    stim.expect_job(failing, failing_frame, note="record write answered DECERR")
    settle(stim)
    stim.rd(REG_STATUS, 1, 1)
    stim.rd(REG_FATAL_INFO, info)
    stim.cmd("irq", 1)

    # A's entry and slot are free, B's are held
    stim.rd(code_cmd(1), 1, 0x7)
    stim.rd(code_cmd(2), 3, 0x7)
    stim.wr(REG_HARQ_CLEAR, 1 << 1)
    stim.wr(REG_HARQ_CLEAR, 1 << 2, harq_answer)
    stim.program(1, tiny)

    # B completes in the halt, its record is discarded
    stim.halted_job(waiting, waiting_frame)
    stim.cmd("wait", 600)
    stim.cmd("check_cpl", stim.jobs)
    stim.rd(code_cmd(2), 1, 0x7)
    stim.wr(REG_HARQ_CLEAR, 1 << 2)
    stim.program(2, tiny)
    stim.rd(REG_STATUS, 1, 1)

    # After the clear both slots and entries run again
    stim.wr(REG_IRQ_STATUS, IRQ_FATAL)
    stim.rd(REG_STATUS, 0, 1)
    stim.cmd("irq", 0)
    for slot, entry, seq in [(1, 1, 4), (2, 2, 5), (1, 2, 6)]:
        desc, frame = job(slot, seq, entry)
        done.append(stim.job(desc, frame, note="after the clear"))
        stim.cmd("wait_cpl", stim.jobs)
    check_halt_end(stim, done, info)


# =============================================================================
# Frame timers held while an encode frame waits for the encoder
# =============================================================================

def test_enc_wait_timer(stim):
    if not stim.build.has_enc:
        stim.cmd("only", "default")
        return
    small, team = stim.setup_codes("gf4_z16_mb2", "gf4_n3888")
    stim.wr(REG_FRAME_TIMEOUT, 300)
    rng = random.Random(0xE7A)

    # The second encode frame waits about 1,000 cycles behind the first
    # packet, three times the timeout, while the decode job's frame is
    # queued behind it
    stim.cmd("sink", 3)
    desc = Descriptor(tag=0xE7A00001, slot=4, seq=1, code=0, e=small.n, nc=2, cap=6)
    frame = make_frame(small, codeword(small, rng), small.n, 0, 0, 0)
    result = stim.predict(desc, frame, note="frame behind two encode frames")
    stim.post(desc)
    stim.cmd("wait", 100)
    for number, slot in enumerate((8, 9)):
        encode = Descriptor(tag=0xE7A00002 + number, slot=slot, seq=2, code=1, encode=True,
                            s=0, e=1)
        encode_job(stim, encode, [rng.randrange(4) for _ in range(team.km)],
                   note="team code, slow sink")
    stim.send(desc, frame)
    stim.expect(result)
    stim.results.append(result)
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("sink", 100)
    stim.wr(REG_FRAME_TIMEOUT, DEFAULT_TIMEOUT)
    stim.check_counters()


# =============================================================================
# A descriptor read that fails twice, a halt ended by reset
# =============================================================================

def test_halt_twice_reset(stim):
    [small] = stim.setup_codes("gf4_z16_mb2")
    stim.wr(REG_IRQ_ENABLE, IRQ_FATAL)
    job = JobMaker(stim, random.Random(0x2F2), 0x2F200000)

    def halted(info):
        stim.rd(REG_STATUS, 1, 1)
        stim.rd(REG_FATAL_INFO, info)
        stim.rd(REG_IRQ_STATUS, IRQ_FATAL, IRQ_FATAL)
        stim.cmd("irq", 1)

    def clear():
        stim.wr(REG_IRQ_STATUS, IRQ_FATAL)
        stim.rd(REG_STATUS, 0, 1)
        stim.cmd("irq", 0)

    desc, frame = job(0, 1)
    stim.job(desc, frame, note="record at entry 0")
    settle(stim)

    # The read of the same descriptor fails again after the first clear
    stim.comment("descriptor 1 of the normal ring answered SLVERR, then DECERR")
    address = f"{stim.ring_base[NORMAL] + 16 * stim.tail[NORMAL]:08X}"
    stim.cmd("mem_err", address, SLVERR)
    stim.cmd("mem_err", address, DECERR)
    desc, frame = job(1, 2)
    stim.post(desc)
    stim.cmd("wait_fetch", 2)
    stim.cmd("wait", 200)
    halted(read_fatal_info(NORMAL, SLVERR))
    clear()
    stim.cmd("wait_fetch", 3)
    stim.cmd("wait", 200)
    halted(read_fatal_info(NORMAL, DECERR))
    stim.rd(ring_reg(NORMAL, RING_HEAD), 1)
    clear()
    stim.send(desc, frame)
    stim.expect_job(desc, frame, note="read a third time")
    settle(stim)

    # A reset ends a halt and clears FATAL_INFO
    stim.cmd("mem_err", f"{CPL_BASE + 32:08X}", SLVERR)
    desc, frame = job(2, 3)
    stim.job(desc, frame, note="its record write gets SLVERR")
    settle(stim)
    halted(fatal_info(SLVERR))
    stim.reset(10)
    stim.rd(REG_STATUS, 2, 3)
    stim.rd(REG_FATAL_INFO, 0)
    stim.rd(REG_IRQ_STATUS, 0)
    stim.cmd("irq", 0)
    stim.setup({0: small}, reset=0)
    desc, frame = job(3, 4)
    stim.job(desc, frame, note="record at entry 0 after the reset")
    stim.check_counters()


# =============================================================================
# Frames longer than any counter of beats
# =============================================================================

def zero_frame(stim, desc, beats):
    stim.cmd("frame", f"{desc.tuser:02X}", f"{beats:X}")
    stim.lines.extend(["0 0"] * (beats - 1) + ["1 0"])


def test_frame_wrap(stim):
    [tiny] = stim.setup_codes("gf4_z8_mb1")
    rng = random.Random(0xF3A)
    tag = 0xF3A00000

    # Two beats wanted, then each count that a 13 or 14-bit counter would
    # take for two
    for number, extra in enumerate([1 << 13, 1 << 14]):
        tag += 1
        desc = Descriptor(tag=tag, slot=number, seq=number, code=0, e=tiny.n, nc=1, cap=4)
        stim.post(desc)
        zero_frame(stim, desc, 2 + extra)
        stim.expect_status(desc, FRAME_LENGTH, f"{2 + extra} beats for 2")
        stim.cmd("wait_cpl", stim.jobs)
    for number, extra in enumerate([1 << 5, 1 << 6, 1 << 8, 1 << 10]):
        if not stim.build.has_enc:
            break
        tag += 1
        desc = Descriptor(tag=tag, slot=9 + number, seq=1, code=0, encode=True, s=0, e=1)
        stim.post(desc)
        zero_frame(stim, desc, 1 + extra)
        stim.expect_status(desc, FRAME_LENGTH, f"encode, {1 + extra} beats for 1")
        stim.cmd("wait_cpl", stim.jobs)

    tag += 1
    desc = Descriptor(tag=tag, slot=5, seq=5, code=0, e=tiny.n, nc=1, cap=4)
    frame = make_frame(tiny, codeword(tiny, rng), tiny.n, 0, 0, 0)
    stim.job(desc, frame, note="the stream works on")
    stim.check_counters()


# =============================================================================
# Held records written while fetching is off
# =============================================================================

def test_cpl_full_disabled(stim):
    small = load_code("gf4_z16_mb2")
    stim.cpl_size = 2
    stim.setup({0: small})
    rng = random.Random(0xCF0)
    held_answer = SLVERR if stim.build.has_harq else 0

    for number in range(3):
        desc = Descriptor(tag=0xCF000001 + number, slot=number, seq=number, code=0, e=small.n,
                          nc=2, cap=6)
        frame = make_frame(small, codeword(small, rng), small.n, 0, 0, 0)
        stim.job(desc, frame, note="behind a full completion ring")
    stim.cmd("wait", 1500)
    stim.cmd("check_cpl", 1)

    # The slots of held records stay in the job table
    stim.wr(REG_CTRL, 0)
    stim.wr(REG_HARQ_CLEAR, 1 << 1, held_answer)
    stim.wr(REG_HARQ_CLEAR, 1 << 2, held_answer)
    stim.rd(code_cmd(0), 3, 0x7)
    stim.rd(REG_STATUS, 0, 0x3)

    # Each head write lets one more record out although fetching is off
    for number in (1, 2):
        stim.wr(ring_reg(CPL_RING, RING_HEAD), number % 2)
        stim.cmd("wait_cpl", 1 + number)
        stim.cmd("wait", RESPONSE_WAIT)
    stim.wr(REG_HARQ_CLEAR, 1 << 1 | 1 << 2)
    stim.rd(code_cmd(0), 1, 0x7)
    stim.rd(REG_STATUS, 2, 0x3)
    stim.wr(ring_reg(CPL_RING, RING_HEAD), 1)
    stim.wr(REG_CTRL, 1)

    desc = Descriptor(tag=0xCF000004, slot=3, seq=3, code=0, e=small.n, nc=2, cap=6)
    frame = make_frame(small, codeword(small, rng), small.n, 0, 0, 0)
    stim.job(desc, frame, note="after fetching is on again")
    stim.check_counters()


# =============================================================================
# A descriptor read answered while the rings are halted
# =============================================================================

def test_halt_read_in_flight(stim):
    [small] = stim.setup_codes("gf4_z16_mb2")
    stim.wr(REG_IRQ_ENABLE, IRQ_FATAL)
    job = JobMaker(stim, random.Random(0x4F1), 0x4F100000)
    done = []
    latency = 300

    stim.cmd("mem_lat", latency, latency)
    desc, frame = job(0, 1)
    done.append(stim.job(desc, frame, note="record at entry 0"))
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("wait", latency + RESPONSE_WAIT)

    # B's descriptor is read 100 cycles after A's record is written, so its
    # data comes after the error response to that record
    stim.cmd("mem_err", f"{CPL_BASE + 16:08X}", SLVERR)
    desc, frame = job(1, 2)
    stim.job(desc, frame, note="its record write gets SLVERR")
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("wait", 100)
    late, late_frame = job(2, 3)
    stim.post(late)
    stim.cmd("wait", 2 * latency + 100)
    stim.rd(REG_STATUS, 1, 1)
    stim.rd(REG_FATAL_INFO, fatal_info(SLVERR))
    stim.cmd("irq", 1)
    stim.rd(ring_reg(CPL_RING, RING_TAIL), 1)

    # B runs once after the clear, whether it was kept or read again
    stim.wr(REG_IRQ_STATUS, IRQ_FATAL)
    stim.rd(REG_STATUS, 0, 1)
    stim.cmd("irq", 0)
    stim.send(late, late_frame)
    done.append(stim.expect_job(late, late_frame, note="descriptor answered in the halt"))
    stim.cmd("wait_cpl", stim.jobs)
    desc, frame = job(3, 4)
    done.append(stim.job(desc, frame, note="next descriptor"))
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("wait", latency + RESPONSE_WAIT)
    stim.rd(ring_reg(NORMAL, RING_HEAD), stim.tail[NORMAL])
    stim.rd(ring_reg(CPL_RING, RING_TAIL), len(done))
    stim.results = done
    stim.check_counters()


# =============================================================================
# Fetching turned off and on while a descriptor read is open
# =============================================================================

def test_enable_read_in_flight(stim):
    [small] = stim.setup_codes("gf4_z16_mb2")
    rng = random.Random(0xEF1)
    latency = 300
    stim.cmd("mem_lat", latency, latency)

    # The read of each descriptor is open while CTRL.ENABLE falls, and the
    # enable comes back before, or after, its data
    for number, gap in enumerate([10, 400, 10, 400]):
        desc = Descriptor(tag=0xEF100001 + number, slot=number, seq=number, code=0,
                          e=small.n, nc=2, cap=6)
        frame = make_frame(small, codeword(small, rng), small.n, 0, 0, 0)
        result = stim.predict(desc, frame, note=f"enable back after {gap} cycles")
        stim.post(desc)
        stim.cmd("wait", 20)
        stim.wr(REG_CTRL, 0)
        stim.cmd("wait", gap)
        stim.rd(ring_reg(NORMAL, RING_HEAD), 0, 0)
        stim.wr(REG_CTRL, 1)
        stim.send(desc, frame)
        stim.expect(result)
        stim.results.append(result)
        stim.cmd("wait_cpl", stim.jobs)
        stim.cmd("wait", latency + RESPONSE_WAIT)
        stim.rd(ring_reg(NORMAL, RING_HEAD), stim.tail[NORMAL])
    stim.check_counters()


SOAK2_TESTS = {
    "limit_fields": test_limit_fields,
    "desc_ring_tiny": test_desc_ring_tiny,
    "axi_exokay": test_axi_exokay,
    "irq_causes": test_irq_causes,
    "enable_clear_live": test_enable_clear_live,
    "stream_seq_edges": test_stream_seq_edges,
    "halt_releases": test_halt_releases,
    "enc_wait_timer": test_enc_wait_timer,
    "halt_twice_reset": test_halt_twice_reset,
    "frame_wrap": test_frame_wrap,
    "cpl_full_disabled": test_cpl_full_disabled,
    "halt_read_in_flight": test_halt_read_in_flight,
    "enable_read_in_flight": test_enable_read_in_flight,
}
