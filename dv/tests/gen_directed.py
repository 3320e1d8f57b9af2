# =============================================================================
# gen_directed.py : halts, ring resizes, HARQ loads and early termination
# =============================================================================

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model.block import DECODE_FAIL, DESC_INVALID, OK, Descriptor, frame_beats  # noqa: E402
from model.channel import make_frame  # noqa: E402
from model.code import Code  # noqa: E402
from model.construct import staircase_pattern  # noqa: E402
from model.harq import HarqStore, run_harq_job  # noqa: E402
from gen_harq import (BACKGROUND, CPL_BASE, CPL_RING, DECERR, DEFAULT_TIMEOUT,  # noqa: E402
                      IRQ_COMPLETION_BITS, IRQ_CPL, IRQ_ERR, IRQ_FATAL, NORMAL, REG_CNT_DROPS,
                      REG_CNT_ERRORS, REG_CNT_FRAMES, REG_CTRL, REG_ERR_INFO, REG_FATAL_INFO,
                      REG_FRAME_TIMEOUT, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_STATUS, RING_HEAD,
                      RING_SIZE, RING_TAIL, SLVERR, URGENT, URGENT_MARGIN, codeword,
                      decode_time, describe, expect, fatal_info, harq_job, harq_status,
                      load_code, long_job, noisy_frame, only, read_fatal_info, resetup, ring_reg,
                      urgent_bound)
from gen_soak2 import RESPONSE_WAIT, JobMaker  # noqa: E402

# Memory latency that keeps a descriptor read open while the block issues
# the next one
OPEN_READ = 40

# Memory latency that keeps a record write open across two register writes
SLOW_MEMORY = 300

STATUS_IDLE = 0x2


def settle(stim):
    """Every record in, then the completion causes cleared so irq_o is low."""
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("wait", RESPONSE_WAIT)
    stim.wr(REG_IRQ_STATUS, IRQ_COMPLETION_BITS)
    stim.cmd("irq", 0)


# =============================================================================
# Descriptor read error beside another open read
# =============================================================================

def test_desc_err_two_reads(stim):
    stim.setup_codes("gf4_z8_mb1")
    stim.wr(REG_IRQ_ENABLE, IRQ_COMPLETION_BITS | IRQ_FATAL)
    stim.cmd("mem_lat", OPEN_READ, OPEN_READ)
    job = JobMaker(stim, random.Random(0xDE2), 0xDE200000)
    done = []

    # Failing ring, other ring, and whether the failing read is issued first.
    # A read issued behind the failing one is dropped at the halt, and a
    # block that keeps one read open at a time reads it only after the clear,
    # so both leave its head in place. The first round waits for the failing
    # read before the other doorbell, so that the lower ring is read first.
    # It runs first, because only then is the count of reads known.
    rounds = [(BACKGROUND, URGENT, True), (URGENT, NORMAL, True), (NORMAL, URGENT, False),
              (NORMAL, BACKGROUND, True)]
    slot = 0
    for number, (failing_ring, other_ring, failing_first) in enumerate(rounds):
        failing_head = stim.tail[failing_ring]
        other_head = stim.tail[other_ring]
        info = read_fatal_info(failing_ring, SLVERR if number % 2 == 0 else 3)
        failing, failing_frame = job(slot, number + 1)
        other, other_frame = job(slot + 1, number + 1)
        slot = (slot + 2) % 8
        stim.comment(f"descriptor {failing_head} of ring {failing_ring} fails, descriptor "
                     f"{other_head} of ring {other_ring} read "
                     f"{'behind it' if failing_first else 'ahead of it'}")
        stim.cmd("mem_err", f"{stim.ring_base[failing_ring] + 16 * failing_head:08X}",
                 info >> 4)
        if failing_first:
            stim.post(failing, failing_ring)
            if number == 0:
                stim.cmd("wait_read", 1)
            stim.post(other, other_ring)
        else:
            stim.post(other, other_ring)
            stim.post(failing, failing_ring)
        stim.cmd("wait", 4 * OPEN_READ + 100)

        # The halt drops an open read, so only a read answered first moves its head
        stim.rd(REG_STATUS, 1, 1)
        stim.rd(REG_FATAL_INFO, info)
        stim.rd(REG_IRQ_STATUS, IRQ_FATAL, IRQ_COMPLETION_BITS | IRQ_FATAL)
        stim.cmd("irq", 1)
        stim.rd(ring_reg(failing_ring, RING_HEAD), failing_head)
        stim.rd(ring_reg(other_ring, RING_HEAD),
                other_head if failing_first else stim.tail[other_ring])
        stim.rd(ring_reg(CPL_RING, RING_TAIL), len(done))
        stim.rd(REG_CNT_FRAMES, len(done))
        stim.cmd("wait", 300)
        stim.cmd("check_cpl", len(done))

        # Both jobs run once after the clear
        stim.wr(REG_IRQ_STATUS, IRQ_FATAL)
        stim.rd(REG_STATUS, 0, 1)
        stim.cmd("irq", 0)
        for desc, frame in [(failing, failing_frame), (other, other_frame)]:
            stim.send(desc, frame)
            done.append(stim.expect_job(desc, frame, note="read again after the clear"))
        settle(stim)
        stim.rd(ring_reg(failing_ring, RING_HEAD), stim.tail[failing_ring])
        stim.rd(ring_reg(other_ring, RING_HEAD), stim.tail[other_ring])
        stim.rd(REG_FATAL_INFO, info)

    stim.rd(ring_reg(CPL_RING, RING_TAIL), len(done))
    stim.cmd("expect_drop", 0)
    stim.results = done
    stim.check_counters()


# =============================================================================
# Completion ring resized while a record write is open
# =============================================================================

def record_open(stim, desc, frame, note):
    """Post a job and wait until its record is written, 300 cycles before
    the memory answers it."""
    stim.job(desc, frame, note=note)
    stim.cmd("wait_cpl", stim.jobs)


def test_cpl_size_write_open(stim):
    stim.cpl_size = 8
    stim.setup_codes("gf4_z8_mb1")
    stim.wr(REG_IRQ_ENABLE, IRQ_CPL)
    stim.cmd("mem_lat", SLOW_MEMORY, SLOW_MEMORY)
    job = JobMaker(stim, random.Random(0xC5E), 0xC5E00000)

    # Refused while fetching is on, so the open record moves the tail
    desc, frame = job(0, 1)
    record_open(stim, desc, frame, "record open while a size write is refused")
    stim.wr(ring_reg(CPL_RING, RING_SIZE), 4, SLVERR)
    stim.cmd("wait", SLOW_MEMORY + RESPONSE_WAIT)
    stim.rd(ring_reg(CPL_RING, RING_SIZE), 8)
    stim.rd(ring_reg(CPL_RING, RING_TAIL), 1)
    stim.rd(REG_CNT_FRAMES, 1)
    stim.cmd("irq", 1)
    stim.wr(REG_IRQ_STATUS, IRQ_COMPLETION_BITS)
    stim.cmd("irq", 0)

    # Taken with fetching off: the record counts, the tail stays at 0
    desc, frame = job(1, 2)
    record_open(stim, desc, frame, "record open while the ring is resized")
    stim.wr(REG_CTRL, 0)
    stim.wr(ring_reg(CPL_RING, RING_SIZE), 8)
    stim.cmd("wait", SLOW_MEMORY + RESPONSE_WAIT)
    stim.rd(ring_reg(CPL_RING, RING_TAIL), 0)
    stim.rd(ring_reg(CPL_RING, RING_HEAD), 0)
    stim.rd(REG_CNT_FRAMES, 2)
    stim.rd(REG_IRQ_STATUS, IRQ_CPL, IRQ_COMPLETION_BITS)
    stim.cmd("irq", 1)
    stim.wr(REG_IRQ_STATUS, IRQ_COMPLETION_BITS)
    stim.cmd("irq", 0)

    # The same for an error record, which also sets ERR_INFO
    stim.wr(REG_CTRL, 1)
    desc, frame = job(2, 3)
    desc.cap = 0
    record_open(stim, desc, frame, "invalid, record open while the ring is resized")
    stim.wr(REG_CTRL, 0)
    stim.wr(ring_reg(CPL_RING, RING_SIZE), 5)
    stim.cmd("wait", SLOW_MEMORY + RESPONSE_WAIT)
    stim.rd(ring_reg(CPL_RING, RING_TAIL), 0)
    stim.rd(REG_CNT_ERRORS, 1)
    stim.rd(REG_ERR_INFO, desc.seq << 12 | desc.slot << 8 | DESC_INVALID)
    stim.rd(REG_IRQ_STATUS, IRQ_CPL | IRQ_ERR, IRQ_COMPLETION_BITS)
    stim.cmd("irq", 1)
    stim.wr(REG_IRQ_STATUS, IRQ_COMPLETION_BITS)
    stim.cmd("irq", 0)

    # The next record takes entry 0
    stim.wr(REG_CTRL, 1)
    desc, frame = job(3, 4)
    stim.job(desc, frame, note="first record of the resized ring")
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("wait", SLOW_MEMORY + RESPONSE_WAIT)
    stim.rd(ring_reg(CPL_RING, RING_TAIL), 1)
    stim.rd(REG_STATUS, 0x2, 0x3)
    stim.check_counters()


# =============================================================================
# Early termination with more groups per layer than the pipeline depth
# =============================================================================

def code_g20():
    """GF(4), Z = 160, one block row of two blocks: 20 groups per layer, so
    the next iteration issues in the cycle after the last group."""
    code = Code(4, 160, 2, 1)
    code.blocks[(0, 0)] = (37, 2)
    code.blocks[(0, 1)] = (0, 1)
    return code


def first_seed(code, want, seeds, snr, offset, build, **fields):
    """Descriptor and frame of the first seed whose outcome the model accepts."""
    for seed in seeds:
        word = codeword(code, random.Random(seed))
        desc = Descriptor(code=0, e=code.n, **fields)
        frame = noisy_frame(code, word, snr, seed)
        result = run_harq_job(desc, code, True, frame, offset, HarqStore(), build)
        if want(result.completion):
            return desc, frame
    raise RuntimeError(f"no seed at {snr} dB gives the wanted outcome")


def test_et_g20(stim):
    code = code_g20()
    stim.setup({0: code})
    tag = 0xE2000000
    rng = random.Random(0xE20)

    # With one block row every symbol meets one check, so the second
    # iteration repeats the first, and a decode succeeds after one or two
    # iterations or runs to the cap
    desc = Descriptor(tag=tag + 1, slot=0, seq=1, code=0, e=code.n, nc=1, cap=10)
    frame = make_frame(code, codeword(code, rng), code.n, 0, 0, 0)
    assert stim.job(desc, frame, note="noiseless").completion.iters == 1
    stim.cmd("wait_cpl", stim.jobs)

    wanted = [
        (lambda c: c.status == OK and c.iters == 1, 10.0, dict(nc=2, cap=10)),
        (lambda c: c.status == OK and c.iters == 2, 4.0, dict(nc=1, cap=10)),
        (lambda c: c.status == OK and c.iters == 2, 4.0, dict(nc=2, cap=10)),
        (lambda c: c.status == DECODE_FAIL, 2.0, dict(nc=1, cap=3)),
    ]
    for number, (want, snr, fields) in enumerate(wanted):
        desc, frame = first_seed(code, want, range(100 * number, 100 * number + 100), snr,
                                 stim.offset, stim.build, tag=tag + 2 + number,
                                 slot=1 + number, seq=2 + number, **fields)
        stim.job(desc, frame, note=f"Es/N0 {snr} dB")
        stim.cmd("wait_cpl", stim.jobs)

    # Back to back, so the second frame waits behind the squashed groups
    for number, (want, snr, fields) in enumerate(wanted[:3]):
        desc, frame = first_seed(code, want, range(1000 + 100 * number, 1100 + 100 * number),
                                 snr, stim.offset, stim.build, tag=tag + 8 + number,
                                 slot=number, seq=9 + number, **fields)
        stim.job(desc, frame, note=f"Es/N0 {snr} dB, back to back")
    stim.cmd("wait_cpl", stim.jobs)
    stim.check_counters()


# =============================================================================
# Urgent frame and reset while a ready job loads from its process
# =============================================================================

def code_gf32_1024(seed):
    """GF(32) code of N = 1,024, the longest a process holds. Its shifts are
    random, because only its length matters here."""
    rng = random.Random(seed)
    code = Code(32, 32, 32, 2)
    for block in sorted(staircase_pattern(32, 2)):
        code.blocks[block] = (rng.randrange(32), rng.randrange(1, 32))
    return code


def load_setup(stim, tag):
    """Context 0 decodes a cap-12 job, context 1 holds a cap-31 job, and a
    GF(32) job of 1,024 symbols finds no context and waits in its process.
    When context 0 comes free the GF(32) job is loaded into it while the
    cap-31 job decodes."""
    team = load_code("gf4_n3888")
    big = code_gf32_1024(tag & 0xFFFF)
    small = load_code("gf4_z16_mb2")
    codes = {0: team, 1: big, 2: small}
    stim.setup(codes)
    store = HarqStore()
    rng = random.Random(tag)

    busy, busy_frame = long_job(team, 0, tag + 1, 0, tag & 0xFF, cap=12)
    waiting, waiting_frame = long_job(team, 0, tag + 2, 1, (tag + 1) & 0xFF, cap=31)
    ready = Descriptor(tag=tag + 3, slot=2, seq=3, code=1, e=big.n, nc=1, cap=4)
    ready_frame = noisy_frame(big, codeword(big, rng), 14.0, tag & 0xFFF)
    jobs = []
    for desc, frame in [(busy, busy_frame), (waiting, waiting_frame), (ready, ready_frame)]:
        result = run_harq_job(desc, stim.codes[desc.code][0], True, frame, stim.offset, store,
                              stim.build)
        stim.post(desc, NORMAL)
        stim.frame(desc, frame, stim.codes[desc.code][0].q)
        jobs.append((desc, frame, result))
    stim.comment(f"job {busy.tag:08X} decodes to cap 12, {waiting.tag:08X} waits in context 1 "
                 f"for cap 31, {ready.tag:08X} waits in its process and loads when context 0 "
                 "comes free")
    return codes, store, rng, jobs


def test_harq_preempt_load(stim):
    if only(stim, "default"):
        return
    tag = 0x7A000000
    codes, store, rng, jobs = load_setup(stim, tag)
    (busy, _, busy_result), (waiting, _, waiting_result), (ready, _, ready_result) = jobs
    small = codes[2]

    # The urgent descriptor is fetched early, its frame comes during the load
    urgent = Descriptor(tag=tag + 4, slot=3, seq=4, code=2, e=small.n, nc=1, cap=4)
    urgent_frame = make_frame(small, codeword(small, rng), small.n, 0, 0, 0)
    urgent_result = run_harq_job(urgent, small, True, urgent_frame, stim.offset, store,
                                 stim.build)
    stim.post(urgent, URGENT)

    # The loading context cannot be preempted until its load ends. The urgent
    # job then preempts the loaded job, which has not started, so the urgent
    # record comes before it.
    stim.cmd("order")
    for result in [busy_result, waiting_result, urgent_result, ready_result]:
        expect(stim, result)
    stim.cmd("wait_cpl", 1)
    stim.comment(f"urgent frame while job {ready.tag:08X} loads into context 0")
    stim.frame(urgent, urgent_frame, small.q)

    # Long after the load, the preempted job waits in its process again
    stim.cmd("wait", 600)
    harq_status(stim, store, ready=1 << ready.slot)
    urgent_bound(stim, urgent.tag, decode_time(codes[0], 31) + URGENT_MARGIN,
                 decode_time(small, urgent.cap))
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)
    stim.check_counters()


def test_harq_reset_load(stim):
    if only(stim, "default"):
        return
    tag = 0x7B000000
    codes, store, rng, jobs = load_setup(stim, tag)
    (busy, _, busy_result), _, (ready, ready_frame, _) = jobs
    expect(stim, busy_result)
    team = codes[0]

    # A frame that goes to its process only is cut by the reset. Behind it
    # waits a combining frame on the loading job's process, newer than that
    # job so it is not dropped, which is offered in the first cycle after
    # the reset.
    cut = Descriptor(tag=tag + 4, slot=4, seq=5, code=0, e=team.n, nc=1, cap=4)
    cut_frame = noisy_frame(team, codeword(team, rng), 8.0, tag & 0xFFF)
    stim.post(cut, NORMAL)
    after = Descriptor(tag=tag + 5, slot=ready.slot, seq=ready.seq + 1, code=1, e=ready.e,
                       nc=1, cap=4, harq_combine=True)
    stim.cmd("wait_cpl", 1)
    stim.comment(f"reset while job {ready.tag:08X} loads into context 0 and job "
                 f"{cut.tag:08X} streams into its process, neither leaves a record")
    stim.frame(cut, cut_frame, team.q)
    stim.frame(after, ready_frame, 32)
    stim.cmd("wait", 40)
    resetup(stim, codes, 3)
    store.reset()

    stim.post(after, NORMAL)
    result = harq_job(stim, store, after, ready_frame, send_frame=False,
                      note="after the reset, harq_reset")
    assert result.completion.harq_reset
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)
    stim.check_counters()


# =============================================================================
# Urgent GF(32) job loaded from its process beside a decode
# =============================================================================

# Cycles from the last input beat of the decode in progress to the first beat
# of the urgent frame, so that the decode has started and cannot be preempted
DECODE_STARTED = 60

# Urgent beats taken before the output is released. The intake takes the
# first beat before the frame is bound, so context 0 must still be held then.
HOLD_BEATS = 4


def test_urgent_gf32_load(stim):
    if only(stim, "default"):
        return
    tag = 0x7C000000
    tiny = load_code("gf4_z8_mb1")
    big = code_gf32_1024(0x7C0)
    team = load_code("gf4_n3888")
    stim.setup({0: tiny, 1: big, 2: team})
    store = HarqStore()
    rng = random.Random(0x7C0)

    # At cap 7 the decode in progress ends while the urgent job loads, so the
    # load sets the wait
    cap = 7
    in_progress = decode_time(team, cap)
    limit = in_progress + URGENT_MARGIN
    stim.comment(f"decode in progress at cap {cap} {in_progress} cycles, urgent bound {limit}, "
                 f"process load of {big.n} GF(32) vectors")

    # The urgent job alone goes straight into a free context
    word = codeword(big, rng)
    frame = noisy_frame(big, word, 14.0, 0x7C1)
    alone = Descriptor(tag=tag + 1, slot=3, seq=1, code=1, e=big.n, nc=1, cap=4)
    harq_job(stim, store, alone, frame, URGENT, "urgent, contexts free")
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("measure", f"{alone.tag:08X}", "urgent_gf32_1024_alone")
    stim.cmd("expect_load", f"{alone.tag:08X}", 0, 0)

    # Context 0 holds a decoded job whose packet cannot leave, and context 1
    # decodes a normal job
    stim.cmd("sink", 0)
    held = Descriptor(tag=tag + 2, slot=0, seq=2, code=0, e=tiny.n, nc=1, cap=1)
    harq_job(stim, store, held, make_frame(tiny, codeword(tiny, rng), tiny.n, 0, 0, 0),
             note="decoded, its packet held")
    busy, busy_frame = long_job(team, 2, tag + 3, 1, 0x7C3, cap=cap)
    urgent = Descriptor(tag=tag + 4, slot=3, seq=4, code=1, e=big.n, nc=1, cap=4)
    busy_result = run_harq_job(busy, team, True, busy_frame, stim.offset, store, stim.build)
    urgent_result = run_harq_job(urgent, big, True, frame, stim.offset, store, stim.build)
    describe(stim, busy, busy_result, "in progress when the urgent frame starts")
    describe(stim, urgent, urgent_result, "urgent, its frame goes to its process only")
    stim.post(busy, NORMAL)
    stim.post(urgent, URGENT)
    stim.cmd("wait", 300)
    stim.frame(busy, busy_frame, team.q)
    stim.cmd("wait_input", len(frame_beats(team.q, busy_frame)))
    stim.cmd("wait", DECODE_STARTED)

    # Neither context is free or preemptable when the urgent frame starts, so
    # it goes to its process only. Context 0 drains once the output is
    # released and is kept for the urgent job, which is loaded into it after
    # its frame while context 1 still decodes.
    stim.frame(urgent, frame, big.q)
    stim.cmd("wait_input", HOLD_BEATS)
    stim.cmd("sink", 100)
    expect(stim, busy_result)
    expect(stim, urgent_result)
    stim.cmd("expect_load", f"{urgent.tag:08X}", 1, 1)

    # The same frame alone gives the decode and readout, so the difference is
    # the wait from the last input beat to the decode start
    stim.comment(f"urgent start from its last input beat within {limit} cycles")
    stim.cmd("measure", f"{urgent.tag:08X}", "urgent_gf32_1024_loaded")
    stim.cmd("measure_diff", "urgent_start_gf32_load", f"{alone.tag:08X}", f"{urgent.tag:08X}",
             1, limit)
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)


# =============================================================================
# Urgent GF(32) job loaded from its process behind the smallest decode
# =============================================================================

# Cycles from the start of the smallest decode to the release of the urgent
# frame's last beat, well inside that decode
LAST_BEAT_DELAY = 4


def test_urgent_gf32_load_tiny(stim):
    if only(stim, "default"):
        return
    tag = 0x7D000000
    tiny = load_code("gf4_z8_mb1")
    big = load_code("gf32_n1024")
    small = load_code("gf4_z16_mb2")
    stim.setup({0: tiny, 1: big, 2: small})
    store = HarqStore()
    rng = random.Random(0x7D0)
    in_progress = decode_time(tiny, 1)
    limit = in_progress + URGENT_MARGIN
    stim.comment(f"decode in progress GF(4) Z {tiny.z} mb {tiny.mb} cap 1, bound {in_progress} "
                 f"cycles, urgent bound {limit}, process load of {big.n} GF(32) vectors")

    # A long decode in context 0 and the smallest decode loaded in context 1.
    # The smallest decode is urgent, so the urgent frame cannot preempt it.
    busy = Descriptor(tag=tag + 1, slot=0, seq=1, code=2, e=small.n, nc=1, cap=31,
                      et_disable=True)
    last = Descriptor(tag=tag + 2, slot=1, seq=2, code=0, e=tiny.n, nc=1, cap=1)
    urgent = Descriptor(tag=tag + 3, slot=3, seq=3, code=1, e=big.n, nc=1, cap=4)
    jobs = [(busy, make_frame(small, codeword(small, rng), small.n, 0, 0, 0), NORMAL,
             "cap 31, decodes while the urgent frame starts"),
            (last, make_frame(tiny, codeword(tiny, rng), tiny.n, 0, 0, 0), URGENT,
             "urgent, loaded, in progress when the urgent frame ends"),
            (urgent, noisy_frame(big, codeword(big, rng), 14.0, 0x7D3), URGENT,
             "urgent, its frame goes to its process only")]
    for desc, frame, ring, note in jobs:
        code = stim.codes[desc.code][0]
        result = run_harq_job(desc, code, True, frame, stim.offset, store, stim.build)
        describe(stim, desc, result, note)
        stim.post(desc, ring)
        expect(stim, result)

    # Both contexts are taken when the urgent frame starts. Its last beat is
    # held until the smallest decode has started, so the frame ends while
    # that decode runs. Context 0 comes free after the long job's packet,
    # about as late as the smallest decode ends, so the load need not start
    # beside that decode.
    (_, busy_frame, _, _), (_, last_frame, _, _), (_, urgent_frame, _, _) = jobs
    stim.frame(busy, busy_frame, small.q)
    stim.cmd("wait_decode", f"{busy.tag:08X}")
    beats = len(frame_beats(tiny.q, last_frame)) + len(frame_beats(big.q, urgent_frame))
    stim.cmd("hold_input", beats - 1)
    stim.frame(last, last_frame, tiny.q)
    stim.frame(urgent, urgent_frame, big.q)
    stim.cmd("wait_decode", f"{last.tag:08X}")
    stim.cmd("wait", LAST_BEAT_DELAY)
    stim.cmd("release_input")
    stim.cmd("expect_load", f"{urgent.tag:08X}", 1, 0)

    # The urgent job arrives at its frame's last input beat, where it becomes
    # ready in its process, and must start decoding within the bound of the
    # smallest decode plus the margin. The specification names no other
    # point for the arrival of a job.
    stim.comment(f"urgent decode start from its last input beat within {limit} cycles")
    stim.cmd("urgent_wait", "urgent_start_gf32_load_tiny", f"{urgent.tag:08X}",
             f"{last.tag:08X}", limit)
    stim.cmd("measure", f"{urgent.tag:08X}", "urgent_gf32_1024_loaded_tiny")
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)


# =============================================================================
# Descriptor ring tail written back over an open read
# =============================================================================

def drop_lost(stim, frames, drops):
    """Frames of withdrawn jobs find no job and are dropped at the timeout."""
    stim.wr(REG_FRAME_TIMEOUT, 600)
    for desc, frame in frames:
        stim.send(desc, frame)
    stim.cmd("wait", 700 * len(frames) + 200)
    stim.rd(REG_CNT_DROPS, drops)
    stim.cmd("check_cpl", stim.jobs)
    stim.wr(REG_FRAME_TIMEOUT, DEFAULT_TIMEOUT)


def test_tail_back_read_open(stim):
    stim.setup_codes("gf4_z8_mb1")
    stim.cmd("mem_lat", SLOW_MEMORY, SLOW_MEMORY)
    job = JobMaker(stim, random.Random(0x7BA), 0x7BA00000)
    drops = 0

    # Posted count, count withdrawn with the tail, and slots
    rounds = [(1, 1, [0]), (2, 2, [2, 3]), (2, 1, [6, 7])]
    for number, (posted, withdrawn, slots) in enumerate(rounds):
        head = stim.tail[NORMAL]
        jobs = [job(slot, number + 1) for slot in slots]
        kept = jobs[:posted - withdrawn]
        lost = jobs[posted - withdrawn:]
        new_tail = (head + posted - withdrawn) % stim.ring_size[NORMAL]
        stim.comment(f"{posted} posted at entry {head}, tail written back to {new_tail} while "
                     f"entry {head} is read")
        for desc, _ in jobs:
            stim.post(desc)
        stim.cmd("wait", 20)
        stim.tail[NORMAL] = new_tail
        stim.wr(ring_reg(NORMAL, RING_TAIL), new_tail)
        for desc, frame in kept:
            stim.send(desc, frame)
            stim.expect_job(desc, frame, note="read before the tail moved back, runs")
        stim.cmd("wait", SLOW_MEMORY + 100)
        stim.cmd("wait_cpl", stim.jobs)
        stim.rd(ring_reg(NORMAL, RING_HEAD), new_tail)
        stim.rd(REG_STATUS, STATUS_IDLE, STATUS_IDLE)

        # The withdrawn entries are posted again with other contents
        for desc, _ in lost:
            again, frame = job((desc.slot + 1) % 8, number + 9)
            stim.job(again, frame, note="posted again at a withdrawn entry")
        stim.cmd("wait_cpl", stim.jobs)
        stim.cmd("wait", SLOW_MEMORY + RESPONSE_WAIT)
        stim.rd(ring_reg(NORMAL, RING_HEAD), stim.tail[NORMAL])

        drops += len(lost)
        drop_lost(stim, lost, drops)

    stim.cmd("expect_drop", drops)
    stim.check_counters()


# =============================================================================
# Descriptor read data taken at the edge of a halt
# =============================================================================

def test_halt_read_edge(stim):
    stim.setup_codes("gf4_z8_mb1")
    stim.wr(REG_IRQ_ENABLE, IRQ_COMPLETION_BITS | IRQ_FATAL)
    job = JobMaker(stim, random.Random(0x4A7), 0x4A700000)
    done = []

    desc, frame = job(0, 1)
    done.append(stim.job(desc, frame, note="record at entry 0"))
    settle(stim)

    # The failing record's response and the next descriptor's data beat are
    # taken at one edge, so that descriptor is not taken and is read again
    for number, (resp, ring) in enumerate([(DECERR, NORMAL), (SLVERR, URGENT)]):
        tail = len(done)
        stim.cmd("mem_err", f"{CPL_BASE + 16 * tail:08X}", resp)
        desc, frame = job(1 + 2 * number, 2 + number)
        stim.job(desc, frame, note=f"record write answered {resp}")
        stim.cmd("wait_cpl", stim.jobs)
        stim.cmd("halt_with_read")
        head = stim.tail[ring]
        late, late_frame = job(2 + 2 * number, 2 + number)
        stim.comment(f"descriptor {head} of ring {ring} answered at the halt edge")
        stim.post(late, ring)
        stim.cmd("wait", RESPONSE_WAIT + 100)
        stim.rd(REG_STATUS, 1, 1)
        stim.rd(REG_FATAL_INFO, fatal_info(resp))
        stim.rd(REG_IRQ_STATUS, IRQ_FATAL, IRQ_COMPLETION_BITS | IRQ_FATAL)
        stim.cmd("irq", 1)
        stim.rd(ring_reg(ring, RING_HEAD), head)
        stim.rd(ring_reg(CPL_RING, RING_TAIL), tail)
        stim.cmd("wait", 300)
        stim.cmd("check_cpl", stim.jobs)

        stim.wr(REG_IRQ_STATUS, IRQ_FATAL)
        stim.rd(REG_STATUS, 0, 1)
        stim.cmd("irq", 0)
        stim.send(late, late_frame)
        done.append(stim.expect_job(late, late_frame, note="read again after the clear"))
        settle(stim)
        stim.rd(ring_reg(ring, RING_HEAD), stim.tail[ring])

    stim.rd(ring_reg(CPL_RING, RING_TAIL), len(done))
    stim.results = done
    stim.check_counters()


DIRECTED_TESTS = {
    "desc_err_two_reads": test_desc_err_two_reads,
    "cpl_size_write_open": test_cpl_size_write_open,
    "et_g20": test_et_g20,
    "harq_preempt_load": test_harq_preempt_load,
    "harq_reset_load": test_harq_reset_load,
    "urgent_gf32_load": test_urgent_gf32_load,
    "urgent_gf32_load_tiny": test_urgent_gf32_load_tiny,
    "tail_back_read_open": test_tail_back_read_open,
    "halt_read_edge": test_halt_read_edge,
}
