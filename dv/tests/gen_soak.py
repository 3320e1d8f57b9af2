# =============================================================================
# gen_soak.py : mixed-traffic soak and code shape test cases
# =============================================================================

import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model.block import FRAME_MISSING, Descriptor  # noqa: E402
from model.channel import make_frame  # noqa: E402
from model.code import Code  # noqa: E402
from model.construct import build_staircase, staircase_pattern  # noqa: E402
from model.harq import HarqStore  # noqa: E402
from model.ratematch import buffer_length  # noqa: E402
from model.encode import run_encode_job  # noqa: E402
from gen_harq import (BACKGROUND, CPL_RING, DEFAULT_TIMEOUT, IRQ_COMPLETION_BITS,  # noqa: E402
                      NORMAL, REG_CNT_FRAMES, REG_CNT_LAT_MAX, REG_CTRL, REG_FRAME_TIMEOUT,
                      REG_HARQ_CLEAR, REG_HARQ_STATUS, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_OFFSET,
                      REG_STATUS, RING_BASE, RING_HEAD, RING_SIZE, RING_TAIL, SLVERR, URGENT,
                      code_blk, code_cmd, code_hdr, codeword, encode_frame, encode_job, expect,
                      harq_job, harq_status, load_code, noisy_frame, only, ring_reg)

# The testbench holds a record's write response for up to 32 cycles, and an
# entry stays locked until that response
RESPONSE_WAIT = 50


def random_staircase(q, z, nb, mb, seed):
    """Staircase code with random shifts and coefficients. Girth is not
    checked, so that every shape, however dense, is built at once."""
    rng = random.Random(seed)
    code = Code(q, z, nb, mb)
    for block in sorted(staircase_pattern(nb, mb)):
        code.blocks[block] = (rng.randrange(z), rng.randrange(1, q))
    return code


# =============================================================================
# Completion ring drain
# =============================================================================

# The completion ring is smaller than a round of jobs, so records are taken
# in steps of at most one ring less one entry, and the head is written after
# each step. Waiting for more would wait on a ring the block cannot fill.
def drain(stim):
    while stim.acked < stim.jobs:
        stim.acked = min(stim.jobs, stim.acked + stim.cpl_size - 1)
        stim.cmd("wait_cpl", stim.acked)
        stim.wr(ring_reg(CPL_RING, RING_HEAD), (stim.acked - stim.cpl_start) % stim.cpl_size)


# =============================================================================
# Code shapes
# =============================================================================

# Shapes at the limits of the code entry rules, decoded at both iteration
# limits and both nc values, with the entry reloaded between jobs
SHAPES = [
    (4, 160, 24, 6, 5.5),
    (4, 8, 32, 1, 9.0),
    (4, 8, 2, 1, 3.0),
    (4, 160, 2, 1, 3.0),
    (32, 8, 2, 1, 8.0),
    (32, 32, 32, 1, 14.0),
    (32, 8, 32, 6, 11.0),
    (32, 32, 7, 6, 9.0),
]

SHAPE_OFFSETS = [1, 0, 63, 3, 2, 40]


def reload_entry(stim, entry, code):
    """Clear the block words of the previous code that the new one leaves
    out, then load the new one."""
    old = stim.codes.get(entry, (None, False))[0]
    if old is not None:
        for row, col in sorted(set(old.blocks) - set(code.blocks)):
            stim.wr(code_blk(entry, row, col), 0)
    stim.program(entry, code)


def code_shapes(stim, shapes, seed):
    rng = random.Random(seed)
    nrng = np.random.default_rng(seed)
    stim.setup({})
    tag = seed << 16
    entries = [0, 15]

    for number, (q, z, nb, mb, snr) in enumerate(shapes):
        entry = entries[number % 2]
        code = random_staircase(q, z, nb, mb, rng.randrange(1 << 30))
        reload_entry(stim, entry, code)
        valid = stim.codes[entry][1]
        slots = [(6 * number + i) % 8 for i in range(6)]
        stim.set_offset(SHAPE_OFFSETS[number % len(SHAPE_OFFSETS)])

        # Held frame, so the entry is locked while the job waits
        word = codeword(code, rng)
        first = Descriptor(tag=tag, slot=slots[0], seq=number, code=entry, e=code.n, nc=1, cap=1)
        frame = make_frame(code, word, code.n, 0, 0, 0)
        result = stim.predict(first, frame, note="noiseless, cap 1")
        stim.post(first)
        if valid:
            stim.cmd("wait", 200)
            stim.wr(code_hdr(entry), code.header_word(), SLVERR)
            stim.rd(code_cmd(entry), 3, 0x7)
        stim.send(first, frame)
        stim.expect(result)
        stim.results.append(result)
        tag += 1

        # Noisy frames at both caps, one rate-matched
        length = code.n
        s = rng.randrange(1, code.km) if code.km > 1 else 0
        p = rng.randrange(0, code.km - s + 1)
        jobs = [
            ("cap 31 nc 2", dict(nc=2, cap=31, e=length)),
            ("cap 1 nc 2", dict(nc=2, cap=1, e=length, et_disable=True)),
            ("cap 31 nc 1 rate-matched", dict(nc=1, cap=31, s=s, p=p,
                                              e=buffer_length(code, s, p) + 3,
                                              k0=rng.randrange(buffer_length(code, s, p)))),
        ]
        length = buffer_length(code, code.km - 1, 1)
        jobs.append(("S Km - 1, P 1, k0 L - 1, E 1",
                     dict(nc=2, cap=31, s=code.km - 1, p=1, k0=length - 1, e=1)))
        if q == 4 and code.n <= 320:
            jobs.append(("E 16384", dict(nc=1, cap=31, k0=code.n - 1, e=16384)))
        for slot, (label, fields) in zip(slots[1:], jobs):
            desc = Descriptor(tag=tag, slot=slot,
                              seq=rng.randrange(16), code=entry, **fields)
            word = codeword(code, rng, desc.s)
            frame = make_frame(code, word, desc.e, desc.k0, desc.s, desc.p, snr, nrng)
            stim.job(desc, frame, note=f"{label}, Es/N0 {snr} dB")
            tag += 1

        # Encodes with no and with the largest shortening
        for slot, s in [(8 + number % 8, 0), (15 - number % 8, code.km - 1)]:
            desc = Descriptor(tag=tag, slot=slot, seq=rng.randrange(16), code=entry,
                              encode=True, s=s, e=1)
            encode_job(stim, desc, [rng.randrange(q) for _ in range(code.km - s)],
                       note=f"S {s}")
            tag += 1
        stim.cmd("wait_cpl", stim.jobs)
        if valid:
            stim.cmd("wait", RESPONSE_WAIT)
            stim.rd(code_cmd(entry), 1, 0x7)
    stim.check_counters()


def test_code_shapes_gf4_large(stim):
    code_shapes(stim, SHAPES[:1], 0x5A9D)


def test_code_shapes_gf4(stim):
    code_shapes(stim, SHAPES[1:4], 0x5A9E)


def test_code_shapes_gf32(stim):
    code_shapes(stim, [shape for shape in SHAPES if shape[0] == 32], 0x5A9F)


# =============================================================================
# Shared code entry locks
# =============================================================================

def held_job(stim, desc, frame, note):
    """Post a decode job whose frame is sent later by the caller."""
    result = stim.predict(desc, frame, note=note)
    stim.post(desc)
    return desc, frame, result


def release(stim, job):
    desc, frame, result = job
    stim.send(desc, frame)
    stim.expect(result)
    stim.results.append(result)
    stim.cmd("wait_cpl", stim.jobs)


def locked(stim, entry, is_locked):
    """A header write is refused exactly while the entry is locked."""
    code = stim.codes[entry][0]
    if not is_locked:
        stim.cmd("wait", RESPONSE_WAIT)
    stim.rd(code_cmd(entry), 3 if is_locked else 1, 0x7)
    if is_locked:
        stim.wr(code_hdr(entry), code.header_word(), SLVERR)
        stim.rd(code_cmd(entry), 3, 0x7)
    else:
        stim.program(entry, code)


def test_code_lock_shared(stim):
    small, tiny = stim.setup_codes("gf4_z16_mb2", "gf4_z8_mb1")
    rng = random.Random(0x10C5)

    def job(tag, slot, entry, note):
        code = stim.codes[entry][0]
        desc = Descriptor(tag=tag, slot=slot, seq=slot + 1, code=entry, e=code.n, nc=2, cap=8)
        frame = make_frame(code, codeword(code, rng), code.n, 0, 0, 0)
        return held_job(stim, desc, frame, note)

    # Three jobs share entry 0, one uses entry 1
    first = job(0x10C50001, 0, 0, "first of three on entry 0")
    second = job(0x10C50002, 1, 0, "second on entry 0")
    other = job(0x10C50003, 2, 1, "entry 1")
    encoder = None
    if stim.build.has_enc:
        desc = Descriptor(tag=0x10C50004, slot=9, seq=4, code=0, encode=True, e=1)
        info = [rng.randrange(small.q) for _ in range(small.km)]
        encoder = (desc, info, run_encode_job(desc, small, True, info, None, stim.build))
        stim.post(desc)
    stim.cmd("wait", 300)
    locked(stim, 0, True)
    locked(stim, 1, True)

    # Entry 0 stays locked until its last job has completed
    release(stim, first)
    locked(stim, 0, True)
    release(stim, second)
    if encoder is not None:
        locked(stim, 0, True)
        desc, info, result = encoder
        encode_frame(stim, desc, info, small.q)
        expect(stim, result)
        stim.cmd("wait_cpl", stim.jobs)
    locked(stim, 0, False)
    locked(stim, 1, True)
    release(stim, other)
    locked(stim, 1, False)

    # A job that times out releases its entry
    stim.wr(REG_FRAME_TIMEOUT, 1000)
    desc = Descriptor(tag=0x10C50005, slot=3, seq=5, code=1, e=tiny.n, nc=1, cap=4)
    stim.post(desc)
    stim.cmd("wait", 300)
    locked(stim, 1, True)
    stim.expect_status(desc, FRAME_MISSING, "no frame")
    stim.cmd("wait_cpl", stim.jobs)
    locked(stim, 1, False)
    stim.wr(REG_FRAME_TIMEOUT, DEFAULT_TIMEOUT)

    # The reloaded entries decode as before
    for number, entry in enumerate([0, 1]):
        release(stim, job(0x10C50010 + number, 4 + number, entry, "after the reload"))
    stim.check_counters()


# =============================================================================
# Completion rings of no usable entry
# =============================================================================

def cpl_ring_tiny(stim, first_size):
    small = load_code("gf4_z16_mb2")
    stim.cpl_size = first_size
    stim.setup({0: small})
    rng = random.Random(0xC9)

    # A completion ring of size 0 or 1 is always full, so the records wait
    # in the block until the ring is given room
    jobs = []
    for number in range(2):
        desc = Descriptor(tag=0xC9000001 + number, slot=number, seq=number, code=0, e=small.n,
                          nc=2, cap=8)
        frame = make_frame(small, codeword(small, rng), small.n, 0, 0, 0)
        jobs.append(stim.job(desc, frame))
    stim.cmd("wait", 3000)
    stim.cmd("check_cpl", 0)
    for size in (first_size, 1, 3):
        stim.wr(REG_CTRL, 0)
        stim.wr(ring_reg(CPL_RING, RING_SIZE), size)
        stim.wr(REG_CTRL, 1)
        stim.cmd("wait", 1000)
        stim.cmd("check_cpl", 0 if size < 2 else 2)
    stim.rd(ring_reg(CPL_RING, RING_TAIL), 2)
    stim.wr(ring_reg(CPL_RING, RING_HEAD), 2)

    # The ring then works as usual, across its wrap
    for number in range(4):
        desc = Descriptor(tag=0xC9000010 + number, slot=number, seq=number + 4, code=0,
                          e=small.n, nc=1, cap=4)
        frame = make_frame(small, codeword(small, rng), small.n, 0, 0, 0)
        stim.job(desc, frame)
        stim.cmd("wait_cpl", stim.jobs)
        stim.wr(ring_reg(CPL_RING, RING_HEAD), stim.jobs % 3)
    stim.check_counters()


def test_cpl_ring_size0(stim):
    cpl_ring_tiny(stim, 0)


def test_cpl_ring_size1(stim):
    cpl_ring_tiny(stim, 1)


# =============================================================================
# Mixed traffic
# =============================================================================

SOAK_ROUNDS = 3
SOAK_RINGS = [3, 5, 4]
SOAK_CPL = 6
MOVED_BASE = [0x0005_0000, 0x0006_0000, 0x0007_0000, 0x0009_0000]
MOVED_RINGS = [2, 7, 3]
MOVED_CPL = 2
SOAK_SNR = {0: (5.0, 8.0), 1: (9.5, 12.5), 2: (3.5, 6.0), 3: (7.0, 11.0), 4: (2.5, 5.0)}


def soak_codes(stim):
    codes = {0: load_code("gf4_n3888"), 2: load_code("gf4_z16_mb2"),
             4: load_code("gf4_z8_mb1")}
    if stim.build.has_gf32:
        codes[1] = load_code("gf32_n928")
        codes[3] = build_staircase(32, 8, 4, 2, 3201)[0]
    return codes


def rate_fields(code, rng):
    """S, P, k0 and E of a frame that carries all, part or more of the buffer."""
    s = rng.choice([0, 0, rng.randrange(code.km // 4 + 1)])
    p = rng.choice([0, 0, rng.randrange((code.km - s) // 4 + 1)])
    length = buffer_length(code, s, p)
    e = rng.choice([length, length, rng.randrange(length // 2, length + 1),
                    rng.randrange(length, length + length // 3 + 2)])
    return dict(s=s, p=p, e=e, k0=rng.randrange(length))


class Soak:
    def __init__(self, stim, seed):
        self.stim = stim
        self.rng = random.Random(seed)
        self.nrng = np.random.default_rng(seed)
        self.store = HarqStore()
        self.harq = stim.build.has_harq
        self.seq = [self.rng.randrange(16) for _ in range(16)]
        self.packet = [None] * 8
        self.tag = seed << 16

    def next_tag(self):
        self.tag += 1
        return self.tag

    def next_seq(self, slot):
        self.seq[slot] = (self.seq[slot] + 1) % 16
        return self.seq[slot]

    def decode(self, slot, ring, entries, invalid=False, short=False):
        stim, rng = self.stim, self.rng
        entry = rng.choice(entries)
        code = stim.codes[entry][0]
        previous = self.packet[slot]
        again = previous is not None and previous[0] == entry and rng.random() < 0.6
        word = previous[1] if again else codeword(code, rng)
        fields = rate_fields(code, rng)
        if again:
            fields.update(s=previous[2])
            length = buffer_length(code, fields["s"], fields["p"])
            fields["k0"] = rng.randrange(length)
        low, high = SOAK_SNR[entry]
        snr = round(rng.uniform(low, high), 1)
        combine = self.harq and (again or rng.random() < 0.3)
        desc = Descriptor(tag=self.next_tag(), slot=slot, seq=self.next_seq(slot), code=entry,
                          nc=rng.choice([1, 2]), cap=rng.choice([1, 4, 10, 10, 20, 31]),
                          et_disable=rng.random() < 0.15, harq_combine=combine, **fields)
        self.packet[slot] = (entry, word, desc.s)
        if invalid:
            desc.nc = 3
        frame = noisy_frame(code, word, snr, self.nrng.integers(1 << 31), desc.e, desc.k0,
                            desc.s, desc.p)
        note = f"Es/N0 {snr} dB" + (", nc 3" if invalid else "")
        per_beat = {4: 16, 32: 2}[code.q]
        if short and len(frame) > per_beat:
            frame = frame[:(len(frame) - 1) // per_beat * per_beat]
            note += ", one beat short"
        if self.harq:
            harq_job(stim, self.store, desc, frame, ring=ring, note=note)
        else:
            stim.job(desc, frame, ring=ring, note=note)

    def encode(self, slot, ring, entries):
        stim, rng = self.stim, self.rng
        entry = rng.choice(entries)
        code = stim.codes[entry][0]
        s = rng.choice([0, rng.randrange(code.km)])
        desc = Descriptor(tag=self.next_tag(), slot=slot, seq=self.next_seq(slot), code=entry,
                          encode=True, s=s, e=1)
        info = [rng.randrange(code.q) for _ in range(code.km - s)]
        encode_job(stim, desc, info, ring=ring, note=f"S {s}")

    def probe(self):
        """Register reads in the middle of traffic. The testbench checks the
        completion registers to the edge, so their reads carry no mask."""
        stim, rng = self.stim, self.rng
        for addr in rng.sample([REG_STATUS, REG_CNT_FRAMES, REG_CNT_LAT_MAX, REG_HARQ_STATUS,
                                ring_reg(rng.randrange(3), RING_HEAD),
                                ring_reg(CPL_RING, RING_TAIL)], 3):
            stim.rd(addr, 0, 0)
        stim.rd(REG_OFFSET, stim.offset)
        entry = rng.choice(sorted(stim.codes))
        stim.rd(code_cmd(entry), 1, 0x5)
        stim.wr(REG_IRQ_STATUS, rng.choice([IRQ_COMPLETION_BITS, 0x3F, 0x1]))


def soak_round(soak, number):
    stim, rng = soak.stim, soak.rng
    decode_entries = sorted(stim.codes)
    encode_entries = [entry for entry in decode_entries
                      if stim.build.has_enc and stim.codes[entry][0].is_staircase()]

    # Rings and kinds of this round
    sizes = stim.ring_size
    if soak.harq:
        plan = [(URGENT, "decode")] * rng.randrange(1, sizes[URGENT])
        plan += [(NORMAL, rng.choice(["decode", "decode", "encode"]))
                 for _ in range(min(sizes[NORMAL] - 1, 5))]
        plan += [(BACKGROUND, rng.choice(["decode", "decode", "encode"]))
                 for _ in range(rng.randrange(1, sizes[BACKGROUND]))]
        rng.shuffle(plan)
    else:
        plan = [(NORMAL, rng.choice(["decode", "decode", "encode"] if encode_entries
                                    else ["decode"]))
                for _ in range(min(sizes[NORMAL] - 1, 5))]

    # A slot used twice in a round stays on one ring, so that its two
    # descriptors are fetched in frame order
    free = list(range(8))
    rng.shuffle(free)
    encode_free = list(range(8, 16))
    rng.shuffle(encode_free)
    used = {}
    odd = rng.randrange(len(plan))
    paused = number % 2 == 1
    stim.doorbells = number % 2 == 0
    for index, (ring, kind) in enumerate(plan):
        repeat = [s for s, r in used.items() if r == ring and (s < 8) == (kind == "decode")]
        if repeat and rng.random() < 0.3:
            slot = rng.choice(repeat)
        elif kind == "decode":
            slot = free.pop()
        else:
            slot = encode_free.pop()
        used[slot] = ring
        if kind == "encode":
            soak.encode(slot, ring, encode_entries)
        else:
            soak.decode(slot, ring, decode_entries, invalid=(index == odd and number % 3 == 1),
                        short=(index == odd and number % 3 == 2))
        if index == len(plan) // 2:
            soak.probe()
            if paused:
                stim.wr(REG_CTRL, 0)
        if not stim.doorbells and index in (0, len(plan) // 2):
            ring_doorbells(stim)

    # The frames of jobs posted while fetching is off wait at the stream
    # head, far within the frame timeout
    stim.doorbells = True
    ring_doorbells(stim)
    if paused:
        stim.cmd("wait", 1500)
        stim.wr(REG_CTRL, 1)
    drain(stim)


def ring_doorbells(stim):
    for ring in range(3):
        stim.wr(ring_reg(ring, RING_TAIL), stim.tail[ring])


def move_rings(stim, soak):
    """New ring bases and sizes while fetching is off. A descriptor posted
    meanwhile must stay in its ring until fetching is turned on again."""
    stim.wr(ring_reg(NORMAL, RING_BASE), MOVED_BASE[NORMAL], SLVERR)
    stim.wr(REG_CTRL, 0)
    stim.ring_size = list(MOVED_RINGS)
    stim.cpl_size = MOVED_CPL
    stim.tail = [0, 0, 0]
    for ring in range(3):
        stim.wr(ring_reg(ring, RING_BASE), MOVED_BASE[ring])
        stim.wr(ring_reg(ring, RING_SIZE), MOVED_RINGS[ring])
    stim.wr(ring_reg(CPL_RING, RING_BASE), MOVED_BASE[CPL_RING])
    stim.wr(ring_reg(CPL_RING, RING_SIZE), MOVED_CPL)
    stim.cpl_start = stim.acked
    stim.ring_base = MOVED_BASE[:3]

    soak.decode(soak.rng.randrange(8), NORMAL, [2])
    stim.cmd("wait", 600)
    stim.cmd("check_cpl", stim.acked)
    stim.wr(REG_CTRL, 1)
    drain(stim)


def soak_case(stim, seed, rounds):
    stim.ring_size = list(SOAK_RINGS)
    stim.cpl_size = SOAK_CPL
    stim.acked = 0
    stim.cpl_start = 0
    stim.offset = 2
    stim.setup(soak_codes(stim))
    stim.wr(REG_IRQ_ENABLE, IRQ_COMPLETION_BITS)
    stim.cmd("sink", 65)
    stim.cmd("gaps", 75)
    stim.cmd("mem_lat", 1, 9)
    soak = Soak(stim, seed)

    for number in range(rounds):
        stim.comment(f"round {number}")
        soak_round(soak, number)
        if soak.harq:
            harq_status(stim, soak.store)
            mask = soak.rng.randrange(256) if number % 2 else 0
            if mask:
                stim.wr(REG_HARQ_CLEAR, mask)
                soak.store.clear(mask)
                harq_status(stim, soak.store)
        stim.set_offset(soak.rng.randrange(4))
        if number == rounds // 2 - 1:
            stim.comment("rings moved and resized")
            move_rings(stim, soak)

    # A job without a frame and a frame without a job, on a short timeout
    stim.wr(REG_FRAME_TIMEOUT, 3000)
    slot = 3
    desc = Descriptor(tag=soak.next_tag(), slot=slot, seq=soak.next_seq(slot), code=0,
                      e=stim.codes[0][0].n, nc=1, cap=4)
    stim.post(desc, NORMAL)
    stim.expect_status(desc, FRAME_MISSING, "no frame")
    stray = Descriptor(tag=0, slot=6, seq=soak.seq[6], code=0, e=stim.codes[2][0].n)
    code = stim.codes[2][0]
    stim.frame(stray, make_frame(code, [0] * code.n, code.n, 0, 0, 0), code.q)
    stim.cmd("expect_drop", 1)
    drain(stim)
    stim.wr(REG_FRAME_TIMEOUT, DEFAULT_TIMEOUT)
    stim.check_counters()


def test_soak_mixed(stim):
    if only(stim, "default"):
        return
    stim.cmd("watchdog", 600000)
    soak_case(stim, 0x50A1, SOAK_ROUNDS)


def test_soak_mixed_b(stim):
    if only(stim, "default"):
        return
    stim.cmd("watchdog", 600000)
    soak_case(stim, 0x50A3, SOAK_ROUNDS)


def test_soak_min(stim):
    if only(stim, "min"):
        return
    stim.cmd("watchdog", 600000)
    soak_case(stim, 0x50A2, SOAK_ROUNDS)


SOAK_TESTS = {
    "code_shapes_gf4_large": test_code_shapes_gf4_large,
    "code_shapes_gf4": test_code_shapes_gf4,
    "code_shapes_gf32": test_code_shapes_gf32,
    "code_lock_shared": test_code_lock_shared,
    "cpl_ring_size0": test_cpl_ring_size0,
    "cpl_ring_size1": test_cpl_ring_size1,
    "soak_mixed": test_soak_mixed,
    "soak_mixed_b": test_soak_mixed_b,
    "soak_min": test_soak_min,
}
